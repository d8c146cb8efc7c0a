rtl/common/rh_pkg.sv
rtl/hash/rh_hash_unit.sv
rtl/hash/rh_hash_unit_checker.sv
dv/unit/hash_unit/tb.sv

rtl/hash/rh_hash_unit_checker.sv

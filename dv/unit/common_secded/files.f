rtl/common/rh_ram_pkg.sv
rtl/common/rh_secded_enc.sv
rtl/common/rh_secded_dec.sv
dv/unit/common_secded/tb.sv

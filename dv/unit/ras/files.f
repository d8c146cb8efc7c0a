rtl/common/rh_pkg.sv
rtl/ras/rh_ras.sv
dv/unit/ras/tb.sv

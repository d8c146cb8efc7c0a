rtl/common/rh_pkg.sv
rtl/ras/rh_ras_collect.sv
rtl/ras/rh_ras.sv
rtl/ras/rh_ras_checker.sv
rtl/ras/rh_ras_inject_stage.sv
rtl/ras/rh_ras_inject_stage_checker.sv
dv/unit/ras/tb.sv

rtl/ras/rh_ras_checker.sv
rtl/ras/rh_ras_inject_stage_checker.sv

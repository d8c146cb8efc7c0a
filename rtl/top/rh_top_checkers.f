rtl/top/rh_qae_stage_checker.sv

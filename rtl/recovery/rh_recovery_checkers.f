rtl/recovery/rh_recovery_checker.sv
rtl/recovery/rh_recovery_filter_checker.sv

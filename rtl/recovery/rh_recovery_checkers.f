rtl/recovery/rh_recovery_checker.sv

rtl/recovery/rh_recovery_pkg.sv
rtl/recovery/rh_recovery_arith.sv
rtl/recovery/rh_recovery_row_filter.sv
rtl/recovery/rh_recovery_splice.sv
rtl/recovery/rh_recovery_divert.sv
rtl/recovery/rh_recovery_offsets.sv
rtl/recovery/rh_recovery_job_build.sv
rtl/recovery/rh_recovery_splice_arm.sv
rtl/recovery/rh_recovery_controller.sv

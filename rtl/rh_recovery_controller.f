rtl/common/rh_pkg.sv
rtl/frontend/rh_frontend_pkg.sv
rtl/frontend/rh_job_check.sv
-f rtl/recovery/rh_recovery.f

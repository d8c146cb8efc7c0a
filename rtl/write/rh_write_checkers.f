rtl/write/rh_write_engine_checker.sv
rtl/write/rh_write_job_account_checker.sv
rtl/write/rh_write_response_checker.sv

-f rtl/common/rh_common.f
rtl/write/rh_write_pkg.sv
rtl/write/rh_write_packer.sv
rtl/write/rh_write_line_check.sv
rtl/write/rh_write_issue.sv
rtl/write/rh_write_response.sv
rtl/write/rh_write_job_account.sv
rtl/write/rh_write_ring_queue.sv
rtl/write/rh_write_engine.sv
rtl/write/rh_write_engine_checker.sv
rtl/write/rh_write_job_account_checker.sv
rtl/write/rh_write_response_checker.sv
dv/unit/write_engine/tb.sv

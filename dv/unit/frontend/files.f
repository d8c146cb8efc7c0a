rtl/common/rh_pkg.sv
rtl/common/rh_fifo.sv
rtl/common/rh_reset_sync.sv
rtl/common/rh_handshake_checker.sv
rtl/frontend/rh_frontend_pkg.sv
rtl/frontend/rh_frontend_ring.sv
rtl/frontend/rh_frontend_arbiter.sv
rtl/frontend/rh_frontend_soft_reset.sv
rtl/frontend/rh_frontend_fetch.sv
rtl/frontend/rh_frontend_status.sv
rtl/frontend/rh_frontend_tag_table.sv
rtl/frontend/rh_job_frontend.sv
rtl/frontend/rh_frontend_checker.sv
rtl/frontend/rh_frontend_arbiter_checker.sv
dv/unit/frontend/tb.sv

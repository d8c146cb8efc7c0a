-f rtl/common/rh_common.f
rtl/common/rh_handshake_checker.sv
rtl/frontend/rh_frontend_pkg.sv
rtl/frontend/rh_job_check.sv
rtl/frontend/rh_job_sequencer.sv
rtl/frontend/rh_sequencer_checker.sv
dv/unit/sequencer/tb.sv

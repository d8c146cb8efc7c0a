rtl/frontend/rh_sequencer_checker.sv
rtl/frontend/rh_frontend_checker.sv
rtl/frontend/rh_frontend_arbiter_checker.sv

rtl/frontend/rh_sequencer_checker.sv

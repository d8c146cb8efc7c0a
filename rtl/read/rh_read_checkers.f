rtl/read/rh_read_engine_checker.sv
rtl/read/rh_read_drain_checker.sv

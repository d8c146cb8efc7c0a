rtl/read/rh_read_arbiter.sv
rtl/read/rh_read_engine.sv

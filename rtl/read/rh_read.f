rtl/read/rh_read_arbiter.sv
rtl/read/rh_read_issue.sv
rtl/read/rh_read_receive.sv
rtl/read/rh_read_drain.sv
rtl/read/rh_read_engine.sv

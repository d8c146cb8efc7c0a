rtl/common/rh_handshake_checker.sv
rtl/common/rh_fifo_checker.sv
rtl/common/rh_ram_checker.sv
rtl/common/rh_ram_scrub_checker.sv

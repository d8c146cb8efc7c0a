rtl/common/rh_fifo.sv
rtl/common/rh_handshake_checker.sv
rtl/common/rh_fifo_checker.sv
dv/unit/common_fifo/rh_tb_fifo.sv
dv/unit/common_fifo/tb.sv

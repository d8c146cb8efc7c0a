[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang rh_fifo_formal.sv rh_fifo.sv --top rh_fifo_formal
prep -top rh_fifo_formal

[files]
rh_fifo_formal.sv
../../rtl/common/rh_fifo.sv

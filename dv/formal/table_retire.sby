[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/common/rh_common.f rtl/table/rh_table_pkg.sv rtl/table/rh_table_fifo.sv rtl/table/rh_table_retire.sv rh_table_retire_formal.sv --top rh_table_retire_formal --blackboxed-module rh_ram_1r1w
hierarchy -top rh_table_retire_formal
cutpoint -blackbox
prep -top rh_table_retire_formal

[files]
rh_table_retire_formal.sv
rtl ../../rtl

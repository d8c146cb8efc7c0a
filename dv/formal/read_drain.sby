[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/common/rh_common.f rtl/read/rh_read_arbiter.sv rtl/read/rh_read_drain.sv rh_read_drain_formal.sv --top rh_read_drain_formal --blackboxed-module rh_ram_banked
hierarchy -top rh_read_drain_formal
cutpoint -blackbox
prep -top rh_read_drain_formal

[files]
rh_read_drain_formal.sv
rtl ../../rtl

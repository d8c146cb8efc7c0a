[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -f rtl/common/rh_common.f -f rtl/read/rh_read.f rh_read_engine_formal.sv --top rh_read_engine_formal
prep -top rh_read_engine_formal
# The buffer and the other flops without reset start at zero here, so that the upper data
# bits, which the memory model holds at zero, fold away in the unrolled frames.
setundef -zero -init

[files]
rh_read_engine_formal.sv
rtl ../../rtl

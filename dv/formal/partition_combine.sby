[options]
mode bmc
depth 8
# The counterexample is replayed by Yosys sim, which is far cheaper than smtbmc here
vcd_sim on

[engines]
abc bmc3

[script]
read_slang rtl/common/rh_pkg.sv rtl/common/rh_ram_pkg.sv rh_ram_1rw_formal.sv rh_ram_1r1w_formal.sv rtl/partition/rh_partition_pkg.sv rtl/partition/rh_partition_queue.sv rtl/partition/rh_partition_line_table.sv rtl/partition/rh_partition_scatter.sv rtl/partition/rh_partition_combine.sv rh_partition_combine_formal.sv --top rh_partition_combine_formal
prep -top rh_partition_combine_formal
# The buffer and the other flops without reset start at zero here, so that the upper data
# bits, which the harness holds at zero, fold away in the unrolled frames.
setundef -zero -init

[files]
rh_partition_combine_formal.sv
rh_ram_1rw_formal.sv
rh_ram_1r1w_formal.sv
rtl ../../rtl

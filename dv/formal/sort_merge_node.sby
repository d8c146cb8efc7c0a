[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang rh_pkg.sv rh_sort_compare.sv rh_sort_merge_node.sv rh_sort_merge_node_formal.sv --top rh_sort_merge_node_formal
prep -top rh_sort_merge_node_formal
# The record flops have no reset and start at zero here, so that the upper key bits, which the
# harness holds at zero, fold away in the unrolled frames.
setundef -zero -init

[files]
rh_sort_merge_node_formal.sv
../../rtl/common/rh_pkg.sv
../../rtl/sort/rh_sort_compare.sv
../../rtl/sort/rh_sort_merge_node.sv

[options]
mode bmc
# The counterexample is replayed by Yosys sim, which is far cheaper than smtbmc here
vcd_sim on
depth 9

[engines]
abc bmc3

[script]
read_slang rh_pkg.sv rh_sort_pkg.sv rh_sort_chunk_list.sv rh_sort_chunk_list_formal.sv --top rh_sort_chunk_list_formal
prep -top rh_sort_chunk_list_formal

[files]
rh_sort_chunk_list_formal.sv
../../rtl/common/rh_pkg.sv
../../rtl/sort/rh_sort_pkg.sv
../../rtl/sort/rh_sort_chunk_list.sv

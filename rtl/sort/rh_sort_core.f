rtl/sort/rh_sort_compare.sv
rtl/sort/rh_sort_bitonic.sv
rtl/sort/rh_sort_merge_node.sv
rtl/sort/rh_sort_order_check.sv
rtl/sort/rh_sort_merge_tree.sv

rtl/sort/rh_sort_pkg.sv
rtl/sort/rh_sort_join_pkg.sv
rtl/sort/rh_sort_compare.sv
rtl/sort/rh_sort_bitonic.sv
rtl/sort/rh_sort_merge_node.sv
rtl/sort/rh_sort_order_check.sv
rtl/sort/rh_sort_merge_tree.sv
rtl/sort/rh_sort_join_side.sv
rtl/sort/rh_sort_join_core.sv
rtl/sort/rh_sort_join_pack.sv
rtl/sort/rh_sort_join.sv
rtl/sort/rh_sort_word_packer.sv
rtl/sort/rh_sort_record_in.sv
rtl/sort/rh_sort_group_fill.sv
rtl/sort/rh_sort_leaf_fill.sv
rtl/sort/rh_sort_leaf_drain.sv
rtl/sort/rh_sort_run_buffer.sv
rtl/sort/rh_sort_chunk_list.sv
rtl/sort/rh_sort_read_rank.sv
rtl/sort/rh_sort_read_schedule.sv
rtl/sort/rh_sort_walker.sv
rtl/sort/rh_sort_side_b.sv
rtl/sort/rh_sort_geometry.sv
rtl/sort/rh_sort_writer.sv
rtl/sort/rh_sort_row_divide.sv
rtl/sort/rh_sort_pass_stores.sv
rtl/sort/rh_sort_errors.sv
rtl/sort/rh_sort_pass_control.sv
rtl/sort/rh_sort_unit.sv

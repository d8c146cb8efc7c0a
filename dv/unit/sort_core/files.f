rtl/common/rh_pkg.sv
-f rtl/sort/rh_sort_core.f
rtl/sort/rh_sort_core_checker.sv
rtl/sort/rh_sort_merge_node_checker.sv
dv/unit/sort_core/tb.sv

-f rtl/common/rh_common.f
rtl/sort/rh_sort_join_pkg.sv
rtl/sort/rh_sort_join_side.sv
rtl/sort/rh_sort_join_core.sv
rtl/sort/rh_sort_join_pack.sv
rtl/sort/rh_sort_join.sv
rtl/sort/rh_sort_join_checker.sv
dv/unit/sort_join/tb.sv

-f rtl/common/rh_common.f
-f rtl/common/rh_common_checkers.f
-f rtl/sort/rh_sort.f
-f rtl/sort/rh_sort_checkers.f
dv/unit/sort_unit/tb.sv

rtl/sort/rh_sort_core_checker.sv
rtl/sort/rh_sort_join_checker.sv
rtl/sort/rh_sort_unit_checker.sv

rtl/filter/rh_filter_unit_checker.sv

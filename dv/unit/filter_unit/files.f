rtl/common/rh_pkg.sv
-f rtl/filter/rh_filter.f
rtl/filter/rh_filter_unit_checker.sv
dv/unit/filter_unit/tb.sv

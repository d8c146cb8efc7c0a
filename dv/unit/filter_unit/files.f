rtl/common/rh_pkg.sv
-f rtl/filter/rh_filter.f
dv/unit/filter_unit/tb.sv

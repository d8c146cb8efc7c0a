rtl/filter/rh_filter_eval.sv
rtl/filter/rh_filter_bitmap.sv
rtl/filter/rh_filter_gather.sv
rtl/filter/rh_filter_compact.sv
rtl/filter/rh_filter_unit.sv

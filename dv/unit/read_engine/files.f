-f rtl/common/rh_common.f
-f rtl/common/rh_common_checkers.f
-f rtl/read/rh_read.f
rtl/read/rh_read_engine_checker.sv
rtl/read/rh_read_drain_checker.sv
dv/unit/read_engine/tb.sv

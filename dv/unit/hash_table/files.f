-f rtl/common/rh_common.f
-f rtl/table/rh_table.f
-f rtl/table/rh_table_checkers.f
dv/unit/hash_table/tb.sv

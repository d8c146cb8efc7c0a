-f rtl/common/rh_common.f
-f rtl/common/rh_common_checkers.f
-f rtl/partition/rh_partition.f
rtl/partition/rh_partitioner_checker.sv
dv/unit/partitioner/tb.sv

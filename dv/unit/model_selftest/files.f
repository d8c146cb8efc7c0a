dv/unit/model_selftest/tb.sv
dv/model/rh_model_mem.c
dv/model/rh_model_data.c
dv/model/rh_model_table.c
dv/model/rh_model_exec.c
dv/model/rh_model_filter.c
dv/model/rh_model_partition.c
dv/model/rh_model_sort.c
dv/model/rh_model_recovery.c
dv/model/test/rh_model_selftest.c

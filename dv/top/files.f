-f rtl/rh_qae.f
-f rtl/common/rh_common_checkers.f
-f rtl/regs/rh_regs_checkers.f
-f rtl/ras/rh_ras_checkers.f
-f rtl/frontend/rh_frontend_checkers.f
-f rtl/recovery/rh_recovery_checkers.f
-f rtl/read/rh_read_checkers.f
-f rtl/decoder/rh_decoder_checkers.f
-f rtl/hash/rh_hash_checkers.f
-f rtl/table/rh_table_checkers.f
-f rtl/filter/rh_filter_checkers.f
-f rtl/partition/rh_partition_checkers.f
-f rtl/sort/rh_sort_checkers.f
-f rtl/write/rh_write_checkers.f
-f rtl/top/rh_top_checkers.f
dv/model/rh_model_pkg.sv
dv/top/rh_axi_mem_model.sv
dv/top/rh_top_monitor.sv
dv/top/tb.sv
// The coverage module follows the bench: a covergroup parsed ahead of it hides std::semaphore from Verilator
dv/top/rh_top_coverage.sv
dv/model/rh_model_mem.c
dv/model/rh_model_data.c
dv/model/rh_model_table.c
dv/model/rh_model_exec.c
dv/model/rh_model_filter.c
dv/model/rh_model_partition.c
dv/model/rh_model_sort.c
dv/model/rh_model_recovery.c

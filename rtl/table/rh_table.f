rtl/table/rh_table_pkg.sv
rtl/table/rh_table_fifo.sv
rtl/table/rh_table_counter.sv
rtl/table/rh_table_bank_queue.sv
rtl/table/rh_table_bank_chunk.sv
rtl/table/rh_table_bucket_ram.sv
rtl/table/rh_table_bank_decide.sv
rtl/table/rh_table_bank_next_head.sv
rtl/table/rh_table_bank.sv
rtl/table/rh_table_retire.sv
rtl/table/rh_table_emit.sv
rtl/table/rh_table_ras.sv
rtl/table/rh_hash_table.sv

rtl/table/rh_hash_table_checker.sv
rtl/table/rh_table_bank_checker.sv
rtl/table/rh_table_chunk_checker.sv
rtl/table/rh_table_retire_checker.sv
rtl/table/rh_table_queue_checker.sv

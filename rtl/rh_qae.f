-f rtl/common/rh_common.f
rtl/frontend/rh_frontend_pkg.sv
rtl/table/rh_table_pkg.sv
rtl/write/rh_write_pkg.sv
rtl/ras/rh_ras.sv
rtl/ras/rh_ras_inject_stage.sv
rtl/regs/rh_registers.sv
rtl/regs/rh_irq_ctrl.sv
rtl/frontend/rh_frontend_arbiter.sv
rtl/frontend/rh_frontend_ring.sv
rtl/frontend/rh_frontend_soft_reset.sv
rtl/frontend/rh_frontend_fetch.sv
rtl/frontend/rh_frontend_status.sv
rtl/frontend/rh_frontend_tag_table.sv
rtl/frontend/rh_job_frontend.sv
rtl/frontend/rh_job_check.sv
rtl/frontend/rh_job_sequencer.sv
rtl/read/rh_read_arbiter.sv
rtl/read/rh_read_issue.sv
rtl/read/rh_read_receive.sv
rtl/read/rh_read_drain.sv
rtl/read/rh_read_engine.sv
rtl/decoder/rh_page_crc32c.sv
rtl/decoder/rh_page_parser.sv
rtl/decoder/rh_page_line_buffer.sv
rtl/decoder/rh_page_shift_right.sv
rtl/decoder/rh_page_unpacker.sv
rtl/decoder/rh_page_value_queue.sv
rtl/decoder/rh_page_column.sv
rtl/decoder/rh_page_zipper.sv
rtl/decoder/rh_page_decoder.sv
rtl/hash/rh_hash_unit.sv
rtl/table/rh_table_fifo.sv
rtl/table/rh_table_counter.sv
rtl/table/rh_table_ras.sv
rtl/table/rh_table_bank_queue.sv
rtl/table/rh_table_bank_chunk.sv
rtl/table/rh_table_bucket_ram.sv
rtl/table/rh_table_bank_decide.sv
rtl/table/rh_table_bank_next_head.sv
rtl/table/rh_table_bank.sv
rtl/table/rh_table_retire.sv
rtl/table/rh_table_emit.sv
rtl/table/rh_hash_table.sv
rtl/write/rh_write_line_check.sv
rtl/write/rh_write_packer.sv
rtl/write/rh_write_issue.sv
rtl/write/rh_write_response.sv
rtl/write/rh_write_job_account.sv
rtl/write/rh_write_ring_queue.sv
rtl/write/rh_write_engine.sv
-f rtl/filter/rh_filter.f
-f rtl/partition/rh_partition.f
-f rtl/sort/rh_sort.f
-f rtl/recovery/rh_recovery.f
rtl/top/rh_stage_register.sv
rtl/top/rh_job_stage.sv
rtl/top/rh_handoff_stage.sv
rtl/top/rh_skid_stage.sv
rtl/top/rh_qae.sv

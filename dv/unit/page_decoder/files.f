-f rtl/common/rh_common.f
rtl/decoder/rh_page_crc32c.sv
rtl/decoder/rh_page_parser.sv
rtl/decoder/rh_page_line_buffer.sv
rtl/decoder/rh_page_shift_right.sv
rtl/decoder/rh_page_unpacker.sv
rtl/decoder/rh_page_value_queue.sv
rtl/decoder/rh_page_column.sv
rtl/decoder/rh_page_zipper.sv
rtl/decoder/rh_page_decoder.sv
rtl/decoder/rh_page_decoder_checker.sv
rtl/decoder/rh_page_column_checker.sv
rtl/decoder/rh_page_parser_checker.sv
rtl/decoder/rh_page_line_buffer_checker.sv
dv/unit/page_decoder/tb.sv

rtl/decoder/rh_page_decoder_checker.sv
rtl/decoder/rh_page_column_checker.sv
rtl/decoder/rh_page_parser_checker.sv
rtl/decoder/rh_page_line_buffer_checker.sv

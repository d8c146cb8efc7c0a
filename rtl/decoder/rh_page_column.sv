// One decoder column: line buffer, page walk, CRC, bitmap buffer and unpacker.
module rh_page_column
  import rh_pkg::*;
#(
    parameter int unsigned LINE_CAPACITY = 16,
    parameter int unsigned BITMAP_LINES = 64,
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter bit NULL_BITMAP = 1'b1,  // 0: the column's nulls are ignored
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned LINE_COUNT_W = $clog2(LINE_CAPACITY + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    // Column setup
    input  logic                            start,
    input  logic                            start_raw,
    input  logic  [             63:0]       start_raw_count,
    input  logic  [              6:0]       start_raw_width,
    input  addr_t                           start_address,
    input  logic  [             63:0]       start_lines,
    input  logic                            start_signed,
    input  logic                            start_ignore_nulls,
    // Lines
    input  logic                            line_valid,
    input  logic                            line_error,
    input  logic                            line_poison,
    output logic                            line_ready,
    // Line buffer
    output logic                            buffer_push,
    input  logic                            buffer_valid,
    output logic                            buffer_ready,
    input  line_t                           buffer_data,
    input  logic  [             31:0]       buffer_crc_term,
    input  logic                            buffer_error,
    input  logic                            buffer_parity_error,
    input  logic  [ LINE_COUNT_W-1:0]       buffer_count,
    // Values to the zipper
    input  logic  [              3:0]       pop_count,
    output logic  [    ROW_LANES-1:0][63:0] pop_values,
    output logic  [    ROW_LANES-1:0]       pop_nulls,
    output logic  [QUEUE_COUNT_W-1:0]       count,
    output logic                            ended,
    // Errors and RAS
    output logic                            error_valid,
    output logic  [              7:0]       error_code,
    output addr_t                           error_address,
    output addr_t                           last_page_address,
    output logic                            corrected,
    output logic                            ras_parity,
    output logic                            ras_queue_parity,
    output logic                            ras_window_parity,
    output logic                            ras_correctable,
    output logic                            ras_uncorrectable,
    input  ras_scrub_t                      scrub,
    output ras_event_t                      scrub_event,
    input  ras_inject_t                     bitmap_inject,
    output logic                            bitmap_inject_taken,
    input  ras_inject_t                     queue_inject,
    output logic                            queue_inject_taken
);

  localparam int unsigned BITMAP_ADDR_W = $clog2(BITMAP_LINES);

  // ==========================================================================
  // PAGE WALK
  // ==========================================================================
  logic                      crc_valid;
  logic                      crc_first;
  logic                      crc_check;
  logic  [             31:0] crc_term;
  logic  [             31:0] crc_trailer;
  addr_t                     crc_page_address;
  logic                      bitmap_write;
  logic  [BITMAP_ADDR_W-1:0] bitmap_write_address;
  line_t                     bitmap_write_data;
  logic                      value_valid;
  logic                      value_ready;
  line_t                     value_data;
  logic                      value_last;
  logic                      info_valid;
  logic                      info_pop;
  logic  [             63:0] info_rows;
  logic  [              6:0] info_width;
  logic                      info_bitmap;
  logic                      info_empty;
  addr_t                     info_address;
  addr_t                     unpack_page_address;
  logic  [              1:0] info_count;
  logic                      info_pending;
  logic                      lines_done;
  logic                      parser_parity_error;
  logic                      queue_parity_error;
  logic                      window_parity_error;
  logic                      header_checking;
  logic                      parser_error_valid;
  logic                      parser_error_untaken;
  logic  [              7:0] parser_error_code;
  addr_t                     parser_error_address;

  rh_page_parser #(
      .LINE_CAPACITY(LINE_CAPACITY),
      .BITMAP_LINES (BITMAP_LINES)
  ) u_parser (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .start            (start),
      .start_raw        (start_raw),
      .start_raw_count  (start_raw_count),
      .start_raw_width  (start_raw_width),
      .start_address    (start_address),
      .start_lines      (start_lines),
      .line_valid       (line_valid),
      .line_error       (line_error),
      .line_poison      (line_poison),
      .line_ready       (line_ready),
      .buffer_push      (buffer_push),
      .buffer_valid     (buffer_valid),
      .buffer_ready     (buffer_ready),
      .buffer_data      (buffer_data),
      .buffer_crc_term  (buffer_crc_term),
      .buffer_error     (buffer_error),
      .buffer_parity_error(buffer_parity_error),
      .buffer_count     (buffer_count),
      .crc_valid        (crc_valid),
      .crc_first        (crc_first),
      .crc_check        (crc_check),
      .crc_term         (crc_term),
      .crc_trailer      (crc_trailer),
      .crc_page_address (crc_page_address),
      .bitmap_write     (bitmap_write),
      .bitmap_address   (bitmap_write_address),
      .bitmap_data      (bitmap_write_data),
      .value_valid      (value_valid),
      .value_ready      (value_ready),
      .value_data       (value_data),
      .value_last       (value_last),
      .info_valid       (info_valid),
      .info_pop         (info_pop),
      .info_rows        (info_rows),
      .info_width       (info_width),
      .info_bitmap      (info_bitmap),
      .info_empty       (info_empty),
      .info_address     (info_address),
      .info_count       (info_count),
      .info_pending     (info_pending),
      .lines_done       (lines_done),
      .checking         (header_checking),
      .error_valid      (parser_error_valid),
      .error_untaken    (parser_error_untaken),
      .error_code       (parser_error_code),
      .error_address    (parser_error_address),
      .last_page_address(last_page_address),
      .parity_error     (parser_parity_error)
  );

  // ==========================================================================
  // CRC
  // ==========================================================================
  logic  check_valid;
  logic  check_fail;
  addr_t check_page_address;
  logic  crc_busy;

  rh_page_crc32c u_crc (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .line_valid        (crc_valid),
      .line_first        (crc_first),
      .line_check        (crc_check),
      .line_term         (crc_term),
      .line_trailer      (crc_trailer),
      .line_page_address (crc_page_address),
      .check_valid       (check_valid),
      .check_fail        (check_fail),
      .check_page_address(check_page_address),
      .busy              (crc_busy)
  );

  // ==========================================================================
  // BITMAP BUFFER
  // ==========================================================================
  // The buffer stores whole SECDED codewords, and only the word the unpacker
  // is using is decoded.
  localparam int unsigned BITMAP_WORDS = AXI_DATA_W / rh_ram_pkg::ECC_DATA_W;
  localparam int unsigned BITMAP_STORED_W = BITMAP_WORDS * rh_ram_pkg::ECC_CODE_W;

  logic                     bitmap_read;
  logic [BITMAP_ADDR_W-1:0] bitmap_read_address;
  logic [              2:0] bitmap_word;
  logic                     bitmap_word_check;
  logic [             63:0] bitmap_word_data;
  logic                     bitmap_correctable;
  logic                     bitmap_uncorrectable;
  logic                     unpacker_idle;

  // Writes and reads never meet: a page's bitmap is written before its first
  // value line, and the next page's waits until this one is unpacked.
  if (NULL_BITMAP) begin : g_bitmap
    logic        [BITMAP_STORED_W-1:0]                             encoded;
    logic        [BITMAP_STORED_W-1:0]                             inject_mask;
    logic        [BITMAP_STORED_W-1:0]                             stored;
    logic        [   BITMAP_WORDS-1:0][rh_ram_pkg::ECC_CODE_W-1:0] stored_words;
    logic                                                          word_corrected;
    logic                                                          word_uncorrectable;
    logic                                                          correctable_q;
    logic                                                          uncorrectable_q;
    logic                                                          unused_read_valid;

    for (genvar word = 0; word < BITMAP_WORDS; word++) begin : g_encode
      rh_secded_enc u_enc (
          .data    (bitmap_write_data[word*rh_ram_pkg::ECC_DATA_W+:rh_ram_pkg::ECC_DATA_W]),
          .codeword(encoded[word*rh_ram_pkg::ECC_CODE_W+:rh_ram_pkg::ECC_CODE_W])
      );
    end

    always_comb begin
      inject_mask = '0;
      inject_mask[rh_ram_pkg::INJECT_FIRST_BIT] = bitmap_write &&
          (bitmap_inject.single_bit || bitmap_inject.double_bit);
      inject_mask[rh_ram_pkg::INJECT_SECOND_BIT] = bitmap_write && bitmap_inject.double_bit;
    end

    // The unpacker keeps its bitmap line in the buffer output, so the
    // scrubber waits until the unpacker is idle.
    rh_ram_codeword #(
        .DATA_W(AXI_DATA_W),
        .DEPTH (BITMAP_LINES),
        .MEMORY(MEM_BITMAP)
    ) u_bitmap (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (bitmap_write || bitmap_read),
        .write      (bitmap_write),
        .address    (bitmap_write ? bitmap_write_address : bitmap_read_address),
        .write_data (encoded ^ inject_mask),
        .read_hold  (!unpacker_idle),
        .scrub      (scrub),
        .scrub_event(scrub_event),
        .read_valid (unused_read_valid),
        .read_data  (stored)
    );

    assign stored_words = stored;

    rh_secded_dec u_dec (
        .codeword     (stored_words[bitmap_word]),
        .data         (bitmap_word_data),
        .corrected    (word_corrected),
        .uncorrectable(word_uncorrectable)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        correctable_q   <= 1'b0;
        uncorrectable_q <= 1'b0;
      end else begin
        correctable_q   <= bitmap_word_check && word_corrected && !flush;
        uncorrectable_q <= bitmap_word_check && word_uncorrectable && !flush;
      end
    end

    assign bitmap_inject_taken  = inject_mask[rh_ram_pkg::INJECT_FIRST_BIT];
    assign bitmap_correctable   = correctable_q;
    assign bitmap_uncorrectable = uncorrectable_q;

  end else begin : g_no_bitmap
    // The row identifier column ignores nulls, so its bitmap lines are dropped.
    logic unused_bitmap;
    assign unused_bitmap = ^{bitmap_write, bitmap_write_address, bitmap_write_data, bitmap_read,
                             bitmap_read_address, bitmap_word, bitmap_word_check, scrub,
                             bitmap_inject};
    assign bitmap_inject_taken = 1'b0;
    assign scrub_event = '0;
    assign bitmap_word_data = '0;
    assign bitmap_correctable = 1'b0;
    assign bitmap_uncorrectable = 1'b0;
  end

  assign ras_parity        = parser_parity_error;
  assign ras_queue_parity  = queue_parity_error;
  assign ras_window_parity = window_parity_error;
  assign ras_correctable   = bitmap_correctable;
  assign ras_uncorrectable = bitmap_uncorrectable;

  // ==========================================================================
  // UNPACKER AND QUEUE
  // ==========================================================================
  logic                       out_valid;
  logic [          3:0]       out_count;
  logic [ROW_LANES-1:0][63:0] out_values;
  logic [ROW_LANES-1:0]       out_nulls;
  logic                       queue_room;

  rh_page_unpacker #(
      .BITMAP_LINES(BITMAP_LINES)
  ) u_unpacker (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .start              (start),
      .start_signed       (start_signed),
      .start_ignore_nulls (start_ignore_nulls),
      .value_valid        (value_valid),
      .value_ready        (value_ready),
      .value_data         (value_data),
      .value_last         (value_last),
      .info_valid         (info_valid),
      .info_pop           (info_pop),
      .info_rows          (info_rows),
      .info_width         (info_width),
      .info_bitmap        (info_bitmap),
      .info_empty         (info_empty),
      .info_address       (info_address),
      .page_address       (unpack_page_address),
      .parity_error       (window_parity_error),
      .bitmap_read        (bitmap_read),
      .bitmap_read_address(bitmap_read_address),
      .bitmap_word        (bitmap_word),
      .bitmap_word_check  (bitmap_word_check),
      .bitmap_word_data   (bitmap_word_data),
      .out_valid          (out_valid),
      .out_count          (out_count),
      .out_values         (out_values),
      .out_nulls          (out_nulls),
      .queue_room         (queue_room),
      .idle               (unpacker_idle)
  );

  rh_page_value_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .push_valid  (out_valid),
      .push_count  (out_count),
      .push_values (out_values),
      .push_nulls  (out_nulls),
      .inject_single(queue_inject.single_bit),
      .inject_double(queue_inject.double_bit),
      .inject_taken (queue_inject_taken),
      .pop_count   (pop_count),
      .pop_values  (pop_values),
      .pop_nulls   (pop_nulls),
      .count       (count),
      .room        (queue_room),
      .parity_error(queue_parity_error)
  );

  // ==========================================================================
  // STATUS
  // ==========================================================================
  logic        started_q;
  logic        error_q;
  logic  [7:0] error_code_q;
  addr_t       error_address_q;
  logic        corrected_q;
  logic        new_error;
  logic  [7:0] new_code;
  addr_t       new_address;

  always_comb begin
    new_error = 1'b1;
    new_code = parser_error_code;
    new_address = parser_error_address;
    if (parser_error_valid) begin
      new_code = parser_error_code;
    end else if (check_valid && check_fail) begin
      new_code = CC_PAGE_ERROR;
      new_address = check_page_address;
    end else if (bitmap_uncorrectable || queue_parity_error || window_parity_error) begin
      new_code = CC_ECC_ERROR;
      new_address = unpack_page_address;
    end else begin
      new_error = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      error_q     <= 1'b0;
      corrected_q <= 1'b0;
    end else if (flush) begin
      started_q   <= 1'b0;
      error_q     <= 1'b0;
      corrected_q <= 1'b0;
    end else begin
      if (start) begin
        started_q   <= 1'b1;
        corrected_q <= 1'b0;
      end
      if (new_error && started_q) begin
        error_q <= 1'b1;
      end
      if (bitmap_correctable) begin
        corrected_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (new_error && !error_q) begin
      error_code_q    <= new_code;
      error_address_q <= new_address;
    end
  end

  assign error_valid = error_q;
  assign error_code = error_code_q;
  assign error_address = error_address_q;
  assign corrected = corrected_q;

  // Every line is walked, every CRC is checked and every value is queued.
  // The start input is left out, because a column is flushed between jobs,
  // so started_q is clear when it starts. Parser errors that need a line
  // taken are left out too, because no line is taken once every line is done.
  assign ended = started_q && lines_done && !info_pending && !header_checking
                 && !crc_busy && unpacker_idle && !error_q && !parser_error_untaken
                 && !(check_valid && check_fail) && !bitmap_uncorrectable && !queue_parity_error
                 && !window_parity_error;

  logic unused_signals;
  assign unused_signals = ^{info_count};

endmodule

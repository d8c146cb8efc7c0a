// Page and record decoder: reads one side's columns and zips them into rows.
module rh_page_decoder
  import rh_pkg::*;
#(
    parameter int unsigned LINE_BUFFER_LINES = 16,
    parameter int unsigned BITMAP_LINES      = 64,
    parameter int unsigned QUEUE_DEPTH       = 32
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Sequencer
    input  logic                           seq_dec_cmd_valid,
    output logic                           dec_seq_cmd_ready,
    input  dec_cmd_t                       seq_dec_cmd,
    input  logic                           seq_dec_abort,
    output logic                           dec_seq_done_valid,
    output unit_done_t                     dec_seq_done,
    // Read engine
    output logic       [NUM_DEC_PORTS-1:0] dec_rd_cmd_valid,
    input  logic       [NUM_DEC_PORTS-1:0] rd_dec_cmd_ready,
    output rd_cmd_t    [NUM_DEC_PORTS-1:0] dec_rd_cmd,
    input  logic                           rd_dec_data_valid,
    input  rd_data_t                       rd_dec_data,
    output logic       [NUM_DEC_PORTS-1:0] dec_rd_ready,
    // Rows
    output logic                           dec_row_valid,
    input  logic                           row_dec_ready,
    output row_beat_t                      dec_row_beat,
    // RAS
    output ras_event_t                     dec_ras_event,
    input  ras_scrub_t                     ras_dec_scrub,
    output ras_event_t [NUM_COLUMNS-1:0]   dec_ras_scrub_event,
    input  ras_inject_t                    ras_dec_inject_bitmap,
    input  ras_inject_t                    ras_dec_inject_queue,
    output logic                           dec_ras_inject_taken_bitmap,
    output logic                           dec_ras_inject_taken_queue
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned LINE_COUNT_W = $clog2(LINE_BUFFER_LINES + 1);
  localparam int unsigned COLUMN_W = $clog2(NUM_COLUMNS);
  localparam int unsigned BITMAP_ADDR_W = $clog2(BITMAP_LINES);
  localparam int unsigned PORT_W = $clog2(NUM_DEC_PORTS);
  localparam int unsigned CHUNK_LINES_W = 31;  // lines per read command, at most 2^31
  localparam int unsigned CHUNK_BYTES_W = CHUNK_LINES_W + LINE_OFFSET_W;
  localparam int unsigned RECORD_WORD_W = 3;
  localparam int unsigned NULL_WIDTH = 8;
  localparam int unsigned WORD_WIDTH = 64;

  // FIFO numbers of MEMORY 5 events, above the columns' line buffer and
  // page description numbers 0 to 3
  localparam int unsigned FIFO_PREFETCH = NUM_COLUMNS;
  localparam int unsigned FIFO_WINDOW = 2 * NUM_COLUMNS;
  localparam int unsigned FIFO_KEY_STORE = 3 * NUM_COLUMNS;

  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_CHECK,
    DEC_SUM,
    DEC_VERIFY,
    DEC_RUN,
    DEC_ERROR_TAIL
  } dec_e;

  dec_e     state_q;
  dec_cmd_t cmd_q;
  logic     running_q;
  logic     active_q;

  // ==========================================================================
  // COMMAND
  // ==========================================================================
  logic     cmd_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign dec_seq_cmd_ready = running_q && (state_q == DEC_IDLE) && !seq_dec_abort;
  assign cmd_take = seq_dec_cmd_valid && dec_seq_cmd_ready;

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_q <= seq_dec_cmd;
    end
  end

  // ==========================================================================
  // COLUMN CHECKS
  // ==========================================================================
  // Three cycles: partial and digit sums, then the high sum, then the compares.
  job_config_t                   config_word;
  logic                          records;
  logic                          side_nulls;
  logic                          side_rowid;
  logic        [NUM_COLUMNS-1:0] present;
  logic        [           63:0] length0;
  logic        [           63:0] length1;

  assign config_word = cmd_q.config_word;
  assign records = cmd_q.side ? config_word.side_b_records : config_word.side_a_records;
  assign side_nulls = cmd_q.side ? config_word.side_b_nulls : config_word.side_a_nulls;
  assign side_rowid = cmd_q.side ? config_word.side_b_rowid_col : config_word.side_a_rowid_col;
  assign length0 = cmd_q.columns[COL_KEY0].length;
  assign length1 = cmd_q.columns[COL_KEY1].length;

  always_comb begin
    present = '0;
    present[COL_KEY0] = 1'b1;
    if (records) begin
      present[COL_KEY1] = side_nulls;
    end else begin
      present[COL_KEY1] = config_word.key1_enable;
      present[COL_ROWID] = side_rowid;
      present[COL_FILTER] = (cmd_q.opcode == OP_FILTER) && (cmd_q.columns[COL_FILTER].length != '0);
    end
  end

  // Base-4 digit sum, congruent to its argument mod 3, added as a five-level tree
  function automatic logic [6:0] digit_sum(input logic [63:0] value);
    logic [6:0] partial[32];
    for (int digit = 0; digit < 32; digit++) begin
      partial[digit] = 7'(value[2*digit+:2]);
    end
    for (int count = 16; count >= 1; count = count / 2) begin
      for (int index = 0; index < count; index++) begin
        partial[index] = partial[2*index] + partial[2*index+1];
      end
    end
    digit_sum = partial[0];
  endfunction

  function automatic logic divisible_by_three(input logic [6:0] value);
    logic [3:0] folded;
    folded = 4'(value[1:0]) + 4'(value[3:2]) + 4'(value[5:4]) + 4'(value[6]);
    divisible_by_three = (folded == 4'd0) || (folded == 4'd3) || (folded == 4'd6)
                         || (folded == 4'd9);
  endfunction

  logic [NUM_COLUMNS-1:0] present_q;
  logic [NUM_COLUMNS-1:0] misaligned_q;
  logic                   record_words_q;
  logic [            6:0] word_digits_q;
  logic [           32:0] null_bytes_low_q;
  logic [           63:0] null_check_length_q;
  logic [          63:32] null_high_a_q;
  logic [          63:32] null_high_b_q;
  logic                   null_overflow_q;
  logic                   length_bad_q;

  always_ff @(posedge clk) begin
    if (state_q == DEC_CHECK) begin
      present_q <= present;
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        misaligned_q[column] <= present[column]
            && (cmd_q.columns[column].address[LINE_OFFSET_W-1:0] != '0);
      end
      record_words_q <= config_word.key1_enable;
      word_digits_q  <= digit_sum({3'b000, length0[63:RECORD_WORD_W]});
      if (records) begin
        length_bad_q <= config_word.key1_enable ? (length0[2:0] != '0) : (length0[3:0] != '0);
      end else begin
        length_bad_q <= 1'b0;
        for (int column = 0; column < NUM_COLUMNS; column++) begin
          if (present[column] && (cmd_q.columns[column].length[LINE_OFFSET_W-1:0] != '0)) begin
            length_bad_q <= 1'b1;
          end
        end
      end
      // Null array length times the record size must equal the record length.
      if (config_word.key1_enable) begin
        null_bytes_low_q <= {1'b0, length1[27:0], 4'b0000} + {1'b0, length1[28:0], 3'b000};
        null_high_a_q <= length1[59:28];
        null_high_b_q <= length1[60:29];
        null_overflow_q <= (length1[63:59] != '0);
      end else begin
        null_bytes_low_q <= {1'b0, length1[27:0], 4'b0000};
        null_high_a_q <= length1[59:28];
        null_high_b_q <= '0;
        null_overflow_q <= (length1[63:60] != '0);
      end
      null_check_length_q <= length0;
    end
  end

  logic         desc_error;
  logic  [31:0] null_high;
  logic         null_mismatch;
  addr_t        desc_error_address;

  assign null_high = null_high_a_q + null_high_b_q + 32'(null_bytes_low_q[32]);

  // The high half of the product is added a cycle after the low half.
  logic null_low_equal_q;
  logic null_high_equal_q;

  always_ff @(posedge clk) begin
    if (state_q == DEC_SUM) begin
      null_low_equal_q  <= (null_bytes_low_q[31:0] == null_check_length_q[31:0]);
      null_high_equal_q <= (null_high == null_check_length_q[63:32]);
    end
  end

  assign null_mismatch = records && side_nulls
      && (null_overflow_q || !null_low_equal_q || !null_high_equal_q);

  always_comb begin
    desc_error = (|misaligned_q) || length_bad_q || null_mismatch
                 || (records && record_words_q && !divisible_by_three(word_digits_q));
    desc_error_address = cmd_q.columns[COL_KEY0].address[AXI_ADDR_W-1:0];
    for (int column = NUM_COLUMNS - 1; column >= 0; column--) begin
      if (misaligned_q[column]) begin
        desc_error_address = cmd_q.columns[column].address[AXI_ADDR_W-1:0];
      end
    end
  end

  // ==========================================================================
  // COLUMN SETUP
  // ==========================================================================
  logic                         column_start;
  logic [NUM_COLUMNS-1:0]       start_raw;
  logic [NUM_COLUMNS-1:0][63:0] start_raw_count;
  logic [NUM_COLUMNS-1:0][ 6:0] start_raw_width;
  logic [NUM_COLUMNS-1:0][63:0] start_lines;
  logic [NUM_COLUMNS-1:0]       start_signed;
  logic [NUM_COLUMNS-1:0]       start_ignore_nulls;

  assign column_start = (state_q == DEC_VERIFY) && !desc_error && !seq_dec_abort;

  // The line counts are rounded up a cycle before the start, because the
  // incrementer's carry chain is as long as the counts are wide.
  logic [NUM_COLUMNS-1:0][63:0] start_lines_q;

  always_ff @(posedge clk) begin
    if (state_q == DEC_SUM) begin
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        logic [63:0] length;
        length = cmd_q.columns[column].length;
        start_lines_q[column] <= present_q[column]
            ? ({6'b0, length[63:LINE_OFFSET_W]} + 64'(length[LINE_OFFSET_W-1:0] != '0)) : '0;
      end
    end
  end

  assign start_lines = start_lines_q;

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      logic [63:0] length;
      length = cmd_q.columns[column].length;
      start_raw[column] = records;
      start_raw_count[column] = (column == COL_KEY0) ? {3'b000, length[63:RECORD_WORD_W]} : length;
      start_raw_width[column] = (column == COL_KEY0) ? 7'(WORD_WIDTH) : 7'(NULL_WIDTH);
      start_ignore_nulls[column] = records || (column == COL_ROWID);
    end
    start_signed[COL_KEY0]   = !records && config_word.key0_signed;
    start_signed[COL_KEY1]   = !records && config_word.key1_signed;
    start_signed[COL_ROWID]  = 1'b0;
    start_signed[COL_FILTER] = !records && config_word.filter_signed;
  end

  // ==========================================================================
  // READ COMMANDS
  // ==========================================================================
  logic  [NUM_COLUMNS-1:0]       issue_pending_q;
  logic  [NUM_COLUMNS-1:0][63:0] issue_lines_q;
  addr_t [NUM_COLUMNS-1:0]       issue_address_q;
  logic                          stop_issue;

  always_comb begin
    dec_rd_cmd_valid = '0;
    dec_rd_cmd = '0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      logic [PORT_W-1:0] port;
      port = {cmd_q.side, COLUMN_W'(column)};
      dec_rd_cmd_valid[port] = issue_pending_q[column];
      dec_rd_cmd[port].stream = STREAM_W'(STREAM_SIDE_A) + STREAM_W'(port);
      dec_rd_cmd[port].job = cmd_q.job;
      dec_rd_cmd[port].address = issue_address_q[column];
      dec_rd_cmd[port].lines = (issue_lines_q[column][63:CHUNK_LINES_W] != '0)
          ? (32'd1 << CHUNK_LINES_W) : issue_lines_q[column][31:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pending_q <= '0;
    end else if (stop_issue) begin
      issue_pending_q <= '0;
    end else if (column_start) begin
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        issue_pending_q[column] <= present_q[column] && (start_lines[column] != '0);
      end
    end else begin
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        if (rd_dec_cmd_ready[{cmd_q.side, COLUMN_W'(column)}] && issue_pending_q[column]) begin
          issue_pending_q[column] <= (issue_lines_q[column][63:CHUNK_LINES_W] > 33'd1)
              || ((issue_lines_q[column][63:CHUNK_LINES_W] == 33'd1)
                  && (issue_lines_q[column][CHUNK_LINES_W-1:0] != '0));
        end
      end
    end
  end

  // Long columns go out in chunks of 2^31 lines.
  always_ff @(posedge clk) begin
    if (column_start) begin
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        issue_lines_q[column]   <= start_lines[column];
        issue_address_q[column] <= cmd_q.columns[column].address[AXI_ADDR_W-1:0];
      end
    end else begin
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        if (rd_dec_cmd_ready[{cmd_q.side, COLUMN_W'(column)}] && issue_pending_q[column]) begin
          issue_lines_q[column][63:CHUNK_LINES_W] <= issue_lines_q[column][63:CHUNK_LINES_W] - 1'b1;
          issue_address_q[column][AXI_ADDR_W-1:CHUNK_BYTES_W]
              <= issue_address_q[column][AXI_ADDR_W-1:CHUNK_BYTES_W] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // READ DATA
  // ==========================================================================
  logic                  line_valid_q;
  logic     [PORT_W-1:0] line_port_q;
  job_tag_t              line_job_q;
  line_t                 line_data_q;
  logic                  line_error_q;
  logic                  line_poison_q;
  logic                  line_ours;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= 1'b0;
    end else begin
      line_valid_q <= rd_dec_data_valid
          && (rd_dec_data.stream >= STREAM_W'(STREAM_SIDE_A))
          && (rd_dec_data.stream < STREAM_W'(STREAM_SIDE_A + NUM_DEC_PORTS));
    end
  end

  always_ff @(posedge clk) begin
    if (rd_dec_data_valid) begin
      line_port_q   <= PORT_W'(rd_dec_data.stream - STREAM_W'(STREAM_SIDE_A));
      line_job_q    <= rd_dec_data.job;
      line_data_q   <= rd_dec_data.data;
      line_error_q  <= rd_dec_data.error;
      line_poison_q <= rd_dec_data.poison;
    end
  end

  // Lines of another job, side or an absent column are dropped.
  // A line taken in an abort cycle is counted as stale by the column flush, so
  // the abort input never reaches dec_rd_ready.
  assign line_ours = line_valid_q && active_q && (line_port_q[PORT_W-1] == cmd_q.side)
                     && (line_job_q == cmd_q.job);

  // ==========================================================================
  // COLUMNS
  // ==========================================================================
  logic                                             column_flush;
  logic  [NUM_COLUMNS-1:0]                          column_line_ready;
  logic  [NUM_COLUMNS-1:0][              3:0]       column_pop;
  logic  [NUM_COLUMNS-1:0][    ROW_LANES-1:0][63:0] column_values;
  logic  [NUM_COLUMNS-1:0][    ROW_LANES-1:0]       column_nulls;
  logic  [NUM_COLUMNS-1:0][QUEUE_COUNT_W-1:0]       column_count;
  logic  [NUM_COLUMNS-1:0]                          column_ended;
  logic  [NUM_COLUMNS-1:0]                          column_error;
  logic  [NUM_COLUMNS-1:0][              7:0]       column_error_code;
  addr_t [NUM_COLUMNS-1:0]                          column_error_address;
  addr_t [NUM_COLUMNS-1:0]                          column_page_address;
  logic  [NUM_COLUMNS-1:0]                          column_corrected;
  logic  [NUM_COLUMNS-1:0]                          column_parity;
  logic  [NUM_COLUMNS-1:0]                          column_queue_parity;
  logic  [NUM_COLUMNS-1:0]                          column_window_parity;
  logic  [NUM_COLUMNS-1:0]                          column_correctable;
  logic  [NUM_COLUMNS-1:0]                          column_uncorrectable;

  // ==========================================================================
  // LINE BUFFER
  // ==========================================================================
  logic  [NUM_COLUMNS-1:0]                          buffer_push;
  logic  [NUM_COLUMNS-1:0]                          buffer_valid;
  logic  [NUM_COLUMNS-1:0]                          buffer_ready;
  line_t [NUM_COLUMNS-1:0]                          buffer_data;
  logic  [NUM_COLUMNS-1:0][             31:0]       buffer_crc_term;
  logic  [NUM_COLUMNS-1:0]                          buffer_error;
  logic  [NUM_COLUMNS-1:0]                          buffer_parity_error;
  logic  [NUM_COLUMNS-1:0][ LINE_COUNT_W-1:0]       buffer_count;
  logic                                             buffer_correctable;
  logic                                             buffer_uncorrectable;
  logic  [   COLUMN_W-1:0]                          buffer_ras_column;
  logic  [NUM_COLUMNS-1:0]                          buffer_corrected_q;

  ras_event_t line_scrub_event;

  rh_page_line_buffer #(
      .COLUMN_LINES(LINE_BUFFER_LINES)
  ) u_line_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (column_flush),
      .push_valid       (|buffer_push),
      .push_column      (line_port_q[COLUMN_W-1:0]),
      .push_data        (line_data_q),
      .pop_valid        (buffer_valid),
      .pop_ready        (buffer_ready),
      .pop_data         (buffer_data),
      .pop_crc_term     (buffer_crc_term),
      .pop_error        (buffer_error),
      .pop_parity_error (buffer_parity_error),
      .count            (buffer_count),
      .ras_correctable  (buffer_correctable),
      .ras_uncorrectable(buffer_uncorrectable),
      .ras_column       (buffer_ras_column),
      .scrub            (ras_dec_scrub),
      .scrub_event      (line_scrub_event)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_corrected_q <= '0;
    end else if (column_start) begin
      buffer_corrected_q <= '0;
    end else if (buffer_correctable) begin
      buffer_corrected_q[buffer_ras_column] <= 1'b1;
    end
  end

  // One armed flip per memory, taken by the first column to write
  logic [NUM_COLUMNS-1:0] bitmap_inject_taken;
  logic [NUM_COLUMNS-1:0] queue_inject_taken;

  assign dec_ras_inject_taken_bitmap = bitmap_inject_taken != '0;
  assign dec_ras_inject_taken_queue  = queue_inject_taken != '0;

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : g_column
    ras_event_t  column_scrub_event;
    ras_inject_t column_bitmap_inject;
    ras_inject_t column_queue_inject;

    // A lower column that writes in the same cycle takes the flip first
    if (column == 0) begin : g_first
      assign column_bitmap_inject = ras_dec_inject_bitmap;
      assign column_queue_inject  = ras_dec_inject_queue;
    end else begin : g_next
      assign column_bitmap_inject = bitmap_inject_taken[column-1] ? '0
                                    : g_column[column-1].column_bitmap_inject;
      assign column_queue_inject  = queue_inject_taken[column-1] ? '0
                                    : g_column[column-1].column_queue_inject;
    end

    rh_page_column #(
        .LINE_CAPACITY(LINE_BUFFER_LINES),
        .BITMAP_LINES (BITMAP_LINES),
        .QUEUE_DEPTH  (QUEUE_DEPTH),
        .NULL_BITMAP  (column != COL_ROWID)
    ) u_column (
        .clk(clk),
        .rst_n(rst_n),
        .flush(column_flush),
        .start(column_start && present_q[column]),
        .start_raw(start_raw[column]),
        .start_raw_count(start_raw_count[column]),
        .start_raw_width(start_raw_width[column]),
        .start_address(cmd_q.columns[column].address[AXI_ADDR_W-1:0]),
        .start_lines(start_lines[column]),
        .start_signed(start_signed[column]),
        .start_ignore_nulls(start_ignore_nulls[column]),
        .line_valid        (line_ours && (line_port_q[COLUMN_W-1:0] == COLUMN_W'(column))
                            && present_q[column]),
        .line_error(line_error_q),
        .line_poison(line_poison_q),
        .line_ready(column_line_ready[column]),
        .buffer_push(buffer_push[column]),
        .buffer_valid(buffer_valid[column]),
        .buffer_ready(buffer_ready[column]),
        .buffer_data(buffer_data[column]),
        .buffer_crc_term(buffer_crc_term[column]),
        .buffer_error(buffer_error[column]),
        .buffer_parity_error(buffer_parity_error[column]),
        .buffer_count(buffer_count[column]),
        .pop_count(column_pop[column]),
        .pop_values(column_values[column]),
        .pop_nulls(column_nulls[column]),
        .count(column_count[column]),
        .ended(column_ended[column]),
        .error_valid(column_error[column]),
        .error_code(column_error_code[column]),
        .error_address(column_error_address[column]),
        .last_page_address(column_page_address[column]),
        .corrected(column_corrected[column]),
        .ras_parity(column_parity[column]),
        .ras_queue_parity(column_queue_parity[column]),
        .ras_window_parity(column_window_parity[column]),
        .ras_correctable(column_correctable[column]),
        .ras_uncorrectable(column_uncorrectable[column]),
        .scrub(ras_dec_scrub),
        .scrub_event(column_scrub_event),
        .bitmap_inject(column_bitmap_inject),
        .bitmap_inject_taken(bitmap_inject_taken[column]),
        .queue_inject(column_queue_inject),
        .queue_inject_taken(queue_inject_taken[column])
    );

    // Log the column slot above the bitmap line. The row identifier column has no bitmap, so
    // its slot carries the line buffer's events.
    always_comb begin
      if (column == COL_ROWID) begin
        dec_ras_scrub_event[column] = line_scrub_event;
      end else begin
        dec_ras_scrub_event[column] = column_scrub_event;
        dec_ras_scrub_event[column].address = 24'({COLUMN_W'(column),
                                                   column_scrub_event.address[BITMAP_ADDR_W-1:0]});
      end
    end
  end

  always_comb begin
    dec_rd_ready = '1;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      if (active_q && present_q[column]) begin
        dec_rd_ready[{cmd_q.side, COLUMN_W'(column)}] = column_line_ready[column];
      end
    end
  end

  // ==========================================================================
  // ZIPPER
  // ==========================================================================
  logic                   zip_start;
  logic                   zip_idle;
  logic                   zip_error_end;
  logic                   zip_mismatch;
  logic                   zip_parity_error;
  logic [NUM_COLUMNS-1:0] zip_mismatch_short;
  logic                   zip_finished;
  logic                   zip_final_loaded;
  logic [           63:0] zip_rows;

  rh_page_zipper #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_zipper (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (seq_dec_abort),
      .start           (zip_start),
      .start_records   (records),
      .start_two_keys  (config_word.key1_enable),
      .start_present   (present_q),
      .start_rowid_base(cmd_q.rowid_base),
      .column_count    (column_count),
      .column_values   (column_values),
      .column_nulls    (column_nulls),
      .column_ended    (column_ended),
      .column_pop      (column_pop),
      .error_end       (zip_error_end),
      .dec_row_valid   (dec_row_valid),
      .row_dec_ready   (row_dec_ready),
      .dec_row_beat    (dec_row_beat),
      .mismatch        (zip_mismatch),
      .parity_error    (zip_parity_error),
      .mismatch_short  (zip_mismatch_short),
      .finished        (zip_finished),
      .final_loaded    (zip_final_loaded),
      .idle            (zip_idle),
      .rows            (zip_rows)
  );

  // ==========================================================================
  // ERRORS AND COMPLETION
  // ==========================================================================
  logic        run_error;
  logic  [7:0] run_error_code;
  addr_t       run_error_address;

  always_comb begin
    run_error = 1'b0;
    run_error_code = CC_PAGE_ERROR;
    run_error_address = '0;
    for (int column = NUM_COLUMNS - 1; column >= 0; column--) begin
      if (zip_mismatch_short[column]) begin
        run_error = 1'b1;
        run_error_code = records ? CC_DESC_ERROR : CC_PAGE_ERROR;
        run_error_address = column_page_address[column];
      end
    end
    if (zip_parity_error) begin
      run_error = 1'b1;
      run_error_code = CC_ECC_ERROR;
      run_error_address = '0;
    end
    for (int column = NUM_COLUMNS - 1; column >= 0; column--) begin
      if (column_error[column] && present_q[column]) begin
        run_error = 1'b1;
        run_error_code = column_error_code[column];
        run_error_address = column_error_address[column];
      end
    end
    if (zip_final_loaded) begin
      run_error = 1'b0;
    end
  end

  // The read engine's end-of-command flag is not used because lines are counted.
  logic unused_signals;
  assign unused_signals = ^{zip_mismatch, rd_dec_data.last, config_word};

  // A descriptor error starts the zipper straight into its error beat.
  assign zip_start = (state_q == DEC_VERIFY) && !seq_dec_abort;
  assign zip_error_end = ((state_q == DEC_VERIFY) && desc_error)
                         || ((state_q == DEC_RUN) && run_error);
  assign stop_issue = seq_dec_abort || ((state_q == DEC_RUN) && (run_error || zip_finished));

  // The columns and the line buffer are flushed a cycle after the decision,
  // which keeps the zipper checks off their wide clears and the RAM write
  // path. Lines of the ending job are already dropped by then, because
  // active_q has fallen, and the next job cannot start its columns for three
  // more cycles.
  logic column_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_flush_q <= 1'b0;
    end else begin
      column_flush_q <= stop_issue;
    end
  end

  assign column_flush = column_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= DEC_IDLE;
      active_q <= 1'b0;
    end else if (seq_dec_abort) begin
      state_q  <= DEC_IDLE;
      active_q <= 1'b0;
    end else begin
      case (state_q)
        DEC_IDLE: begin
          if (cmd_take) begin
            state_q <= DEC_CHECK;
          end
        end
        DEC_CHECK: begin
          state_q <= DEC_SUM;
        end
        DEC_SUM: begin
          state_q <= DEC_VERIFY;
        end
        DEC_VERIFY: begin
          state_q  <= desc_error ? DEC_ERROR_TAIL : DEC_RUN;
          active_q <= !desc_error;
        end
        DEC_RUN: begin
          if (run_error) begin
            state_q  <= DEC_ERROR_TAIL;
            active_q <= 1'b0;
          end else if (zip_finished) begin
            state_q  <= DEC_IDLE;
            active_q <= 1'b0;
          end
        end
        DEC_ERROR_TAIL: begin
          if (zip_idle) begin
            state_q <= DEC_IDLE;
          end
        end
        default: state_q <= DEC_IDLE;
      endcase
    end
  end

  // Done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_seq_done_valid <= 1'b0;
    end else begin
      dec_seq_done_valid <= !seq_dec_abort && (zip_error_end || ((state_q == DEC_RUN) && zip_finished));
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == DEC_VERIFY) || (state_q == DEC_RUN)) begin
      dec_seq_done.code <= (state_q == DEC_VERIFY) ? CC_DESC_ERROR
                           : (run_error ? run_error_code : CC_SUCCESS);
      dec_seq_done.flags <= '0;
      dec_seq_done.flags[FLAG_CORRECTED] <= |((column_corrected | buffer_corrected_q) & present_q);
      dec_seq_done.rows_in <= (state_q == DEC_VERIFY) ? '0 : zip_rows;
      dec_seq_done.rows_out <= (state_q == DEC_VERIFY) ? '0 : zip_rows;
      dec_seq_done.error_address <= (state_q == DEC_VERIFY) ? desc_error_address
                                    : (run_error ? run_error_address : '0);
    end
  end

  // ==========================================================================
  // RAS
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_ras_event <= '0;
    end else begin
      dec_ras_event <= '0;
      for (int column = NUM_COLUMNS - 1; column >= 0; column--) begin
        if (column_correctable[column]) begin
          dec_ras_event.valid <= 1'b1;
          dec_ras_event.kind <= RAS_CORRECTABLE;
          dec_ras_event.unit <= UNIT_DECODER;
          dec_ras_event.memory <= MEM_BITMAP;
          dec_ras_event.address <= 24'(column);
        end
      end
      if (buffer_correctable) begin
        dec_ras_event.valid <= 1'b1;
        dec_ras_event.kind <= RAS_CORRECTABLE;
        dec_ras_event.unit <= UNIT_DECODER;
        dec_ras_event.memory <= MEM_FIFO;
        dec_ras_event.address <= 24'(buffer_ras_column);
      end
      if (buffer_uncorrectable) begin
        dec_ras_event.valid <= 1'b1;
        dec_ras_event.kind <= RAS_UNCORRECTABLE;
        dec_ras_event.unit <= UNIT_DECODER;
        dec_ras_event.memory <= MEM_FIFO;
        dec_ras_event.address <= 24'(buffer_ras_column);
      end
      // Datapath FIFO parity, the lowest FIFO number last
      if (zip_parity_error) begin
        dec_ras_event.valid <= 1'b1;
        dec_ras_event.kind <= RAS_PARITY;
        dec_ras_event.unit <= UNIT_DECODER;
        dec_ras_event.memory <= MEM_FIFO;
        dec_ras_event.address <= 24'(FIFO_KEY_STORE);
      end
      for (int column = NUM_COLUMNS - 1; column >= 0; column--) begin
        if (column_window_parity[column]) begin
          dec_ras_event.valid <= 1'b1;
          dec_ras_event.kind <= RAS_PARITY;
          dec_ras_event.unit <= UNIT_DECODER;
          dec_ras_event.memory <= MEM_FIFO;
          dec_ras_event.address <= 24'(FIFO_WINDOW + column);
        end
      end
      for (int column = NUM_COLUMNS - 1; column >= 0; column--) begin
        if (buffer_parity_error[column]) begin
          dec_ras_event.valid <= 1'b1;
          dec_ras_event.kind <= RAS_PARITY;
          dec_ras_event.unit <= UNIT_DECODER;
          dec_ras_event.memory <= MEM_FIFO;
          dec_ras_event.address <= 24'(FIFO_PREFETCH + column);
        end
      end
      for (int column = NUM_COLUMNS - 1; column >= 0; column--) begin
        if (column_parity[column] || column_queue_parity[column] ||
            column_uncorrectable[column]) begin
          dec_ras_event.valid <= 1'b1;
          dec_ras_event.kind <= column_uncorrectable[column] ? RAS_UNCORRECTABLE : RAS_PARITY;
          dec_ras_event.unit <= UNIT_DECODER;
          dec_ras_event.memory <= column_uncorrectable[column] ? MEM_BITMAP :
              (column_queue_parity[column] ? MEM_VALUE_QUEUE : MEM_FIFO);
          dec_ras_event.address <= 24'(column);
        end
      end
    end
  end

endmodule

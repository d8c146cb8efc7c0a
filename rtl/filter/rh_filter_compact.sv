// Compaction of selected rows into full record beats and null array beats.
module rh_filter_compact
  import rh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Job settings, held from the job's start to its end
    input logic two_keys,
    input logic with_nulls,

    // Rows with their selection
    input  logic                 in_valid,
    output logic                 in_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Lane valid bits and the beat flags are the unit's concern.
    input  row_beat_t            in_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ROW_LANES-1:0] in_select,

    // No more rows, so short last beats may leave
    input  logic drain,
    output logic empty,

    // Record words, eight to a beat
    output logic      record_valid,
    input  logic      record_ready,
    output wr_bytes_t record_bytes,

    // Null bytes, 64 to a beat
    output logic      null_valid,
    input  logic      null_ready,
    output wr_bytes_t null_bytes,

    // A beat taken a cycle ago failed its parity
    output logic record_parity_error,
    output logic null_parity_error
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned NULL_W = 8;
  localparam int unsigned RANK_W = $clog2(ROW_LANES);
  localparam int unsigned COUNT_W = $clog2(ROW_LANES + 1);
  localparam int unsigned MAX_WORDS = ROW_LANES * MAX_RECORD_BYTES / 8;  // 24 words
  localparam int unsigned WORD_COUNT_W = $clog2(MAX_WORDS + 1);
  localparam int unsigned LINE_WORDS = LINE_BYTES / 8;
  localparam int unsigned RECORD_DEPTH = 64;  // words, eight beats
  localparam int unsigned NULL_DEPTH = 128;  // bytes, two beats

  typedef struct packed {
    logic   key1_null;
    logic   key0_null;
    rowid_t rowid;
    key_t   key1;
    key_t   key0;
  } lane_record_t;

  // ==========================================================================
  // STAGE 1: RANKS
  // ==========================================================================
  logic                                   valid_s1_q;
  lane_record_t [ROW_LANES-1:0]           lanes_s1_q;
  logic         [ROW_LANES-1:0]           select_s1_q;
  logic         [ROW_LANES-1:0][RANK_W-1:0] rank_s1_q;
  logic         [  COUNT_W-1:0]           count_s1_q;
  logic         [ROW_LANES-1:0][RANK_W-1:0] rank;
  logic         [  COUNT_W-1:0]           count;
  logic                                   load_s1;
  logic                                   load_s2;

  always_comb begin
    count = '0;
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      rank[lane] = RANK_W'(count);
      count      = count + COUNT_W'(in_select[lane]);
    end
  end

  assign in_ready = !valid_s1_q || load_s2;
  assign load_s1  = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else if (clear) begin
      valid_s1_q <= 1'b0;
    end else if (in_ready) begin
      valid_s1_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s1) begin
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        lanes_s1_q[lane].key0      <= in_beat.rows[lane].key0;
        lanes_s1_q[lane].key1      <= two_keys ? in_beat.rows[lane].key1 : '0;
        lanes_s1_q[lane].rowid     <= in_beat.rows[lane].rowid;
        lanes_s1_q[lane].key0_null <= in_beat.rows[lane].key0_null;
        lanes_s1_q[lane].key1_null <= two_keys && in_beat.rows[lane].key1_null;
      end
      select_s1_q <= in_select;
      rank_s1_q   <= rank;
      count_s1_q  <= count;
    end
  end

  // ==========================================================================
  // STAGE 2: PACKED WORDS AND NULL BYTES
  // ==========================================================================
  logic                                        valid_s2_q;
  logic         [MAX_WORDS-1:0][WORD_W-1:0]    words_s2_q;
  logic         [WORD_COUNT_W-1:0]             word_count_s2_q;
  logic         [ROW_LANES-1:0][NULL_W-1:0]    null_s2_q;
  logic         [  COUNT_W-1:0]                null_count_s2_q;
  lane_record_t [ROW_LANES-1:0]                packed_records;
  logic         [MAX_WORDS-1:0][WORD_W-1:0]    words;
  logic                                        take_s2;
  logic                                        record_in_ready;
  logic                                        null_in_ready;
  logic                                        drain_buffers;

  // Record r comes from the selected lane of rank r.
  always_comb begin
    for (int slot = 0; slot < ROW_LANES; slot++) begin
      packed_records[slot] = '0;
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        if (select_s1_q[lane] && (rank_s1_q[lane] == RANK_W'(slot))) begin
          packed_records[slot] = packed_records[slot] | lanes_s1_q[lane];
        end
      end
    end
  end

  // Records of two or three words: key 0, key 1 when present, row identifier
  always_comb begin
    words = '0;
    for (int slot = 0; slot < ROW_LANES; slot++) begin
      if (two_keys) begin
        words[3*slot]   = packed_records[slot].key0;
        words[3*slot+1] = packed_records[slot].key1;
        words[3*slot+2] = packed_records[slot].rowid;
      end else begin
        words[2*slot]   = packed_records[slot].key0;
        words[2*slot+1] = packed_records[slot].rowid;
      end
    end
  end

  // The buffers let their short last beats go only after the stages above
  // have emptied.
  assign drain_buffers = drain && !valid_s1_q && !valid_s2_q;
  assign take_s2 = valid_s2_q && record_in_ready && (!with_nulls || null_in_ready);
  assign load_s2 = valid_s1_q && (!valid_s2_q || take_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else if (clear) begin
      valid_s2_q <= 1'b0;
    end else if (!valid_s2_q || take_s2) begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s2) begin
      words_s2_q      <= words;
      word_count_s2_q <= two_keys ? WORD_COUNT_W'(3 * count_s1_q) : WORD_COUNT_W'(2 * count_s1_q);
      for (int slot = 0; slot < ROW_LANES; slot++) begin
        null_s2_q[slot] <= {6'd0, packed_records[slot].key1_null, packed_records[slot].key0_null};
      end
      null_count_s2_q <= count_s1_q;
    end
  end

  // ==========================================================================
  // RECORD BUFFER
  // ==========================================================================
  logic                               record_empty;
  logic [LINE_WORDS-1:0][WORD_W-1:0]  record_words;
  logic [$clog2(LINE_WORDS+1)-1:0]    record_word_count;

  rh_filter_gather #(
      .ITEM_W   (WORD_W),
      .IN_ITEMS (MAX_WORDS),
      .OUT_ITEMS(LINE_WORDS),
      .DEPTH    (RECORD_DEPTH)
  ) u_record_gather (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .in_valid      (valid_s2_q && (!with_nulls || null_in_ready)),
      .in_ready      (record_in_ready),
      .in_items      (words_s2_q),
      .in_count      (word_count_s2_q),
      .drain         (drain_buffers),
      .out_valid     (record_valid),
      .out_ready     (record_ready),
      .out_items     (record_words),
      .out_count     (record_word_count),
      .empty         (record_empty),
      .parity_error_q(record_parity_error)
  );

  always_comb begin
    record_bytes       = '0;
    record_bytes.data  = record_words;
    record_bytes.count = WR_COUNT_W'(record_word_count) << 3;
  end

  // ==========================================================================
  // NULL BUFFER
  // ==========================================================================
  logic                                  null_empty;
  logic [LINE_BYTES-1:0][NULL_W-1:0]     null_line;
  logic [$clog2(LINE_BYTES+1)-1:0]       null_line_count;
  logic                                  null_out_valid;

  rh_filter_gather #(
      .ITEM_W   (NULL_W),
      .IN_ITEMS (ROW_LANES),
      .OUT_ITEMS(LINE_BYTES),
      .DEPTH    (NULL_DEPTH)
  ) u_null_gather (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .in_valid      (valid_s2_q && with_nulls && record_in_ready),
      .in_ready      (null_in_ready),
      .in_items      (null_s2_q),
      .in_count      (null_count_s2_q),
      .drain         (drain_buffers),
      .out_valid     (null_out_valid),
      .out_ready     (null_ready),
      .out_items     (null_line),
      .out_count     (null_line_count),
      .empty         (null_empty),
      .parity_error_q(null_parity_error)
  );

  assign null_valid = with_nulls && null_out_valid;

  always_comb begin
    null_bytes       = '0;
    null_bytes.data  = null_line;
    null_bytes.count = WR_COUNT_W'(null_line_count);
  end

  assign empty = !valid_s1_q && !valid_s2_q && record_empty && null_empty;

endmodule

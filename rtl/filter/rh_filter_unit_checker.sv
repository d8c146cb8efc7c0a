// Protocol and invariant checks bound into rh_filter_unit.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_filter_unit_checker
  import rh_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  seq_filter_abort,
    input logic                                  accept,
    input logic                                  filter_seq_done_valid,
    input unit_done_t                            filter_seq_done,
    input logic                                  filter_dec_cmd_valid,
    input logic                                  dec_filter_cmd_ready,
    input dec_cmd_t                              filter_dec_cmd,
    input logic       [NUM_WR_STREAMS-1:0]       filter_wr_open_valid,
    input logic       [NUM_WR_STREAMS-1:0]       wr_filter_open_ready,
    input wr_open_t   [NUM_WR_STREAMS-1:0]       filter_wr_open,
    input logic       [NUM_WR_STREAMS-1:0]       filter_wr_valid,
    input logic       [NUM_WR_STREAMS-1:0]       wr_filter_ready,
    input wr_bytes_t  [NUM_WR_STREAMS-1:0]       filter_wr_bytes,
    input logic                                  filter_wr_line_valid,
    input logic                                  wr_filter_line_ready,
    input wr_line_t                              filter_wr_line,
    input logic                                  eval_take,
    // verilator lint_off UNUSEDSIGNAL
    // Only the lane valid bits of the beat are counted here.
    input row_beat_t                             eval_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                  two_keys,
    input logic                                  with_nulls,
    input logic                                  with_bitmap,
    input logic                                  rowid_ordered  // row identifiers rise by row
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned WORDS = LINE_BYTES / 8;
  localparam int unsigned STREAM_RECORDS = 0;
  localparam int unsigned STREAM_NULLS = 1;

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_command_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      filter_dec_cmd_valid && !dec_filter_cmd_ready && !seq_filter_abort
      |=> filter_dec_cmd_valid && $stable(
      filter_dec_cmd
  ))
  else $error("filter: decoder command changed or dropped before it was taken");

  a_line_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      filter_wr_line_valid && !wr_filter_line_ready && !seq_filter_abort
      |=> filter_wr_line_valid && $stable(
      filter_wr_line
  ))
  else $error("filter: bitmap line changed or dropped before it was taken");

  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream
    a_open_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        filter_wr_open_valid[stream] && !wr_filter_open_ready[stream] && !seq_filter_abort
        |=> filter_wr_open_valid[stream] && $stable(
        filter_wr_open[stream]
    ))
    else $error("filter: stream %0d open changed or dropped before it was taken", stream);

    a_bytes_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        filter_wr_valid[stream] && !wr_filter_ready[stream] && !seq_filter_abort
        |=> filter_wr_valid[stream] && $stable(
        filter_wr_bytes[stream]
    ))
    else $error("filter: stream %0d beat changed or dropped before it was taken", stream);

    a_bytes_count :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        filter_wr_valid[stream] |-> filter_wr_bytes[stream].count <= WR_COUNT_W'(LINE_BYTES))
    else $error("filter: stream %0d beat of more than 64 bytes", stream);

    a_quiet_after_abort :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        seq_filter_abort |=> !filter_wr_valid[stream] && !filter_wr_open_valid[stream])
    else $error("filter: stream %0d still active after the abort", stream);
  end

  a_record_words :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      filter_wr_valid[STREAM_RECORDS] |-> filter_wr_bytes[STREAM_RECORDS].count[2:0] == '0)
  else $error("filter: record beat that is not a whole number of words");

  a_nulls_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !with_nulls |-> !filter_wr_valid[STREAM_NULLS] && !filter_wr_open_valid[STREAM_NULLS])
  else $error("filter: null stream used without OUTPUT_NULLS");

  a_line_quiet_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_filter_abort |=> !filter_wr_line_valid && !filter_dec_cmd_valid)
  else $error("filter: bitmap line or decoder command after the abort");

  // ==========================================================================
  // FULL BEATS
  // ==========================================================================
  // Every data beat but the last of its stream carries 64 bytes, so a short
  // beat is followed only by the stream's last beat.
  logic [NUM_WR_STREAMS-1:0] short_seen_q;
  logic [NUM_WR_STREAMS-1:0] data_take;
  logic [NUM_WR_STREAMS-1:0] short_take;

  always_comb begin
    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      data_take[stream]  = filter_wr_valid[stream] && wr_filter_ready[stream]
                         && (filter_wr_bytes[stream].count != '0);
      short_take[stream] = data_take[stream]
                         && (filter_wr_bytes[stream].count != WR_COUNT_W'(LINE_BYTES));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_seen_q <= '0;
    end else if (accept || seq_filter_abort) begin
      short_seen_q <= '0;
    end else begin
      short_seen_q <= short_seen_q | short_take;
    end
  end

  a_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (short_seen_q & data_take) == '0)
  else $error("filter: data beat after a short beat of the same stream");

  // ==========================================================================
  // COUNTS AT COMPLETION
  // ==========================================================================
  longint unsigned record_bytes_q;
  longint unsigned null_bytes_q;
  longint unsigned bitmap_bits_q;
  longint unsigned bitmap_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_bytes_q <= 0;
      null_bytes_q   <= 0;
      bitmap_bits_q  <= 0;
      bitmap_bytes_q <= 0;
    end else if (accept) begin
      record_bytes_q <= 0;
      null_bytes_q   <= 0;
      bitmap_bits_q  <= 0;
      bitmap_bytes_q <= 0;
    end else begin
      if (data_take[STREAM_RECORDS]) begin
        record_bytes_q <= record_bytes_q + 64'(filter_wr_bytes[STREAM_RECORDS].count);
      end
      if (data_take[STREAM_NULLS]) begin
        null_bytes_q <= null_bytes_q + 64'(filter_wr_bytes[STREAM_NULLS].count);
      end
      if (eval_take) begin
        bitmap_bits_q <= bitmap_bits_q + 64'($countones(eval_beat.lane_valid));
      end
      if (filter_wr_line_valid && wr_filter_line_ready) begin
        bitmap_bytes_q <= bitmap_bytes_q + 64'($countones(filter_wr_line.strobe));
      end
    end
  end

  a_records_match_selected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      filter_seq_done_valid && filter_seq_done.code == CC_SUCCESS
      |-> record_bytes_q == filter_seq_done.rows_out * (two_keys ? RECORD2_BYTES : RECORD1_BYTES))
  else $error("filter: %0d record bytes written for %0d selected rows", record_bytes_q,
              filter_seq_done.rows_out);

  a_nulls_match_selected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      filter_seq_done_valid && filter_seq_done.code == CC_SUCCESS && with_nulls
      |-> null_bytes_q == filter_seq_done.rows_out)
  else $error("filter: %0d null bytes written for %0d selected rows", null_bytes_q,
              filter_seq_done.rows_out);

  a_bitmap_bits_match_rows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      filter_seq_done_valid && filter_seq_done.code == CC_SUCCESS
      |-> bitmap_bits_q == filter_seq_done.rows_in)
  else $error("filter: %0d rows reached the bitmap, ROWS_IN %0d", bitmap_bits_q,
              filter_seq_done.rows_in);

  a_bitmap_bytes_match_rows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      filter_seq_done_valid && filter_seq_done.code == CC_SUCCESS
      |-> bitmap_bytes_q == (with_bitmap ? (filter_seq_done.rows_in + 7) / 8 : 0))
  else $error("filter: %0d bitmap bytes written for %0d rows", bitmap_bytes_q,
              filter_seq_done.rows_in);

  // ==========================================================================
  // OUTPUT ORDER
  // ==========================================================================
  // Without a row identifier column the identifiers rise by one per row, so
  // records in input order carry strictly rising identifiers.
  int unsigned     phase_q;  // word of the record that the next beat starts with
  longint unsigned last_rowid_q;
  logic            rowid_seen_q;
  logic            order_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= 0;
      last_rowid_q  <= 0;
      rowid_seen_q  <= 1'b0;
      order_error_q <= 1'b0;
    end else if (accept || seq_filter_abort) begin
      phase_q       <= 0;
      last_rowid_q  <= 0;
      rowid_seen_q  <= 1'b0;
      order_error_q <= 1'b0;
    end else if (data_take[STREAM_RECORDS]) begin
      int unsigned     words;
      int unsigned     phase;
      int unsigned     record_words;
      longint unsigned last_rowid;
      logic            seen;
      logic            error;
      words        = int'(filter_wr_bytes[STREAM_RECORDS].count) / 8;
      record_words = two_keys ? 3 : 2;
      phase        = phase_q;
      last_rowid   = last_rowid_q;
      seen         = rowid_seen_q;
      error        = 1'b0;
      for (int word = 0; word < WORDS; word++) begin
        if (word < int'(words)) begin
          if (phase == record_words - 1) begin
            longint unsigned rowid;
            rowid = filter_wr_bytes[STREAM_RECORDS].data[word*64+:64];
            if (rowid_ordered && seen && (rowid <= last_rowid)) error = 1'b1;
            last_rowid = rowid;
            seen       = 1'b1;
            phase      = 0;
          end else begin
            phase = phase + 1;
          end
        end
      end
      phase_q       <= phase;
      last_rowid_q  <= last_rowid;
      rowid_seen_q  <= seen;
      order_error_q <= error;
    end else begin
      order_error_q <= 1'b0;
    end
  end

  a_output_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !order_error_q)
  else $error("filter: a record left ahead of a record of an earlier row");

endmodule

bind rh_filter_unit rh_filter_unit_checker u_checker (
    .*,
    .rowid_ordered(!job_q.params.config_word.side_a_rowid_col
                   && !job_q.params.config_word.side_a_records)
);

/* verilator coverage_on */

// One input side of the merge join: beats to records with their key group flags.
module rh_sort_join_side
  import rh_pkg::*;
  import rh_sort_join_pkg::*;
#(
    parameter int unsigned WINDOW_DEPTH = 6
) (
    input logic clk,
    input logic rst_n,
    input logic join_side_clear,  // pass start or flush
    input logic join_side_enable,  // pass running
    input logic key1_enable,
    input logic join_side_hold,  // rewind requested, take nothing
    input logic join_side_rewind,  // rewind accepted, drop what was taken
    input logic join_side_drain,  // discard the rest of the side
    input logic in_valid,
    output logic in_ready,
    input sort_rec_t [SORT_LANES-1:0] in_records,
    input logic [SORT_LANES-1:0] in_lane_valid,
    input logic in_end,
    input logic join_side_pop,
    output logic side_join_head_valid,
    output join_rec_t side_join_head,
    output logic side_join_next_valid,
    output join_rec_t side_join_next,
    output logic side_join_after_valid,
    output join_rec_t side_join_after,
    output logic side_join_drained,
    output logic side_join_order_error,  // a record below the one before it, held until clear
    output logic side_join_beat_parity_error,  // the head beat failed parity
    output logic side_join_window_parity_error  // a record read from the window failed parity
);

  localparam int unsigned BEAT_SLOTS = 2;
  localparam int unsigned LANE_W = $clog2(SORT_LANES + 1);
  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW_DEPTH + 1);
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_SLOTS + 1);
  localparam int unsigned WINDOW_READ = 3;  // head, next and after

  if (WINDOW_DEPTH < 6) begin : g_bad_depth
    $error("rh_sort_join_side: WINDOW_DEPTH below 6 cannot keep three records ready");
  end

  typedef struct packed {
    join_key_t key;
    logic      null_key;
    rowid_t    rowid;
  } lane_t;

  typedef struct packed {
    lane_t [SORT_LANES-1:0] lanes;
    logic [SORT_LANES-1:0]  lane_valid;
    logic                   stream_end;
  } beat_t;

  logic clear;

  assign clear = join_side_clear || join_side_rewind;

  // ==========================================================================
  // BEAT QUEUE
  // ==========================================================================
  logic                     beat_take;
  logic                     beat_push;
  logic                     beat_pop;
  beat_t                    beat_in;
  beat_t [  BEAT_SLOTS-1:0] beat_q;
  logic  [  BEAT_SLOTS-1:0] beat_parity_q;
  logic                     beat_in_parity;
  logic                     beat_head_parity;
  logic                     beat_write_slot_q;
  logic                     beat_read_slot_q;
  logic  [BEAT_COUNT_W-1:0] beat_count_q;
  logic                     end_taken_q;
  beat_t                    beat_head;

  assign in_ready = join_side_enable && !join_side_hold && !end_taken_q &&
      (join_side_drain || (beat_count_q < BEAT_COUNT_W'(BEAT_SLOTS)));
  assign beat_take = in_valid && in_ready;
  assign beat_push = beat_take && !join_side_drain;

  always_comb begin
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      beat_in.lanes[lane].key = join_key(
        in_records[lane].key.key0_present,
        in_records[lane].key.key0,
        in_records[lane].key.key1_present,
        in_records[lane].key.key1,
        key1_enable
      );
      beat_in.lanes[lane].null_key = join_null(in_records[lane].key.key0_present,
                                               in_records[lane].key.key1_present, key1_enable);
      beat_in.lanes[lane].rowid = in_records[lane].key.rowid;
    end
    beat_in.lane_valid = in_lane_valid;
    beat_in.stream_end = in_end;
  end

  assign beat_in_parity = ^beat_in;

  for (genvar slot = 0; slot < BEAT_SLOTS; slot++) begin : g_beat
    always_ff @(posedge clk) begin
      if (beat_push && (beat_write_slot_q == 1'(slot))) begin
        beat_q[slot]        <= beat_in;
        beat_parity_q[slot] <= beat_in_parity;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_write_slot_q <= 1'b0;
      beat_read_slot_q  <= 1'b0;
      beat_count_q      <= '0;
      end_taken_q       <= 1'b0;
    end else if (clear) begin
      beat_write_slot_q <= 1'b0;
      beat_read_slot_q  <= 1'b0;
      beat_count_q      <= '0;
      end_taken_q       <= 1'b0;
    end else begin
      if (beat_push) begin
        beat_write_slot_q <= !beat_write_slot_q;
      end
      if (beat_pop) begin
        beat_read_slot_q <= !beat_read_slot_q;
      end
      if (beat_push != beat_pop) begin
        beat_count_q <= beat_push ? beat_count_q + 1'b1 : beat_count_q - 1'b1;
      end
      if (beat_take && in_end) begin
        end_taken_q <= 1'b1;
      end
    end
  end

  assign beat_head = beat_q[beat_read_slot_q];
  assign beat_head_parity = beat_parity_q[beat_read_slot_q];
  assign side_join_drained = end_taken_q;

  // BEAT PARITY
  // The head beat is read in place, lane by lane, so it is checked in every
  // cycle that it is there. The result is registered to keep the tree off the
  // serializer's path.
  logic beat_parity_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_parity_error_q <= 1'b0;
    end else begin
      beat_parity_error_q <= !clear && join_side_enable && (beat_count_q != '0) &&
          (^{beat_head_parity, beat_head});
    end
  end

  assign side_join_beat_parity_error = beat_parity_error_q;

  // ==========================================================================
  // SERIALIZER
  // ==========================================================================
  // A beat gives its records from lane 0 up, then an end token if it ends
  // the side. Records leave only against window credit, so the compare
  // pipeline behind never stalls.
  logic  [        LANE_W-1:0] lane_q;
  logic  [     2**LANE_W-1:0] lane_valid_wide;
  logic                       lane_has_record;
  logic                       lane_next_record;
  logic                       beat_ready;
  logic                       credit;
  logic                       emit;
  logic  [WINDOW_COUNT_W-1:0] occupancy_q;
  logic                       window_pop;
  lane_t                      lane_record;

  assign lane_valid_wide = (2 ** LANE_W)'(beat_head.lane_valid);
  assign lane_has_record = lane_valid_wide[lane_q];
  assign lane_next_record = lane_valid_wide[lane_q+1'b1];
  assign lane_record = beat_head.lanes[lane_q[LANE_W-2:0]];
  assign beat_ready = (beat_count_q != '0);
  assign credit = occupancy_q < WINDOW_COUNT_W'(WINDOW_DEPTH);
  assign emit = beat_ready && credit && (lane_has_record || beat_head.stream_end);

  // A beat with no record and no end is dropped without a token
  assign beat_pop = beat_ready && (lane_has_record ? (emit && !lane_next_record &&
      !beat_head.stream_end) : (emit || !beat_head.stream_end));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else if (clear || beat_pop) begin
      lane_q <= '0;
    end else if (emit) begin
      lane_q <= lane_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (clear) begin
      occupancy_q <= '0;
    end else if (emit != window_pop) begin
      occupancy_q <= emit ? occupancy_q + 1'b1 : occupancy_q - 1'b1;
    end
  end

  // ==========================================================================
  // GROUP FLAG PIPELINE
  // ==========================================================================
  // The first record of a pass starts a group. The first record after a
  // rewind is the start of the group being replayed, so it continues it.
  logic                         first_pending_q;
  logic                         first_continues_q;
  logic                         valid_s1;
  logic                         valid_s2;
  join_rec_t                    record_s1;
  join_rec_t                    record_s2;
  logic                         first_s1;
  logic                         first_s2;
  logic                         first_continues_s1;
  logic                         first_continues_s2;
  join_key_t                    previous_key_q;
  rowid_t                       previous_rowid_q;
  logic      [  KEY_CHUNKS-1:0] equal_s2;
  logic      [  KEY_CHUNKS-1:0] below_s2;
  logic      [ROWID_CHUNKS-1:0] rowid_equal_s2;
  logic      [ROWID_CHUNKS-1:0] rowid_below_s2;
  logic                         order_wrong;
  logic                         order_error_q;
  join_rec_t                    record_done;
  logic                         parity_s1;  // record_s1 without its group flag
  logic                         parity_s2;
  logic                         record_done_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending_q   <= 1'b1;
      first_continues_q <= 1'b0;
    end else if (clear) begin
      first_pending_q   <= 1'b1;
      first_continues_q <= join_side_rewind;
    end else if (emit) begin
      first_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= emit;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      previous_key_q       <= record_s1.key;
      previous_rowid_q     <= record_s1.rowid;
      record_s1.stream_end <= !lane_has_record;
      record_s1.null_key   <= lane_has_record && lane_record.null_key;
      record_s1.continues  <= 1'b0;
      record_s1.key        <= lane_record.key;
      record_s1.rowid      <= lane_record.rowid;
      first_s1             <= first_pending_q;
      first_continues_s1   <= first_continues_q;
    end
  end

  assign parity_s1 = ^{record_s1.stream_end, record_s1.null_key, record_s1.key, record_s1.rowid};

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      record_s2          <= record_s1;
      parity_s2          <= parity_s1;
      first_s2           <= first_s1;
      first_continues_s2 <= first_continues_s1;
      equal_s2           <= equal_chunks(record_s1.key, previous_key_q);
      below_s2           <= compare_chunks(record_s1.key, previous_key_q, 1'b1).less;
      for (int unsigned chunk = 0; chunk < ROWID_CHUNKS; chunk++) begin
        rowid_equal_s2[chunk] <= record_s1.rowid[chunk*ROWID_CHUNK_W+:ROWID_CHUNK_W]
            == previous_rowid_q[chunk*ROWID_CHUNK_W+:ROWID_CHUNK_W];
        rowid_below_s2[chunk] <= record_s1.rowid[chunk*ROWID_CHUNK_W+:ROWID_CHUNK_W]
            < previous_rowid_q[chunk*ROWID_CHUNK_W+:ROWID_CHUNK_W];
      end
    end
  end

  // SORT ORDER
  // Each record against the one before it, as (key, row identifier). The
  // first record of a pass or of a re-read group follows nothing.
  logic rowid_below;

  always_comb begin
    rowid_below = 1'b0;
    for (int unsigned chunk = 0; chunk < ROWID_CHUNKS; chunk++) begin
      rowid_below = rowid_below_s2[chunk] || (rowid_equal_s2[chunk] && rowid_below);
    end
  end

  assign order_wrong = valid_s2 && !first_s2 && !record_s2.stream_end && (partial_less(
      below_s2, equal_s2
  ) || ((&equal_s2) && rowid_below));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_error_q <= 1'b0;
    end else if (join_side_clear) begin
      order_error_q <= 1'b0;
    end else if (order_wrong) begin
      order_error_q <= 1'b1;
    end
  end

  assign side_join_order_error = order_error_q;

  always_comb begin
    record_done = record_s2;
    record_done.continues = !record_s2.stream_end && (first_s2 ? first_continues_s2 :
        ((&equal_s2) && !record_s2.null_key));
  end

  assign record_done_parity = parity_s2 ^ record_done.continues;

  // ==========================================================================
  // WINDOW
  // ==========================================================================
  // Shift register, so the three records at the head sit in fixed flops for
  // the cross-side compares.
  join_rec_t [  WINDOW_DEPTH-1:0] window_q;
  logic      [  WINDOW_DEPTH-1:0] window_parity_q;
  logic      [WINDOW_COUNT_W-1:0] window_count_q;
  logic      [WINDOW_COUNT_W-1:0] window_write_slot;
  logic                           window_push;

  assign window_push = valid_s2;
  assign window_pop = join_side_pop;
  assign window_write_slot = window_count_q - WINDOW_COUNT_W'(window_pop);

  for (genvar slot = 0; slot < WINDOW_DEPTH; slot++) begin : g_window
    logic write_here;

    assign write_here = window_push && (window_write_slot == WINDOW_COUNT_W'(slot));

    if (slot == WINDOW_DEPTH - 1) begin : g_top
      always_ff @(posedge clk) begin
        if (write_here) begin
          window_q[slot]        <= record_done;
          window_parity_q[slot] <= record_done_parity;
        end
      end
    end else begin : g_shift
      always_ff @(posedge clk) begin
        if (write_here) begin
          window_q[slot]        <= record_done;
          window_parity_q[slot] <= record_done_parity;
        end else if (window_pop) begin
          window_q[slot]        <= window_q[slot+1];
          window_parity_q[slot] <= window_parity_q[slot+1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
    end else if (clear) begin
      window_count_q <= '0;
    end else if (window_push != window_pop) begin
      window_count_q <= window_push ? window_count_q + 1'b1 : window_count_q - 1'b1;
    end
  end

  assign side_join_head_valid  = (window_count_q != '0);
  assign side_join_next_valid  = (window_count_q > WINDOW_COUNT_W'(1));
  assign side_join_after_valid = (window_count_q > WINDOW_COUNT_W'(2));
  assign side_join_head        = window_q[0];
  assign side_join_next        = window_q[1];
  assign side_join_after       = window_q[2];

  // WINDOW PARITY
  // The three records at the head are read in place by the core, so each is
  // checked in every cycle that it holds a record.
  logic [WINDOW_READ-1:0] window_damaged;
  logic                   window_parity_error_q;

  assign window_damaged[0] = side_join_head_valid && (^{window_parity_q[0], side_join_head});
  assign window_damaged[1] = side_join_next_valid && (^{window_parity_q[1], side_join_next});
  assign window_damaged[2] = side_join_after_valid && (^{window_parity_q[2], side_join_after});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_parity_error_q <= 1'b0;
    end else begin
      window_parity_error_q <= !clear && join_side_enable && (|window_damaged);
    end
  end

  assign side_join_window_parity_error = window_parity_error_q;

  // Side and run flags belong to the merge tree, and poison is counted by the caller
  logic [SORT_LANES-1:0] unused_flags;

  for (genvar lane = 0; lane < SORT_LANES; lane++) begin : g_unused
    assign unused_flags[lane] = ^{in_records[lane].side, in_records[lane].run_last,
                                  in_records[lane].poison};
  end

endmodule

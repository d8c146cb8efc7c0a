// Protocol and invariant checks bound into rh_partitioner.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_partitioner_checker
  import rh_pkg::*;
  import rh_partition_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              seq_part_abort,
    input logic                              part_seq_job_ready,
    input logic                              part_seq_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the completion code is checked here.
    input unit_done_t                        part_seq_done,
    // verilator lint_on UNUSEDSIGNAL
    input logic                              part_dec_cmd_valid,
    input logic                              dec_part_cmd_ready,
    input dec_cmd_t                          part_dec_cmd,
    input logic                              part_hash_ready,
    input logic                              part_wr_line_valid,
    input logic                              wr_part_line_ready,
    input wr_line_t                          part_wr_line,
    input logic       [      3:0]            state_q,
    input logic                              key1_enable,
    input logic                              placing,
    input logic       [LANES-1:0]            beat_remaining_q,
    input logic       [LANES-1:0]            lane_accept,
    input logic       [LANES-1:0]            record_valid,
    input record_t    [LANES-1:0]            record,
    input logic       [BANKS-1:0][LANES-1:0] slot_full,
    input logic       [LANES-1:0]            flush_valid,
    input logic                              flush_room,
    input logic                              null_room,
    input logic                              end_valid,
    input logic                              line_dropped  // output line dropped on its parity
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // States of rh_partitioner before its size check has passed, and the scatter state
  localparam logic [3:0] IDLE = 4'd0;
  localparam logic [3:0] CHECK = 4'd4;
  localparam logic [3:0] SCATTER = 4'd6;

  // ==========================================================================
  // STATE COPIES
  // ==========================================================================
  a_placing_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (placing == ((state_q == SCATTER) && rh_partitioner.beat_valid_q &&
                   rh_partitioner.beat_clean_q)) &&
      (rh_partitioner.place_lanes_q == (placing ? beat_remaining_q : '0)))
  else $error("partitioner: the registered placing flags disagree with the beat stage");

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_command_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      part_dec_cmd_valid && !dec_part_cmd_ready && !seq_part_abort
      |=> part_dec_cmd_valid && $stable(
      part_dec_cmd
  ))
  else $error("partitioner: decoder command changed or dropped before it was taken");

  // A held line that fails its parity is dropped instead of offered
  a_line_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      part_wr_line_valid && !wr_part_line_ready && !seq_part_abort
      |=> line_dropped || (part_wr_line_valid && $stable(
      part_wr_line
  )))
  else $error("partitioner: line changed or dropped before it was taken");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {
        part_wr_line_valid,
        part_dec_cmd_valid,
        part_seq_done_valid,
        part_hash_ready,
        part_seq_job_ready
      }
  ))
  else $error("partitioner: a valid or ready is unknown");

  // ==========================================================================
  // LINES
  // ==========================================================================
  a_line_format :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      part_wr_line_valid |-> (part_wr_line.kind == WR_KIND_DATA) && (part_wr_line.ring == '0) &&
                             (part_wr_line.strobe != '0) &&
                             (part_wr_line.address[LINE_OFFSET_W-1:0] == '0))
  else $error("partitioner: malformed line write");

  // Nothing is written until the sizes have been checked
  a_no_write_before_check :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) part_wr_line_valid |-> state_q > CHECK)
  else $error("partitioner: line write before the size check");

  a_command_side_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      part_dec_cmd_valid |-> (part_dec_cmd.side == 1'b0) && (part_dec_cmd.opcode == OP_PARTITION))
  else $error("partitioner: decoder command for the wrong side or opcode");

  // ==========================================================================
  // JOBS, DONE AND ABORT
  // ==========================================================================
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) part_seq_done_valid |=> !part_seq_done_valid)
  else $error("partitioner: done held for more than one cycle");

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) part_seq_done_valid |-> !part_wr_line_valid)
  else $error("partitioner: done sent with a line still to hand over");

  a_done_code :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      part_seq_done_valid |-> (part_seq_done.code == CC_SUCCESS) ||
                              (part_seq_done.code == CC_OVERFLOW) ||
                              (part_seq_done.code == CC_ECC_ERROR))
  else $error("partitioner: done with code %0h", part_seq_done.code);

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_part_abort |=> part_seq_job_ready && !part_wr_line_valid && !part_dec_cmd_valid &&
                         !part_seq_done_valid && !part_hash_ready)
  else $error("partitioner: still active the cycle after an abort");

  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      part_seq_job_ready |-> (state_q == IDLE) && !part_hash_ready && !part_wr_line_valid)
  else $error("partitioner: takes a job while busy");

  // ==========================================================================
  // PLACEMENT
  // ==========================================================================
  a_accept_subset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (lane_accept & ~beat_remaining_q) == '0)
  else $error("partitioner: placed a lane that holds no row");

  // Placed lanes are a prefix of the waiting ones
  function automatic logic placed_in_order(input logic [LANES-1:0] remaining,
                                           input logic [LANES-1:0] accepted);
    logic waiting_seen;
    logic in_order;
    waiting_seen = 1'b0;
    in_order = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (accepted[lane] && waiting_seen) begin
        in_order = 1'b0;
      end
      if (remaining[lane] && !accepted[lane]) begin
        waiting_seen = 1'b1;
      end
    end
    return in_order;
  endfunction

  a_accept_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) placing |-> placed_in_order(
      beat_remaining_q, lane_accept
  ))
  else $error("partitioner: a lane was placed behind one that waits");

  a_flush_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (flush_valid != '0) |-> flush_room)
  else $error("partitioner: closed a line with the flush queue short of room");

  a_null_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ((lane_accept != '0) || end_valid) |-> null_room)
  else $error("partitioner: placed a row with the null queue short of room");

  // Every word of a placed record has room in its bank's conflict queue
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic words_fit(input record_t placed, input logic two_keys,
                                     input logic [BANKS-1:0][LANES-1:0] full, input int lane);
    logic fit;
    fit = 1'b1;
    for (int word = 0; word < RECORD_WORDS; word++) begin
      logic [SLOT_W-1:0] slot;
      slot = placed.slot + SLOT_W'(word);
      if (((word < 2) || two_keys) && full[{placed.partition[0], slot}][lane]) begin
        fit = 1'b0;
      end
    end
    return fit;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_slot_room :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) record_valid[lane] |-> words_fit(
        record[lane], key1_enable, slot_full, lane
    ))
    else $error("partitioner: lane %0d pushed into a full conflict queue", lane);
  end

  // ==========================================================================
  // WRITE-COMBINING SLOTS
  // ==========================================================================
  // Every word placed in a partition's buffer is written out once, by the first flush of its
  // half, with the data it was placed with. The bind connects only the ports above, so the
  // flush issue, the assembled line and the combine stage's flush are reached by upward names.
  localparam int unsigned ALL_PARTITIONS = 1 << PART_W;
  localparam int unsigned READ_STAGES = 2;  // flush issue to line assembly

  // The placed flags and data are written per word on placements and flushes, so an idle
  // partitioner costs nothing here
  logic [BUFFER_WORDS-1:0] placed_q[ALL_PARTITIONS];  // word placed, not yet flushed
  word_t placed_data_q[ALL_PARTITIONS][BUFFER_WORDS];
  int unsigned placed_count_q;

  logic combine_flush;
  logic flush_issue;
  flush_req_t flush_head;
  logic [BUFFER_WORDS-1:0] flush_words;  // buffer words the flush reads
  logic slot_reused;
  logic flush_unplaced;
  logic flush_leaves_word;

  assign combine_flush = rh_partitioner.stage_flush;
  assign flush_issue   = rh_partitioner.u_combine.issue;
  assign flush_head    = rh_partitioner.u_combine.head;

  always_comb begin
    flush_words = '0;
    if (flush_issue) begin
      for (int word = 0; word < LINE_WORDS; word++) begin
        if ((WORD_INDEX_W'(word) >= flush_head.first) && (WORD_INDEX_W'(word) <= flush_head.last))
        begin
          flush_words[{flush_head.half, WORD_INDEX_W'(word)}] = 1'b1;
        end
      end
    end
  end

  // A word placed on one still waiting for its flush, or on one being flushed, overwrites it
  always_comb begin
    slot_reused = 1'b0;
    if (record_valid != '0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int word = 0; word < RECORD_WORDS; word++) begin
          logic [SLOT_W-1:0] slot;
          slot = record[lane].slot + SLOT_W'(word);
          if (record_valid[lane] && ((word < 2) || key1_enable) &&
              (placed_q[record[lane].partition][slot] ||
               (flush_issue && (flush_head.partition == record[lane].partition) &&
                (flush_head.half == slot[SLOT_W-1])))) begin
            slot_reused = 1'b1;
          end
        end
      end
    end
  end

  // A flush reads only placed words, and leaves none of its half behind
  always_comb begin
    logic [BUFFER_WORDS-1:0] half_words;
    flush_unplaced = 1'b0;
    flush_leaves_word = 1'b0;
    if (flush_issue) begin
      half_words = '0;
      for (int word = 0; word < LINE_WORDS; word++) begin
        half_words[{flush_head.half, WORD_INDEX_W'(word)}] = 1'b1;
      end
      flush_unplaced = (flush_words & ~placed_q[flush_head.partition]) != '0;
      flush_leaves_word = (placed_q[flush_head.partition] & half_words & ~flush_words) != '0;
    end
  end

  // Words each flush should read, carried to the line it assembles
  logic  [READ_STAGES-1:0] expect_valid_q;
  strb_t [READ_STAGES-1:0] expect_strobe_q;
  line_t [READ_STAGES-1:0] expect_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int partition = 0; partition < ALL_PARTITIONS; partition++) begin
        placed_q[partition] <= '0;
      end
      placed_count_q <= 0;
      expect_valid_q <= '0;
    end else if (combine_flush) begin
      if (placed_count_q != 0) begin
        for (int partition = 0; partition < ALL_PARTITIONS; partition++) begin
          placed_q[partition] <= '0;
        end
      end
      placed_count_q <= 0;
      expect_valid_q <= '0;
    end else begin
      logic        [BUFFER_WORDS-1:0] flushed;
      int unsigned                    count;
      count = placed_count_q;
      if (flush_issue) begin
        line_t expect_data;
        flushed = placed_q[flush_head.partition];
        count -= $countones(flushed & flush_words);
        flushed &= ~flush_words;
        placed_q[flush_head.partition] <= flushed;
        for (int word = 0; word < LINE_WORDS; word++) begin
          expect_data[word*WORD_W+:WORD_W] = placed_data_q[flush_head.partition][{
            flush_head.half, WORD_INDEX_W'(word)
          }];
        end
        expect_data_q[0]   <= expect_data;
        expect_strobe_q[0] <= word_strobe(flush_head.first, flush_head.last);
      end
      if (record_valid != '0) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int word = 0; word < RECORD_WORDS; word++) begin
            logic [SLOT_W-1:0] slot;
            slot = record[lane].slot + SLOT_W'(word);
            if (record_valid[lane] && ((word < 2) || key1_enable)) begin
              if (!placed_q[record[lane].partition][slot] ||
                  (flush_issue && (flush_head.partition == record[lane].partition) &&
                   flush_words[slot])) begin
                count++;
              end
              placed_q[record[lane].partition][slot] <= 1'b1;
              placed_data_q[record[lane].partition][slot] <= record[lane].words[word];
            end
          end
        end
      end
      if (expect_valid_q[0]) begin
        expect_data_q[1]   <= expect_data_q[0];
        expect_strobe_q[1] <= expect_strobe_q[0];
      end
      placed_count_q <= count;
      expect_valid_q <= {expect_valid_q[READ_STAGES-2:0], flush_issue};
    end
  end

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !slot_reused)
  else $error("partitioner: a record was placed on a buffer word that was not yet written out");

  a_flush_placed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush_issue |-> !flush_unplaced)
  else
    $error(
        "partitioner: flush of partition %0d half %0d reads a word never placed",
        flush_head.partition,
        flush_head.half
    );

  a_flush_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !flush_leaves_word)
  else
    $error(
        "partitioner: flush of partition %0d half %0d leaves a placed word behind",
        flush_head.partition,
        flush_head.half
    );

  // An assembled line carries the placed words, unless an uncorrectable word dropped it
  a_line_words :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      expect_valid_q[READ_STAGES-1] && rh_partitioner.u_combine.out_push |->
      (word_strobe(
      rh_partitioner.u_combine.out_line.first, rh_partitioner.u_combine.out_line.last
  ) == expect_strobe_q[READ_STAGES-1]) &&
      (((rh_partitioner.u_combine.out_line.data ^ expect_data_q[READ_STAGES-1]) & strobe_bits(
      expect_strobe_q[READ_STAGES-1]
  )) == '0))
  else $error("partitioner: assembled line differs from the words placed");

  // The combine window's registered wait flags follow its line entry marks
  localparam int unsigned COMBINE_WINDOW = 4;  // WINDOW of the combine stage
  logic [COMBINE_WINDOW-1:0] window_marked;

  always_comb begin
    for (int slot = 0; slot < COMBINE_WINDOW; slot++) begin
      window_marked[slot] = |rh_partitioner.u_combine.line_entry_q[slot];
    end
  end

  a_window_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rh_partitioner.u_combine.waits_q == window_marked)
  else $error("partitioner: combine window wait flags differ from its line entry marks");

  // The oldest flush and the flushes behind one of their own partition are
  // registered, and follow the window's present flags and ages
  logic [COMBINE_WINDOW-1:0] window_oldest;
  logic [COMBINE_WINDOW-1:0] window_behind;

  always_comb begin
    for (int slot = 0; slot < COMBINE_WINDOW; slot++) begin
      window_oldest[slot] = rh_partitioner.u_combine.window_valid_q[slot];
      window_behind[slot] = 1'b0;
      for (int other = 0; other < COMBINE_WINDOW; other++) begin
        if ((other != slot) && rh_partitioner.u_combine.window_valid_q[other] &&
            rh_partitioner.u_combine.older_q[other][slot]) begin
          window_oldest[slot] = 1'b0;
          if (rh_partitioner.u_combine.same_q[other][slot]) begin
            window_behind[slot] = 1'b1;
          end
        end
      end
    end
  end

  a_oldest_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rh_partitioner.u_combine.window_lead_q == window_oldest)
  else $error("partitioner: combine window's registered oldest flush differs from its ages");

  a_behind_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (rh_partitioner.u_combine.window_behind_q & rh_partitioner.u_combine.window_valid_q) ==
      (window_behind & rh_partitioner.u_combine.window_valid_q))
  else $error("partitioner: combine window's registered order flags differ from its ages");

  // The histogram looks up a carry's high count flag a stage early
  a_high_valid_early :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rh_partitioner.u_histogram.carry_2_q |->
      rh_partitioner.u_histogram.high_valid_2_q ==
      rh_partitioner.u_histogram.high_valid_q[rh_partitioner.u_histogram.carry_index_2_q])
  else $error("partitioner: histogram's early high count flag differs from the table's");

  a_buffer_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      part_seq_done_valid && (part_seq_done.code == CC_SUCCESS) |-> (placed_count_q == 0))
  else $error("partitioner: job done with placed words never written out");

  function automatic line_t strobe_bits(input strb_t strobe);
    line_t bits;
    for (int lane = 0; lane < LINE_BYTES; lane++) begin
      bits[lane*8+:8] = {8{strobe[lane]}};
    end
    return bits;
  endfunction

endmodule

bind rh_partitioner rh_partitioner_checker u_partitioner_checker (
    .*,
    .state_q(4'(state_q)),
    .line_dropped(u_output.out_valid_q && u_output.out_bad)
);

/* verilator coverage_on */

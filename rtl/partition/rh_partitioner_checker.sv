// Protocol and invariant checks bound into rh_partitioner.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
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
    input logic                              end_valid
);

  // States of rh_partitioner before its size check has passed
  localparam logic [3:0] IDLE = 4'd0;
  localparam logic [3:0] CHECK = 4'd4;

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_dec_cmd_valid && !dec_part_cmd_ready && !seq_part_abort
      |=> part_dec_cmd_valid && $stable(
      part_dec_cmd
  ))
  else $error("partitioner: decoder command changed or dropped before it was taken");

  a_line_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_wr_line_valid && !wr_part_line_ready && !seq_part_abort
      |=> part_wr_line_valid && $stable(
      part_wr_line
  ))
  else $error("partitioner: line changed or dropped before it was taken");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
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
  assert property (@(posedge clk) disable iff (!rst_n)
      part_wr_line_valid |-> (part_wr_line.kind == WR_KIND_DATA) && (part_wr_line.ring == '0) &&
                             (part_wr_line.strobe != '0) &&
                             (part_wr_line.address[LINE_OFFSET_W-1:0] == '0))
  else $error("partitioner: malformed line write");

  // Nothing is written until the sizes have been checked
  a_no_write_before_check :
  assert property (@(posedge clk) disable iff (!rst_n) part_wr_line_valid |-> state_q > CHECK)
  else $error("partitioner: line write before the size check");

  a_command_side_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_dec_cmd_valid |-> (part_dec_cmd.side == 1'b0) && (part_dec_cmd.opcode == OP_PARTITION))
  else $error("partitioner: decoder command for the wrong side or opcode");

  // ==========================================================================
  // JOBS, DONE AND ABORT
  // ==========================================================================
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) part_seq_done_valid |=> !part_seq_done_valid)
  else $error("partitioner: done held for more than one cycle");

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) part_seq_done_valid |-> !part_wr_line_valid)
  else $error("partitioner: done sent with a line still to hand over");

  a_done_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_seq_done_valid |-> (part_seq_done.code == CC_SUCCESS) ||
                              (part_seq_done.code == CC_OVERFLOW) ||
                              (part_seq_done.code == CC_ECC_ERROR))
  else $error("partitioner: done with code %0h", part_seq_done.code);

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_part_abort |=> part_seq_job_ready && !part_wr_line_valid && !part_dec_cmd_valid &&
                         !part_seq_done_valid && !part_hash_ready)
  else $error("partitioner: still active the cycle after an abort");

  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_seq_job_ready |-> (state_q == IDLE) && !part_hash_ready && !part_wr_line_valid)
  else $error("partitioner: takes a job while busy");

  // ==========================================================================
  // PLACEMENT
  // ==========================================================================
  a_accept_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_accept & ~beat_remaining_q) == '0)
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
  assert property (@(posedge clk) disable iff (!rst_n) placing |-> placed_in_order(
      beat_remaining_q, lane_accept
  ))
  else $error("partitioner: a lane was placed behind one that waits");

  a_flush_room :
  assert property (@(posedge clk) disable iff (!rst_n) (flush_valid != '0) |-> flush_room)
  else $error("partitioner: closed a line with the flush queue short of room");

  a_null_room :
  assert property (@(posedge clk) disable iff (!rst_n)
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
    assert property (@(posedge clk) disable iff (!rst_n) record_valid[lane] |-> words_fit(
        record[lane], key1_enable, slot_full, lane
    ))
    else $error("partitioner: lane %0d pushed into a full conflict queue", lane);
  end

endmodule

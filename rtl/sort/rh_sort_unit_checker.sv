// Protocol, credit and abort assertions of the sort unit, bound by its testbench.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
module rh_sort_unit_checker
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           seq_sort_abort,
    input logic                           seq_sort_job_valid,
    input logic                           sort_seq_job_ready,
    input logic                           sort_seq_done_valid,
    input logic                           sort_dec_cmd_valid,
    input logic                           dec_sort_cmd_ready,
    input dec_cmd_t                       sort_dec_cmd,
    input logic      [    NUM_LEAVES-1:0] sort_rd_cmd_valid,
    input logic      [    NUM_LEAVES-1:0] rd_sort_cmd_ready,
    input rd_cmd_t   [    NUM_LEAVES-1:0] sort_rd_cmd,
    input logic      [NUM_WR_STREAMS-1:0] sort_wr_open_valid,
    input logic      [NUM_WR_STREAMS-1:0] wr_sort_open_ready,
    input wr_open_t  [NUM_WR_STREAMS-1:0] sort_wr_open,
    input logic      [NUM_WR_STREAMS-1:0] sort_wr_valid,
    input logic      [NUM_WR_STREAMS-1:0] wr_sort_ready,
    input wr_bytes_t [NUM_WR_STREAMS-1:0] sort_wr_bytes,
    input job_tag_t                       job,

    input logic        [NUM_LEAVES-1:0]                 drain_valid,
    input logic        [NUM_LEAVES-1:0][SORT_LANES-1:0] drain_lane_valid,
    input logic        [NUM_LEAVES-1:0]                 reserve_valid,
    input logic        [NUM_LEAVES-1:0][CMD_LINE_W-1:0] reserve_lines,
    input leaf_count_t [NUM_LEAVES-1:0]                 leaf_free,
    input logic                                         tree_out_valid,
    input logic        [SORT_LANES-1:0]                 tree_out_lane_valid,
    input logic                                         join_mode,
    input logic                                         formation,
    input logic                                         join_rewind_valid,
    input logic        [NUM_LEAVES-1:0]                 ram_write_enable,
    input logic        [NUM_LEAVES-1:0]                 ram_write_ready
);

  function automatic logic lanes_packed(input logic [SORT_LANES-1:0] lanes);
    return ((lanes + 1'b1) & lanes) == '0;
  endfunction

  // ==========================================================================
  // ABORT
  // ==========================================================================
  // From an abort until the next job, the unit issues nothing and reports
  // nothing, and it is ready again within 16 cycles.
  logic aborted_q;
  logic [4:0] since_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q     <= 1'b0;
      since_abort_q <= '0;
    end else if (seq_sort_abort) begin
      aborted_q     <= 1'b1;
      since_abort_q <= '0;
    end else if (seq_sort_job_valid && sort_seq_job_ready) begin
      aborted_q <= 1'b0;
    end else if (aborted_q && (since_abort_q != '1)) begin
      since_abort_q <= since_abort_q + 1'b1;
    end
  end

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborted_q && (since_abort_q >= 5'd16) |-> sort_seq_job_ready)
  else $error("sort unit: not ready 16 cycles after an abort");

  a_abort_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborted_q |-> !sort_seq_done_valid && !sort_dec_cmd_valid && (sort_rd_cmd_valid == '0) &&
      (sort_wr_open_valid == '0))
  else $error("sort unit: command, open or done after an abort");

  a_done_not_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sort_abort |-> !sort_seq_done_valid)
  else $error("sort unit: done in the abort cycle");

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_dec_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n || seq_sort_abort)
      sort_dec_cmd_valid && !dec_sort_cmd_ready |=> sort_dec_cmd_valid && $stable(sort_dec_cmd))
  else $error("sort unit: decoder command dropped or changed while stalled");

  a_dec_cmd_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_dec_cmd_valid |-> sort_dec_cmd.job == job)
  else $error("sort unit: decoder command with another job tag");

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_leaf
    a_cmd_held :
    assert property (@(posedge clk) disable iff (!rst_n || seq_sort_abort)
        sort_rd_cmd_valid[leaf] && !rd_sort_cmd_ready[leaf] |=>
        sort_rd_cmd_valid[leaf] && $stable(sort_rd_cmd[leaf]))
    else $error("sort unit: leaf %0d command dropped or changed while stalled", leaf);

    a_cmd_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        sort_rd_cmd_valid[leaf] |->
        (sort_rd_cmd[leaf].stream == stream_t'(STREAM_LEAF + leaf)) &&
        (sort_rd_cmd[leaf].job == job) && (sort_rd_cmd[leaf].lines != '0) &&
        (sort_rd_cmd[leaf].lines <= 32'(CMD_MAX_LINES)) &&
        (sort_rd_cmd[leaf].address[LINE_OFFSET_W-1:0] == '0))
    else $error("sort unit: leaf %0d command malformed", leaf);

    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        reserve_valid[leaf] |-> leaf_count_t'(reserve_lines[leaf]) <= leaf_free[leaf])
    else $error("sort unit: leaf %0d reserves more lines than its region has free", leaf);

    a_free_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        leaf_free[leaf] <= leaf_count_t'(LEAF_LINES))
    else $error("sort unit: leaf %0d credit above the region size", leaf);

    a_drain_packed :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_valid[leaf] |-> lanes_packed(drain_lane_valid[leaf]))
    else $error("sort unit: leaf %0d lanes not packed", leaf);

    a_write_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_write_enable[leaf] |-> ram_write_ready[leaf])
    else $error("sort unit: leaf %0d region write met a full bank skid", leaf);
  end

  a_one_region_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ram_write_enable))
  else $error("sort unit: two region writes in one cycle");

  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream
    a_open_held :
    assert property (@(posedge clk) disable iff (!rst_n || seq_sort_abort)
        sort_wr_open_valid[stream] && !wr_sort_open_ready[stream] |=>
        sort_wr_open_valid[stream] && $stable(sort_wr_open[stream]))
    else $error("sort unit: stream %0d open dropped or changed while stalled", stream);

    a_open_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        sort_wr_open_valid[stream] |->
        (sort_wr_open[stream].address[LINE_OFFSET_W-1:0] == '0) &&
        (sort_wr_open[stream].job == job))
    else $error("sort unit: stream %0d open malformed", stream);

    a_bytes_held :
    assert property (@(posedge clk) disable iff (!rst_n || seq_sort_abort)
        sort_wr_valid[stream] && !wr_sort_ready[stream] |=>
        sort_wr_valid[stream] && $stable(sort_wr_bytes[stream]))
    else $error("sort unit: stream %0d bytes dropped or changed while stalled", stream);

    a_bytes_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        sort_wr_valid[stream] |-> sort_wr_bytes[stream].count <= WR_COUNT_W'(LINE_BYTES))
    else $error("sort unit: stream %0d beat of more than a line", stream);
  end

  // ==========================================================================
  // PASSES
  // ==========================================================================
  a_tree_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_out_valid |-> lanes_packed(tree_out_lane_valid))
  else $error("sort unit: merge tree lanes not packed");

  a_modes_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(join_mode && formation))
  else $error("sort unit: run formation during the join pass");

  a_rewind_in_join :
  assert property (@(posedge clk) disable iff (!rst_n) join_rewind_valid |-> join_mode)
  else $error("sort unit: join rewind outside the join pass");

endmodule

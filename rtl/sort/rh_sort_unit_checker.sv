// Protocol, credit and abort assertions of the sort unit, bound to rh_sort_unit.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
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

    input logic            [NUM_LEAVES-1:0]                 drain_valid,
    input logic            [NUM_LEAVES-1:0][SORT_LANES-1:0] drain_lane_valid,
    input logic                                             tree_out_valid,
    input logic            [SORT_LANES-1:0]                 tree_out_lane_valid,
    input logic                                             join_mode,
    input logic                                             formation,
    input logic                                             join_rewind_valid,
    input logic                                             datapath_clear,
    input logic            [    SLICES-1:0]                 ram_write_enable,
    input logic            [    SLICES-1:0]                 ram_write_ready,

    // Read scheduling and chunk pool
    input logic            [NUM_LEAVES-1:0]                 fill_grant,
    input logic            [NUM_LEAVES-1:0]                 fill_wants,
    input logic            [NUM_LEAVES-1:0]                 leaf_room,
    input logic                                             flight_full,
    input logic            [NUM_LEAVES-1:0]                 read_ask,
    input group_distance_t [NUM_LEAVES-1:0]                 leaf_distance,
    input logic                                             alloc_valid,
    input logic            [  CHUNKS_W-1:0]                 pool_free_count,
    input held_t           [NUM_LEAVES-1:0]                 pool_held,
    input logic            [           2:0]                 pool_release_valid,
    input chunk_t          [           2:0]                 pool_release_chunk,
    input chunk_t                                           pool_alloc_chunk
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned WAIT_GRANTS = 512;  // grants to other leaves while one starves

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
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      aborted_q && (since_abort_q >= 5'd16) |-> sort_seq_job_ready)
  else $error("sort unit: not ready 16 cycles after an abort");

  a_abort_silent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      aborted_q |-> !sort_seq_done_valid && !sort_dec_cmd_valid && (sort_rd_cmd_valid == '0) &&
      (sort_wr_open_valid == '0))
  else $error("sort unit: command, open or done after an abort");

  a_done_not_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_sort_abort |-> !sort_seq_done_valid)
  else $error("sort unit: done in the abort cycle");

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_dec_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || seq_sort_abort)
      sort_dec_cmd_valid && !dec_sort_cmd_ready |=> sort_dec_cmd_valid && $stable(sort_dec_cmd))
  else $error("sort unit: decoder command dropped or changed while stalled");

  a_dec_cmd_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sort_dec_cmd_valid |-> sort_dec_cmd.job == job)
  else $error("sort unit: decoder command with another job tag");

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_leaf
    a_cmd_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || seq_sort_abort)
        sort_rd_cmd_valid[leaf] && !rd_sort_cmd_ready[leaf] |=>
        sort_rd_cmd_valid[leaf] && $stable(sort_rd_cmd[leaf]))
    else $error("sort unit: leaf %0d command dropped or changed while stalled", leaf);

    a_cmd_shape :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        sort_rd_cmd_valid[leaf] |->
        (sort_rd_cmd[leaf].stream == stream_t'(STREAM_LEAF + leaf)) &&
        (sort_rd_cmd[leaf].job == job) && (sort_rd_cmd[leaf].lines != '0) &&
        (sort_rd_cmd[leaf].lines <= 32'(CMD_MAX_LINES)) &&
        (sort_rd_cmd[leaf].address[LINE_OFFSET_W-1:0] == '0))
    else $error("sort unit: leaf %0d command malformed", leaf);

    a_grant_room :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fill_grant[leaf] |-> leaf_room[leaf] && fill_wants[leaf] && !flight_full)
    else $error("sort unit: leaf %0d granted without a free chunk or a ready command", leaf);

    a_drain_packed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        drain_valid[leaf] |-> lanes_packed(drain_lane_valid[leaf]))
    else $error("sort unit: leaf %0d lanes not packed", leaf);

    a_write_taken :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        ram_write_enable[leaf] |-> ram_write_ready[leaf])
    else $error("sort unit: leaf %0d region write met a full bank skid", leaf);
  end

  a_one_region_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(ram_write_enable))
  else $error("sort unit: two run buffer writes in one cycle");

  // ==========================================================================
  // CHUNK POOL
  // ==========================================================================
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(fill_grant))
  else $error("sort unit: two leaf grants in one cycle");

  // The free list always covers the chunks that each leaf owns and has not
  // taken, and every chunk is either free or held by one leaf.
  logic [CHUNKS_W-1:0] owned_idle;
  logic [CHUNKS_W+LEAF_W-1:0] held_total;

  always_comb begin
    owned_idle = '0;
    held_total = '0;
    for (int unsigned leaf = 0; leaf < NUM_LEAVES; leaf++) begin
      held_total = held_total + ($bits(held_total))'(pool_held[leaf]);
      if (pool_held[leaf] < held_t'(OWN_CHUNKS)) begin
        owned_idle = owned_idle + CHUNKS_W'(held_t'(OWN_CHUNKS) - pool_held[leaf]);
      end
    end
  end

  a_own_chunks_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pool_free_count >= owned_idle)
  else $error("sort unit: %0d chunks free, fewer than the %0d owned and idle", pool_free_count,
              owned_idle);

  a_chunks_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ($bits(held_total))'(pool_free_count) + held_total == ($bits(held_total))'(CHUNKS))
  else $error("sort unit: %0d free and %0d held chunks", pool_free_count, held_total);

  // A chunk leaves the free list only when no list holds it, and returns to
  // it only from a list.
  logic [CHUNKS-1:0] taken_q;
  logic release_unheld;

  always_comb begin
    release_unheld = 1'b0;
    for (int unsigned port = 0; port < 3; port++) begin
      if (pool_release_valid[port]) begin
        release_unheld = release_unheld || !taken_q[pool_release_chunk[port]];
        for (int unsigned earlier = 0; earlier < port; earlier++) begin
          if (pool_release_valid[earlier] && (pool_release_chunk[earlier] == pool_release_chunk[port]))
          begin
            release_unheld = 1'b1;
          end
        end
      end
    end
  end

  // Only the chunks that move are written, and a clear of an empty pool writes nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (datapath_clear) begin
      if (taken_q != '0) begin
        taken_q <= '0;
      end
    end else begin
      for (int unsigned port = 0; port < 3; port++) begin
        if (pool_release_valid[port]) begin
          taken_q[pool_release_chunk[port]] <= 1'b0;
        end
      end
      if (alloc_valid) begin
        taken_q[pool_alloc_chunk] <= 1'b1;
      end
    end
  end

  a_alloc_free_chunk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || datapath_clear)
      alloc_valid |-> !taken_q[pool_alloc_chunk])
  else $error("sort unit: chunk %0d taken while a list holds it", pool_alloc_chunk);

  a_release_held_chunk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || datapath_clear) !release_unheld)
  else $error("sort unit: a chunk returned that no list held");

  // ==========================================================================
  // STARVATION
  // ==========================================================================
  // While a leaf of the present group asks, has no record for the tree and
  // the tree has nothing to emit, fewer than WAIT_GRANTS grants go to other
  // leaves before it is granted.
  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_wait
    logic waiting;
    logic [$clog2(WAIT_GRANTS+1)-1:0] passed_q;

    assign waiting = read_ask[leaf] && !drain_valid[leaf] && !tree_out_valid && !join_mode &&
        (leaf_distance[leaf] == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!waiting || fill_grant[leaf]) begin
        passed_q <= '0;
      end else if ((fill_grant != '0) && (passed_q != '1)) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        passed_q <= ($bits(passed_q))'(WAIT_GRANTS))
    else $error("sort unit: leaf %0d passed over by %0d grants while the tree waits on it", leaf,
                passed_q);
  end

  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream
    a_open_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || seq_sort_abort)
        sort_wr_open_valid[stream] && !wr_sort_open_ready[stream] |=>
        sort_wr_open_valid[stream] && $stable(sort_wr_open[stream]))
    else $error("sort unit: stream %0d open dropped or changed while stalled", stream);

    a_open_aligned :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        sort_wr_open_valid[stream] |->
        (sort_wr_open[stream].address[LINE_OFFSET_W-1:0] == '0) &&
        (sort_wr_open[stream].job == job))
    else $error("sort unit: stream %0d open malformed", stream);

    a_bytes_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || seq_sort_abort)
        sort_wr_valid[stream] && !wr_sort_ready[stream] |=>
        sort_wr_valid[stream] && $stable(sort_wr_bytes[stream]))
    else $error("sort unit: stream %0d bytes dropped or changed while stalled", stream);

    a_bytes_count :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        sort_wr_valid[stream] |-> sort_wr_bytes[stream].count <= WR_COUNT_W'(LINE_BYTES))
    else $error("sort unit: stream %0d beat of more than a line", stream);
  end

  // ==========================================================================
  // PASSES
  // ==========================================================================
  a_tree_packed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tree_out_valid |-> lanes_packed(tree_out_lane_valid))
  else $error("sort unit: merge tree lanes not packed");

  a_modes_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(join_mode && formation))
  else $error("sort unit: run formation during the join pass");

  a_rewind_in_join :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) join_rewind_valid |-> join_mode)
  else $error("sort unit: join rewind outside the join pass");

endmodule

bind rh_sort_unit rh_sort_unit_checker u_unit_checker (
    .*,
    .ram_write_enable  (u_run_buffer.write_enable),
    .ram_write_ready   (u_run_buffer.write_ready),
    .pool_free_count   (u_run_buffer.free_count),
    .pool_held         (u_run_buffer.held),
    .pool_release_valid(u_run_buffer.release_valid),
    .pool_release_chunk(u_run_buffer.release_chunk),
    .pool_alloc_chunk  (u_run_buffer.alloc_chunk)
);

/* verilator coverage_on */

// Protocol and invariant checks bound into rh_sort_join.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_sort_join_checker
  import rh_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 8,
    parameter int unsigned COUNT_W   = $clog2(OUT_DEPTH + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       start,
    input join_e                      join_type,
    input logic                       a_valid,
    input logic                       a_ready,
    input sort_rec_t [SORT_LANES-1:0] a_records,
    input logic      [SORT_LANES-1:0] a_lane_valid,
    input logic                       a_end,
    input logic                       b_valid,
    input logic                       b_ready,
    input sort_rec_t [SORT_LANES-1:0] b_records,
    input logic      [SORT_LANES-1:0] b_lane_valid,
    input logic                       b_end,
    input logic                       b_rewind_valid,
    input logic                       b_rewind_ready,
    input logic      [          39:0] b_rewind_index,
    input logic      [          39:0] b_rewind_end,
    input logic                       b_release,
    input logic                       out_valid,
    input logic                       out_ready,
    input wr_bytes_t                  out_bytes,
    input logic                       done_valid,
    input logic                       join_side_enable,
    input logic                       join_a_pop,
    input logic                       join_b_pop,
    input logic                       a_join_head_valid,
    input logic                       b_join_head_valid,
    input logic                       join_pack_valid,
    input logic                       pack_join_taken,
    input logic      [   COUNT_W-1:0] queue_count
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic rewind_taken;
  logic a_taken;
  logic b_taken;

  assign rewind_taken = b_rewind_valid && b_rewind_ready;
  assign a_taken = a_valid && a_ready;
  assign b_taken = b_valid && b_ready;

  // ==========================================================================
  // SIDE INPUTS
  // ==========================================================================
  property p_a_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen) a_valid && !a_ready && !flush |=> a_valid && $stable(
        {a_records, a_lane_valid, a_end}
    );
  endproperty
  a_a_held :
  assert property (p_a_held)
  else $error("side A beat changed or dropped before it was taken");

  // A rewind lets the provider drop the beat that it offers
  property p_b_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    b_valid && !b_ready && !flush && !rewind_taken |=> b_valid && $stable(
        {b_records, b_lane_valid, b_end}
    );
  endproperty
  a_b_held :
  assert property (p_b_held)
  else $error("side B beat changed or dropped before it was taken");

  property p_a_packed;
    @(posedge clk) disable iff (!rst_n || !reset_seen) a_valid |-> (a_lane_valid & (a_lane_valid + 1'b1)) == '0;
  endproperty
  a_a_packed :
  assert property (p_a_packed)
  else $error("side A lanes are not packed from lane 0");

  property p_b_packed;
    @(posedge clk) disable iff (!rst_n || !reset_seen) b_valid |-> (b_lane_valid & (b_lane_valid + 1'b1)) == '0;
  endproperty
  a_b_packed :
  assert property (p_b_packed)
  else $error("side B lanes are not packed from lane 0");

  property p_a_not_empty;
    @(posedge clk) disable iff (!rst_n || !reset_seen) a_valid && (a_lane_valid == '0) |-> a_end;
  endproperty
  a_a_not_empty :
  assert property (p_a_not_empty)
  else $error("side A beat with no record does not end the side");

  property p_b_not_empty;
    @(posedge clk) disable iff (!rst_n || !reset_seen) b_valid && (b_lane_valid == '0) |-> b_end;
  endproperty
  a_b_not_empty :
  assert property (p_b_not_empty)
  else $error("side B beat with no record does not end the side");

  // ==========================================================================
  // REWIND
  // ==========================================================================
  property p_rewind_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    b_rewind_valid && !b_rewind_ready && !flush |=> b_rewind_valid && $stable(
        b_rewind_index
    );
  endproperty
  a_rewind_held :
  assert property (p_rewind_held)
  else $error("rewind request changed or dropped before it was taken");

  property p_rewind_span;
    @(posedge clk) disable iff (!rst_n || !reset_seen) b_rewind_valid |-> b_rewind_end > b_rewind_index;
  endproperty
  a_rewind_span :
  assert property (p_rewind_span)
  else $error("rewind of a group that ends at or before its start");

  // The side may read past the group only while no rewind can come
  property p_release_quiet;
    @(posedge clk) disable iff (!rst_n || !reset_seen) b_release |-> !b_rewind_valid;
  endproperty
  a_release_quiet :
  assert property (p_release_quiet)
  else $error("side B released while a rewind is requested");

  property p_rewind_inner;
    @(posedge clk) disable iff (!rst_n || !reset_seen) b_rewind_valid |-> join_type == JOIN_INNER;
  endproperty
  a_rewind_inner :
  assert property (p_rewind_inner)
  else $error("rewind requested in a semi or anti join");

  property p_rewind_no_take;
    @(posedge clk) disable iff (!rst_n || !reset_seen) b_rewind_valid |-> !b_ready;
  endproperty
  a_rewind_no_take :
  assert property (p_rewind_no_take)
  else $error("side B beat taken while a rewind is requested");

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  property p_out_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && !out_ready && !flush |=> out_valid && $stable(
        out_bytes
    );
  endproperty
  a_out_held :
  assert property (p_out_held)
  else $error("output beat changed or dropped before it was taken");

  property p_out_count;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid |-> (out_bytes.count <= WR_COUNT_W'(LINE_BYTES)) &&
        ((join_type == JOIN_INNER) ? (out_bytes.count[3:0] == '0) : (out_bytes.count[2:0] == '0));
  endproperty
  a_out_count :
  assert property (p_out_count)
  else $error("output beat count %0d is not whole records", out_bytes.count);

  property p_out_full_unless_last;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid && !out_bytes.last |-> out_bytes.count == WR_COUNT_W'(LINE_BYTES);
  endproperty
  a_out_full_unless_last :
  assert property (p_out_full_unless_last)
  else $error("output beat before the last is not full");

  // ==========================================================================
  // INTERNAL
  // ==========================================================================
  property p_a_pop_valid;
    @(posedge clk) disable iff (!rst_n || !reset_seen) join_a_pop |-> a_join_head_valid;
  endproperty
  a_a_pop_valid :
  assert property (p_a_pop_valid)
  else $error("side A popped with no record");

  property p_b_pop_valid;
    @(posedge clk) disable iff (!rst_n || !reset_seen) join_b_pop |-> b_join_head_valid;
  endproperty
  a_b_pop_valid :
  assert property (p_b_pop_valid)
  else $error("side B popped with no record");

  property p_queue_room;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    join_pack_valid |-> (queue_count < COUNT_W'(OUT_DEPTH)) || pack_join_taken;
  endproperty
  a_queue_room :
  assert property (p_queue_room)
  else $error("result pushed into a full queue");

  property p_queue_bound;
    @(posedge clk) disable iff (!rst_n || !reset_seen) queue_count <= COUNT_W'(OUT_DEPTH);
  endproperty
  a_queue_bound :
  assert property (p_queue_bound)
  else $error("result queue over capacity");

  // ==========================================================================
  // PASS CONTROL
  // ==========================================================================
  property p_start_idle;
    @(posedge clk) disable iff (!rst_n || !reset_seen) start |-> !join_side_enable;
  endproperty
  a_start_idle :
  assert property (p_start_idle)
  else $error("start while a pass is running");

  property p_flush_idle;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    flush |=> !join_side_enable && !out_valid && !b_rewind_valid && !done_valid;
  endproperty
  a_flush_idle :
  assert property (p_flush_idle)
  else $error("join stage still busy after flush");

  property p_idle_quiet;
    @(posedge clk) disable iff (!rst_n || !reset_seen) !join_side_enable |-> !a_ready && !b_ready && !out_valid;
  endproperty
  a_idle_quiet :
  assert property (p_idle_quiet)
  else $error("join stage moves data while idle");

  property p_done_pulse;
    @(posedge clk) disable iff (!rst_n || !reset_seen) done_valid |=> !done_valid;
  endproperty
  a_done_pulse :
  assert property (p_done_pulse)
  else $error("done held for more than one cycle");

  // One closing beat per pass, and done only after it
  logic closed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= 1'b0;
    end else if (start || flush) begin
      closed_q <= 1'b0;
    end else if (out_valid && out_ready && out_bytes.last) begin
      closed_q <= 1'b1;
    end
  end

  property p_closed_quiet;
    @(posedge clk) disable iff (!rst_n || !reset_seen) closed_q |-> !out_valid;
  endproperty
  a_closed_quiet :
  assert property (p_closed_quiet)
  else $error("output beat after the closing beat");

  property p_done_after_close;
    @(posedge clk) disable iff (!rst_n || !reset_seen) done_valid |-> closed_q;
  endproperty
  a_done_after_close :
  assert property (p_done_after_close)
  else $error("done before the closing beat was taken");

  // Nothing is taken past the end of a side until a rewind asks for it again
  logic a_ended_q;
  logic b_ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_ended_q <= 1'b0;
      b_ended_q <= 1'b0;
    end else if (start || flush) begin
      a_ended_q <= 1'b0;
      b_ended_q <= 1'b0;
    end else begin
      if (a_taken && a_end) begin
        a_ended_q <= 1'b1;
      end
      if (rewind_taken) begin
        b_ended_q <= 1'b0;
      end else if (b_taken && b_end) begin
        b_ended_q <= 1'b1;
      end
    end
  end

  property p_a_after_end;
    @(posedge clk) disable iff (!rst_n || !reset_seen) a_ended_q |-> !a_ready;
  endproperty
  a_a_after_end :
  assert property (p_a_after_end)
  else $error("side A ready after its end was taken");

  property p_b_after_end;
    @(posedge clk) disable iff (!rst_n || !reset_seen) b_ended_q |-> !b_ready;
  endproperty
  a_b_after_end :
  assert property (p_b_after_end)
  else $error("side B ready after its end was taken");

endmodule

bind rh_sort_join rh_sort_join_checker #(
    .OUT_DEPTH(OUT_DEPTH)
) u_checker (
    .queue_count(u_pack.count_q),
    .*
);

/* verilator coverage_on */

// Ordering invariants of the retirement buffer.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_table_retire_checker
  import rh_table_pkg::*;
#(
    parameter  int unsigned BANKS        = 16,
    parameter  int unsigned RETIRE_DEPTH = 128,
    localparam int unsigned INDEX_W      = $clog2(RETIRE_DEPTH)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic          [RETIRE_DEPTH-1:0]            done_q,
    input logic          [RETIRE_DEPTH-1:0]            done_set,
    input logic          [RETIRE_DEPTH-1:0]            done_clear,
    input logic                                        issue_s2,
    input logic                                        skid_push_ready,
    input logic                                        ht_retire_flush,
    input logic          [       INDEX_W:0]            head_q,
    input logic          [       LANES-1:0]            take,
    input logic                                        retire_ht_busy,
    input logic                                        retire_emit_valid,
    input logic                                        emit_retire_ready,
    input retire_group_t                               retire_emit_group,
    input logic          [       BANKS-1:0]            bank_retire_valid,
    input result_t       [       BANKS-1:0]            bank_retire_result,
    input logic          [   SUBARRAYS-1:0][BANKS-1:0] grant_q,
    input logic          [       BANKS-1:0]            taken_q
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // REGISTERED GRANT
  // A grant worked out from the banks' next heads finds that head in place
  property p_grant_finds_result;
    @(posedge clk) disable iff (!rst_n || !reset_seen) (taken_q & ~bank_retire_valid) == '0;
  endproperty
  a_grant_finds_result :
  assert property (p_grant_finds_result)
  else $error("retire: banks %b granted without a result", taken_q & ~bank_retire_valid);

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_grant
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      property p_grant_subarray;
        @(posedge clk) disable iff (!rst_n || !reset_seen)
            grant_q[sub][bank] |-> (bank_retire_result[bank].seq[SUBARRAY_W-1:0] == SUBARRAY_W'(sub));
      endproperty
      a_grant_subarray :
      assert property (p_grant_subarray)
      else $error("retire: bank %0d granted to subarray %0d for another result", bank, sub);
    end
  end

  property p_single_result;
    @(posedge clk) disable iff (!rst_n || !reset_seen) (done_q & done_set) == '0;
  endproperty
  a_single_result :
  assert property (p_single_result)
  else $error("second result for a retirement entry");

  property p_retire_ready;
    @(posedge clk) disable iff (!rst_n || !reset_seen) (done_clear & ~done_q) == '0;
  endproperty
  a_retire_ready :
  assert property (p_retire_ready)
  else $error("entry retired before its result");

  property p_skid_room;
    @(posedge clk) disable iff (!rst_n || !reset_seen) issue_s2 |-> skid_push_ready;
  endproperty
  a_skid_room :
  assert property (p_skid_room)
  else $error("retired group pushed into a full skid");

  // PROBE ORDER
  // Lane l takes entry head + l, where head counts every entry retired since reset or flush,
  // and every retired entry leaves in exactly one emitted lane.
  localparam int unsigned TOTAL_W = 32;

  function automatic logic lanes_packed(input logic [LANES-1:0] lane_valid);
    return (lane_valid & (lane_valid + 1'b1)) == '0;
  endfunction

  function automatic logic [TOTAL_W-1:0] lanes_of(input logic [LANES-1:0] lane_valid);
    lanes_of = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lanes_of = lanes_of + TOTAL_W'(lane_valid[lane]);
    end
  endfunction

  logic [TOTAL_W-1:0] retired_q;
  logic [TOTAL_W-1:0] emitted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
      emitted_q <= '0;
    end else if (ht_retire_flush) begin
      retired_q <= '0;
      emitted_q <= '0;
    end else begin
      retired_q <= retired_q + lanes_of(take);
      if (retire_emit_valid && emit_retire_ready) begin
        emitted_q <= emitted_q + lanes_of(retire_emit_group.lane_valid);
      end
    end
  end

  property p_take_in_order;
    @(posedge clk) disable iff (!rst_n || !reset_seen) take != '0 |-> lanes_packed(
        take
    ) && (head_q[INDEX_W-1:0] == INDEX_W'(retired_q));
  endproperty
  a_take_in_order :
  assert property (p_take_in_order)
  else $error("retire: take %b at head %0d after %0d retired", take, head_q, retired_q);

  property p_emit_packed;
    @(posedge clk) disable iff (!rst_n || !reset_seen) retire_emit_valid |-> lanes_packed(
        retire_emit_group.lane_valid
    );
  endproperty
  a_emit_packed :
  assert property (p_emit_packed)
  else $error("retire: emitted lanes %b not packed", retire_emit_group.lane_valid);

  property p_lanes_counted;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
        (emitted_q <= retired_q) && (retire_ht_busy || (emitted_q == retired_q));
  endproperty
  a_lanes_counted :
  assert property (p_lanes_counted)
  else $error("retire: %0d lanes emitted for %0d entries retired", emitted_q, retired_q);

endmodule

bind rh_table_retire rh_table_retire_checker #(
    .BANKS       (BANKS),
    .RETIRE_DEPTH(RETIRE_DEPTH)
) u_checker (.*);

/* verilator coverage_on */

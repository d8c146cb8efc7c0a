// Pick and wait-bound assertions of the ring arbiter.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_frontend_arbiter_checker
  import rh_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic  [NUM_RINGS-1:0]               fe_arb_eligible,
    input logic  [NUM_RINGS-1:0][WEIGHT_W-1:0] fe_arb_weight,
    input logic                                fe_arb_enable,
    input logic                                arb_fe_pick_valid,
    input ring_t                               arb_fe_pick_ring
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned WAIT_W = 7;
  localparam int unsigned WEIGHT_MAX = 16;

  logic                               take;
  logic [NUM_RINGS-1:0][WEIGHT_W-1:0] weight_q;
  logic                               weight_changed;

  assign take = fe_arb_enable && arb_fe_pick_valid;

  always_ff @(posedge clk) begin
    weight_q <= fe_arb_weight;
  end

  assign weight_changed = weight_q != fe_arb_weight;

  // PICK
  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arb_fe_pick_valid |-> fe_arb_eligible[arb_fe_pick_ring])
  else $error("arbiter: ring %0d picked while not eligible", arb_fe_pick_ring);

  a_pick_when_any :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) arb_fe_pick_valid == (fe_arb_eligible != '0))
  else $error("arbiter: pick valid %0b with eligible rings %b", arb_fe_pick_valid, fe_arb_eligible);

  // WAIT BOUND
  // While a ring stays eligible under the same weights, every other ring takes at most twice
  // its own weight before it.
  for (genvar waiting = 0; waiting < NUM_RINGS; waiting++) begin : g_waiting
    for (genvar other = 0; other < NUM_RINGS; other++) begin : g_other
      if (other != waiting) begin : g_pair
        logic [WAIT_W-1:0] passed_q;
        logic [WAIT_W-1:0] weight_effective;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            passed_q <= '0;
          end else if (!fe_arb_eligible[waiting] || weight_changed
                       || (take && arb_fe_pick_ring == RING_W'(waiting))) begin
            passed_q <= '0;
          end else if (take && arb_fe_pick_ring == RING_W'(other)) begin
            passed_q <= passed_q + 1'b1;
          end
        end

        assign weight_effective = (fe_arb_weight[other] == '0) ? WAIT_W'(1) :
            (fe_arb_weight[other] > WEIGHT_W'(WEIGHT_MAX)) ? WAIT_W'(WEIGHT_MAX) :
            WAIT_W'(fe_arb_weight[other]);

        a_wait_bound :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || weight_changed)
            fe_arb_eligible[waiting] |-> passed_q <= 2 * weight_effective)
        else
          $error("arbiter: ring %0d took %0d jobs while ring %0d waited", other, passed_q, waiting);
      end
    end
  end

endmodule

bind rh_frontend_arbiter rh_frontend_arbiter_checker u_arbiter_checker (.*);

/* verilator coverage_on */

// Formal harness of the ring arbiter, counting the jobs a waiting ring lets pass.
module rh_frontend_arbiter_formal
  import rh_pkg::*;
(
    input logic                                clk,
    input logic                                reset_request,
    input logic  [NUM_RINGS-1:0]               eligible,
    input logic  [NUM_RINGS-1:0][WEIGHT_W-1:0] weight,
    input logic                                enable,
    input ring_t                               watched         // the ring whose wait is counted
);

  localparam int unsigned WAIT_W = 7;
  localparam int unsigned WEIGHT_MAX = 16;

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // UNIT
  logic  pick_valid;
  ring_t pick_ring;
  logic  take;

  rh_frontend_arbiter u_arbiter (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_arb_eligible  (eligible),
      .fe_arb_weight    (weight),
      .fe_arb_enable    (enable),
      .arb_fe_pick_valid(pick_valid),
      .arb_fe_pick_ring (pick_ring)
  );

  assign take = enable && pick_valid;

  // WEIGHTS AND WATCHED RING
  // Weights are held from reset on, because a register write starts the count afresh. Any one
  // ring may be the watched one, which covers them all.
  logic  [NUM_RINGS-1:0][WEIGHT_W-1:0] weight_q;
  ring_t                               watched_q;
  logic  [NUM_RINGS-1:0][  WAIT_W-1:0] weight_effective;

  always_ff @(posedge clk) begin
    weight_q  <= weight;
    watched_q <= watched;
  end

  assume property (@(posedge clk) !started_q || (weight == weight_q && watched == watched_q));

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (weight[ring] == '0) begin
        weight_effective[ring] = WAIT_W'(1);
      end else if (weight[ring] > WEIGHT_W'(WEIGHT_MAX)) begin
        weight_effective[ring] = WAIT_W'(WEIGHT_MAX);
      end else begin
        weight_effective[ring] = WAIT_W'(weight[ring]);
      end
    end
  end

  // PICK
  a_pick_eligible :
  assert property (@(posedge clk) !rst_n || !pick_valid || eligible[pick_ring]);

  a_pick_when_any :
  assert property (@(posedge clk) !rst_n || pick_valid == (eligible != '0));

  // WAIT BOUND
  // While the watched ring stays eligible, every other ring takes at most twice its weight, the
  // rest of one round and the whole of the next. The wait of a ring is so at most twice the sum
  // of the other weights, counted in jobs.
  logic watched_taken;
  logic watched_credit;

  assign watched_taken  = take && (pick_ring == watched);
  assign watched_credit = u_arbiter.credit_q[watched] != '0;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    logic [WAIT_W-1:0] passed_q;  // jobs this ring took while the watched ring waited
    logic [WAIT_W-1:0] credit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!eligible[watched] || watched_taken) begin
        passed_q <= '0;
      end else if (take && pick_ring == RING_W'(ring)) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    assign credit = WAIT_W'(u_arbiter.credit_q[ring]);

    a_wait_bound :
    assert property (@(posedge clk) !rst_n || ring_t'(ring) == watched
        || passed_q <= 2 * weight_effective[ring]);

    // Invariants for the induction: credits never pass the weights, and before the watched ring
    // gets a new round each other ring has only the rest of the current one.
    a_credit_range :
    assert property (@(posedge clk) !rst_n || credit <= weight_effective[ring]);

    a_wait_budget :
    assert property (@(posedge clk) !rst_n || !eligible[watched] || ring_t'(ring) == watched
        || passed_q + credit <= (watched_credit ? 2 : 1) * weight_effective[ring]);
  end

endmodule

// Weighted round-robin over the rings at job granularity.
module rh_frontend_arbiter
  import rh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_RINGS-1:0]               fe_arb_eligible,
    input logic [NUM_RINGS-1:0][WEIGHT_W-1:0] fe_arb_weight,
    input logic                               fe_arb_enable,    // a pick is taken this cycle

    output logic  arb_fe_pick_valid,
    output ring_t arb_fe_pick_ring
);

  localparam logic [WEIGHT_W-1:0] WEIGHT_MAX = WEIGHT_W'(16);

  logic  [NUM_RINGS-1:0][WEIGHT_W-1:0] weight_effective;
  logic  [NUM_RINGS-1:0][WEIGHT_W-1:0] credit_q;
  ring_t                               pointer_q;

  // ==========================================================================
  // WEIGHTS
  // ==========================================================================
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (fe_arb_weight[ring] == '0) begin
        weight_effective[ring] = WEIGHT_W'(1);
      end else if (fe_arb_weight[ring] > WEIGHT_MAX) begin
        weight_effective[ring] = WEIGHT_MAX;
      end else begin
        weight_effective[ring] = fe_arb_weight[ring];
      end
    end
  end

  // ==========================================================================
  // PICK
  // ==========================================================================
  // A new round starts when no eligible ring has credit left.
  logic  [NUM_RINGS-1:0] with_credit;
  logic  [NUM_RINGS-1:0] candidates;
  logic                  new_round;
  logic                  found;
  ring_t                 pick;

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      with_credit[ring] = credit_q[ring] != '0;
    end
  end

  assign new_round  = (fe_arb_eligible & with_credit) == '0;
  assign candidates = new_round ? fe_arb_eligible : (fe_arb_eligible & with_credit);

  always_comb begin
    found = 1'b0;
    pick  = pointer_q;
    for (int offset = 0; offset < NUM_RINGS; offset++) begin
      if (!found && candidates[RING_W'(pointer_q+RING_W'(offset))]) begin
        found = 1'b1;
        pick  = RING_W'(pointer_q + RING_W'(offset));
      end
    end
  end

  assign arb_fe_pick_valid = found;
  assign arb_fe_pick_ring  = pick;

  // ==========================================================================
  // CREDITS
  // ==========================================================================
  logic                take;
  logic [WEIGHT_W-1:0] credit_left;

  assign take        = fe_arb_enable && found;
  assign credit_left = (new_round ? weight_effective[pick] : credit_q[pick]) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (take) begin
      if (new_round) begin
        credit_q <= weight_effective;
      end
      credit_q[pick] <= credit_left;
    end
  end

  // The pointer stays on a ring until its credit runs out, so a ring is
  // served its whole weight in a row while it stays eligible.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (take) begin
      pointer_q <= (credit_left == '0) ? RING_W'(pick + 1'b1) : pick;
    end
  end

endmodule

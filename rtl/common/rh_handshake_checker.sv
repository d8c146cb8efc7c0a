// Valid-ready protocol assertions for one handshake, bound by its owner.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_handshake_checker #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(valid))
  else $error("handshake: valid is unknown");

  // The payload is copied in the first cycle of a stall, not every cycle
  logic             stalled_q;
  logic [WIDTH-1:0] payload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= valid && !ready;
    end
  end

  always_ff @(posedge clk) begin
    if (valid && !ready && !stalled_q) begin
      payload_q <= payload;
    end
  end

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stalled_q |-> valid)
  else $error("handshake: valid dropped before ready");

  logic payload_changed;

  always_comb begin
    payload_changed = 1'b0;
    if (stalled_q) begin
      payload_changed = (payload != payload_q);
    end
  end

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stalled_q |-> !payload_changed)
  else $error("handshake: payload changed while stalled");

endmodule

/* verilator coverage_on */

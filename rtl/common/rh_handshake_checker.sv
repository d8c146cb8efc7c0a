// Valid-ready protocol assertions for one handshake, bound by its owner.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
module rh_handshake_checker #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("handshake: valid is unknown");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("handshake: valid dropped before ready");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload))
  else $error("handshake: payload changed while stalled");

endmodule

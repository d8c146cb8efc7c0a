// Ordering invariants of the retirement buffer.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
module rh_table_retire_checker #(
    parameter int unsigned RETIRE_DEPTH = 128
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [RETIRE_DEPTH-1:0] done_q,
    input logic [RETIRE_DEPTH-1:0] done_set,
    input logic [RETIRE_DEPTH-1:0] done_clear,
    input logic                    issue_s2,
    input logic                    skid_push_ready
);

  property p_single_result;
    @(posedge clk) disable iff (!rst_n) (done_q & done_set) == '0;
  endproperty
  a_single_result :
  assert property (p_single_result)
  else $error("second result for a retirement entry");

  property p_retire_ready;
    @(posedge clk) disable iff (!rst_n) (done_clear & ~done_q) == '0;
  endproperty
  a_retire_ready :
  assert property (p_retire_ready)
  else $error("entry retired before its result");

  property p_skid_room;
    @(posedge clk) disable iff (!rst_n) issue_s2 |-> skid_push_ready;
  endproperty
  a_skid_room :
  assert property (p_skid_room)
  else $error("retired group pushed into a full skid");

endmodule

bind rh_table_retire rh_table_retire_checker #(.RETIRE_DEPTH(RETIRE_DEPTH)) u_checker (.*);

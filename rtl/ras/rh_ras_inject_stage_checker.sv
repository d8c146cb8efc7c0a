// Injection stage invariants, bound to rh_ras_inject_stage.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_ras_inject_stage_checker (
    input logic                clk,
    input logic                rst_n,
    input rh_pkg::ras_inject_t ras_stage_arm,
    input rh_pkg::ras_inject_t stage_mem_inject,
    input logic                mem_stage_taken,
    input logic                stage_ras_taken
);

  // Flops hold random values until the first reset, so nothing is checked before it.
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  a_taken_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_stage_taken |-> (stage_mem_inject != '0))
  else $error("inject stage: a take without an armed flip");

  a_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (stage_mem_inject != '0) && !mem_stage_taken |=> $stable(
      stage_mem_inject
  ) || ($past(
      ras_stage_arm
  ) != '0))
  else $error("inject stage: the armed flip changed before it was taken");

  a_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_stage_taken && (ras_stage_arm == '0) |=> (stage_mem_inject == '0))
  else $error("inject stage: a taken flip stayed armed");

  a_taken_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_stage_taken |=> stage_ras_taken)
  else $error("inject stage: a take was not reported");

endmodule

bind rh_ras_inject_stage rh_ras_inject_stage_checker u_checker (.*);

/* verilator coverage_on */

// Response tracking assertions, bound to rh_write_response.
/* verilator lint_off SYNCASYNCNET */
// Whole ports come in for the bind, and only some are checked.
/* verilator lint_off UNUSEDSIGNAL */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_write_response_checker
  import rh_pkg::*;
#(
    parameter int unsigned TRACK_DEPTH = 64,
    localparam int unsigned SLOT_W = $clog2(TRACK_DEPTH)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    push_valid_q,
    input job_tag_t                                push_job_q,
    input logic     [NUM_JOB_TAGS-1:0][SLOT_W-1:0] write_slot_q,
    input logic     [NUM_JOB_TAGS-1:0][SLOT_W-1:0] read_slot_q,
    input logic                                    pop_any,
    input job_tag_t                                pop_job,
    input logic                                    answer_valid,
    input logic     [NUM_JOB_TAGS-1:0]             track_pop,
    input logic     [NUM_JOB_TAGS-1:0]             track_push
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // A pop reads its word before a write in the same cycle lands, so the
  // write of a line must come before the read of its B.
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pop_any && push_valid_q && push_job_q == pop_job |->
      write_slot_q[push_job_q] != read_slot_q[pop_job])
  else $error("response: job %0d tracking word read in the cycle it is written", pop_job);

  a_answer_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) answer_valid == $past(pop_any, 2))
  else $error("response: answer out of step with its pop");

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(track_push))
  else $error("response: two tracking pushes in one cycle");

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(track_pop))
  else $error("response: two tracking pops in one cycle");

endmodule

bind rh_write_response rh_write_response_checker #(
    .TRACK_DEPTH(TRACK_DEPTH)
) u_response_checker (.*);

/* verilator coverage_on */

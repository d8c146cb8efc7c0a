// Invariants of the register stages between the sequencer and the units, bound to rh_qae.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// The whole job comes in by port for the bind, and only its stability is checked.
/* verilator lint_off UNUSEDSIGNAL */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_qae_stage_checker
  import rh_pkg::*;
(
    input logic      clk,
    input logic      unit_rst_n,
    input unit_job_t seq_exec_job,
    input logic      seq_filter_job_valid_s1,
    input logic      seq_part_job_valid_s1,
    input logic      seq_sort_job_valid_s1,
    input logic      seq_filter_abort_s1,
    input logic      seq_part_abort_s1,
    input logic      seq_sort_abort_s1,
    input logic      seq_wr_settle_valid,
    input logic      seq_wr_open0_valid_s1,
    input logic      seq_wr_job_valid_s1,
    input logic      seq_wr_abort_valid_s1
);

  // Flops hold random values until the first reset, so nothing is checked before it.
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // JOB STAGES
  // The stages do not copy the job, so the sequencer must hold it.
  a_job_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n || !reset_seen)
      seq_filter_job_valid_s1 || seq_part_job_valid_s1 || seq_sort_job_valid_s1
      |-> $stable(
      seq_exec_job
  ))
  else $error("stages: the job changed while a stage held it");

  a_one_unit :
  assert property (@(posedge clk) disable iff (!unit_rst_n || !reset_seen) $onehot0(
      {seq_filter_job_valid_s1, seq_part_job_valid_s1, seq_sort_job_valid_s1}
  ))
  else $error("stages: a job offered to two units");

  a_abort_alone :
  assert property (@(posedge clk) disable iff (!unit_rst_n || !reset_seen)
      !(seq_filter_job_valid_s1 && seq_filter_abort_s1) && !(seq_part_job_valid_s1 && seq_part_abort_s1)
      && !(seq_sort_job_valid_s1 && seq_sort_abort_s1))
  else $error("stages: a unit was offered a job in the cycle of its abort");

  // WRITE ENGINE COMMANDS
  a_open_before_settle :
  assert property (@(posedge clk) disable iff (!unit_rst_n || !reset_seen)
      seq_wr_settle_valid |-> !seq_wr_open0_valid_s1)
  else $error("stages: a settle was sent while the open of its job waited");

  a_open_after_start :
  assert property (@(posedge clk) disable iff (!unit_rst_n || !reset_seen)
      seq_wr_open0_valid_s1 |-> !seq_wr_job_valid_s1 && !seq_wr_abort_valid_s1)
  else $error("stages: an open met the start or the abort of a job");

endmodule

bind rh_qae rh_qae_stage_checker u_stage_checker (
    .clk                    (clk),
    .unit_rst_n             (unit_rst_n),
    .seq_exec_job           (seq_exec_job),
    .seq_filter_job_valid_s1(seq_filter_job_valid_s1),
    .seq_part_job_valid_s1  (seq_part_job_valid_s1),
    .seq_sort_job_valid_s1  (seq_sort_job_valid_s1),
    .seq_filter_abort_s1    (seq_filter_abort_s1),
    .seq_part_abort_s1      (seq_part_abort_s1),
    .seq_sort_abort_s1      (seq_sort_abort_s1),
    .seq_wr_settle_valid    (seq_wr_settle_valid),
    .seq_wr_open0_valid_s1  (seq_wr_open0_valid_s1),
    .seq_wr_job_valid_s1    (seq_wr_job_valid_s1),
    .seq_wr_abort_valid_s1  (seq_wr_abort_valid_s1)
);

/* verilator coverage_on */

// Handshake and completion assertions of the job sequencer, bound to rh_job_sequencer.
/* verilator lint_off SYNCASYNCNET */
// Whole structs come in by port for the bind, and only some fields are checked.
/* verilator lint_off UNUSEDSIGNAL */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_sequencer_checker
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input seq_state_e state_q,
    input logic       fe_seq_job_valid,
    input logic       seq_fe_job_ready,
    input logic       seq_fe_done_valid,
    input job_done_t  seq_fe_done,

    input logic     seq_dec_cmd_valid,
    input logic     dec_seq_cmd_ready,
    input dec_cmd_t seq_dec_cmd,
    input logic     seq_ht_cmd_valid,
    input logic     ht_seq_cmd_ready,
    input ht_cmd_t  seq_ht_cmd,
    input logic     seq_wr_open_valid,
    input logic     wr_seq_open_ready,
    input wr_open_t seq_wr_open,

    input logic seq_dec_abort,
    input logic seq_hash_abort,
    input logic seq_ht_abort,
    input logic seq_rd_abort_valid,
    input logic seq_wr_abort_valid,
    input logic seq_wr_settle_valid,
    input logic settle_sent_q,

    input logic      seq_exec_job_valid,
    input logic      exec_seq_job_ready,
    input unit_job_t seq_exec_job,
    input logic      seq_exec_abort,
    input logic      exec_seq_done_valid,

    input logic          fe_seq_abort_valid,
    input logic          fe_seq_abort_silent,
    input logic          fe_seq_table_held,
    input ring_t         fe_seq_table_owner,
    input logic          fe_seq_table_release_valid,
    input table_state_e  table_state_q,
    input job_dispatch_t job_q,
    input logic          internal_q
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  // A command may be withdrawn only by an abort of its job.
  a_dec_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_dec_cmd_valid && !dec_seq_cmd_ready |=> seq_dec_cmd_valid || seq_dec_abort)
  else $error("sequencer: decoder command withdrawn");

  a_dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_dec_cmd_valid && !dec_seq_cmd_ready && !seq_dec_abort |=> $stable(
      seq_dec_cmd
  ))
  else $error("sequencer: decoder command changed while stalled");

  a_ht_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_ht_cmd_valid && !ht_seq_cmd_ready |=> seq_ht_cmd_valid || seq_ht_abort)
  else $error("sequencer: table command withdrawn");

  a_ht_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_ht_cmd_valid && !ht_seq_cmd_ready && !seq_ht_abort |=> $stable(
      seq_ht_cmd
  ))
  else $error("sequencer: table command changed while stalled");

  a_open_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_wr_open_valid && !wr_seq_open_ready |=> seq_wr_open_valid || seq_wr_abort_valid)
  else $error("sequencer: write open withdrawn");

  a_open_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_wr_open_valid && !wr_seq_open_ready && !seq_wr_abort_valid |=> $stable(
      seq_wr_open
  ))
  else $error("sequencer: write open changed while stalled");

  a_exec_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_exec_job_valid && !exec_seq_job_ready |=> seq_exec_job_valid || seq_exec_abort)
  else $error("sequencer: unit job withdrawn");

  a_exec_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_exec_job_valid && !exec_seq_job_ready && !seq_exec_abort |=> $stable(
      seq_exec_job
  ))
  else $error("sequencer: unit job changed while stalled");

  // ==========================================================================
  // JOB FLOW
  // ==========================================================================
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_fe_job_ready |-> !seq_fe_done_valid)
  else $error("sequencer: ready for a job while reporting one");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_fe_done_valid |=> !seq_fe_done_valid)
  else $error("sequencer: done held for two cycles");

  a_done_code :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_fe_done_valid |-> seq_fe_done.code != CC_PENDING)
  else $error("sequencer: done without a completion code");

  a_abort_together :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_rd_abort_valid |-> seq_dec_abort && seq_hash_abort && seq_ht_abort
                             && seq_wr_abort_valid && seq_exec_abort)
  else $error("sequencer: units of one job aborted in different cycles");

  a_settle_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_wr_settle_valid |-> !settle_sent_q)
  else $error("sequencer: second settle for one job");

  a_no_job_in_flight_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (state_q == SEQ_IDLE) |-> !seq_dec_cmd_valid && !seq_ht_cmd_valid && !seq_wr_open_valid
                                && !seq_exec_job_valid)
  else $error("sequencer: unit command while idle");

  // ==========================================================================
  // TABLE OWNERSHIP
  // ==========================================================================
  // An ABORT fails the holder's job but keeps the table with its ring. Until
  // that job reports, the table may be released only by a ring reset, which
  // reaches the sequencer as a silent abort in the same cycle as the release.
  logic holder_job;
  logic abort_holder_now;
  logic abort_holder_q;
  logic build_failed;

  assign holder_job = fe_seq_table_held && (fe_seq_table_owner == job_q.ring);
  assign abort_holder_now = fe_seq_abort_valid && !fe_seq_abort_silent && holder_job
                          && (state_q != SEQ_IDLE) && (state_q != SEQ_REPORT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_holder_q <= 1'b0;
    end else if (seq_fe_done_valid) begin
      abort_holder_q <= 1'b0;
    end else if (abort_holder_now) begin
      abort_holder_q <= 1'b1;
    end
  end

  a_abort_keeps_table :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (abort_holder_now || abort_holder_q) && fe_seq_table_release_valid |-> fe_seq_abort_silent)
  else $error("sequencer: table released by an ABORT of its holder");

  // UNSUPPORTED is the one failure of a BUILD that leaves the table as it was.
  assign build_failed = seq_fe_done_valid && !internal_q
                      && (job_q.desc.control.opcode == OP_BUILD)
                      && (seq_fe_done.code != CC_SUCCESS) && (seq_fe_done.code != CC_UNSUPPORTED);

  a_failed_build_invalid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      build_failed && holder_job && !fe_seq_table_release_valid |=> table_state_q == TABLE_INVALID)
  else $error("sequencer: failed BUILD left the table it holds valid");

  c_abort_holder :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) abort_holder_now);

  c_release_while_running :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fe_seq_table_release_valid && (state_q != SEQ_IDLE));

  c_recovery :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) table_state_q == TABLE_RECOVERY);

  c_unit_done_abort :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) exec_seq_done_valid && seq_exec_abort);

  c_job_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) fe_seq_job_valid && !seq_fe_job_ready);

endmodule

bind rh_job_sequencer rh_sequencer_checker u_sequencer_checker (.*);

/* verilator coverage_on */

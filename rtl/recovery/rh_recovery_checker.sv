// Handshake and sequencing assertions of the recovery controller.
/* verilator lint_off SYNCASYNCNET */
// Whole structs come in by port for the bind, and only some fields are checked.
/* verilator lint_off UNUSEDSIGNAL */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_recovery_checker
  import rh_pkg::*;
  import rh_recovery_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [            3:0] state_q,
    input logic                   busy,
    input logic [RCV_LEVEL_W-1:0] level_q,
    input logic                   fallback_q,
    input logic                   capture,
    input logic                   sort_rcv_join_active,

    input logic          fe_rcv_job_valid,
    input logic          rcv_fe_job_ready,
    input logic          rcv_fe_done_valid,
    input job_done_t     rcv_fe_done,
    input logic          rcv_seq_job_valid,
    input logic          seq_rcv_job_ready,
    input job_dispatch_t rcv_seq_job,
    input logic          rcv_seq_job_internal,
    input logic          seq_rcv_done_valid,
    input logic          rcv_seq_table_invalidate,
    input logic          abort_pending,

    input rcv_field_t                      rcv_filter_field,
    input logic       [NUM_WR_STREAMS-1:0] rcv_splice_arm,
    input logic                            rcv_splice_flush
);

  // Flops hold random values until the first reset, so nothing is checked before it.
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam logic [3:0] STATE_BEGIN = 4'd1;
  localparam logic [3:0] STATE_ISSUE = 4'd8;
  localparam logic [3:0] STATE_WAIT = 4'd9;
  localparam logic [3:0] STATE_REPORT = 4'd14;

  // ==========================================================================
  // INTERNAL JOB HANDSHAKE
  // ==========================================================================
  a_issue_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && rcv_seq_job_valid && !seq_rcv_job_ready |=> rcv_seq_job_valid)
  else $error("recovery: internal job withdrawn");

  a_issue_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && rcv_seq_job_valid && !seq_rcv_job_ready |=> $stable(
      rcv_seq_job
  ))
  else $error("recovery: internal job changed while stalled");

  a_internal_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rcv_seq_job_valid && seq_rcv_job_ready |-> rcv_seq_job_internal == busy)
  else $error("recovery: job handed over with the wrong origin");

  a_one_internal_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (state_q == STATE_WAIT) |-> !rcv_seq_job_valid)
  else $error("recovery: second internal job while one runs");

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && seq_rcv_done_valid |-> (state_q == STATE_WAIT))
  else $error("recovery: done of an internal job that was not issued");

  // ==========================================================================
  // FRONT END
  // ==========================================================================
  a_no_take_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy |-> !rcv_fe_job_ready)
  else $error("recovery: front end job taken during recovery");

  a_done_only_at_report :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && rcv_fe_done_valid |-> (state_q == STATE_REPORT))
  else $error("recovery: done to the front end before recovery ended");

  a_report_code :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && rcv_fe_done_valid |-> (rcv_fe_done.code != CC_PENDING)
                                    && ((rcv_fe_done.code == CC_SUCCESS)
                                        == rcv_fe_done.flags[FLAG_RECOVERED]))
  else $error("recovery: done without a code, or RECOVERED not set on success alone");

  a_invalidate_on_failure :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rcv_seq_table_invalidate |-> (state_q == STATE_REPORT) && (rcv_fe_done.code != CC_SUCCESS))
  else $error("recovery: table invalidated outside a failed report");

  // ==========================================================================
  // INVARIANTS
  // ==========================================================================
  a_split_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && rcv_seq_job_valid && (rcv_seq_job.desc.control.opcode == OP_PARTITION)
      && !fallback_q
      |-> (rcv_seq_job.params.config_word.fanout_log2 == 4'(RCV_FANOUT_LOG2))
          && (rcv_seq_job.params.config_word.radix_shift == 6'({level_q, 2'b00}))
          && (level_q != RCV_LEVEL_W'(RCV_LEVELS)))
  else $error("recovery: split past depth 3 or on the wrong field");

  // The gather ahead of a sort-merge filters and splits on the field of depth 3
  a_gather_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && rcv_seq_job_valid && (rcv_seq_job.desc.control.opcode == OP_PARTITION)
      && fallback_q
      |-> (level_q == RCV_LEVEL_W'(RCV_LEVELS))
          && (rcv_seq_job.params.config_word.radix_shift == rcv_filter_field.shift)
          && rcv_filter_field.enable)
  else $error("recovery: gather away from depth 3 or off its own field");

  a_smj_at_depth_three :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && rcv_seq_job_valid && (rcv_seq_job.desc.control.opcode == OP_SMJ)
      |-> fallback_q && (level_q == RCV_LEVEL_W'(RCV_LEVELS)) && !rcv_filter_field.enable)
  else $error("recovery: sort-merge outside the depth-3 fallback");

  a_gather_keeps_offsets :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fallback_q |-> !capture)
  else $error("recovery: gather offsets written into the work stack");

  a_join_only_in_smj :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && (rcv_splice_arm != '0) && (state_q != STATE_ISSUE) |-> sort_rcv_join_active)
  else $error("recovery: splice armed outside a job hand-over or a join pass");

  a_filter_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !busy |-> !rcv_filter_field.enable)
  else $error("recovery: row filter on outside recovery");

  a_splice_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !busy |-> (rcv_splice_arm == '0))
  else $error("recovery: splice armed outside recovery");

  a_no_arm_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && abort_pending |-> (rcv_splice_arm == '0))
  else $error("recovery: splice armed for a job whose abort is pending");

  // A failed recovery empties the write skids in its report cycle, and only then
  a_flush_at_failed_report :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && rcv_fe_done_valid |-> rcv_splice_flush == (rcv_fe_done.code != CC_SUCCESS))
  else $error("recovery: failed report without a skid flush, or a flush on success");

  a_flush_only_at_report :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rcv_splice_flush |-> busy && rcv_fe_done_valid)
  else $error("recovery: write skids flushed outside a recovery report");

  a_filter_from_level_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rcv_filter_field.enable |-> rcv_filter_field.shift <= 6'd8)
  else $error("recovery: row filter on a field past depth 3");

  // ==========================================================================
  // WORK STACK
  // ==========================================================================
  // A push is the step from a split into its first sub-partition, a pop the
  // step back after the last one. Level 0 is the copied stream, never popped to.
  localparam logic [3:0] STATE_RESULT = 4'd10;
  localparam logic [3:0] STATE_ADVANCE = 4'd12;

  logic [RCV_LEVEL_W-1:0] level_prev_q;
  logic [            3:0] state_prev_q;
  logic                   busy_prev_q;
  logic                   fallback_prev_q;
  logic [  RCV_LEVEL_W:0] level_wide;
  logic [  RCV_LEVEL_W:0] level_before;
  logic                   stack_moved;
  logic                   stack_check;

  always_ff @(posedge clk) begin
    level_prev_q    <= level_q;
    state_prev_q    <= state_q;
    busy_prev_q     <= busy && rst_n;
    fallback_prev_q <= fallback_q;
  end

  assign level_wide   = {1'b0, level_q};
  assign level_before = {1'b0, level_prev_q};
  assign stack_moved  = level_q != level_prev_q;
  assign stack_check  = busy && busy_prev_q && (state_prev_q != STATE_BEGIN);

  a_push_pop_by_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stack_check && stack_moved
      |-> (level_wide == level_before + 1'b1) || (level_wide + 1'b1 == level_before))
  else $error("recovery: work stack moved by more than one level");

  a_push_after_split :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stack_check && (level_wide == level_before + 1'b1)
      |-> (state_prev_q == STATE_RESULT) && !fallback_prev_q)
  else $error("recovery: push other than into a finished split");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stack_check && (level_wide + 1'b1 == level_before)
      |-> (state_prev_q == STATE_ADVANCE) && (level_before > 3'd1))
  else $error("recovery: pop below depth 1 or outside the walk");

  // Every push is matched by a pop before a recovery succeeds
  a_balanced_at_report :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      busy && rcv_fe_done_valid && (rcv_fe_done.code == CC_SUCCESS)
      |-> level_q <= RCV_LEVEL_W'(1))
  else $error("recovery: success reported with the work stack not unwound");

  c_recovery_report :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy && rcv_fe_done_valid);

  c_depth_two :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) level_q == RCV_LEVEL_W'(2));

  c_fallback_join :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy && sort_rcv_join_active);

  // The controller takes a PROBE only while the sequencer is idle and issues
  // each internal job after the sequencer reported the one before, so the
  // sequencer is always ready when the controller issues.
  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (state_q == STATE_ISSUE) |-> seq_rcv_job_ready)
  else $error("recovery: internal job issued while the sequencer is busy");

endmodule

bind rh_recovery_controller rh_recovery_checker u_checker (
    .*,
    .state_q(state_q)
);

/* verilator coverage_on */

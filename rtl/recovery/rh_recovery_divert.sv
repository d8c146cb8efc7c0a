// Picks out the PROBEs that a table marked for recovery sends to the recovery controller.
module rh_recovery_divert
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          busy,
    input  logic          fe_rcv_job_valid,
    input  job_dispatch_t fe_rcv_job,
    input  logic          fe_rcv_table_held,
    input  ring_t         fe_rcv_table_owner,
    input  logic          seq_rcv_job_ready,
    input  logic          seq_rcv_table_invalid,
    input  logic          seq_rcv_table_recovery,
    output logic          decided,
    output logic          divert,
    output logic          pass_fire,
    output logic          divert_fire
);

  // A job is looked at for a cycle while the sequencer is idle, so the table
  // state it is checked against cannot change under it. The sequencer would
  // refuse exactly these PROBEs as UNSUPPORTED.
  logic               decided_q;
  logic               divert_check_q;
  logic               holder;
  table_state_e       table_state;
  logic         [7:0] check_code;
  logic               check_is_probe;

  // verilator lint_off PINCONNECTEMPTY
  // Only the outcome and the opcode class of the check are needed here.
  rh_job_check u_check (
      .job             (fe_rcv_job),
      .holder          (holder),
      .table_state     (table_state),
      .build_count     ('0),
      .check_code      (check_code),
      .check_detail    (),
      .check_invalidate(),
      .is_build        (),
      .is_probe        (check_is_probe),
      .takes_table     (),
      .exec_select     (),
      .output0         ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign holder = fe_rcv_table_held && (fe_rcv_table_owner == fe_rcv_job.ring);

  always_comb begin
    table_state = TABLE_VALID;
    if (seq_rcv_table_invalid) begin
      table_state = TABLE_INVALID;
    end else if (seq_rcv_table_recovery) begin
      table_state = TABLE_RECOVERY;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q      <= 1'b0;
      divert_check_q <= 1'b0;
    end else begin
      decided_q <= !busy && fe_rcv_job_valid && seq_rcv_job_ready && !pass_fire && !divert_fire;
      divert_check_q <= check_is_probe && (check_code == CC_UNSUPPORTED);
    end
  end

  assign divert      = divert_check_q && holder && seq_rcv_table_recovery;
  assign pass_fire   = !busy && decided_q && !divert && fe_rcv_job_valid && seq_rcv_job_ready;
  assign divert_fire = !busy && decided_q && divert && fe_rcv_job_valid && seq_rcv_job_ready;

  assign decided     = decided_q;

endmodule

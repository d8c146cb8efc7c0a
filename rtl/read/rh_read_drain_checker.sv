// Abort and discard assertions of the read drain, bound to rh_read_drain.
/* verilator lint_off SYNCASYNCNET */
// Whole structs come in by port for the bind, and only some fields are checked.
/* verilator lint_off UNUSEDSIGNAL */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_read_drain_checker
  import rh_pkg::*;
#(
    parameter  int unsigned SLOTS  = 32,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic     [SLOTS-1:0] slot_discard_q,
    input logic     [SLOTS-1:0] drain_request,
    input logic     [SLOTS-1:0] drain_grant,
    input logic                 drain_free,
    input logic                 abort_valid,
    input job_tag_t             abort_job,
    input logic                 rd_unit_data_valid,
    input rd_data_t             rd_unit_data,
    input logic                 ram_read_correctable,
    input logic                 rd_seq_corrected_valid,
    input job_tag_t             rd_seq_corrected_job
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned WAIT_W = SLOT_W + 2;
  localparam int unsigned STAGES = 3;  // pick to output

  // GRANTS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(drain_grant))
  else $error("read drain: grants %b", drain_grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (drain_grant & ~drain_request) == '0)
  else $error("read drain: grant %b without a request", drain_grant);

  // DISCARDED SLOTS
  // A discarded slot with every response in keeps its request until it is freed, within one
  // turn of the round robin.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic              waiting;
    logic              waiting_q;
    logic [WAIT_W-1:0] wait_q;

    assign waiting = drain_request[slot] && slot_discard_q[slot] && !drain_grant[slot];

    // The request of the cycle before is registered here rather than taken by |=>, which the
    // simulator evaluated against the wrong cycle inside this generate loop at the top level
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q    <= '0;
        waiting_q <= 1'b0;
      end else begin
        wait_q    <= waiting ? wait_q + 1'b1 : '0;
        waiting_q <= waiting;
      end
    end

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        waiting_q |-> drain_request[slot] && slot_discard_q[slot])
    else $error("read drain: discarded slot %0d left its stream head before it was freed", slot);

    a_drain_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wait_q < WAIT_W'(SLOTS))
    else $error("read drain: discarded slot %0d waited %0d cycles", slot, wait_q);

    a_discard_freed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        drain_grant[slot] && slot_discard_q[slot] |-> drain_free)
    else $error("read drain: discarded slot %0d granted without being freed", slot);
  end

  // ABORT CUT
  logic     [STAGES-1:0] abort_seen_q;
  job_tag_t [STAGES-1:0] abort_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= '0;
      abort_job_q  <= '0;
    end else begin
      abort_seen_q <= {abort_seen_q[STAGES-2:0], abort_valid};
      abort_job_q  <= {abort_job_q[STAGES-2:0], abort_job};
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    a_abort_cut :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rd_unit_data_valid && (rd_unit_data.stream != stream_t'(STREAM_FRONTEND))
        |-> !abort_seen_q[stage] || (abort_job_q[stage] != rd_unit_data.job))
    else $error("read drain: line of job %0d delivered after its abort", rd_unit_data.job);
  end

  // CORRECTED LINES
  logic     corrected_line_q;
  job_tag_t corrected_line_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_line_q     <= 1'b0;
      corrected_line_job_q <= '0;
    end else begin
      corrected_line_q <= rd_unit_data_valid && ram_read_correctable
                        && (rd_unit_data.stream != stream_t'(STREAM_FRONTEND));
      corrected_line_job_q <= rd_unit_data.job;
    end
  end

  a_corrected_report :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rd_seq_corrected_valid == corrected_line_q)
  else $error("read drain: corrected report does not match the line delivered");

  a_corrected_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rd_seq_corrected_valid |-> rd_seq_corrected_job == corrected_line_job_q)
  else $error("read drain: corrected report names job %0d", rd_seq_corrected_job);

endmodule

bind rh_read_drain rh_read_drain_checker #(.SLOTS(SLOTS)) u_drain_checker (.*);

/* verilator coverage_on */

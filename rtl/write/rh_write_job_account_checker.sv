// Per-job write accounting assertions, bound to rh_write_job_account.
/* verilator lint_off SYNCASYNCNET */
// Whole ports come in for the bind, and only some are checked.
/* verilator lint_off UNUSEDSIGNAL */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_write_job_account_checker
  import rh_pkg::*;
  import rh_write_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             register_s2,
    input job_tag_t                         register_tag,
    input logic        [NUM_WR_STREAMS-1:0] burst_push,
    input job_tag_t    [NUM_WR_STREAMS-1:0] burst_push_job,
    input logic                             data_line_push,
    input job_tag_t                         data_line_push_job,
    input logic        [  NUM_JOB_TAGS-1:0] discard_job,
    input logic        [  NUM_JOB_TAGS-1:0] track_pop,
    input logic                             wr_seq_settled_valid,
    input wr_settled_t                      wr_seq_settled,
    input logic        [  NUM_JOB_TAGS-1:0] job_busy
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned OUTSTANDING_W = 10;

  // OUTSTANDING WRITES
  for (genvar job = 0; job < NUM_JOB_TAGS; job++) begin : g_job
    logic [OUTSTANDING_W-1:0] outstanding_q;
    logic [OUTSTANDING_W-1:0] queued;
    logic [OUTSTANDING_W-1:0] answered;

    always_comb begin
      queued = OUTSTANDING_W'(data_line_push && data_line_push_job == job_tag_t'(job));
      for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
        queued = queued + OUTSTANDING_W'(burst_push[stream]
            && burst_push_job[stream] == job_tag_t'(job));
      end
      answered = OUTSTANDING_W'(track_pop[job]) + OUTSTANDING_W'(discard_job[job]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + queued - answered;
      end
    end

    a_answer_expected :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) answered <= outstanding_q)
    else $error("write account: job %0d answered with no write outstanding", job);

    a_settled_after_writes :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        wr_seq_settled_valid && (wr_seq_settled.job == job_tag_t'(job)) |-> outstanding_q == '0)
    else $error("write account: job %0d settled with %0d writes outstanding", job, outstanding_q);

    // ONE REPORT PER REGISTRATION
    logic reported_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reported_q <= 1'b1;
      end else if (register_s2 && register_tag == job_tag_t'(job)) begin
        reported_q <= 1'b0;
      end else if (wr_seq_settled_valid && wr_seq_settled.job == job_tag_t'(job)) begin
        reported_q <= 1'b1;
      end
    end

    a_settled_once :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        wr_seq_settled_valid && (wr_seq_settled.job == job_tag_t'(job)) |-> !reported_q)
    else $error("write account: job %0d settled twice, or before it was registered", job);

    a_busy_when_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) outstanding_q != '0 |-> job_busy[job])
    else $error("write account: job %0d idle with %0d writes outstanding", job, outstanding_q);
  end

endmodule

bind rh_write_job_account rh_write_job_account_checker u_account_checker (.*);

/* verilator coverage_on */

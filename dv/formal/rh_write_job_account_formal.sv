// Formal harness of the write job accounting, counting each job's writes without a response.
module rh_write_job_account_formal
  import rh_pkg::*;
  import rh_write_pkg::*;
(
    input logic clk,
    input logic reset_request,

    input logic                            register_s1,
    input logic                            register_s2,
    input job_tag_t                        register_tag,
    input logic       [NUM_WR_STREAMS-1:0] burst_push,
    input job_tag_t   [NUM_WR_STREAMS-1:0] burst_push_job,
    input logic                            data_line_push,
    input job_tag_t                        data_line_push_job,
    input logic       [  NUM_JOB_TAGS-1:0] discard_job,
    input logic                            bytes_add_valid,
    input logic       [ BURST_BYTES_W-1:0] bytes_add,
    input job_tag_t                        grant_job,
    input logic       [  NUM_JOB_TAGS-1:0] track_pop,
    input logic                            answer_valid,
    input job_tag_t                        answer_job,
    input logic                            answer_error,
    input line_addr_t                      answer_line,
    input logic       [  NUM_JOB_TAGS-1:0] answer_busy,
    input logic       [  NUM_JOB_TAGS-1:0] poison_job,
    input logic                            poison_all,
    input logic                            poison_pending,
    input logic       [  NUM_JOB_TAGS-1:0] corrected_job,
    input logic       [NUM_WR_STREAMS-1:0] stream_overflow_valid,
    input job_tag_t   [NUM_WR_STREAMS-1:0] stream_overflow_job,
    input addr_t      [NUM_WR_STREAMS-1:0] stream_overflow_address,
    input logic       [NUM_WR_STREAMS-1:0] stream_active,
    input job_tag_t   [NUM_WR_STREAMS-1:0] stream_job,
    input logic                            data_line_refused,
    input job_tag_t                        data_line_refused_job,
    input addr_t                           data_line_refused_address,
    input logic       [  NUM_JOB_TAGS-1:0] data_line_check_busy,
    input logic                            seq_wr_settle_valid,
    input job_tag_t                        seq_wr_settle_job,
    input logic                            seq_wr_abort_valid,
    input job_tag_t                        seq_wr_abort_job
);

  localparam int unsigned OUTSTANDING_W = 10;
  localparam int unsigned OUTSTANDING_MAX = 500;  // keeps the count of the unit from wrapping

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // UNIT
  logic                           settled_valid;
  wr_settled_t                    settled;
  logic        [NUM_JOB_TAGS-1:0] job_aborted;
  logic        [NUM_JOB_TAGS-1:0] job_busy;

  rh_write_job_account u_account (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .register_s1              (register_s1),
      .register_s2              (register_s2),
      .register_tag             (register_tag),
      .burst_push               (burst_push),
      .burst_push_job           (burst_push_job),
      .data_line_push           (data_line_push),
      .data_line_push_job       (data_line_push_job),
      .discard_job              (discard_job),
      .bytes_add_valid          (bytes_add_valid),
      .bytes_add                (bytes_add),
      .grant_job                (grant_job),
      .track_pop                (track_pop),
      .answer_valid             (answer_valid),
      .answer_job               (answer_job),
      .answer_error             (answer_error),
      .answer_line              (answer_line),
      .answer_busy              (answer_busy),
      .poison_job               (poison_job),
      .poison_all               (poison_all),
      .poison_pending           (poison_pending),
      .corrected_job            (corrected_job),
      .stream_overflow_valid    (stream_overflow_valid),
      .stream_overflow_job      (stream_overflow_job),
      .stream_overflow_address  (stream_overflow_address),
      .stream_active            (stream_active),
      .stream_job               (stream_job),
      .data_line_refused        (data_line_refused),
      .data_line_refused_job    (data_line_refused_job),
      .data_line_refused_address(data_line_refused_address),
      .data_line_check_busy     (data_line_check_busy),
      .seq_wr_settle_valid      (seq_wr_settle_valid),
      .seq_wr_settle_job        (seq_wr_settle_job),
      .seq_wr_abort_valid       (seq_wr_abort_valid),
      .seq_wr_abort_job         (seq_wr_abort_job),
      .wr_seq_settled_valid     (settled_valid),
      .wr_seq_settled           (settled),
      .job_aborted              (job_aborted),
      .job_busy                 (job_busy)
  );

  // ENVIRONMENT
  // A stream is active while it queues a burst, and a data line is in the check stages of its
  // job when it is queued, as in the write engine.
  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream
    assume property (@(posedge clk) !burst_push[stream]
        || (stream_active[stream] && stream_job[stream] == burst_push_job[stream]));
  end

  assume property (@(posedge clk) !data_line_push || data_line_check_busy[data_line_push_job]);

  // OUTSTANDING WRITES
  // A write leaves by its response or by being dropped, never before it was queued.
  for (genvar job = 0; job < NUM_JOB_TAGS; job++) begin : g_job
    logic [OUTSTANDING_W-1:0] outstanding_q;
    logic [OUTSTANDING_W-1:0] queued;
    logic [OUTSTANDING_W-1:0] answered;
    logic [OUTSTANDING_W-1:0] unit_count;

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

    assume property (@(posedge clk) !rst_n || answered <= outstanding_q);

    assume property (@(posedge clk) !rst_n || outstanding_q < OUTSTANDING_W'(OUTSTANDING_MAX));

    // The settle report leaves only when every queued write of its job has left
    a_settled_after_writes :
    assert property (@(posedge clk) !rst_n || !settled_valid || settled.job != job_tag_t'(job)
        || outstanding_q == '0);

    a_not_busy_when_outstanding :
    assert property (@(posedge clk) !rst_n || outstanding_q == '0 || job_busy[job]);

    // Invariant for the induction: the unit counts the same writes, one cycle late, and takes
    // a dropped write off one cycle late
    always_comb begin
      unit_count = OUTSTANDING_W'(u_account.g_job[job].pending_q)
          + OUTSTANDING_W'(u_account.g_job[job].pending_line_add_q)
          - OUTSTANDING_W'(u_account.g_job[job].discard_q);
      for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
        unit_count = unit_count + OUTSTANDING_W'(u_account.g_job[job].pending_stream_add_q[stream]);
      end
    end

    a_count_matches :
    assert property (@(posedge clk) !rst_n || unit_count == outstanding_q);
  end

endmodule

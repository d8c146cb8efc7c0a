// Arms and clears the write stream splice of a recovery, and empties the write skids when it fails.
module rh_recovery_splice_arm
  import rh_pkg::*;
  import rh_recovery_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          busy,
    input  rcv_job_e                      job_kind,
    input  logic                          job_running,           // issued or waited on
    input  logic                          job_first,             // recovery begins
    input  logic                          job_result,
    input  logic                          job_fire,
    input  logic                          abort_pending,
    input  logic                          failing,               // recovery ends in failure
    input  logic                          build_first,           // the first saved BUILD is copied
    input  logic                          sort_rcv_join_active,
    output logic                          rcv_splice_track,
    output logic                          rcv_splice_clear,
    output logic     [NUM_WR_STREAMS-1:0] rcv_splice_arm,
    output logic                          rcv_splice_flush
);

  localparam int unsigned STREAM_RECORDS = 0;
  localparam int unsigned STREAM_NULLS = 1;

  // The build copies append to one stream pair, and the sub-partition joins
  // to output 0. The tails left by the probe copy are dropped, so the first
  // join starts on a fresh line.
  logic join_active_q;
  logic smj_running;
  logic join_begins;
  logic splice_track_q;

  // The sort unit writes its own scratch runs on the same streams before its
  // join pass, so the splice follows an SMJ only from its join pass on.
  assign smj_running = (job_kind == JOB_SMJ) && job_running;
  assign join_begins = smj_running && sort_rcv_join_active && !join_active_q;

  // The track flag is registered, so the splice select starts at a flop and
  // the sort unit's join flag only reaches flops here and in the splice. It
  // lags the join flag by a cycle. The arm is not delayed, and it takes
  // priority over a clear track flag in the splice, so the tail prefix is
  // still ready a cycle after the join pass starts, which is before the
  // sort unit's writer can reopen its stream.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_active_q  <= 1'b0;
      splice_track_q <= 1'b0;
    end else begin
      join_active_q  <= sort_rcv_join_active;
      splice_track_q <= busy && !(smj_running && !sort_rcv_join_active);
    end
  end

  assign rcv_splice_track = splice_track_q;
  assign rcv_splice_clear = job_first || (job_result && (job_kind == JOB_COPY_PROBE)) || failing;

  // No prefix is armed once an abort is pending, and a failing recovery
  // empties the write skids a cycle after it drops the tails. An internal job
  // aborted in the sequencer's check gets no write abort, so a prefix beat
  // sent for it would otherwise wait in a skid for the next job of any ring.
  logic splice_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_flush_q <= 1'b0;
    end else begin
      splice_flush_q <= failing;
    end
  end

  assign rcv_splice_flush = splice_flush_q;

  always_comb begin
    rcv_splice_arm = '0;
    if (job_fire) begin
      if ((job_kind == JOB_COPY_BUILD) && !build_first) begin
        rcv_splice_arm[STREAM_RECORDS] = 1'b1;
        rcv_splice_arm[STREAM_NULLS]   = 1'b1;
      end
      if (job_kind == JOB_PROBE) begin
        rcv_splice_arm[STREAM_RECORDS] = 1'b1;
      end
    end
    if (join_begins) begin
      rcv_splice_arm[STREAM_RECORDS] = 1'b1;
    end
    if (abort_pending) begin
      rcv_splice_arm = '0;
    end
  end

endmodule

// Per-job write accounting, error capture and settle reports.
module rh_write_job_account
  import rh_pkg::*;
  import rh_write_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job registration
    input logic     register_s1,
    input logic     register_s2,
    input job_tag_t register_tag,

    // Writes queued, issued, dropped and answered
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

    // Parity errors, a cycle after their pop
    input logic       [  NUM_JOB_TAGS-1:0] poison_job,    // the entry named this job
    input logic                            poison_all,    // no tag, or a damaged one
    input logic                            poison_pending,
    input logic       [  NUM_JOB_TAGS-1:0] corrected_job,  // a line buffer read was corrected

    // Overflow and busy sources
    input logic     [NUM_WR_STREAMS-1:0] stream_overflow_valid,
    input job_tag_t [NUM_WR_STREAMS-1:0] stream_overflow_job,
    input addr_t    [NUM_WR_STREAMS-1:0] stream_overflow_address,
    input logic     [NUM_WR_STREAMS-1:0] stream_active,
    input job_tag_t [NUM_WR_STREAMS-1:0] stream_job,
    input logic                          data_line_refused,
    input job_tag_t                      data_line_refused_job,
    input addr_t                         data_line_refused_address,
    input logic     [  NUM_JOB_TAGS-1:0] data_line_check_busy,

    // Sequencer settle and abort
    input  logic        seq_wr_settle_valid,
    input  job_tag_t    seq_wr_settle_job,
    input  logic        seq_wr_abort_valid,
    input  job_tag_t    seq_wr_abort_job,
    output logic        wr_seq_settled_valid,
    output wr_settled_t wr_seq_settled,

    output logic [NUM_JOB_TAGS-1:0] job_aborted,
    output logic [NUM_JOB_TAGS-1:0] job_busy
);

  localparam int unsigned PENDING_W = 10;

  logic [NUM_JOB_TAGS-1:0] settle_requested;
  logic [NUM_JOB_TAGS-1:0] settle_pick;
  logic [NUM_JOB_TAGS-1:0] registering;
  logic [NUM_JOB_TAGS-1:0] job_active;
  logic [NUM_JOB_TAGS-1:0] job_active_q;  // as seen in the cycle of a parity error
  wr_settled_t [NUM_JOB_TAGS-1:0] job_report;

  always_comb begin
    registering = '0;
    if (register_s1 || register_s2) begin
      registering[register_tag] = 1'b1;
    end
  end

  for (genvar job = 0; job < NUM_JOB_TAGS; job++) begin : g_job
    logic  [     PENDING_W-1:0] pending_q;
    logic  [     PENDING_W-1:0] pending_add;
    logic  [               1:0] pending_remove;
    logic                       overflow_q;
    logic                       bad_response_q;
    logic                       poisoned_q;
    logic                       corrected_q;
    logic                       error_seen_q;
    addr_t                      error_address_q;
    logic  [              31:0] bytes_low_q;
    logic  [              31:0] bytes_high_q;
    logic                       bytes_carry_q;
    logic                       settle_q;
    logic                       aborted_job_q;
    logic                       open_q;
    logic                       request_taken;
    logic                       abort_request;
    logic                       settle_request;
    logic                       job_start;
    logic                       job_register;
    logic                       overflow_event;
    addr_t                      overflow_event_address;
    logic                       bad_event;
    logic                       stream_busy;
    logic  [              32:0] bytes_sum;
    logic  [NUM_WR_STREAMS-1:0] pending_stream_add_q;
    logic                       pending_line_add_q;
    logic                       discard_q;
    logic                       bytes_add_valid_q;
    logic  [ BURST_BYTES_W-1:0] bytes_add_q;

    assign job_start    = register_s1 && register_tag == job_tag_t'(job);
    assign job_register = register_s2 && register_tag == job_tag_t'(job);

    // Writes enter the count when queued and leave it at their B or when dropped.
    // Pushes are counted a cycle late to keep the tag compares off the adder,
    // and job_busy covers the cycle in between. A dropped write leaves the
    // count a cycle late too, because the drop comes from the late grant.
    // Until then the count still holds it, so the job stays busy.
    always_comb begin
      pending_add = '0;
      for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
        pending_add = pending_add + PENDING_W'(pending_stream_add_q[stream]);
      end
      pending_add    = pending_add + PENDING_W'(pending_line_add_q);
      // After an abort a B and a dropped burst of the same job can come in
      // the same cycle, and both must leave the count.
      pending_remove = 2'(track_pop[job]) + 2'(discard_q);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_stream_add_q <= '0;
        pending_line_add_q   <= 1'b0;
        discard_q            <= 1'b0;
      end else begin
        for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
          pending_stream_add_q[stream] <= burst_push[stream] &&
              burst_push_job[stream] == job_tag_t'(job);
        end
        pending_line_add_q <= data_line_push && data_line_push_job == job_tag_t'(job);
        discard_q          <= discard_job[job];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q <= '0;
      end else begin
        pending_q <= pending_q + pending_add - PENDING_W'(pending_remove);
      end
    end

    // Overflow from a stream or a refused line, and bad responses
    always_comb begin
      overflow_event         = 1'b0;
      overflow_event_address = '0;
      for (int stream = NUM_WR_STREAMS - 1; stream >= 0; stream--) begin
        if (stream_overflow_valid[stream] && stream_overflow_job[stream] == job_tag_t'(job)) begin
          overflow_event         = 1'b1;
          overflow_event_address = stream_overflow_address[stream];
        end
      end
      if (data_line_refused && data_line_refused_job == job_tag_t'(job)) begin
        overflow_event         = 1'b1;
        overflow_event_address = data_line_refused_address;
      end
    end

    // A bad B is seen with its line once the tracking read is done, and
    // answer_busy holds the job busy until then.
    assign bad_event = answer_valid && answer_error && answer_job == job_tag_t'(job);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overflow_q      <= 1'b0;
        bad_response_q  <= 1'b0;
        poisoned_q      <= 1'b0;
        corrected_q     <= 1'b0;
        error_seen_q    <= 1'b0;
        error_address_q <= '0;
      end else if (job_register) begin
        overflow_q      <= 1'b0;
        bad_response_q  <= 1'b0;
        poisoned_q      <= 1'b0;
        corrected_q     <= 1'b0;
        error_seen_q    <= 1'b0;
        error_address_q <= '0;
      end else begin
        // An entry without a tag, or with a damaged one, fails every job
        // that had writes in the engine when it was popped
        if (poison_job[job] || (poison_all && job_active_q[job])) begin
          poisoned_q <= 1'b1;
        end
        if (corrected_job[job]) begin
          corrected_q <= 1'b1;
        end
        if (overflow_event) begin
          overflow_q <= 1'b1;
        end
        if (bad_event) begin
          bad_response_q <= 1'b1;
        end
        if (!error_seen_q && bad_event) begin
          error_seen_q    <= 1'b1;
          error_address_q <= {answer_line, {LINE_OFFSET_W{1'b0}}};
        end else if (!error_seen_q && overflow_event) begin
          error_seen_q    <= 1'b1;
          error_address_q <= overflow_event_address;
        end
      end
    end

    // BYTE COUNT
    // The granted burst is registered before the add because the grant is
    // decided late in the cycle from awready. The count then carries into its
    // upper word one cycle later. No reader sees either step, because job_busy
    // holds a settle back until both are done.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bytes_add_valid_q <= 1'b0;
        bytes_add_q       <= '0;
      end else begin
        bytes_add_valid_q <= bytes_add_valid && grant_job == job_tag_t'(job);
        if (bytes_add_valid) begin
          bytes_add_q <= bytes_add;
        end
      end
    end

    assign bytes_sum = {1'b0, bytes_low_q} + (bytes_add_valid_q ? 33'(bytes_add_q) : '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bytes_low_q   <= '0;
        bytes_high_q  <= '0;
        bytes_carry_q <= 1'b0;
      end else if (job_register) begin
        bytes_low_q   <= '0;
        bytes_high_q  <= '0;
        bytes_carry_q <= 1'b0;
      end else begin
        bytes_low_q   <= bytes_sum[31:0];
        bytes_carry_q <= bytes_sum[32];
        bytes_high_q  <= bytes_high_q + 32'(bytes_carry_q);
      end
    end

    // A job takes a settle or an abort from its registration until its
    // settled report. One that comes later, as an abort after a fault that
    // met the report, is dropped, so a tag is reported once per registration.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q <= 1'b0;
      end else if (job_register) begin
        open_q <= 1'b1;
      end else if (settle_pick[job]) begin
        open_q <= 1'b0;
      end
    end

    assign request_taken  = (open_q || registering[job]) && !settle_pick[job];
    assign abort_request  = seq_wr_abort_valid && seq_wr_abort_job == job_tag_t'(job);
    assign settle_request = seq_wr_settle_valid && seq_wr_settle_job == job_tag_t'(job);

    // The mark is cleared as the registration starts, so an abort taken in
    // any cycle of the registration still stands once the ports open.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aborted_job_q <= 1'b0;
      end else if (abort_request && request_taken) begin
        aborted_job_q <= 1'b1;
      end else if (job_start) begin
        aborted_job_q <= 1'b0;
      end
    end

    assign job_aborted[job] = aborted_job_q;

    // An abort also asks for a settle, once the job's issued writes are done
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        settle_q <= 1'b0;
      end else if ((settle_request || abort_request) && request_taken) begin
        settle_q <= 1'b1;
      end else if (settle_pick[job]) begin
        settle_q <= 1'b0;
      end
    end

    always_comb begin
      stream_busy = 1'b0;
      for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
        if (stream_active[stream] && stream_job[stream] == job_tag_t'(job)) begin
          stream_busy = 1'b1;
        end
      end
    end

    assign job_active[job] = pending_q != '0 || stream_busy || data_line_check_busy[job] ||
        registering[job] || answer_busy[job] || bytes_carry_q || bytes_add_valid_q ||
        pending_stream_add_q != '0 || pending_line_add_q;
    assign job_busy[job] = job_active[job] || poison_pending;
    assign settle_requested[job] = settle_q;

    assign job_report[job].job = job_tag_t'(job);
    assign job_report[job].error = bad_response_q || overflow_q || poisoned_q;
    assign job_report[job].overflow = overflow_q;
    assign job_report[job].poisoned = poisoned_q;
    assign job_report[job].corrected = corrected_q;
    assign job_report[job].error_address = error_address_q;
    assign job_report[job].bytes_written = {bytes_high_q, bytes_low_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= '0;
    end else begin
      job_active_q <= job_active;
    end
  end

  always_comb begin
    logic [NUM_JOB_TAGS-1:0] ready;
    ready       = settle_requested & ~job_busy;
    settle_pick = ready & (~ready + 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seq_settled_valid <= 1'b0;
      wr_seq_settled       <= '0;
    end else begin
      wr_seq_settled_valid <= settle_pick != '0;
      for (int job = 0; job < NUM_JOB_TAGS; job++) begin
        if (settle_pick[job]) begin
          wr_seq_settled <= job_report[job];
        end
      end
    end
  end

endmodule

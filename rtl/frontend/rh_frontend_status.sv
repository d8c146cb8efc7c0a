// Status write-back, status responses, interrupt events and job counters.
module rh_frontend_status
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 soft_active,
    input logic [NUM_RINGS-1:0] ring_reset,
    input logic [NUM_RINGS-1:0] ring_stop_event,

    // Completions from the sequencer
    input logic      seq_fe_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the tag and silent flag of a done are read here.
    input job_done_t seq_fe_done,
    // verilator lint_on UNUSEDSIGNAL

    // Tag table
    // verilator lint_off UNUSEDSIGNAL
    // Only the ring of a tag and the status fields of its data are read.
    input tag_control_t                    tag_q        [NUM_JOB_TAGS],
    input tag_data_t                       tag_data_q   [NUM_JOB_TAGS],
    // verilator lint_on UNUSEDSIGNAL
    input logic         [NUM_JOB_TAGS-1:0] tag_quiet_now,
    input logic         [NUM_JOB_TAGS-1:0] tag_own_quiet_now,
    input logic         [NUM_JOB_TAGS-1:0] tag_checked,
    input logic         [NUM_JOB_TAGS-1:0] tag_damaged,

    // Status queue
    output logic                                        done_silent,
    output logic                                        status_drop,
    output logic                                        status_issue,
    output job_tag_t                                    status_head,
    output logic     [$clog2(STATUS_QUEUE_DEPTH+1)-1:0] status_count,
    output logic                                        status_parity_error,
    output logic                                        status_word_error,
    output logic     [                   NUM_RINGS-1:0] status_busy_q,
    input  ras_inject_t                                 inject,
    output logic                                        inject_taken,

    // Write engine status line port
    output logic     fe_wr_line_valid,
    input  logic     wr_fe_line_ready,
    output wr_line_t fe_wr_line,
    input  logic     wr_fe_ack_valid,
    input  wr_ack_t  wr_fe_ack,
    input  logic     wr_fe_ack_poisoned,  // the write engine replaced the status line

    // Status responses
    output logic                   ack_status,
    output job_tag_t               ack_tag,
    output logic   [NUM_RINGS-1:0] ring_status_error,
    output addr_t                  status_error_address,

    // Interrupt controller and counters
    output logic                       fe_irq_event_valid,
    output irq_event_t                 fe_irq_event,
    output logic       [NUM_RINGS-1:0][31:0] jobs_done_q
);

  // ==========================================================================
  // STATUS QUEUE
  // ==========================================================================
  logic                                        status_push;
  logic                                        status_head_valid;
  logic                                        status_pop;
  job_tag_t [                   NUM_RINGS-1:0] status_tag_q;
  logic                                        line_valid_q;
  wr_line_t                                    line_q;
  logic                                        line_free;
  ring_t                                       head_ring;

  assign done_silent = seq_fe_done.silent || tag_quiet_now[seq_fe_done.job];
  assign status_push = seq_fe_done_valid && !done_silent;
  assign head_ring = tag_q[status_head].ring;
  assign line_free = !line_valid_q || wr_fe_line_ready;
  assign status_drop = status_head_valid && tag_quiet_now[status_head];
  assign status_issue = status_head_valid && !tag_quiet_now[status_head]
                      && tag_checked[status_head]
                      && !status_busy_q[head_ring] && line_free && !soft_active;
  assign status_pop = status_drop || status_issue;

  status_slot_t status_push_slot;
  status_slot_t status_slot;

  assign status_push_slot.head_check = ^seq_fe_done.job;
  assign status_push_slot.copy       = seq_fe_done.job;
  assign status_push_slot.copy_check = ^seq_fe_done.job;
  assign status_push_slot.job        = seq_fe_done.job;

  // verilator lint_off PINCONNECTEMPTY
  // The queue holds at most one entry per tag, so it is never full.
  rh_fifo #(
      .WIDTH($bits(status_slot_t)),
      .DEPTH(STATUS_QUEUE_DEPTH)
  ) u_status_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (status_push),
      .push_ready  (),
      .push_data   (status_push_slot),
      .inject_single(inject.single_bit),
      .inject_double(inject.double_bit),
      .pop_valid   (status_head_valid),
      .pop_ready   (status_pop),
      .pop_data    (status_slot),
      .count       (status_count),
      .parity_error(status_parity_error)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign inject_taken = status_push && (inject.single_bit || inject.double_bit);

  assign status_head = ((status_slot.head_check != ^status_slot.job)
                        && (status_slot.copy_check == ^status_slot.copy))
                     ? status_slot.copy : status_slot.job;

  // ==========================================================================
  // STATUS LINE
  // ==========================================================================
  descriptor_t status_desc;

  always_comb begin
    status_desc               = '0;
    status_desc.status.own    = 1'b0;
    status_desc.status.code   = tag_data_q[status_head].code;
    status_desc.status.flags  = tag_data_q[status_head].flags;
    status_desc.status.detail = tag_data_q[status_head].detail;
    status_desc.rows_in       = tag_data_q[status_head].rows_in;
    status_desc.rows_out      = tag_data_q[status_head].rows_out;
    status_desc.error_address = tag_data_q[status_head].error_address;
  end

  // A status whose queue entry or status word failed parity is written as a
  // failure of its job. The line is replaced on its way out, because the
  // queue's parity result comes late in the issue cycle.
  logic  line_poisoned_q;
  line_t failed_line;
  logic  status_failed;

  assign status_word_error = status_issue && tag_damaged[status_head];
  assign status_failed     = status_parity_error || status_word_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q    <= 1'b0;
      line_poisoned_q <= 1'b0;
    end else if (line_free) begin
      line_valid_q    <= status_issue;
      line_poisoned_q <= status_issue && status_failed;
    end
  end

  always_comb begin
    descriptor_t failed_desc;
    failed_desc               = '0;
    failed_desc.status.code   = CC_ECC_ERROR;
    failed_desc.status.detail = 8'(UNIT_FRONTEND);
    failed_line               = line_t'(failed_desc);
  end

  always_ff @(posedge clk) begin
    if (status_issue) begin
      line_q.kind    <= WR_KIND_STATUS;
      line_q.job     <= status_head;
      line_q.ring    <= head_ring;
      line_q.address <= tag_data_q[status_head].address;
      line_q.data    <= status_desc;
      line_q.strobe  <= DESC_STATUS_STRB;
    end
  end

  assign fe_wr_line_valid = line_valid_q;

  always_comb begin
    fe_wr_line = line_q;
    if (line_poisoned_q) begin
      fe_wr_line.data = failed_line;
    end
  end

  // ==========================================================================
  // STATUS RESPONSES
  // ==========================================================================
  ring_t    ack_ring;
  logic     ack_quiet;
  logic     ack_good;
  logic     ack_bad;

  assign ack_status = wr_fe_ack_valid && (wr_fe_ack.kind == WR_KIND_STATUS);
  assign ack_ring   = wr_fe_ack.ring;
  assign ack_tag    = status_tag_q[ack_ring];
  // A soft reset quiets every tag, but a status response taken before its
  // answer still raises its flag, unless the ring's own reset came first.
  assign ack_quiet  = wr_fe_ack.soft_late
                    || (soft_active ? tag_own_quiet_now[ack_tag] : tag_quiet_now[ack_tag]);
  assign ack_good   = ack_status && !ack_quiet && !wr_fe_ack.error;
  assign ack_bad    = ack_status && !ack_quiet && wr_fe_ack.error;

  logic [NUM_RINGS-1:0] status_failed_q;  // the status in flight was replaced

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_busy_q   <= '0;
      status_tag_q    <= '0;
      status_failed_q <= '0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (status_issue && (head_ring == RING_W'(ring))) begin
          status_busy_q[ring]   <= 1'b1;
          status_tag_q[ring]    <= status_head;
          status_failed_q[ring] <= status_failed;
        end else if (ack_status && (ack_ring == RING_W'(ring))) begin
          status_busy_q[ring] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_status_error[ring] = ack_bad && (ack_ring == RING_W'(ring));
    end
  end

  assign status_error_address = tag_data_q[ack_tag].address;

  // ==========================================================================
  // INTERRUPT EVENTS
  // ==========================================================================
  // Status responses go first; a stop found on a descriptor read waits in a
  // per-ring bit because the interrupt controller takes one event a cycle.
  // Stops raise nothing during a soft reset.
  logic       [NUM_RINGS-1:0] stop_pending_q;
  logic                       stop_found;
  ring_t                      stop_pick;
  logic                       event_valid_q;
  irq_event_t                 event_q;

  always_comb begin
    stop_found = 1'b0;
    stop_pick  = '0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (!stop_found && stop_pending_q[ring]) begin
        stop_found = 1'b1;
        stop_pick  = RING_W'(ring);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_pending_q <= '0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (ring_reset[ring]) begin
          stop_pending_q[ring] <= 1'b0;
        end else if (ring_stop_event[ring]) begin
          stop_pending_q[ring] <= 1'b1;
        end else if (!ack_good && !ack_bad && stop_found && (stop_pick == RING_W'(ring))) begin
          stop_pending_q[ring] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_q       <= '0;
    end else begin
      event_valid_q <= ack_good || ack_bad || (stop_found && !soft_active);
      if (ack_good || ack_bad) begin
        event_q.ring  <= ack_ring;
        event_q.ioc   <= tag_data_q[ack_tag].ioc;
        event_q.error <= ack_bad || wr_fe_ack_poisoned || status_failed_q[ack_ring]
                      || (tag_data_q[ack_tag].code != CC_SUCCESS);
      end else begin
        event_q.ring  <= stop_pick;
        event_q.ioc   <= 1'b0;
        event_q.error <= 1'b1;
      end
    end
  end

  assign fe_irq_event_valid = event_valid_q;
  assign fe_irq_event       = event_q;

  // ==========================================================================
  // JOB COUNTERS
  // ==========================================================================

  // A status write issued before a ring reset still counts when it lands, even
  // though the reset keeps it from raising a flag. A soft reset clears the count.
  logic ack_counted;

  assign ack_counted = ack_status && !wr_fe_ack.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_done_q <= '0;
    end else if (ack_counted) begin
      jobs_done_q[ack_ring] <= jobs_done_q[ack_ring] + 1'b1;
    end
  end

endmodule

// Job front end: ring fetch, job selection and dispatch, status write-back and resets.
module rh_job_frontend
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registers
    input  ring_cfg_t      [NUM_RINGS-1:0] reg_fe_ring_cfg,
    input  global_cfg_t                    reg_fe_global_cfg,
    input  logic           [NUM_RINGS-1:0] reg_fe_doorbell,
    input  logic           [NUM_RINGS-1:0] reg_fe_abort,
    input  logic           [NUM_RINGS-1:0] reg_fe_ring_reset,
    input  logic                           reg_fe_soft_reset,
    output ring_status_t   [NUM_RINGS-1:0] fe_reg_ring_status,
    output global_status_t                 fe_reg_global_status,

    // Read engine stream 0
    output logic     fe_rd_cmd_valid,
    input  logic     rd_fe_cmd_ready,
    output rd_cmd_t  fe_rd_cmd,
    input  logic     rd_fe_data_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Stream 0 lines belong to no job, so their job field is not read.
    input  rd_data_t rd_fe_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     rd_fe_data_corrected,
    output logic     fe_rd_ready,
    input  logic     rd_fe_drained,  // soft reset hold: no stream 0 read left in the engine

    // Write engine status line port
    output logic                        fe_wr_line_valid,
    input  logic                        wr_fe_line_ready,
    output wr_line_t                    fe_wr_line,
    input  logic                        wr_fe_ack_valid,
    input  wr_ack_t                     wr_fe_ack,
    input  logic                        wr_fe_ack_poisoned,
    input  logic     [   NUM_RINGS-1:0] wr_fe_ring_busy,
    input  logic     [NUM_JOB_TAGS-1:0] rd_fe_job_busy,
    input  logic     [NUM_JOB_TAGS-1:0] wr_fe_job_busy,

    // Sequencer
    output logic          fe_seq_job_valid,
    input  logic          seq_fe_job_ready,
    output job_dispatch_t fe_seq_job,
    input  logic          seq_fe_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The ring of a done comes from the tag table; the checker compares the two.
    input  job_done_t     seq_fe_done,
    // verilator lint_on UNUSEDSIGNAL
    output logic          fe_seq_abort_valid,
    output logic          fe_seq_abort_silent,
    output logic          fe_seq_table_held,
    output ring_t         fe_seq_table_owner,
    output logic          fe_seq_table_release_valid,
    output logic          fe_seq_table_release_invalidate,  // release of a stopped holder
    input  logic          seq_fe_table_invalid,
    input  logic          seq_fe_table_recovery,

    // Interrupt controller and soft reset
    output logic                 fe_irq_event_valid,
    output irq_event_t           fe_irq_event,
    output logic [NUM_RINGS-1:0] fe_irq_ring_reset,
    input  logic [NUM_RINGS-1:0] irq_fe_ring_busy,  // MSI line held for the write engine
    output logic                 fe_soft_reset,

    // RAS
    output ras_event_t  fe_ras_event,
    input  ras_inject_t ras_fe_inject,
    output logic        fe_ras_inject_taken
);

  // ==========================================================================
  // REGISTER INPUTS
  // ==========================================================================
  // Ring configuration and ring reset come straight from the register decode
  // and fan out to every ring, so they are flopped once here. They use the
  // port reset because a soft reset must keep the configuration.
  ring_cfg_t [NUM_RINGS-1:0] ring_cfg_q;
  logic      [NUM_RINGS-1:0] ring_reset_request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_cfg_q           <= '0;
      ring_reset_request_q <= '0;
    end else begin
      ring_cfg_q           <= reg_fe_ring_cfg;
      ring_reset_request_q <= reg_fe_ring_reset;
    end
  end

  // The status unit holds the event of a response taken in the last cycle
  // before a ring reset for one more cycle, so the interrupt controller gets
  // the reset a cycle late, in step with that event.
  logic [NUM_RINGS-1:0] irq_ring_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_ring_reset_q <= '0;
    end else begin
      irq_ring_reset_q <= ring_reset_request_q;
    end
  end

  assign fe_irq_ring_reset = irq_ring_reset_q;

  // ==========================================================================
  // SOFT RESET SEQUENCE
  // ==========================================================================
  logic soft_start;
  logic soft_active;
  logic drained;
  logic local_rst_n;

  rh_frontend_soft_reset u_soft_reset (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_fe_soft_reset(reg_fe_soft_reset),
      .drained          (drained),
      .soft_start       (soft_start),
      .soft_active      (soft_active),
      .fe_soft_reset    (fe_soft_reset),
      .local_rst_n      (local_rst_n)
  );

  // ==========================================================================
  // RING RESET AND GLOBAL GATES
  // ==========================================================================
  logic [NUM_RINGS-1:0] ring_reset;
  logic [NUM_RINGS-1:0] reset_busy_q;
  logic [NUM_RINGS-1:0] own_reset_busy_q;  // without the soft reset's ring resets
  logic [NUM_RINGS-1:0] ring_outstanding;
  logic                 global_enable;
  logic                 quiesce;
  logic                 fetch_hold;

  // A soft reset resets every ring, so its jobs are aborted silently, its
  // queued status writes are dropped and its table is released.
  assign ring_reset    = ring_reset_request_q | {NUM_RINGS{soft_start}};
  assign global_enable = reg_fe_global_cfg.enable;
  assign quiesce       = reg_fe_global_cfg.quiesce;
  assign fetch_hold    = quiesce || soft_active;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      reset_busy_q     <= '0;
      own_reset_busy_q <= '0;
    end else begin
      reset_busy_q     <= ring_reset | (reset_busy_q & ring_outstanding);
      own_reset_busy_q <= ring_reset_request_q | (own_reset_busy_q & ring_outstanding);
    end
  end

  // ==========================================================================
  // TAG TABLE STATE
  // ==========================================================================
  tag_control_t                    tag_q         [NUM_JOB_TAGS];
  // verilator lint_off UNUSEDSIGNAL
  // Only the release flag is read here, the status path reads the rest.
  tag_data_t                       tag_data_q    [NUM_JOB_TAGS];
  // verilator lint_on UNUSEDSIGNAL
  logic         [NUM_JOB_TAGS-1:0] tag_valid;
  logic         [NUM_JOB_TAGS-1:0] tag_quiet_now;
  logic         [NUM_JOB_TAGS-1:0] tag_own_quiet_now;
  logic                            running_valid;
  ring_t                           running_ring;
  job_tag_t                        running_tag;

  // ==========================================================================
  // PER-RING FETCH
  // ==========================================================================
  addr_t   [TAG_GUARDS-1:0]                   guard_address;
  logic    [TAG_GUARDS-1:0]                   guard_valid;
  logic    [ NUM_RINGS-1:0]                   ring_fetch_request;
  addr_t   [ NUM_RINGS-1:0]                   ring_fetch_address;
  logic    [ NUM_RINGS-1:0]                   ring_fetch_grant;
  logic    [ NUM_RINGS-1:0]                   ring_return_valid;
  logic    [ NUM_RINGS-1:0]                   ring_head_valid;
  fe_job_t [ NUM_RINGS-1:0]                   ring_head;
  logic    [ NUM_RINGS-1:0]                   ring_head_pop;
  logic    [ NUM_RINGS-1:0]                   ring_status_error;
  addr_t                                      status_error_address;
  logic    [ NUM_RINGS-1:0]                   ring_read_pending;
  logic    [ NUM_RINGS-1:0]                   ring_flush;
  logic    [ NUM_RINGS-1:0]                   ring_stop_event;
  logic    [ NUM_RINGS-1:0]                   ring_stopped;
  logic    [ NUM_RINGS-1:0]                   ring_fetch_error;
  logic    [ NUM_RINGS-1:0]                   ring_chain_stopped;
  logic    [ NUM_RINGS-1:0]                   ring_fetch_stalled;
  logic    [ NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_head_index;
  addr_t   [ NUM_RINGS-1:0]                   ring_next_address;
  addr_t   [ NUM_RINGS-1:0]                   ring_error_address;
  logic    [ NUM_RINGS-1:0]                   ring_slots_empty;
  logic    [ NUM_RINGS-1:0]                   ring_slot_parity_error;
  logic                                       desc_return_valid;
  logic                                       desc_return_error;
  logic                                       desc_return_corrected;
  ring_t                                      desc_return_ring;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    rh_frontend_ring u_ring (
        .clk                     (clk),
        .rst_n                   (local_rst_n),
        .fe_ring_cfg             (ring_cfg_q[ring]),
        .fe_ring_global_enable   (global_enable),
        .fe_ring_fetch_hold      (fetch_hold),
        .fe_ring_doorbell        (reg_fe_doorbell[ring]),
        .fe_ring_reset           (ring_reset[ring]),
        .fe_ring_reset_busy      (reset_busy_q[ring]),
        .fe_ring_guard_address   (guard_address),
        .fe_ring_guard_valid     (guard_valid),
        .ring_fe_fetch_request   (ring_fetch_request[ring]),
        .ring_fe_fetch_address   (ring_fetch_address[ring]),
        .fe_ring_fetch_grant     (ring_fetch_grant[ring]),
        .fe_ring_return_valid    (ring_return_valid[ring]),
        .fe_ring_return_desc     (rd_fe_data.data),
        .fe_ring_return_error    (desc_return_error),
        .fe_ring_return_corrected(desc_return_corrected),
        .ring_fe_head_valid      (ring_head_valid[ring]),
        .ring_fe_head            (ring_head[ring]),
        .fe_ring_head_pop        (ring_head_pop[ring]),
        .fe_ring_status_error    (ring_status_error[ring]),
        .fe_ring_status_address  (status_error_address),
        .ring_fe_read_pending    (ring_read_pending[ring]),
        .ring_fe_flush           (ring_flush[ring]),
        .ring_fe_stop_event      (ring_stop_event[ring]),
        .ring_fe_stopped         (ring_stopped[ring]),
        .ring_fe_fetch_error     (ring_fetch_error[ring]),
        .ring_fe_chain_stopped   (ring_chain_stopped[ring]),
        .ring_fe_fetch_stalled   (ring_fetch_stalled[ring]),
        .ring_fe_head_index      (ring_head_index[ring]),
        .ring_fe_next_address    (ring_next_address[ring]),
        .ring_fe_error_address   (ring_error_address[ring]),
        .ring_fe_slots_empty     (ring_slots_empty[ring]),
        .ring_fe_slot_parity_error(ring_slot_parity_error[ring])
    );

    assign ring_return_valid[ring] = desc_return_valid && (desc_return_ring == RING_W'(ring));
  end

  // ==========================================================================
  // STREAM 0 READS AND PARAMETER BUFFER
  // ==========================================================================
  param_state_e                                  pb_state_q;
  ring_t                                         pb_ring_q;
  // verilator lint_off UNUSEDSIGNAL
  // stop_after is acted on by the ring when the job is selected.
  fe_job_t                                       pb_job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic         [PARAM_LINES-1:0][AXI_DATA_W-1:0] pb_data_q;
  addr_t                                         pb_error_address_q;
  logic                                          pb_drop;
  logic                                          pb_ready;
  logic                                          offer_q;
  logic                                          pb_parity_error;
  logic                                          cmd_valid_q;
  logic         [$clog2(READ_QUEUE_DEPTH+1)-1:0] queue_count;
  logic         [                 NUM_RINGS-1:0] param_outstanding_q;
  logic                                          select_fire;
  logic                                          dispatch_fire;
  logic                                          arb_pick_valid;
  ring_t                                         arb_pick_ring;
  logic         [                 NUM_RINGS-1:0] eligible;
  logic                                          table_held_q;
  ring_t                                         table_owner_q;
  logic                                          queue_parity_error;
  logic                                          fetch_inject_taken;
  ras_inject_t                                   status_inject;
  logic                                          status_inject_taken;
  // verilator lint_off UNUSEDSIGNAL
  // Left to the bound checker.
  logic                                          cmd_load;
  logic                                          param_request;
  ring_t                                         desc_pick;
  logic                                          queue_push_ready;
  logic                                          queue_pop_valid;
  // verilator lint_on UNUSEDSIGNAL

  rh_frontend_fetch u_fetch (
      .clk                  (clk),
      .rst_n                (local_rst_n),
      .ring_fetch_request   (ring_fetch_request),
      .ring_fetch_address   (ring_fetch_address),
      .ring_fetch_grant     (ring_fetch_grant),
      .ring_flush           (ring_flush),
      .ring_stopped         (ring_stopped),
      .ring_reset           (ring_reset),
      .fe_rd_cmd_valid      (fe_rd_cmd_valid),
      .rd_fe_cmd_ready      (rd_fe_cmd_ready),
      .fe_rd_cmd            (fe_rd_cmd),
      .rd_fe_data_valid     (rd_fe_data_valid),
      .rd_fe_data           (rd_fe_data),
      .rd_fe_data_corrected (rd_fe_data_corrected),
      .fe_rd_ready          (fe_rd_ready),
      .inject               (ras_fe_inject),
      .inject_taken         (fetch_inject_taken),
      .desc_return_valid    (desc_return_valid),
      .desc_return_error    (desc_return_error),
      .desc_return_corrected(desc_return_corrected),
      .desc_return_ring     (desc_return_ring),
      .select_fire          (select_fire),
      .arb_pick_ring        (arb_pick_ring),
      .ring_head            (ring_head),
      .dispatch_fire        (dispatch_fire),
      .offer_active         (offer_q),
      .pb_state_q           (pb_state_q),
      .pb_ring_q            (pb_ring_q),
      .pb_job_q             (pb_job_q),
      .pb_data_q            (pb_data_q),
      .pb_error_address_q   (pb_error_address_q),
      .pb_drop              (pb_drop),
      .pb_ready             (pb_ready),
      .pb_parity_error      (pb_parity_error),
      .cmd_valid_q          (cmd_valid_q),
      .queue_count          (queue_count),
      .param_outstanding_q  (param_outstanding_q),
      .cmd_load             (cmd_load),
      .param_request        (param_request),
      .desc_pick            (desc_pick),
      .queue_push_ready     (queue_push_ready),
      .queue_pop_valid      (queue_pop_valid),
      .queue_parity_error   (queue_parity_error)
  );

  // ==========================================================================
  // JOB SELECTION
  // ==========================================================================
  logic [NUM_RINGS-1:0][WEIGHT_W-1:0] ring_weight;

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_weight[ring] = ring_cfg_q[ring].weight;
      eligible[ring]    = ring_cfg_q[ring].enable && ring_head_valid[ring]
                        && !reset_busy_q[ring] && !ring_reset[ring] && !ring_flush[ring]
                        && !ring_stopped[ring];
      // A BUILD that takes a new table waits while another ring holds it.
      if ((ring_head[ring].opcode == OP_BUILD) && ring_head[ring].new_table
          && table_held_q && (table_owner_q != RING_W'(ring))) begin
        eligible[ring] = 1'b0;
      end
    end
  end

  logic select_enable;

  assign select_enable = (pb_state_q == PB_EMPTY) && global_enable && !quiesce && !soft_active;
  assign select_fire   = select_enable && arb_pick_valid;

  rh_frontend_arbiter u_arbiter (
      .clk              (clk),
      .rst_n            (local_rst_n),
      .fe_arb_eligible  (eligible),
      .fe_arb_weight    (ring_weight),
      .fe_arb_enable    (select_enable),
      .arb_fe_pick_valid(arb_pick_valid),
      .arb_fe_pick_ring (arb_pick_ring)
  );

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_head_pop[ring] = select_fire && (arb_pick_ring == RING_W'(ring));
    end
  end

  // ==========================================================================
  // DISPATCH
  // ==========================================================================
  // The offer is registered and held until the sequencer takes it, so valid
  // drops early only when the job itself is dropped.
  job_tag_t                    offer_tag_q;
  job_tag_t                    tag_pointer_q;
  logic     [NUM_JOB_TAGS-1:0] tag_free;
  logic                        tag_found;
  job_tag_t                    tag_pick;
  logic                        offer_start;

  always_comb begin
    tag_found = 1'b0;
    tag_pick  = tag_pointer_q;
    for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
      tag_free[tag] = !tag_q[tag].valid && !rd_fe_job_busy[tag] && !wr_fe_job_busy[tag];
    end
    for (int offset = 0; offset < NUM_JOB_TAGS; offset++) begin
      if (!tag_found && tag_free[JOB_TAG_W'(tag_pointer_q+JOB_TAG_W'(offset))]) begin
        tag_found = 1'b1;
        tag_pick  = JOB_TAG_W'(tag_pointer_q + JOB_TAG_W'(offset));
      end
    end
  end

  assign offer_start   = (pb_state_q == PB_FULL) && pb_ready && !pb_drop && !offer_q && tag_found
                       && global_enable && !quiesce && !soft_active;
  assign dispatch_fire = offer_q && seq_fe_job_ready;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      offer_q       <= 1'b0;
      offer_tag_q   <= '0;
      tag_pointer_q <= '0;
    end else if (pb_drop || dispatch_fire) begin
      offer_q <= 1'b0;
      if (dispatch_fire) begin
        tag_pointer_q <= JOB_TAG_W'(offer_tag_q + 1'b1);
      end
    end else if (offer_start) begin
      offer_q     <= 1'b1;
      offer_tag_q <= tag_pick;
    end
  end

  // Fields the sequencer does not use go out as zero. A job that the front
  // end has already failed carries its code in the status word, and one whose
  // descriptor or parameter block line was corrected carries FLAGS bit 2.
  descriptor_t dispatch_desc;

  always_comb begin
    dispatch_desc = '0;
    dispatch_desc.status.own = 1'b1;
    dispatch_desc.status.code = pb_job_q.fail_code;
    dispatch_desc.status.flags[FLAG_CORRECTED] = pb_job_q.corrected;
    dispatch_desc.status.detail = (pb_job_q.fail_code == CC_PENDING) ? 8'd0 : 8'(UNIT_FRONTEND);
    dispatch_desc.error_address = 64'(pb_error_address_q);
    dispatch_desc.control.opcode = pb_job_q.opcode;
    dispatch_desc.control.join_type = pb_job_q.join_type;
    dispatch_desc.control.ioc = pb_job_q.ioc;
    dispatch_desc.control.chain = pb_job_q.chain;
    dispatch_desc.control.new_table = pb_job_q.new_table;
    dispatch_desc.control.release_table = pb_job_q.release_table;
    dispatch_desc.buffer1 = 64'(pb_job_q.buffer1);
    dispatch_desc.buffer2 = 64'(pb_job_q.buffer2);
  end

  assign fe_seq_job_valid        = offer_q;
  assign fe_seq_job.ring         = pb_ring_q;
  assign fe_seq_job.job          = offer_tag_q;
  assign fe_seq_job.desc_address = pb_job_q.address;
  assign fe_seq_job.desc         = dispatch_desc;
  assign fe_seq_job.params       = pb_data_q;

  // ==========================================================================
  // ABORT
  // ==========================================================================
  // A job being dispatched this cycle counts as running, and the sequencer
  // ignores an abort that reaches it while idle.
  logic  job_live;
  ring_t job_ring;
  logic  abort_valid_q;
  logic  abort_silent_q;
  logic  done_now;

  assign done_now = seq_fe_done_valid && running_valid && (seq_fe_done.job == running_tag);
  assign job_live = dispatch_fire || (running_valid && !done_now);
  assign job_ring = dispatch_fire ? pb_ring_q : running_ring;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      abort_valid_q  <= 1'b0;
      abort_silent_q <= 1'b0;
    end else begin
      abort_valid_q  <= job_live && (reg_fe_abort[job_ring] || ring_reset[job_ring]);
      abort_silent_q <= job_live && ring_reset[job_ring];
    end
  end

  assign fe_seq_abort_valid  = abort_valid_q;
  assign fe_seq_abort_silent = abort_silent_q;

  // ==========================================================================
  // STATUS WRITE-BACK AND INTERRUPT EVENTS
  // ==========================================================================
  logic                                        done_silent;
  logic                                        status_drop;
  logic                                        status_issue;
  job_tag_t                                    status_head;
  logic     [$clog2(STATUS_QUEUE_DEPTH+1)-1:0] status_count;
  logic                                        ack_status;
  job_tag_t                                    ack_tag;
  logic     [               NUM_RINGS-1:0][31:0] jobs_done_q;
  logic                                        status_parity_error;
  logic                                        status_word_error;
  logic     [                NUM_JOB_TAGS-1:0] tag_checked;
  logic     [                NUM_JOB_TAGS-1:0] tag_damaged;
  // verilator lint_off UNUSEDSIGNAL
  // Left to the bound checker.
  logic     [                   NUM_RINGS-1:0] status_busy_q;
  // verilator lint_on UNUSEDSIGNAL

  rh_frontend_status u_status (
      .clk                 (clk),
      .rst_n               (local_rst_n),
      .soft_active         (soft_active),
      .ring_reset          (ring_reset),
      .ring_stop_event     (ring_stop_event),
      .seq_fe_done_valid   (seq_fe_done_valid),
      .seq_fe_done         (seq_fe_done),
      .tag_q               (tag_q),
      .tag_data_q          (tag_data_q),
      .tag_quiet_now       (tag_quiet_now),
      .tag_own_quiet_now   (tag_own_quiet_now),
      .done_silent         (done_silent),
      .status_drop         (status_drop),
      .status_issue        (status_issue),
      .status_head         (status_head),
      .status_count        (status_count),
      .status_parity_error (status_parity_error),
      .status_word_error   (status_word_error),
      .tag_checked         (tag_checked),
      .tag_damaged         (tag_damaged),
      .status_busy_q       (status_busy_q),
      .inject              (status_inject),
      .inject_taken        (status_inject_taken),
      .fe_wr_line_valid    (fe_wr_line_valid),
      .wr_fe_line_ready    (wr_fe_line_ready),
      .fe_wr_line          (fe_wr_line),
      .wr_fe_ack_valid     (wr_fe_ack_valid),
      .wr_fe_ack           (wr_fe_ack),
      .wr_fe_ack_poisoned  (wr_fe_ack_poisoned),
      .ack_status          (ack_status),
      .ack_tag             (ack_tag),
      .ring_status_error   (ring_status_error),
      .status_error_address(status_error_address),
      .fe_irq_event_valid  (fe_irq_event_valid),
      .fe_irq_event        (fe_irq_event),
      .jobs_done_q         (jobs_done_q)
  );

  // ==========================================================================
  // TAG TABLE UPDATE
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_JOB_TAGS-1:0] tag_running;  // left to the checker
  // verilator lint_on UNUSEDSIGNAL

  rh_frontend_tag_table u_tag_table (
      .clk              (clk),
      .rst_n            (local_rst_n),
      .ring_reset       (ring_reset),
      .own_ring_reset   (ring_reset_request_q),
      .dispatch_fire    (dispatch_fire),
      .offer_tag_q      (offer_tag_q),
      .pb_ring_q        (pb_ring_q),
      .pb_state_q       (pb_state_q),
      .pb_job_q         (pb_job_q),
      .seq_fe_done_valid(seq_fe_done_valid),
      .seq_fe_done      (seq_fe_done),
      .done_silent      (done_silent),
      .status_drop      (status_drop),
      .status_issue     (status_issue),
      .status_head      (status_head),
      .ack_status       (ack_status),
      .ack_tag          (ack_tag),
      .tag_q            (tag_q),
      .tag_data_q       (tag_data_q),
      .tag_valid        (tag_valid),
      .tag_running      (tag_running),
      .tag_quiet_now    (tag_quiet_now),
      .tag_own_quiet_now(tag_own_quiet_now),
      .running_valid    (running_valid),
      .running_ring     (running_ring),
      .running_tag      (running_tag),
      .guard_address    (guard_address),
      .guard_valid      (guard_valid),
      .tag_checked      (tag_checked),
      .tag_damaged      (tag_damaged)
  );

  // ==========================================================================
  // HASH TABLE OWNERSHIP
  // ==========================================================================
  logic take_table;
  logic release_done;
  logic release_reset;
  logic release_stopped;
  logic release_valid_q;
  logic release_invalidate_q;
  logic owner_has_job;

  // A BUILD with NEW takes the table even when it has already failed, so its
  // ring is left holding an invalid table.
  assign take_table = dispatch_fire && (pb_job_q.opcode == OP_BUILD) && pb_job_q.new_table;
  assign release_done    = seq_fe_done_valid && tag_data_q[seq_fe_done.job].release_table
                         && (tag_q[seq_fe_done.job].ring == table_owner_q);
  assign release_reset = ring_reset[table_owner_q];
  assign owner_has_job   = (running_valid && (running_ring == table_owner_q))
                         || ((pb_state_q != PB_EMPTY) && (pb_ring_q == table_owner_q))
                         || (ring_fetch_error[table_owner_q] && !ring_slots_empty[table_owner_q]);

  // A holder stopped by a bus error gives the table up once the jobs it will
  // still run have ended.
  assign release_stopped = (ring_stopped[table_owner_q] || ring_fetch_error[table_owner_q])
                         && !owner_has_job;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      table_held_q    <= 1'b0;
      table_owner_q   <= '0;
      release_valid_q <= 1'b0;
      release_invalidate_q <= 1'b0;
    end else begin
      release_valid_q <= table_held_q && (release_done || release_reset || release_stopped);
      release_invalidate_q <= table_held_q && release_stopped && !release_done && !release_reset;
      if (table_held_q && (release_done || release_reset || release_stopped)) begin
        table_held_q <= 1'b0;
      end else if (take_table) begin
        table_held_q  <= 1'b1;
        table_owner_q <= pb_ring_q;
      end
    end
  end

  assign fe_seq_table_held               = table_held_q;
  assign fe_seq_table_owner              = table_owner_q;
  assign fe_seq_table_release_valid      = release_valid_q;
  assign fe_seq_table_release_invalidate = release_invalidate_q;

  // ==========================================================================
  // OUTSTANDING WORK
  // ==========================================================================
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_outstanding[ring] = ring_read_pending[ring] || param_outstanding_q[ring]
                             || wr_fe_ring_busy[ring] || irq_fe_ring_busy[ring]
                             || (fe_wr_line_valid && (fe_wr_line.ring == RING_W'(ring)));
      for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        if ((tag_q[tag].ring == RING_W'(ring))
            && (tag_q[tag].valid || rd_fe_job_busy[tag] || wr_fe_job_busy[tag])) begin
          ring_outstanding[ring] = 1'b1;
        end
      end
    end
  end

  logic reads_done;
  logic nothing_outstanding;
  logic no_jobs;

  // The read engine gives up the stream 0 reads that it has not presented when
  // a soft reset starts, so their queue entries stay until the local reset.
  // Its drained report then stands for the read queue.
  assign reads_done = ((queue_count == '0) && !cmd_valid_q) || rd_fe_drained;
  assign nothing_outstanding = reads_done && !fe_wr_line_valid
                             && (rd_fe_job_busy == '0) && (wr_fe_job_busy == '0)
                             && (wr_fe_ring_busy == '0);
  assign no_jobs = (tag_valid == '0) && (status_count == '0);
  assign drained = nothing_outstanding && no_jobs;

  // ==========================================================================
  // STATUS REGISTERS
  // ==========================================================================
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      // The flopped request counts as busy, so the register block already
      // ignores a ring write that commits in the cycle after the reset. The
      // ring resets of a soft reset do not count, because register writes
      // are accepted during a soft reset.
      fe_reg_ring_status[ring].reset_busy = own_reset_busy_q[ring] || ring_reset_request_q[ring];
      fe_reg_ring_status[ring].fetch_stalled = ring_fetch_stalled[ring];
      fe_reg_ring_status[ring].stopped       = ring_stopped[ring] || ring_fetch_error[ring]
                                             || ring_chain_stopped[ring];
      fe_reg_ring_status[ring].running = running_valid && (running_ring == RING_W'(ring));
      fe_reg_ring_status[ring].holds_table = table_held_q && (table_owner_q == RING_W'(ring));
      fe_reg_ring_status[ring].head = ring_head_index[ring];
      fe_reg_ring_status[ring].next_address = ring_next_address[ring];
      fe_reg_ring_status[ring].error_address = ring_error_address[ring];
      fe_reg_ring_status[ring].jobs_done = jobs_done_q[ring];
    end
  end

  assign fe_reg_global_status.soft_reset_busy = soft_active;
  assign fe_reg_global_status.quiesced        = quiesce && drained && !offer_q
                                              && (pb_state_q != PB_LOADING)
                                              && (ring_read_pending == '0);
  assign fe_reg_global_status.idle            = drained && (pb_state_q == PB_EMPTY)
                                              && (ring_slots_empty == '1)
                                              && (ring_read_pending == '0);
  assign fe_reg_global_status.table_held = table_held_q;
  assign fe_reg_global_status.table_owner = table_owner_q;
  assign fe_reg_global_status.table_invalid = seq_fe_table_invalid;
  assign fe_reg_global_status.table_recovery = seq_fe_table_recovery;

  // ==========================================================================
  // RAS
  // ==========================================================================
  // One armed flip, the read queue first when both queues push in a cycle
  always_comb begin
    status_inject = ras_fe_inject;
    if (fetch_inject_taken) begin
      status_inject = '0;
    end
  end

  assign fe_ras_inject_taken = fetch_inject_taken || status_inject_taken;

  // The address names the FIFO, and the lowest number is logged
  logic        slot_parity_error;
  logic        parity_found;
  logic [23:0] parity_fifo;

  assign slot_parity_error = ring_slot_parity_error != '0;
  assign parity_found      = queue_parity_error || status_parity_error || slot_parity_error
                           || pb_parity_error || status_word_error;

  always_comb begin
    if (queue_parity_error) begin
      parity_fifo = 24'd0;
    end else if (status_parity_error) begin
      parity_fifo = 24'd1;
    end else if (slot_parity_error) begin
      parity_fifo = 24'd2;
    end else if (pb_parity_error) begin
      parity_fifo = 24'd3;
    end else begin
      parity_fifo = 24'd4;
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fe_ras_event <= '0;
    end else begin
      fe_ras_event         <= '0;
      fe_ras_event.valid   <= parity_found;
      fe_ras_event.kind    <= RAS_PARITY;
      fe_ras_event.unit    <= UNIT_FRONTEND;
      fe_ras_event.memory  <= MEM_FRONTEND;
      fe_ras_event.address <= parity_fifo;
    end
  end

endmodule

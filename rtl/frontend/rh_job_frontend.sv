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
    output logic     fe_rd_ready,

    // Write engine status line port
    output logic                        fe_wr_line_valid,
    input  logic                        wr_fe_line_ready,
    output wr_line_t                    fe_wr_line,
    input  logic                        wr_fe_ack_valid,
    input  wr_ack_t                     wr_fe_ack,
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
    output logic       fe_irq_event_valid,
    output irq_event_t fe_irq_event,
    output logic       fe_soft_reset
);

  // ==========================================================================
  // SOFT RESET SEQUENCE
  // ==========================================================================
  // The sequence runs on the port reset. Everything else in the front end is
  // returned to reset through its own synchronizer at the end of it.
  localparam int unsigned SOFT_COUNT_W = 3;

  soft_state_e                    soft_state_q;
  logic        [SOFT_COUNT_W-1:0] soft_count_q;
  logic                           soft_pulse_q;
  logic                           soft_clear_q;
  logic                           soft_start;
  logic                           soft_active;
  logic                           drained;
  logic                           local_rst_n;
  logic                           local_reset_in_n;

  assign soft_start  = reg_fe_soft_reset && (soft_state_q == SOFT_IDLE);
  assign soft_active = soft_state_q != SOFT_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_state_q <= SOFT_IDLE;
      soft_count_q <= '0;
    end else begin
      unique case (soft_state_q)
        SOFT_IDLE: begin
          if (soft_start) begin
            soft_state_q <= SOFT_DRAIN;
          end
        end
        SOFT_DRAIN: begin
          if (drained) begin
            soft_state_q <= SOFT_PULSE;
            soft_count_q <= '0;
          end
        end
        SOFT_PULSE: begin
          soft_count_q <= soft_count_q + 1'b1;
          if (soft_count_q == SOFT_COUNT_W'(SOFT_PULSE_CYCLES - 1)) begin
            soft_state_q <= SOFT_SETTLE;
            soft_count_q <= '0;
          end
        end
        SOFT_SETTLE: begin
          soft_count_q <= soft_count_q + 1'b1;
          if (soft_count_q == SOFT_COUNT_W'(SOFT_SETTLE_CYCLES - 1)) begin
            soft_state_q <= SOFT_CLEAR;
            soft_count_q <= '0;
          end
        end
        SOFT_CLEAR: begin
          soft_count_q <= soft_count_q + 1'b1;
          if (soft_count_q == SOFT_COUNT_W'(SOFT_SETTLE_CYCLES - 1)) begin
            soft_state_q <= SOFT_IDLE;
            soft_count_q <= '0;
          end
        end
        default: begin
          soft_state_q <= SOFT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_pulse_q <= 1'b0;
      soft_clear_q <= 1'b0;
    end else begin
      soft_pulse_q <= (soft_state_q == SOFT_DRAIN && drained)
                    || (soft_state_q == SOFT_PULSE
                        && soft_count_q != SOFT_COUNT_W'(SOFT_PULSE_CYCLES - 1));
      soft_clear_q <= (soft_state_q == SOFT_SETTLE)
                    && (soft_count_q == SOFT_COUNT_W'(SOFT_SETTLE_CYCLES - 1));
    end
  end

  assign fe_soft_reset    = soft_pulse_q;
  assign local_reset_in_n = rst_n && !soft_clear_q;

  rh_reset_sync u_local_reset_sync (
      .clk      (clk),
      .rst_n_in (local_reset_in_n),
      .rst_n_out(local_rst_n)
  );

  // ==========================================================================
  // RING RESET AND GLOBAL GATES
  // ==========================================================================
  logic [NUM_RINGS-1:0] ring_reset;
  logic [NUM_RINGS-1:0] reset_busy_q;
  logic [NUM_RINGS-1:0] ring_outstanding;
  logic                 global_enable;
  logic                 quiesce;
  logic                 fetch_hold;

  // A soft reset resets every ring, so its jobs are aborted silently, its
  // queued status writes are dropped and its table is released.
  assign ring_reset    = reg_fe_ring_reset | {NUM_RINGS{soft_start}};
  assign global_enable = reg_fe_global_cfg.enable;
  assign quiesce       = reg_fe_global_cfg.quiesce;
  assign fetch_hold    = quiesce || soft_active;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      reset_busy_q <= '0;
    end else begin
      reset_busy_q <= ring_reset | (reset_busy_q & ring_outstanding);
    end
  end

  // ==========================================================================
  // TAG TABLE STATE
  // ==========================================================================
  tag_control_t                    tag_q         [NUM_JOB_TAGS];
  tag_data_t                       tag_data_q    [NUM_JOB_TAGS];
  logic         [NUM_JOB_TAGS-1:0] tag_valid;
  logic         [NUM_JOB_TAGS-1:0] tag_running;
  logic         [NUM_JOB_TAGS-1:0] tag_quiet_now;
  logic                            running_valid;
  ring_t                           running_ring;
  job_tag_t                        running_tag;

  always_comb begin
    running_valid = 1'b0;
    running_ring  = '0;
    running_tag   = '0;
    for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
      tag_valid[tag]     = tag_q[tag].valid;
      tag_running[tag]   = tag_q[tag].valid && (tag_q[tag].state == TAG_RUNNING);
      tag_quiet_now[tag] = tag_q[tag].quiet || ring_reset[tag_q[tag].ring];
      if (tag_running[tag]) begin
        running_valid = 1'b1;
        running_ring  = tag_q[tag].ring;
        running_tag   = JOB_TAG_W'(tag);
      end
    end
  end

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
  logic                                       desc_return_valid;
  logic                                       desc_return_error;
  ring_t                                      desc_return_ring;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    rh_frontend_ring u_ring (
        .clk                   (clk),
        .rst_n                 (local_rst_n),
        .fe_ring_cfg           (reg_fe_ring_cfg[ring]),
        .fe_ring_global_enable (global_enable),
        .fe_ring_fetch_hold    (fetch_hold),
        .fe_ring_doorbell      (reg_fe_doorbell[ring]),
        .fe_ring_reset         (ring_reset[ring]),
        .fe_ring_reset_busy    (reset_busy_q[ring]),
        .fe_ring_guard_address (guard_address),
        .fe_ring_guard_valid   (guard_valid),
        .ring_fe_fetch_request (ring_fetch_request[ring]),
        .ring_fe_fetch_address (ring_fetch_address[ring]),
        .fe_ring_fetch_grant   (ring_fetch_grant[ring]),
        .fe_ring_return_valid  (ring_return_valid[ring]),
        .fe_ring_return_desc   (rd_fe_data.data),
        .fe_ring_return_error  (desc_return_error),
        .ring_fe_head_valid    (ring_head_valid[ring]),
        .ring_fe_head          (ring_head[ring]),
        .fe_ring_head_pop      (ring_head_pop[ring]),
        .fe_ring_status_error  (ring_status_error[ring]),
        .fe_ring_status_address(status_error_address),
        .ring_fe_read_pending  (ring_read_pending[ring]),
        .ring_fe_flush         (ring_flush[ring]),
        .ring_fe_stop_event    (ring_stop_event[ring]),
        .ring_fe_stopped       (ring_stopped[ring]),
        .ring_fe_fetch_error   (ring_fetch_error[ring]),
        .ring_fe_chain_stopped (ring_chain_stopped[ring]),
        .ring_fe_fetch_stalled (ring_fetch_stalled[ring]),
        .ring_fe_head_index    (ring_head_index[ring]),
        .ring_fe_next_address  (ring_next_address[ring]),
        .ring_fe_error_address (ring_error_address[ring]),
        .ring_fe_slots_empty   (ring_slots_empty[ring])
    );

    assign ring_return_valid[ring] = desc_return_valid && (desc_return_ring == RING_W'(ring));
  end

  // ==========================================================================
  // STREAM 0 ISSUE
  // ==========================================================================
  param_state_e                                  pb_state_q;
  ring_t                                         pb_ring_q;
  // verilator lint_off UNUSEDSIGNAL
  // stop_after is acted on by the ring when the job is selected.
  fe_job_t                                       pb_job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          pb_drop;
  logic                                          cmd_valid_q;
  rd_cmd_t                                       cmd_q;
  logic                                          cmd_free;
  logic                                          param_request;
  logic                                          param_grant;
  logic                                          desc_found;
  ring_t                                         desc_pick;
  ring_t                                         fetch_pointer_q;
  logic                                          cmd_load;
  read_entry_t                                   queue_push_entry;
  logic                                          queue_push_ready;
  logic                                          queue_pop_valid;
  logic                                          queue_pop;
  read_entry_t                                   queue_head;
  // verilator lint_off UNUSEDSIGNAL
  // Left to the bound checker, as the front end has no RAS event port.
  logic                                          queue_parity_error;
  // verilator lint_on UNUSEDSIGNAL
  logic         [$clog2(READ_QUEUE_DEPTH+1)-1:0] queue_count;

  assign cmd_free      = !cmd_valid_q || rd_fe_cmd_ready;
  assign param_request = (pb_state_q == PB_REQUEST) && !pb_drop;

  always_comb begin
    desc_found = 1'b0;
    desc_pick  = fetch_pointer_q;
    for (int offset = 0; offset < NUM_RINGS; offset++) begin
      if (!desc_found && ring_fetch_request[RING_W'(fetch_pointer_q+RING_W'(offset))]) begin
        desc_found = 1'b1;
        desc_pick  = RING_W'(fetch_pointer_q + RING_W'(offset));
      end
    end
  end

  // The parameter read goes first because it is on the path of the next job.
  assign cmd_load    = cmd_free && queue_push_ready && (param_request || desc_found);
  assign param_grant = cmd_load && param_request;

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_fetch_grant[ring] = cmd_load && !param_request && (desc_pick == RING_W'(ring));
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fetch_pointer_q <= '0;
    end else if (cmd_load && !param_request) begin
      fetch_pointer_q <= RING_W'(desc_pick + 1'b1);
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_free) begin
      cmd_valid_q <= cmd_load;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_load) begin
      cmd_q.stream <= STREAM_W'(STREAM_FRONTEND);
      cmd_q.job    <= '0;
      if (param_request) begin
        cmd_q.address <= pb_job_q.buffer1;
        cmd_q.lines   <= 32'(PARAM_LINES);
      end else begin
        cmd_q.address <= ring_fetch_address[desc_pick];
        cmd_q.lines   <= 32'd1;
      end
    end
  end

  assign fe_rd_cmd_valid       = cmd_valid_q;
  assign fe_rd_cmd             = cmd_q;

  assign queue_push_entry.kind = param_request ? READ_PARAM : READ_DESC;
  assign queue_push_entry.ring = param_request ? pb_ring_q : desc_pick;

  // Destinations are reserved before a command is issued, so lines are always taken.
  assign fe_rd_ready           = 1'b1;

  rh_fifo #(
      .WIDTH($bits(read_entry_t)),
      .DEPTH(READ_QUEUE_DEPTH)
  ) u_read_queue (
      .clk         (clk),
      .rst_n       (local_rst_n),
      .push_valid  (cmd_load),
      .push_ready  (queue_push_ready),
      .push_data   (queue_push_entry),
      .pop_valid   (queue_pop_valid),
      .pop_ready   (queue_pop),
      .pop_data    (queue_head),
      .count       (queue_count),
      .parity_error(queue_parity_error)
  );

  // ==========================================================================
  // STREAM 0 RETURN
  // ==========================================================================
  logic                 beat_valid;
  logic                 param_beat;
  logic                 param_beat_live;
  logic                 param_beat_last;
  logic [          1:0] param_stale_q;
  logic [NUM_RINGS-1:0] param_outstanding_q;

  assign beat_valid        = rd_fe_data_valid && (rd_fe_data.stream == STREAM_W'(STREAM_FRONTEND))
                           && queue_pop_valid;
  assign queue_pop = beat_valid && rd_fe_data.last;
  assign desc_return_valid = beat_valid && (queue_head.kind == READ_DESC);
  assign desc_return_error = rd_fe_data.error || rd_fe_data.poison;
  assign desc_return_ring = queue_head.ring;
  assign param_beat = beat_valid && (queue_head.kind == READ_PARAM);
  assign param_beat_live = param_beat && (param_stale_q == '0);
  assign param_beat_last = param_beat && rd_fe_data.last;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      param_outstanding_q <= '0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (param_grant && (pb_ring_q == RING_W'(ring))) begin
          param_outstanding_q[ring] <= 1'b1;
        end else if (param_beat_last && (queue_head.ring == RING_W'(ring))) begin
          param_outstanding_q[ring] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // PARAMETER BUFFER
  // ==========================================================================
  logic  [ PARAM_LINES-1:0][AXI_DATA_W-1:0] pb_data_q;
  logic  [PARAM_LINE_W-1:0]                 pb_line_q;
  logic                                     select_fire;
  logic                                     dispatch_fire;
  logic                                     arb_pick_valid;
  ring_t                                    arb_pick_ring;
  logic  [   NUM_RINGS-1:0]                 eligible;
  logic                                     table_held_q;
  ring_t                                    table_owner_q;

  // A job whose ring is reset, disabled or stopped leaves the buffer. If its
  // read is still out, the lines that come back are counted off as stale.
  assign pb_drop = (pb_state_q != PB_EMPTY)
                 && (ring_flush[pb_ring_q] || ring_stopped[pb_ring_q] || ring_reset[pb_ring_q]);

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      param_stale_q <= '0;
    end else begin
      unique case ({
        pb_drop && (pb_state_q == PB_LOADING) && !(param_beat_live && rd_fe_data.last),
        param_beat_last && (param_stale_q != '0)
      })
        2'b10:   param_stale_q <= param_stale_q + 1'b1;
        2'b01:   param_stale_q <= param_stale_q - 1'b1;
        default: param_stale_q <= param_stale_q;
      endcase
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      pb_state_q <= PB_EMPTY;
      pb_ring_q  <= '0;
      pb_line_q  <= '0;
    end else if (pb_drop) begin
      pb_state_q <= PB_EMPTY;
    end else begin
      unique case (pb_state_q)
        PB_EMPTY: begin
          if (select_fire) begin
            pb_ring_q <= arb_pick_ring;
            pb_state_q <= (ring_head[arb_pick_ring].fail_code == CC_PENDING) ? PB_REQUEST : PB_FULL;
          end
        end
        PB_REQUEST: begin
          if (param_grant) begin
            pb_state_q <= PB_LOADING;
            pb_line_q  <= '0;
          end
        end
        PB_LOADING: begin
          if (param_beat_live) begin
            pb_line_q <= pb_line_q + 1'b1;
            if (rd_fe_data.last) begin
              pb_state_q <= PB_FULL;
            end
          end
        end
        PB_FULL: begin
          if (dispatch_fire) begin
            pb_state_q <= PB_EMPTY;
          end
        end
        default: begin
          pb_state_q <= PB_EMPTY;
        end
      endcase
    end
  end

  // A bus error on any line of the block fails the job with that line's address.
  localparam int unsigned LINE_ADDRESS_W = AXI_ADDR_W - LINE_OFFSET_W;

  logic  [LINE_ADDRESS_W-1:0] pb_line_address_q;
  addr_t                      pb_error_address_q;
  logic                       pb_error_beat;

  assign pb_error_beat = param_beat_live && (pb_state_q == PB_LOADING)
                       && (rd_fe_data.error || rd_fe_data.poison);

  always_ff @(posedge clk) begin
    if (select_fire) begin
      pb_job_q <= ring_head[arb_pick_ring];
    end else if (pb_error_beat && (pb_job_q.fail_code == CC_PENDING)) begin
      pb_job_q.fail_code <= CC_BUS_ERROR;
    end
  end

  always_ff @(posedge clk) begin
    if (param_grant) begin
      pb_line_address_q <= pb_job_q.buffer1[AXI_ADDR_W-1:LINE_OFFSET_W];
    end else if (param_beat_live && (pb_state_q == PB_LOADING)) begin
      pb_line_address_q <= pb_line_address_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (select_fire) begin
      pb_error_address_q <= ring_head[arb_pick_ring].address;
    end else if (pb_error_beat && (pb_job_q.fail_code == CC_PENDING)) begin
      pb_error_address_q <= {pb_line_address_q, LINE_OFFSET_W'(0)};
    end
  end

  always_ff @(posedge clk) begin
    if (select_fire) begin
      pb_data_q <= '0;
    end else if (param_beat_live && (pb_state_q == PB_LOADING)) begin
      pb_data_q[pb_line_q] <= rd_fe_data.data;
    end
  end

  // ==========================================================================
  // JOB SELECTION
  // ==========================================================================
  logic [NUM_RINGS-1:0][WEIGHT_W-1:0] ring_weight;

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_weight[ring] = reg_fe_ring_cfg[ring].weight;
      eligible[ring]    = reg_fe_ring_cfg[ring].enable && ring_head_valid[ring]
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
  logic                        offer_q;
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

  assign offer_start   = (pb_state_q == PB_FULL) && !pb_drop && !offer_q && tag_found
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
  // end has already failed carries its code in the status word.
  descriptor_t dispatch_desc;

  always_comb begin
    dispatch_desc = '0;
    dispatch_desc.status.own = 1'b1;
    dispatch_desc.status.code = pb_job_q.fail_code;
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
  // STATUS QUEUE
  // ==========================================================================
  logic                                        done_silent;
  logic                                        status_push;
  logic                                        status_head_valid;
  job_tag_t                                    status_head;
  logic                                        status_pop;
  logic                                        status_drop;
  logic                                        status_issue;
  // verilator lint_off UNUSEDSIGNAL
  logic                                        status_parity_error;  // left to the checker
  // verilator lint_on UNUSEDSIGNAL
  logic     [$clog2(STATUS_QUEUE_DEPTH+1)-1:0] status_count;
  logic     [                   NUM_RINGS-1:0] status_busy_q;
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
                      && !status_busy_q[head_ring] && line_free && !soft_active;
  assign status_pop = status_drop || status_issue;

  // verilator lint_off PINCONNECTEMPTY
  // The queue holds at most one entry per tag, so it is never full.
  rh_fifo #(
      .WIDTH(JOB_TAG_W),
      .DEPTH(STATUS_QUEUE_DEPTH)
  ) u_status_queue (
      .clk         (clk),
      .rst_n       (local_rst_n),
      .push_valid  (status_push),
      .push_ready  (),
      .push_data   (seq_fe_done.job),
      .pop_valid   (status_head_valid),
      .pop_ready   (status_pop),
      .pop_data    (status_head),
      .count       (status_count),
      .parity_error(status_parity_error)
  );
  // verilator lint_on PINCONNECTEMPTY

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

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      line_valid_q <= 1'b0;
    end else if (line_free) begin
      line_valid_q <= status_issue;
    end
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
  assign fe_wr_line       = line_q;

  // ==========================================================================
  // STATUS RESPONSES
  // ==========================================================================
  logic     ack_status;
  ring_t    ack_ring;
  job_tag_t ack_tag;
  logic     ack_quiet;
  logic     ack_good;
  logic     ack_bad;

  assign ack_status = wr_fe_ack_valid && (wr_fe_ack.kind == WR_KIND_STATUS);
  assign ack_ring   = wr_fe_ack.ring;
  assign ack_tag    = status_tag_q[ack_ring];
  assign ack_quiet  = tag_quiet_now[ack_tag];
  assign ack_good   = ack_status && !ack_quiet && !wr_fe_ack.error;
  assign ack_bad    = ack_status && !ack_quiet && wr_fe_ack.error;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      status_busy_q <= '0;
      status_tag_q  <= '0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (status_issue && (head_ring == RING_W'(ring))) begin
          status_busy_q[ring] <= 1'b1;
          status_tag_q[ring]  <= status_head;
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
  // TAG TABLE UPDATE
  // ==========================================================================
  for (genvar tag = 0; tag < NUM_JOB_TAGS; tag++) begin : g_tag
    logic dispatch_here;
    logic done_here;
    logic drop_here;
    logic issue_here;
    logic ack_here;

    assign dispatch_here = dispatch_fire && (offer_tag_q == JOB_TAG_W'(tag));
    assign done_here     = seq_fe_done_valid && (seq_fe_done.job == JOB_TAG_W'(tag));
    assign drop_here     = status_drop && (status_head == JOB_TAG_W'(tag));
    assign issue_here    = status_issue && (status_head == JOB_TAG_W'(tag));
    assign ack_here      = ack_status && (ack_tag == JOB_TAG_W'(tag));

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        tag_q[tag].valid <= 1'b0;
        tag_q[tag].state <= TAG_RUNNING;
        tag_q[tag].quiet <= 1'b0;
        tag_q[tag].ring  <= '0;
      end else if (dispatch_here) begin
        tag_q[tag].valid <= 1'b1;
        tag_q[tag].state <= TAG_RUNNING;
        tag_q[tag].quiet <= ring_reset[pb_ring_q];
        tag_q[tag].ring  <= pb_ring_q;
      end else if ((done_here && done_silent) || drop_here || ack_here) begin
        tag_q[tag].valid <= 1'b0;
      end else begin
        if (done_here) begin
          tag_q[tag].state <= TAG_DONE;
        end else if (issue_here) begin
          tag_q[tag].state <= TAG_WRITING;
        end
        if (tag_q[tag].valid && ring_reset[tag_q[tag].ring]) begin
          tag_q[tag].quiet <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (dispatch_here) begin
        tag_data_q[tag].address       <= pb_job_q.address;
        tag_data_q[tag].ioc           <= pb_job_q.ioc;
        tag_data_q[tag].release_table <= (pb_job_q.opcode == OP_PROBE) && pb_job_q.release_table;
      end
      if (done_here) begin
        tag_data_q[tag].code          <= seq_fe_done.code;
        tag_data_q[tag].flags         <= seq_fe_done.flags;
        tag_data_q[tag].detail        <= seq_fe_done.detail;
        tag_data_q[tag].rows_in       <= seq_fe_done.rows_in;
        tag_data_q[tag].rows_out      <= seq_fe_done.rows_out;
        tag_data_q[tag].error_address <= seq_fe_done.error_address;
      end
    end
  end

  always_comb begin
    for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
      guard_address[tag] = tag_data_q[tag].address;
      guard_valid[tag]   = tag_q[tag].valid;
    end
    guard_address[NUM_JOB_TAGS] = pb_job_q.address;
    guard_valid[NUM_JOB_TAGS]   = pb_state_q != PB_EMPTY;
  end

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
  assign release_reset = ring_reset[table_owner_q] || reg_fe_abort[table_owner_q];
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
  // INTERRUPT EVENTS
  // ==========================================================================
  // Status responses go first; a stop found on a descriptor read waits in a
  // per-ring bit because the interrupt controller takes one event a cycle.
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

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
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

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      event_valid_q <= 1'b0;
      event_q       <= '0;
    end else begin
      event_valid_q <= ack_good || ack_bad || stop_found;
      if (ack_good || ack_bad) begin
        event_q.ring  <= ack_ring;
        event_q.ioc   <= tag_data_q[ack_tag].ioc;
        event_q.error <= ack_bad || (tag_data_q[ack_tag].code != CC_SUCCESS);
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
  // COUNTERS AND OUTSTANDING WORK
  // ==========================================================================
  logic [NUM_RINGS-1:0][31:0] jobs_done_q;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      jobs_done_q <= '0;
    end else if (ack_good) begin
      jobs_done_q[ack_ring] <= jobs_done_q[ack_ring] + 1'b1;
    end
  end

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_outstanding[ring] = ring_read_pending[ring] || param_outstanding_q[ring]
                             || wr_fe_ring_busy[ring]
                             || (line_valid_q && (line_q.ring == RING_W'(ring)));
      for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        if ((tag_q[tag].ring == RING_W'(ring))
            && (tag_q[tag].valid || rd_fe_job_busy[tag] || wr_fe_job_busy[tag])) begin
          ring_outstanding[ring] = 1'b1;
        end
      end
    end
  end

  logic nothing_outstanding;
  logic no_jobs;

  assign nothing_outstanding = (queue_count == '0) && !cmd_valid_q && !line_valid_q
                             && (rd_fe_job_busy == '0) && (wr_fe_job_busy == '0)
                             && (wr_fe_ring_busy == '0);
  assign no_jobs = (tag_valid == '0) && (status_count == '0);
  assign drained = nothing_outstanding && no_jobs;

  // ==========================================================================
  // STATUS REGISTERS
  // ==========================================================================
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      fe_reg_ring_status[ring].reset_busy = reset_busy_q[ring];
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

endmodule

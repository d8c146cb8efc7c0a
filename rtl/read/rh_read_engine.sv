// Read engine that cuts stream reads into AXI bursts and restores their order.
module rh_read_engine
  import rh_pkg::*;
#(
    parameter int unsigned SLOTS      = 32,
    parameter int unsigned SLOT_LINES = 32
) (
    input logic clk,
    input logic rst_n,

    // AXI read manager
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output axi_id_t                 m_axi_arid,
    output addr_t                   m_axi_araddr,
    output logic    [AXI_LEN_W-1:0] m_axi_arlen,
    output logic    [          2:0] m_axi_arsize,
    output logic    [          1:0] m_axi_arburst,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  axi_id_t                 m_axi_rid,
    input  line_t                   m_axi_rdata,
    // verilator lint_off UNUSEDSIGNAL
    // OKAY and EXOKAY are both good data, and beats are counted against the
    // burst length, so rresp[0] and rlast are left to the checker.
    input  logic    [          1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    // verilator lint_on UNUSEDSIGNAL

    // Stream commands
    input  logic    [NUM_STREAMS-1:0] unit_rd_cmd_valid,
    output logic    [NUM_STREAMS-1:0] rd_unit_cmd_ready,
    input  rd_cmd_t [NUM_STREAMS-1:0] unit_rd_cmd,

    // Stream data
    output logic                       rd_unit_data_valid,
    output rd_data_t                   rd_unit_data,
    output logic                       rd_unit_data_corrected,
    input  logic     [NUM_STREAMS-1:0] unit_rd_ready,

    // Faults and abort
    output logic                         rd_seq_fault_valid,
    output rd_fault_t                    rd_seq_fault,
    input  logic                         seq_rd_abort_valid,
    input  job_tag_t                     seq_rd_abort_job,
    output logic                         rd_seq_drained_valid,
    output job_tag_t                     rd_seq_drained_job,
    output logic      [NUM_JOB_TAGS-1:0] rd_seq_job_busy,
    output logic                         rd_seq_corrected_valid,
    output job_tag_t                     rd_seq_corrected_job,

    // Soft reset
    input  logic reg_rd_hold,
    output logic rd_fe_drained,  // the hold left no front end read in the engine

    // RAS
    output ras_event_t  rd_ras_event,
    input  ras_inject_t ras_rd_inject,
    output logic        rd_ras_inject_taken,
    input  ras_scrub_t  ras_rd_scrub,
    output ras_event_t  rd_ras_scrub_event
);

  // ==========================================================================
  // WIDTHS
  // ==========================================================================
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LINE_W = $clog2(SLOT_LINES);
  localparam int unsigned COUNT_W = LINE_W + 1;  // 0 to SLOT_LINES
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned PAGE_LINE_W = $clog2(PAGE_4K_LINES);
  localparam int unsigned BURST_W = PAGE_LINE_W + 1;  // 1 to 64
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LINE_ADDR_W-1:0] line_address_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;

  if (SLOT_LINES > MAX_BURST_BEATS || (1 << LINE_W) != SLOT_LINES) begin : g_bad_slot_lines
    $error("rh_read_engine: SLOT_LINES must be a power of two of at most 32");
  end
  if ((1 << SLOT_W) != SLOTS || SLOTS < 2) begin : g_bad_slots
    $error("rh_read_engine: SLOTS must be a power of two of at least 2");
  end

  // ==========================================================================
  // PORT ENABLE
  // ==========================================================================
  // Held low for the first cycle after reset so no port takes a transfer then.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ==========================================================================
  // ABORT MATCHING
  // ==========================================================================
  logic                 abort_valid;
  job_tag_t             abort_job;
  logic     [SLOTS-1:0] abort_hits_slot;

  assign abort_valid = seq_rd_abort_valid;
  assign abort_job   = seq_rd_abort_job;

  // ==========================================================================
  // SLOT STATE
  // ==========================================================================
  logic          [       SLOTS-1:0]             slot_valid_q;
  stream_t       [       SLOTS-1:0]             slot_stream_q;
  job_tag_t      [       SLOTS-1:0]             slot_job_q;
  axi_id_t       [       SLOTS-1:0]             slot_id_q;
  count_t        [       SLOTS-1:0]             slot_lines_q;
  count_t        [       SLOTS-1:0]             slot_received_q;
  count_t        [       SLOTS-1:0]             slot_drained_q;
  logic          [       SLOTS-1:0]             slot_discard_q;
  logic          [       SLOTS-1:0]             slot_command_last_q;  // burst ends its command
  logic          [       SLOTS-1:0]             slot_error_q;
  logic          [       SLOTS-1:0]             slot_ready_q;  // consumer ready, a cycle late
  logic          [       SLOTS-1:0][LINE_W-1:0] slot_error_line_q;  // first bad beat
  line_address_t [       SLOTS-1:0]             slot_address_q;

  // Per-stream and per-ID issue order, as linked lists through the slots
  logic          [       SLOTS-1:0]             slot_stream_head_q;
  logic          [       SLOTS-1:0]             slot_stream_linked_q;
  slot_t         [       SLOTS-1:0]             slot_stream_next_q;
  logic          [       SLOTS-1:0]             slot_id_head_q;
  logic          [       SLOTS-1:0]             slot_id_linked_q;
  slot_t         [       SLOTS-1:0]             slot_id_next_q;

  logic          [ NUM_STREAMS-1:0]             stream_listed_q;
  slot_t         [ NUM_STREAMS-1:0]             stream_tail_q;
  slot_count_t   [ NUM_STREAMS-1:0]             stream_slots_q;
  logic          [     NUM_IDS-1:0]             id_listed_q;
  slot_t         [     NUM_IDS-1:0]             id_tail_q;
  slot_count_t   [NUM_JOB_TAGS-1:0]             job_slots_q;
  slot_count_t                                  free_slots_q;

  // Stream 0 reads carry no job, so an abort or a job count never includes them.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_abort_slot
    assign abort_hits_slot[slot] = abort_valid && slot_valid_q[slot] &&
        (slot_stream_q[slot] != stream_t'(STREAM_FRONTEND)) && (slot_job_q[slot] == abort_job);
  end

  // ==========================================================================
  // BURST ISSUE
  // ==========================================================================
  logic          [NUM_STREAMS-1:0] command_valid_q;
  job_tag_t      [NUM_STREAMS-1:0] command_job_q;
  axi_id_t                         ar_id_q;
  line_address_t                   ar_line_q;
  // verilator lint_off UNUSEDSIGNAL
  // A burst fits in its slot, so the top bit never reaches the slot table.
  logic          [    BURST_W-1:0] ar_burst_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                            issue_valid_q;
  stream_t                         issue_stream_q;
  job_tag_t                        issue_job_q;
  logic                            issue_command_last_q;

  rh_read_issue #(
      .SLOTS     (SLOTS),
      .SLOT_LINES(SLOT_LINES)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .active_q            (active_q),
      .unit_rd_cmd_valid   (unit_rd_cmd_valid),
      .rd_unit_cmd_ready   (rd_unit_cmd_ready),
      .unit_rd_cmd         (unit_rd_cmd),
      .abort_valid         (abort_valid),
      .abort_job           (abort_job),
      .hold                (reg_rd_hold),
      .free_slots_q        (free_slots_q),
      .stream_slots_q      (stream_slots_q),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .ar_id_q             (ar_id_q),
      .ar_line_q           (ar_line_q),
      .ar_burst_q          (ar_burst_q),
      .issue_valid_q       (issue_valid_q),
      .issue_stream_q      (issue_stream_q),
      .issue_job_q         (issue_job_q),
      .issue_command_last_q(issue_command_last_q),
      .command_valid_q     (command_valid_q),
      .command_job_q       (command_job_q)
  );

  logic issue_owned;

  assign issue_owned = (issue_stream_q != stream_t'(STREAM_FRONTEND));

  // ==========================================================================
  // SLOT ALLOCATION
  // ==========================================================================
  logic  [SLOTS-1:0] alloc_onehot;
  slot_t             alloc_slot;
  logic              alloc_valid;

  // Lowest free slot
  assign alloc_onehot = ~slot_valid_q & (slot_valid_q + SLOTS'(1));

  always_comb begin
    alloc_slot = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      alloc_slot = alloc_slot | ({SLOT_W{alloc_onehot[slot]}} & slot_t'(slot));
    end
  end

  assign alloc_valid = issue_valid_q;

  // ==========================================================================
  // R CHANNEL AND BEAT WRITE
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  logic                           beat_valid;  // left to the checker
  // verilator lint_on UNUSEDSIGNAL
  logic       [        SLOTS-1:0] beat_onehot;
  logic                           beat_hit;
  slot_t                          beat_slot;
  logic       [SLOT_W+LINE_W-1:0] beat_buffer_address;
  logic                           beat_final;
  logic                           beat_accept;
  logic                           beat_write;
  axi_id_t                        beat_head_id;
  line_t                          beat_head_data;
  logic                           beat_head_error;
  logic                           ram_write_ready;

  // Drain pick and line poison
  logic                           drain_pick;
  logic       [        SLOTS-1:0] drain_grant;
  logic                           deliver_poison_d3_q;
  rd_data_t                       drain_unit_data;
  ras_event_t                     buffer_ras_event;

  rh_read_receive #(
      .SLOTS     (SLOTS),
      .SLOT_LINES(SLOT_LINES)
  ) u_receive (
      .clk                (clk),
      .rst_n              (rst_n),
      .active_q           (active_q),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .slot_valid_q       (slot_valid_q),
      .slot_id_head_q     (slot_id_head_q),
      .slot_id_q          (slot_id_q),
      .slot_received_q    (slot_received_q),
      .slot_lines_q       (slot_lines_q),
      .slot_discard_q     (slot_discard_q),
      .slot_stream_q      (slot_stream_q),
      .slot_job_q         (slot_job_q),
      .slot_address_q     (slot_address_q),
      .abort_valid        (abort_valid),
      .abort_job          (abort_job),
      .ram_write_ready    (ram_write_ready),
      .beat_valid         (beat_valid),
      .beat_onehot        (beat_onehot),
      .beat_hit           (beat_hit),
      .beat_slot          (beat_slot),
      .beat_buffer_address(beat_buffer_address),
      .beat_final         (beat_final),
      .beat_accept        (beat_accept),
      .beat_write         (beat_write),
      .beat_head_id       (beat_head_id),
      .beat_head_data     (beat_head_data),
      .beat_head_error    (beat_head_error),
      .rd_seq_fault_valid (rd_seq_fault_valid),
      .rd_seq_fault       (rd_seq_fault),
      .drain_pick         (drain_pick),
      .drain_grant        (drain_grant),
      .slot_drained_q     (slot_drained_q),
      .deliver_poison_d3_q(deliver_poison_d3_q),
      .buffer_ras_event   (buffer_ras_event),
      .rd_ras_event       (rd_ras_event)
  );

  // A line written from a damaged beat entry leaves poisoned
  always_comb begin
    rd_unit_data        = drain_unit_data;
    rd_unit_data.poison = drain_unit_data.poison || deliver_poison_d3_q;
  end

  // ==========================================================================
  // DRAIN AND DATA OUTPUT
  // ==========================================================================
  logic     drain_free;
  logic     drain_linked;
  slot_t    drain_next;
  stream_t  drain_stream;
  job_tag_t drain_job;
  // verilator lint_off UNUSEDSIGNAL
  // Left to the bound checker.
  logic     deliver_valid_d3_q;
  logic     ram_read_valid;
  // verilator lint_on UNUSEDSIGNAL

  rh_read_drain #(
      .SLOTS     (SLOTS),
      .SLOT_LINES(SLOT_LINES)
  ) u_drain (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slot_valid_q          (slot_valid_q),
      .slot_stream_q         (slot_stream_q),
      .slot_job_q            (slot_job_q),
      .slot_lines_q          (slot_lines_q),
      .slot_received_q       (slot_received_q),
      .slot_drained_q        (slot_drained_q),
      .slot_discard_q        (slot_discard_q),
      .slot_command_last_q   (slot_command_last_q),
      .slot_error_q          (slot_error_q),
      .slot_error_line_q     (slot_error_line_q),
      .slot_stream_head_q    (slot_stream_head_q),
      .slot_stream_linked_q  (slot_stream_linked_q),
      .slot_stream_next_q    (slot_stream_next_q),
      .slot_ready_q          (slot_ready_q),
      .abort_valid           (abort_valid),
      .abort_job             (abort_job),
      .drain_pick            (drain_pick),
      .drain_grant           (drain_grant),
      .drain_free            (drain_free),
      .drain_linked          (drain_linked),
      .drain_next            (drain_next),
      .drain_stream          (drain_stream),
      .drain_job             (drain_job),
      .beat_write            (beat_write),
      .beat_address          (beat_buffer_address),
      .beat_data             (beat_head_data),
      .ram_write_ready       (ram_write_ready),
      .rd_unit_data_valid    (rd_unit_data_valid),
      .rd_unit_data          (drain_unit_data),
      .rd_unit_data_corrected(rd_unit_data_corrected),
      .deliver_valid_d3_q    (deliver_valid_d3_q),
      .ram_read_valid        (ram_read_valid),
      .rd_seq_corrected_valid(rd_seq_corrected_valid),
      .rd_seq_corrected_job  (rd_seq_corrected_job),
      .rd_ras_event          (buffer_ras_event),
      .ras_rd_inject         (ras_rd_inject),
      .rd_ras_inject_taken   (rd_ras_inject_taken),
      .ras_rd_scrub          (ras_rd_scrub),
      .rd_ras_scrub_event    (rd_ras_scrub_event)
  );

  // FREED SLOT
  // Slot counts take a freed slot a cycle late, because the drain pick that
  // frees it settles late in the cycle. Every count errs on the busy side.
  logic     free_count_q;
  stream_t  free_stream_q;
  job_tag_t free_job_q;
  logic     free_linked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q  <= 1'b0;
      free_stream_q <= '0;
      free_job_q    <= '0;
      free_linked_q <= 1'b0;
    end else begin
      free_count_q <= drain_free;
      if (drain_free) begin
        free_stream_q <= drain_stream;
        free_job_q    <= drain_job;
        free_linked_q <= drain_linked;
      end
    end
  end

  // ==========================================================================
  // SLOT UPDATE
  // ==========================================================================
  logic    stream_append_to_tail;
  logic    id_append_to_tail;
  logic    beat_pops_id;
  logic    append_tail_q;
  stream_t append_stream_q;
  slot_t   append_slot_q;
  logic    append_orphan;

  // A stream append always goes behind the tail, to keep the drain pick off
  // the link enables. When that tail left unlinked in the same cycle, the new
  // slot is made the head in the next one, found from the registered append
  // and free.
  assign stream_append_to_tail = stream_listed_q[issue_stream_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_tail_q   <= 1'b0;
      append_stream_q <= '0;
      append_slot_q   <= '0;
    end else begin
      append_tail_q <= alloc_valid && stream_append_to_tail;
      if (alloc_valid) begin
        append_stream_q <= issue_stream_q;
        append_slot_q   <= alloc_slot;
      end
    end
  end

  assign append_orphan = append_tail_q && free_count_q && (free_stream_q == append_stream_q) &&
      !free_linked_q;
  assign beat_pops_id = beat_accept && beat_hit && beat_final;
  assign id_append_to_tail = id_listed_q[ar_id_q] &&
      !(beat_pops_id && (beat_head_id == ar_id_q) && !slot_id_linked_q[beat_slot]);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic allocate;
    logic beat_here;
    logic drain_here;
    logic free_here;
    assign allocate   = alloc_valid && alloc_onehot[slot];
    assign beat_here  = beat_accept && beat_onehot[slot];
    assign drain_here = drain_pick && drain_grant[slot];
    assign free_here  = drain_free && drain_grant[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[slot]         <= 1'b0;
        slot_stream_q[slot]        <= '0;
        slot_job_q[slot]           <= '0;
        slot_id_q[slot]            <= '0;
        slot_lines_q[slot]         <= '0;
        slot_received_q[slot]      <= '0;
        slot_drained_q[slot]       <= '0;
        slot_discard_q[slot]       <= 1'b0;
        slot_command_last_q[slot]  <= 1'b0;
        slot_error_q[slot]         <= 1'b0;
        slot_error_line_q[slot]    <= '0;
        slot_stream_head_q[slot]   <= 1'b0;
        slot_stream_linked_q[slot] <= 1'b0;
        slot_stream_next_q[slot]   <= '0;
        slot_id_head_q[slot]       <= 1'b0;
        slot_id_linked_q[slot]     <= 1'b0;
        slot_id_next_q[slot]       <= '0;
      end else begin
        // Allocation
        if (allocate) begin
          slot_valid_q[slot]        <= 1'b1;
          slot_stream_q[slot]       <= issue_stream_q;
          slot_job_q[slot]          <= issue_job_q;
          slot_id_q[slot]           <= ar_id_q;
          slot_lines_q[slot]        <= count_t'(ar_burst_q);
          slot_received_q[slot]     <= '0;
          slot_drained_q[slot]      <= '0;
          slot_discard_q[slot]      <= abort_valid && issue_owned && (abort_job == issue_job_q);
          slot_command_last_q[slot] <= issue_command_last_q;
          slot_error_q[slot]        <= 1'b0;
        end else if (free_here) begin
          slot_valid_q[slot] <= 1'b0;
        end

        // Abort
        if (abort_hits_slot[slot]) begin
          slot_discard_q[slot] <= 1'b1;
        end

        // Beat received
        if (beat_here) begin
          slot_received_q[slot] <= slot_received_q[slot] + count_t'(1);
          if (beat_head_error && !slot_error_q[slot]) begin
            slot_error_q[slot]      <= 1'b1;
            slot_error_line_q[slot] <= slot_received_q[slot][LINE_W-1:0];
          end
        end

        // Line drained
        if (drain_here) begin
          slot_drained_q[slot] <= slot_drained_q[slot] + count_t'(1);
        end

        // Stream list
        if (allocate) begin
          slot_stream_head_q[slot]   <= !stream_append_to_tail;
          slot_stream_linked_q[slot] <= 1'b0;
        end else if (free_here) begin
          slot_stream_head_q[slot]   <= 1'b0;
          slot_stream_linked_q[slot] <= 1'b0;
        end else begin
          if ((drain_free && drain_linked && (drain_next == slot_t'(slot))) ||
              (append_orphan && (append_slot_q == slot_t'(slot)))) begin
            slot_stream_head_q[slot] <= 1'b1;
          end
          if (alloc_valid && stream_append_to_tail &&
              (stream_tail_q[issue_stream_q] == slot_t'(slot))) begin
            slot_stream_linked_q[slot] <= 1'b1;
            slot_stream_next_q[slot]   <= alloc_slot;
          end
        end

        // ID list
        if (allocate) begin
          slot_id_head_q[slot]   <= !id_append_to_tail;
          slot_id_linked_q[slot] <= 1'b0;
        end else if (beat_here && beat_final) begin
          slot_id_head_q[slot]   <= 1'b0;
          slot_id_linked_q[slot] <= 1'b0;
        end else begin
          if (beat_pops_id && slot_id_linked_q[beat_slot] &&
              (slot_id_next_q[beat_slot] == slot_t'(slot))) begin
            slot_id_head_q[slot] <= 1'b1;
          end
          if (alloc_valid && id_append_to_tail && (id_tail_q[ar_id_q] == slot_t'(slot))) begin
            slot_id_linked_q[slot] <= 1'b1;
            slot_id_next_q[slot]   <= alloc_slot;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (allocate) begin
        slot_address_q[slot] <= ar_line_q;
      end
    end

    // The consumer mux sits before the flop to keep the input off the drain pick
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_ready_q[slot] <= 1'b0;
      end else begin
        slot_ready_q[slot] <= unit_rd_ready[allocate?issue_stream_q : slot_stream_q[slot]];
      end
    end
  end

  // STREAM LISTS AND COUNTS
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream_list
    logic append_here;
    logic free_here;
    logic count_free_here;
    assign append_here     = alloc_valid && (issue_stream_q == stream_t'(stream));
    assign free_here       = drain_free && (drain_stream == stream_t'(stream));
    assign count_free_here = free_count_q && (free_stream_q == stream_t'(stream));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_listed_q[stream] <= 1'b0;
        stream_tail_q[stream]   <= '0;
        stream_slots_q[stream]  <= '0;
      end else begin
        if (append_here) begin
          stream_listed_q[stream] <= 1'b1;
          stream_tail_q[stream]   <= alloc_slot;
        end else if (free_here && !drain_linked) begin
          stream_listed_q[stream] <= 1'b0;
        end
        if (append_here && !count_free_here) begin
          stream_slots_q[stream] <= stream_slots_q[stream] + slot_count_t'(1);
        end else if (!append_here && count_free_here) begin
          stream_slots_q[stream] <= stream_slots_q[stream] - slot_count_t'(1);
        end
      end
    end
  end

  // ID LISTS
  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id_list
    logic append_here;
    logic pop_here;
    assign append_here = alloc_valid && (ar_id_q == axi_id_t'(id));
    assign pop_here = beat_pops_id && (beat_head_id == axi_id_t'(id));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        id_listed_q[id] <= 1'b0;
        id_tail_q[id]   <= '0;
      end else begin
        if (append_here) begin
          id_listed_q[id] <= 1'b1;
          id_tail_q[id]   <= alloc_slot;
        end else if (pop_here && !slot_id_linked_q[beat_slot]) begin
          id_listed_q[id] <= 1'b0;
        end
      end
    end
  end

  // JOB AND FREE COUNTS
  logic job_alloc;
  logic job_free;

  assign job_alloc = alloc_valid && issue_owned;
  assign job_free  = free_count_q && (free_stream_q != stream_t'(STREAM_FRONTEND));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots_q <= slot_count_t'(SLOTS);
      job_slots_q  <= '0;
    end else begin
      if (alloc_valid && !free_count_q) begin
        free_slots_q <= free_slots_q - slot_count_t'(1);
      end else if (!alloc_valid && free_count_q) begin
        free_slots_q <= free_slots_q + slot_count_t'(1);
      end
      for (int unsigned job = 0; job < NUM_JOB_TAGS; job++) begin
        if ((job_alloc && (issue_job_q == job_tag_t'(job))) &&
            !(job_free && (free_job_q == job_tag_t'(job)))) begin
          job_slots_q[job] <= job_slots_q[job] + slot_count_t'(1);
        end else if (!(job_alloc && (issue_job_q == job_tag_t'(job))) &&
                     (job_free && (free_job_q == job_tag_t'(job)))) begin
          job_slots_q[job] <= job_slots_q[job] - slot_count_t'(1);
        end
      end
    end
  end

  // ==========================================================================
  // JOB BUSY AND DRAINED
  // ==========================================================================
  logic     [NUM_JOB_TAGS-1:0] job_busy;
  logic     [NUM_JOB_TAGS-1:0] job_drain_pending_q;
  logic     [NUM_JOB_TAGS-1:0] drained_ready;
  logic                        drained_valid_q;
  job_tag_t                    drained_job_q;
  logic                        drained_any;
  job_tag_t                    drained_pick;

  always_comb begin
    job_busy = '0;
    for (int unsigned job = 0; job < NUM_JOB_TAGS; job++) begin
      job_busy[job] = (job_slots_q[job] != '0) ||
          (issue_valid_q && issue_owned && (issue_job_q == job_tag_t'(job)));
      for (int unsigned stream = STREAM_FRONTEND + 1; stream < NUM_STREAMS; stream++) begin
        if (command_valid_q[stream] && (command_job_q[stream] == job_tag_t'(job))) begin
          job_busy[job] = 1'b1;
        end
      end
    end
  end

  assign drained_ready = job_drain_pending_q & ~job_busy;

  always_comb begin
    drained_any  = 1'b0;
    drained_pick = '0;
    for (int unsigned job = 0; job < NUM_JOB_TAGS; job++) begin
      if (drained_ready[job] && !drained_any) begin
        drained_any  = 1'b1;
        drained_pick = job_tag_t'(job);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_drain_pending_q <= '0;
      drained_valid_q     <= 1'b0;
      drained_job_q       <= '0;
    end else begin
      for (int unsigned job = 0; job < NUM_JOB_TAGS; job++) begin
        if (abort_valid && (abort_job == job_tag_t'(job))) begin
          job_drain_pending_q[job] <= 1'b1;
        end else if (drained_any && (drained_pick == job_tag_t'(job))) begin
          job_drain_pending_q[job] <= 1'b0;
        end
      end
      drained_valid_q <= drained_any && !(abort_valid && (abort_job == drained_pick));
      if (drained_any) begin
        drained_job_q <= drained_pick;
      end
    end
  end

  assign rd_seq_job_busy      = job_busy;
  assign rd_seq_drained_valid = drained_valid_q;
  assign rd_seq_drained_job   = drained_job_q;

  // ==========================================================================
  // FRONT END DRAINED
  // ==========================================================================
  // Front end reads carry no job, so no abort or job count covers them. Under
  // the hold the front end waits for this report instead of its own read
  // queue, whose given-up reads never return. A freed slot leaves the stream
  // count a cycle late, so the report rises in the cycle in which the last
  // line is delivered. It falls with the hold, because the engine takes
  // commands again from then on.
  logic frontend_empty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontend_empty_q <= 1'b0;
    end else begin
      frontend_empty_q <= reg_rd_hold && !command_valid_q[STREAM_FRONTEND] &&
          !(issue_valid_q && !issue_owned) && (stream_slots_q[STREAM_FRONTEND] == '0);
    end
  end

  assign rd_fe_drained = frontend_empty_q && reg_rd_hold;

endmodule

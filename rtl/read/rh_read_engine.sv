// Read engine that cuts stream reads into AXI bursts and restores their order.
module rh_read_engine
  import rh_pkg::*;
#(
    parameter int unsigned SLOTS      = 32,
    parameter int unsigned SLOT_LINES = 32,
    parameter int unsigned COLUMN_CAP = 8,
    parameter int unsigned RAM_BANKS  = 4,
    parameter int unsigned RAM_SKID   = 4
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
    input  logic     [NUM_STREAMS-1:0] unit_rd_ready,

    // Faults and abort
    output logic                         rd_seq_fault_valid,
    output rd_fault_t                    rd_seq_fault,
    input  logic                         seq_rd_abort_valid,
    input  job_tag_t                     seq_rd_abort_job,
    output logic                         rd_seq_drained_valid,
    output job_tag_t                     rd_seq_drained_job,
    output logic      [NUM_JOB_TAGS-1:0] rd_seq_job_busy,

    // RAS
    output ras_event_t  rd_ras_event,
    input  ras_inject_t ras_rd_inject,
    output logic        rd_ras_inject_taken
);

  // ==========================================================================
  // WIDTHS
  // ==========================================================================
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LINE_W = $clog2(SLOT_LINES);
  localparam int unsigned COUNT_W = LINE_W + 1;  // 0 to SLOT_LINES
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned BUFFER_LINES = SLOTS * SLOT_LINES;
  localparam int unsigned BUFFER_ADDR_W = SLOT_W + LINE_W;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned PAGE_LINE_W = $clog2(PAGE_4K_LINES);
  localparam int unsigned PAGE_W = LINE_ADDR_W - PAGE_LINE_W;
  localparam int unsigned BURST_W = PAGE_LINE_W + 1;  // 1 to 64
  localparam int unsigned BURST_MAX = (SLOT_LINES < MAX_BURST_BEATS) ? SLOT_LINES : MAX_BURST_BEATS;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned BEAT_ENTRIES = 2;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LINE_ADDR_W-1:0] line_address_t;
  typedef logic [BUFFER_ADDR_W-1:0] buffer_address_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;

  typedef struct packed {
    axi_id_t id;
    line_t   data;
    logic    error;
  } beat_t;

  typedef struct packed {
    stream_t         stream;
    job_tag_t        job;
    buffer_address_t address;
    logic            last;
    logic            error;
  } drain_line_t;

  if (SLOT_LINES > MAX_BURST_BEATS || (1 << LINE_W) != SLOT_LINES) begin : g_bad_slot_lines
    $error("rh_read_engine: SLOT_LINES must be a power of two of at most 32");
  end
  if ((1 << SLOT_W) != SLOTS || SLOTS < 2) begin : g_bad_slots
    $error("rh_read_engine: SLOTS must be a power of two of at least 2");
  end

  function automatic logic is_decoder_stream(int unsigned stream);
    return (stream >= STREAM_SIDE_A) && (stream < STREAM_LEAF);
  endfunction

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
  logic                       abort_valid;
  job_tag_t                   abort_job;
  logic     [NUM_STREAMS-1:0] abort_hits_command;
  logic     [      SLOTS-1:0] abort_hits_slot;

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

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_abort_slot
    assign abort_hits_slot[slot] = abort_valid && slot_valid_q[slot] &&
        (slot_job_q[slot] == abort_job);
  end

  // ==========================================================================
  // STREAM COMMANDS
  // ==========================================================================
  logic          [NUM_STREAMS-1:0]       command_valid_q;
  job_tag_t      [NUM_STREAMS-1:0]       command_job_q;
  line_address_t [NUM_STREAMS-1:0]       command_line_q;
  logic          [NUM_STREAMS-1:0][31:0] command_remaining_q;
  logic          [NUM_STREAMS-1:0]       command_accept;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_command_accept
    assign rd_unit_cmd_ready[stream] = active_q && !command_valid_q[stream];
    assign abort_hits_command[stream] = abort_valid && (command_job_q[stream] == abort_job);
    assign command_accept[stream] = unit_rd_cmd_valid[stream] && rd_unit_cmd_ready[stream] &&
        (unit_rd_cmd[stream].lines != '0) &&
        !(abort_valid && (unit_rd_cmd[stream].job == abort_job));
  end

  // ==========================================================================
  // BURST PICK
  // ==========================================================================
  // A pick loads the AR register and the slot is allocated in the next cycle,
  // while the AR register is still full, so one burst leaves every two cycles.
  logic                   ar_valid_q;
  logic [NUM_STREAMS-1:0] stream_has_room;
  logic [NUM_STREAMS-1:0] issue_request;
  logic [NUM_STREAMS-1:0] issue_grant;
  logic                   issue_pick;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_issue_request
    if (stream == STREAM_FRONTEND) begin : g_frontend
      assign stream_has_room[stream] = (free_slots_q != '0);
    end else if (is_decoder_stream(stream)) begin : g_decoder
      assign stream_has_room[stream] = (free_slots_q > slot_count_t'(1)) &&
          (stream_slots_q[stream] < slot_count_t'(COLUMN_CAP));
    end else begin : g_leaf
      assign stream_has_room[stream] = (free_slots_q > slot_count_t'(1));
    end
    assign issue_request[stream] = !ar_valid_q && command_valid_q[stream] &&
        stream_has_room[stream] && !abort_hits_command[stream];
  end

  rh_read_arbiter #(
      .REQUESTS(NUM_STREAMS)
  ) u_issue_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(issue_request),
      .advance(1'b1),
      .grant  (issue_grant)
  );

  assign issue_pick = (issue_grant != '0);

  // Winner fields
  stream_t              pick_stream;
  job_tag_t             pick_job;
  line_address_t        pick_line;
  logic          [31:0] pick_remaining;

  always_comb begin
    pick_stream    = '0;
    pick_job       = '0;
    pick_line      = '0;
    pick_remaining = '0;
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      if (issue_grant[stream]) begin
        pick_stream    = stream_t'(stream);
        pick_job       = command_job_q[stream];
        pick_line      = command_line_q[stream];
        pick_remaining = command_remaining_q[stream];
      end
    end
  end

  // Burst length: remaining lines, capped by the slot and the 4 KB page
  logic [BURST_W-1:0] pick_to_page;
  logic [BURST_W-1:0] pick_cap;
  logic               pick_fits;
  logic [BURST_W-1:0] pick_burst;

  assign pick_to_page = BURST_W'(PAGE_4K_LINES) - BURST_W'(pick_line[PAGE_LINE_W-1:0]);
  assign pick_cap = (pick_to_page > BURST_W'(BURST_MAX)) ? BURST_W'(BURST_MAX) : pick_to_page;
  assign pick_fits = (pick_remaining[31:BURST_W] == '0) &&
      (pick_remaining[BURST_W-1:0] <= pick_cap);
  assign pick_burst = pick_fits ? pick_remaining[BURST_W-1:0] : pick_cap;

  // ==========================================================================
  // AR REGISTER AND ISSUE STAGE
  // ==========================================================================
  axi_id_t                     ar_id_q;
  line_address_t               ar_line_q;
  logic          [BURST_W-1:0] ar_burst_q;
  axi_id_t                     next_id_q;

  logic                        issue_valid_q;
  stream_t                     issue_stream_q;
  job_tag_t                    issue_job_q;
  logic          [       31:0] issue_remaining_q;
  logic                        issue_command_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q    <= 1'b0;
      next_id_q     <= '0;
      issue_valid_q <= 1'b0;
    end else begin
      if (issue_pick) begin
        ar_valid_q <= 1'b1;
        next_id_q  <= next_id_q + axi_id_t'(1);
      end else if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end
      issue_valid_q <= issue_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_pick) begin
      ar_id_q              <= next_id_q;
      ar_line_q            <= pick_line;
      ar_burst_q           <= pick_burst;
      issue_stream_q       <= pick_stream;
      issue_job_q          <= pick_job;
      issue_remaining_q    <= pick_remaining;
      issue_command_last_q <= pick_fits;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid    = ar_id_q;
  assign m_axi_araddr  = {ar_line_q, {LINE_OFFSET_W{1'b0}}};
  assign m_axi_arlen   = AXI_LEN_W'(ar_burst_q - BURST_W'(1));
  assign m_axi_arsize  = 3'(LINE_OFFSET_W);
  assign m_axi_arburst = 2'b01;  // INCR

  // Command update for the issued burst. A burst never crosses a page, so
  // only the page number needs a carry.
  logic          [PAGE_LINE_W:0] issue_page_sum;
  line_address_t                 issue_next_line;
  logic          [         31:0] issue_next_remaining;

  assign issue_page_sum = {1'b0, ar_line_q[PAGE_LINE_W-1:0]} + (PAGE_LINE_W + 1)'(ar_burst_q);
  assign issue_next_line = issue_page_sum[PAGE_LINE_W] ?
      {ar_line_q[LINE_ADDR_W-1:PAGE_LINE_W] + PAGE_W'(1), {PAGE_LINE_W{1'b0}}} :
      {ar_line_q[LINE_ADDR_W-1:PAGE_LINE_W], issue_page_sum[PAGE_LINE_W-1:0]};
  assign issue_next_remaining = issue_remaining_q - 32'(ar_burst_q);

  // COMMAND REGISTERS
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_command
    logic issue_hit;
    assign issue_hit = issue_valid_q && (issue_stream_q == stream_t'(stream));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        command_valid_q[stream] <= 1'b0;
        command_job_q[stream]   <= '0;
      end else begin
        if (command_accept[stream]) begin
          command_valid_q[stream] <= 1'b1;
          command_job_q[stream]   <= unit_rd_cmd[stream].job;
        end else if (abort_hits_command[stream]) begin
          command_valid_q[stream] <= 1'b0;
        end else if (issue_hit && issue_command_last_q) begin
          command_valid_q[stream] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (command_accept[stream]) begin
        command_line_q[stream]      <= unit_rd_cmd[stream].address[AXI_ADDR_W-1:LINE_OFFSET_W];
        command_remaining_q[stream] <= unit_rd_cmd[stream].lines;
      end else if (issue_hit) begin
        command_line_q[stream]      <= issue_next_line;
        command_remaining_q[stream] <= issue_next_remaining;
      end
    end
  end

  // ==========================================================================
  // SLOT ALLOCATION
  // ==========================================================================
  logic  [SLOTS-1:0] alloc_onehot;
  slot_t             alloc_slot;
  logic              alloc_valid;

  always_comb begin
    alloc_onehot = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (!slot_valid_q[slot] && (alloc_onehot == '0)) begin
        alloc_onehot[slot] = 1'b1;
      end
    end
  end

  always_comb begin
    alloc_slot = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (alloc_onehot[slot]) begin
        alloc_slot = slot_t'(slot);
      end
    end
  end

  assign alloc_valid = issue_valid_q;

  // ==========================================================================
  // R CHANNEL INPUT
  // ==========================================================================
  beat_t [BEAT_ENTRIES-1:0] beat_entry_q;
  logic                     beat_write_index_q;
  logic                     beat_read_index_q;
  logic  [             1:0] beat_count_q;
  logic  [             1:0] beat_count_d;
  logic                     rready_q;
  logic                     beat_push;
  logic                     beat_pop;
  beat_t                    beat_head;

  assign m_axi_rready = rready_q;
  assign beat_push = m_axi_rvalid && rready_q;
  assign beat_head = beat_entry_q[beat_read_index_q];

  always_comb begin
    beat_count_d = beat_count_q;
    if (beat_push && !beat_pop) begin
      beat_count_d = beat_count_q + 2'd1;
    end else if (!beat_push && beat_pop) begin
      beat_count_d = beat_count_q - 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_write_index_q <= 1'b0;
      beat_read_index_q  <= 1'b0;
      beat_count_q       <= '0;
      rready_q           <= 1'b0;
    end else begin
      if (beat_push) begin
        beat_write_index_q <= !beat_write_index_q;
      end
      if (beat_pop) begin
        beat_read_index_q <= !beat_read_index_q;
      end
      beat_count_q <= beat_count_d;
      rready_q     <= active_q && (beat_count_d < 2'(BEAT_ENTRIES));
    end
  end

  always_ff @(posedge clk) begin
    if (beat_push) begin
      beat_entry_q[beat_write_index_q].id    <= m_axi_rid;
      beat_entry_q[beat_write_index_q].data  <= m_axi_rdata;
      beat_entry_q[beat_write_index_q].error <= m_axi_rresp[1];
    end
  end

  // ==========================================================================
  // BEAT WRITE
  // ==========================================================================
  logic                      beat_valid;
  logic          [SLOTS-1:0] beat_onehot;
  logic                      beat_hit;
  slot_t                     beat_slot;
  count_t                    beat_line;
  count_t                    beat_lines;
  logic                      beat_discard;
  job_tag_t                  beat_job;
  line_address_t             beat_base;
  logic                      beat_final;
  logic                      beat_accept;
  logic                      beat_write;
  logic                      ram_write_ready;

  assign beat_valid = (beat_count_q != '0);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_beat_match
    assign beat_onehot[slot] = slot_valid_q[slot] && slot_id_head_q[slot] &&
        (slot_id_q[slot] == beat_head.id);
  end

  always_comb begin
    beat_slot    = '0;
    beat_line    = '0;
    beat_lines   = '0;
    beat_discard = 1'b0;
    beat_job     = '0;
    beat_base    = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (beat_onehot[slot]) begin
        beat_slot    = slot_t'(slot);
        beat_line    = slot_received_q[slot];
        beat_lines   = slot_lines_q[slot];
        beat_discard = slot_discard_q[slot];
        beat_job     = slot_job_q[slot];
        beat_base    = slot_address_q[slot];
      end
    end
  end

  // A beat with no outstanding burst on its ID is dropped so the channel
  // cannot hang; the checker flags it.
  assign beat_hit    = (beat_onehot != '0);
  assign beat_final  = (beat_line + count_t'(1) == beat_lines);
  assign beat_write  = beat_valid && beat_hit && !beat_discard;
  assign beat_accept = beat_valid && (!beat_hit || beat_discard || ram_write_ready);
  assign beat_pop    = beat_accept;

  // ==========================================================================
  // BUS FAULT REPORT
  // ==========================================================================
  logic          [NUM_JOB_TAGS-1:0] job_fault_sent_q;
  logic                             fault_valid_q;
  rd_fault_t                        fault_q;
  logic                             fault_raise;
  line_address_t                    beat_address;

  assign beat_address = {
    beat_base[LINE_ADDR_W-1:PAGE_LINE_W], beat_base[PAGE_LINE_W-1:0] + PAGE_LINE_W'(beat_line)
  };
  assign fault_raise = beat_accept && beat_hit && !beat_discard && beat_head.error &&
      !job_fault_sent_q[beat_job] && !(abort_valid && (abort_job == beat_job));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_fault_sent_q <= '0;
      fault_valid_q    <= 1'b0;
      fault_q          <= '0;
    end else begin
      for (int unsigned job = 0; job < NUM_JOB_TAGS; job++) begin
        if (abort_valid && (abort_job == job_tag_t'(job))) begin
          job_fault_sent_q[job] <= 1'b0;
        end else if (fault_raise && (beat_job == job_tag_t'(job))) begin
          job_fault_sent_q[job] <= 1'b1;
        end
      end
      fault_valid_q <= fault_raise;
      if (fault_raise) begin
        fault_q.job     <= beat_job;
        fault_q.address <= {beat_address, {LINE_OFFSET_W{1'b0}}};
      end
    end
  end

  assign rd_seq_fault_valid = fault_valid_q;
  assign rd_seq_fault       = fault_q;

  // ==========================================================================
  // DRAIN PICK
  // ==========================================================================
  logic     [ SLOTS-1:0] drain_request;
  logic     [ SLOTS-1:0] drain_grant;
  logic                  drain_pick;
  slot_t                 drain_slot;
  logic     [LINE_W-1:0] drain_line;
  logic                  drain_drop;
  logic                  drain_final;
  logic                  drain_linked;
  slot_t                 drain_next;
  stream_t               drain_stream;
  job_tag_t              drain_job;
  logic                  drain_last;
  logic                  drain_error;

  // A discarded slot leaves its list whole once its last beat is in, without
  // waiting for its consumer.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_drain_request
    logic has_line;
    logic complete;
    logic consumer_ready;
    assign has_line = (slot_received_q[slot] != slot_drained_q[slot]);
    assign complete = (slot_received_q[slot] == slot_lines_q[slot]);
    assign consumer_ready = unit_rd_ready[slot_stream_q[slot]];
    assign drain_request[slot] = slot_valid_q[slot] && slot_stream_head_q[slot] &&
        (slot_discard_q[slot] ? complete : (has_line && consumer_ready));
  end

  rh_read_arbiter #(
      .REQUESTS(SLOTS)
  ) u_drain_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(drain_request),
      .advance(1'b1),
      .grant  (drain_grant)
  );

  assign drain_pick = (drain_grant != '0);

  always_comb begin
    drain_slot   = '0;
    drain_line   = '0;
    drain_drop   = 1'b0;
    drain_final  = 1'b0;
    drain_linked = 1'b0;
    drain_next   = '0;
    drain_stream = '0;
    drain_job    = '0;
    drain_last   = 1'b0;
    drain_error  = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (drain_grant[slot]) begin
        drain_slot = slot_t'(slot);
        drain_line = slot_drained_q[slot][LINE_W-1:0];
        drain_drop = slot_discard_q[slot];
        drain_final  = slot_discard_q[slot] ||
            (slot_drained_q[slot] + count_t'(1) == slot_lines_q[slot]);
        drain_linked = slot_stream_linked_q[slot];
        drain_next = slot_stream_next_q[slot];
        drain_stream = slot_stream_q[slot];
        drain_job = slot_job_q[slot];
        drain_last   = slot_command_last_q[slot] &&
            (slot_drained_q[slot] + count_t'(1) == slot_lines_q[slot]);
        drain_error  = slot_error_q[slot] &&
            (slot_drained_q[slot] >= count_t'(slot_error_line_q[slot]));
      end
    end
  end

  logic drain_free;
  assign drain_free = drain_pick && drain_final;

  // ==========================================================================
  // SLOT UPDATE
  // ==========================================================================
  logic stream_append_to_tail;
  logic id_append_to_tail;
  logic beat_pops_id;

  // An append goes behind the tail unless that tail leaves in the same cycle
  assign stream_append_to_tail = stream_listed_q[issue_stream_q] &&
      !(drain_free && (drain_stream == issue_stream_q) && !drain_linked);
  assign beat_pops_id = beat_accept && beat_hit && beat_final;
  assign id_append_to_tail = id_listed_q[ar_id_q] &&
      !(beat_pops_id && (beat_head.id == ar_id_q) && !slot_id_linked_q[beat_slot]);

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
          slot_discard_q[slot]      <= abort_valid && (abort_job == issue_job_q);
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
          if (beat_head.error && !slot_error_q[slot]) begin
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
          if (drain_free && drain_linked && (drain_next == slot_t'(slot))) begin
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
  end

  // STREAM LISTS AND COUNTS
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream_list
    logic append_here;
    logic free_here;
    assign append_here = alloc_valid && (issue_stream_q == stream_t'(stream));
    assign free_here   = drain_free && (drain_stream == stream_t'(stream));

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
        if (append_here && !free_here) begin
          stream_slots_q[stream] <= stream_slots_q[stream] + slot_count_t'(1);
        end else if (!append_here && free_here) begin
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
    assign pop_here = beat_pops_id && (beat_head.id == axi_id_t'(id));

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots_q <= slot_count_t'(SLOTS);
      job_slots_q  <= '0;
    end else begin
      if (alloc_valid && !drain_free) begin
        free_slots_q <= free_slots_q - slot_count_t'(1);
      end else if (!alloc_valid && drain_free) begin
        free_slots_q <= free_slots_q + slot_count_t'(1);
      end
      for (int unsigned job = 0; job < NUM_JOB_TAGS; job++) begin
        if ((alloc_valid && (issue_job_q == job_tag_t'(job))) &&
            !(drain_free && (drain_job == job_tag_t'(job)))) begin
          job_slots_q[job] <= job_slots_q[job] + slot_count_t'(1);
        end else if (!(alloc_valid && (issue_job_q == job_tag_t'(job))) &&
                     (drain_free && (drain_job == job_tag_t'(job)))) begin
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
          (issue_valid_q && (issue_job_q == job_tag_t'(job)));
      for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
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
  // DRAIN PIPELINE
  // ==========================================================================
  logic        deliver_valid_d1_q;
  logic        deliver_valid_d2_q;
  logic        deliver_valid_d3_q;
  logic        read_issued_d2_q;
  drain_line_t line_d1_q;
  drain_line_t line_d2_q;
  drain_line_t line_d3_q;
  drain_line_t drain_line_info;

  assign drain_line_info = '{
          stream: drain_stream,
          job: drain_job,
          address: {drain_slot, drain_line},
          last: drain_last,
          error: drain_error
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deliver_valid_d1_q <= 1'b0;
      deliver_valid_d2_q <= 1'b0;
      deliver_valid_d3_q <= 1'b0;
      read_issued_d2_q   <= 1'b0;
    end else begin
      deliver_valid_d1_q <= drain_pick && !drain_drop && !(abort_valid && (abort_job == drain_job));
      deliver_valid_d2_q <= deliver_valid_d1_q && !(abort_valid && (abort_job == line_d1_q.job));
      deliver_valid_d3_q <= deliver_valid_d2_q && !(abort_valid && (abort_job == line_d2_q.job));
      read_issued_d2_q <= deliver_valid_d1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_pick) begin
      line_d1_q <= drain_line_info;
    end
    if (deliver_valid_d1_q) begin
      line_d2_q <= line_d1_q;
    end
    if (read_issued_d2_q) begin
      line_d3_q <= line_d2_q;
    end
  end

  // ==========================================================================
  // REASSEMBLY BUFFER
  // ==========================================================================
  logic  ram_read_valid;
  line_t ram_read_data;
  logic  ram_read_correctable;
  logic  ram_read_uncorrectable;

  rh_ram_banked #(
      .DATA_W    (AXI_DATA_W),
      .DEPTH     (BUFFER_LINES),
      .BANKS     (RAM_BANKS),
      .SKID_DEPTH(RAM_SKID),
      .MEMORY    (MEM_REASSEMBLY)
  ) u_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_enable       (deliver_valid_d1_q),
      .read_address      (line_d1_q.address),
      .write_enable      (beat_write),
      .write_address     ({beat_slot, beat_line[LINE_W-1:0]}),
      .write_data        (beat_head.data),
      .write_ready       (ram_write_ready),
      .inject            (ras_rd_inject),
      .inject_taken      (rd_ras_inject_taken),
      .read_valid        (ram_read_valid),
      .read_data         (ram_read_data),
      .read_correctable  (ram_read_correctable),
      .read_uncorrectable(ram_read_uncorrectable)
  );

  // ==========================================================================
  // DATA OUTPUT
  // ==========================================================================
  assign rd_unit_data_valid  = deliver_valid_d3_q;
  assign rd_unit_data.stream = line_d3_q.stream;
  assign rd_unit_data.job    = line_d3_q.job;
  assign rd_unit_data.data   = ram_read_data;
  assign rd_unit_data.last   = line_d3_q.last;
  assign rd_unit_data.error  = line_d3_q.error;
  assign rd_unit_data.poison = ram_read_uncorrectable;

  // RAS EVENT
  ras_event_t ras_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_event_q <= '0;
    end else begin
      ras_event_q.valid <= ram_read_valid && (ram_read_correctable || ram_read_uncorrectable);
      if (ram_read_valid) begin
        ras_event_q.kind    <= ram_read_uncorrectable ? RAS_UNCORRECTABLE : RAS_CORRECTABLE;
        ras_event_q.unit    <= UNIT_READ;
        ras_event_q.memory  <= MEM_REASSEMBLY;
        ras_event_q.address <= 24'(line_d3_q.address);
      end
    end
  end

  assign rd_ras_event = ras_event_q;

endmodule

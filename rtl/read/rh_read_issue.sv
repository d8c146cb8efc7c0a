// Stream command registers, burst cut and the AR register of the read engine.
module rh_read_issue
  import rh_pkg::*;
#(
    parameter  int unsigned SLOTS        = 32,
    parameter  int unsigned SLOT_LINES   = 32,
    localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned LINE_ADDR_W  = AXI_ADDR_W - LINE_OFFSET_W,
    localparam int unsigned BURST_W      = $clog2(PAGE_4K_LINES) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic active_q,

    // Stream commands
    input  logic     [NUM_STREAMS-1:0] unit_rd_cmd_valid,
    output logic     [NUM_STREAMS-1:0] rd_unit_cmd_ready,
    input  rd_cmd_t  [NUM_STREAMS-1:0] unit_rd_cmd,
    input  logic                       abort_valid,
    input  job_tag_t                   abort_job,
    input  logic                       hold,  // soft reset: take and pick nothing

    // Slot occupancy
    input logic [SLOT_COUNT_W-1:0]                   free_slots_q,
    // verilator lint_off UNUSEDSIGNAL
    // Only decoder streams have a cap, so the other counts are not read here.
    input logic [ NUM_STREAMS-1:0][SLOT_COUNT_W-1:0] stream_slots_q,
    // verilator lint_on UNUSEDSIGNAL

    // AXI read address
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output axi_id_t                 m_axi_arid,
    output addr_t                   m_axi_araddr,
    output logic    [AXI_LEN_W-1:0] m_axi_arlen,
    output logic    [          2:0] m_axi_arsize,
    output logic    [          1:0] m_axi_arburst,

    // Issued burst, allocated in the cycle after the pick
    output axi_id_t                    ar_id_q,
    output logic     [LINE_ADDR_W-1:0] ar_line_q,
    output logic     [    BURST_W-1:0] ar_burst_q,
    output logic                       issue_valid_q,
    output stream_t                    issue_stream_q,
    output job_tag_t                   issue_job_q,
    output logic                       issue_command_last_q,

    // Commands still holding lines to issue
    output logic     [NUM_STREAMS-1:0] command_valid_q,
    output job_tag_t [NUM_STREAMS-1:0] command_job_q
);

  localparam int unsigned PAGE_LINE_W = $clog2(PAGE_4K_LINES);
  localparam int unsigned PAGE_W = LINE_ADDR_W - PAGE_LINE_W;
  localparam int unsigned BURST_MAX = (SLOT_LINES < MAX_BURST_BEATS) ? SLOT_LINES : MAX_BURST_BEATS;

  typedef logic [LINE_ADDR_W-1:0] line_address_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;

  function automatic logic is_decoder_stream(int unsigned stream);
    return (stream >= STREAM_SIDE_A) && (stream < STREAM_LEAF);
  endfunction

  logic          [NUM_STREAMS-1:0]       abort_hits_command;

  // ==========================================================================
  // STREAM COMMANDS
  // ==========================================================================
  line_address_t [NUM_STREAMS-1:0]       command_line_q;
  logic          [NUM_STREAMS-1:0][31:0] command_remaining_q;
  logic          [NUM_STREAMS-1:0]       command_accept;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_command_accept
    assign rd_unit_cmd_ready[stream] = active_q && !command_valid_q[stream] && !hold;
    assign abort_hits_command[stream] = abort_valid && (stream != STREAM_FRONTEND) &&
        (command_job_q[stream] == abort_job);
    assign command_accept[stream] = unit_rd_cmd_valid[stream] && rd_unit_cmd_ready[stream] &&
        (unit_rd_cmd[stream].lines != '0) &&
        !(abort_valid && (stream != STREAM_FRONTEND) && (unit_rd_cmd[stream].job == abort_job));
  end

  // ==========================================================================
  // DECODER COLUMN CAP
  // ==========================================================================
  // Decoder columns share every slot but the front end's, each capped at an
  // even share of the columns in use. A column that stalls while the zipper
  // waits for another column cannot hold that column's share, and a lone
  // column can keep SLOTS - 1 bursts in flight. The count is taken from the
  // next state of each column, so a new column lowers the cap in the same
  // cycle as its command registers; a column that ends raises it a cycle late.
  localparam int unsigned DECODER_STREAMS = STREAM_LEAF - STREAM_SIDE_A;
  localparam int unsigned ACTIVE_W = $clog2(DECODER_STREAMS + 1);

  slot_count_t                       column_cap_q;
  logic        [DECODER_STREAMS-1:0] column_active;
  logic        [       ACTIVE_W-1:0] column_count;
  slot_count_t [  DECODER_STREAMS:0] cap_table;

  for (genvar active = 0; active <= DECODER_STREAMS; active++) begin : g_cap_table
    localparam int unsigned SHARE = (SLOTS - 1) / ((active == 0) ? 1 : active);
    assign cap_table[active] = slot_count_t'(SHARE);
  end

  for (genvar column = 0; column < DECODER_STREAMS; column++) begin : g_column_active
    localparam int unsigned STREAM = STREAM_SIDE_A + column;
    assign column_active[column] = command_accept[STREAM] || command_valid_q[STREAM] ||
        (stream_slots_q[STREAM] != '0);
  end

  always_comb begin
    column_count = '0;
    for (int column = 0; column < DECODER_STREAMS; column++) begin
      column_count = column_count + ACTIVE_W'(column_active[column]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_cap_q <= cap_table[0];
    end else begin
      column_cap_q <= cap_table[column_count];
    end
  end

  // ==========================================================================
  // BURST LENGTH
  // ==========================================================================
  // Each command's next burst is cut from its own registers, beside the
  // arbiter, so the pick only has to select it: the remaining lines, capped by
  // the slot and the 4 KB page.
  logic [NUM_STREAMS-1:0][BURST_W-1:0] stream_burst;
  logic [NUM_STREAMS-1:0]              stream_fits;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_burst_length
    logic [BURST_W-1:0] to_page;
    logic [BURST_W-1:0] cap;
    assign to_page = BURST_W'(PAGE_4K_LINES) - BURST_W'(command_line_q[stream][PAGE_LINE_W-1:0]);
    assign cap = (to_page > BURST_W'(BURST_MAX)) ? BURST_W'(BURST_MAX) : to_page;
    assign stream_fits[stream] = (command_remaining_q[stream][31:BURST_W] == '0) &&
        (command_remaining_q[stream][BURST_W-1:0] <= cap);
    assign stream_burst[stream] = stream_fits[stream] ?
        command_remaining_q[stream][BURST_W-1:0] : cap;
  end

  // ==========================================================================
  // BURST PICK
  // ==========================================================================
  // A pick loads the AR register and the slot is allocated in the next cycle,
  // while the AR register is still full, so one burst leaves every two cycles.
  // An abort of the granted stream's job cancels the pick after arbitration
  // rather than masking the request, which keeps the abort input off the
  // arbiter. The soft reset hold comes from another unit and cancels the pick
  // there too.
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
          (stream_slots_q[stream] < column_cap_q);
    end else begin : g_leaf
      assign stream_has_room[stream] = (free_slots_q > slot_count_t'(1));
    end
    assign issue_request[stream] = !ar_valid_q && command_valid_q[stream] &&
        stream_has_room[stream];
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

  assign issue_pick = (issue_grant != '0) && !hold && ((issue_grant & abort_hits_command) == '0);

  // Winner fields
  stream_t                     pick_stream;
  job_tag_t                    pick_job;
  line_address_t               pick_line;
  logic          [       31:0] pick_remaining;
  logic                        pick_fits;
  logic          [BURST_W-1:0] pick_burst;

  always_comb begin
    pick_stream    = '0;
    pick_job       = '0;
    pick_line      = '0;
    pick_remaining = '0;
    pick_fits      = 1'b0;
    pick_burst     = '0;
    // The grant is one-hot, so its fields are selected by AND-OR
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      logic grant;
      grant          = issue_grant[stream];
      pick_stream    = pick_stream | ({STREAM_W{grant}} & stream_t'(stream));
      pick_job       = pick_job | ({JOB_TAG_W{grant}} & command_job_q[stream]);
      pick_line      = pick_line | ({LINE_ADDR_W{grant}} & command_line_q[stream]);
      pick_remaining = pick_remaining | ({32{grant}} & command_remaining_q[stream]);
      pick_fits      = pick_fits | (grant & stream_fits[stream]);
      pick_burst     = pick_burst | ({BURST_W{grant}} & stream_burst[stream]);
    end
  end

  // ==========================================================================
  // AR REGISTER AND ISSUE STAGE
  // ==========================================================================
  axi_id_t        next_id_q;
  logic    [31:0] issue_remaining_q;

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
  // The hold gives up every line not yet in the AR register. A burst picked
  // in the cycle before the hold is still presented and allocated.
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
        end else if (hold || abort_hits_command[stream]) begin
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

endmodule

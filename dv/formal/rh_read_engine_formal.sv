// Formal harness of the read engine's per-stream line order under interleaved AXI responses.
module rh_read_engine_formal
  import rh_pkg::*;
#(
    parameter int unsigned SLOTS = 4,
    parameter int unsigned SLOT_LINES = 4,
    parameter int unsigned STREAMS = 2,  // streams 0 and 1 carry commands, the rest none
    parameter int unsigned CMD_LINES = 3,  // longest command followed
    localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W
) (
    input logic                           clk,
    input logic                           reset_request,
    input logic                           m_axi_arready,
    input logic                           m_axi_rvalid,
    input axi_id_t                        m_axi_rid,
    input logic    [NUM_STREAMS-1:0]      unit_rd_cmd_valid,
    input logic    [    STREAMS-1:0][5:0] command_line,       // line within one page
    input logic    [    STREAMS-1:0][1:0] command_lines,
    input logic    [NUM_STREAMS-1:0]      unit_rd_ready
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned BURSTS = 2;  // per ID in the memory model
  localparam int unsigned QUEUE = 4;  // commands per stream in the checker

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // COMMANDS
  rd_cmd_t [NUM_STREAMS-1:0] unit_rd_cmd;

  always_comb begin
    unit_rd_cmd = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      unit_rd_cmd[stream].stream  = stream_t'(stream);
      unit_rd_cmd[stream].address = addr_t'({command_line[stream], 6'b0});
      unit_rd_cmd[stream].lines   = 32'(command_lines[stream]);
    end
  end

  for (genvar stream = STREAMS; stream < NUM_STREAMS; stream++) begin : g_idle
    assume property (@(posedge clk) !unit_rd_cmd_valid[stream]);
  end

  // UNIT
  logic                          m_axi_arvalid;
  axi_id_t                       m_axi_arid;
  addr_t                         m_axi_araddr;
  logic       [   AXI_LEN_W-1:0] m_axi_arlen;
  logic       [             2:0] m_axi_arsize;
  logic       [             1:0] m_axi_arburst;
  logic                          m_axi_rready;
  line_t                         m_axi_rdata;
  logic                          m_axi_rlast;
  logic       [ NUM_STREAMS-1:0] rd_unit_cmd_ready;
  logic                          rd_unit_data_valid;
  rd_data_t                      rd_unit_data;
  logic                          rd_seq_fault_valid;
  rd_fault_t                     rd_seq_fault;
  logic                          rd_seq_drained_valid;
  job_tag_t                      rd_seq_drained_job;
  logic       [NUM_JOB_TAGS-1:0] rd_seq_job_busy;
  logic                          rd_seq_corrected_valid;
  job_tag_t                      rd_seq_corrected_job;
  ras_event_t                    rd_ras_event;
  logic                          rd_ras_inject_taken;
  ras_event_t                    rd_ras_scrub_event;

  rh_read_engine #(
      .SLOTS     (SLOTS),
      .SLOT_LINES(SLOT_LINES)
  ) u_engine (
      .clk                 (clk),
      .rst_n               (rst_n),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (2'b00),
      .m_axi_rlast         (m_axi_rlast),
      .unit_rd_cmd_valid   (unit_rd_cmd_valid),
      .rd_unit_cmd_ready   (rd_unit_cmd_ready),
      .unit_rd_cmd         (unit_rd_cmd),
      .rd_unit_data_valid  (rd_unit_data_valid),
      .rd_unit_data        (rd_unit_data),
      .unit_rd_ready       (unit_rd_ready),
      .rd_seq_fault_valid  (rd_seq_fault_valid),
      .rd_seq_fault        (rd_seq_fault),
      .seq_rd_abort_valid  (1'b0),
      .seq_rd_abort_job    ('0),
      .rd_seq_drained_valid(rd_seq_drained_valid),
      .rd_seq_drained_job  (rd_seq_drained_job),
      .rd_seq_job_busy     (rd_seq_job_busy),
      .rd_seq_corrected_valid(rd_seq_corrected_valid),
      .rd_seq_corrected_job  (rd_seq_corrected_job),
      .reg_rd_hold         (1'b0),
      .rd_fe_drained       (),
      .rd_ras_event        (rd_ras_event),
      .ras_rd_inject       ('0),
      .rd_ras_inject_taken (rd_ras_inject_taken),
      .ras_rd_scrub        ('0),
      .rd_ras_scrub_event  (rd_ras_scrub_event)
  );

  // MEMORY
  // Each ID returns its bursts in order, and the IDs interleave at will. A beat carries its own
  // line address as data.
  logic [IDS-1:0][   BURSTS-1:0][LINE_ADDR_W-1:0] burst_line_q;
  logic [IDS-1:0][   BURSTS-1:0][  AXI_LEN_W-1:0] burst_len_q;
  logic [IDS-1:0][          1:0]                  burst_count_q;
  logic [IDS-1:0][AXI_LEN_W-1:0]                  beat_q;
  logic                                           ar_take;
  logic                                           r_take;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take  = m_axi_rvalid && m_axi_rready;

  assume property (@(posedge clk) !ar_take || burst_count_q[m_axi_arid] != 2'(BURSTS));

  assume property (@(posedge clk) !m_axi_rvalid || burst_count_q[m_axi_rid] != '0);

  assign m_axi_rlast = beat_q[m_axi_rid] == burst_len_q[m_axi_rid][0];
  assign m_axi_rdata = line_t'(burst_line_q[m_axi_rid][0] + LINE_ADDR_W'(beat_q[m_axi_rid]));

  logic [IDS-1:0] burst_push;
  logic [IDS-1:0] burst_pop;
  logic [IDS-1:0] beat_take;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      burst_push[id] = ar_take && m_axi_arid == axi_id_t'(id);
      beat_take[id]  = r_take && m_axi_rid == axi_id_t'(id);
      burst_pop[id]  = beat_take[id] && m_axi_rlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_count_q <= '0;
      beat_q        <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (beat_take[id]) begin
          beat_q[id] <= m_axi_rlast ? '0 : beat_q[id] + 1'b1;
        end
        burst_count_q[id] <= burst_count_q[id] + 2'(burst_push[id]) - 2'(burst_pop[id]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < IDS; id++) begin
      if (burst_pop[id]) begin
        burst_line_q[id][0] <= burst_line_q[id][1];
        burst_len_q[id][0]  <= burst_len_q[id][1];
      end
      if (burst_push[id]) begin
        burst_line_q[id][1'(burst_count_q[id]-2'(burst_pop[id]))] <=
            m_axi_araddr[AXI_ADDR_W-1:LINE_OFFSET_W];
        burst_len_q[id][1'(burst_count_q[id]-2'(burst_pop[id]))] <= m_axi_arlen;
      end
    end
  end

  // STREAM ORDER
  // Each stream gets the lines of its commands in command order, the last line of each
  // command marked.
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    logic [          QUEUE-1:0][LINE_ADDR_W-1:0] line_q;
    logic [          QUEUE-1:0][            1:0] lines_q;
    logic [$clog2(QUEUE+1)-1:0]                  count_q;
    logic [                1:0]                  offset_q;
    logic                                        command_take;
    logic                                        delivered;
    logic                                        last;

    assign command_take = unit_rd_cmd_valid[stream] && rd_unit_cmd_ready[stream];
    assign delivered = rd_unit_data_valid && rd_unit_data.stream == stream_t'(stream);
    assign last = offset_q + 1'b1 == lines_q[0];

    assume property (@(posedge clk) !unit_rd_cmd_valid[stream] || (command_lines[stream] != '0
        && count_q != QUEUE));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q  <= '0;
        offset_q <= '0;
      end else begin
        if (delivered) begin
          offset_q <= last ? '0 : offset_q + 1'b1;
        end
        count_q <= count_q + command_take - (delivered && last);
      end
    end

    always_ff @(posedge clk) begin
      if (delivered && last) begin
        line_q  <= line_q >> LINE_ADDR_W;
        lines_q <= lines_q >> 2;
      end
      if (command_take) begin
        line_q[count_q-(delivered&&last)]  <= LINE_ADDR_W'(command_line[stream]);
        lines_q[count_q-(delivered&&last)] <= command_lines[stream];
      end
    end

    a_line_expected :
    assert property (@(posedge clk) !rst_n || !delivered || count_q != '0);

    a_line_in_order :
    assert property (@(posedge clk) !rst_n || !delivered
        || (rd_unit_data.data[LINE_ADDR_W-1:0] == line_q[0] + LINE_ADDR_W'(offset_q)
            && rd_unit_data.last == last && !rd_unit_data.error && !rd_unit_data.poison));
  end

endmodule

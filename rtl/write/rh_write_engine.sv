// AXI write manager with stream packing, burst issue and per-job B tracking.
module rh_write_engine
  import rh_pkg::*;
  import rh_write_pkg::*;
#(
    parameter int unsigned STREAM_BUFFER_LINES = 64,
    parameter int unsigned TRACK_DEPTH = 32,  // outstanding data writes per job
    parameter int unsigned RING_TRACK_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4 manager write channels
    output logic                 m_axi_awvalid,
    input  logic                 m_axi_awready,
    output axi_id_t              m_axi_awid,
    output addr_t                m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] m_axi_awlen,
    output logic [          2:0] m_axi_awsize,
    output logic [          1:0] m_axi_awburst,
    output logic                 m_axi_wvalid,
    input  logic                 m_axi_wready,
    output line_t                m_axi_wdata,
    output strb_t                m_axi_wstrb,
    output logic                 m_axi_wlast,
    input  logic                 m_axi_bvalid,
    output logic                 m_axi_bready,
    input  axi_id_t              m_axi_bid,
    input  logic [          1:0] m_axi_bresp,

    // Linear streams
    input  logic      [NUM_WR_STREAMS-1:0] seq_wr_open_valid,
    output logic      [NUM_WR_STREAMS-1:0] wr_seq_open_ready,
    input  wr_open_t  [NUM_WR_STREAMS-1:0] seq_wr_open,
    input  logic      [NUM_WR_STREAMS-1:0] unit_wr_valid,
    output logic      [NUM_WR_STREAMS-1:0] wr_unit_ready,
    input  wr_bytes_t [NUM_WR_STREAMS-1:0] unit_wr_bytes,

    // Line ports
    input  logic     [NUM_WR_LINE_PORTS-1:0] unit_wr_line_valid,
    output logic     [NUM_WR_LINE_PORTS-1:0] wr_unit_line_ready,
    input  wr_line_t [NUM_WR_LINE_PORTS-1:0] unit_wr_line,

    // Jobs
    input  logic                     seq_wr_job_valid,
    input  job_tag_t                 seq_wr_job_tag,
    input  buffer_t     [       3:0] seq_wr_job_buffers,
    input  logic                     seq_wr_settle_valid,
    input  job_tag_t                 seq_wr_settle_job,
    output logic                     wr_seq_settled_valid,
    output wr_settled_t              wr_seq_settled,
    input  logic                     seq_wr_abort_valid,
    input  job_tag_t                 seq_wr_abort_job,

    // Acknowledgements and busy flags
    output logic                        wr_fe_ack_valid,
    output wr_ack_t                     wr_fe_ack,
    output logic                        wr_irq_ack_valid,
    output wr_ack_t                     wr_irq_ack,
    output logic       [   NUM_RINGS-1:0] wr_fe_ring_busy,
    output logic       [NUM_JOB_TAGS-1:0] wr_fe_job_busy,
    output ras_event_t                    wr_ras_event
);

  localparam axi_id_t STATUS_ID = axi_id_t'(NUM_JOB_TAGS);
  localparam axi_id_t MSI_ID = axi_id_t'(NUM_JOB_TAGS + 1);
  localparam int unsigned PENDING_W = 10;
  localparam int unsigned RING_COUNT_W = 4;
  localparam int unsigned W_OUT_DEPTH = 4;
  localparam int unsigned W_OUT_COUNT_W = $clog2(W_OUT_DEPTH + 1);
  localparam int unsigned HALF_W = 24;
  localparam int unsigned NUM_PARITY = 11;

  typedef struct packed {
    line_t data;
    strb_t strobe;
  } w_line_t;

  typedef struct packed {
    line_t data;
    strb_t strobe;
    logic  last;
  } w_beat_t;

  // ==========================================================================
  // RESET RELEASE AND JOB REGISTRATION
  // ==========================================================================
  logic                             alive_q;
  logic                             register_s1_q;
  logic                             register_s2_q;
  job_tag_t                         register_tag_q;
  buffer_t   [NUM_JOB_BUFFERS-1:0]  register_buffers_q;
  logic      [NUM_JOB_BUFFERS-1:0][HALF_W:0] register_sum_low_q;
  addr_t     [NUM_JOB_TAGS-1:0][NUM_JOB_BUFFERS-1:0] job_buffer_base_q;
  end_addr_t [NUM_JOB_TAGS-1:0][NUM_JOB_BUFFERS-1:0] job_buffer_end_q;
  logic                             port_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // New writes wait while a job's buffer ends are computed
  assign port_open = alive_q && !register_s1_q && !register_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      register_s1_q <= 1'b0;
      register_s2_q <= 1'b0;
    end else begin
      register_s1_q <= seq_wr_job_valid;
      register_s2_q <= register_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_wr_job_valid) begin
      register_tag_q     <= seq_wr_job_tag;
      register_buffers_q <= seq_wr_job_buffers;
    end
    if (register_s1_q) begin
      for (int buffer = 0; buffer < NUM_JOB_BUFFERS; buffer++) begin
        register_sum_low_q[buffer] <= {1'b0, register_buffers_q[buffer].address[HALF_W-1:0]} +
            {1'b0, register_buffers_q[buffer].capacity[HALF_W-1:0]};
      end
    end
  end

  // A buffer above the address space, or of capacity 0, admits nothing, and an
  // end past the address space saturates at 2^48.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_buffer_base_q <= '0;
      job_buffer_end_q  <= '0;
    end else if (register_s2_q) begin
      for (int buffer = 0; buffer < NUM_JOB_BUFFERS; buffer++) begin
        logic [HALF_W:0] sum_high;
        sum_high = {1'b0, register_buffers_q[buffer].address[AXI_ADDR_W-1:HALF_W]} +
            {1'b0, register_buffers_q[buffer].capacity[AXI_ADDR_W-1:HALF_W]} +
            (HALF_W + 1)'(register_sum_low_q[buffer][HALF_W]);
        job_buffer_base_q[register_tag_q][buffer] <=
            register_buffers_q[buffer].address[AXI_ADDR_W-1:0];
        if (register_buffers_q[buffer].address[63:AXI_ADDR_W] != '0) begin
          job_buffer_base_q[register_tag_q][buffer] <= '0;
          job_buffer_end_q[register_tag_q][buffer]  <= '0;
        end else if (sum_high[HALF_W] ||
                     register_buffers_q[buffer].capacity[63:AXI_ADDR_W] != '0) begin
          job_buffer_end_q[register_tag_q][buffer] <= END_W'(1) << AXI_ADDR_W;
        end else begin
          job_buffer_end_q[register_tag_q][buffer] <=
              {1'b0, sum_high[HALF_W-1:0], register_sum_low_q[buffer][HALF_W-1:0]};
        end
      end
    end
  end

  // ==========================================================================
  // STREAM PACKERS
  // ==========================================================================
  logic      [NUM_WR_STREAMS-1:0] burst_valid;
  logic      [NUM_WR_STREAMS-1:0] burst_ready;
  wr_burst_t [NUM_WR_STREAMS-1:0] burst;
  logic      [NUM_WR_STREAMS-1:0] burst_push;
  job_tag_t  [NUM_WR_STREAMS-1:0] burst_push_job;
  logic      [NUM_WR_STREAMS-1:0] stream_read_enable;
  logic      [NUM_WR_STREAMS-1:0] stream_read_valid;
  line_t     [NUM_WR_STREAMS-1:0] stream_read_data;
  logic      [NUM_WR_STREAMS-1:0] stream_skip_valid;
  logic      [BURST_LEN_W:0]      stream_skip_lines;
  logic      [NUM_WR_STREAMS-1:0] stream_overflow_valid;
  job_tag_t  [NUM_WR_STREAMS-1:0] stream_overflow_job;
  addr_t     [NUM_WR_STREAMS-1:0] stream_overflow_address;
  logic      [NUM_WR_STREAMS-1:0] stream_active;
  job_tag_t  [NUM_WR_STREAMS-1:0] stream_job;
  logic      [NUM_WR_STREAMS-1:0] stream_parity_error;

  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream
    rh_write_packer #(
        .BUFFER_LINES (STREAM_BUFFER_LINES)
    ) u_packer (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_open        (port_open),
        .job_buffer_base  (job_buffer_base_q),
        .job_buffer_end   (job_buffer_end_q),
        .open_valid       (seq_wr_open_valid[stream]),
        .open_ready       (wr_seq_open_ready[stream]),
        .open_request     (seq_wr_open[stream]),
        .bytes_valid      (unit_wr_valid[stream]),
        .bytes_ready      (wr_unit_ready[stream]),
        .bytes_beat       (unit_wr_bytes[stream]),
        .abort_valid      (seq_wr_abort_valid),
        .abort_job        (seq_wr_abort_job),
        .burst_valid      (burst_valid[stream]),
        .burst_ready      (burst_ready[stream]),
        .burst            (burst[stream]),
        .burst_push       (burst_push[stream]),
        .burst_push_job   (burst_push_job[stream]),
        .read_enable      (stream_read_enable[stream]),
        .read_valid       (stream_read_valid[stream]),
        .read_data        (stream_read_data[stream]),
        .skip_valid       (stream_skip_valid[stream]),
        .skip_lines       (stream_skip_lines),
        .overflow_valid   (stream_overflow_valid[stream]),
        .overflow_job     (stream_overflow_job[stream]),
        .overflow_address (stream_overflow_address[stream]),
        .stream_active    (stream_active[stream]),
        .stream_job       (stream_job[stream]),
        .parity_error     (stream_parity_error[stream])
    );
  end

  // ==========================================================================
  // LINE PORTS
  // ==========================================================================
  logic                    data_line_valid;
  logic                    data_line_ready;
  line_entry_t             data_line_entry;
  logic                    data_line_push;
  job_tag_t                data_line_push_job;
  logic                    data_line_refused;
  job_tag_t                data_line_refused_job;
  addr_t                   data_line_refused_address;
  logic [NUM_JOB_TAGS-1:0] data_line_check_busy;
  logic                    data_line_parity_error;

  rh_write_line_check u_line_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_open       (port_open),
      .job_buffer_base (job_buffer_base_q),
      .job_buffer_end  (job_buffer_end_q),
      .line_valid      (unit_wr_line_valid[WR_PORT_DATA]),
      .line_ready      (wr_unit_line_ready[WR_PORT_DATA]),
      .line_in         (unit_wr_line[WR_PORT_DATA]),
      .queue_valid     (data_line_valid),
      .queue_ready     (data_line_ready),
      .queue_entry     (data_line_entry),
      .queue_push      (data_line_push),
      .queue_push_job  (data_line_push_job),
      .refused_valid   (data_line_refused),
      .refused_job     (data_line_refused_job),
      .refused_address (data_line_refused_address),
      .check_busy      (data_line_check_busy),
      .parity_error    (data_line_parity_error)
  );

  // Status and MSI lines have queues of their own, so a stalled data path
  // never holds them back.
  logic     status_push_ready;
  logic     status_valid;
  logic     status_ready;
  wr_line_t status_line;
  logic     status_parity_error;
  logic     msi_push_ready;
  logic     msi_valid;
  logic     msi_ready;
  wr_line_t msi_line;
  logic     msi_parity_error;
  logic     status_accept;
  logic     msi_accept;
  logic [1:0] status_count;
  logic [1:0] msi_count;

  assign wr_unit_line_ready[WR_PORT_STATUS] = alive_q && status_push_ready;
  assign wr_unit_line_ready[WR_PORT_MSI]    = alive_q && msi_push_ready;
  assign status_accept = unit_wr_line_valid[WR_PORT_STATUS] && wr_unit_line_ready[WR_PORT_STATUS];
  assign msi_accept    = unit_wr_line_valid[WR_PORT_MSI] && wr_unit_line_ready[WR_PORT_MSI];

  rh_fifo #(
      .WIDTH ($bits(wr_line_t)),
      .DEPTH (2)
  ) u_status_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (status_accept),
      .push_ready   (status_push_ready),
      .push_data    (unit_wr_line[WR_PORT_STATUS]),
      .pop_valid    (status_valid),
      .pop_ready    (status_ready),
      .pop_data     (status_line),
      .count        (status_count),
      .parity_error (status_parity_error)
  );

  rh_fifo #(
      .WIDTH ($bits(wr_line_t)),
      .DEPTH (2)
  ) u_msi_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (msi_accept),
      .push_ready   (msi_push_ready),
      .push_data    (unit_wr_line[WR_PORT_MSI]),
      .pop_valid    (msi_valid),
      .pop_ready    (msi_ready),
      .pop_data     (msi_line),
      .count        (msi_count),
      .parity_error (msi_parity_error)
  );

  // ==========================================================================
  // WRITE ADDRESS ISSUE
  // ==========================================================================
  typedef enum logic [2:0] {
    GRANT_NONE    = 3'd0,
    GRANT_STATUS  = 3'd1,
    GRANT_MSI     = 3'd2,
    GRANT_LINE    = 3'd3,
    GRANT_STREAM0 = 3'd4,
    GRANT_STREAM1 = 3'd5
  } grant_e;

  logic [NUM_JOB_TAGS-1:0] job_aborted;
  logic                    aw_slot_free;
  logic                    w_burst_push_ready;
  logic                    w_line_push_ready;
  logic [NUM_JOB_TAGS-1:0] track_ready;
  logic                    status_track_ready;
  logic                    msi_track_ready;
  logic [             2:0] data_request;  // line port, stream 0, stream 1
  logic [             2:0] data_priority_q;  // one-hot
  logic [             2:0] data_upper;
  logic [             2:0] data_pick;
  logic [             2:0] data_grant;
  grant_e                  grant;
  logic                    grant_discard;
  job_tag_t                grant_job;

  assign aw_slot_free = !m_axi_awvalid || m_axi_awready;

  // A head whose job was aborted is dropped instead of issued
  always_comb begin
    data_request = '0;
    if (data_line_valid) begin
      data_request[0] = job_aborted[data_line_entry.line.job] ||
          (aw_slot_free && w_burst_push_ready && w_line_push_ready &&
           track_ready[data_line_entry.line.job]);
    end
    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      if (burst_valid[stream]) begin
        data_request[1+stream] = w_burst_push_ready && (job_aborted[burst[stream].job] ||
            (aw_slot_free && track_ready[burst[stream].job]));
      end
    end
  end

  assign data_upper = data_request & ~(data_priority_q - 1'b1);
  assign data_pick  = (data_upper != '0) ? data_upper : data_request;
  assign data_grant = data_pick & (~data_pick + 1'b1);

  always_comb begin
    grant         = GRANT_NONE;
    grant_discard = 1'b0;
    grant_job     = '0;
    if (status_valid && aw_slot_free && w_burst_push_ready && w_line_push_ready &&
        status_track_ready) begin
      grant = GRANT_STATUS;
    end else if (msi_valid && aw_slot_free && w_burst_push_ready && w_line_push_ready &&
                 msi_track_ready) begin
      grant = GRANT_MSI;
    end else if (data_grant[0]) begin
      grant         = GRANT_LINE;
      grant_job     = data_line_entry.line.job;
      grant_discard = job_aborted[grant_job];
    end else if (data_grant[1]) begin
      grant         = GRANT_STREAM0;
      grant_job     = burst[0].job;
      grant_discard = job_aborted[grant_job];
    end else if (data_grant[2]) begin
      grant         = GRANT_STREAM1;
      grant_job     = burst[1].job;
      grant_discard = job_aborted[grant_job];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_priority_q <= 3'b001;
    end else if (data_grant != '0 && (grant == GRANT_LINE || grant == GRANT_STREAM0 ||
                                       grant == GRANT_STREAM1)) begin
      data_priority_q <= {data_grant[1:0], data_grant[2]};
    end
  end

  assign status_ready   = grant == GRANT_STATUS;
  assign msi_ready      = grant == GRANT_MSI;
  assign data_line_ready = grant == GRANT_LINE;
  assign burst_ready[0] = grant == GRANT_STREAM0;
  assign burst_ready[1] = grant == GRANT_STREAM1;

  // Issue bookkeeping
  logic     aw_load;
  axi_id_t  aw_id;
  addr_t    aw_address;
  logic [BURST_LEN_W-1:0] aw_len;
  logic     w_burst_push;
  w_burst_t w_burst_push_data;
  logic     w_line_push;
  w_line_t  w_line_push_data;
  logic     [NUM_JOB_TAGS-1:0] track_push;
  logic     status_track_push;
  logic     msi_track_push;
  line_addr_t track_line;
  ring_t    track_ring;
  logic     [NUM_JOB_TAGS-1:0] discard_job;
  logic     bytes_add_valid;
  logic [BURST_BYTES_W-1:0] bytes_add;
  wr_line_t issue_line;
  wr_burst_t issue_burst;

  assign issue_line  = (grant == GRANT_STATUS) ? status_line : msi_line;
  assign issue_burst = (grant == GRANT_STREAM0) ? burst[0] : burst[1];

  always_comb begin
    aw_load           = 1'b0;
    aw_id             = '0;
    aw_address        = '0;
    aw_len            = '0;
    w_burst_push      = 1'b0;
    w_burst_push_data = '0;
    w_line_push       = 1'b0;
    w_line_push_data  = '0;
    track_push        = '0;
    status_track_push = 1'b0;
    msi_track_push    = 1'b0;
    track_line        = '0;
    track_ring        = '0;
    discard_job       = '0;
    bytes_add_valid   = 1'b0;
    bytes_add         = '0;

    case (grant)
      GRANT_STATUS, GRANT_MSI: begin
        aw_load                  = 1'b1;
        aw_id                    = (grant == GRANT_STATUS) ? STATUS_ID : MSI_ID;
        aw_address               = issue_line.address;
        w_burst_push             = 1'b1;
        w_burst_push_data.source = W_SOURCE_LINE;
        w_line_push              = 1'b1;
        w_line_push_data.data    = issue_line.data;
        w_line_push_data.strobe  = issue_line.strobe;
        status_track_push        = grant == GRANT_STATUS;
        msi_track_push           = grant == GRANT_MSI;
        track_ring               = issue_line.ring;
      end
      GRANT_LINE: begin
        if (grant_discard) begin
          discard_job[grant_job] = 1'b1;
        end else begin
          aw_load                  = 1'b1;
          aw_id                    = axi_id_t'(grant_job);
          aw_address               = data_line_entry.line.address;
          w_burst_push             = 1'b1;
          w_burst_push_data.source = W_SOURCE_LINE;
          w_line_push              = 1'b1;
          w_line_push_data.data    = data_line_entry.line.data;
          w_line_push_data.strobe  = data_line_entry.line.strobe;
          track_push[grant_job]    = 1'b1;
          track_line               = data_line_entry.line.address[AXI_ADDR_W-1:LINE_OFFSET_W];
          bytes_add_valid          = 1'b1;
          bytes_add                = BURST_BYTES_W'(data_line_entry.bytes);
        end
      end
      GRANT_STREAM0, GRANT_STREAM1: begin
        w_burst_push                  = 1'b1;
        w_burst_push_data.source      = (grant == GRANT_STREAM0) ? W_SOURCE_STREAM0 :
            W_SOURCE_STREAM1;
        w_burst_push_data.len         = issue_burst.len;
        w_burst_push_data.last_strobe = issue_burst.last_strobe;
        if (grant_discard) begin
          w_burst_push_data.skip = 1'b1;
          discard_job[grant_job] = 1'b1;
        end else begin
          aw_load                = 1'b1;
          aw_id                  = axi_id_t'(grant_job);
          aw_address             = {issue_burst.line, {LINE_OFFSET_W{1'b0}}};
          aw_len                 = issue_burst.len;
          track_push[grant_job]  = 1'b1;
          track_line             = issue_burst.line;
          bytes_add_valid        = 1'b1;
          bytes_add              = issue_burst.bytes;
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
    end else if (aw_slot_free) begin
      m_axi_awvalid <= aw_load;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_axi_awid   <= aw_id;
      m_axi_awaddr <= aw_address;
      m_axi_awlen  <= AXI_LEN_W'(aw_len);
    end
  end

  assign m_axi_awsize  = 3'd6;
  assign m_axi_awburst = 2'b01;

  // ==========================================================================
  // WRITE DATA
  // ==========================================================================
  logic     w_burst_valid;
  logic     w_burst_pop;
  w_burst_t w_burst_head;
  logic     w_burst_parity_error;
  logic     w_line_valid;
  logic     w_line_pop;
  w_line_t  w_line_head;
  logic     w_line_parity_error;
  logic [$clog2(9)-1:0] w_burst_count;
  logic [$clog2(5)-1:0] w_line_count;

  rh_fifo #(
      .WIDTH ($bits(w_burst_t)),
      .DEPTH (8)
  ) u_w_burst_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (w_burst_push),
      .push_ready   (w_burst_push_ready),
      .push_data    (w_burst_push_data),
      .pop_valid    (w_burst_valid),
      .pop_ready    (w_burst_pop),
      .pop_data     (w_burst_head),
      .count        (w_burst_count),
      .parity_error (w_burst_parity_error)
  );

  rh_fifo #(
      .WIDTH ($bits(w_line_t)),
      .DEPTH (4)
  ) u_w_line_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (w_line_push),
      .push_ready   (w_line_push_ready),
      .push_data    (w_line_push_data),
      .pop_valid    (w_line_valid),
      .pop_ready    (w_line_pop),
      .pop_data     (w_line_head),
      .count        (w_line_count),
      .parity_error (w_line_parity_error)
  );

  // Burst walker: one read of a stream line, or one queued line, per cycle
  logic                   walk_active_q;
  w_source_e              walk_source_q;
  logic [BURST_LEN_W-1:0] walk_left_q;
  strb_t                  walk_last_strobe_q;
  logic [            1:0] meta_valid_q;
  logic [            1:0] meta_last_q;
  strb_t [           1:0] meta_strobe_q;
  logic [W_OUT_COUNT_W-1:0] w_out_count;
  logic                   w_out_push_ready;
  logic                   w_out_credit;
  logic                   walk_stream_beat;
  logic                   walk_line_beat;
  logic                   walk_finish;
  logic                   walk_load;
  logic                   w_out_push;
  w_beat_t                w_out_push_data;
  w_beat_t                w_out_head;
  logic                   w_out_parity_error;

  assign w_out_credit = (W_OUT_COUNT_W + 1)'(w_out_count) + (W_OUT_COUNT_W + 1)'(meta_valid_q[0]) +
      (W_OUT_COUNT_W + 1)'(meta_valid_q[1]) < (W_OUT_COUNT_W + 1)'(W_OUT_DEPTH);

  assign walk_stream_beat = walk_active_q && walk_source_q != W_SOURCE_LINE && w_out_credit;
  assign walk_line_beat = walk_active_q && walk_source_q == W_SOURCE_LINE && w_out_credit &&
      meta_valid_q == '0 && w_line_valid;
  assign walk_finish = walk_line_beat || (walk_stream_beat && walk_left_q == '0);
  assign walk_load = w_burst_valid && (!walk_active_q || walk_finish);
  assign w_burst_pop = walk_load;
  assign w_line_pop = walk_line_beat;

  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream_read
    assign stream_read_enable[stream] = walk_stream_beat &&
        walk_source_q == w_source_e'(stream);
    assign stream_skip_valid[stream] = walk_load && w_burst_head.skip &&
        w_burst_head.source == w_source_e'(stream);
  end

  assign stream_skip_lines = {1'b0, w_burst_head.len} + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
    end else if (walk_load) begin
      walk_active_q <= !w_burst_head.skip;
    end else if (walk_finish) begin
      walk_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_load) begin
      walk_source_q      <= w_burst_head.source;
      walk_left_q        <= w_burst_head.len;
      walk_last_strobe_q <= w_burst_head.last_strobe;
    end else if (walk_stream_beat) begin
      walk_left_q <= walk_left_q - 1'b1;
    end
  end

  // Beat attributes follow the two-cycle line buffer read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[0], walk_stream_beat};
    end
  end

  always_ff @(posedge clk) begin
    meta_last_q[1]   <= meta_last_q[0];
    meta_strobe_q[1] <= meta_strobe_q[0];
    if (walk_stream_beat) begin
      meta_last_q[0]   <= walk_left_q == '0;
      meta_strobe_q[0] <= (walk_left_q == '0) ? walk_last_strobe_q : '1;
    end
  end

  always_comb begin
    w_out_push      = 1'b0;
    w_out_push_data = '0;
    if (meta_valid_q[1]) begin
      w_out_push             = 1'b1;
      w_out_push_data.data   = stream_read_valid[1] ? stream_read_data[1] : stream_read_data[0];
      w_out_push_data.strobe = meta_strobe_q[1];
      w_out_push_data.last   = meta_last_q[1];
    end else if (walk_line_beat) begin
      w_out_push             = 1'b1;
      w_out_push_data.data   = w_line_head.data;
      w_out_push_data.strobe = w_line_head.strobe;
      w_out_push_data.last   = 1'b1;
    end
  end

  rh_fifo #(
      .WIDTH ($bits(w_beat_t)),
      .DEPTH (W_OUT_DEPTH)
  ) u_w_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (w_out_push),
      .push_ready   (w_out_push_ready),
      .push_data    (w_out_push_data),
      .pop_valid    (m_axi_wvalid),
      .pop_ready    (m_axi_wready),
      .pop_data     (w_out_head),
      .count        (w_out_count),
      .parity_error (w_out_parity_error)
  );

  assign m_axi_wdata = w_out_head.data;
  assign m_axi_wstrb = w_out_head.strobe;
  assign m_axi_wlast = w_out_head.last;

  // ==========================================================================
  // WRITE RESPONSES
  // ==========================================================================
  logic                                   b_valid_q;
  axi_id_t                                b_id_q;
  logic                                   b_error_q;
  logic       [NUM_JOB_TAGS-1:0]          track_valid;
  line_addr_t [NUM_JOB_TAGS-1:0]          track_head;
  logic       [NUM_JOB_TAGS-1:0]          track_pop;
  logic       [NUM_JOB_TAGS-1:0][$clog2(TRACK_DEPTH + 1)-1:0] track_count_all;
  logic       [NUM_JOB_TAGS-1:0]          track_parity_error;
  logic                                   status_track_valid;
  ring_t                                  status_track_head;
  logic                                   status_track_parity_error;
  logic                                   msi_track_valid;
  ring_t                                  msi_track_head;
  logic                                   msi_track_parity_error;
  logic                                   status_b;
  logic                                   msi_b;

  assign m_axi_bready = alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_error_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
      b_id_q    <= m_axi_bid;
      b_error_q <= m_axi_bresp[1];
    end
  end

  for (genvar job = 0; job < NUM_JOB_TAGS; job++) begin : g_track

    assign track_pop[job] = b_valid_q && b_id_q == axi_id_t'(job);

    rh_fifo #(
        .WIDTH (LINE_ADDR_W),
        .DEPTH (TRACK_DEPTH)
    ) u_track (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_valid   (track_push[job]),
        .push_ready   (track_ready[job]),
        .push_data    (track_line),
        .pop_valid    (track_valid[job]),
        .pop_ready    (track_pop[job]),
        .pop_data     (track_head[job]),
        .count        (track_count_all[job]),
        .parity_error (track_parity_error[job])
    );
  end

  assign status_b = b_valid_q && b_id_q == STATUS_ID;
  assign msi_b    = b_valid_q && b_id_q == MSI_ID;

  logic [$clog2(RING_TRACK_DEPTH + 1)-1:0] status_track_count;
  logic [$clog2(RING_TRACK_DEPTH + 1)-1:0] msi_track_count;

  rh_fifo #(
      .WIDTH (RING_W),
      .DEPTH (RING_TRACK_DEPTH)
  ) u_status_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (status_track_push),
      .push_ready   (status_track_ready),
      .push_data    (track_ring),
      .pop_valid    (status_track_valid),
      .pop_ready    (status_b),
      .pop_data     (status_track_head),
      .count        (status_track_count),
      .parity_error (status_track_parity_error)
  );

  rh_fifo #(
      .WIDTH (RING_W),
      .DEPTH (RING_TRACK_DEPTH)
  ) u_msi_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (msi_track_push),
      .push_ready   (msi_track_ready),
      .push_data    (track_ring),
      .pop_valid    (msi_track_valid),
      .pop_ready    (msi_b),
      .pop_data     (msi_track_head),
      .count        (msi_track_count),
      .parity_error (msi_track_parity_error)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_fe_ack_valid  <= 1'b0;
      wr_fe_ack        <= '0;
      wr_irq_ack_valid <= 1'b0;
      wr_irq_ack       <= '0;
    end else begin
      wr_fe_ack_valid  <= status_b;
      wr_fe_ack.kind   <= WR_KIND_STATUS;
      wr_fe_ack.ring   <= status_track_head;
      wr_fe_ack.error  <= b_error_q;
      wr_irq_ack_valid <= msi_b;
      wr_irq_ack.kind  <= WR_KIND_MSI;
      wr_irq_ack.ring  <= msi_track_head;
      wr_irq_ack.error <= b_error_q;
    end
  end

  // Rings with a status or MSI write queued or outstanding
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring_busy
    logic [RING_COUNT_W-1:0] count_q;
    logic                    add_status;
    logic                    add_msi;
    logic                    remove;

    assign add_status = status_accept && unit_wr_line[WR_PORT_STATUS].ring == ring_t'(ring);
    assign add_msi    = msi_accept && unit_wr_line[WR_PORT_MSI].ring == ring_t'(ring);
    assign remove     = (status_b && status_track_head == ring_t'(ring)) ||
        (msi_b && msi_track_head == ring_t'(ring));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + RING_COUNT_W'(add_status) + RING_COUNT_W'(add_msi) -
            RING_COUNT_W'(remove);
      end
    end

    assign wr_fe_ring_busy[ring] = count_q != '0;
  end

  // ==========================================================================
  // PER-JOB ACCOUNTING AND SETTLE
  // ==========================================================================
  logic [NUM_JOB_TAGS-1:0] job_busy;
  logic [NUM_JOB_TAGS-1:0] settle_requested;
  logic [NUM_JOB_TAGS-1:0] settle_pick;
  logic [NUM_JOB_TAGS-1:0] registering;
  wr_settled_t [NUM_JOB_TAGS-1:0] job_report;

  always_comb begin
    registering = '0;
    if (register_s1_q || register_s2_q) begin
      registering[register_tag_q] = 1'b1;
    end
  end

  for (genvar job = 0; job < NUM_JOB_TAGS; job++) begin : g_job
    logic [PENDING_W-1:0] pending_q;
    logic [PENDING_W-1:0] pending_add;
    logic                 pending_remove;
    logic                 overflow_q;
    logic                 bad_response_q;
    logic                 error_seen_q;
    addr_t                error_address_q;
    logic [31:0]          bytes_low_q;
    logic [31:0]          bytes_high_q;
    logic                 bytes_carry_q;
    logic                 settle_q;
    logic                 aborted_job_q;
    logic                 job_register;
    logic                 overflow_event;
    addr_t                overflow_event_address;
    logic                 bad_event;
    logic                 stream_busy;
    logic [32:0]          bytes_sum;

    assign job_register = register_s2_q && register_tag_q == job_tag_t'(job);

    // Writes enter the count when queued and leave it at their B or when dropped
    always_comb begin
      pending_add = '0;
      for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
        pending_add = pending_add + PENDING_W'(burst_push[stream] &&
                                               burst_push_job[stream] == job_tag_t'(job));
      end
      pending_add    = pending_add + PENDING_W'(data_line_push &&
                                                data_line_push_job == job_tag_t'(job));
      pending_remove = track_pop[job] || discard_job[job];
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

    assign bad_event = track_pop[job] && b_error_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overflow_q      <= 1'b0;
        bad_response_q  <= 1'b0;
        error_seen_q    <= 1'b0;
        error_address_q <= '0;
      end else if (job_register) begin
        overflow_q      <= 1'b0;
        bad_response_q  <= 1'b0;
        error_seen_q    <= 1'b0;
        error_address_q <= '0;
      end else begin
        if (overflow_event) begin
          overflow_q <= 1'b1;
        end
        if (bad_event) begin
          bad_response_q <= 1'b1;
        end
        if (!error_seen_q && bad_event) begin
          error_seen_q    <= 1'b1;
          error_address_q <= {track_head[job], {LINE_OFFSET_W{1'b0}}};
        end else if (!error_seen_q && overflow_event) begin
          error_seen_q    <= 1'b1;
          error_address_q <= overflow_event_address;
        end
      end
    end

    // The byte count carries into its upper word one cycle late, which no
    // reader can see because a settle waits for at least one B.
    assign bytes_sum = {1'b0, bytes_low_q} +
        ((bytes_add_valid && grant_job == job_tag_t'(job)) ? 33'(bytes_add) : '0);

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

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aborted_job_q <= 1'b0;
      end else if (job_register) begin
        aborted_job_q <= 1'b0;
      end else if (seq_wr_abort_valid && seq_wr_abort_job == job_tag_t'(job)) begin
        aborted_job_q <= 1'b1;
      end
    end

    assign job_aborted[job] = aborted_job_q;

    // An abort also asks for a settle, once the job's issued writes are done
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        settle_q <= 1'b0;
      end else if ((seq_wr_settle_valid && seq_wr_settle_job == job_tag_t'(job)) ||
                   (seq_wr_abort_valid && seq_wr_abort_job == job_tag_t'(job))) begin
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

    assign job_busy[job] = pending_q != '0 || stream_busy || data_line_check_busy[job] ||
        registering[job] || bytes_carry_q;
    assign settle_requested[job] = settle_q;

    assign job_report[job].job           = job_tag_t'(job);
    assign job_report[job].error         = bad_response_q || overflow_q;
    assign job_report[job].overflow      = overflow_q;
    assign job_report[job].error_address = error_address_q;
    assign job_report[job].bytes_written = {bytes_high_q, bytes_low_q};
  end

  assign wr_fe_job_busy = job_busy;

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

  // ==========================================================================
  // RAS
  // ==========================================================================
  logic [NUM_PARITY-1:0] parity_error;

  assign parity_error = {
    stream_parity_error,
    data_line_parity_error,
    status_parity_error,
    msi_parity_error,
    w_burst_parity_error,
    w_line_parity_error,
    w_out_parity_error,
    track_parity_error[0] | track_parity_error[1] | track_parity_error[2] | track_parity_error[3],
    status_track_parity_error,
    msi_track_parity_error
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ras_event <= '0;
    end else begin
      wr_ras_event.valid   <= parity_error != '0;
      wr_ras_event.kind    <= RAS_PARITY;
      wr_ras_event.unit    <= UNIT_WRITE;
      wr_ras_event.memory  <= MEM_FIFO;
      wr_ras_event.address <= '0;
      for (int index = NUM_PARITY - 1; index >= 0; index--) begin
        if (parity_error[index]) begin
          wr_ras_event.address <= 24'(index);
        end
      end
    end
  end

  // Levels and fields that only the checker looks at. EXOKAY is not expected
  // on this port, so only the upper response bit is decoded.
  logic unused_levels;
  assign unused_levels = ^{status_count, msi_count, w_burst_count, w_line_count,
                           w_out_push_ready, status_track_valid, msi_track_valid,
                           status_track_count, msi_track_count, track_valid, m_axi_bresp[0],
                           stream_read_valid[0], issue_line.kind, issue_line.job,
                           issue_burst.job, track_count_all};

endmodule

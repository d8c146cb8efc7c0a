// AXI write manager with stream packing, burst issue and per-job B tracking.
module rh_write_engine
  import rh_pkg::*;
  import rh_write_pkg::*;
#(
    parameter int unsigned STREAM_BUFFER_LINES = 64,
    parameter int unsigned TRACK_DEPTH = 64,  // outstanding data writes per job
    parameter int unsigned RING_TRACK_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic fe_wr_hold,  // soft reset: every job counts as aborted
    input logic fe_wr_soft_answered,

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
    input  logic      [NUM_WR_STREAMS-1:0] unit_wr_poison,  // the beat failed its parity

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
    output logic                     wr_seq_fault_valid,
    output job_tag_t                 wr_seq_fault_job,
    output addr_t                    wr_seq_fault_address,

    // Acknowledgements and busy flags
    output logic                        wr_fe_ack_valid,
    output wr_ack_t                     wr_fe_ack,
    output logic                        wr_fe_ack_poisoned,  // the status line was replaced
    output logic                        wr_irq_ack_valid,
    output wr_ack_t                     wr_irq_ack,
    output logic       [   NUM_RINGS-1:0] wr_fe_ring_busy,
    output logic       [NUM_JOB_TAGS-1:0] wr_fe_job_busy,
    output ras_event_t                    wr_ras_event,
    input  ras_scrub_t                    ras_wr_scrub,
    output ras_event_t [NUM_WR_STREAMS-1:0] wr_ras_scrub_event,
    input  ras_inject_t                   ras_wr_inject,  // status queue only
    output logic                          wr_ras_inject_taken
);

  localparam int unsigned HALF_W = 24;
  localparam int unsigned NUM_PARITY = 11;
  localparam int unsigned RING_QUEUE_DEPTH = 1;  // status and MSI lines are rare
  localparam int unsigned RING_QUEUE_COUNT_W = $clog2(RING_QUEUE_DEPTH + 1) + 1;
  localparam int unsigned WR_STREAM_W = (NUM_WR_STREAMS > 1) ? $clog2(NUM_WR_STREAMS) : 1;
  localparam int unsigned BUFFER_ADDR_W = $clog2(STREAM_BUFFER_LINES);

  // ==========================================================================
  // RESET RELEASE AND JOB REGISTRATION
  // ==========================================================================
  logic                             alive_q;
  logic                             register_s1_q;
  logic                             register_s2_q;
  job_tag_t                         register_tag_q;
  addr_t     [NUM_JOB_BUFFERS-1:0]  register_address_q;
  addr_t     [NUM_JOB_BUFFERS-1:0]  register_capacity_q;
  logic      [NUM_JOB_BUFFERS-1:0]  register_far_q;   // address above the address space
  logic      [NUM_JOB_BUFFERS-1:0]  register_huge_q;  // capacity past the address space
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
      register_tag_q <= seq_wr_job_tag;
      for (int buffer = 0; buffer < NUM_JOB_BUFFERS; buffer++) begin
        register_address_q[buffer]  <= seq_wr_job_buffers[buffer].address[AXI_ADDR_W-1:0];
        register_capacity_q[buffer] <= seq_wr_job_buffers[buffer].capacity[AXI_ADDR_W-1:0];
        register_far_q[buffer]      <= seq_wr_job_buffers[buffer].address[63:AXI_ADDR_W] != '0;
        register_huge_q[buffer]     <= seq_wr_job_buffers[buffer].capacity[63:AXI_ADDR_W] != '0;
      end
    end
    if (register_s1_q) begin
      for (int buffer = 0; buffer < NUM_JOB_BUFFERS; buffer++) begin
        register_sum_low_q[buffer] <= {1'b0, register_address_q[buffer][HALF_W-1:0]} +
            {1'b0, register_capacity_q[buffer][HALF_W-1:0]};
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
        sum_high = {1'b0, register_address_q[buffer][AXI_ADDR_W-1:HALF_W]} +
            {1'b0, register_capacity_q[buffer][AXI_ADDR_W-1:HALF_W]} +
            (HALF_W + 1)'(register_sum_low_q[buffer][HALF_W]);
        job_buffer_base_q[register_tag_q][buffer] <= register_address_q[buffer];
        if (register_far_q[buffer]) begin
          job_buffer_base_q[register_tag_q][buffer] <= '0;
          job_buffer_end_q[register_tag_q][buffer]  <= '0;
        end else if (sum_high[HALF_W] || register_huge_q[buffer]) begin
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
  logic      [NUM_WR_STREAMS-1:0] stream_job_lost;
  logic      [NUM_WR_STREAMS-1:0] stream_buffer_error;
  logic      [NUM_WR_STREAMS-1:0] stream_buffer_corrected;
  logic      [  NUM_JOB_TAGS-1:0] job_aborted;

  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream
    ras_event_t stream_scrub_event;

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
        .bytes_poison     (unit_wr_poison[stream]),
        .abort_valid      (seq_wr_abort_valid),
        .abort_job        (seq_wr_abort_job),
        .job_aborted      (job_aborted),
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
        .burst_parity_error   (stream_parity_error[stream]),
        .burst_job_lost       (stream_job_lost[stream]),
        .buffer_uncorrectable (stream_buffer_error[stream]),
        .buffer_correctable   (stream_buffer_corrected[stream]),
        .scrub            (ras_wr_scrub),
        .scrub_event      (stream_scrub_event)
    );

    // Log the stream above the buffer line
    always_comb begin
      wr_ras_scrub_event[stream] = stream_scrub_event;
      wr_ras_scrub_event[stream].address = 24'({WR_STREAM_W'(stream),
                                               stream_scrub_event.address[BUFFER_ADDR_W-1:0]});
    end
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
  logic                    data_line_job_lost;

  rh_write_line_check u_line_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_open       (port_open),
      .job_buffer_base (job_buffer_base_q),
      .job_buffer_end  (job_buffer_end_q),
      .line_valid      (unit_wr_line_valid[WR_PORT_DATA]),
      .line_ready      (wr_unit_line_ready[WR_PORT_DATA]),
      .line_in         (unit_wr_line[WR_PORT_DATA]),
      .abort_valid     (seq_wr_abort_valid),
      .abort_job       (seq_wr_abort_job),
      .job_aborted     (job_aborted),
      .queue_valid     (data_line_valid),
      .queue_ready     (data_line_ready),
      .queue_entry     (data_line_entry),
      .queue_push      (data_line_push),
      .queue_push_job  (data_line_push_job),
      .refused_valid   (data_line_refused),
      .refused_job     (data_line_refused_job),
      .refused_address (data_line_refused_address),
      .check_busy      (data_line_check_busy),
      .parity_error    (data_line_parity_error),
      .queue_job_lost  (data_line_job_lost)
  );

  // Status and MSI lines have queues of their own, so a stalled data path
  // never holds them back.
  logic       status_push_ready;
  logic       status_valid;
  logic       status_ready;
  wr_line_t   status_line;
  logic       status_poisoned;
  logic       status_lost;
  logic       status_parity_error;
  logic       msi_push_ready;
  logic       msi_valid;
  logic       msi_ready;
  wr_line_t   msi_line;
  logic       msi_poisoned;
  logic       msi_lost;
  logic       msi_parity_error;
  logic       msi_inject_taken;
  logic       status_drop_valid;
  logic       status_drop_ready;
  ring_t      status_drop_ring;
  logic       msi_drop_valid;
  logic       msi_drop_ready;
  ring_t      msi_drop_ring;
  logic       status_accept;
  logic       msi_accept;
  logic [RING_QUEUE_COUNT_W-1:0] status_count;
  logic [RING_QUEUE_COUNT_W-1:0] msi_count;

  assign wr_unit_line_ready[WR_PORT_STATUS] = alive_q && status_push_ready;
  assign wr_unit_line_ready[WR_PORT_MSI]    = alive_q && msi_push_ready;
  assign status_accept = unit_wr_line_valid[WR_PORT_STATUS] && wr_unit_line_ready[WR_PORT_STATUS];
  assign msi_accept    = unit_wr_line_valid[WR_PORT_MSI] && wr_unit_line_ready[WR_PORT_MSI];

  rh_write_ring_queue #(
      .STATUS(1'b1),
      .DEPTH (RING_QUEUE_DEPTH)
  ) u_status_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (fe_wr_hold),
      .push_valid   (status_accept),
      .push_ready   (status_push_ready),
      .push_line    (unit_wr_line[WR_PORT_STATUS]),
      .inject       (ras_wr_inject),
      .inject_taken (wr_ras_inject_taken),
      .pop_valid    (status_valid),
      .pop_ready    (status_ready),
      .pop_line     (status_line),
      .pop_poisoned (status_poisoned),
      .pop_lost     (status_lost),
      .drop_valid   (status_drop_valid),
      .drop_ready   (status_drop_ready),
      .drop_ring    (status_drop_ring),
      .count        (status_count),
      .parity_error (status_parity_error)
  );

  rh_write_ring_queue #(
      .STATUS(1'b0),
      .DEPTH (RING_QUEUE_DEPTH)
  ) u_msi_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (fe_wr_hold),
      .push_valid   (msi_accept),
      .push_ready   (msi_push_ready),
      .push_line    (unit_wr_line[WR_PORT_MSI]),
      .inject       ('0),
      .inject_taken (msi_inject_taken),
      .pop_valid    (msi_valid),
      .pop_ready    (msi_ready),
      .pop_line     (msi_line),
      .pop_poisoned (msi_poisoned),
      .pop_lost     (msi_lost),
      .drop_valid   (msi_drop_valid),
      .drop_ready   (msi_drop_ready),
      .drop_ring    (msi_drop_ring),
      .count        (msi_count),
      .parity_error (msi_parity_error)
  );

  // ==========================================================================
  // WRITE ADDRESS AND DATA ISSUE
  // ==========================================================================
  logic       [NUM_JOB_TAGS-1:0]  track_ready;
  logic                           status_track_ready;
  logic                           msi_track_ready;
  logic       [NUM_JOB_TAGS-1:0]  track_push;
  logic                           status_track_push;
  logic                           msi_track_push;
  line_addr_t                     track_line;
  ring_t                          track_ring;
  logic                           track_poisoned;
  logic       [NUM_JOB_TAGS-1:0]  discard_job;
  logic                           bytes_add_valid;
  logic       [BURST_BYTES_W-1:0] bytes_add;
  job_tag_t                       grant_job;
  logic                           w_burst_parity_error;
  logic                           w_line_parity_error;
  logic                           w_out_parity_error;
  logic       [W_EVENTS-1:0]      w_error_valid;
  logic       [W_EVENTS-1:0]      w_error_lost;
  w_owner_t   [W_EVENTS-1:0]      w_error_owner;
  logic                           corrected_valid;
  job_tag_t                       corrected_job;

  rh_write_issue u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .hold                 (fe_wr_hold),
      .status_valid         (status_valid),
      .status_ready         (status_ready),
      .status_line          (status_line),
      .msi_valid            (msi_valid),
      .msi_ready            (msi_ready),
      .msi_line             (msi_line),
      .status_poisoned      (status_poisoned),
      .msi_poisoned         (msi_poisoned),
      .data_line_valid      (data_line_valid),
      .data_line_ready      (data_line_ready),
      .data_line_entry      (data_line_entry),
      .burst_valid          (burst_valid),
      .burst_ready          (burst_ready),
      .burst                (burst),
      .burst_damaged        (stream_parity_error),
      .data_line_damaged    (data_line_parity_error),
      .job_aborted          (job_aborted),
      .track_ready          (track_ready),
      .status_track_ready   (status_track_ready),
      .msi_track_ready      (msi_track_ready),
      .track_push           (track_push),
      .status_track_push    (status_track_push),
      .msi_track_push       (msi_track_push),
      .track_line           (track_line),
      .track_ring           (track_ring),
      .track_poisoned       (track_poisoned),
      .discard_job          (discard_job),
      .bytes_add_valid      (bytes_add_valid),
      .bytes_add            (bytes_add),
      .grant_job            (grant_job),
      .stream_read_enable   (stream_read_enable),
      .stream_read_valid    (stream_read_valid),
      .stream_read_data     (stream_read_data),
      .stream_read_corrected     (stream_buffer_corrected),
      .stream_read_uncorrectable (stream_buffer_error),
      .stream_skip_valid    (stream_skip_valid),
      .stream_skip_lines    (stream_skip_lines),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .w_burst_parity_error (w_burst_parity_error),
      .w_line_parity_error  (w_line_parity_error),
      .w_out_parity_error   (w_out_parity_error),
      .w_error_valid        (w_error_valid),
      .w_error_lost         (w_error_lost),
      .w_error_owner        (w_error_owner),
      .corrected_valid      (corrected_valid),
      .corrected_job        (corrected_job)
  );

  // ==========================================================================
  // WRITE RESPONSES
  // ==========================================================================
  logic                          b_valid_q;
  axi_id_t                       b_id_q;
  logic       [NUM_JOB_TAGS-1:0] track_valid;
  logic       [NUM_JOB_TAGS-1:0] track_pop;
  logic                          answer_valid;
  job_tag_t                      answer_job;
  logic                          answer_error;
  line_addr_t                    answer_line;
  logic       [NUM_JOB_TAGS-1:0] answer_busy;
  logic       [NUM_JOB_TAGS-1:0] track_parity_error;
  logic                          status_track_valid;
  logic                          status_track_parity_error;
  logic                          msi_track_valid;
  logic                          msi_track_parity_error;
  logic                          ring_track_lost;
  logic       [   NUM_RINGS-1:0] status_damaged;
  logic       [   NUM_RINGS-1:0] msi_damaged;
  logic       [NUM_JOB_TAGS-1:0] corrected_job_q;

  rh_write_response #(
      .TRACK_DEPTH      (TRACK_DEPTH),
      .RING_TRACK_DEPTH (RING_TRACK_DEPTH)
  ) u_response (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .alive                     (alive_q),
      .hold                      (fe_wr_hold),
      .soft_answered             (fe_wr_soft_answered),
      .m_axi_bvalid              (m_axi_bvalid),
      .m_axi_bready              (m_axi_bready),
      .m_axi_bid                 (m_axi_bid),
      .m_axi_bresp               (m_axi_bresp),
      .b_valid                   (b_valid_q),
      .b_id                      (b_id_q),
      .track_push                (track_push),
      .track_ready               (track_ready),
      .track_line                (track_line),
      .track_valid               (track_valid),
      .track_pop                 (track_pop),
      .answer_valid              (answer_valid),
      .answer_job                (answer_job),
      .answer_error              (answer_error),
      .answer_line               (answer_line),
      .answer_busy               (answer_busy),
      .track_parity_error        (track_parity_error),
      .status_track_push         (status_track_push),
      .status_track_ready        (status_track_ready),
      .status_track_valid        (status_track_valid),
      .status_track_parity_error (status_track_parity_error),
      .msi_track_push            (msi_track_push),
      .msi_track_ready           (msi_track_ready),
      .msi_track_valid           (msi_track_valid),
      .msi_track_parity_error    (msi_track_parity_error),
      .track_ring                (track_ring),
      .track_poisoned            (track_poisoned),
      .status_damaged            (status_damaged),
      .msi_damaged               (msi_damaged),
      .ring_track_lost           (ring_track_lost),
      .status_accept             (status_accept),
      .status_accept_ring        (unit_wr_line[WR_PORT_STATUS].ring),
      .msi_accept                (msi_accept),
      .msi_accept_ring           (unit_wr_line[WR_PORT_MSI].ring),
      .status_drop_valid         (status_drop_valid),
      .status_drop_ready         (status_drop_ready),
      .status_drop_ring          (status_drop_ring),
      .msi_drop_valid            (msi_drop_valid),
      .msi_drop_ready            (msi_drop_ready),
      .msi_drop_ring             (msi_drop_ring),
      .wr_fe_ack_valid           (wr_fe_ack_valid),
      .wr_fe_ack                 (wr_fe_ack),
      .wr_fe_ack_poisoned        (wr_fe_ack_poisoned),
      .wr_irq_ack_valid          (wr_irq_ack_valid),
      .wr_irq_ack                (wr_irq_ack),
      .wr_fe_ring_busy           (wr_fe_ring_busy)
  );

  // ==========================================================================
  // PER-JOB ACCOUNTING AND SETTLE
  // ==========================================================================
  logic [  NUM_PARITY-1:0] parity_error;
  logic [NUM_JOB_TAGS-1:0] poison_job;
  logic                    poison_all;
  logic                    poison_pending;

  rh_write_job_account u_job_account (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .register_s1               (register_s1_q),
      .register_s2               (register_s2_q),
      .register_tag              (register_tag_q),
      .burst_push                (burst_push),
      .burst_push_job            (burst_push_job),
      .data_line_push            (data_line_push),
      .data_line_push_job        (data_line_push_job),
      .discard_job               (discard_job),
      .bytes_add_valid           (bytes_add_valid),
      .bytes_add                 (bytes_add),
      .grant_job                 (grant_job),
      .track_pop                 (track_pop),
      .answer_valid              (answer_valid),
      .answer_job                (answer_job),
      .answer_error              (answer_error),
      .answer_line               (answer_line),
      .answer_busy               (answer_busy),
      .poison_job                (poison_job),
      .poison_all                (poison_all),
      .poison_pending            (poison_pending),
      .corrected_job             (corrected_job_q),
      .stream_overflow_valid     (stream_overflow_valid),
      .stream_overflow_job       (stream_overflow_job),
      .stream_overflow_address   (stream_overflow_address),
      .stream_active             (stream_active),
      .stream_job                (stream_job),
      .data_line_refused         (data_line_refused),
      .data_line_refused_job     (data_line_refused_job),
      .data_line_refused_address (data_line_refused_address),
      .data_line_check_busy      (data_line_check_busy),
      .seq_wr_settle_valid       (seq_wr_settle_valid),
      .seq_wr_settle_job         (seq_wr_settle_job),
      .seq_wr_abort_valid        (seq_wr_abort_valid),
      .seq_wr_abort_job          (seq_wr_abort_job),
      .wr_seq_settled_valid      (wr_seq_settled_valid),
      .wr_seq_settled            (wr_seq_settled),
      .job_aborted               (job_aborted),
      .job_busy                  (wr_fe_job_busy)
  );

  // BAD RESPONSES TO THE SEQUENCER
  // Every data burst with a bad B is reported once its line is read back,
  // and the sequencer keeps the first one of its job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seq_fault_valid   <= 1'b0;
      wr_seq_fault_job     <= '0;
      wr_seq_fault_address <= '0;
    end else begin
      wr_seq_fault_valid <= answer_valid && answer_error;
      if (answer_valid) begin
        wr_seq_fault_job     <= answer_job;
        wr_seq_fault_address <= {answer_line, {LINE_OFFSET_W{1'b0}}};
      end
    end
  end

  // ==========================================================================
  // RAS
  // ==========================================================================
  assign parity_error = {
    stream_parity_error | stream_buffer_error,
    data_line_parity_error,
    status_parity_error,
    msi_parity_error,
    w_burst_parity_error,
    w_line_parity_error,
    w_out_parity_error,
    track_parity_error != '0,
    status_track_parity_error,
    msi_track_parity_error
  };

  // PARITY ERRORS TO OWNERS
  // A popped entry with a good copy of its owner fails that job, or marks the
  // ack of that ring's status or MSI. One whose copies are both damaged fails
  // every job with writes in the engine. The pops are registered first to
  // keep the tag decode off the grant path.
  logic     [NUM_WR_STREAMS-1:0] burst_error_q;
  logic     [NUM_WR_STREAMS-1:0] burst_lost_q;
  job_tag_t [NUM_WR_STREAMS-1:0] burst_job_q;
  logic                          line_error_q;
  logic                          line_lost_q;
  job_tag_t                      line_job_q;
  logic     [  NUM_JOB_TAGS-1:0] track_error_q;
  logic     [      W_EVENTS-1:0] w_error_q;
  logic     [      W_EVENTS-1:0] w_lost_q;
  w_owner_t [      W_EVENTS-1:0] w_owner_q;
  logic                          untagged_error_q;
  logic                          lost_owner;

  // A status or MSI line, or its tracking entry, with a good copy of its owner
  // fails only that owner, through the replaced line and the ack.
  assign lost_owner = status_lost || msi_lost || ring_track_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_error_q    <= '0;
      line_error_q     <= 1'b0;
      track_error_q    <= '0;
      w_error_q        <= '0;
      untagged_error_q <= 1'b0;
      corrected_job_q  <= '0;
    end else begin
      burst_error_q    <= stream_parity_error;
      line_error_q     <= data_line_parity_error;
      track_error_q    <= track_parity_error;
      w_error_q        <= w_error_valid;
      untagged_error_q <= lost_owner;
      corrected_job_q  <= '0;
      if (corrected_valid) begin
        corrected_job_q[corrected_job] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      burst_lost_q[stream] <= stream_job_lost[stream];
      burst_job_q[stream]    <= burst[stream].job;
    end
    line_lost_q <= data_line_job_lost;
    line_job_q    <= data_line_entry.line.job;
    w_lost_q    <= w_error_lost;
    w_owner_q   <= w_error_owner;
  end

  always_comb begin
    poison_job = track_error_q;
    poison_all = untagged_error_q;
    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      if (burst_error_q[stream] && !burst_lost_q[stream]) begin
        poison_job[burst_job_q[stream]] = 1'b1;
      end
      if (burst_error_q[stream] && burst_lost_q[stream]) begin
        poison_all = 1'b1;
      end
    end
    if (line_error_q && !line_lost_q) begin
      poison_job[line_job_q] = 1'b1;
    end
    if (line_error_q && line_lost_q) begin
      poison_all = 1'b1;
    end
    for (int source = 0; source < W_EVENTS; source++) begin
      if (w_error_q[source] && !w_lost_q[source] && w_owner_q[source].kind == WR_KIND_DATA) begin
        poison_job[w_owner_q[source].job] = 1'b1;
      end
      if (w_error_q[source] && w_lost_q[source]) begin
        poison_all = 1'b1;
      end
    end
  end

  // A damaged W entry of a status or MSI line marks the next ack of its ring.
  // The mark is taken a cycle after the pop, before the line's B can be.
  always_comb begin
    status_damaged = '0;
    msi_damaged    = '0;
    for (int source = 0; source < W_EVENTS; source++) begin
      if (w_error_q[source] && !w_lost_q[source] &&
          w_owner_q[source].kind == WR_KIND_STATUS) begin
        status_damaged[w_owner_q[source].ring] = 1'b1;
      end
      if (w_error_q[source] && !w_lost_q[source] && w_owner_q[source].kind == WR_KIND_MSI) begin
        msi_damaged[w_owner_q[source].ring] = 1'b1;
      end
    end
  end

  assign poison_pending = (burst_error_q != '0) || line_error_q || (track_error_q != '0) ||
      (w_error_q != '0) || untagged_error_q;

  // RAS EVENT
  // A corrected line buffer read is logged under its stream's FIFO number
  // when no parity error comes in the same cycle.
  localparam int unsigned STREAM_FIFO_FIRST = NUM_PARITY - NUM_WR_STREAMS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ras_event <= '0;
    end else begin
      wr_ras_event.valid   <= parity_error != '0 || stream_buffer_corrected != '0;
      wr_ras_event.kind    <= (parity_error != '0) ? RAS_PARITY : RAS_CORRECTABLE;
      wr_ras_event.unit    <= UNIT_WRITE;
      wr_ras_event.memory  <= MEM_FIFO;
      wr_ras_event.address <= '0;
      if (parity_error == '0) begin
        for (int stream = NUM_WR_STREAMS - 1; stream >= 0; stream--) begin
          if (stream_buffer_corrected[stream]) begin
            wr_ras_event.address <= 24'(STREAM_FIFO_FIRST + stream);
          end
        end
      end
      for (int index = NUM_PARITY - 1; index >= 0; index--) begin
        if (parity_error[index]) begin
          wr_ras_event.address <= 24'(index);
        end
      end
    end
  end

  // Levels and registers that only the checker looks at
  logic unused_levels;
  assign unused_levels = ^{status_count, msi_count, status_track_valid, msi_track_valid,
                           track_valid, b_valid_q, b_id_q, msi_inject_taken};

endmodule

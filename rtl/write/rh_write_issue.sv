// Write address arbitration, burst issue and the W beat path.
module rh_write_issue
  import rh_pkg::*;
  import rh_write_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,  // soft reset requested or running

    // Heads waiting for issue
    input  logic                           status_valid,
    output logic                           status_ready,
    input  wr_line_t                       status_line,
    input  logic                           msi_valid,
    output logic                           msi_ready,
    input  wr_line_t                       msi_line,
    input  logic                           status_poisoned,
    input  logic                           msi_poisoned,
    input  logic                           data_line_valid,
    output logic                           data_line_ready,
    input  line_entry_t                    data_line_entry,
    input  logic      [NUM_WR_STREAMS-1:0] burst_valid,
    output logic      [NUM_WR_STREAMS-1:0] burst_ready,
    input  wr_burst_t [NUM_WR_STREAMS-1:0] burst,
    input  logic      [NUM_WR_STREAMS-1:0] burst_damaged,  // the burst popped this cycle
    input  logic                           data_line_damaged,
    input  logic      [  NUM_JOB_TAGS-1:0] job_aborted,

    // Response tracking
    input  logic       [NUM_JOB_TAGS-1:0] track_ready,
    input  logic                          status_track_ready,
    input  logic                          msi_track_ready,
    output logic       [NUM_JOB_TAGS-1:0] track_push,
    output logic                          status_track_push,
    output logic                          msi_track_push,
    output line_addr_t                    track_line,
    output ring_t                         track_ring,
    output logic                          track_poisoned,

    // Job accounting
    output logic     [NUM_JOB_TAGS-1:0] discard_job,
    output logic                        bytes_add_valid,
    output logic     [BURST_BYTES_W-1:0] bytes_add,
    output job_tag_t                    grant_job,

    // Stream line buffer reads
    output logic  [NUM_WR_STREAMS-1:0] stream_read_enable,
    input  logic  [NUM_WR_STREAMS-1:0] stream_read_valid,
    input  line_t [NUM_WR_STREAMS-1:0] stream_read_data,
    input  logic  [NUM_WR_STREAMS-1:0] stream_read_corrected,
    input  logic  [NUM_WR_STREAMS-1:0] stream_read_uncorrectable,
    output logic  [NUM_WR_STREAMS-1:0] stream_skip_valid,
    output logic  [   BURST_LEN_W:0]   stream_skip_lines,

    // AXI4 write address and data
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

    output logic w_burst_parity_error,
    output logic w_line_parity_error,
    output logic w_out_parity_error,

    // Damaged W path entries and line buffer reads, with their owners
    output logic     [W_EVENTS-1:0] w_error_valid,
    output logic     [W_EVENTS-1:0] w_error_lost,  // both copies of the owner are bad
    output w_owner_t [W_EVENTS-1:0] w_error_owner,
    output logic                    corrected_valid,
    output job_tag_t                corrected_job
);

  localparam axi_id_t STATUS_ID = axi_id_t'(NUM_JOB_TAGS);
  localparam axi_id_t MSI_ID = axi_id_t'(NUM_JOB_TAGS + 1);
  localparam int unsigned W_OUT_DEPTH = 4;
  localparam int unsigned W_OUT_COUNT_W = $clog2(W_OUT_DEPTH + 1);

  typedef struct packed {
    line_t data;
    strb_t strobe;
  } w_line_t;

  // The beat's owner and WLAST are kept twice, and the data and strobes
  // have a check bit of their own, so a damaged head is known before the pop
  typedef struct packed {
    w_owner_t first;
    logic     first_check;
    w_owner_t second;
    logic     second_check;
    line_t    data;
    strb_t    strobe;
    logic     beat_check;
  } w_beat_t;

  typedef struct packed {
    w_burst_t first;
    logic     first_check;
    w_burst_t second;
    logic     second_check;
  } w_burst_entry_t;

  function automatic w_burst_entry_t make_w_burst_entry(input w_burst_t control);
    w_burst_entry_t entry;
    entry.first        = control;
    entry.first_check  = ^control;
    entry.second       = control;
    entry.second_check = ^control;
    return entry;
  endfunction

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

  logic                    aw_slot_free;
  logic                    w_burst_push_ready;
  logic                    w_line_push_ready;
  logic [             2:0] data_request;  // line port, stream 0, stream 1
  logic [             2:0] data_priority_q;  // one-hot
  logic [             2:0] data_upper;
  logic [             2:0] data_pick;
  logic [             2:0] data_grant;
  grant_e                  grant;
  logic                    grant_dropped;
  logic                    grant_damaged;
  logic                    grant_discard;

  assign aw_slot_free = !m_axi_awvalid || m_axi_awready;

  // A soft reset aborts every job, and the engine drops their writes from the
  // cycle it is requested instead of from the sequencer's abort a few cycles
  // later, so no data write is issued once the request is answered.
  logic [NUM_JOB_TAGS-1:0] job_dropped;

  assign job_dropped = job_aborted | {NUM_JOB_TAGS{hold}};

  // A head whose job was aborted is dropped instead of issued, and so is a
  // line that failed its buffer check
  always_comb begin
    data_request = '0;
    if (data_line_valid) begin
      data_request[0] = job_dropped[data_line_entry.line.job] || data_line_entry.drop ||
          (aw_slot_free && w_burst_push_ready && w_line_push_ready &&
           track_ready[data_line_entry.line.job]);
    end
    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      if (burst_valid[stream]) begin
        data_request[1+stream] = w_burst_push_ready && (job_dropped[burst[stream].job] ||
            (aw_slot_free && track_ready[burst[stream].job]));
      end
    end
  end

  assign data_upper = data_request & ~(data_priority_q - 1'b1);
  assign data_pick  = (data_upper != '0) ? data_upper : data_request;
  assign data_grant = data_pick & (~data_pick + 1'b1);

  // Status and MSI lines go first, whatever the data heads hold
  logic status_pick;
  logic msi_pick;

  assign status_pick = status_valid && aw_slot_free && w_burst_push_ready && w_line_push_ready &&
      status_track_ready;
  assign msi_pick = !status_pick && msi_valid && aw_slot_free && w_burst_push_ready &&
      w_line_push_ready && msi_track_ready;

  always_comb begin
    grant         = GRANT_NONE;
    grant_dropped = 1'b0;
    grant_job     = '0;
    if (status_pick) begin
      grant = GRANT_STATUS;
    end else if (msi_pick) begin
      grant = GRANT_MSI;
    end else if (data_grant[0]) begin
      grant         = GRANT_LINE;
      grant_job     = data_line_entry.line.job;
      grant_dropped = job_dropped[grant_job] || data_line_entry.drop;
    end else if (data_grant[1]) begin
      grant         = GRANT_STREAM0;
      grant_job     = burst[0].job;
      grant_dropped = job_dropped[grant_job];
    end else if (data_grant[2]) begin
      grant         = GRANT_STREAM1;
      grant_job     = burst[1].job;
      grant_dropped = job_dropped[grant_job];
    end
  end

  // A head that fails its parity is dropped like one of an aborted job. Its
  // parity result comes with the pop, so it is applied after the grant.
  assign grant_damaged = (grant == GRANT_LINE && data_line_damaged) ||
      (grant == GRANT_STREAM0 && burst_damaged[0]) || (grant == GRANT_STREAM1 && burst_damaged[1]);
  assign grant_discard = grant_dropped || grant_damaged;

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
  wr_line_t issue_line;
  wr_burst_t issue_burst;

  assign issue_line  = status_pick ? status_line : msi_line;
  assign issue_burst = (grant == GRANT_STREAM0) ? burst[0] : burst[1];

  always_comb begin
    aw_load           = 1'b0;
    aw_id             = '0;
    aw_address        = '0;
    aw_len            = '0;
    w_burst_push      = 1'b0;
    w_burst_push_data = '0;
    w_line_push       = 1'b0;
    track_push        = '0;
    status_track_push = 1'b0;
    msi_track_push    = 1'b0;
    track_line        = '0;
    track_ring        = '0;
    track_poisoned    = 1'b0;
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
        w_burst_push_data.owner.kind = (grant == GRANT_STATUS) ? WR_KIND_STATUS : WR_KIND_MSI;
        w_burst_push_data.owner.job  = issue_line.job;
        w_burst_push_data.owner.ring = issue_line.ring;
        w_line_push              = 1'b1;
        status_track_push        = grant == GRANT_STATUS;
        msi_track_push           = grant == GRANT_MSI;
        track_ring               = issue_line.ring;
        track_poisoned           = (grant == GRANT_STATUS) ? status_poisoned : msi_poisoned;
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
          w_burst_push_data.owner.kind = WR_KIND_DATA;
          w_burst_push_data.owner.job  = grant_job;
          w_line_push              = 1'b1;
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
        w_burst_push_data.last_bytes  = issue_burst.last_bytes;
        w_burst_push_data.owner.kind  = WR_KIND_DATA;
        w_burst_push_data.owner.job   = grant_job;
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

  // The line is chosen without the data grant, so the parity tree of the W
  // line queue does not wait for it. It is pushed only with a grant.
  always_comb begin
    if (status_pick || msi_pick) begin
      w_line_push_data.data   = issue_line.data;
      w_line_push_data.strobe = issue_line.strobe;
    end else begin
      w_line_push_data.data   = data_line_entry.line.data;
      w_line_push_data.strobe = data_line_entry.line.strobe;
    end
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
  logic           w_burst_valid;
  logic           w_burst_pop;
  w_burst_entry_t w_burst_entry;
  w_burst_t       w_burst_head;
  logic           w_burst_first_good;
  logic           w_burst_second_good;
  logic           w_burst_lost;
  logic           w_line_valid;
  logic           w_line_pop;
  w_line_t        w_line_head;
  logic [$clog2(9)-1:0] w_burst_count;
  logic [$clog2(5)-1:0] w_line_count;

  rh_fifo #(
      .WIDTH ($bits(w_burst_entry_t)),
      .DEPTH (8)
  ) u_w_burst_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (w_burst_push),
      .push_ready   (w_burst_push_ready),
      .push_data    (make_w_burst_entry(w_burst_push_data)),
      .inject_single (1'b0),
      .inject_double (1'b0),
      .pop_valid    (w_burst_valid),
      .pop_ready    (w_burst_pop),
      .pop_data     (w_burst_entry),
      .count        (w_burst_count),
      .parity_error (w_burst_parity_error)
  );

  // The walk follows the good copy of a burst
  assign w_burst_first_good  = w_burst_entry.first_check == ^w_burst_entry.first;
  assign w_burst_second_good = w_burst_entry.second_check == ^w_burst_entry.second;
  assign w_burst_head        = (w_burst_first_good || !w_burst_second_good) ?
      w_burst_entry.first : w_burst_entry.second;
  assign w_burst_lost        = !w_burst_first_good && !w_burst_second_good;

  rh_fifo #(
      .WIDTH ($bits(w_line_t)),
      .DEPTH (4)
  ) u_w_line_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (w_line_push),
      .push_ready   (w_line_push_ready),
      .push_data    (w_line_push_data),
      .inject_single (1'b0),
      .inject_double (1'b0),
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
  logic [LINE_COUNT_W-1:0] walk_last_bytes_q;
  w_owner_t               walk_owner_q;
  logic                   walk_lost_q;
  logic [            1:0] meta_valid_q;
  logic [            1:0] meta_last_q;
  logic [1:0][LINE_COUNT_W-1:0] meta_bytes_q;
  w_owner_t [1:0]         meta_owner_q;
  logic [W_OUT_COUNT_W-1:0] w_out_count;
  logic                   w_out_push_ready;
  logic                   w_out_credit;
  logic                   walk_stream_beat;
  logic                   walk_line_beat;
  logic                   walk_finish;
  logic                   walk_load;
  logic                   w_out_push;
  w_owner_t               w_out_push_owner;
  line_t                  w_out_push_line;
  strb_t                  w_out_push_strobe;
  w_beat_t                w_out_push_data;
  w_beat_t                w_out_head;
  logic                   w_out_valid;
  logic                   w_out_pop;
  logic                   buffer_uncorrectable;
  logic                   buffer_corrected;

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

  // Every beat of a damaged burst entry goes with no strobe
  always_ff @(posedge clk) begin
    if (walk_load) begin
      walk_source_q      <= w_burst_head.source;
      walk_left_q        <= w_burst_head.len;
      walk_last_bytes_q  <= w_burst_head.last_bytes;
      walk_owner_q       <= w_burst_head.owner;
      walk_owner_q.mask  <= w_burst_head.owner.mask || w_burst_parity_error;
      walk_lost_q        <= w_burst_lost;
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
    meta_bytes_q[1]  <= meta_bytes_q[0];
    meta_owner_q[1]  <= meta_owner_q[0];
    if (walk_stream_beat) begin
      meta_last_q[0]   <= walk_left_q == '0;
      meta_bytes_q[0]  <= (walk_left_q == '0) ? walk_last_bytes_q : LINE_COUNT_W'(LINE_BYTES);
      meta_owner_q[0]  <= walk_owner_q;
    end
  end

  // A line buffer read that found an uncorrectable word is sent with no
  // strobe and fails the burst's owner alone
  assign buffer_uncorrectable = meta_valid_q[1] && stream_read_uncorrectable != '0;
  assign buffer_corrected = meta_valid_q[1] && stream_read_corrected != '0;

  always_comb begin
    w_out_push        = 1'b0;
    w_out_push_owner  = '0;
    w_out_push_line   = '0;
    w_out_push_strobe = '0;
    if (meta_valid_q[1]) begin
      w_out_push             = 1'b1;
      w_out_push_owner       = meta_owner_q[1];
      w_out_push_owner.mask  = meta_owner_q[1].mask || buffer_uncorrectable;
      w_out_push_owner.last  = meta_last_q[1];
      w_out_push_line        = stream_read_valid[1] ? stream_read_data[1] : stream_read_data[0];
      w_out_push_strobe      = strobe_below(meta_bytes_q[1]);
    end else if (walk_line_beat) begin
      w_out_push             = 1'b1;
      w_out_push_owner       = walk_owner_q;
      w_out_push_owner.mask  = walk_owner_q.mask || w_line_parity_error;
      w_out_push_owner.last  = 1'b1;
      w_out_push_line        = w_line_head.data;
      w_out_push_strobe      = w_line_head.strobe;
    end
  end

  always_comb begin
    w_out_push_data              = '0;
    w_out_push_data.first        = w_out_push_owner;
    w_out_push_data.first_check  = ^w_out_push_owner;
    w_out_push_data.second       = w_out_push_owner;
    w_out_push_data.second_check = ^w_out_push_owner;
    w_out_push_data.data         = w_out_push_line;
    w_out_push_data.strobe       = w_out_push_strobe;
    w_out_push_data.beat_check   = ^{w_out_push_line, w_out_push_strobe};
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
      .inject_single (1'b0),
      .inject_double (1'b0),
      .pop_valid    (w_out_valid),
      .pop_ready    (w_out_pop),
      .pop_data     (w_out_head),
      .count        (w_out_count),
      .parity_error (w_out_parity_error)
  );

  // ==========================================================================
  // W BEAT OUTPUT
  // ==========================================================================
  // The head is checked and masked as it moves into the W register, so the
  // channel is driven from flops. WLAST comes from the good copy of the owner.
  logic     w_out_first_good;
  logic     w_out_second_good;
  logic     w_out_beat_good;
  logic     w_out_lost;
  logic     w_out_masked;
  w_owner_t w_out_owner;

  assign w_out_first_good  = w_out_head.first_check == ^w_out_head.first;
  assign w_out_second_good = w_out_head.second_check == ^w_out_head.second;
  assign w_out_beat_good   = w_out_head.beat_check == ^{w_out_head.data, w_out_head.strobe};
  assign w_out_owner       = (w_out_first_good || !w_out_second_good) ? w_out_head.first :
      w_out_head.second;
  assign w_out_lost        = !w_out_first_good && !w_out_second_good;
  assign w_out_masked      = w_out_owner.mask || !w_out_first_good || !w_out_second_good ||
      !w_out_beat_good;

  // A masked status beat is written as a failed status of its job, like a
  // damaged status queue entry
  descriptor_t failed_status;

  always_comb begin
    failed_status               = '0;
    failed_status.status.code   = CC_ECC_ERROR;
    failed_status.status.detail = 8'(UNIT_WRITE);
  end

  // Beats owed to addresses issued before a soft reset still go out, but a
  // beat loaded after the request carries no strobe. A presented beat stays
  // as it was.
  line_t beat_data;
  strb_t beat_strobe;

  always_comb begin
    beat_data   = w_out_head.data;
    beat_strobe = w_out_head.strobe;
    if (w_out_masked) begin
      beat_strobe = '0;
      if (w_out_owner.kind == WR_KIND_STATUS && !w_out_lost) begin
        beat_data   = line_t'(failed_status);
        beat_strobe = DESC_STATUS_STRB;
      end
    end
    if (hold) begin
      beat_strobe = '0;
    end
  end

  assign w_out_pop = w_out_valid && (!m_axi_wvalid || m_axi_wready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
    end else if (!m_axi_wvalid || m_axi_wready) begin
      m_axi_wvalid <= w_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (w_out_pop) begin
      m_axi_wdata <= beat_data;
      m_axi_wstrb <= beat_strobe;
      m_axi_wlast <= w_out_owner.last;
    end
  end

  // ==========================================================================
  // W PATH ERRORS
  // ==========================================================================
  always_comb begin
    w_error_valid = '0;
    w_error_lost  = '0;
    w_error_owner = '0;

    w_error_valid[W_EVENT_BURST] = w_burst_parity_error;
    w_error_lost[W_EVENT_BURST]  = w_burst_lost;
    w_error_owner[W_EVENT_BURST] = w_burst_head.owner;

    w_error_valid[W_EVENT_LINE] = w_line_parity_error;
    w_error_lost[W_EVENT_LINE]  = walk_lost_q;
    w_error_owner[W_EVENT_LINE] = walk_owner_q;

    w_error_valid[W_EVENT_BEAT] = w_out_parity_error;
    w_error_lost[W_EVENT_BEAT]  = w_out_lost;
    w_error_owner[W_EVENT_BEAT] = w_out_owner;

    w_error_valid[W_EVENT_BUFFER] = buffer_uncorrectable;
    w_error_owner[W_EVENT_BUFFER] = meta_owner_q[1];
  end

  assign corrected_valid = buffer_corrected && meta_owner_q[1].kind == WR_KIND_DATA;
  assign corrected_job   = meta_owner_q[1].job;

  // Levels that only the checkers look at
  logic unused_levels;
  assign unused_levels = ^{w_burst_count, w_line_count, w_out_push_ready, stream_read_valid[0],
                           issue_line.kind, issue_burst.job};

endmodule

// Protocol and invariant checks bound into rh_write_engine.
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_write_engine_checker
  import rh_pkg::*;
#(
    parameter int unsigned RING_QUEUE_COUNT_W = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 m_axi_awvalid,
    input logic                 m_axi_awready,
    input axi_id_t              m_axi_awid,
    input addr_t                m_axi_awaddr,
    input logic [AXI_LEN_W-1:0] m_axi_awlen,
    input logic                 m_axi_wvalid,
    input logic                 m_axi_wready,
    input line_t                m_axi_wdata,
    input strb_t                m_axi_wstrb,
    input logic                 m_axi_wlast,
    input logic                 b_valid_q,
    input axi_id_t              b_id_q,
    input logic [NUM_JOB_TAGS-1:0] track_valid,
    input logic                 status_track_valid,
    input logic                 msi_track_valid,
    input logic                 alive_q,
    input logic     [NUM_WR_STREAMS-1:0] stream_active,
    input job_tag_t [NUM_WR_STREAMS-1:0] stream_job,
    input logic     [NUM_WR_STREAMS-1:0] burst_push,
    input job_tag_t [NUM_WR_STREAMS-1:0] burst_push_job,
    input logic     [  NUM_JOB_TAGS-1:0] job_aborted,
    input logic     [  NUM_JOB_TAGS-1:0] data_line_check_busy,
    input logic                          fe_wr_hold,
    input logic [RING_QUEUE_COUNT_W-1:0] status_count,
    input logic [RING_QUEUE_COUNT_W-1:0] msi_count,
    input logic                          status_valid,
    input logic                          status_ready,
    input logic                          msi_valid,
    input logic                          msi_ready
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // WRITE ADDRESS
  // ==========================================================================
  property p_aw_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
        {m_axi_awid, m_axi_awaddr, m_axi_awlen}
    );
  endproperty
  a_aw_held :
  assert property (p_aw_held)
  else $error("AW changed or dropped before it was taken");

  property p_aw_aligned;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_awvalid |-> m_axi_awaddr[LINE_OFFSET_W-1:0] == '0 && m_axi_awlen < MAX_BURST_BEATS;
  endproperty
  a_aw_aligned :
  assert property (p_aw_aligned)
  else $error("AW unaligned or longer than 32 beats");

  property p_aw_page;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:LINE_OFFSET_W]} + {1'b0, m_axi_awlen[5:0]} <
        7'(PAGE_4K_LINES);
  endproperty
  a_aw_page :
  assert property (p_aw_page)
  else $error("AW crosses a 4 KB boundary");

  property p_nothing_after_reset;
    @(posedge clk) disable iff (!rst_n || !reset_seen) !alive_q |-> !m_axi_awvalid && !m_axi_wvalid;
  endproperty
  a_nothing_after_reset :
  assert property (p_nothing_after_reset)
  else $error("manager port active in the first cycle after reset");

  // ==========================================================================
  // WRITE DATA AND RESPONSES
  // ==========================================================================
  property p_w_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
        {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
    );
  endproperty
  a_w_held :
  assert property (p_w_held)
  else $error("W changed or dropped before it was taken");

  property p_b_tracked;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    b_valid_q |-> (b_id_q < NUM_JOB_TAGS && track_valid[b_id_q[JOB_TAG_W-1:0]]) ||
        (b_id_q == axi_id_t'(NUM_JOB_TAGS) && status_track_valid) ||
        (b_id_q == axi_id_t'(NUM_JOB_TAGS + 1) && msi_track_valid);
  endproperty
  a_b_tracked :
  assert property (p_b_tracked)
  else $error("B response with no outstanding write on its ID");

  // ==========================================================================
  // ABORTED JOBS
  // ==========================================================================
  // From the cycle after an abort no stream serves the job, no burst of it is
  // queued and no new line of it enters the line checks, until the tag is
  // registered again.
  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream
    a_no_stream_for_aborted_job :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        stream_active[stream] |-> !job_aborted[stream_job[stream]])
    else $error("stream %0d active for aborted job %0d", stream, stream_job[stream]);

    a_no_burst_for_aborted_job :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        burst_push[stream] |-> !job_aborted[burst_push_job[stream]])
    else $error("stream %0d queued a burst of aborted job %0d", stream, burst_push_job[stream]);
  end

  for (genvar job = 0; job < NUM_JOB_TAGS; job++) begin : g_job
    a_no_line_for_aborted_job :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        job_aborted[job] && !data_line_check_busy[job] |=> !data_line_check_busy[job])
    else $error("a line of aborted job %0d entered the line checks", job);
  end

  // ==========================================================================
  // SOFT RESET HOLD
  // ==========================================================================
  // Only the status and MSI lines already queued when the hold rises may be
  // issued during it. The queues are in order, so counting those lines down
  // as they are issued is enough.
  logic                          hold_seen_q;
  logic [RING_QUEUE_COUNT_W-1:0] status_allowed_q;
  logic [RING_QUEUE_COUNT_W-1:0] msi_allowed_q;
  logic [RING_QUEUE_COUNT_W-1:0] status_allowed;
  logic [RING_QUEUE_COUNT_W-1:0] msi_allowed;
  logic                          status_issue;
  logic                          msi_issue;

  assign status_allowed = hold_seen_q ? status_allowed_q : status_count;
  assign msi_allowed    = hold_seen_q ? msi_allowed_q : msi_count;
  assign status_issue   = status_valid && status_ready;
  assign msi_issue      = msi_valid && msi_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_seen_q      <= 1'b0;
      status_allowed_q <= '0;
      msi_allowed_q    <= '0;
    end else begin
      hold_seen_q      <= fe_wr_hold;
      status_allowed_q <= status_allowed - RING_QUEUE_COUNT_W'(status_issue && status_allowed != '0);
      msi_allowed_q    <= msi_allowed - RING_QUEUE_COUNT_W'(msi_issue && msi_allowed != '0);
    end
  end

  a_no_status_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fe_wr_hold && status_issue |-> status_allowed != '0)
  else $error("a status line taken during the soft reset hold was issued");

  a_no_msi_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fe_wr_hold && msi_issue |-> msi_allowed != '0)
  else $error("an MSI line taken during the soft reset hold was issued");

endmodule

bind rh_write_engine rh_write_engine_checker #(
    .RING_QUEUE_COUNT_W(RING_QUEUE_COUNT_W)
) u_checker (.*);

/* verilator coverage_on */

// Per-ring interrupt flags, completion coalescing, watchdog and MSI requests.
module rh_irq_ctrl
  import rh_pkg::*;
(
    input logic clk,
    input logic rst_n,       // flags and interrupt outputs
    input logic unit_rst_n,  // everything else, also asserted by a soft reset

    input ring_cfg_t [NUM_RINGS-1:0]                reg_fe_ring_cfg,
    input logic      [NUM_RINGS-1:0][IRQ_FLAGS-1:0] reg_irq_clear,
    input logic      [NUM_RINGS-1:0]                reg_irq_write,  // any IRQ_STATUS write
    input logic      [NUM_RINGS-1:0]                reg_fe_ring_reset,
    input logic                                     reg_irq_soft_hold,  // during a soft reset

    // During a soft reset the front end sends only the events of status
    // responses taken before its answer.
    input logic                 fe_irq_event_valid,
    input irq_event_t           fe_irq_event,
    input logic [NUM_RINGS-1:0] fe_irq_ring_reset,  // with the ring's last event

    output logic     irq_wr_line_valid,
    input  logic     wr_irq_line_ready,
    output wr_line_t irq_wr_line,
    input  logic     wr_irq_ack_valid,
    input  wr_ack_t  wr_irq_ack,

    output logic [NUM_RINGS-1:0] irq_fe_ring_busy,  // the held line is of this ring

    output logic [NUM_RINGS-1:0][IRQ_FLAGS-1:0] irq_reg_flags,
    output logic [NUM_RINGS-1:0]                irq_ring
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned WATCHDOG_W = 32;
  localparam int unsigned MSI_WORDS = LINE_BYTES / 4;

  logic [NUM_RINGS-1:0] msi_eligible;
  logic [NUM_RINGS-1:0] msi_launch;
  logic [NUM_RINGS-1:0] ring_reset_active;
  logic [NUM_RINGS-1:0] line_drop;
  logic [NUM_RINGS-1:0] msi_bad_ack;

  // ==========================================================================
  // PER-RING FLAGS AND COALESCING
  // ==========================================================================
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    logic [IRQ_FLAGS-1:0] flags_q;
    logic [IRQ_FLAGS-1:0] flags_set;
    logic [  COUNT_W-1:0] count_q;
    logic [  COUNT_W:0]   count_plus;
    logic                 threshold_reached;
    logic                 watchdog_running_q;
    logic [WATCHDOG_W-1:0] watchdog_remaining_q;
    logic                 watchdog_expired;
    logic                 event_hit;
    logic                 completion_counted;
    logic                 msi_ack;
    logic                 condition;
    logic                 condition_prev_q;
    logic                 written_q;
    logic                 msi_request;
    logic                 msi_pending_q;
    logic                 msi_in_flight_q;
    logic                 msi_before_reset_q;
    logic                 reset_wait_q;
    logic                 ring_reset;
    logic                 quiet;
    logic                 irq_ring_q;

    // A ring reset runs from the cycle in which its write is answered to the
    // front end's own ring reset, which comes with the last event that a status
    // response taken before it can raise. Events in between are dropped, so no
    // flag or MSI of the ring appears after the answer.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reset_wait_q <= 1'b0;
      end else if (reg_fe_ring_reset[ring]) begin
        reset_wait_q <= 1'b1;
      end else if (fe_irq_ring_reset[ring]) begin
        reset_wait_q <= 1'b0;
      end
    end

    assign ring_reset = reg_fe_ring_reset[ring] || reset_wait_q || fe_irq_ring_reset[ring];
    assign quiet      = ring_reset || reg_irq_soft_hold;

    assign ring_reset_active[ring] = ring_reset;

    assign event_hit  = fe_irq_event_valid && fe_irq_event.ring == ring_t'(ring);
    assign msi_ack    = wr_irq_ack_valid && wr_irq_ack.kind == WR_KIND_MSI &&
        wr_irq_ack.ring == ring_t'(ring);
    assign msi_bad_ack[ring] = msi_ack && wr_irq_ack.error && !wr_irq_ack.soft_late &&
        !msi_before_reset_q;

    // Coalescing
    assign count_plus        = {1'b0, count_q} + 1'b1;
    assign threshold_reached = count_plus >= {1'b0, reg_fe_ring_cfg[ring].coalesce_count};
    assign watchdog_expired  = watchdog_running_q && watchdog_remaining_q == WATCHDOG_W'(1);

    always_comb begin
      flags_set = '0;
      completion_counted = 1'b0;
      if (event_hit && fe_irq_event.error) begin
        flags_set[IRQ_ERROR] = 1'b1;
      end
      if (event_hit && !fe_irq_event.error) begin
        if (fe_irq_event.ioc || threshold_reached) begin
          flags_set[IRQ_COMPLETION] = 1'b1;
        end else begin
          completion_counted = 1'b1;
        end
      end
      if (watchdog_expired && !reg_irq_soft_hold) begin
        flags_set[IRQ_COMPLETION] = 1'b1;
      end
      if (msi_bad_ack[ring]) begin
        flags_set[IRQ_ERROR] = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        count_q <= '0;
      end else if (quiet || flags_set[IRQ_COMPLETION]) begin
        count_q <= '0;
      end else if (completion_counted) begin
        count_q <= count_plus[COUNT_W-1:0];
      end
    end

    // Watchdog, loaded by the first unsignalled completion
    always_ff @(posedge clk or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        watchdog_running_q   <= 1'b0;
        watchdog_remaining_q <= '0;
      end else if (quiet || flags_set[IRQ_COMPLETION] ||
                   reg_fe_ring_cfg[ring].watchdog == '0) begin
        watchdog_running_q   <= 1'b0;
        watchdog_remaining_q <= '0;
      end else if (completion_counted && !watchdog_running_q) begin
        watchdog_running_q   <= 1'b1;
        watchdog_remaining_q <= reg_fe_ring_cfg[ring].watchdog;
      end else if (watchdog_running_q) begin
        watchdog_remaining_q <= watchdog_remaining_q - 1'b1;
      end
    end

    // Flags: a set wins over a clear in the same cycle. A soft reset keeps
    // them, and clears still act.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flags_q <= '0;
      end else if (ring_reset) begin
        flags_q <= '0;
      end else begin
        flags_q <= (flags_q & ~reg_irq_clear[ring]) | flags_set;
      end
    end

    assign condition = |(flags_q & reg_fe_ring_cfg[ring].irq_mask);

    // ========================================================================
    // MSI REQUESTS
    // ========================================================================
    // An IRQ_STATUS write is looked at one cycle later, once the flags show
    // its effect.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        condition_prev_q <= 1'b0;
        written_q        <= 1'b0;
      end else begin
        condition_prev_q <= condition;
        written_q        <= reg_irq_write[ring];
      end
    end

    assign msi_request = reg_fe_ring_cfg[ring].msi_enable &&
        ((condition && !condition_prev_q) || (written_q && condition));

    always_ff @(posedge clk or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        msi_pending_q <= 1'b0;
      end else if (quiet || !reg_fe_ring_cfg[ring].msi_enable) begin
        msi_pending_q <= 1'b0;
      end else if (msi_request) begin
        msi_pending_q <= 1'b1;
      end else if (msi_launch[ring]) begin
        msi_pending_q <= 1'b0;
      end
    end

    // An MSI already handed to the write engine completes even across a ring
    // reset. One still held in the output register is dropped by the reset and
    // gets no response, so it ends here.
    always_ff @(posedge clk or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        msi_in_flight_q <= 1'b0;
      end else if (msi_launch[ring]) begin
        msi_in_flight_q <= 1'b1;
      end else if (line_drop[ring] || msi_ack) begin
        msi_in_flight_q <= 1'b0;
      end
    end

    // The response of an MSI taken before a reset of its ring can come after
    // the reset window, and RESET_BUSY clears with it. Its error then raises
    // no flag, and so no MSI.
    always_ff @(posedge clk or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        msi_before_reset_q <= 1'b0;
      end else if (line_drop[ring] || msi_ack) begin
        msi_before_reset_q <= 1'b0;
      end else if (ring_reset && msi_in_flight_q) begin
        msi_before_reset_q <= 1'b1;
      end
    end

    assign msi_eligible[ring]  = msi_pending_q && !msi_in_flight_q && !quiet;
    assign irq_reg_flags[ring] = flags_q;

    // The output leaves for another clock domain, so it comes from a flop
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        irq_ring_q <= 1'b0;
      end else begin
        irq_ring_q <= condition;
      end
    end

    assign irq_ring[ring] = irq_ring_q;
  end

  // ==========================================================================
  // MSI ARBITRATION AND LINE
  // ==========================================================================
  logic                 output_load;
  logic                 line_valid_q;
  logic [NUM_RINGS-1:0] line_ring;  // one-hot, the ring of the held line
  logic [NUM_RINGS-1:0] priority_q;  // one-hot, the ring served first
  logic [NUM_RINGS-1:0] grant;
  ring_t                grant_ring;
  wr_line_t             msi_line;

  // Round-robin: rings at or above the priority ring go first
  logic [NUM_RINGS-1:0] eligible_upper;
  logic [NUM_RINGS-1:0] eligible_pick;

  assign eligible_upper = msi_eligible & ~(priority_q - 1'b1);
  assign eligible_pick  = (eligible_upper != '0) ? eligible_upper : msi_eligible;
  assign grant          = eligible_pick & (~eligible_pick + 1'b1);

  always_comb begin
    grant_ring = '0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (grant[ring]) begin
        grant_ring = ring_t'(ring);
      end
    end
  end

  // A held line whose ring reset is in progress is not presented, and it is
  // replaced or emptied in that cycle. The mask is on the valid path, which
  // stays short because the reset request comes from a register block flop.
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      line_ring[ring] = line_valid_q && irq_wr_line.ring == ring_t'(ring);
    end
  end

  assign line_drop         = line_ring & ring_reset_active;
  assign irq_wr_line_valid = |(line_ring & ~ring_reset_active);
  assign irq_fe_ring_busy  = line_ring;

  assign output_load = !irq_wr_line_valid || wr_irq_line_ready;
  assign msi_launch  = output_load ? grant : '0;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      priority_q <= NUM_RINGS'(1);
    end else if (|msi_launch) begin
      priority_q <= {grant[NUM_RINGS-2:0], grant[NUM_RINGS-1]};
    end
  end

  // The 32-bit MSI lands at its byte offset inside the 64-byte line.
  always_comb begin
    logic [AXI_ADDR_W-1:LINE_OFFSET_W] line;
    logic [                      31:0] data;
    logic [                       3:0] word;
    line = reg_fe_ring_cfg[grant_ring].msi_address[AXI_ADDR_W-1:LINE_OFFSET_W];
    word = reg_fe_ring_cfg[grant_ring].msi_address[LINE_OFFSET_W-1:2];
    data = reg_fe_ring_cfg[grant_ring].msi_data;

    msi_line         = '0;
    msi_line.kind    = WR_KIND_MSI;
    msi_line.ring    = grant_ring;
    msi_line.address = {line, {LINE_OFFSET_W{1'b0}}};
    for (int slot = 0; slot < MSI_WORDS; slot++) begin
      if (word == 4'(slot)) begin
        msi_line.data[slot*32+:32]  = data;
        msi_line.strobe[slot*4+:4] = 4'hF;
      end
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      line_valid_q <= 1'b0;
    end else if (output_load) begin
      line_valid_q <= |grant;
    end
  end

  always_ff @(posedge clk) begin
    if (output_load && |grant) begin
      irq_wr_line <= msi_line;
    end
  end

endmodule

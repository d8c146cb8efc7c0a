module tb;
  import rh_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n;
  logic unit_rst_n;

  always #1 clk = !clk;

  ring_cfg_t  [NUM_RINGS-1:0]                reg_fe_ring_cfg;
  logic       [NUM_RINGS-1:0][IRQ_FLAGS-1:0] reg_irq_clear;
  logic       [NUM_RINGS-1:0]                reg_irq_write;
  logic       [NUM_RINGS-1:0]                reg_fe_ring_reset;
  logic                                      reg_irq_soft_hold;
  logic                                      fe_irq_event_valid;
  irq_event_t                                fe_irq_event;
  logic       [NUM_RINGS-1:0]                fe_irq_ring_reset;
  logic                                      irq_wr_line_valid;
  logic                                      wr_irq_line_ready;
  wr_line_t                                  irq_wr_line;
  logic                                      wr_irq_ack_valid;
  wr_ack_t                                   wr_irq_ack;
  logic       [NUM_RINGS-1:0]                irq_fe_ring_busy;
  logic       [NUM_RINGS-1:0][IRQ_FLAGS-1:0] irq_reg_flags;
  logic       [NUM_RINGS-1:0]                irq_ring;

  rh_irq_ctrl u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .unit_rst_n         (unit_rst_n),
      .reg_fe_ring_cfg    (reg_fe_ring_cfg),
      .reg_irq_clear      (reg_irq_clear),
      .reg_irq_write      (reg_irq_write),
      .reg_fe_ring_reset  (reg_fe_ring_reset),
      .reg_irq_soft_hold  (reg_irq_soft_hold),
      .fe_irq_event_valid (fe_irq_event_valid),
      .fe_irq_event       (fe_irq_event),
      .fe_irq_ring_reset  (fe_irq_ring_reset),
      .irq_wr_line_valid  (irq_wr_line_valid),
      .wr_irq_line_ready  (wr_irq_line_ready),
      .irq_wr_line        (irq_wr_line),
      .wr_irq_ack_valid   (wr_irq_ack_valid),
      .wr_irq_ack         (wr_irq_ack),
      .irq_fe_ring_busy   (irq_fe_ring_busy),
      .irq_reg_flags      (irq_reg_flags),
      .irq_ring           (irq_ring)
  );

  int errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // ==========================================================================
  // FRONT END TIMING
  // ==========================================================================
  // The front end makes a ring's status responses quiet a cycle after the
  // register pulse and holds each response's event one more cycle, so its ring
  // reset to the controller comes two cycles after the pulse. The last event
  // that a response taken before the reset can raise arrives with it.
  logic [NUM_RINGS-1:0] fe_request_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_request_q      <= '0;
      fe_irq_ring_reset <= '0;
    end else begin
      fe_request_q      <= reg_fe_ring_reset;
      fe_irq_ring_reset <= fe_request_q;
    end
  end

  // ==========================================================================
  // REFERENCE FLAGS
  // ==========================================================================
  // Written from the interrupt rules: error sets ERROR, IOC sets COMPLETION,
  // other completions count to COALESCE or run the watchdog, a set wins over a
  // clear. A ring reset clears everything from its register pulse until the
  // front end's reset and drops the ring's events meanwhile, and the error
  // response of an MSI taken before the reset sets nothing. A soft reset keeps
  // the flags and drops the count and the watchdog. Its events and unmarked
  // MSI error responses still set flags, because the front end and the write
  // engine send only those of responses taken before the soft reset was
  // answered. The watchdog sets COMPLETION W cycles after the flag would have
  // been set by an IOC completion, and sets nothing in the hold.
  logic [NUM_RINGS-1:0][IRQ_FLAGS-1:0] model_flags;
  int unsigned model_count [NUM_RINGS];
  longint      model_deadline [NUM_RINGS];  // cycle at which the watchdog sets, or -1
  bit          model_wait [NUM_RINGS];
  bit          model_enable = 1'b1;
  logic [NUM_RINGS-1:0] irq_expected = '0;
  int unsigned late_error_acks = 0;  // error responses that came after a reset of their ring
  int unsigned hold_error_acks = 0;  // unmarked error responses in a soft reset hold
  int unsigned soft_late_acks = 0;   // error responses marked as after the soft reset's answer

  // MSI requests: a rising edge of the masked flags, or an IRQ_STATUS write
  // whose effect leaves a masked flag set. A request made while one is
  // pending merges with it, and a reset of the ring, the soft reset hold or
  // MSI_ENABLE low drops it. Every MSI launched must answer a request.
  bit          model_owed [NUM_RINGS];
  bit          model_condition_prev [NUM_RINGS];
  bit          model_written_prev [NUM_RINGS];
  int unsigned model_requests [NUM_RINGS];

  always @(posedge clk) begin
    if (!rst_n) begin
      model_flags  = '0;
      irq_expected = '0;
      foreach (model_count[ring]) begin
        model_count[ring]          = 0;
        model_deadline[ring]       = -1;
        model_wait[ring]           = 1'b0;
        model_owed[ring]           = 1'b0;
        model_condition_prev[ring] = 1'b0;
        model_written_prev[ring]   = 1'b0;
      end
    end else begin
      if (model_enable && irq_reg_flags != model_flags) begin
        fail($sformatf("flags %h, expected %h", irq_reg_flags, model_flags));
      end

      // Each interrupt output follows its masked flags a cycle later
      if (irq_ring != irq_expected) begin
        fail($sformatf("irq_ring %b, expected %b from the flags a cycle earlier", irq_ring,
                       irq_expected));
      end
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        irq_expected[ring] = |(irq_reg_flags[ring] & reg_fe_ring_cfg[ring].irq_mask);
      end

      // MSI requests, from the flags of this cycle
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        bit condition;
        bit request;
        bit quiet;
        condition = |(model_flags[ring] & reg_fe_ring_cfg[ring].irq_mask);
        request   = reg_fe_ring_cfg[ring].msi_enable && condition &&
            (!model_condition_prev[ring] || model_written_prev[ring]);
        quiet     = reg_fe_ring_reset[ring] || model_wait[ring] || fe_irq_ring_reset[ring] ||
            reg_irq_soft_hold;
        if (u_dut.msi_launch[ring] && !model_owed[ring]) begin
          fail($sformatf("MSI of ring %0d launched with no request pending", ring));
        end
        if (!unit_rst_n || quiet || !reg_fe_ring_cfg[ring].msi_enable) begin
          model_owed[ring] = 1'b0;
        end else if (request) begin
          model_owed[ring] = 1'b1;
        end else if (u_dut.msi_launch[ring]) begin
          model_owed[ring] = 1'b0;
        end
        if (request) model_requests[ring]++;
        model_condition_prev[ring] = condition;
        model_written_prev[ring]   = reg_irq_write[ring];
      end

      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        bit                   resetting;
        bit                   held;
        logic [IRQ_FLAGS-1:0] set;
        logic                 msi_error;
        resetting = reg_fe_ring_reset[ring] || model_wait[ring] || fe_irq_ring_reset[ring];
        held      = reg_irq_soft_hold || !unit_rst_n;
        if (reg_fe_ring_reset[ring]) model_wait[ring] = 1'b1;
        else if (fe_irq_ring_reset[ring]) model_wait[ring] = 1'b0;
        if (resetting) begin
          model_count[ring]    = 0;
          model_deadline[ring] = -1;
          model_flags[ring]    = '0;
          continue;
        end
        set = '0;
        msi_error = wr_irq_ack_valid && wr_irq_ack.kind == WR_KIND_MSI &&
            wr_irq_ack.ring == ring_t'(ring) && wr_irq_ack.error;
        if (msi_error && wr_irq_ack_before_reset) begin
          late_error_acks++;
          msi_error = 1'b0;
        end
        if (msi_error && wr_irq_ack.soft_late) begin
          soft_late_acks++;
          msi_error = 1'b0;
        end
        if (msi_error && held) hold_error_acks++;
        if (fe_irq_event_valid && fe_irq_event.ring == ring_t'(ring)) begin
          if (fe_irq_event.error) begin
            set[IRQ_ERROR] = 1'b1;
          end else if (fe_irq_event.ioc ||
                       model_count[ring] + 1 >= reg_fe_ring_cfg[ring].coalesce_count) begin
            set[IRQ_COMPLETION] = 1'b1;
          end else if (!held) begin
            model_count[ring]++;
            if (model_deadline[ring] < 0 && reg_fe_ring_cfg[ring].watchdog != 0) begin
              model_deadline[ring] = longint'(cycle) + longint'(reg_fe_ring_cfg[ring].watchdog);
            end
          end
        end
        if (reg_fe_ring_cfg[ring].watchdog == 0) model_deadline[ring] = -1;
        if (!held && model_deadline[ring] >= 0 && longint'(cycle) == model_deadline[ring]) begin
          set[IRQ_COMPLETION] = 1'b1;
        end
        if (msi_error) set[IRQ_ERROR] = 1'b1;
        if (set[IRQ_COMPLETION] || held) begin
          model_count[ring]    = 0;
          model_deadline[ring] = -1;
        end
        model_flags[ring] = (model_flags[ring] & ~reg_irq_clear[ring]) | set;
      end
    end
  end

  // Every request has been sent once the MSI traffic is idle
  function automatic void check_requests_sent();
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (model_owed[ring]) fail($sformatf("MSI request of ring %0d never sent", ring));
    end
  endfunction

  // ==========================================================================
  // MSI SUBORDINATE
  // ==========================================================================
  typedef struct {
    ring_t           ring;
    longint unsigned due;
    bit              before_reset;  // taken before a reset of its ring
  } pending_t;

  pending_t        msi_pending [$];
  int unsigned     msi_count [NUM_RINGS];
  int unsigned     msi_in_flight [NUM_RINGS];
  int unsigned     ready_percent = 100;
  int unsigned     ack_delay = 10;
  bit              ack_error = 1'b0;
  bit              ack_hold = 1'b0;
  bit              ack_soft_late = 1'b0;  // responses taken after the soft reset's answer
  logic            wr_irq_ack_before_reset = 1'b0;
  longint unsigned last_event_cycle [NUM_RINGS];

  always @(posedge clk) begin
    wr_irq_line_ready <= rst_n && unit_rst_n && ($urandom_range(99) < ready_percent);
  end

  // A soft reset resets the write engine too, which drops the MSIs it holds
  always @(posedge clk) begin
    if (!rst_n || !unit_rst_n) begin
      wr_irq_ack_valid <= 1'b0;
      msi_pending.delete();
      foreach (msi_in_flight[ring]) msi_in_flight[ring] = 0;
    end else begin
      wr_irq_ack_valid <= 1'b0;
      foreach (msi_pending[index]) begin
        ring_t ring;
        ring = msi_pending[index].ring;
        if (reg_fe_ring_reset[ring] || fe_request_q[ring] || fe_irq_ring_reset[ring]) begin
          msi_pending[index].before_reset = 1'b1;
        end
      end
      if (irq_wr_line_valid && wr_irq_line_ready) begin
        pending_t entry;
        int       ring;
        logic [31:0] word;
        addr_t address;
        ring = int'(irq_wr_line.ring);
        address = reg_fe_ring_cfg[ring].msi_address;
        word = irq_wr_line.data[address[5:2]*32+:32];
        if (irq_wr_line.kind != WR_KIND_MSI) fail("MSI line of the wrong kind");
        if (irq_wr_line.address != {address[47:6], 6'b0}) fail("MSI line address");
        if (irq_wr_line.strobe != (64'hF << {address[5:2], 2'b00})) fail("MSI strobe");
        if (word != reg_fe_ring_cfg[ring].msi_data) fail("MSI data");
        if (!reg_fe_ring_cfg[ring].msi_enable) fail("MSI sent while disabled");
        if (msi_in_flight[ring] != 0) fail($sformatf("second MSI in flight on ring %0d", ring));
        msi_in_flight[ring]++;
        msi_count[ring]++;
        entry.ring = irq_wr_line.ring;
        entry.due  = cycle + ack_delay;
        entry.before_reset = 1'b0;
        msi_pending.push_back(entry);
      end
      if (msi_pending.size() != 0 && msi_pending[0].due <= cycle && !ack_hold) begin
        pending_t done;
        done = msi_pending.pop_front();
        msi_in_flight[done.ring]--;
        wr_irq_ack_valid <= 1'b1;
        wr_irq_ack.kind  <= WR_KIND_MSI;
        wr_irq_ack.ring  <= done.ring;
        wr_irq_ack.error <= ack_error;
        wr_irq_ack.soft_late <= ack_soft_late;
        wr_irq_ack_before_reset <= done.before_reset;
      end
    end
  end

  // No MSI line is offered after a ring reset or a soft reset has been
  // answered and before it has ended
  logic line_valid_prev = 1'b0;
  bit   hold_prev = 1'b0;
  bit   quiet_prev [NUM_RINGS];

  always @(posedge clk) begin
    if (rst_n && irq_wr_line_valid && !line_valid_prev) begin
      if (hold_prev) fail("MSI line offered during a soft reset");
      if (quiet_prev[irq_wr_line.ring]) begin
        fail($sformatf("MSI line of ring %0d offered during its ring reset", irq_wr_line.ring));
      end
    end
    line_valid_prev = irq_wr_line_valid;
    hold_prev       = reg_irq_soft_hold;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      quiet_prev[ring] = reg_fe_ring_reset[ring] || fe_request_q[ring] || fe_irq_ring_reset[ring];
    end
  end

  // No MSI line is presented while the ring reset of its ring is in progress,
  // and none is taken before a flag of its ring has been set since that reset.
  // A line presented and not taken in the cycle before its ring's reset pulse
  // is counted, to show that the random runs reach the case.
  bit          flag_since_reset [NUM_RINGS];
  int unsigned held_resets = 0;
  bit          held_prev = 1'b0;
  ring_t       held_ring_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (flag_since_reset[ring]) flag_since_reset[ring] = 1'b0;
      held_prev = 1'b0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (reg_fe_ring_reset[ring] || fe_request_q[ring] || fe_irq_ring_reset[ring]) begin
          if (irq_wr_line_valid && irq_wr_line.ring == ring_t'(ring)) begin
            fail($sformatf("MSI line of ring %0d presented while its ring reset is in progress",
                           ring));
          end
          flag_since_reset[ring] = 1'b0;
        end else if (irq_reg_flags[ring] != '0) begin
          flag_since_reset[ring] = 1'b1;
        end
      end
      if (irq_wr_line_valid && wr_irq_line_ready && !flag_since_reset[irq_wr_line.ring]) begin
        fail($sformatf("MSI of ring %0d taken with no flag of the ring since its last reset",
                       irq_wr_line.ring));
      end
      if (held_prev && reg_fe_ring_reset[held_ring_prev]) held_resets++;
      held_prev      = irq_wr_line_valid && !wr_irq_line_ready;
      held_ring_prev = irq_wr_line.ring;
    end
  end

  // The busy output names the ring of the line held for the write engine. A
  // line that is not presented is held only in the cycle its ring reset drops it.
  always @(posedge clk) begin
    if (rst_n && unit_rst_n) begin
      logic [NUM_RINGS-1:0] line_ring;
      line_ring = NUM_RINGS'(1) << irq_wr_line.ring;
      if (irq_wr_line_valid && irq_fe_ring_busy != line_ring) begin
        fail($sformatf("irq_fe_ring_busy %b with a line of ring %0d presented", irq_fe_ring_busy,
                       irq_wr_line.ring));
      end
      if (!irq_wr_line_valid && irq_fe_ring_busy != '0 &&
          (irq_fe_ring_busy != line_ring || !(reg_fe_ring_reset[irq_wr_line.ring] ||
           fe_request_q[irq_wr_line.ring] || fe_irq_ring_reset[irq_wr_line.ring]))) begin
        fail($sformatf("irq_fe_ring_busy %b with no line presented", irq_fe_ring_busy));
      end
    end
  end

  // An MSI line never comes before a flag condition that caused it
  always @(posedge clk) begin
    if (rst_n && irq_wr_line_valid && !irq_ring[irq_wr_line.ring] &&
        last_event_cycle[irq_wr_line.ring] == 0) begin
      fail("MSI before any status event of its ring");
    end
    if (rst_n && fe_irq_event_valid) last_event_cycle[fe_irq_event.ring] = cycle;
  end

  // ==========================================================================
  // STIMULUS HELPERS
  // ==========================================================================
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic send_event(input int ring, input bit ioc, input bit error);
    @(posedge clk);
    fe_irq_event_valid <= 1'b1;
    fe_irq_event.ring  <= ring_t'(ring);
    fe_irq_event.ioc   <= ioc;
    fe_irq_event.error <= error;
    @(posedge clk);
    fe_irq_event_valid <= 1'b0;
  endtask

  // As from the register block: a pulse for the write, with the ones it clears
  task automatic irq_status_write(input int ring, input logic [1:0] bits);
    @(posedge clk);
    reg_irq_write[ring] <= 1'b1;
    reg_irq_clear[ring] <= bits;
    @(posedge clk);
    reg_irq_write[ring] <= 1'b0;
    reg_irq_clear[ring] <= '0;
  endtask

  task automatic ring_reset(input int ring);
    @(posedge clk);
    reg_fe_ring_reset[ring] <= 1'b1;
    @(posedge clk);
    reg_fe_ring_reset[ring] <= 1'b0;
  endtask

  // As at the top: the hold from the answer of the CONTROL write, the unit
  // reset in the middle of it once the engine has drained, and the hold ending
  // after the unit reset
  task automatic soft_reset();
    @(posedge clk);
    reg_irq_soft_hold <= 1'b1;
    wait_cycles(10);
    unit_rst_n <= 1'b0;
    wait_cycles(8);
    unit_rst_n <= 1'b1;
    wait_cycles(12);
    reg_irq_soft_hold <= 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_flags(input int ring, input logic [1:0] flags, input string what);
    if (irq_reg_flags[ring] != flags) begin
      fail($sformatf("%s: ring %0d flags %b, expected %b", what, ring, irq_reg_flags[ring],
                     flags));
    end
  endtask

  task automatic wait_msi_idle();
    while (msi_pending.size() != 0 || irq_wr_line_valid) @(posedge clk);
    wait_cycles(5);
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_coalesce();
    reg_fe_ring_cfg[2].coalesce_count <= 8'd4;
    reg_fe_ring_cfg[2].irq_mask <= 2'b11;
    for (int index = 0; index < 3; index++) send_event(2, 1'b0, 1'b0);
    wait_cycles(2);
    expect_flags(2, 2'b00, "three of four completions");
    send_event(2, 1'b0, 1'b0);
    wait_cycles(1);
    expect_flags(2, 2'b01, "fourth completion");
    irq_status_write(2, 2'b01);
    wait_cycles(1);
    // The count restarted with the flag
    for (int index = 0; index < 3; index++) send_event(2, 1'b0, 1'b0);
    wait_cycles(2);
    expect_flags(2, 2'b00, "count cleared by the flag");
    send_event(2, 1'b1, 1'b0);
    wait_cycles(1);
    expect_flags(2, 2'b01, "IOC sets at once");

    // Thresholds 0 and 1 flag every completion
    for (int threshold = 0; threshold < 2; threshold++) begin
      irq_status_write(2, 2'b11);
      reg_fe_ring_cfg[2].coalesce_count <= 8'(threshold);
      send_event(2, 1'b0, 1'b0);
      wait_cycles(1);
      expect_flags(2, 2'b01, $sformatf("threshold %0d", threshold));
    end
    irq_status_write(2, 2'b11);
    send_event(2, 1'b0, 1'b1);
    wait_cycles(1);
    expect_flags(2, 2'b10, "error sets at once");
  endtask

  task automatic test_watchdog();
    longint unsigned start;
    longint unsigned seen;
    reg_fe_ring_cfg[5].coalesce_count <= 8'd100;
    reg_fe_ring_cfg[5].watchdog <= 32'd50;
    send_event(5, 1'b0, 1'b0);
    start = cycle;
    while (irq_reg_flags[5][IRQ_COMPLETION] == 1'b0 && cycle < start + 200) @(posedge clk);
    seen = cycle - start;
    $display("watchdog: flag seen %0d cycles after the event cycle", seen);
    if (seen != 51) fail($sformatf("watchdog set the flag after %0d cycles, expected 51", seen));
    // Later completions while it runs do not restart it
    irq_status_write(5, 2'b01);
    send_event(5, 1'b0, 1'b0);
    start = cycle;
    wait_cycles(20);
    send_event(5, 1'b0, 1'b0);
    while (irq_reg_flags[5][IRQ_COMPLETION] == 1'b0 && cycle < start + 200) @(posedge clk);
    if (cycle - start != 51) fail("a later completion restarted the watchdog");
    // Setting the flag stops it, and 0 disables it
    irq_status_write(5, 2'b01);
    reg_fe_ring_cfg[5].watchdog <= 32'd0;
    send_event(5, 1'b0, 1'b0);
    wait_cycles(300);
    expect_flags(5, 2'b00, "disabled watchdog");
  endtask

  task automatic test_set_wins();
    reg_fe_ring_cfg[1].coalesce_count <= 8'd1;
    send_event(1, 1'b0, 1'b1);
    wait_cycles(1);
    @(posedge clk);
    fe_irq_event_valid <= 1'b1;
    fe_irq_event.ring  <= 3'd1;
    fe_irq_event.ioc   <= 1'b0;
    fe_irq_event.error <= 1'b1;
    reg_irq_write[1]   <= 1'b1;
    reg_irq_clear[1]   <= 2'b11;
    @(posedge clk);
    fe_irq_event_valid <= 1'b0;
    reg_irq_write[1]   <= 1'b0;
    reg_irq_clear[1]   <= '0;
    wait_cycles(1);
    expect_flags(1, 2'b10, "set against clear in the same cycle");
  endtask

  task automatic test_msi();
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      reg_fe_ring_cfg[ring].msi_enable     <= 1'b1;
      reg_fe_ring_cfg[ring].irq_mask       <= 2'b11;
      reg_fe_ring_cfg[ring].coalesce_count <= 8'd1;
      reg_fe_ring_cfg[ring].msi_address    <= 48'h0000_FEE0_0000 + 48'h1000 * ring + 4 * ring;
      reg_fe_ring_cfg[ring].msi_data       <= 32'hA5A5_0000 + ring;
    end
    wait_cycles(2);
    if (irq_wr_line_valid) fail("MSI with no event");

    // One MSI on the rising edge, none while the condition stays up
    send_event(3, 1'b1, 1'b0);
    wait_msi_idle();
    if (msi_count[3] != 1) fail($sformatf("ring 3 sent %0d MSIs, expected 1", msi_count[3]));
    send_event(3, 1'b1, 1'b0);
    wait_msi_idle();
    if (msi_count[3] != 1) fail("MSI without a rising edge");

    // A clear that leaves ERROR set fires again
    send_event(3, 1'b0, 1'b1);
    wait_msi_idle();
    irq_status_write(3, 2'b01);
    wait_msi_idle();
    if (msi_count[3] != 2) fail($sformatf("re-fire after W1C: %0d MSIs, expected 2", msi_count[3]));
    irq_status_write(3, 2'b10);
    wait_msi_idle();
    if (msi_count[3] != 2) fail("MSI after a clear that left nothing set");

    // A second request while one is in flight goes after its B
    ack_hold = 1'b1;
    send_event(4, 1'b1, 1'b0);
    wait_cycles(5);
    irq_status_write(4, 2'b01);
    send_event(4, 1'b0, 1'b1);
    wait_cycles(30);
    if (msi_count[4] != 1) fail("second MSI sent while the first was in flight");
    ack_hold = 1'b0;
    wait_msi_idle();
    if (msi_count[4] != 2) fail($sformatf("ring 4 sent %0d MSIs, expected 2", msi_count[4]));

    // A bad B on an MSI sets ERROR
    irq_status_write(6, 2'b11);
    ack_error = 1'b1;
    send_event(6, 1'b1, 1'b0);
    wait_msi_idle();
    ack_error = 1'b0;
    expect_flags(6, 2'b11, "bad MSI response");

    // Masked flags raise no MSI, unmasking one does
    reg_fe_ring_cfg[7].irq_mask <= 2'b00;
    send_event(7, 1'b1, 1'b0);
    wait_msi_idle();
    if (msi_count[7] != 0 || irq_ring[7]) fail("masked flag raised an interrupt");
    reg_fe_ring_cfg[7].irq_mask <= 2'b01;
    wait_msi_idle();
    if (msi_count[7] != 1 || !irq_ring[7]) fail("unmasking a set flag raised no MSI");
  endtask

  task automatic test_ring_reset();
    reg_fe_ring_cfg[0].msi_enable     <= 1'b1;
    reg_fe_ring_cfg[0].irq_mask       <= 2'b11;
    reg_fe_ring_cfg[0].coalesce_count <= 8'd3;
    reg_fe_ring_cfg[0].watchdog       <= 32'd40;
    reg_fe_ring_cfg[0].msi_address    <= 48'h0000_FEE0_0040;
    reg_fe_ring_cfg[0].msi_data       <= 32'h1234_5678;
    ack_hold = 1'b1;
    send_event(0, 1'b0, 1'b1);
    wait_cycles(10);
    irq_status_write(0, 2'b10);
    send_event(0, 1'b0, 1'b1);
    // Second MSI is pending behind the first; a completion is counted
    send_event(0, 1'b0, 1'b0);
    ring_reset(0);
    wait_cycles(1);
    expect_flags(0, 2'b00, "after ring reset");
    ack_hold = 1'b0;
    wait_cycles(100);
    expect_flags(0, 2'b00, "watchdog survived the ring reset");
    if (msi_count[0] != 1) fail($sformatf("pending MSI survived the ring reset: %0d", msi_count[0]));
    // Two completions after the reset do not reach the threshold of three
    send_event(0, 1'b0, 1'b0);
    send_event(0, 1'b0, 1'b0);
    wait_cycles(2);
    expect_flags(0, 2'b00, "count survived the ring reset");
  endtask

  // A ring reset whose register pulse comes a few cycles before or after an
  // event of the ring. Events up to two cycles after the pulse are those of
  // status responses that the front end took before the reset made the ring
  // quiet. None of them may leave a flag, an interrupt or an MSI behind.
  task automatic test_ring_reset_late();
    reg_fe_ring_cfg[0].msi_enable     <= 1'b1;
    reg_fe_ring_cfg[0].irq_mask       <= 2'b11;
    reg_fe_ring_cfg[0].coalesce_count <= 8'd0;
    reg_fe_ring_cfg[0].msi_address    <= 48'h0000_FEE0_0080;
    reg_fe_ring_cfg[0].msi_data       <= 32'h0BAD_F00D;
    for (int error = 0; error < 2; error++) begin
      for (int offset = -3; offset <= 2; offset++) begin
        wait_msi_idle();
        for (int step = 0; step < 20; step++) begin
          @(posedge clk);
          if (step >= 7 && irq_reg_flags[0] != 2'b00) begin
            fail($sformatf("event %0d cycles after the reset pulse left flags %b", offset,
                           irq_reg_flags[0]));
          end
          if (step >= 7 && irq_ring[0]) begin
            fail($sformatf("event %0d cycles after the reset pulse left irq_ring[0] high",
                           offset));
          end
          reg_fe_ring_reset[0] <= (step == 4);
          fe_irq_event_valid   <= (step == 4 + offset);
          fe_irq_event.ring    <= 3'd0;
          fe_irq_event.ioc     <= 1'b0;
          fe_irq_event.error   <= 1'(error);
        end
      end
    end
    $display("ring_reset_late: %0d MSIs sent, from events before the reset", msi_count[0]);
  endtask

  // An MSI line of ring r is held while the write engine is not ready, and r is
  // reset in the first cycle the line is held or DELAY cycles later. The line
  // is never written, ready may rise in the reset cycle itself, and the MSI of
  // ring o, requested a cycle after r's, goes out. A new flag of r after the
  // reset sends an MSI again, because the dropped line is no longer in flight.
  task automatic reset_held_line(input int r, input int o, input int delay, input bit ready_early);
    int unsigned sent_r;
    int unsigned sent_o;
    int          wait_count;
    string       what;
    what = $sformatf("ring %0d reset %0d cycles into its held MSI", r, delay);
    if (ready_early) what = {what, ", ready in the reset cycle"};
    wait_msi_idle();
    irq_status_write(r, 2'b11);
    irq_status_write(o, 2'b11);
    wait_msi_idle();
    sent_r = msi_count[r];
    sent_o = msi_count[o];
    ready_percent = 0;
    wait_cycles(2);

    @(posedge clk);
    fe_irq_event_valid <= 1'b1;
    fe_irq_event.ring  <= ring_t'(r);
    fe_irq_event.ioc   <= 1'b1;
    fe_irq_event.error <= 1'b0;
    @(posedge clk);
    fe_irq_event.ring <= ring_t'(o);
    @(posedge clk);
    fe_irq_event_valid <= 1'b0;

    // The line is loaded at the end of the cycle in which it is launched
    wait_count = 0;
    @(negedge clk);
    while (!u_dut.msi_launch[r] && wait_count < 20) begin
      @(negedge clk);
      wait_count++;
    end
    if (wait_count == 20) fail($sformatf("%s: the MSI was never launched", what));
    repeat (delay) @(negedge clk);
    if (delay != 0 && irq_fe_ring_busy != NUM_RINGS'(1) << r) begin
      fail($sformatf("%s: irq_fe_ring_busy %b before the reset", what, irq_fe_ring_busy));
    end
    if (ready_early) ready_percent = 100;
    @(posedge clk);
    reg_fe_ring_reset[r] <= 1'b1;
    @(negedge clk);
    if (irq_fe_ring_busy != NUM_RINGS'(1) << r || irq_wr_line_valid) begin
      fail($sformatf("%s: irq_fe_ring_busy %b, valid %b in the reset cycle", what,
                     irq_fe_ring_busy, irq_wr_line_valid));
    end
    @(posedge clk);
    reg_fe_ring_reset[r] <= 1'b0;
    @(negedge clk);
    if (irq_fe_ring_busy[r]) fail($sformatf("%s: irq_fe_ring_busy set after the reset", what));
    wait_cycles(20);
    ready_percent = 100;
    wait_msi_idle();
    if (msi_count[r] != sent_r) fail($sformatf("%s: the held MSI was written", what));
    if (msi_count[o] != sent_o + 1) begin
      fail($sformatf("%s: ring %0d sent %0d MSIs, expected 1", what, o, msi_count[o] - sent_o));
    end
    expect_flags(r, 2'b00, what);

    send_event(r, 1'b1, 1'b0);
    wait_msi_idle();
    if (msi_count[r] != sent_r + 1) begin
      fail($sformatf("%s: %0d MSIs after a new flag, expected 1", what, msi_count[r] - sent_r));
    end
  endtask

  // The held line belongs to ring o and ring r is pending behind it when r is
  // reset. The line of o is still written, and r's MSI is not.
  task automatic reset_behind_held_line(input int r, input int o);
    int unsigned sent_r;
    int unsigned sent_o;
    string       what;
    what = $sformatf("ring %0d reset behind the held MSI of ring %0d", r, o);
    wait_msi_idle();
    irq_status_write(r, 2'b11);
    irq_status_write(o, 2'b11);
    wait_msi_idle();
    sent_r = msi_count[r];
    sent_o = msi_count[o];
    ready_percent = 0;
    wait_cycles(2);
    send_event(o, 1'b1, 1'b0);
    send_event(r, 1'b1, 1'b0);
    wait_cycles(6);
    if (!irq_wr_line_valid || irq_wr_line.ring != ring_t'(o)) begin
      fail($sformatf("%s: no line of ring %0d held", what, o));
    end
    ring_reset(r);
    wait_cycles(20);
    ready_percent = 100;
    wait_msi_idle();
    if (msi_count[o] != sent_o + 1) fail($sformatf("%s: the held MSI was not written", what));
    if (msi_count[r] != sent_r) fail($sformatf("%s: the pending MSI was written", what));
  endtask

  task automatic test_ring_reset_held();
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      reg_fe_ring_cfg[ring].msi_enable     <= 1'b1;
      reg_fe_ring_cfg[ring].irq_mask       <= 2'b11;
      reg_fe_ring_cfg[ring].coalesce_count <= 8'd1;
      reg_fe_ring_cfg[ring].msi_address    <= 48'h0000_FEE0_0000 + 48'h1000 * ring + 4 * ring;
      reg_fe_ring_cfg[ring].msi_data       <= 32'h5A5A_0000 + ring;
    end
    wait_cycles(2);
    for (int delay = 0; delay < 4; delay++) begin
      for (int ready_early = 0; ready_early < 2; ready_early++) begin
        automatic int r = (2 * delay + ready_early) % NUM_RINGS;
        reset_held_line(r, (r + 3) % NUM_RINGS, delay + (delay == 3 ? 7 : 0), 1'(ready_early));
      end
    end
    reset_behind_held_line(2, 6);
    reset_behind_held_line(7, 0);
  endtask

  // Cycle of each ring's last MSI response and last reset pulse
  longint unsigned ack_cycle [NUM_RINGS];
  longint unsigned reset_cycle [NUM_RINGS];

  always @(posedge clk) begin
    if (wr_irq_ack_valid) ack_cycle[wr_irq_ack.ring] = cycle;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (reg_fe_ring_reset[ring]) reset_cycle[ring] = cycle;
    end
  end

  // An MSI of ring r is taken and its response held, the flags of r are
  // cleared, and the response comes back with an error DELAY cycles after the
  // reset pulse of ring RESET_RING (none if negative). A reset of r leaves no
  // flag and sends no MSI. Without one, ERROR is set and sends an MSI. With
  // EVENT_AFTER, an IOC completion of r follows the reset, and its MSI waits
  // for the response and then goes out.
  task automatic late_bad_ack(input int r, input int reset_ring, input int delay,
                              input bit event_after);
    int unsigned sent_r;
    int          wait_count;
    int unsigned expected_msis;
    logic [1:0]  expected_flags;
    longint      response_cycle;
    int unsigned late_before;
    bit          late;
    string       what;
    if (reset_ring < 0) what = $sformatf("error response of ring %0d with no reset", r);
    else begin
      what = $sformatf("error response of ring %0d %0d cycles after the reset of ring %0d", r,
                       delay, reset_ring);
    end
    if (event_after) what = {what, ", completion after the reset"};
    wait_msi_idle();
    irq_status_write(r, 2'b11);
    wait_msi_idle();
    sent_r   = msi_count[r];
    ack_hold = 1'b1;
    send_event(r, 1'b1, 1'b0);
    wait_count = 0;
    while (msi_in_flight[r] == 0 && wait_count < 20) begin
      @(posedge clk);
      wait_count++;
    end
    if (msi_in_flight[r] == 0) fail($sformatf("%s: the MSI was never taken", what));
    wait_cycles(ack_delay + 2);
    irq_status_write(r, 2'b11);
    wait_cycles(2);
    ack_error   = 1'b1;
    late_before = late_error_acks;

    // Step 0 is the reset pulse, and the response is released so that it
    // arrives in step DELAY
    for (int step = -1; step <= 3 || step < delay; step++) begin
      @(negedge clk);
      if (reset_ring >= 0) reg_fe_ring_reset[reset_ring] <= (step == 0);
      fe_irq_event_valid <= event_after && step == 3;
      fe_irq_event.ring  <= ring_t'(r);
      fe_irq_event.ioc   <= 1'b1;
      fe_irq_event.error <= 1'b0;
      if (step == delay - 1) ack_hold = 1'b0;
    end
    wait_cycles(3);
    ack_error = 1'b0;
    response_cycle = longint'(ack_cycle[r]);
    wait_cycles(40);
    wait_msi_idle();

    if (reset_ring >= 0 && response_cycle != longint'(reset_cycle[reset_ring]) + delay) begin
      fail($sformatf("%s: the response came %0d cycles after the reset", what,
                     response_cycle - longint'(reset_cycle[reset_ring])));
    end
    // The ring reset lasts three cycles in this bench, from the pulse to the
    // front end's reset
    late = reset_ring == r && delay >= 3;
    if (late_error_acks - late_before != int'(late)) begin
      fail($sformatf("%s: the reference took %0d responses as late, expected %0d", what,
                     late_error_acks - late_before, late));
    end
    if (reset_ring == r) begin
      expected_flags = event_after ? 2'b01 : 2'b00;
      expected_msis  = event_after ? 2 : 1;
    end else begin
      expected_flags = 2'b10;
      expected_msis  = 2;
    end
    expect_flags(r, expected_flags, what);
    if (irq_ring[r] != (expected_flags != 2'b00)) begin
      fail($sformatf("%s: irq_ring %b", what, irq_ring[r]));
    end
    if (msi_count[r] - sent_r != expected_msis) begin
      fail($sformatf("%s: %0d MSIs, expected %0d", what, msi_count[r] - sent_r, expected_msis));
    end
  endtask

  task automatic test_ring_reset_bad_ack();
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      reg_fe_ring_cfg[ring].msi_enable     <= 1'b1;
      reg_fe_ring_cfg[ring].irq_mask       <= 2'b11;
      reg_fe_ring_cfg[ring].coalesce_count <= 8'd1;
      reg_fe_ring_cfg[ring].msi_address    <= 48'h0000_FEE0_0000 + 48'h1000 * ring + 8 * ring;
      reg_fe_ring_cfg[ring].msi_data       <= 32'hC3C3_0000 + ring;
    end
    wait_cycles(2);
    for (int delay = 0; delay <= 20; delay++) begin
      automatic int r = delay % NUM_RINGS;
      late_bad_ack(r, r, delay, 1'b0);
      late_bad_ack(r, -1, delay, 1'b0);
      late_bad_ack(r, (r + 5) % NUM_RINGS, delay, 1'b0);
      if (delay >= 5) late_bad_ack(r, r, delay, 1'b1);
    end
    $display("ring_reset_bad_ack: %0d error responses after a reset of their ring",
             late_error_acks);
  endtask

  // Coalescing count, watchdog and MSI state across a soft reset, which keeps
  // only the flags
  task automatic test_soft_reset();
    int unsigned watchdog;
    int unsigned sent;

    // Count
    reg_fe_ring_cfg[0].coalesce_count <= 8'd2;
    reg_fe_ring_cfg[0].irq_mask       <= 2'b11;
    send_event(0, 1'b0, 1'b0);
    wait_cycles(2);
    expect_flags(0, 2'b00, "first of two completions");
    soft_reset();
    send_event(0, 1'b0, 1'b0);
    wait_cycles(2);
    expect_flags(0, 2'b00, "count survived the soft reset");

    // Watchdog
    watchdog = $urandom_range(3000, 500);
    reg_fe_ring_cfg[1].coalesce_count <= 8'd8;
    reg_fe_ring_cfg[1].watchdog       <= 32'(watchdog);
    reg_fe_ring_cfg[1].irq_mask       <= 2'b11;
    reg_fe_ring_cfg[1].msi_enable     <= 1'b1;
    reg_fe_ring_cfg[1].msi_address    <= 48'h0000_FEE0_1000;
    reg_fe_ring_cfg[1].msi_data       <= 32'h0000_0001;
    send_event(1, 1'b0, 1'b0);
    wait_cycles(20);
    soft_reset();
    wait_cycles(watchdog + 200);
    expect_flags(1, 2'b00, $sformatf("watchdog of %0d survived the soft reset", watchdog));
    if (msi_count[1] != 0) fail($sformatf("ring 1 sent %0d MSIs after the soft reset",
                                          msi_count[1]));

    // An MSI in flight and one pending behind it. The flags stay, and the
    // next rising edge sends an MSI, because the one in flight was dropped.
    reg_fe_ring_cfg[2].irq_mask    <= 2'b11;
    reg_fe_ring_cfg[2].msi_enable  <= 1'b1;
    reg_fe_ring_cfg[2].msi_address <= 48'h0000_FEE0_2004;
    reg_fe_ring_cfg[2].msi_data    <= 32'h0000_0002;
    ack_hold = 1'b1;
    send_event(2, 1'b1, 1'b0);
    wait_cycles(20);
    irq_status_write(2, 2'b01);
    send_event(2, 1'b0, 1'b1);
    wait_cycles(20);
    if (msi_count[2] != 1) fail($sformatf("ring 2 sent %0d MSIs, expected 1", msi_count[2]));
    soft_reset();
    ack_hold = 1'b0;
    wait_cycles(50);
    expect_flags(2, 2'b10, "flags across the soft reset");
    if (msi_count[2] != 1) fail("the pending MSI was sent after the soft reset");
    irq_status_write(2, 2'b10);
    send_event(2, 1'b1, 1'b0);
    wait_msi_idle();
    if (msi_count[2] != 2) fail("no MSI after the soft reset, the one in flight survived it");

    // An MSI line not yet taken is dropped
    reg_fe_ring_cfg[3].irq_mask    <= 2'b11;
    reg_fe_ring_cfg[3].msi_enable  <= 1'b1;
    reg_fe_ring_cfg[3].msi_address <= 48'h0000_FEE0_3008;
    reg_fe_ring_cfg[3].msi_data    <= 32'h0000_0003;
    ready_percent = 0;
    send_event(3, 1'b1, 1'b0);
    wait_cycles(10);
    if (!irq_wr_line_valid) fail("ring 3 offered no MSI line");
    soft_reset();
    ready_percent = 100;
    wait_cycles(50);
    if (msi_count[3] != 0) fail("an MSI line offered before the soft reset was sent after it");
    expect_flags(3, 2'b01, "ring 3 flags across the soft reset");

    // Events during the soft reset set their flags, and a clear still acts
    reg_fe_ring_cfg[4].irq_mask <= 2'b11;
    @(posedge clk);
    reg_irq_soft_hold <= 1'b1;
    send_event(4, 1'b1, 1'b0);
    send_event(4, 1'b0, 1'b1);
    irq_status_write(3, 2'b01);
    wait_cycles(4);
    reg_irq_soft_hold <= 1'b0;
    wait_cycles(4);
    expect_flags(4, 2'b11, "events during the soft reset");
    expect_flags(3, 2'b00, "clear during the soft reset");
    sent = msi_count.sum();
    $display("soft_reset: %0d MSIs sent", sent);
  endtask

  task automatic expect_msis(input int ring, input int unsigned start, input int unsigned count,
                             input string what);
    if (msi_count[ring] - start != count) begin
      fail($sformatf("%s: ring %0d sent %0d MSIs, expected %0d", what, ring,
                     msi_count[ring] - start, count));
    end
  endtask

  // A request is made a cycle after the write or event that causes it and
  // launched a cycle later, before which wait_msi_idle() sees nothing
  task automatic settle_msis();
    wait_cycles(3);
    wait_msi_idle();
  endtask

  task automatic enable_msi(input int ring, input logic [1:0] mask, input logic [7:0] coalesce);
    reg_fe_ring_cfg[ring].msi_enable     <= 1'b1;
    reg_fe_ring_cfg[ring].irq_mask       <= mask;
    reg_fe_ring_cfg[ring].coalesce_count <= coalesce;
    reg_fe_ring_cfg[ring].msi_address    <= 48'h0000_FEE0_0000 + 48'h1000 * ring + 12 * ring;
    reg_fe_ring_cfg[ring].msi_data       <= 32'h6E6E_0000 + ring;
  endtask

  // The soft reset's hold with the unit reset inside it, as in soft_reset(),
  // without its first cycle
  task automatic finish_soft_reset();
    wait_cycles(9);
    unit_rst_n <= 1'b0;
    wait_cycles(8);
    unit_rst_n <= 1'b1;
    wait_cycles(12);
    reg_irq_soft_hold <= 1'b0;
    @(posedge clk);
  endtask

  // IRQ_STATUS writes that clear nothing, or only a flag that is not set,
  // each send one MSI while an unmasked flag stays set, and none once no
  // unmasked flag is left
  task automatic test_irq_write_msi();
    int unsigned sent;
    enable_msi(3, 2'b11, 8'd1);
    wait_cycles(2);
    sent = msi_count[3];

    irq_status_write(3, 2'b00);
    settle_msis();
    expect_msis(3, sent, 0, "write of 0 with no flag set");
    send_event(3, 1'b1, 1'b0);
    settle_msis();
    expect_msis(3, sent, 1, "COMPLETION set");
    irq_status_write(3, 2'b00);
    settle_msis();
    expect_msis(3, sent, 2, "write of 0 with COMPLETION set");
    irq_status_write(3, 2'b10);
    settle_msis();
    expect_msis(3, sent, 3, "write clearing the clear ERROR flag");
    expect_flags(3, 2'b01, "writes that clear nothing");

    // Writes made while an MSI is in flight merge into one MSI after it
    ack_hold = 1'b1;
    irq_status_write(3, 2'b00);
    wait_cycles(6);
    if (msi_in_flight[3] == 0) fail("the MSI of a write of 0 was not taken");
    irq_status_write(3, 2'b10);
    irq_status_write(3, 2'b00);
    wait_cycles(20);
    expect_msis(3, sent, 4, "writes while an MSI is in flight");
    ack_hold = 1'b0;
    settle_msis();
    expect_msis(3, sent, 5, "writes after an MSI in flight");

    // Only a masked flag left
    send_event(3, 1'b0, 1'b1);
    settle_msis();
    expect_msis(3, sent, 5, "ERROR set beside COMPLETION");
    reg_fe_ring_cfg[3].irq_mask <= 2'b01;
    irq_status_write(3, 2'b01);
    settle_msis();
    expect_msis(3, sent, 5, "write leaving only a masked flag");
    irq_status_write(3, 2'b00);
    settle_msis();
    expect_msis(3, sent, 5, "write of 0 with only a masked flag");
    expect_flags(3, 2'b10, "masked ERROR");

    // Nothing left at all
    irq_status_write(3, 2'b10);
    irq_status_write(3, 2'b00);
    settle_msis();
    expect_msis(3, sent, 5, "writes with no flag left");

    // MSI_ENABLE low
    reg_fe_ring_cfg[3].irq_mask   <= 2'b11;
    reg_fe_ring_cfg[3].msi_enable <= 1'b0;
    send_event(3, 1'b1, 1'b0);
    irq_status_write(3, 2'b00);
    settle_msis();
    expect_msis(3, sent, 5, "write of 0 with MSI_ENABLE low");
    $display("irq_write_msi: %0d MSIs of ring 3 for %0d requests", msi_count[3] - sent,
             model_requests[3]);
  endtask

  // Events that reach the controller in the soft reset hold, before and after
  // the unit reset, set their flags. No MSI is sent for them in the hold or
  // after it, and a later write of 0 sends one.
  task automatic test_soft_hold_events();
    int unsigned sent [NUM_RINGS];
    for (int ring = 4; ring < 8; ring++) begin
      enable_msi(ring, 2'b11, (ring == 7) ? 8'd4 : 8'd1);
    end
    wait_cycles(2);
    foreach (sent[ring]) sent[ring] = msi_count[ring];

    @(posedge clk);
    reg_irq_soft_hold <= 1'b1;
    wait_cycles(2);
    send_event(4, 1'b1, 1'b0);
    wait_cycles(1);
    expect_flags(4, 2'b01, "IOC completion in the hold");
    send_event(4, 1'b0, 1'b1);
    send_event(5, 1'b0, 1'b0);
    send_event(7, 1'b0, 1'b0);
    wait_cycles(1);
    expect_flags(4, 2'b11, "error in the hold");
    expect_flags(5, 2'b01, "completion at COALESCE 1 in the hold");
    expect_flags(7, 2'b00, "completion under COALESCE 4 in the hold");
    unit_rst_n <= 1'b0;
    wait_cycles(3);
    send_event(6, 1'b0, 1'b1);
    wait_cycles(5);
    unit_rst_n <= 1'b1;
    wait_cycles(4);
    send_event(6, 1'b1, 1'b0);
    wait_cycles(6);
    expect_flags(6, 2'b11, "events in and after the unit reset");
    for (int ring = 4; ring < 8; ring++) expect_msis(ring, sent[ring], 0, "in the hold");
    reg_irq_soft_hold <= 1'b0;
    @(posedge clk);

    // The count was dropped with the hold, so three more are needed
    send_event(7, 1'b0, 1'b0);
    send_event(7, 1'b0, 1'b0);
    send_event(7, 1'b0, 1'b0);
    wait_cycles(50);
    expect_flags(7, 2'b00, "count after the hold");
    for (int ring = 4; ring < 8; ring++) expect_msis(ring, sent[ring], 0, "after the hold");
    for (int ring = 4; ring < 7; ring++) begin
      if (!irq_ring[ring]) fail($sformatf("irq_ring[%0d] low with flags set in the hold", ring));
    end

    irq_status_write(4, 2'b00);
    irq_status_write(6, 2'b01);
    settle_msis();
    expect_msis(4, sent[4], 1, "write of 0 after the hold");
    expect_msis(5, sent[5], 0, "no write after the hold");
    expect_msis(6, sent[6], 1, "write leaving ERROR after the hold");
    send_event(7, 1'b0, 1'b0);
    settle_msis();
    expect_flags(7, 2'b01, "fourth completion after the hold");
    expect_msis(7, sent[7], 1, "COMPLETION after the hold");
  endtask

  // The error response of an MSI taken before the soft reset arrives in its
  // hold. Unmarked, it sets ERROR, and marked as taken after the soft reset's
  // answer, it sets nothing. Neither sends an MSI.
  task automatic test_soft_hold_msi_ack();
    for (int late = 0; late < 2; late++) begin
      int          r;
      int unsigned sent;
      int unsigned unmarked_before;
      int unsigned marked_before;
      int          wait_count;
      string       what;
      r    = 2 + late;
      if (late) what = "marked error response in the hold";
      else what = "unmarked error response in the hold";
      enable_msi(r, 2'b11, 8'd1);
      wait_cycles(2);
      sent = msi_count[r];
      ack_hold = 1'b1;
      send_event(r, 1'b1, 1'b0);
      wait_count = 0;
      while (msi_in_flight[r] == 0 && wait_count < 20) begin
        @(posedge clk);
        wait_count++;
      end
      if (msi_in_flight[r] == 0) fail($sformatf("%s: the MSI was never taken", what));
      wait_cycles(ack_delay + 2);
      irq_status_write(r, 2'b01);
      wait_cycles(2);
      expect_flags(r, 2'b00, what);
      unmarked_before = hold_error_acks;
      marked_before   = soft_late_acks;

      @(posedge clk);
      reg_irq_soft_hold <= 1'b1;
      ack_error     = 1'b1;
      ack_soft_late = 1'(late);
      wait_cycles(2);
      ack_hold = 1'b0;
      wait_cycles(5);
      ack_error     = 1'b0;
      ack_soft_late = 1'b0;
      if (msi_in_flight[r] != 0) fail($sformatf("%s: no response came", what));
      if (hold_error_acks - unmarked_before != (late ? 0 : 1) ||
          soft_late_acks - marked_before != (late ? 1 : 0)) begin
        fail($sformatf("%s: %0d unmarked and %0d marked error responses seen", what,
                       hold_error_acks - unmarked_before, soft_late_acks - marked_before));
      end
      expect_flags(r, late ? 2'b00 : 2'b10, what);
      finish_soft_reset();
      wait_cycles(50);
      expect_flags(r, late ? 2'b00 : 2'b10, {what, ", after the hold"});
      expect_msis(r, sent, 1, what);
    end
  endtask

  // The watchdog of a counted completion expires STEP cycles after the hold
  // starts, or before it for a negative STEP. Only an expiry before the hold
  // sets COMPLETION.
  task automatic test_soft_hold_watchdog();
    int unsigned watchdog = 40;
    enable_msi(1, 2'b11, 8'd8);
    reg_fe_ring_cfg[1].watchdog <= 32'(watchdog);
    wait_cycles(2);
    for (int step = -3; step <= 3; step++) begin
      longint deadline;
      string  what;
      what = $sformatf("watchdog expiring %0d cycles into the hold", step);
      settle_msis();
      irq_status_write(1, 2'b11);
      send_event(1, 1'b0, 1'b0);
      wait_cycles(2);
      deadline = model_deadline[1];
      if (deadline < 0) begin
        fail($sformatf("%s: the reference runs no watchdog", what));
        continue;
      end
      // The hold is driven here and first seen at the next edge
      while (longint'(cycle) < deadline - 1 - step) @(posedge clk);
      reg_irq_soft_hold <= 1'b1;
      finish_soft_reset();
      wait_cycles(watchdog + 20);
      expect_flags(1, (step < 0) ? 2'b01 : 2'b00, what);
    end
  endtask

  // Random events, clears and resets against the reference flags. READY is the
  // write engine's ready percentage and RESET_ODDS the odds, one in that many,
  // of a ring reset of each ring in a cycle. LONG_ACKS gives each MSI a
  // response delay of 2 to 100 cycles, so more responses come after a reset.
  task automatic test_random(input int unsigned ready, input int unsigned reset_odds,
                             input bit long_acks);
    int unsigned soft_step = 0;
    int unsigned soft_resets = 0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      reg_fe_ring_cfg[ring].coalesce_count <= 8'($urandom_range(5));
      reg_fe_ring_cfg[ring].watchdog       <= ($urandom_range(3) == 0) ? 32'd0 :
          32'($urandom_range(60, 1));
      reg_fe_ring_cfg[ring].irq_mask       <= 2'($urandom);
      reg_fe_ring_cfg[ring].msi_enable     <= 1'($urandom);
      reg_fe_ring_cfg[ring].msi_address    <= 48'h0000_FEE0_0000 + 4 * $urandom_range(15);
      reg_fe_ring_cfg[ring].msi_data       <= $urandom;
    end
    ready_percent = ready;
    for (int step = 0; step < 20000; step++) begin
      @(posedge clk);
      // Soft resets, each a hold of 30 cycles with the unit reset inside it
      if (soft_step == 0 && $urandom_range(1999) == 0) soft_step = 30;
      if (soft_step != 0) begin
        soft_step--;
        soft_resets += (soft_step == 0);
      end
      reg_irq_soft_hold <= (soft_step != 0);
      unit_rst_n        <= !(soft_step inside {[12 : 19]});
      fe_irq_event_valid <= ($urandom_range(3) == 0);
      fe_irq_event.ring  <= ring_t'($urandom);
      fe_irq_event.ioc   <= ($urandom_range(5) == 0);
      fe_irq_event.error <= ($urandom_range(9) == 0);
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        bit written;
        written = ($urandom_range(15) == 0);
        reg_irq_write[ring]     <= written;
        reg_irq_clear[ring]     <= written ? 2'($urandom) : 2'b00;
        reg_fe_ring_reset[ring] <= ($urandom_range(reset_odds - 1) == 0);
      end
      ack_error = ($urandom_range(7) == 0);
      ack_soft_late = (soft_step != 0) && ($urandom_range(1) == 0);
      if (long_acks) ack_delay = $urandom_range(100, 2);
    end
    ack_delay = 10;
    @(posedge clk);
    fe_irq_event_valid <= 1'b0;
    reg_irq_write      <= '0;
    reg_irq_clear      <= '0;
    reg_fe_ring_reset  <= '0;
    reg_irq_soft_hold  <= 1'b0;
    unit_rst_n         <= 1'b1;
    ack_error     = 1'b0;
    ack_soft_late = 1'b0;
    wait_msi_idle();
    $display("random: %0d MSIs sent, %0d soft resets, %0d held lines met a reset of their ring",
             msi_count.sum(), soft_resets, held_resets);
    $display("random: %0d error responses came after a reset of their ring", late_error_acks);
    $display("random: %0d unmarked and %0d marked error responses in soft reset holds",
             hold_error_acks, soft_late_acks);
    if (soft_resets == 0) fail("no soft reset in the random run");
  endtask

  initial begin
    string mode;
    int unsigned seed;
    if (!$value$plusargs("mode=%s", mode)) mode = "coalesce";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n              = 1'b0;
    unit_rst_n         = 1'b0;
    reg_fe_ring_cfg    = '0;
    reg_irq_clear      = '0;
    reg_irq_write      = '0;
    reg_fe_ring_reset  = '0;
    reg_irq_soft_hold  = 1'b0;
    fe_irq_event_valid = 1'b0;
    fe_irq_event       = '0;
    wr_irq_ack         = '0;
    foreach (msi_count[ring]) begin
      msi_count[ring]        = 0;
      msi_in_flight[ring]    = 0;
      last_event_cycle[ring] = 0;
      ack_cycle[ring]        = 0;
      reset_cycle[ring]      = 0;
      model_requests[ring]   = 0;
    end
    wait_cycles(5);
    rst_n      <= 1'b1;
    unit_rst_n <= 1'b1;
    wait_cycles(3);

    case (mode)
      "coalesce":   test_coalesce();
      "watchdog":   test_watchdog();
      "set_wins":   test_set_wins();
      "msi":        test_msi();
      "ring_reset": test_ring_reset();
      "ring_reset_late": test_ring_reset_late();
      "soft_reset": test_soft_reset();
      "irq_write_msi": test_irq_write_msi();
      "soft_hold_events": test_soft_hold_events();
      "soft_hold_msi_ack": test_soft_hold_msi_ack();
      "soft_hold_watchdog": test_soft_hold_watchdog();
      "ring_reset_held": test_ring_reset_held();
      "ring_reset_bad_ack": test_ring_reset_bad_ack();
      "random":     test_random(60, 501, 1'b0);
      "random_held": begin
        test_random(15, 120, 1'b1);
        if (held_resets == 0) fail("no held MSI line met a reset of its ring");
        if (late_error_acks == 0) fail("no error response came after a reset of its ring");
      end
      default:      fail($sformatf("unknown mode %s", mode));
    endcase

    ack_hold      = 1'b0;
    ready_percent = 100;
    wait_msi_idle();
    check_requests_sent();
    wait_cycles(20);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

  // ==========================================================================
  // SOFT RESET LINES: CONSTANTS AND STATE
  // ==========================================================================
  localparam int unsigned SOFT_LINES_HOLD = 300;         // AWREADY low before the answer
  localparam int unsigned SOFT_LINES_HOLD_AFTER = 20;
  localparam int unsigned SOFT_LINES_SETTLE = 200;
  localparam int unsigned SOFT_LINES_READ_LATENCY = 40;
  localparam int unsigned SOFT_LINES_READ_ALLOWANCE = 4;  // cycles after the answer with ARREADY high
  localparam int unsigned SOFT_LINES_TAKEN = 2;           // lines of one kind held unpresented
  // Every response comes within 40 cycles here, so a soft reset still busy this long after the
  // manager port is released has hung
  localparam int unsigned SOFT_LINES_END_LIMIT = 2000;

  localparam int SOFT_LINES_DATA = 0;
  localparam int SOFT_LINES_STATUS = 1;
  localparam int SOFT_LINES_MSI = 2;
  localparam int SOFT_LINES_NONE = 3;

  // Write lines after the answer
  bit              soft_lines_counting = 1'b0;
  longint unsigned soft_lines_answer_cycle = 0;
  int              soft_lines_presented = SOFT_LINES_NONE;  // AW waiting in the answer cycle
  bit              soft_lines_w_waiting = 1'b0;             // W beat waiting in the answer cycle
  bit              soft_lines_w_exempt = 1'b0;              // that beat was taken
  longint unsigned soft_lines_w_exempt_line = 0;
  int unsigned     soft_lines_late[4] = '{default: 0};      // AWs taken after the answer, by kind
  int unsigned     soft_lines_late_msi[NUM_RINGS] = '{default: 0};
  bit              soft_lines_msi_out[NUM_RINGS] = '{default: 0};  // MSI without B at the answer
  int unsigned     soft_lines_strobed = 0;                  // later W beats with a strobe on
  longint unsigned soft_lines_strobed_line = 0;
  longint unsigned soft_lines_log[$];

  // Write addresses taken and not yet answered, for the MSIs in flight
  longint unsigned soft_lines_open_address[8][$];
  // Write addresses in order, for the line of each W beat
  longint unsigned soft_lines_aw_address[$];
  int unsigned     soft_lines_aw_beats[$];
  int unsigned     soft_lines_w_beat = 0;

  // Last data response ahead of a watched status line
  longint unsigned soft_lines_last_b = 0;
  longint unsigned soft_lines_watch = 0;
  longint unsigned soft_lines_watch_aw = 0;
  longint unsigned soft_lines_watch_b = 0;

  // Reads after the answer
  bit              soft_lines_reading = 1'b0;
  bit              soft_lines_ar_waiting = 1'b0;  // an AR was presented and not taken last cycle
  bit              soft_lines_ar_held = 1'b0;     // an AR waited in the answer cycle
  int unsigned     soft_lines_ar_high = 0;
  int unsigned     soft_lines_ar_allowed = 0;     // ARs first presented within the allowance
  int unsigned     soft_lines_ar_late = 0;
  longint unsigned soft_lines_ar_late_address = 0;
  int unsigned     soft_lines_ar_late_high = 0;
  longint unsigned soft_lines_ar_late_at = 0;

  // Ready schedules, in bench cycles
  bit              soft_lines_aw_scheduled = 1'b0;
  longint unsigned soft_lines_aw_low_from = 0;
  longint unsigned soft_lines_aw_low_until = 0;
  bit              soft_lines_ar_scheduled = 1'b0;
  longint unsigned soft_lines_ar_low_from = 0;
  longint unsigned soft_lines_ar_low_until = 0;
  int unsigned     soft_lines_ar_percent = 100;

  bit [511:0]      soft_lines_image[longint unsigned];
  longint unsigned soft_lines_end_worst = 0;       // release to SOFT_RESET_BUSY read clear

  // ==========================================================================
  // SOFT RESET LINES: PORT TRACKER
  // ==========================================================================
  // Kind of a write address, with the ring of a status or MSI line
  function automatic int soft_lines_kind(longint unsigned address, logic [7:0] length,
                                         output int ring);
    ring = -1;
    if (length != 0) return SOFT_LINES_DATA;
    if (u_monitor.descriptors.exists(address)) begin
      ring = int'(u_monitor.descriptors[address].ring);
      return SOFT_LINES_STATUS;
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (u_monitor.msi_enabled[r] && (u_monitor.msi_address[r] & ~64'h3F) == address) begin
        ring = r;
        return SOFT_LINES_MSI;
      end
    end
    return SOFT_LINES_DATA;
  endfunction

  function automatic bit soft_lines_drained();
    return u_mem.reads_outstanding == 0 && u_mem.outstanding_writes() == 0 && !m_axi_arvalid &&
        !m_axi_awvalid && !m_axi_wvalid && !m_axi_rvalid && !m_axi_bvalid;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (soft_lines_open_address[i]) soft_lines_open_address[i].delete();
      soft_lines_aw_address.delete();
      soft_lines_aw_beats.delete();
      soft_lines_w_beat = 0;
      soft_lines_counting = 1'b0;
      soft_lines_reading = 1'b0;
    end else begin
      automatic longint unsigned w_line = 0;
      automatic int ring;
      automatic int kind;

      // Write channels
      if (m_axi_awvalid && m_axi_awready) begin
        soft_lines_aw_address.push_back(longint'(m_axi_awaddr));
        soft_lines_aw_beats.push_back(int'(m_axi_awlen) + 1);
        soft_lines_open_address[m_axi_awid].push_back(longint'(m_axi_awaddr));
      end
      if (m_axi_wvalid && m_axi_wready && soft_lines_aw_address.size() != 0) begin
        w_line = soft_lines_aw_address[0] + 64 * soft_lines_w_beat;
        soft_lines_w_beat++;
        if (soft_lines_w_beat == soft_lines_aw_beats[0]) begin
          void'(soft_lines_aw_address.pop_front());
          void'(soft_lines_aw_beats.pop_front());
          soft_lines_w_beat = 0;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        soft_lines_last_b = cycle;
        if (soft_lines_open_address[m_axi_bid].size() != 0) begin
          void'(soft_lines_open_address[m_axi_bid].pop_front());
        end
      end
      if (soft_lines_watch != 0 && soft_lines_watch_aw == 0 && m_axi_awvalid &&
          longint'(m_axi_awaddr) == soft_lines_watch) begin
        soft_lines_watch_aw = cycle;
        soft_lines_watch_b = soft_lines_last_b;
      end

      // Writes after the answer. A W beat that waited in the answer cycle may keep its strobes.
      if (soft_lines_counting && cycle > soft_lines_answer_cycle) begin
        if (m_axi_awvalid && m_axi_awready) begin
          kind = soft_lines_kind(longint'(m_axi_awaddr), m_axi_awlen, ring);
          soft_lines_late[kind]++;
          if (kind == SOFT_LINES_MSI) soft_lines_late_msi[ring]++;
          soft_lines_log.push_back(longint'(m_axi_awaddr));
        end
        if (m_axi_wvalid && m_axi_wready) begin
          if (soft_lines_w_waiting) begin
            soft_lines_w_waiting = 1'b0;
            soft_lines_w_exempt = 1'b1;
            soft_lines_w_exempt_line = w_line;
          end else if (m_axi_wstrb != '0) begin
            if (soft_lines_strobed == 0) soft_lines_strobed_line = w_line;
            soft_lines_strobed++;
          end
        end
      end

      // Reads after the answer, until the first cycle with nothing outstanding, from which the
      // soft reset may have ended and the rings fetch again
      if (soft_lines_reading && cycle > soft_lines_answer_cycle) begin
        if (m_axi_arready) soft_lines_ar_high++;
        if (m_axi_arvalid && !soft_lines_ar_waiting) begin
          if (soft_lines_ar_high > SOFT_LINES_READ_ALLOWANCE) begin
            if (soft_lines_ar_late == 0) begin
              soft_lines_ar_late_address = longint'(m_axi_araddr);
              soft_lines_ar_late_high = soft_lines_ar_high;
              soft_lines_ar_late_at = cycle - soft_lines_answer_cycle;
            end
            soft_lines_ar_late++;
          end else begin
            soft_lines_ar_allowed++;
          end
        end
        if (soft_lines_drained()) soft_lines_reading = 1'b0;
      end
      soft_lines_ar_waiting = m_axi_arvalid && !m_axi_arready;

      // Answer
      if (soft_reset_answer) begin
        soft_lines_counting = 1'b1;
        soft_lines_answer_cycle = cycle;
        soft_lines_presented = SOFT_LINES_NONE;
        if (m_axi_awvalid && !m_axi_awready) begin
          soft_lines_presented = soft_lines_kind(longint'(m_axi_awaddr), m_axi_awlen, ring);
        end
        soft_lines_w_waiting = m_axi_wvalid && !m_axi_wready;
        soft_lines_w_exempt = 1'b0;
        foreach (soft_lines_late[k]) soft_lines_late[k] = 0;
        for (int r = 0; r < NUM_RINGS; r++) begin
          soft_lines_late_msi[r] = 0;
          soft_lines_msi_out[r] = 1'b0;
        end
        foreach (soft_lines_open_address[id]) begin
          foreach (soft_lines_open_address[id][k]) begin
            if (soft_lines_kind(soft_lines_open_address[id][k], 8'd0, ring) == SOFT_LINES_MSI) begin
              soft_lines_msi_out[ring] = 1'b1;
            end
          end
        end
        soft_lines_strobed = 0;
        soft_lines_log.delete();
        soft_lines_reading = 1'b1;
        soft_lines_ar_high = 0;
        soft_lines_ar_allowed = 0;
        soft_lines_ar_late = 0;
        soft_lines_ar_held = m_axi_arvalid && !m_axi_arready;
      end
    end
  end

  // Ready schedules, applied ahead of the memory model's next edge
  always @(negedge clk) begin
    if (soft_lines_aw_scheduled) begin
      u_mem.awready_percent = (cycle >= soft_lines_aw_low_from && cycle < soft_lines_aw_low_until) ?
          0 : 100;
    end
    if (soft_lines_ar_scheduled) begin
      u_mem.arready_percent = (cycle >= soft_lines_ar_low_from && cycle < soft_lines_ar_low_until) ?
          0 : soft_lines_ar_percent;
    end
  end

  // ==========================================================================
  // SOFT RESET LINES: HELPERS
  // ==========================================================================
  function automatic string soft_lines_kind_name(int kind);
    /*verilator no_inline_task*/
    case (kind)
      SOFT_LINES_DATA:   return "data";
      SOFT_LINES_STATUS: return "status";
      SOFT_LINES_MSI:    return "MSI";
      default:           return "none";
    endcase
  endfunction

  // Descriptor lines of the rings, every MSI line and the heap from heap_from
  function automatic void soft_lines_take_image(int unsigned rings[$], longint unsigned heap_from);
    /*verilator no_inline_task*/
    bit [511:0] data;
    soft_lines_image.delete();
    foreach (rings[i]) begin
      for (int d = 0; d < ring_count[rings[i]]; d++) begin
        rh_mem_read_line(ring_base[rings[i]] + 64 * d, data);
        soft_lines_image[ring_base[rings[i]] + 64 * d] = data;
      end
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      rh_mem_read_line(msi_base + 64 * r, data);
      soft_lines_image[msi_base + 64 * r] = data;
    end
    for (longint unsigned line = heap_from & ~64'h3F; line < heap_next; line += 64) begin
      rh_mem_read_line(line, data);
      soft_lines_image[line] = data;
    end
  endfunction

  // Lines that changed since the image, but for that of a W beat waiting in the answer cycle
  function automatic int unsigned soft_lines_changed(output longint unsigned first);
    /*verilator no_inline_task*/
    bit [511:0] data;
    int unsigned total = 0;
    first = 0;
    foreach (soft_lines_image[line]) begin
      if (soft_lines_w_exempt && line == soft_lines_w_exempt_line) continue;
      rh_mem_read_line(line, data);
      if (data != soft_lines_image[line]) begin
        if (total == 0) first = line;
        total++;
      end
    end
    return total;
  endfunction

  // Software's side of the answer, in the answer cycle: the jobs completed so far are checked,
  // every other posting is taken back, and memory is imaged.
  task automatic soft_lines_answered(int unsigned rings[$], longint unsigned heap_from);
    /*verilator no_inline_task*/
    reset_irq_check_completions();
    revoke('1, 1'b1, 1'b1);
    forget_revoked();
    u_monitor.clear_causes();
    soft_lines_take_image(rings, heap_from);
  endtask

  task automatic soft_lines_wait_end(longint unsigned from, string what);
    /*verilator no_inline_task*/
    logic [31:0] status;
    bit ended = 1'b0;
    while (!ended && cycle - from < SOFT_LINES_END_LIMIT) begin
      axil_read(REG_STATUS, status);
      ended = !status[STATUS_SOFT_RESET_BUSY];
    end
    if (!ended) begin
      error($sformatf("%s: SOFT_RESET_BUSY still set %0d cycles after the manager port was released",
                      what, SOFT_LINES_END_LIMIT));
      reset_irq_dump("soft reset hung");
      finish_test();
    end
    if (cycle - from > soft_lines_end_worst) soft_lines_end_worst = cycle - from;
  endtask

  // Writes after the answer against the Reset section. The write engine's status and MSI queues
  // hold one line each (Interface specification, Poison), and each sits behind a one-line stage
  // register (Verification plan, FIFO and queue protection). So besides the address presented in
  // the answer cycle the engine can have taken two lines of each kind, and no more. A ring has
  // at most one MSI in flight, so a ring whose MSI had no response at the answer sends no other.
  function automatic void soft_lines_check_writes(string what);
    /*verilator no_inline_task*/
    int unsigned status_bound = SOFT_LINES_TAKEN + (soft_lines_presented == SOFT_LINES_STATUS);
    int unsigned msi_bound = SOFT_LINES_TAKEN + (soft_lines_presented == SOFT_LINES_MSI);
    longint unsigned first;
    int unsigned changed;
    if (soft_lines_late[SOFT_LINES_STATUS] > status_bound) begin
      error($sformatf("%s: %0d status addresses issued after the answer, at most %0d taken (%s address waiting in the answer cycle)",
                      what, soft_lines_late[SOFT_LINES_STATUS], status_bound,
                      soft_lines_kind_name(soft_lines_presented)));
    end
    if (soft_lines_late[SOFT_LINES_MSI] > msi_bound) begin
      error($sformatf("%s: %0d MSI addresses issued after the answer, at most %0d taken (%s address waiting in the answer cycle)",
                      what, soft_lines_late[SOFT_LINES_MSI], msi_bound,
                      soft_lines_kind_name(soft_lines_presented)));
    end
    if (soft_lines_late[SOFT_LINES_DATA] > (soft_lines_presented == SOFT_LINES_DATA)) begin
      error($sformatf("%s: %0d data addresses issued after the answer", what,
                      soft_lines_late[SOFT_LINES_DATA]));
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (soft_lines_late_msi[r] > (soft_lines_msi_out[r] ? 0 : 1)) begin
        error($sformatf("%s: %0d MSIs of ring %0d issued after the answer%s", what,
                        soft_lines_late_msi[r], r,
                        soft_lines_msi_out[r] ? ", with one in flight at the answer" : ""));
      end
    end
    if (soft_lines_strobed != 0) begin
      error($sformatf("%s: %0d W beats with strobes on after the answer, the first to %h", what,
                      soft_lines_strobed, soft_lines_strobed_line));
    end
    changed = soft_lines_changed(first);
    if (changed != 0) begin
      error($sformatf("%s: %0d lines of memory changed after the answer, the first at %h", what,
                      changed, first));
    end
  endfunction

  function automatic void soft_lines_check_reads(string what);
    /*verilator no_inline_task*/
    if (soft_lines_ar_late != 0) begin
      error($sformatf("%s: %0d read addresses first presented after the allowance, the first at %h %0d cycles after the answer with ARREADY high in %0d of them",
                      what, soft_lines_ar_late, soft_lines_ar_late_address, soft_lines_ar_late_at,
                      soft_lines_ar_late_high));
    end
  endfunction

  // State after a soft reset: the completions seen meanwhile were revoked postings, and every
  // ring starts again from BASE.
  function automatic void soft_lines_restart();
    /*verilator no_inline_task*/
    soft_lines_counting = 1'b0;
    soft_lines_reading = 1'b0;
    completion_cursor = u_monitor.completions.size();
    foreach (ring_good[r]) ring_good[r] = 0;
    foreach (ring_index[r]) ring_index[r] = 0;
    rh_model_soft_reset();
  endfunction

  task automatic soft_lines_expect_flags(int unsigned ring, logic [1:0] expected, string what);
    /*verilator no_inline_task*/
    logic [31:0] flags;
    axil_read(ring_reg(ring, RING_IRQ_STATUS), flags);
    if (flags != {30'd0, expected}) begin
      error($sformatf("%s: ring %0d IRQ_STATUS %h, expected %h", what, ring, flags, expected));
    end
  endtask

  // One FILTER on each ring with its flags cleared first, checked against the model, each
  // raising COMPLETION and sending one MSI
  task automatic soft_lines_run(int unsigned rings[$], string what);
    /*verilator no_inline_task*/
    longint unsigned waiting[$];
    int unsigned msis[NUM_RINGS];
    bit done;
    foreach (rings[i]) begin
      axil_write(ring_reg(rings[i], RING_IRQ_STATUS), 32'h3);
      msis[rings[i]] = u_monitor.msi_count[rings[i]];
    end
    foreach (rings[i]) waiting.push_back(reset_irq_filter(rings[i], RESET_IRQ_SMALL_ROWS));
    foreach (rings[i]) doorbell(rings[i]);
    reset_irq_wait_done(waiting, RESET_IRQ_HANG_LIMIT, done);
    if (!done) begin
      error($sformatf("%s: the rings did not run their FILTERs", what));
      reset_irq_dump(what);
      finish_test();
    end
    reset_irq_check_completions();
    wait_cycles(RESET_IRQ_SETTLE);
    foreach (rings[i]) begin
      soft_lines_expect_flags(rings[i], 2'b01, what);
      if (u_monitor.msi_enabled[rings[i]] && u_monitor.msi_count[rings[i]] != msis[rings[i]] + 1)
      begin
        error($sformatf("%s: ring %0d sent %0d MSIs for its FILTER, one expected", what, rings[i],
                        u_monitor.msi_count[rings[i]] - msis[rings[i]]));
      end
    end
  endtask

  // These runs check the monitor's soft reset rules with messages of their own, so the monitor
  // prints its findings as notes and each failure stays one counted error line.
  function automatic void soft_lines_quiet_monitor();
    /*verilator no_inline_task*/
    u_monitor.quiet = 1'b1;
  endfunction

  // A job that fails with DESC_ERROR before it reads data, so its status line is its only write
  function automatic longint unsigned soft_lines_desc_error(int unsigned ring);
    /*verilator no_inline_task*/
    return post_job(ring, 0, JOIN_INNER, new_param(64'(ring)), 0, 0, 1'b0, 1'b0, 1'b0,
                    CODE_DESC_ERROR);
  endfunction

  // Each ring, holding COMPLETION, completes a job with DESC_ERROR, so that an IRQ_STATUS
  // write of ERROR alone later leaves COMPLETION set and asks for an MSI
  task automatic soft_lines_arm(int unsigned rings[$], string what);
    /*verilator no_inline_task*/
    longint unsigned waiting[$];
    bit done;
    foreach (rings[i]) waiting.push_back(soft_lines_desc_error(rings[i]));
    foreach (rings[i]) doorbell(rings[i]);
    reset_irq_wait_done(waiting, RESET_IRQ_HANG_LIMIT, done);
    if (!done) begin
      error($sformatf("%s: the rings did not complete their DESC_ERROR jobs", what));
      reset_irq_dump(what);
      finish_test();
    end
    reset_irq_check_completions();
    wait_cycles(RESET_IRQ_SETTLE);
    foreach (rings[i]) soft_lines_expect_flags(rings[i], 2'b11, what);
  endtask

  task automatic soft_lines_ask_msi(int unsigned ring);
    /*verilator no_inline_task*/
    axil_write(ring_reg(ring, RING_IRQ_STATUS), 32'h1 << IRQ_ERROR);
  endtask

  // ==========================================================================
  // STATUS AND MSI LINES HELD AT THE ANSWER
  // ==========================================================================
  // Rings 0 to 3 hold COMPLETION and ERROR. With AWREADY held low, an IRQ_STATUS write of ERROR
  // asks each of them for an MSI, and rings 4 to 7 each complete a job with DESC_ERROR, MSIs
  // first or status lines first. One line is presented, the queues fill and the rest wait.
  // SOFT_RESET is answered, AWREADY is released 20 cycles later, and the writes after the
  // answer are checked.
  task automatic soft_lines_round(bit status_first);
    /*verilator no_inline_task*/
    int unsigned rings[$] = {0, 1, 2, 3, 4, 5, 6, 7};
    int unsigned flagged[$] = {0, 1, 2, 3};
    string what = status_first ? "status lines first" : "MSIs first";
    longint unsigned heap_from = heap_next;
    longint unsigned answer;
    longint unsigned released;
    int unsigned made;

    soft_lines_run(flagged, {what, ", flags"});
    soft_lines_arm(flagged, {what, ", flags"});
    for (int r = 4; r < NUM_RINGS; r++) axil_write(ring_reg(r, RING_IRQ_STATUS), 32'h3);
    u_mem.awready_percent = 0;
    wait_cycles(4);
    for (int step = 0; step < 2; step++) begin
      if (step == int'(status_first)) begin
        foreach (flagged[i]) soft_lines_ask_msi(flagged[i]);
      end else begin
        for (int r = 4; r < NUM_RINGS; r++) void'(soft_lines_desc_error(r));
        for (int r = 4; r < NUM_RINGS; r++) doorbell(r);
      end
      wait_cycles(150);
    end
    wait_cycles(SOFT_LINES_HOLD);
    if (!m_axi_awvalid) error($sformatf("%s: no line presented while AWREADY is held", what));

    axil_write(REG_CONTROL, 32'h101);
    reset_irq_answer(answer);
    soft_lines_answered(rings, heap_from);
    wait_cycles(SOFT_LINES_HOLD_AFTER);
    u_mem.awready_percent = 100;
    released = cycle;
    soft_lines_wait_end(released, what);
    wait_cycles(SOFT_LINES_SETTLE);
    made = 8;
    $display("MEASURE soft_lines %s: %s address waiting at the answer, %0d status and %0d MSI addresses after it of %0d lines made, busy clear %0d cycles after release",
             what, soft_lines_kind_name(soft_lines_presented),
             soft_lines_late[SOFT_LINES_STATUS], soft_lines_late[SOFT_LINES_MSI], made,
             cycle - released);
    soft_lines_check_writes(what);
    soft_lines_check_reads(what);
    if (soft_lines_presented == SOFT_LINES_NONE) begin
      error($sformatf("%s: no line was waiting in the answer cycle", what));
    end

    // Flags kept, none raised by a status response after the answer
    for (int r = 0; r < NUM_RINGS; r++) begin
      soft_lines_expect_flags(r, r < 4 ? 2'b01 : 2'b00, {what, ", after the soft reset"});
      axil_expect(ring_reg(r, RING_JOBS_DONE), 0);
    end
    if (irq_ring != 8'b0000_1111) error($sformatf("%s: irq_ring %b after the soft reset", what,
                                                   irq_ring));
    soft_lines_restart();
    soft_lines_run(rings, {what, ", after the soft reset"});
  endtask

  task automatic test_soft_reset_lines();
    /*verilator no_inline_task*/
    soft_lines_quiet_monitor();
    reset_irq_memory();
    engine_enable();
    for (int r = 0; r < NUM_RINGS; r++) begin
      setup_ring(r, 16);
      setup_msi(r);
    end
    soft_lines_round(1'b0);
    soft_lines_round(1'b1);
    check_jobs_done();
  endtask

  // ==========================================================================
  // SOFT RESET ACROSS THE MAKING OF STATUS AND MSI LINES
  // ==========================================================================
  typedef struct {
    int unsigned low_before;  // AWREADY low from this many cycles before the answer
    int unsigned low_after;   // to this many after it
    bit          fill;        // rings 3 to 5 ask for MSIs once AWREADY is low
  } soft_lines_hold_t;

  function automatic soft_lines_hold_t soft_lines_hold(int unsigned low_before,
                                                      int unsigned low_after, bit fill);
    /*verilator no_inline_task*/
    soft_lines_hold_t hold;
    hold.low_before = low_before;
    hold.low_after = low_after;
    hold.fill = fill;
    return hold;
  endfunction

  int unsigned soft_lines_trials = 0;
  int unsigned soft_lines_trials_late[4] = '{default: 0};  // trials with a line after the answer
  int unsigned soft_lines_trials_presented[4] = '{default: 0};

  function automatic void soft_lines_tally();
    /*verilator no_inline_task*/
    soft_lines_trials++;
    soft_lines_trials_presented[soft_lines_presented]++;
    for (int k = 0; k < 3; k++) if (soft_lines_late[k] != 0) soft_lines_trials_late[k]++;
  endfunction

  // MSIs of rings 3 to 5 asked for from cycle start, so that with one presented the MSI queue
  // and its stage are full
  task automatic soft_lines_fill(longint unsigned start);
    /*verilator no_inline_task*/
    longint unsigned answer = start - 2;
    for (int r = 3; r < 6; r++) begin
      reset_irq_write_at(answer + 2 + longint'(reset_irq_lag), ring_reg(r, RING_IRQ_STATUS),
                         32'h1 << IRQ_ERROR, answer);
    end
  endtask

  function automatic void soft_lines_schedule_aw(longint unsigned answer_target,
                                                 soft_lines_hold_t hold);
    /*verilator no_inline_task*/
    soft_lines_aw_low_from = answer_target - hold.low_before;
    soft_lines_aw_low_until = answer_target + hold.low_after;
    soft_lines_aw_scheduled = 1'b1;
  endfunction

  task automatic soft_lines_release(string what);
    /*verilator no_inline_task*/
    longint unsigned released;
    while (cycle < soft_lines_aw_low_until + 1) @(posedge clk);
    soft_lines_aw_scheduled = 1'b0;
    u_mem.awready_percent = 100;
    released = cycle;
    soft_lines_wait_end(released, what);
    wait_cycles(SOFT_LINES_SETTLE);
  endtask

  // Ring 0 runs a FILTER of 100 rows with MSI_ENABLE and its flags clear, and SOFT_RESET is
  // answered offset cycles from its last data write response as measured without a soft reset
  // (none when reset is 0). Returns that response after the doorbell answer.
  task automatic soft_lines_status_trial(bit reset, int offset, soft_lines_hold_t hold,
                                         int delta, output int response_at);
    /*verilator no_inline_task*/
    int unsigned rings[$] = {0, 3, 4, 5};
    int unsigned ring0[$] = {0};
    int unsigned fillers[$] = {3, 4, 5};
    longint unsigned heap_from;
    longint unsigned descriptor;
    longint unsigned bell;
    longint unsigned target;
    longint unsigned answer;
    longint unsigned status_b;
    longint unsigned waiting[$];
    string what;
    bit done;

    if (hold.fill) soft_lines_arm(fillers, "MSIs of rings 3 to 5");
    heap_from = heap_next;
    descriptor = reset_irq_filter(0, RESET_IRQ_ROWS, -1);
    reset_irq_watch(descriptor);
    soft_lines_watch = descriptor;
    soft_lines_watch_aw = 0;
    soft_lines_watch_b = 0;
    reset_irq_doorbell(0, bell);
    if (!reset) begin
      waiting = {descriptor};
      reset_irq_wait_done(waiting, RESET_IRQ_HANG_LIMIT, done);
      if (!done) error("the FILTER without a soft reset did not complete");
      reset_irq_check_completions();
      @(negedge clk);
      response_at = soft_lines_watch_aw == 0 ? -1 : int'(soft_lines_watch_b - bell);
      wait_cycles(RESET_IRQ_SETTLE);
      axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h3);
      return;
    end

    what = $sformatf("status offset %0d, AWREADY low %0d before and %0d after%s", offset,
                     hold.low_before, hold.low_after, hold.fill ? ", MSIs of rings 3 to 5" : "");
    target = bell + longint'(delta + offset);
    soft_lines_schedule_aw(target, hold);
    if (hold.fill) soft_lines_fill(target - hold.low_before + 2);
    reset_irq_write_at(target, REG_CONTROL, 32'h101, answer);
    soft_lines_answered(rings, heap_from);
    soft_lines_release(what);
    status_b = reset_irq_status_b_cycle;
    response_at = soft_lines_watch_aw == 0 ? -1 : int'(soft_lines_watch_b - bell);
    soft_lines_tally();
    $display("MEASURE soft_lines_sweep %s: answered %0d from the last data response, status %s, %s address waiting at the answer, %0d status and %0d MSI addresses after it",
             what, response_at < 0 ? offset : int'(answer - bell) - response_at,
             status_b == 0 ? "not answered" :
                 $sformatf("answered %0d from the soft reset answer", longint'(status_b) -
                                                                      longint'(answer)),
             soft_lines_kind_name(soft_lines_presented), soft_lines_late[SOFT_LINES_STATUS],
             soft_lines_late[SOFT_LINES_MSI]);
    soft_lines_check_writes(what);
    soft_lines_check_reads(what);

    // A status response after the answer raises no flag and so sends no MSI
    if (status_b == 0 || status_b > answer) begin
      soft_lines_expect_flags(0, 2'b00, what);
      if (soft_lines_late_msi[0] != 0) begin
        error($sformatf("%s: ring 0 sent an MSI after the answer without a status response before it",
                        what));
      end
    end else if (status_b < answer) begin
      soft_lines_expect_flags(0, 2'b01, what);
    end
    for (int r = 3; r < 6; r++) soft_lines_expect_flags(r, 2'b01, what);
    axil_expect(ring_reg(0, RING_JOBS_DONE), 0);
    soft_lines_restart();
    soft_lines_run(ring0, {what, ", after the soft reset"});
    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h3);
  endtask

  // Ring 2 holds COMPLETION and ERROR with MSI_ENABLE, and an IRQ_STATUS write of ERROR asks
  // for its MSI, answered gap cycles before the SOFT_RESET answer, or after it for a negative
  // gap, or as soon as the SOFT_RESET write returns for gap 0. An MSI asked for after the
  // answer must never be sent, and the write still clears ERROR.
  task automatic soft_lines_msi_trial(int gap, soft_lines_hold_t hold);
    /*verilator no_inline_task*/
    int unsigned rings[$] = {0, 2, 3, 4, 5};
    int unsigned ring2[$] = {2};
    int unsigned armed[$] = {2};
    longint unsigned heap_from;
    longint unsigned target;
    longint unsigned answer;
    longint unsigned event_answer;
    string what;

    what = $sformatf("MSI gap %0d, AWREADY low %0d before and %0d after%s", gap, hold.low_before,
                     hold.low_after, hold.fill ? ", MSIs of rings 3 to 5" : "");
    if (hold.fill) armed = {2, 3, 4, 5};
    soft_lines_arm(armed, what);
    heap_from = heap_next;
    target = cycle + 100;
    soft_lines_schedule_aw(target, hold);
    if (hold.fill) soft_lines_fill(target - hold.low_before + 2);
    if (gap > 0) begin
      reset_irq_write_at(target - longint'(gap), ring_reg(2, RING_IRQ_STATUS), 32'h1 << IRQ_ERROR,
                         event_answer);
    end
    reset_irq_write_at(target, REG_CONTROL, 32'h101, answer);
    soft_lines_answered(rings, heap_from);
    if (gap == 0) begin
      axil_write(ring_reg(2, RING_IRQ_STATUS), 32'h1 << IRQ_ERROR);
      reset_irq_answer(event_answer);
    end else if (gap < 0) begin
      reset_irq_write_at(answer + longint'(-gap), ring_reg(2, RING_IRQ_STATUS), 32'h1 << IRQ_ERROR,
                         event_answer);
    end
    soft_lines_release(what);
    soft_lines_tally();
    $display("MEASURE soft_lines_sweep %s: IRQ_STATUS answered %0d from the soft reset answer, %s address waiting at it, %0d status and %0d MSI addresses after it, %0d of ring 2",
             what, longint'(event_answer) - longint'(answer),
             soft_lines_kind_name(soft_lines_presented), soft_lines_late[SOFT_LINES_STATUS],
             soft_lines_late[SOFT_LINES_MSI], soft_lines_late_msi[2]);
    soft_lines_check_writes(what);
    soft_lines_check_reads(what);
    if (gap <= 0 && soft_lines_late_msi[2] != 0) begin
      error($sformatf("%s: ring 2 sent an MSI asked for %0d cycles after the answer", what,
                      event_answer - answer));
    end
    for (int r = 2; r < 6; r++) soft_lines_expect_flags(r, 2'b01, what);
    soft_lines_restart();
    soft_lines_run(ring2, {what, ", after the soft reset"});
  endtask

  // The status sweep answers SOFT_RESET from 6 cycles before to 42 after the last data write
  // response of a FILTER, past its status response and the MSI that follows. The MSI sweep answers the IRQ_STATUS write that asks for an MSI from
  // about 30 cycles before the SOFT_RESET answer to about 10 after it. Each runs under several
  // spans of AWREADY low.
  task automatic test_soft_reset_lines_sweep();
    /*verilator no_inline_task*/
    int unsigned flagged[$] = {2, 3, 4, 5};
    soft_lines_hold_t status_holds[$];
    soft_lines_hold_t msi_holds[$];
    int gaps[$];
    int delta;
    int response_at;
    int lag;
    soft_lines_quiet_monitor();
    reset_irq_memory();
    engine_enable();
    for (int r = 0; r < 6; r++) begin
      setup_ring(r, 16);
      setup_msi(r);
    end
    reset_irq_learn_lag();
    lag = reset_irq_lag;
    soft_lines_run(flagged, "flags of rings 2 to 5");

    // Status lines
    status_holds.push_back(soft_lines_hold(0, 2, 1'b0));
    status_holds.push_back(soft_lines_hold(6, 40, 1'b0));
    status_holds.push_back(soft_lines_hold(40, 40, 1'b1));
    status_holds.push_back(soft_lines_hold(40, 4, 1'b1));
    for (int i = 0; i < 2; i++) soft_lines_status_trial(1'b0, 0, status_holds[0], 0, delta);
    if (delta < 0) begin
      error("the FILTER's status address was never presented");
      return;
    end
    $display("MEASURE soft_lines_sweep last data response %0d cycles after the doorbell answer",
             delta);
    for (int offset = -6; offset <= 42; offset += (offset < 14 ? 2 : 4)) begin
      foreach (status_holds[h]) begin
        soft_lines_status_trial(1'b1, offset, status_holds[h], delta, response_at);
      end
    end

    // MSI lines
    msi_holds.push_back(soft_lines_hold(80, 2, 1'b0));
    msi_holds.push_back(soft_lines_hold(80, 40, 1'b1));
    gaps = {lag + 2, lag + 3, lag + 4, lag + 5, lag + 7, lag + 11, lag + 17, lag + 25, 0, -(lag + 2),
            -(lag + 3), -(lag + 6)};
    foreach (gaps[g]) begin
      foreach (msi_holds[h]) soft_lines_msi_trial(gaps[g], msi_holds[h]);
      if (gaps[g] > 0) soft_lines_msi_trial(gaps[g], soft_lines_hold(gaps[g] - 1, 40, 1'b0));
    end

    $display("MEASURE soft_lines_sweep %0d trials, waiting at the answer: %0d data, %0d status, %0d MSI, %0d none; trials with lines after the answer: %0d status, %0d MSI; busy clear at most %0d cycles after release",
             soft_lines_trials, soft_lines_trials_presented[SOFT_LINES_DATA],
             soft_lines_trials_presented[SOFT_LINES_STATUS],
             soft_lines_trials_presented[SOFT_LINES_MSI],
             soft_lines_trials_presented[SOFT_LINES_NONE],
             soft_lines_trials_late[SOFT_LINES_STATUS], soft_lines_trials_late[SOFT_LINES_MSI],
             soft_lines_end_worst);
    if (soft_lines_trials_presented[SOFT_LINES_STATUS] == 0) begin
      error("no status address was waiting at any answer of the sweep");
    end
    if (soft_lines_trials_presented[SOFT_LINES_MSI] == 0) begin
      error("no MSI address was waiting at any answer of the sweep");
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // SOFT RESET WITH DESCRIPTOR AND PARAMETER BLOCK READS PENDING
  // ==========================================================================
  // Every ring gets two FILTERs, so that descriptor prefetches and parameter block reads are
  // requested together, with reads answered after 40 cycles. SOFT_RESET is answered offset
  // cycles after the last doorbell answer, with ARREADY at 30% at random (mode 0), held low
  // from 12 cycles before to 16 after the answer (mode 1), or at 60% and held low from 2
  // before to 3 after (mode 2). No read may be first presented once ARREADY has been high in
  // four cycles after the answer.
  task automatic soft_lines_read_trial(int offset, int mode, int trial);
    /*verilator no_inline_task*/
    int unsigned rings[$] = {0, 1, 2, 3, 4, 5, 6, 7};
    int unsigned after[$];
    longint unsigned heap_from = heap_next;
    longint unsigned bell;
    longint unsigned target;
    longint unsigned answer;
    string what = $sformatf("reads offset %0d mode %0d", offset, mode);

    for (int i = 0; i < 2; i++) begin
      foreach (rings[r]) void'(reset_irq_filter(rings[r], RESET_IRQ_SMALL_ROWS, -1));
    end
    soft_lines_ar_percent = mode == 0 ? 30 : (mode == 2 ? 60 : 100);
    soft_lines_ar_low_from = 0;
    soft_lines_ar_low_until = 0;
    soft_lines_ar_scheduled = 1'b1;
    foreach (rings[r]) reset_irq_doorbell(rings[r], bell);
    target = bell + longint'(offset);
    if (mode == 1) begin
      soft_lines_ar_low_from = target - 12;
      soft_lines_ar_low_until = target + 16;
    end else if (mode == 2) begin
      soft_lines_ar_low_from = target - 2;
      soft_lines_ar_low_until = target + 3;
    end
    reset_irq_write_at(target, REG_CONTROL, 32'h101, answer);
    soft_lines_answered(rings, heap_from);
    while (cycle < soft_lines_ar_low_until + 1) @(posedge clk);
    soft_lines_ar_scheduled = 1'b0;
    u_mem.arready_percent = 100;
    soft_lines_wait_end(cycle, what);
    wait_cycles(SOFT_LINES_SETTLE);
    soft_lines_tally();
    $display("MEASURE soft_lines_reads %s: AR %s at the answer, %0d first presented within the allowance, %0d after it",
             what, soft_lines_ar_held ? "waiting" : "not waiting", soft_lines_ar_allowed,
             soft_lines_ar_late);
    soft_lines_check_reads(what);
    soft_lines_check_writes(what);
    soft_lines_restart();
    after = {rings[trial % 8], rings[(trial + 3) % 8]};
    soft_lines_run(after, {what, ", after the soft reset"});
  endtask

  task automatic test_soft_reset_reads();
    /*verilator no_inline_task*/
    int trial = 0;
    int unsigned held = 0;
    int unsigned allowed = 0;
    soft_lines_quiet_monitor();
    reset_irq_memory();
    u_mem.read_latency = SOFT_LINES_READ_LATENCY;
    engine_enable();
    for (int r = 0; r < NUM_RINGS; r++) setup_ring(r, 16);
    reset_irq_learn_lag();
    for (int offset = reset_irq_lag + 2; offset <= reset_irq_lag + 38; offset += 4) begin
      for (int mode = 0; mode < 3; mode++) begin
        soft_lines_read_trial(offset, mode, trial++);
        held += soft_lines_ar_held;
        allowed += soft_lines_ar_allowed != 0;
      end
    end
    $display("MEASURE soft_lines_reads %0d trials, %0d with an AR waiting at the answer, %0d with an AR first presented after it",
             trial, held, allowed);
    if (held == 0) error("no read address was waiting at any answer");
    check_jobs_done();
  endtask

  // ==========================================================================
  // IRQ_STATUS WRITES THAT LEAVE COMPLETION SET
  // ==========================================================================
  // Ring 0 holds COMPLETION with MSI_ENABLE. An IRQ_STATUS write of 0 and one of ERROR alone,
  // which is clear, each leave the flag set and must each send one MSI.
  task automatic test_irq_status_write_msi();
    /*verilator no_inline_task*/
    int unsigned ring0[$] = {0};
    logic [31:0] values[2] = '{32'h0, 32'h1 << IRQ_ERROR};
    soft_lines_quiet_monitor();
    reset_irq_memory();
    engine_enable();
    setup_ring(0, 16);
    setup_msi(0);
    soft_lines_run(ring0, "COMPLETION of ring 0");
    foreach (values[i]) begin
      int unsigned msis = u_monitor.msi_count[0];
      string what = $sformatf("IRQ_STATUS write of %h with COMPLETION set", values[i]);
      axil_write(ring_reg(0, RING_IRQ_STATUS), values[i]);
      wait_cycles(RESET_IRQ_SETTLE);
      if (u_monitor.msi_count[0] != msis + 1) begin
        error($sformatf("%s: %0d MSIs, one expected", what, u_monitor.msi_count[0] - msis));
      end
      soft_lines_expect_flags(0, 2'b01, what);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // SOFT RESET LINES: DISPATCH
  // ==========================================================================
  task automatic run_soft_lines_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 11;
    found = 1'b1;
    case (name)
      "soft_reset_lines":       fork test_soft_reset_lines(); join
      "soft_reset_lines_sweep": fork test_soft_reset_lines_sweep(); join
      "soft_reset_reads":       fork test_soft_reset_reads(); join
      "irq_status_write_msi":   fork test_irq_status_write_msi(); join
      default: found = 1'b0;
    endcase
  endtask

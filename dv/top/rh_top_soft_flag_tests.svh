  // ==========================================================================
  // FLAGS AROUND THE SOFT RESET ANSWER: CONSTANTS AND STATE
  // ==========================================================================
  localparam int unsigned SOFT_FLAG_ROWS = 24;
  localparam int unsigned SOFT_FLAG_LEAD = 16;   // held response to the SOFT_RESET write
  // A 24-row FILTER ends within a few hundred cycles here, and the soft reset waits only for
  // responses released within 20 cycles of its answer, so either still busy after this has hung
  localparam int unsigned SOFT_FLAG_LIMIT = 2500;
  localparam int SOFT_FLAG_FIRST = -8;           // aims from BVALID
  localparam int SOFT_FLAG_PAST = 6;             // aims past the answer
  // The flag of a status response is read this long after it, as the interrupt controller takes
  // a few cycles to show it
  localparam int unsigned SOFT_FLAG_SETTLE = 32;

  // Classes of a status response against the SOFT_RESET write's B channel
  localparam int SOFT_FLAG_BEFORE_BVALID = 0;
  localparam int SOFT_FLAG_BEFORE_ANSWER = 1;    // BVALID presented, not yet answered
  localparam int SOFT_FLAG_AT_ANSWER = 2;
  localparam int SOFT_FLAG_AFTER_ANSWER = 3;
  localparam int SOFT_FLAG_NONE = 4;             // no status response
  localparam int SOFT_FLAG_CLASSES = 5;

  // Port tracker, in bench cycles, 0 until seen
  longint unsigned soft_flag_line[2] = '{default: 0};  // status lines of rings 0 and 1
  longint unsigned soft_flag_b_at[2] = '{default: 0};
  logic [1:0]      soft_flag_b_resp[2] = '{default: 0};
  longint unsigned soft_flag_open[8][$];                // write addresses by ID, awaiting their B
  longint unsigned soft_flag_bvalid_at = 0;             // SOFT_RESET BVALID first presented
  longint unsigned soft_flag_answer_at = 0;
  longint unsigned soft_flag_irq_at = 0;                // irq_ring[0] first high after the response

  // Steering, applied at the falling edge ahead of the cycle it sets
  bit              soft_flag_steering = 1'b0;
  int unsigned     soft_flag_hold = 0;                  // cycles of BREADY low after BVALID
  longint unsigned soft_flag_shown = 0;
  bit              soft_flag_releasing = 1'b0;
  longint unsigned soft_flag_release_at = 0;

  int              soft_flag_lag = 0;                   // AXI4-Lite write start to BVALID
  int              soft_flag_delay = 1;                 // release to the B handshake
  int unsigned     soft_flag_count[2][SOFT_FLAG_CLASSES] = '{default: 0};  // OKAY, SLVERR
  int unsigned     soft_flag_wrong[2][SOFT_FLAG_CLASSES] = '{default: 0};

  // ==========================================================================
  // FLAGS AROUND THE SOFT RESET ANSWER: PORT TRACKER AND STEERING
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (soft_flag_open[i]) soft_flag_open[i].delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        soft_flag_open[m_axi_awid].push_back(longint'(m_axi_awaddr));
      end
      if (m_axi_bvalid && m_axi_bready && soft_flag_open[m_axi_bid].size() != 0) begin
        automatic longint unsigned address = soft_flag_open[m_axi_bid].pop_front();
        for (int r = 0; r < 2; r++) begin
          if (soft_flag_line[r] != 0 && address == soft_flag_line[r] && soft_flag_b_at[r] == 0)
          begin
            soft_flag_b_at[r] = cycle;
            soft_flag_b_resp[r] = m_axi_bresp;
          end
        end
      end
      if (soft_reset_pending && s_axil_bvalid && soft_flag_bvalid_at == 0) begin
        soft_flag_bvalid_at = cycle;
      end
      if (soft_reset_answer && soft_flag_answer_at == 0) soft_flag_answer_at = cycle;
      if (irq_ring[0] && soft_flag_b_at[0] != 0 && soft_flag_irq_at == 0) soft_flag_irq_at = cycle;
    end
  end

  // The held response is let go for the memory model's next edge, so its BVALID follows one
  // cycle later. BREADY of the SOFT_RESET write is held low for soft_flag_hold cycles from the
  // first cycle of its BVALID.
  always @(negedge clk) begin
    if (soft_flag_releasing && cycle >= soft_flag_release_at) begin
      u_mem.response_held = 1'b0;
      soft_flag_releasing = 1'b0;
    end
    if (soft_flag_steering) begin
      if (soft_reset_pending && s_axil_bvalid) begin
        if (soft_flag_shown == 0) soft_flag_shown = cycle;
        s_axil_bready = cycle >= soft_flag_shown + soft_flag_hold;
      end else begin
        s_axil_bready = 1'b1;
      end
    end
  end

  // ==========================================================================
  // FLAGS AROUND THE SOFT RESET ANSWER: HELPERS
  // ==========================================================================
  function automatic string soft_flag_class_name(int kind);
    /*verilator no_inline_task*/
    case (kind)
      SOFT_FLAG_BEFORE_BVALID: return "before BVALID";
      SOFT_FLAG_BEFORE_ANSWER: return "between BVALID and the answer";
      SOFT_FLAG_AT_ANSWER:     return "in the answer cycle";
      SOFT_FLAG_AFTER_ANSWER:  return "after the answer";
      default:                 return "none";
    endcase
  endfunction

  function automatic string soft_flag_resp_name(logic [1:0] resp);
    /*verilator no_inline_task*/
    if (resp == OKAY) return "OKAY";
    return "SLVERR";
  endfunction

  function automatic int soft_flag_class(longint unsigned response);
    /*verilator no_inline_task*/
    if (response == 0) return SOFT_FLAG_NONE;
    if (response < soft_flag_bvalid_at) return SOFT_FLAG_BEFORE_BVALID;
    if (response < soft_flag_answer_at) return SOFT_FLAG_BEFORE_ANSWER;
    if (response == soft_flag_answer_at) return SOFT_FLAG_AT_ANSWER;
    return SOFT_FLAG_AFTER_ANSWER;
  endfunction

  function automatic void soft_flag_free();
    /*verilator no_inline_task*/
    soft_flag_steering = 1'b0;
    soft_flag_releasing = 1'b0;
    s_axil_bready = 1'b1;
    u_mem.response_held = 1'b0;
  endfunction

  // Status responses seen so far. A failed status write is the trial's own doing, and a job
  // taken back at the answer is not checked.
  function automatic void soft_flag_completions();
    /*verilator no_inline_task*/
    while (completion_cursor < u_monitor.completions.size()) begin
      longint unsigned address = u_monitor.completions[completion_cursor].address;
      int unsigned ring = u_monitor.completions[completion_cursor].ring;
      logic [1:0] resp = u_monitor.completions[completion_cursor].resp;
      completion_cursor++;
      if (resp != OKAY) begin
        note($sformatf("status write to %h answered %0d", address, resp));
        continue;
      end
      ring_good[ring]++;
      check_job(address);
    end
    verify_op_jobs();
  endfunction

  // Flags of a ring after the soft reset against the class of its status response, then cleared
  task automatic soft_flag_expect(int unsigned ring, bit slverr, int unsigned hold);
    /*verilator no_inline_task*/
    int kind = soft_flag_class(soft_flag_b_at[ring]);
    logic [31:0] raised = soft_flag_b_resp[ring] == OKAY ? 32'h1 : 32'h2;
    logic [31:0] flags;
    string expected;
    string response;
    bit good;
    axil_read(ring_reg(ring, RING_IRQ_STATUS), flags);
    case (kind)
      SOFT_FLAG_BEFORE_BVALID, SOFT_FLAG_BEFORE_ANSWER: begin
        good = flags == raised;
        expected = $sformatf("%h", raised);
      end
      SOFT_FLAG_AT_ANSWER: begin
        good = flags == raised || flags == 0;
        expected = $sformatf("%h or 00000000", raised);
      end
      default: begin
        good = flags == 0;
        expected = "00000000";
      end
    endcase
    if (kind == SOFT_FLAG_NONE) response = "no status response";
    else response = $sformatf("%s status response at %0d from the SOFT_RESET answer (%0d from its BVALID, BREADY low %0d)",
                              soft_flag_resp_name(soft_flag_b_resp[ring]),
                              longint'(soft_flag_b_at[ring]) - longint'(soft_flag_answer_at),
                              longint'(soft_flag_b_at[ring]) - longint'(soft_flag_bvalid_at),
                              hold);
    if (!good) begin
      error($sformatf("ring %0d, %s: IRQ_STATUS %h, expected %s", ring, response, flags,
                      expected));
    end
    if (irq_ring[ring] != (flags != 0)) begin
      error($sformatf("ring %0d, %s: irq_ring[%0d] is %0d with IRQ_STATUS %h", ring, response,
                      ring, irq_ring[ring], flags));
    end
    if (ring == 0) begin
      soft_flag_count[slverr][kind]++;
      if (!good) soft_flag_wrong[slverr][kind]++;
    end
    $display("MEASURE soft_flag ring %0d: %s, %s, IRQ_STATUS %h", ring, response,
             soft_flag_class_name(kind), flags);
    if (flags != 0) axil_write(ring_reg(ring, RING_IRQ_STATUS), flags);
  endtask

  // One FILTER with IOC on ring 0 after the soft reset, which must match the model and raise
  // COMPLETION
  task automatic soft_flag_clean_run(string what);
    /*verilator no_inline_task*/
    longint unsigned waiting[$];
    logic [31:0] flags;
    bit done;
    waiting = {reset_irq_filter(0, SOFT_FLAG_ROWS, CODE_SUCCESS, 1'b1)};
    doorbell(0);
    reset_irq_wait_done(waiting, SOFT_FLAG_LIMIT, done);
    if (!done) begin
      error($sformatf("%s: ring 0 did not run a FILTER after the soft reset", what));
      reset_irq_dump(what);
      finish_test();
    end
    reset_irq_check_completions();
    wait_cycles(SOFT_FLAG_SETTLE);
    axil_read(ring_reg(0, RING_IRQ_STATUS), flags);
    if (flags != 32'h1) begin
      error($sformatf("%s: ring 0 IRQ_STATUS %h after a FILTER with IOC, expected 00000001", what,
                      flags));
    end
    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h3);
  endtask

  // ==========================================================================
  // FLAGS AROUND THE SOFT RESET ANSWER: TRIAL
  // ==========================================================================
  // Ring 0 runs a FILTER with IOC and ring 1 another, with ring 0's status response held in the
  // memory model once it is ready. SOFT_RESET is then written so that its BVALID is presented
  // about SOFT_FLAG_LEAD cycles later, BREADY stays low for hold cycles after BVALID, and ring
  // 0's status response is released so that it is taken offset cycles from BVALID. Without
  // reset the response is released alone and both jobs must complete with COMPLETION raised.
  task automatic soft_flag_trial(bit reset, int offset, int unsigned hold, bit slverr);
    /*verilator no_inline_task*/
    longint unsigned descriptors[2];
    longint unsigned waiting[$];
    longint unsigned start;
    longint unsigned answer;
    string what;
    bit done;

    what = $sformatf("%s status aimed at %0d from BVALID, BREADY low %0d",
                     soft_flag_resp_name(slverr ? SLVERR : OKAY), offset, hold);
    foreach (descriptors[r]) descriptors[r] = reset_irq_filter(r, SOFT_FLAG_ROWS, -1, 1'b1);
    if (slverr) rh_mem_set_response(descriptors[0], 1, SLVERR);
    soft_flag_line = descriptors;
    soft_flag_b_at = '{default: 0};
    soft_flag_bvalid_at = 0;
    soft_flag_answer_at = 0;
    soft_flag_irq_at = 0;
    soft_flag_shown = 0;
    u_mem.response_held_address = descriptors[0];
    u_mem.response_held = 1'b1;
    doorbell(0);
    doorbell(1);

    // Ring 0's status response ready and held
    start = cycle;
    while (!u_mem.response_waiting(descriptors[0])) begin
      if (cycle - start > SOFT_FLAG_LIMIT) begin
        error($sformatf("%s: ring 0's status response was never ready", what));
        soft_flag_free();
        reset_irq_dump(what);
        finish_test();
      end
      @(posedge clk);
    end

    start = cycle + SOFT_FLAG_LEAD;
    soft_flag_release_at = start + longint'(soft_flag_lag + offset - soft_flag_delay);
    soft_flag_releasing = 1'b1;
    if (!reset) begin
      waiting = {descriptors[0], descriptors[1]};
      reset_irq_wait_done(waiting, SOFT_FLAG_LIMIT, done);
      soft_flag_free();
      if (!done) begin
        error("the FILTERs without a soft reset did not complete");
        reset_irq_dump("reference");
        finish_test();
      end
      reset_irq_check_completions();
      wait_cycles(SOFT_FLAG_SETTLE);
      soft_flag_delay = int'(soft_flag_b_at[0] - soft_flag_release_at);
      $display("MEASURE soft_flag ring 0's flag shown on irq_ring %0d cycles after its status response",
               soft_flag_irq_at == 0 ? -1 : longint'(soft_flag_irq_at - soft_flag_b_at[0]));
      for (int r = 0; r < 2; r++) reset_irq_expect_flags(r, 32'h1, "FILTER with IOC");
      return;
    end

    // Soft reset, with software's side of the answer: completed jobs are checked and every
    // other posting is taken back
    soft_flag_hold = hold;
    soft_flag_steering = 1'b1;
    while (cycle < start) @(posedge clk);
    start = cycle;
    axil_write(REG_CONTROL, 32'h101);
    reset_irq_answer(answer);
    if (answer != soft_flag_answer_at) begin
      error($sformatf("%s: the SOFT_RESET write returned at %0d, its answer was seen at %0d",
                      what, answer, soft_flag_answer_at));
    end
    if (soft_flag_answer_at != soft_flag_bvalid_at + hold) begin
      error($sformatf("%s: SOFT_RESET answered %0d cycles after its BVALID", what,
                      soft_flag_answer_at - soft_flag_bvalid_at));
    end
    soft_flag_lag = int'(soft_flag_bvalid_at - start);
    soft_flag_completions();
    revoke('1, 1'b1, 1'b1);
    forget_revoked();
    u_monitor.clear_causes();
    reset_irq_soft_reset_end(answer, done);
    soft_flag_free();
    if (!done) begin
      error($sformatf("%s: SOFT_RESET_BUSY still set %0d cycles after the answer", what,
                      RESET_IRQ_HANG_LIMIT));
      reset_irq_dump(what);
      finish_test();
    end
    soft_flag_completions();
    if (soft_flag_b_at[0] == 0) error($sformatf("%s: ring 0's status response was not seen", what));

    // Flags kept through the soft reset, read-only state back at reset
    for (int r = 0; r < 2; r++) begin
      soft_flag_expect(r, r == 0 && slverr, hold);
      axil_expect(ring_reg(r, RING_JOBS_DONE), 0);
    end
    if (slverr) rh_mem_set_response(descriptors[0], 1, OKAY);
    soft_lines_restart();
    soft_flag_clean_run({what, ", after the soft reset"});
  endtask

  // ==========================================================================
  // FLAGS AROUND THE SOFT RESET ANSWER: SWEEP
  // ==========================================================================
  // Ring 0's status response is aimed at every cycle from 8 before the SOFT_RESET BVALID to 6
  // after its answer, with BREADY held low for 0, 1, 3 and 8 cycles, then with SLVERR for 1 and
  // 3. Every trial is classed by the measured cycles of both handshakes.
  task automatic test_soft_reset_flag_edge();
    /*verilator no_inline_task*/
    int unsigned holds[4] = '{0, 1, 3, 8};
    int unsigned slverr_holds[2] = '{1, 3};
    int needed[3] = '{SOFT_FLAG_BEFORE_BVALID, SOFT_FLAG_BEFORE_ANSWER, SOFT_FLAG_AFTER_ANSWER};
    int unsigned slverr_before;
    reset_irq_memory();
    engine_enable();
    for (int r = 0; r < 2; r++) setup_ring(r, 16);
    reset_irq_learn_lag();
    soft_flag_lag = reset_irq_lag;
    soft_flag_trial(1'b0, 0, 0, 1'b0);
    $display("MEASURE soft_flag AXI4-Lite write start to BVALID %0d cycles, release to status response %0d",
             soft_flag_lag, soft_flag_delay);

    foreach (holds[h]) begin
      int last = int'(holds[h]) + SOFT_FLAG_PAST;
      for (int offset = SOFT_FLAG_FIRST; offset <= last; offset++) begin
        soft_flag_trial(1'b1, offset, holds[h], 1'b0);
      end
    end
    foreach (slverr_holds[h]) begin
      for (int offset = -4; offset <= int'(slverr_holds[h]) + 3; offset++) begin
        soft_flag_trial(1'b1, offset, slverr_holds[h], 1'b1);
      end
    end

    for (int s = 0; s < 2; s++) begin
      $display("MEASURE soft_flag %s trials (wrong): %0d (%0d) before BVALID, %0d (%0d) between BVALID and the answer, %0d (%0d) in the answer cycle, %0d (%0d) after the answer",
               soft_flag_resp_name(s == 0 ? OKAY : SLVERR), soft_flag_count[s][0],
               soft_flag_wrong[s][0], soft_flag_count[s][1], soft_flag_wrong[s][1],
               soft_flag_count[s][2], soft_flag_wrong[s][2], soft_flag_count[s][3],
               soft_flag_wrong[s][3]);
    end
    foreach (needed[k]) begin
      if (soft_flag_count[0][needed[k]] == 0) begin
        error($sformatf("no OKAY status response came %s", soft_flag_class_name(needed[k])));
      end
    end
    slverr_before = soft_flag_count[1][SOFT_FLAG_BEFORE_BVALID] +
        soft_flag_count[1][SOFT_FLAG_BEFORE_ANSWER];
    if (slverr_before == 0) error("no SLVERR status response came before the answer");
    if (soft_flag_count[1][SOFT_FLAG_AFTER_ANSWER] == 0) begin
      error("no SLVERR status response came after the answer");
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // FLAGS AROUND THE SOFT RESET ANSWER: DISPATCH
  // ==========================================================================
  task automatic run_soft_flag_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "soft_reset_flag_edge": fork test_soft_reset_flag_edge(); join
      default: found = 1'b0;
    endcase
  endtask

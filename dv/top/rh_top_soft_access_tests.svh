  // ==========================================================================
  // SOFT ACCESS: CONSTANTS AND STATE
  // ==========================================================================
  localparam int unsigned SOFT_ACCESS_FLAG_RING = 2;    // holds ERROR for the W1C
  localparam int unsigned SOFT_ACCESS_VALUE_RING = 3;   // takes the IRQ_MASK and COALESCE writes
  localparam int unsigned SOFT_ACCESS_RESET_RING = 4;   // ring reset control
  localparam int unsigned SOFT_ACCESS_BUSY_RING = 5;    // holds a read across the answer
  // Offsets of an answer from the answer before it. The register port answers two writes at
  // least two cycles apart, so no smaller offset can be reached.
  localparam int unsigned SOFT_ACCESS_FIRST = 2;
  localparam int unsigned SOFT_ACCESS_LAST = 14;
  localparam int unsigned SOFT_ACCESS_SWEEP_LAST = 60;
  localparam int unsigned SOFT_ACCESS_PASSES = 3;
  localparam int unsigned SOFT_ACCESS_READ_LATENCY = 40;
  // A descriptor read of this latency keeps SOFT_RESET_BUSY set past the last write offset
  localparam int unsigned SOFT_ACCESS_BUSY_LATENCY = 100;
  // and this one keeps a ring's RESET_BUSY set past it
  localparam int unsigned SOFT_ACCESS_RESET_LATENCY = 300;
  localparam int unsigned SOFT_ACCESS_FETCH_LIMIT = 1000;

  localparam int SOFT_ACCESS_CLEAR = 0;     // W1C of ERROR
  localparam int SOFT_ACCESS_MASK = 1;      // IRQ_MASK
  localparam int SOFT_ACCESS_COALESCE = 2;  // COALESCE

  localparam int SOFT_ACCESS_IDLE = 0;      // SOFT_RESET with nothing outstanding
  localparam int SOFT_ACCESS_BUSY = 1;      // SOFT_RESET with a descriptor read outstanding
  localparam int SOFT_ACCESS_RING = 2;      // ring RESET with a descriptor read outstanding

  // AXI4-Lite handshakes while a pair of writes is driven
  bit              soft_access_capturing = 1'b0;
  int unsigned     soft_access_aw_count = 0;
  int unsigned     soft_access_w_count = 0;
  longint unsigned soft_access_aw_cycle[$];
  longint unsigned soft_access_b_cycle[$];
  logic [1:0]      soft_access_b_resp[$];

  // Front end read command held in the answer cycle, for coverage only
  bit              soft_access_front_held = 1'b0;

  int unsigned     soft_access_trials = 0;
  int unsigned     soft_access_meanwhile = 0;  // writes answered with SOFT_RESET_BUSY still set
  int unsigned     soft_access_front_trials = 0;

  // ==========================================================================
  // SOFT ACCESS: PORT TRACKER
  // ==========================================================================
  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      soft_access_aw_count++;
      if (soft_access_capturing) soft_access_aw_cycle.push_back(cycle);
    end
    if (s_axil_wvalid && s_axil_wready) soft_access_w_count++;
    if (soft_access_capturing && s_axil_bvalid && s_axil_bready) begin
      soft_access_b_cycle.push_back(cycle);
      soft_access_b_resp.push_back(s_axil_bresp);
    end
    if (rst_n && soft_reset_answer) begin
      soft_access_front_held = u_dut.fe_rd_cmd_valid &&
          !u_dut.rd_unit_cmd_ready[rh_pkg::STREAM_FRONTEND];
    end
  end

  // ==========================================================================
  // SOFT ACCESS: HELPERS
  // ==========================================================================
  // Two AXI4-Lite writes, the second presented gap cycles after the first, or once both beats
  // of the first are taken if that is later. The second may be taken before the first is
  // answered. Returns the answer cycle of each and the cycle in which the second address was
  // taken, as seen on the port.
  task automatic soft_access_write_pair(logic [15:0] first_address, logic [31:0] first_data,
                                        logic [15:0] second_address, logic [31:0] second_data,
                                        int unsigned gap, output longint unsigned first_answer,
                                        output longint unsigned second_answer,
                                        output longint unsigned second_taken);
    /*verilator no_inline_task*/
    logic [15:0] address[2];
    logic [31:0] data[2];
    int unsigned aw_from;
    int unsigned w_from;
    int unsigned presented = 0;
    int unsigned waited = 0;
    longint unsigned second_at;

    address[0] = first_address;
    address[1] = second_address;
    data[0] = first_data;
    data[1] = second_data;
    first_answer = 0;
    second_answer = 0;
    second_taken = 0;
    axil_lock.get(1);
    @(negedge clk);
    soft_access_aw_cycle.delete();
    soft_access_b_cycle.delete();
    soft_access_b_resp.delete();
    soft_access_capturing = 1'b1;
    aw_from = soft_access_aw_count;
    w_from = soft_access_w_count;
    second_at = cycle + gap;

    while (soft_access_b_cycle.size() < 2) begin
      if (presented < 2 && soft_access_aw_count - aw_from == presented &&
          soft_access_w_count - w_from == presented && (presented == 0 || cycle >= second_at))
      begin
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= address[presented];
        s_axil_wvalid  <= 1'b1;
        s_axil_wdata   <= data[presented];
        s_axil_wstrb   <= 4'hF;
        axil_writes_issued++;
        presented++;
      end
      @(negedge clk);
      if (soft_access_aw_count - aw_from == presented) s_axil_awvalid <= 1'b0;
      if (soft_access_w_count - w_from == presented) s_axil_wvalid <= 1'b0;
      if (++waited == axil_timeout) begin
        error($sformatf("AXI4-Lite writes to %h and %h: %0d of 2 answered", first_address,
                        second_address, soft_access_b_cycle.size()));
        break;
      end
    end
    soft_access_capturing = 1'b0;
    axil_last_accept_time = $time;

    for (int i = 0; i < 2; i++) begin
      u_coverage.sample_register_write(address[i], data[i], 4'hF);
      if (ring_of(address[i]) >= 0) u_monitor.note_register_write(ring_of(address[i]));
      if (i < soft_access_b_cycle.size() && soft_access_b_resp[i] != OKAY) begin
        error($sformatf("write %h to %h answered %0d, expected %0d", data[i], address[i],
                        soft_access_b_resp[i], OKAY));
      end
    end
    if (soft_access_b_cycle.size() == 2) begin
      first_answer = soft_access_b_cycle[0];
      second_answer = soft_access_b_cycle[1];
      second_taken = soft_access_aw_cycle[1];
    end
    axil_lock.put(1);
  endtask

  // A FILTER whose predicate names key 1 without KEY1_ENABLE, so it fails with DESC_ERROR
  function automatic longint unsigned soft_access_bad_filter(int unsigned ring);
    /*verilator no_inline_task*/
    side_t side;
    op_job_t job;
    if (!reset_irq_keys.exists(RESET_IRQ_SMALL_ROWS)) begin
      reset_irq_keys[RESET_IRQ_SMALL_ROWS] = domain_keys(RESET_IRQ_SMALL_ROWS, 1000, 0);
    end
    side = side_default(reset_irq_keys[RESET_IRQ_SMALL_ROWS]);
    side.records = 1'b1;
    job = op_job_default(side);
    job.opcode = OP_FILTER;
    job.untouched = 1'b1;
    job.predicate[0] = predicate_new(COLUMN_KEY1, PREDICATE_EQUAL, 0, 0);
    return post_op(ring, job, '{0, 0, 0}, CODE_DESC_ERROR);
  endfunction

  task automatic soft_access_arm_error(string what);
    /*verilator no_inline_task*/
    longint unsigned waiting[$];
    bit done;
    waiting = {soft_access_bad_filter(SOFT_ACCESS_FLAG_RING)};
    doorbell(SOFT_ACCESS_FLAG_RING);
    reset_irq_wait_done(waiting, RESET_IRQ_HANG_LIMIT, done);
    if (!done) begin
      error($sformatf("%s: the FILTER that fails with DESC_ERROR did not complete", what));
      reset_irq_dump(what);
      finish_test();
    end
    reset_irq_check_completions();
    wait_cycles(RESET_IRQ_SETTLE);
    soft_lines_expect_flags(SOFT_ACCESS_FLAG_RING, 2'b10, {what, ", before the soft reset"});
  endtask

  // Software's side of the answer: the jobs completed so far are checked and every other
  // posting is taken back
  function automatic void soft_access_take_back();
    /*verilator no_inline_task*/
    reset_irq_check_completions();
    revoke('1, 1'b1, 1'b1);
    forget_revoked();
    u_monitor.clear_causes();
  endfunction

  function automatic string soft_access_kind_name(int kind);
    /*verilator no_inline_task*/
    case (kind)
      SOFT_ACCESS_CLEAR: return "W1C of the error flag";
      SOFT_ACCESS_MASK:  return "IRQ_MASK write";
      default:           return "COALESCE write";
    endcase
  endfunction

  function automatic string soft_access_mode_name(int mode);
    /*verilator no_inline_task*/
    case (mode)
      SOFT_ACCESS_IDLE: return "SOFT_RESET, engine idle";
      SOFT_ACCESS_BUSY: return "SOFT_RESET, descriptor read outstanding";
      default:          return "ring RESET, descriptor read outstanding";
    endcase
  endfunction

  task automatic soft_access_expect(logic [15:0] address, logic [31:0] expected, string name,
                                    string what);
    /*verilator no_inline_task*/
    logic [31:0] value;
    axil_read(address, value);
    if (value != expected) begin
      error($sformatf("%s: ring %0d %s reads %h, expected %h", what, ring_of(address), name,
                      value, expected));
    end
  endtask

  // Gaps that aim a pair of writes at each offset in turn. An offset missed is tried again
  // with the gap moved by the miss, while the gap can still move.
  function automatic void soft_access_aim(ref int gap[int], ref int targets[$], input int target,
                                          input int reached);
    /*verilator no_inline_task*/
    int moved = gap[target] + target - reached;
    if (moved < 1) moved = 1;
    if (moved != gap[target]) begin
      gap[target] = moved;
      targets.push_back(target);
    end
  endfunction

  // ==========================================================================
  // RING REGISTER WRITES AFTER THE SOFT RESET ANSWER
  // ==========================================================================
  // A write of one kind presented gap cycles after the first write of the pair, which is
  // SOFT_RESET or, for the control, the RESET of the write's own ring. Once the reset has
  // ended, a write after SOFT_RESET must have taken effect and one after the ring RESET must
  // not. Returns the offset of the write's answer from the reset's answer.
  task automatic soft_access_write_trial(int kind, int mode, int unsigned gap,
                                         output int reached);
    /*verilator no_inline_task*/
    int unsigned ring = kind == SOFT_ACCESS_CLEAR ? SOFT_ACCESS_FLAG_RING :
        (mode == SOFT_ACCESS_RING ? SOFT_ACCESS_RESET_RING : SOFT_ACCESS_VALUE_RING);
    logic [15:0] reset_address;
    logic [31:0] reset_value;
    logic [15:0] address;
    logic [31:0] value;
    logic [31:0] kept;
    logic [31:0] status;
    longint unsigned descriptor;
    longint unsigned answer;
    longint unsigned event_answer;
    longint unsigned event_taken;
    longint unsigned start;
    string name;
    string what;
    string reset_name = "SOFT_RESET";
    string busy_name;
    bit busy;

    case (kind)
      SOFT_ACCESS_CLEAR: begin
        address = ring_reg(ring, RING_IRQ_STATUS);
        value = 32'h1 << IRQ_ERROR;
        kept = 32'h0;
        name = "IRQ_STATUS";
      end
      SOFT_ACCESS_MASK: begin
        address = ring_reg(ring, RING_IRQ_MASK);
        value = (soft_access_trials % 2 == 0) ? 32'h1 : 32'h2;
        kept = 32'h3;
        name = "IRQ_MASK";
      end
      default: begin
        address = ring_reg(ring, RING_COALESCE);
        value = 32'h40 + soft_access_trials % 64;
        kept = 32'h0;
        name = "COALESCE";
      end
    endcase
    what = $sformatf("%s, %s of ring %0d presented %0d cycles after the reset write",
                     soft_access_mode_name(mode), soft_access_kind_name(kind), ring, gap);
    soft_access_trials++;
    if (kind == SOFT_ACCESS_CLEAR) soft_access_arm_error(what);

    // Reset write and register write
    if (mode == SOFT_ACCESS_RING) begin
      reset_name = "RESET";
      reset_address = ring_reg(ring, RING_CONTROL);
      reset_value = 32'h1 << RING_RESET;
    end else begin
      reset_address = REG_CONTROL;
      reset_value = 32'h101;
    end
    if (mode != SOFT_ACCESS_IDLE) begin
      int unsigned holder = mode == SOFT_ACCESS_RING ? ring : SOFT_ACCESS_BUSY_RING;
      u_mem.read_latency = mode == SOFT_ACCESS_RING ? SOFT_ACCESS_RESET_LATENCY :
          SOFT_ACCESS_BUSY_LATENCY;
      descriptor = reset_irq_filter(holder, RESET_IRQ_SMALL_ROWS, -1);
      doorbell(holder);
      start = cycle;
      while (!u_mem.read_in_flight(descriptor) && cycle - start < SOFT_ACCESS_FETCH_LIMIT) begin
        @(posedge clk);
      end
      if (!u_mem.read_in_flight(descriptor)) begin
        error($sformatf("%s: the descriptor read of ring %0d was never seen", what, holder));
      end
    end
    soft_access_write_pair(reset_address, reset_value, address, value, gap, answer,
                           event_answer, event_taken);
    reached = int'(event_answer - answer);
    what = $sformatf("%s, %s of ring %0d answered %0d cycles after the %s answer",
                     soft_access_mode_name(mode), soft_access_kind_name(kind), ring, reached,
                     reset_name);

    // Reset end
    if (mode == SOFT_ACCESS_RING) begin
      axil_read(ring_reg(ring, RING_STATUS), status);
      busy = status[RING_RESET_BUSY];
      revoke(8'h1 << ring, 1'b1);
      forget_revoked();
      wait_ring_reset_end(ring);
    end else begin
      if (soft_lines_answer_cycle != answer) begin
        error($sformatf("%s: SOFT_RESET answered at cycle %0d, the bench saw its answer at %0d",
                        what, answer, soft_lines_answer_cycle));
      end
      soft_access_take_back();
      axil_read(REG_STATUS, status);
      busy = status[STATUS_SOFT_RESET_BUSY];
      soft_lines_wait_end(cycle, what);
    end
    u_mem.read_latency = RESET_IRQ_READ_LATENCY;
    wait_cycles(RESET_IRQ_SETTLE);
    if (busy) busy_name = "set";
    else busy_name = "clear";
    $display("MEASURE soft_access_writes %s: address taken %0d cycles from that answer, %s_BUSY %s when read after the write",
             what, longint'(event_taken) - longint'(answer), reset_name, busy_name);

    // A write made while the reset of its own ring is busy is ignored, and one made while the
    // soft reset is busy takes effect
    if (mode == SOFT_ACCESS_RING) begin
      if (!busy) error($sformatf("%s: RESET_BUSY read clear after the write, so the control did not run",
                                 what));
      soft_access_expect(address, kept, name, what);
    end else if (kind == SOFT_ACCESS_CLEAR) begin
      soft_lines_expect_flags(ring, 2'b00, what);
      if (irq_ring[ring]) error($sformatf("%s: irq_ring[%0d] high after the W1C", what, ring));
    end else begin
      soft_access_expect(address, value, name, what);
    end
    if (mode == SOFT_ACCESS_BUSY && !busy) begin
      error($sformatf("%s: SOFT_RESET_BUSY read clear after the write, so it was not made meanwhile",
                      what));
    end
    if (mode != SOFT_ACCESS_RING && busy) soft_access_meanwhile++;

    // Registers and rings as before
    if (kind != SOFT_ACCESS_CLEAR && mode != SOFT_ACCESS_RING) axil_write(address, kept);
    if (mode == SOFT_ACCESS_RING) begin
      ring_index[ring] = 0;
      rh_model_ring_reset(ring);
      axil_write(ring_reg(ring, RING_CONTROL), 32'h1 << RING_ENABLE);
    end else begin
      soft_lines_restart();
    end
  endtask

  // Every offset of the window is aimed at, and each must be reached
  task automatic soft_access_write_sweep(int kind, int mode);
    /*verilator no_inline_task*/
    int gap[int];
    int targets[$];
    bit reached[int];
    int offset;
    for (int target = SOFT_ACCESS_FIRST; target <= SOFT_ACCESS_LAST; target++) begin
      gap[target] = target;
      targets.push_back(target);
    end
    for (int pass = 0; pass < SOFT_ACCESS_PASSES && targets.size() != 0; pass++) begin
      int aimed[$] = targets;
      targets.delete();
      foreach (aimed[i]) begin
        if (reached.exists(aimed[i])) continue;
        soft_access_write_trial(kind, mode, gap[aimed[i]], offset);
        reached[offset] = 1'b1;
        if (offset != aimed[i]) soft_access_aim(gap, targets, aimed[i], offset);
      end
    end
    for (int target = SOFT_ACCESS_FIRST; target <= SOFT_ACCESS_LAST; target++) begin
      if (!reached.exists(target)) begin
        error($sformatf("%s: no %s was answered %0d cycles after the reset's answer",
                        soft_access_mode_name(mode), soft_access_kind_name(kind), target));
      end
    end
  endtask

  // Ring 2 holds ERROR and ring 3 IRQ_MASK 0x3 and COALESCE 0. A W1C of ERROR on ring 2, or a
  // write of IRQ_MASK or COALESCE on ring 3, is answered at every offset from 2 to 14 cycles
  // after the SOFT_RESET answer, with the engine idle and with a descriptor read outstanding
  // across the window. Ring 4 shows the same writes ignored during its own RESET.
  task automatic test_soft_reset_ring_writes();
    /*verilator no_inline_task*/
    int unsigned rings[$] = {SOFT_ACCESS_FLAG_RING, SOFT_ACCESS_VALUE_RING,
                             SOFT_ACCESS_RESET_RING, SOFT_ACCESS_BUSY_RING};
    reset_irq_memory();
    engine_enable();
    foreach (rings[i]) setup_ring(rings[i], 16);
    for (int mode = SOFT_ACCESS_IDLE; mode <= SOFT_ACCESS_BUSY; mode++) begin
      for (int kind = SOFT_ACCESS_CLEAR; kind <= SOFT_ACCESS_COALESCE; kind++) begin
        soft_access_write_sweep(kind, mode);
      end
    end
    soft_access_write_sweep(SOFT_ACCESS_MASK, SOFT_ACCESS_RING);
    soft_access_write_sweep(SOFT_ACCESS_COALESCE, SOFT_ACCESS_RING);
    $display("MEASURE soft_access_writes %0d trials, %0d writes after SOFT_RESET answered with SOFT_RESET_BUSY still set",
             soft_access_trials, soft_access_meanwhile);
    soft_lines_run(rings, "after the sweep");
    check_jobs_done();
  endtask

  // ==========================================================================
  // READS AFTER THE SOFT RESET ANSWER
  // ==========================================================================
  // Every ring gets two FILTERs, so that descriptor prefetches and parameter block reads are
  // requested together, with reads answered after 40 cycles and ARREADY high. The last
  // doorbell and SOFT_RESET are written as a pair, SOFT_RESET presented gap cycles after the
  // doorbell. No read may be first presented once ARREADY has been high in four cycles after
  // the answer. Returns the offset of the SOFT_RESET answer from the doorbell's.
  task automatic soft_access_read_trial(int unsigned gap, int trial, output int reached);
    /*verilator no_inline_task*/
    int unsigned rings[$] = {0, 1, 2, 3, 4, 5, 6, 7};
    int unsigned after[$];
    longint unsigned bell;
    longint unsigned answer;
    longint unsigned taken;
    string what;
    string held_name;

    for (int i = 0; i < 2; i++) begin
      foreach (rings[r]) void'(reset_irq_filter(rings[r], RESET_IRQ_SMALL_ROWS, -1));
    end
    for (int r = 0; r < NUM_RINGS - 1; r++) doorbell(r);
    soft_access_write_pair(ring_reg(NUM_RINGS - 1, RING_DOORBELL), 32'h1, REG_CONTROL, 32'h101,
                           gap, bell, answer, taken);
    reached = int'(answer - bell);
    what = $sformatf("SOFT_RESET answered %0d cycles after the last doorbell answer", reached);
    if (soft_lines_answer_cycle != answer) begin
      error($sformatf("%s: the bench saw the SOFT_RESET answer at cycle %0d, not %0d", what,
                      soft_lines_answer_cycle, answer));
    end
    soft_access_take_back();
    soft_lines_wait_end(cycle, what);
    wait_cycles(SOFT_LINES_SETTLE);
    soft_access_trials++;
    if (soft_access_front_held) begin
      soft_access_front_trials++;
      held_name = "waiting";
    end else begin
      held_name = "not waiting";
    end
    $display("MEASURE soft_access_reads %s: front end read command %s in the answer cycle, %0d reads first presented within the allowance, %0d after it",
             what, held_name, soft_lines_ar_allowed, soft_lines_ar_late);
    if (soft_lines_ar_late != 0) begin
      error($sformatf("%s: read address %h first presented %0d cycles after the answer with ARREADY high in %0d of them (%0d late reads)",
                      what, soft_lines_ar_late_address, soft_lines_ar_late_at,
                      soft_lines_ar_late_high, soft_lines_ar_late));
    end
    soft_lines_restart();
    after = {rings[trial % 8], rings[(trial + 3) % 8]};
    soft_lines_run(after, {what, ", after the soft reset"});
  endtask

  task automatic test_soft_reset_read_sweep();
    /*verilator no_inline_task*/
    int gap[int];
    int targets[$];
    bit reached[int];
    int offset;
    int trial = 0;
    soft_lines_quiet_monitor();
    reset_irq_memory();
    u_mem.read_latency = SOFT_ACCESS_READ_LATENCY;
    engine_enable();
    for (int r = 0; r < NUM_RINGS; r++) setup_ring(r, 16);
    for (int target = SOFT_ACCESS_FIRST; target <= SOFT_ACCESS_SWEEP_LAST; target++) begin
      gap[target] = target;
      targets.push_back(target);
    end
    for (int pass = 0; pass < SOFT_ACCESS_PASSES && targets.size() != 0; pass++) begin
      int aimed[$] = targets;
      targets.delete();
      foreach (aimed[i]) begin
        if (reached.exists(aimed[i])) continue;
        soft_access_read_trial(gap[aimed[i]], trial++, offset);
        reached[offset] = 1'b1;
        if (offset != aimed[i]) soft_access_aim(gap, targets, aimed[i], offset);
      end
    end
    $display("MEASURE soft_access_reads %0d trials, %0d offsets reached, %0d with the front end's read command waiting in the answer cycle",
             soft_access_trials, reached.num(), soft_access_front_trials);
    for (int target = SOFT_ACCESS_FIRST; target <= SOFT_ACCESS_SWEEP_LAST; target++) begin
      if (!reached.exists(target)) begin
        error($sformatf("no SOFT_RESET was answered %0d cycles after the last doorbell answer",
                        target));
      end
    end
    if (soft_access_front_trials == 0) begin
      error("no trial had the front end's read command waiting in the answer cycle");
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // SOFT ACCESS: DISPATCH
  // ==========================================================================
  task automatic run_soft_access_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 13;
    found = 1'b1;
    case (name)
      "soft_reset_ring_writes": fork test_soft_reset_ring_writes(); join
      "soft_reset_read_sweep":  fork test_soft_reset_read_sweep(); join
      default: found = 1'b0;
    endcase
  endtask

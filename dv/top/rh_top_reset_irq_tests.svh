  // ==========================================================================
  // RESETS, ABORT AND INTERRUPTS: CONSTANTS AND STATE
  // ==========================================================================
  localparam int unsigned RESET_IRQ_READ_LATENCY = 12;
  localparam int unsigned RESET_IRQ_WRITE_LATENCY = 10;
  localparam int unsigned RESET_IRQ_ROWS = 100;
  localparam int unsigned RESET_IRQ_SMALL_ROWS = 24;
  localparam int RESET_IRQ_ABORT_FIRST = -24;  // ABORT answers around the first data read
  localparam int RESET_IRQ_ABORT_LAST = 4;
  // A 100-row FILTER ends within a few hundred cycles here, and an aborted job reports within
  // 2,000 cycles of its last read response, so a job still silent after this is hung
  localparam int unsigned RESET_IRQ_HANG_LIMIT = 2500;
  localparam int unsigned RESET_IRQ_HANGS = 3;     // hangs after which a sweep stops
  localparam int unsigned RESET_IRQ_SETTLE = 64;

  // Port tracker, in bench cycles, 0 until seen
  longint unsigned reset_irq_read_low = 0;
  longint unsigned reset_irq_read_high = 0;
  longint unsigned reset_irq_read_cycle = 0;     // first data read presented
  longint unsigned reset_irq_status_line = 0;
  longint unsigned reset_irq_status_aw_cycle = 0;
  longint unsigned reset_irq_status_b_cycle = 0;
  longint unsigned reset_irq_answer_cycle = 0;   // last AXI4-Lite write answered
  longint unsigned reset_irq_msi_aw_cycle[NUM_RINGS] = '{default: 0};  // last MSI address
  longint unsigned reset_irq_writes[8][$];        // write addresses by ID, awaiting their B
  int              reset_irq_lag = 0;             // AXI4-Lite write start to its answer
  bit              reset_irq_open[longint unsigned];  // jobs that may report ABORTED
  int              reset_irq_keys[int];            // key set by row count

  // ==========================================================================
  // RESETS, ABORT AND INTERRUPTS: PORT TRACKER
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (reset_irq_writes[i]) reset_irq_writes[i].delete();
    end else begin
      if (m_axi_arvalid && reset_irq_read_cycle == 0 && m_axi_araddr >= reset_irq_read_low &&
          m_axi_araddr < reset_irq_read_high) begin
        reset_irq_read_cycle = cycle;
      end

      if (m_axi_awvalid && reset_irq_status_aw_cycle == 0 && reset_irq_status_line != 0 &&
          m_axi_awaddr == reset_irq_status_line) begin
        reset_irq_status_aw_cycle = cycle;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        reset_irq_writes[m_axi_awid].push_back(longint'(m_axi_awaddr));
        for (int r = 0; r < NUM_RINGS; r++) begin
          if (m_axi_awlen == 0 && u_monitor.msi_enabled[r] &&
              (u_monitor.msi_address[r] & ~64'h3F) == longint'(m_axi_awaddr)) begin
            reset_irq_msi_aw_cycle[r] = cycle;
          end
        end
      end
      if (m_axi_bvalid && m_axi_bready && reset_irq_writes[m_axi_bid].size() != 0) begin
        automatic longint unsigned address = reset_irq_writes[m_axi_bid].pop_front();
        if (reset_irq_status_line != 0 && address == reset_irq_status_line) begin
          reset_irq_status_b_cycle = cycle;
        end
      end

      if (s_axil_bvalid && s_axil_bready) reset_irq_answer_cycle = cycle;
    end
  end

  // ==========================================================================
  // RESETS, ABORT AND INTERRUPTS: HELPERS
  // ==========================================================================
  // Reads answered 12 cycles after AR, write responses 10 cycles after the last W beat, every
  // ready high and responses in order
  function automatic void reset_irq_memory();
    /*verilator no_inline_task*/
    u_mem.read_latency = RESET_IRQ_READ_LATENCY;
    u_mem.write_latency = RESET_IRQ_WRITE_LATENCY;
    u_mem.set_backpressure(100);
    u_mem.reorder = 1'b0;
  endfunction

  // FILTER of a record stream without a null array, about half selected, bitmap in output 1.
  // Jobs of one size share their keys and start their buffers on a 4 KB page, so that each
  // trial of a sweep moves the same bytes at the same cycles.
  function automatic longint unsigned reset_irq_filter(int unsigned ring, int unsigned rows,
                                                       int expect_code = CODE_SUCCESS);
    /*verilator no_inline_task*/
    side_t side;
    op_job_t job;
    if (!reset_irq_keys.exists(rows)) reset_irq_keys[rows] = domain_keys(rows, 1000, 0);
    heap_next = (heap_next + 4095) & ~64'hFFF;
    side = side_default(reset_irq_keys[rows]);
    side.records = 1'b1;
    side.record_nulls = 1'b0;
    side.rowid_base = 64'h0300_0000;
    job = op_job_default(side);
    job.opcode = OP_FILTER;
    job.bitmap = 1'b1;
    job.predicate[0] = predicate_new(COLUMN_KEY0, PREDICATE_RANGE, 0, 499);
    return post_op(ring, job, '{0, 0, 0}, expect_code);
  endfunction

  function automatic void reset_irq_watch(longint unsigned descriptor);
    /*verilator no_inline_task*/
    longint unsigned param = jobs[descriptor].param;
    reset_irq_read_low = rh_param_word(param, 4);
    reset_irq_read_high = reset_irq_read_low + rh_param_word(param, 5);
    reset_irq_read_cycle = 0;
    reset_irq_status_line = descriptor;
    reset_irq_status_aw_cycle = 0;
    reset_irq_status_b_cycle = 0;
  endfunction

  // Answer cycle of the AXI4-Lite write that just returned
  task automatic reset_irq_answer(output longint unsigned answer);
    /*verilator no_inline_task*/
    @(negedge clk);
    answer = reset_irq_answer_cycle;
  endtask

  // Writes a register so that its answer lands at cycle target, and returns the answer cycle.
  // The lag from the start of a write to its answer is learned from each write.
  task automatic reset_irq_write_at(longint unsigned target, logic [15:0] address,
                                    logic [31:0] data, output longint unsigned answer);
    /*verilator no_inline_task*/
    longint unsigned start = target - longint'(reset_irq_lag);
    if (cycle > start) error($sformatf("write to %h cannot start by cycle %0d", address, start));
    while (cycle < start) @(posedge clk);
    start = cycle;
    axil_write(address, data);
    reset_irq_answer(answer);
    reset_irq_lag = int'(answer - start);
  endtask

  task automatic reset_irq_learn_lag();
    /*verilator no_inline_task*/
    longint unsigned answer;
    longint unsigned start;
    wait_cycles(1);
    start = cycle;
    axil_write(ring_reg(NUM_RINGS - 1, RING_COALESCE), 32'h0);
    reset_irq_answer(answer);
    reset_irq_lag = int'(answer - start);
  endtask

  task automatic reset_irq_doorbell(int unsigned ring, output longint unsigned answer);
    /*verilator no_inline_task*/
    doorbell(ring);
    reset_irq_answer(answer);
  endtask

  // Waits until every listed job has its status response; returns 0 on a time-out.
  task automatic reset_irq_wait_done(longint unsigned descriptors[$], longint unsigned limit,
                                     output bit done);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    done = 1'b0;
    while (!done && cycle - start < limit) begin
      done = 1'b1;
      foreach (descriptors[i]) if (!status_done(descriptors[i])) done = 1'b0;
      if (!done) @(posedge clk);
    end
  endtask

  function automatic int reset_irq_code(longint unsigned descriptor);
    /*verilator no_inline_task*/
    logic [31:0] status = rh_desc_status_word(descriptor);
    return int'(status[7:0]);
  endfunction

  // Checks every status response seen so far. An open job may report ABORTED instead of its
  // own outcome.
  function automatic void reset_irq_check_completions();
    /*verilator no_inline_task*/
    while (completion_cursor < u_monitor.completions.size()) begin
      longint unsigned address = u_monitor.completions[completion_cursor].address;
      int unsigned ring = u_monitor.completions[completion_cursor].ring;
      logic [1:0] resp = u_monitor.completions[completion_cursor].resp;
      completion_cursor++;
      if (resp != OKAY) begin
        error($sformatf("status write to %h answered %0d", address, resp));
        continue;
      end
      ring_good[ring]++;
      if (reset_irq_open.exists(address) && reset_irq_code(address) == CODE_ABORTED) begin
        jobs[address].forced_code = CODE_ABORTED;
      end
      check_job(address);
    end
    verify_op_jobs();
  endfunction

  task automatic reset_irq_dump(string what);
    /*verilator no_inline_task*/
    note($sformatf("%s: %0d reads and %0d writes outstanding at the memory", what,
                   u_mem.reads_outstanding, u_mem.outstanding_writes()));
    dump_rings();
  endtask

  // After a hang, rst_n and the rings set up again, so that the sweep goes on
  task automatic reset_irq_recover(int unsigned rings[$], int unsigned count);
    /*verilator no_inline_task*/
    revoke('1, 1'b1);
    forget_revoked();
    apply_reset();
    completion_cursor = u_monitor.completions.size();
    rh_model_reset();
    engine_enable();
    foreach (rings[i]) setup_ring(rings[i], count);
  endtask

  // Flags of a ring against what its last jobs should have raised, then cleared
  task automatic reset_irq_expect_flags(int unsigned ring, logic [31:0] expected, string what);
    /*verilator no_inline_task*/
    logic [31:0] flags;
    axil_read(ring_reg(ring, RING_IRQ_STATUS), flags);
    if (flags != expected) begin
      error($sformatf("%s: ring %0d IRQ_STATUS %h, expected %h", what, ring, flags, expected));
    end
    if (irq_ring[ring] != (expected != 0)) begin
      error($sformatf("%s: irq_ring[%0d] is %0d with IRQ_STATUS expected %h", what, ring,
                      irq_ring[ring], expected));
    end
    if (flags != 0) axil_write(ring_reg(ring, RING_IRQ_STATUS), flags);
  endtask

  task automatic reset_irq_soft_reset_end(longint unsigned answer, output bit ended);
    /*verilator no_inline_task*/
    logic [31:0] status;
    ended = 1'b0;
    while (!ended && cycle - answer < RESET_IRQ_HANG_LIMIT) begin
      axil_read(REG_STATUS, status);
      ended = !status[STATUS_SOFT_RESET_BUSY];
    end
  endtask

  // ==========================================================================
  // ABORT IN THE CYCLE A WRITE STREAM OPENS
  // ==========================================================================
  // One FILTER of 100 rows on ring 1, with ABORT answered offset cycles from its first data
  // read (none without with_abort), and a FILTER rung on ring 2 after it. Both must report
  // exactly one status, the first ABORTED or its own outcome. Returns the first data read and
  // the ABORT answer relative to the doorbell answer, and whether the engine hung.
  task automatic abort_open_trial(bit with_abort, int offset, int read_delta, output int read_at,
                                  output int answer_at, output int code, output bit hung);
    /*verilator no_inline_task*/
    longint unsigned first;
    longint unsigned other;
    longint unsigned bell;
    longint unsigned answer = 0;
    longint unsigned waiting[$];
    int unsigned statuses[2] = '{u_monitor.status_count[1], u_monitor.status_count[2]};
    bit done;

    first = reset_irq_filter(1, RESET_IRQ_ROWS, -1);
    reset_irq_open[first] = 1'b1;
    reset_irq_watch(first);
    reset_irq_doorbell(1, bell);
    if (with_abort) begin
      reset_irq_write_at(bell + longint'(read_delta + offset), ring_reg(1, RING_CONTROL), 32'h3,
                         answer);
    end
    other = reset_irq_filter(2, RESET_IRQ_SMALL_ROWS);
    doorbell(2);

    waiting = {first, other};
    reset_irq_wait_done(waiting, RESET_IRQ_HANG_LIMIT, done);
    read_at = reset_irq_read_cycle == 0 ? -1 : int'(reset_irq_read_cycle - bell);
    answer_at = with_abort ? int'(answer - bell) : -1;
    code = -1;
    hung = !done;
    if (hung) begin
      error($sformatf("ABORT %0d cycles from the first data read: the FILTER %s and the FILTER on ring 2 %s after %0d cycles",
                      answer_at - read_delta, status_done(first) ? "reported" : "never reported",
                      status_done(other) ? "ran" : "never ran", RESET_IRQ_HANG_LIMIT));
      reset_irq_dump("hung");
      return;
    end
    reset_irq_check_completions();
    code = reset_irq_code(first);
    if (!with_abort && code != CODE_SUCCESS) error($sformatf("FILTER without ABORT reports %h", code));
    if (code != CODE_SUCCESS && code != CODE_ABORTED) begin
      error($sformatf("FILTER reports %h, SUCCESS or ABORTED expected", code));
    end
    wait_cycles(RESET_IRQ_SETTLE);
    if (u_monitor.status_count[1] != statuses[0] + 1 || u_monitor.status_count[2] != statuses[1] + 1)
    begin
      error($sformatf("%0d status writes on ring 1 and %0d on ring 2, one each expected",
                      u_monitor.status_count[1] - statuses[0],
                      u_monitor.status_count[2] - statuses[1]));
    end
    reset_irq_expect_flags(1, code == CODE_ABORTED ? 32'h2 : 32'h1, "aborted ring");
    reset_irq_expect_flags(2, 32'h1, "other ring");
  endtask

  // Runs a FILTER without ABORT and returns its first data read after the doorbell answer. The
  // first job after rst_n starts later than the others, so it is run once and not used.
  task automatic abort_open_reference(output int read_delta);
    /*verilator no_inline_task*/
    int answer_at;
    int code;
    bit hung;
    for (int i = 0; i < 2; i++) abort_open_trial(1'b0, 0, 0, read_delta, answer_at, code, hung);
    if (read_delta < 0) error("the FILTER without ABORT read no data");
  endtask

  // ABORT of ring 1 answered at every cycle from 24 before to 4 after its FILTER's first data
  // read, as measured without ABORT. A hung engine is taken through rst_n and the sweep goes on,
  // up to RESET_IRQ_HANGS hangs, so that a run on a broken engine stays short.
  task automatic test_abort_open_sweep();
    /*verilator no_inline_task*/
    int read_delta;
    int read_at;
    int answer_at;
    int code;
    bit hung;
    bit reached[int];
    int targets[$];
    int hung_at[$];
    int unsigned aborted = 0;
    int unsigned rings[$] = {1, 2};
    reset_irq_memory();
    engine_enable();
    foreach (rings[i]) setup_ring(rings[i], 64);
    reset_irq_learn_lag();
    abort_open_reference(read_delta);
    if (read_delta < 0) return;
    $display("MEASURE abort_open first data read %0d cycles after the doorbell answer",
             read_delta);

    for (int offset = RESET_IRQ_ABORT_FIRST; offset <= RESET_IRQ_ABORT_LAST; offset++) begin
      targets.push_back(offset);
    end
    for (int pass = 0; pass < 2 && targets.size() != 0 && hung_at.size() < RESET_IRQ_HANGS;
         pass++) begin
      int missed[$];
      foreach (targets[i]) begin
        int achieved;
        if (hung_at.size() == RESET_IRQ_HANGS) break;
        abort_open_trial(1'b1, targets[i], read_delta, read_at, answer_at, code, hung);
        achieved = answer_at - (read_at >= 0 ? read_at : read_delta);
        reached[achieved] = 1'b1;
        if (hung) begin
          $display("MEASURE abort_open target %0d answered %0d from the first data read: hung",
                   targets[i], achieved);
          hung_at.push_back(achieved);
          reset_irq_recover(rings, 64);
          reset_irq_learn_lag();
          abort_open_reference(read_delta);
        end else begin
          $display("MEASURE abort_open target %0d answered %0d from the first data read: code %0h",
                   targets[i], achieved, code);
          if (code == CODE_ABORTED) aborted++;
          if (read_at >= 0) read_delta = read_at;
        end
      end
      foreach (targets[i]) if (!reached.exists(targets[i])) missed.push_back(targets[i]);
      targets = missed;
    end
    if (hung_at.size() == RESET_IRQ_HANGS) begin
      error($sformatf("the sweep stopped after %0d hangs, at ABORT offsets %p", hung_at.size(),
                      hung_at));
    end else begin
      foreach (targets[i]) begin
        error($sformatf("no ABORT was answered %0d cycles from the first data read", targets[i]));
      end
    end
    $display("MEASURE abort_open %0d offsets reached, %0d hung, %0d ABORTED", reached.size(),
             hung_at.size(), aborted);
    if (aborted == 0 && hung_at.size() == 0) error("no ABORT of the sweep reached the running FILTER");
    check_jobs_done();
  endtask

  // ==========================================================================
  // SOFT RESET JUST BEFORE A STATUS WRITE
  // ==========================================================================
  // A FILTER of 100 rows on ring 0 and a small one on ring 1 behind it, with SOFT_RESET answered
  // offset cycles from the cycle in which ring 0's status address is presented (none when reset
  // is 0). The soft reset must end, and both rings must then run from BASE again. Returns the
  // status address and the answer relative to ring 0's doorbell answer.
  task automatic soft_status_trial(bit reset, int offset, int status_delta,
                                   output int status_at, output int answer_at, output bit hung);
    /*verilator no_inline_task*/
    longint unsigned first;
    longint unsigned second;
    longint unsigned bell;
    longint unsigned answer;
    longint unsigned waiting[$];
    bit done;

    first = reset_irq_filter(0, RESET_IRQ_ROWS);
    second = reset_irq_filter(1, RESET_IRQ_SMALL_ROWS);
    reset_irq_watch(first);
    reset_irq_doorbell(0, bell);
    doorbell(1);
    answer_at = -1;
    hung = 1'b0;
    if (!reset) begin
      waiting = {first, second};
      reset_irq_wait_done(waiting, RESET_IRQ_HANG_LIMIT, done);
      if (!done) error("the two FILTERs without a soft reset did not complete");
      reset_irq_check_completions();
      status_at = reset_irq_status_aw_cycle == 0 ? -1 : int'(reset_irq_status_aw_cycle - bell);
      return;
    end

    reset_irq_write_at(bell + longint'(status_delta + offset), REG_CONTROL, 32'h101, answer);
    answer_at = int'(answer - bell);
    revoke('1, 1'b1, 1'b1);
    forget_revoked();
    u_monitor.clear_causes();
    reset_irq_soft_reset_end(answer, done);
    status_at = reset_irq_status_aw_cycle == 0 ? -1 : int'(reset_irq_status_aw_cycle - bell);
    if (!done) begin
      hung = 1'b1;
      error($sformatf("SOFT_RESET_BUSY still set %0d cycles after the answer, answered %s from ring 0's status address",
                      RESET_IRQ_HANG_LIMIT,
                      status_at < 0 ? "none presented" : $sformatf("%0d", answer_at - status_at)));
      reset_irq_dump("soft reset hung");
      return;
    end
    drain_checked();

    // Read-only ring state at reset, then both rings run again from BASE
    for (int r = 0; r < 2; r++) begin
      axil_expect(ring_reg(r, RING_JOBS_DONE), 0);
      axil_expect(ring_reg(r, RING_STATUS), 0, 32'h1 << RING_RUNNING);
      ring_good[r] = 0;
      ring_index[r] = 0;
    end
    rh_model_soft_reset();
    waiting = {reset_irq_filter(0, RESET_IRQ_SMALL_ROWS), reset_irq_filter(1, RESET_IRQ_SMALL_ROWS)};
    doorbell(0);
    doorbell(1);
    reset_irq_wait_done(waiting, RESET_IRQ_HANG_LIMIT, done);
    if (!done) begin
      hung = 1'b1;
      error("no ring ran after the soft reset ended");
      reset_irq_dump("after the soft reset");
      return;
    end
    reset_irq_check_completions();
  endtask

  // Runs the two FILTERs without a soft reset and returns ring 0's status address after its
  // doorbell answer. The first job after rst_n starts later than the others, so it is run once
  // and not used.
  task automatic soft_status_reference(output int status_delta);
    /*verilator no_inline_task*/
    int answer_at;
    bit hung;
    for (int i = 0; i < 2; i++) soft_status_trial(1'b0, 0, 0, status_delta, answer_at, hung);
    if (status_delta < 0) error("ring 0's status address was never seen");
  endtask

  // SOFT_RESET answered from three cycles before to one after ring 0's status address is
  // presented, one cycle before it included
  task automatic test_soft_reset_status();
    /*verilator no_inline_task*/
    int status_delta;
    int status_at;
    int answer_at;
    bit hung;
    bit reached[int];
    int targets[$] = {-3, -2, -1, 0, 1};
    int hung_at[$];
    int unsigned rings[$] = {0, 1};
    reset_irq_memory();
    engine_enable();
    foreach (rings[i]) setup_ring(rings[i], 16);
    reset_irq_learn_lag();
    soft_status_reference(status_delta);
    if (status_delta < 0) return;
    $display("MEASURE soft_status ring 0 status address %0d cycles after the doorbell answer",
             status_delta);

    for (int pass = 0; pass < 2 && targets.size() != 0 && hung_at.size() < RESET_IRQ_HANGS;
         pass++) begin
      int missed[$];
      foreach (targets[i]) begin
        int achieved;
        string seen;
        string outcome;
        if (hung_at.size() == RESET_IRQ_HANGS) break;
        soft_status_trial(1'b1, targets[i], status_delta, status_at, answer_at, hung);
        achieved = answer_at - (status_at >= 0 ? status_at : status_delta);
        reached[achieved] = 1'b1;
        if (status_at >= 0) seen = "presented";
        else seen = "never presented";
        if (hung) outcome = "hung";
        else outcome = "ended";
        $display("MEASURE soft_status target %0d answered %0d from ring 0's status address (%s): %s",
                 targets[i], achieved, seen, outcome);
        if (status_at >= 0) status_delta = status_at;
        if (hung) begin
          hung_at.push_back(achieved);
          reset_irq_recover(rings, 16);
          reset_irq_learn_lag();
          soft_status_reference(status_delta);
        end
      end
      foreach (targets[i]) if (!reached.exists(targets[i])) missed.push_back(targets[i]);
      targets = missed;
    end
    if (hung_at.size() == RESET_IRQ_HANGS) begin
      error($sformatf("stopped after %0d soft resets hung, at offsets %p", hung_at.size(),
                      hung_at));
    end else if (!reached.exists(-1)) begin
      error("no SOFT_RESET was answered one cycle before ring 0's status address");
    end
    $display("MEASURE soft_status %0d offsets reached, %0d hung", reached.size(), hung_at.size());
    check_jobs_done();
  endtask

  // ==========================================================================
  // SOFT RESET AND THE INTERRUPT STATE
  // ==========================================================================
  task automatic reset_irq_one_job(int unsigned ring, output longint unsigned status_b);
    /*verilator no_inline_task*/
    longint unsigned waiting[$];
    bit done;
    waiting = {reset_irq_filter(ring, RESET_IRQ_SMALL_ROWS)};
    reset_irq_watch(waiting[0]);
    doorbell(ring);
    reset_irq_wait_done(waiting, RESET_IRQ_HANG_LIMIT, done);
    if (!done) begin
      error($sformatf("the FILTER on ring %0d did not complete", ring));
      reset_irq_dump("one job");
      finish_test();
    end
    reset_irq_check_completions();
    @(negedge clk);
    status_b = reset_irq_status_b_cycle;
  endtask

  task automatic reset_irq_soft_reset(output longint unsigned answer);
    /*verilator no_inline_task*/
    bit ended;
    axil_write(REG_CONTROL, 32'h101);
    reset_irq_answer(answer);
    u_monitor.clear_causes();
    reset_irq_soft_reset_end(answer, ended);
    if (!ended) begin
      error("SOFT_RESET_BUSY never cleared");
      reset_irq_dump("soft reset");
      finish_test();
    end
    rh_model_soft_reset();
    foreach (ring_good[r]) ring_good[r] = 0;
    foreach (ring_index[r]) ring_index[r] = 0;
  endtask

  // Ring 0 counts its completions with COALESCE 2, then with COALESCE 8, a watchdog of 500 and
  // of 3,000 cycles and MSI_ENABLE. A completion counted before a soft reset must neither count
  // after it nor start a watchdog that outlives it. The flags after each soft reset are then
  // shown to be raised by the count and the watchdog as usual.
  task automatic test_soft_reset_irq_state();
    /*verilator no_inline_task*/
    int unsigned watchdogs[2] = '{500, 3000};
    longint unsigned answer;
    longint unsigned status_b;
    reset_irq_memory();
    engine_enable();
    setup_ring(0, 16);

    // Coalescing count
    axil_write(ring_reg(0, RING_COALESCE), 32'd2);
    reset_irq_one_job(0, status_b);
    wait_cycles(50);
    reset_irq_expect_flags(0, 32'h0, "one completion of two");
    reset_irq_soft_reset(answer);
    reset_irq_one_job(0, status_b);
    wait_cycles(50);
    reset_irq_expect_flags(0, 32'h0, "first completion after the soft reset");
    reset_irq_one_job(0, status_b);
    wait_cycles(50);
    reset_irq_expect_flags(0, 32'h1, "second completion after the soft reset");

    // Coalescing watchdog and MSI
    setup_msi(0);
    axil_write(ring_reg(0, RING_COALESCE), 32'd8);
    foreach (watchdogs[i]) begin
      longint unsigned start;
      longint unsigned msi_before;
      int unsigned msis;
      axil_write(ring_reg(0, RING_WATCHDOG), watchdogs[i]);
      reset_irq_one_job(0, status_b);
      reset_irq_soft_reset(answer);
      msi_before = reset_irq_msi_aw_cycle[0];
      while (cycle < answer + watchdogs[i] + 500) @(posedge clk);
      reset_irq_expect_flags(0, 32'h0,
                             $sformatf("WATCHDOG %0d cycles after a soft reset", watchdogs[i]));
      if (reset_irq_msi_aw_cycle[0] != msi_before) begin
        error($sformatf("WATCHDOG %0d: ring 0 sent an MSI %0d cycles after the soft reset",
                        watchdogs[i], reset_irq_msi_aw_cycle[0] - answer));
      end

      // The watchdog still runs for a completion after the soft reset
      msis = u_monitor.msi_count[0];
      reset_irq_one_job(0, status_b);
      start = status_b;
      while (!irq_ring[0] && cycle - start < watchdogs[i] + 500) @(posedge clk);
      if (!irq_ring[0]) begin
        error($sformatf("WATCHDOG %0d never flagged a completion after the soft reset",
                        watchdogs[i]));
      end else if (cycle - start < watchdogs[i] - 20) begin
        error($sformatf("WATCHDOG %0d flagged a completion after %0d cycles", watchdogs[i],
                        cycle - start));
      end
      wait_cycles(200);
      if (u_monitor.msi_count[0] != msis + 1) begin
        error($sformatf("WATCHDOG %0d: %0d MSIs for the flagged completion, one expected",
                        watchdogs[i], u_monitor.msi_count[0] - msis));
      end
      reset_irq_expect_flags(0, 32'h1, $sformatf("WATCHDOG %0d after its completion",
                                                watchdogs[i]));
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // RING RESET JUST AFTER A COMPLETION
  // ==========================================================================
  // Ring 0 with COALESCE 0 and MSI_ENABLE runs one FILTER of 100 rows, and RESET is answered
  // offset cycles from its status write's response (none without with_reset). Once RESET_BUSY
  // clears, the flags must be clear and irq_ring[0] low, and up to two cycles after the
  // response no MSI of ring 0 may follow the answer. A RESET answered before the status address
  // was presented aborts the job, which software then takes back. Returns the status response
  // and the answer after the doorbell answer, -1 where there was none.
  task automatic ring_reset_flag_trial(bit with_reset, int offset, int status_delta,
                                       output int status_at, output int answer_at);
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    longint unsigned bell;
    longint unsigned answer = 0;
    longint unsigned waiting[$];
    longint unsigned msi_before;
    bit issued;
    bit done;
    logic [31:0] value;

    descriptor = reset_irq_filter(0, RESET_IRQ_ROWS);
    reset_irq_watch(descriptor);
    reset_irq_doorbell(0, bell);
    answer_at = -1;
    issued = 1'b1;
    msi_before = reset_irq_msi_aw_cycle[0];
    if (with_reset) begin
      reset_irq_write_at(bell + longint'(status_delta + offset), ring_reg(0, RING_CONTROL),
                         32'h4, answer);
      answer_at = int'(answer - bell);
      issued = reset_irq_status_aw_cycle != 0 && reset_irq_status_aw_cycle < answer;
      if (!issued) begin
        revoke(8'h01, 1'b1);
        forget_revoked();
      end
    end

    if (issued) begin
      waiting = {descriptor};
      reset_irq_wait_done(waiting, RESET_IRQ_HANG_LIMIT, done);
      if (!done) begin
        error("the FILTER's status write got no response");
        reset_irq_dump("ring reset");
        finish_test();
      end
    end
    if (with_reset) wait_ring_reset_end(0);
    @(negedge clk);
    status_at = reset_irq_status_b_cycle == 0 ? -1 : int'(reset_irq_status_b_cycle - bell);
    reset_irq_check_completions();
    wait_cycles(RESET_IRQ_SETTLE);
    if (!with_reset) begin
      reset_irq_expect_flags(0, 32'h1, "completion without a ring reset");
      return;
    end

    reset_irq_expect_flags(0, 32'h0, $sformatf("RESET answered %0d cycles from the status response",
                                               status_at < 0 ? offset : answer_at - status_at));
    axil_read(REG_IRQ_SUMMARY, value);
    if (value[0]) error("IRQ_SUMMARY shows ring 0 after its reset");
    // A RESET answered later may find the MSI already on its way, which the specification
    // leaves open, so it is not checked there
    if (reset_irq_msi_aw_cycle[0] != msi_before && reset_irq_msi_aw_cycle[0] > answer &&
        (status_at < 0 || answer_at - status_at <= 2)) begin
      error($sformatf("RESET answered %0d cycles from the status response: ring 0 sent an MSI %0d cycles after it",
                      status_at < 0 ? offset : answer_at - status_at,
                      reset_irq_msi_aw_cycle[0] - answer));
    end

    // Software reposts from BASE and enables the ring again
    ring_index[0] = 0;
    rh_model_ring_reset(0);
    axil_write(ring_reg(0, RING_CONTROL), 32'h1);
  endtask

  // RESET answered from three cycles before to four after the status write's response, as
  // measured without RESET. The first job after rst_n starts later than the others, so the
  // first of two jobs without RESET is not used.
  task automatic test_ring_reset_flag();
    /*verilator no_inline_task*/
    int status_delta;
    int status_at;
    int answer_at;
    bit reached[int];
    int targets[$];
    reset_irq_memory();
    engine_enable();
    setup_ring(0, 16);
    setup_msi(0);
    reset_irq_learn_lag();
    for (int i = 0; i < 2; i++) ring_reset_flag_trial(1'b0, 0, 0, status_delta, answer_at);
    $display("MEASURE ring_reset_flag status response %0d cycles after the doorbell answer",
             status_delta);

    for (int offset = -3; offset <= 4; offset++) targets.push_back(offset);
    for (int pass = 0; pass < 2 && targets.size() != 0; pass++) begin
      int missed[$];
      foreach (targets[i]) begin
        ring_reset_flag_trial(1'b1, targets[i], status_delta, status_at, answer_at);
        if (status_at >= 0) begin
          reached[answer_at - status_at] = 1'b1;
          status_delta = status_at;
          $display("MEASURE ring_reset_flag target %0d answered %0d from the status response",
                   targets[i], answer_at - status_at);
        end else begin
          $display("MEASURE ring_reset_flag target %0d answered before the status address",
                   targets[i]);
        end
      end
      foreach (targets[i]) if (!reached.exists(targets[i])) missed.push_back(targets[i]);
      targets = missed;
    end
    if (!reached.exists(2)) error("no RESET was answered two cycles after the status response");
    check_jobs_done();
  endtask

  // ==========================================================================
  // RESETS, ABORT AND INTERRUPTS: DISPATCH
  // ==========================================================================
  task automatic run_reset_irq_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 7;
    found = 1'b1;
    case (name)
      "abort_open_sweep":     fork test_abort_open_sweep(); join
      "soft_reset_status":    fork test_soft_reset_status(); join
      "soft_reset_irq_state": fork test_soft_reset_irq_state(); join
      "ring_reset_flag":      fork test_ring_reset_flag(); join
      default: found = 1'b0;
    endcase
  endtask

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
                                                       int expect_code = CODE_SUCCESS,
                                                       bit ioc = 1'b0);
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
    job.ioc = ioc;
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
  // MSI HELD ACROSS A RING RESET: CONSTANTS AND STATE
  // ==========================================================================
  localparam int unsigned MSI_HELD_READ_LATENCY = 40;
  localparam int unsigned MSI_HELD_WRITE_LATENCY = 20;
  localparam int unsigned MSI_HELD_ROWS = 24;
  localparam int unsigned MSI_HELD_SPACING = 25;      // between requests in reset_msi_held
  localparam int unsigned MSI_HELD_RISE = 3201;       // AWREADY rise after ring 0's request
  localparam int unsigned MSI_HELD_BUSY_LIMIT = 2000; // RESET_BUSY after its answer or the rise
  localparam int unsigned MSI_HELD_JOB_LIMIT = 5000;
  localparam int unsigned MSI_HELD_SETTLE = 200;
  localparam int unsigned MSI_HELD_TRIALS = 32;
  localparam int unsigned MSI_HELD_LATER_MIN = 5;
  localparam int unsigned MSI_HELD_LATER_SPAN = 60;

  // Ring reset of a sweep trial against its MSI requests
  typedef enum int {
    MSI_HELD_BEFORE,  // before the requests
    MSI_HELD_HELD,    // after them, while AWREADY is low
    MSI_HELD_RISE_0,  // 0 to 3 cycles after AWREADY rises
    MSI_HELD_LATER    // a few cycles on
  } msi_held_mode_e;

  typedef struct {
    int unsigned     ring;
    longint unsigned presented;
    longint unsigned accepted;  // 0 until seen
    longint unsigned answered;
  } msi_held_msi_t;

  typedef struct {
    int          ring;       // -1 for a write of no ring
    bit          msi;
    bit          status;
    int          msi_index;  // into msi_held_msis, -1 for other writes
    int unsigned beats;
    int unsigned beat;
  } msi_held_write_t;

  bit              msi_held_active = 1'b0;
  bit              msi_held_low = 1'b0;              // AWREADY held low
  longint unsigned msi_held_rise_at = '1;
  longint unsigned msi_held_quiet[NUM_RINGS];       // RESET_BUSY read clear, 0 while allowed
  bit              msi_held_caught[NUM_RINGS];      // one port failure per ring reset
  longint unsigned msi_held_status_b[NUM_RINGS];
  longint unsigned msi_held_requests[NUM_RINGS][$];  // IRQ_STATUS write answers
  msi_held_msi_t   msi_held_msis[$];
  msi_held_write_t msi_held_order[$];               // accepted addresses awaiting W beats
  msi_held_write_t msi_held_responses[8][$];         // by ID, awaiting their B
  msi_held_write_t msi_held_shown;
  bit              msi_held_showing = 1'b0;
  bit              msi_held_merging = 1'b0;          // requests may merge into one MSI
  bit              msi_held_give_back[NUM_RINGS] = '{default: 0};

  // ==========================================================================
  // MSI HELD ACROSS A RING RESET: PORT CHECK
  // ==========================================================================
  // Owner ring of a write burst: an MSI line, a descriptor's status line or a job buffer
  function automatic msi_held_write_t msi_held_classify(longint unsigned address,
                                                        int unsigned beats);
    msi_held_write_t item;
    item.ring = -1;
    item.msi = 1'b0;
    item.status = 1'b0;
    item.msi_index = -1;
    item.beats = beats;
    item.beat = 0;
    if (beats == 1) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (u_monitor.msi_enabled[r] && (u_monitor.msi_address[r] & ~64'h3F) == address) begin
          item.ring = r;
          item.msi = 1'b1;
          return item;
        end
      end
      if (u_monitor.descriptors.exists(address)) begin
        item.ring = int'(u_monitor.descriptors[address].ring);
        item.status = 1'b1;
        return item;
      end
    end
    foreach (u_monitor.regions[i]) begin
      if (address < u_monitor.regions[i].high &&
          u_monitor.regions[i].low < address + 64 * beats &&
          u_monitor.descriptors.exists(u_monitor.regions[i].owner)) begin
        item.ring = int'(u_monitor.descriptors[u_monitor.regions[i].owner].ring);
        return item;
      end
    end
    return item;
  endfunction

  function automatic bit msi_held_broken(int ring);
    if (ring < 0 || msi_held_quiet[ring] == 0 || msi_held_caught[ring]) return 1'b0;
    if (cycle <= msi_held_quiet[ring]) return 1'b0;
    msi_held_caught[ring] = 1'b1;
    return 1'b1;
  endfunction

  function automatic string msi_held_kind(msi_held_write_t item);
    if (item.msi) return "MSI";
    if (item.status) return "status write";
    return "data write";
  endfunction

  // No address, W beat or response of a ring's write after software read its RESET_BUSY clear
  always @(posedge clk) begin
    if (!rst_n) begin
      msi_held_order.delete();
      foreach (msi_held_responses[i]) msi_held_responses[i].delete();
      msi_held_showing = 1'b0;
    end else if (msi_held_active) begin
      // The monitor takes a ring's MSI causes when an MSI address is accepted, but a request
      // made after the engine took that MSI is owed one more MSI after it. Where requests
      // merge, the causes are given back a cycle later and msi_held_check_ring counts the MSIs
      // against the requests instead.
      foreach (msi_held_give_back[r]) begin
        if (msi_held_give_back[r]) u_monitor.msi_causes[r]++;
        msi_held_give_back[r] = 1'b0;
      end

      if (msi_held_low && cycle >= msi_held_rise_at) begin
        u_mem.awready_percent = 100;
        msi_held_low = 1'b0;
      end

      // Write address
      if (m_axi_awvalid && !msi_held_showing) begin
        msi_held_shown = msi_held_classify(longint'(m_axi_awaddr), int'(m_axi_awlen) + 1);
        if (msi_held_shown.msi) begin
          msi_held_shown.msi_index = msi_held_msis.size();
          msi_held_msis.push_back('{msi_held_shown.ring, cycle, 0, 0});
        end
        msi_held_showing = 1'b1;
      end
      if (m_axi_awvalid && msi_held_broken(msi_held_shown.ring)) begin
        error($sformatf("ring %0d: %s address %h presented %0d cycles after RESET_BUSY read clear",
                        msi_held_shown.ring, msi_held_kind(msi_held_shown), m_axi_awaddr,
                        cycle - msi_held_quiet[msi_held_shown.ring]));
      end

      // Write data, in address order, and a beat ahead of its address
      if (m_axi_wvalid) begin
        automatic int index = -1;
        automatic msi_held_write_t item;
        foreach (msi_held_order[i]) begin
          if (msi_held_order[i].beat < msi_held_order[i].beats) begin
            index = i;
            break;
          end
        end
        if (index >= 0) item = msi_held_order[index];
        else if (msi_held_showing) item = msi_held_shown;
        else item.ring = -1;
        if (item.ring >= 0 && msi_held_broken(item.ring)) begin
          error($sformatf("ring %0d: W beat of its %s with strobes %h presented %0d cycles after RESET_BUSY read clear",
                          item.ring, msi_held_kind(item), m_axi_wstrb,
                          cycle - msi_held_quiet[item.ring]));
        end
        if (m_axi_wready && index >= 0) begin
          if (item.msi) begin
            automatic int unsigned offset = int'(u_monitor.msi_address[item.ring] & 64'h3F);
            if (m_axi_wstrb != (64'hF << offset) ||
                m_axi_wdata[8*offset+:32] != ring_msi_data[item.ring]) begin
              error($sformatf("ring %0d: MSI data %h with strobes %h, expected %h with strobes %h",
                              item.ring, m_axi_wdata[8*offset+:32], m_axi_wstrb,
                              ring_msi_data[item.ring], 64'hF << offset));
            end
          end
          msi_held_order[index].beat++;
          if (msi_held_order[index].beat == msi_held_order[index].beats) begin
            msi_held_order.delete(index);
          end
        end
      end

      if (m_axi_awvalid && m_axi_awready) begin
        if (msi_held_shown.msi) begin
          msi_held_msis[msi_held_shown.msi_index].accepted = cycle;
          if (msi_held_merging) msi_held_give_back[msi_held_shown.ring] = 1'b1;
        end
        msi_held_order.push_back(msi_held_shown);
        msi_held_responses[m_axi_awid].push_back(msi_held_shown);
        msi_held_showing = 1'b0;
      end

      // Write response
      if (m_axi_bvalid && m_axi_bready && msi_held_responses[m_axi_bid].size() != 0) begin
        automatic msi_held_write_t item = msi_held_responses[m_axi_bid].pop_front();
        if (item.msi) msi_held_msis[item.msi_index].answered = cycle;
        if (item.status) msi_held_status_b[item.ring] = cycle;
        if (msi_held_broken(item.ring)) begin
          error($sformatf("ring %0d: response to its %s %0d cycles after RESET_BUSY read clear",
                          item.ring, msi_held_kind(item), cycle - msi_held_quiet[item.ring]));
        end
      end
    end
  end

  // ==========================================================================
  // MSI HELD ACROSS A RING RESET: HELPERS
  // ==========================================================================
  // AWREADY low from the next cycle until msi_held_rise_at
  function automatic void msi_held_hold(longint unsigned rise_at);
    /*verilator no_inline_task*/
    u_mem.awready_percent = 0;
    msi_held_rise_at = rise_at;
    msi_held_low = 1'b1;
  endfunction

  // FILTER of 24 rows with IOC
  function automatic longint unsigned msi_held_job(int unsigned ring);
    /*verilator no_inline_task*/
    longint unsigned descriptor = reset_irq_filter(ring, MSI_HELD_ROWS, CODE_SUCCESS);
    rh_mem_write_u64(descriptor + 32, rh_mem_read_u64(descriptor + 32) | 64'h100);
    return descriptor;
  endfunction

  // IRQ_STATUS write that clears ERROR only, answered at target or as soon as it can be
  task automatic msi_held_request(int unsigned ring, longint unsigned target,
                                  output longint unsigned answer);
    /*verilator no_inline_task*/
    if (target > cycle + longint'(reset_irq_lag)) begin
      reset_irq_write_at(target, ring_reg(ring, RING_IRQ_STATUS), 32'h2, answer);
    end else begin
      axil_write(ring_reg(ring, RING_IRQ_STATUS), 32'h2);
      reset_irq_answer(answer);
    end
    msi_held_requests[ring].push_back(answer);
  endtask

  task automatic msi_held_reset(int unsigned ring, longint unsigned target,
                                output longint unsigned answer);
    /*verilator no_inline_task*/
    if (target > cycle + longint'(reset_irq_lag)) begin
      reset_irq_write_at(target, ring_reg(ring, RING_CONTROL), 32'h4, answer);
    end else begin
      axil_write(ring_reg(ring, RING_CONTROL), 32'h4);
      reset_irq_answer(answer);
    end
  endtask

  // Polls RESET_BUSY and returns the cycle it read clear, 0 when it stayed set
  // MSI_HELD_BUSY_LIMIT cycles past the answer and the AWREADY rise. From that cycle the ring
  // may write nothing.
  task automatic msi_held_wait_clear(int unsigned ring, longint unsigned answer,
                                     output longint unsigned cleared);
    /*verilator no_inline_task*/
    logic [31:0] status;
    longint unsigned from = answer;
    if (msi_held_rise_at != '1 && msi_held_rise_at > from) from = msi_held_rise_at;
    cleared = 0;
    forever begin
      axil_read(ring_reg(ring, RING_STATUS), status);
      if (!status[RING_RESET_BUSY]) break;
      if (cycle > from + MSI_HELD_BUSY_LIMIT) begin
        error($sformatf("ring %0d RESET_BUSY still set %0d cycles after its answer%s", ring,
                        cycle - answer, msi_held_low ? "" : " with AWREADY high"));
        reset_irq_dump("RESET_BUSY stuck");
        return;
      end
    end
    cleared = cycle;
    msi_held_quiet[ring] = cleared;
    msi_held_caught[ring] = 1'b0;
  endtask

  // Waits for AWREADY to rise and every write to be answered
  task automatic msi_held_drain();
    /*verilator no_inline_task*/
    longint unsigned start;
    while (msi_held_low) @(posedge clk);
    start = cycle;
    while (u_mem.outstanding_writes() != 0 && cycle - start < MSI_HELD_BUSY_LIMIT) @(posedge clk);
    if (u_mem.outstanding_writes() != 0) begin
      error($sformatf("%0d writes unanswered %0d cycles after AWREADY rose",
                      u_mem.outstanding_writes(), MSI_HELD_BUSY_LIMIT));
    end
    wait_cycles(MSI_HELD_SETTLE);
  endtask

  // Memory, rings 0 to 7 with IRQ_MASK 0x1, COALESCE 0, WATCHDOG 0 and MSI_ENABLE, and one
  // FILTER with IOC each, completed with its MSI answered
  task automatic msi_held_setup();
    /*verilator no_inline_task*/
    longint unsigned waiting[$];
    longint unsigned start;
    bit done;
    u_mem.read_latency = MSI_HELD_READ_LATENCY;
    u_mem.write_latency = MSI_HELD_WRITE_LATENCY;
    u_mem.set_backpressure(100);
    u_mem.reorder = 1'b0;
    foreach (msi_held_quiet[r]) begin
      msi_held_quiet[r] = 0;
      msi_held_caught[r] = 1'b0;
      msi_held_status_b[r] = 0;
    end
    msi_held_active = 1'b1;
    engine_enable();
    for (int r = 0; r < NUM_RINGS; r++) begin
      setup_ring(r, 4);
      axil_write(ring_reg(r, RING_IRQ_MASK), 32'h1);
      axil_write(ring_reg(r, RING_COALESCE), 32'h0);
      axil_write(ring_reg(r, RING_WATCHDOG), 32'h0);
      setup_msi(r);
    end
    for (int r = 0; r < NUM_RINGS; r++) waiting.push_back(msi_held_job(r));
    for (int r = 0; r < NUM_RINGS; r++) doorbell(r);
    reset_irq_wait_done(waiting, MSI_HELD_JOB_LIMIT, done);
    if (!done) begin
      error("the first FILTER of every ring did not complete");
      reset_irq_dump("setup");
      finish_test();
    end
    reset_irq_check_completions();
    start = cycle;
    while (u_mem.outstanding_writes() != 0 && cycle - start < MSI_HELD_JOB_LIMIT) @(posedge clk);
    wait_cycles(MSI_HELD_SETTLE);
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (u_monitor.msi_count[r] != 1) begin
        error($sformatf("ring %0d sent %0d MSIs for its first FILTER, one expected", r,
                        u_monitor.msi_count[r]));
      end
      msi_held_requests[r].delete();
    end
    reset_irq_learn_lag();
  endtask

  // MSIs of a ring presented from cycle from, against its requests since then. Every request
  // must be followed by an MSI presented after it, the ring has one MSI in flight at most and
  // never more MSIs than requests, and each is answered. Requests to a ring reset at
  // reset_answer (0 for none) may be dropped, those after the answer find the flags clear, and
  // at most the MSI already taken follows the answer.
  function automatic void msi_held_check_ring(int unsigned ring, longint unsigned from,
                                              longint unsigned reset_answer, string what);
    /*verilator no_inline_task*/
    msi_held_msi_t sent[$];
    int unsigned counted = 0;
    int unsigned late = 0;
    foreach (msi_held_msis[i]) begin
      if (msi_held_msis[i].ring == ring && msi_held_msis[i].presented >= from) begin
        sent.push_back(msi_held_msis[i]);
      end
    end
    foreach (msi_held_requests[ring][k]) begin
      if (reset_answer == 0 || msi_held_requests[ring][k] < reset_answer) counted++;
    end
    if (sent.size() > counted) begin
      error($sformatf("%s: ring %0d sent %0d MSIs for %0d requests", what, ring, sent.size(),
                      counted));
    end
    foreach (sent[i]) begin
      if (sent[i].answered == 0) begin
        error($sformatf("%s: ring %0d MSI presented at %0d got no response", what, ring,
                        sent[i].presented));
      end else if (i > 0 && sent[i].presented <= sent[i-1].answered) begin
        error($sformatf("%s: ring %0d MSI presented at %0d while the one before waits for its response until %0d",
                        what, ring, sent[i].presented, sent[i-1].answered));
      end
      if (reset_answer != 0 && sent[i].presented > reset_answer) late++;
    end
    if (late > 1) begin
      error($sformatf("%s: ring %0d presented %0d MSIs after its reset was answered", what, ring,
                      late));
    end
    if (reset_answer != 0) return;
    foreach (msi_held_requests[ring][k]) begin
      bit followed = 1'b0;
      foreach (sent[i]) if (sent[i].presented > msi_held_requests[ring][k]) followed = 1'b1;
      if (!followed) begin
        error($sformatf("%s: ring %0d request answered at %0d has no MSI after it", what, ring,
                        msi_held_requests[ring][k]));
      end
    end
  endfunction

  function automatic void msi_held_show(int unsigned ring, longint unsigned from,
                                        longint unsigned origin, string what);
    /*verilator no_inline_task*/
    foreach (msi_held_msis[i]) begin
      if (msi_held_msis[i].ring == ring && msi_held_msis[i].presented >= from) begin
        $display("MEASURE %s ring %0d MSI presented %0d accepted %0d answered %0d", what, ring,
                 int'(msi_held_msis[i].presented - origin),
                 int'(msi_held_msis[i].accepted - origin),
                 int'(msi_held_msis[i].answered - origin));
      end
    end
  endfunction

  // Flags of a ring, left as they are
  task automatic msi_held_expect_flags(int unsigned ring, logic [31:0] expected, string what);
    /*verilator no_inline_task*/
    logic [31:0] flags;
    axil_read(ring_reg(ring, RING_IRQ_STATUS), flags);
    if (flags != expected || irq_ring[ring] != (expected != 0)) begin
      error($sformatf("%s: ring %0d IRQ_STATUS %h with irq_ring %0d, expected %h", what, ring,
                      flags, irq_ring[ring], expected));
    end
  endtask

  // Software reclaims the reset rings, posts a FILTER with IOC on each and enables them again.
  // Each must raise its flag and send exactly one MSI after its status response.
  task automatic msi_held_renew(int unsigned rings[$], string what);
    /*verilator no_inline_task*/
    longint unsigned waiting[$];
    longint unsigned from;
    longint unsigned answer;
    longint unsigned start;
    bit done;
    foreach (rings[i]) begin
      ring_index[rings[i]] = 0;
      rh_model_ring_reset(rings[i]);
      waiting.push_back(msi_held_job(rings[i]));
    end
    from = cycle;
    foreach (rings[i]) begin
      axil_write(ring_reg(rings[i], RING_CONTROL), 32'h1);
      reset_irq_answer(answer);
      msi_held_quiet[rings[i]] = 0;
      doorbell(rings[i]);
    end
    reset_irq_wait_done(waiting, MSI_HELD_JOB_LIMIT, done);
    if (!done) begin
      error($sformatf("%s: the FILTERs on the reenabled rings %p did not complete", what, rings));
      reset_irq_dump("renew");
      finish_test();
    end
    reset_irq_check_completions();
    start = cycle;
    while (u_mem.outstanding_writes() != 0 && cycle - start < MSI_HELD_JOB_LIMIT) @(posedge clk);
    wait_cycles(MSI_HELD_SETTLE);
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      int unsigned sent = 0;
      bit renewed = 1'b0;
      foreach (rings[i]) if (rings[i] == ring) renewed = 1'b1;
      if (renewed) continue;
      foreach (msi_held_msis[k]) begin
        if (msi_held_msis[k].ring == ring && msi_held_msis[k].presented >= from) sent++;
      end
      if (sent != 0) begin
        error($sformatf("%s: ring %0d sent %0d MSIs with no request", what, ring, sent));
      end
    end
    foreach (rings[i]) begin
      int unsigned ring = rings[i];
      int unsigned sent = 0;
      bit after = 1'b1;
      foreach (msi_held_msis[k]) begin
        if (msi_held_msis[k].ring == ring && msi_held_msis[k].presented >= from) begin
          sent++;
          if (msi_held_msis[k].presented <= msi_held_status_b[ring] ||
              msi_held_msis[k].answered == 0) after = 1'b0;
        end
      end
      if (sent != 1 || !after) begin
        error($sformatf("%s: ring %0d sent %0d MSIs for its FILTER with IOC after the reset, one after the status response expected",
                        what, ring, sent));
      end
      msi_held_expect_flags(ring, 32'h1, $sformatf("%s: FILTER with IOC after the reset", what));
    end
  endtask

  // ==========================================================================
  // MSI HELD ACROSS A RING RESET
  // ==========================================================================
  // Every ring has COMPLETION set and AWREADY is held low. An IRQ_STATUS write that leaves
  // COMPLETION set requests one MSI on each ring, 25 cycles apart from ring 0, whose MSI address
  // is then presented. Rings 7 to 2 are reset in turn, each once the one before reads
  // RESET_BUSY clear, and AWREADY rises 3,201 cycles after ring 0's request. Rings 0 and 1 must
  // send their one MSI after the rise, a reset ring nothing once its RESET_BUSY read clear, and
  // every RESET_BUSY must clear. A FILTER with IOC on each reset ring then sends its MSI.
  task automatic test_reset_msi_held();
    /*verilator no_inline_task*/
    longint unsigned first;
    longint unsigned answer;
    longint unsigned from;
    longint unsigned reset_answer[NUM_RINGS] = '{default: 0};
    longint unsigned cleared[NUM_RINGS] = '{default: 0};
    int unsigned reset_rings[$];
    msi_held_setup();

    // Requests behind AWREADY low
    from = cycle;
    msi_held_hold('1);
    wait_cycles(2);
    msi_held_request(0, 0, first);
    msi_held_rise_at = first + MSI_HELD_RISE;
    for (int r = 1; r < NUM_RINGS; r++) msi_held_request(r, first + MSI_HELD_SPACING * r, answer);

    // Ring resets from ring 7 down
    for (int r = NUM_RINGS - 1; r >= 2; r--) begin
      msi_held_reset(r, 0, reset_answer[r]);
      msi_held_wait_clear(r, reset_answer[r], cleared[r]);
      reset_rings.push_back(r);
      $display("MEASURE reset_msi_held ring %0d RESET answered at %0d, RESET_BUSY read clear at %0d",
               r, int'(reset_answer[r] - first), cleared[r] == 0 ? -1 : int'(cleared[r] - first));
    end
    msi_held_drain();
    for (int r = 0; r < NUM_RINGS; r++) msi_held_show(r, from, first, "reset_msi_held");

    // One MSI on each ring not reset, accepted after the rise
    for (int r = 0; r < NUM_RINGS; r++) begin
      msi_held_check_ring(r, from, reset_answer[r], "AWREADY held");
    end
    for (int r = 0; r < 2; r++) begin
      int unsigned after_rise = 0;
      foreach (msi_held_msis[i]) begin
        if (msi_held_msis[i].ring == r && msi_held_msis[i].presented >= from &&
            msi_held_msis[i].accepted >= msi_held_rise_at) after_rise++;
      end
      if (after_rise != 1) begin
        error($sformatf("ring %0d sent %0d MSIs after AWREADY rose, one expected", r,
                        after_rise));
      end
    end

    msi_held_renew(reset_rings, "reset_msi_held");
    check_jobs_done();
  endtask

  // One sweep trial: AWREADY low for low_time cycles, none, one or two MSI requests on each
  // ring in a random order, and the reset of ring as mode says, offset cycles after the rise
  // for the modes after it. Requests to the reset ring after its answer must send nothing.
  // Returns the answer relative to the rise.
  task automatic msi_held_trial(int unsigned trial, int unsigned ring, msi_held_mode_e mode,
                                int unsigned low_time, int unsigned offset, output int achieved);
    /*verilator no_inline_task*/
    longint unsigned from = cycle;
    longint unsigned rise = cycle + low_time;
    longint unsigned answer = 0;
    longint unsigned cleared = 0;
    longint unsigned ignored;
    int unsigned order[$];
    string counts = "";
    int unsigned rings[$] = {ring};
    string what = $sformatf("trial %0d", trial);
    foreach (msi_held_requests[r]) msi_held_requests[r].delete();
    for (int r = 0; r < NUM_RINGS; r++) begin
      int unsigned count = next_random() % 3;
      if (r == ring && count == 0 && mode != MSI_HELD_BEFORE) count = 1;
      counts = $sformatf("%s%0d", counts, count);
      repeat (count) order.push_back(r);
    end
    for (int i = order.size() - 1; i > 0; i--) begin
      int j = int'(next_random() % (i + 1));
      int unsigned swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end

    msi_held_hold(rise);
    if (mode == MSI_HELD_BEFORE) begin
      msi_held_reset(ring, 0, answer);
      msi_held_wait_clear(ring, answer, cleared);
    end
    foreach (order[i]) begin
      longint unsigned at;
      wait_cycles(next_random() % 6);
      msi_held_request(order[i], 0, at);
    end
    if (mode != MSI_HELD_BEFORE) begin
      msi_held_reset(ring, mode == MSI_HELD_HELD ? 0 : rise + offset, answer);
      msi_held_request(ring, 0, ignored);
      msi_held_wait_clear(ring, answer, cleared);
    end
    msi_held_request(ring, 0, ignored);
    msi_held_drain();

    achieved = int'(longint'(answer) - longint'(rise));
    $display("MEASURE reset_msi_held_sweep trial %0d ring %0d %s low %0d requests by ring %s: RESET answered %0d from the rise, RESET_BUSY read clear %0d",
             trial, ring, mode.name(), low_time, counts, achieved,
             cleared == 0 ? -1 : int'(longint'(cleared) - longint'(rise)));
    msi_held_show(ring, from, rise, $sformatf("reset_msi_held_sweep %s", what));
    for (int r = 0; r < NUM_RINGS; r++) msi_held_check_ring(r, from, r == ring ? answer : 0, what);
    msi_held_renew(rings, what);
  endtask

  // Every ring reset four times, once in each mode, with AWREADY low for 200, 500 or 1,200
  // cycles. Each mode must be reached as planned at least once.
  task automatic test_reset_msi_held_sweep();
    /*verilator no_inline_task*/
    int unsigned low_times[3] = '{200, 500, 1200};
    int unsigned rises = 0;
    bit reached[4] = '{default: 0};
    msi_held_setup();
    msi_held_merging = 1'b1;
    for (int unsigned trial = 0; trial < MSI_HELD_TRIALS; trial++) begin
      int unsigned ring = (trial + seed) % NUM_RINGS;
      msi_held_mode_e mode = msi_held_mode_e'((trial / NUM_RINGS + trial) % 4);
      int unsigned offset = 0;
      int achieved;
      if (mode == MSI_HELD_RISE_0) offset = rises++ % 4;
      if (mode == MSI_HELD_LATER) offset = MSI_HELD_LATER_MIN + next_random() % MSI_HELD_LATER_SPAN;
      msi_held_trial(trial, ring, mode, low_times[(trial + trial / NUM_RINGS) % 3], offset,
                     achieved);
      case (mode)
        MSI_HELD_BEFORE, MSI_HELD_HELD: if (achieved < 0) reached[int'(mode)] = 1'b1;
        MSI_HELD_RISE_0: if (achieved >= 0 && achieved <= 3) reached[int'(mode)] = 1'b1;
        default: if (achieved >= int'(MSI_HELD_LATER_MIN)) reached[int'(mode)] = 1'b1;
      endcase
    end
    for (int m = 0; m < 4; m++) begin
      msi_held_mode_e mode = msi_held_mode_e'(m);
      if (!reached[m]) error($sformatf("no trial reset its ring as %s plans", mode.name()));
    end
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
      "reset_msi_held":       fork test_reset_msi_held(); join
      "reset_msi_held_sweep": fork test_reset_msi_held_sweep(); join
      default: found = 1'b0;
    endcase
  endtask

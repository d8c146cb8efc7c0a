// Unit bench for the RAS unit against a cycle model of its registers.
module tb;
  import rh_pkg::*;

  localparam int unsigned SOURCES = 6;
  localparam int unsigned REPORTS = 2;
  localparam int unsigned MEMORIES = 6;
  localparam int unsigned EVENT_DELAY = 3;  // edges from an event to its status update
  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam logic [31:0] COUNT_MAX = '1;

  logic                       clk;
  logic                       rst_n;
  ras_event_t  [ SOURCES-1:0] events;
  ras_report_t [ REPORTS-1:0] reports;
  ras_cfg_t                   cfg;
  logic                       clear_log;
  logic                       clear_counters;
  logic        [         1:0] clear_irq;
  logic        [         1:0] irq_enable;
  logic                       inject_arm_single;
  logic                       inject_arm_double;
  logic        [MEMORIES-1:0] inject_taken;
  ras_status_t                status;
  logic                       irq_ras;
  ras_inject_t [MEMORIES-1:0] inject_arm;
  logic        [         1:0] inject_armed;
  logic                       scrub_tick;
  logic        [MEMORIES-1:0] memory_write;
  ras_inject_t [MEMORIES-1:0] memory_inject;
  logic        [MEMORIES-1:0] memory_taken;

  rh_ras #(
      .NUM_SOURCES (SOURCES),
      .NUM_REPORTS (REPORTS),
      .NUM_MEMORIES(MEMORIES)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .events           (events),
      .reports          (reports),
      .cfg              (cfg),
      .clear_log        (clear_log),
      .clear_counters   (clear_counters),
      .clear_irq        (clear_irq),
      .irq_enable       (irq_enable),
      .inject_arm_single(inject_arm_single),
      .inject_arm_double(inject_arm_double),
      .inject_taken     (inject_taken),
      .status           (status),
      .irq_ras          (irq_ras),
      .scrub_tick       (scrub_tick),
      .inject_arm       (inject_arm),
      .inject_armed     (inject_armed)
  );

  // Each memory takes its armed flip with its next write, through the stage
  // that the top level places next to it.
  for (genvar memory = 0; memory < MEMORIES; memory++) begin : g_memory
    assign memory_taken[memory] = memory_write[memory] && (memory_inject[memory] != '0);

    rh_ras_inject_stage u_stage (
        .clk             (clk),
        .rst_n           (rst_n),
        .ras_stage_arm   (inject_arm[memory]),
        .stage_mem_inject(memory_inject[memory]),
        .mem_stage_taken (memory_taken[memory]),
        .stage_ras_taken (inject_taken[memory])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // COLLECTOR
  // ==========================================================================
  // A unit's collector as the hash table sizes it, fed at the same density as
  // the RAS unit and checked cycle by cycle against the events it was given.
  localparam int unsigned COLLECT_SOURCES = 26;
  localparam int unsigned COLLECT_DELAY = 3;  // edges from an event to its report

  ras_event_t  [COLLECT_SOURCES-1:0] collect_events;
  ras_report_t                       collect_report;
  ras_report_t                       collect_expected[$];
  longint unsigned                   collect_sent;
  longint unsigned                   collect_counted;
  int                                collect_full_cycles;

  rh_ras_collect #(
      .SOURCES(COLLECT_SOURCES)
  ) u_collect (
      .clk   (clk),
      .rst_n (rst_n),
      .events(collect_events),
      .report(collect_report)
  );

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  ras_status_t                model;
  ras_inject_t [MEMORIES-1:0] model_armed;         // INJECT state
  ras_inject_t [MEMORIES-1:0] model_arm;           // arm on its way to the stage
  logic        [MEMORIES-1:0] model_arm_late;
  ras_inject_t [MEMORIES-1:0] model_memory;        // flip held at the memory
  logic        [         1:0] model_armed_read;
  int                         flips_taken;
  int                         arms_sent;
  int                         late_takes;
  ras_event_t  [ SOURCES-1:0] history      [EVENT_DELAY];
  ras_report_t [ REPORTS-1:0] report_history[EVENT_DELAY];
  int                         errors;
  int                         overruns;
  int                         saturations;
  int                         multi_logs;
  int                         handoffs;
  int                         irq_raised;
  logic                       model_scrub_tick;
  logic                       model_irq_ras;  // the masked status of the cycle before
  logic        [        15:0] model_scrub_countdown;
  int                         scrub_ticks;

  task automatic fail(string message);
    /*verilator no_inline_task*/
    errors++;
    if (errors < 20) $display("[%0t] ras: %s", $time, message);
  endtask

  function automatic logic [31:0] saturate(logic [31:0] base, int unsigned increment);
    longint unsigned sum;
    sum = longint'(base) + longint'(increment);
    return (sum > longint'(COUNT_MAX)) ? COUNT_MAX : 32'(sum);
  endfunction

  task automatic model_reset();
    /*verilator no_inline_task*/
    model = '0;
    model_armed = '0;
    model_arm = '0;
    model_arm_late = '0;
    model_memory = '0;
    model_armed_read = '0;
    model_scrub_tick = 1'b0;
    model_irq_ras = 1'b0;
    model_scrub_countdown = '0;
    foreach (history[stage]) history[stage] = '0;
    foreach (report_history[stage]) report_history[stage] = '0;
    // Events still in the collector are dropped by the reset
    foreach (collect_expected[entry]) begin
      collect_sent -= collect_expected[entry].corrected + collect_expected[entry].uncorrected;
    end
    collect_expected.delete();
  endtask

  // Every event of a cycle is counted, and the lowest-numbered one is named
  function automatic ras_report_t collect_model(ras_event_t [COLLECT_SOURCES-1:0] given);
    ras_report_t value;
    value = '0;
    for (int source = COLLECT_SOURCES - 1; source >= 0; source--) begin
      if (given[source].valid && given[source].kind != RAS_NONE) begin
        value.first = given[source];
        if (given[source].kind == RAS_CORRECTABLE) value.corrected++;
        else value.uncorrected++;
      end
    end
    return value;
  endfunction

  task automatic collect_edge();
    /*verilator no_inline_task*/
    ras_report_t expected;
    collect_expected.push_back(collect_model(collect_events));
    collect_sent += collect_expected[$].corrected + collect_expected[$].uncorrected;
    if (collect_expected.size() > COLLECT_DELAY) begin
      expected = collect_expected.pop_front();
      if (collect_report !== expected) begin
        fail($sformatf("collector report %p, expected %p", collect_report, expected));
      end
      collect_counted += collect_report.corrected + collect_report.uncorrected;
      if (expected.corrected + expected.uncorrected == COLLECT_SOURCES) collect_full_cycles++;
    end
  endtask

  // Advance the model by one edge using the inputs of the cycle before it
  task automatic model_edge();
    /*verilator no_inline_task*/
    ras_event_t [SOURCES-1:0] arrived;
    ras_report_t [REPORTS-1:0] arrived_reports;
    int unsigned corrected;
    int unsigned uncorrected;
    int unsigned errors_now;
    bit logged;
    for (int stage = EVENT_DELAY - 1; stage > 0; stage--) history[stage] = history[stage-1];
    history[0] = events;
    arrived = history[EVENT_DELAY-1];
    for (int stage = EVENT_DELAY - 1; stage > 0; stage--) begin
      report_history[stage] = report_history[stage-1];
    end
    report_history[0] = reports;
    arrived_reports = report_history[EVENT_DELAY-1];

    corrected = 0;
    uncorrected = 0;
    for (int source = 0; source < SOURCES; source++) begin
      if (arrived[source].valid && arrived[source].kind == RAS_CORRECTABLE) corrected++;
      if (arrived[source].valid && (arrived[source].kind == RAS_UNCORRECTABLE ||
                                    arrived[source].kind == RAS_PARITY))
        uncorrected++;
    end
    for (int report = 0; report < REPORTS; report++) begin
      corrected += arrived_reports[report].corrected;
      uncorrected += arrived_reports[report].uncorrected;
    end
    errors_now = corrected + uncorrected;

    // Log
    if (clear_log) begin
      model.log_valid   = 1'b0;
      model.log_overrun = 1'b0;
    end
    logged = 1'b0;
    for (int source = 0; source < SOURCES; source++) begin
      if (!logged && arrived[source].valid && arrived[source].kind != RAS_NONE) begin
        logged = 1'b1;
        if (model.log_valid) begin
          model.log_overrun = 1'b1;
          overruns++;
        end else begin
          model.log_valid = 1'b1;
          model.log_kind = arrived[source].kind;
          model.log_unit = arrived[source].unit;
          model.log_memory = arrived[source].memory;
          model.log_address = arrived[source].address;
          if (errors_now > 1) multi_logs++;
        end
      end
    end
    for (int report = 0; report < REPORTS; report++) begin
      if (!logged && arrived_reports[report].first.valid) begin
        logged = 1'b1;
        if (model.log_valid) begin
          model.log_overrun = 1'b1;
          overruns++;
        end else begin
          model.log_valid = 1'b1;
          model.log_kind = arrived_reports[report].first.kind;
          model.log_unit = arrived_reports[report].first.unit;
          model.log_memory = arrived_reports[report].first.memory;
          model.log_address = arrived_reports[report].first.address;
          if (errors_now > 1) multi_logs++;
        end
      end
    end

    // Counters
    if (clear_counters) begin
      model.corrected_count   = '0;
      model.uncorrected_count = '0;
    end
    if (longint'(model.corrected_count) + corrected > longint'(COUNT_MAX)) saturations++;
    if (longint'(model.uncorrected_count) + uncorrected > longint'(COUNT_MAX)) saturations++;
    model.corrected_count = saturate(model.corrected_count, corrected);
    model.uncorrected_count = saturate(model.uncorrected_count, uncorrected);

    // Interrupt status
    model.irq_status = model.irq_status & ~clear_irq;
    if (corrected > 0) model.irq_status[0] = 1'b1;
    if (uncorrected > 0) model.irq_status[1] = 1'b1;

    // Scrub ticks
    if (!cfg.scrub_enable) begin
      model_scrub_countdown = '0;
      model_scrub_tick = 1'b0;
    end else if (model_scrub_countdown == '0) begin
      model_scrub_countdown = cfg.scrub_interval;
      model_scrub_tick = 1'b1;
    end else begin
      model_scrub_countdown = model_scrub_countdown - 1'b1;
      model_scrub_tick = 1'b0;
    end

    // Injection. The flip at the memory follows the arm by two edges, and a
    // take reported while an arm is on its way leaves the new arm alone.
    model_armed_read = '0;
    for (int memory = 0; memory < MEMORIES; memory++) begin
      bit arm;
      bit taken;
      ras_inject_t next;
      arm = (inject_arm_single || inject_arm_double) && int'(cfg.inject_memory) == memory;
      taken = memory_write[memory] && (model_memory[memory] != '0);
      next = model_armed[memory];
      if (arm) begin
        next.single_bit = !inject_arm_double;
        next.double_bit = inject_arm_double;
      end else if (inject_taken[memory]) begin
        if (model_arm[memory] != '0 || model_arm_late[memory]) begin
          late_takes++;
        end else begin
          if (next != '0) handoffs++;
          next = '0;
        end
      end
      if (taken) flips_taken++;
      if (model_arm[memory] != '0) begin
        model_memory[memory] = model_arm[memory];
        arms_sent++;
      end else if (taken) begin
        model_memory[memory] = '0;
      end
      model_arm_late[memory] = model_arm[memory] != '0;
      model_arm[memory] = '0;
      if (arm) model_arm[memory] = next;
      model_armed[memory] = next;
      if (int'(cfg.inject_memory) == memory) model_armed_read = {next.double_bit, next.single_bit};
    end
  endtask

  task automatic compare();
    /*verilator no_inline_task*/
    if (status !== model) begin
      fail($sformatf("status %p, expected %p", status, model));
    end
    if (inject_arm !== model_arm) begin
      fail($sformatf("inject arm %b, expected %b", inject_arm, model_arm));
    end
    if (memory_inject !== model_memory) begin
      fail($sformatf("flips at the memories %b, expected %b", memory_inject, model_memory));
    end
    if (inject_armed !== model_armed_read) begin
      fail($sformatf("INJECT armed %b, expected %b", inject_armed, model_armed_read));
    end
    if (irq_ras !== model_irq_ras) begin
      fail($sformatf("irq_ras %b, expected %b from the status and enable a cycle earlier", irq_ras,
                     model_irq_ras));
    end
    if (irq_ras) irq_raised++;
    if (scrub_tick !== model_scrub_tick) begin
      fail($sformatf("scrub_tick %b, expected %b", scrub_tick, model_scrub_tick));
    end
    if (scrub_tick) scrub_ticks++;
  endtask

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  int event_percent;
  bit allow_counter_clear = 1'b1;

  function automatic ras_event_t random_event();
    ras_event_t value;
    value.valid = $urandom_range(99, 0) < event_percent;
    value.kind = ras_kind_e'($urandom_range(3, 0));
    value.unit = unit_e'($urandom_range(10, 0));
    value.memory = mem_e'($urandom_range(5, 0));
    value.address = 24'($urandom);
    return value;
  endfunction

  // A report names one event of its cycle and counts that one with any others
  function automatic ras_report_t random_report();
    ras_report_t value;
    value = '0;
    if ($urandom_range(99, 0) < event_percent) begin
      value.first = random_event();
      value.first.valid = 1'b1;
      if (value.first.kind == RAS_NONE) value.first.kind = RAS_CORRECTABLE;
      value.corrected = RAS_TALLY_W'($urandom_range(3, 0));
      value.uncorrected = RAS_TALLY_W'($urandom_range(3, 0));
      if (value.first.kind == RAS_CORRECTABLE && value.corrected == 0) value.corrected = 1;
      if (value.first.kind != RAS_CORRECTABLE && value.uncorrected == 0) value.uncorrected = 1;
      if ($urandom_range(999, 0) < 5) value.corrected = '1;
    end
    return value;
  endfunction

  task automatic drive_idle();
    /*verilator no_inline_task*/
    events <= '0;
    reports <= '0;
    collect_events <= '0;
    clear_log <= 1'b0;
    clear_counters <= 1'b0;
    clear_irq <= '0;
    inject_arm_single <= 1'b0;
    inject_arm_double <= 1'b0;
    memory_write <= '0;
  endtask

  // One edge: check, advance the model, then drive the next cycle
  task automatic cycle(bit random_traffic);
    /*verilator no_inline_task*/
    @(posedge clk);
    if (!rst_n) begin
      model_reset();
      drive_idle();
      return;
    end
    compare();
    model_irq_ras = |(model.irq_status & irq_enable);
    model_edge();
    collect_edge();
    if (!random_traffic) begin
      drive_idle();
      return;
    end
    for (int source = 0; source < SOURCES; source++) events[source] <= random_event();
    for (int report = 0; report < REPORTS; report++) reports[report] <= random_report();
    for (int source = 0; source < COLLECT_SOURCES; source++) begin
      ras_event_t value;
      value = random_event();
      // In the saturation burst every source reports an error in every cycle
      if (event_percent == 100 && value.kind == RAS_NONE) value.kind = RAS_PARITY;
      collect_events[source] <= value;
    end
    clear_log <= $urandom_range(99, 0) < 4;
    clear_counters <= allow_counter_clear && ($urandom_range(999, 0) < 5);
    clear_irq <= 2'($urandom_range(99, 0) < 5 ? $urandom_range(3, 1) : 0);
    if ($urandom_range(99, 0) < 2) irq_enable <= 2'($urandom_range(3, 0));
    if ($urandom_range(999, 0) < 3) cfg.scrub_enable <= !cfg.scrub_enable;
    if ($urandom_range(999, 0) < 3) begin
      cfg.scrub_interval <= ($urandom_range(3, 0) == 0) ? 16'($urandom) : 16'($urandom_range(20, 0));
    end
    inject_arm_single <= $urandom_range(99, 0) < 3;
    inject_arm_double <= $urandom_range(99, 0) < 3;
    cfg.inject_memory <= mem_e'($urandom_range(7, 0));
    for (int memory = 0; memory < MEMORIES; memory++) begin
      memory_write[memory] <= $urandom_range(99, 0) < 10;
    end
  endtask

  initial begin
    int seed;
    int cycles;
    int reset_at;
    errors = 0;
    collect_sent = 0;
    collect_counted = 0;
    collect_full_cycles = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20_000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    process::self().srandom(seed);
    $display("ras: seed %0d, %0d cycles, reset at %0d", seed, cycles, reset_at);

    cfg = '0;
    cfg.scrub_interval = 16'd100;
    cfg.scrub_enable = 1'b1;
    irq_enable = 2'b11;
    event_percent = 5;
    drive_idle();
    model_reset();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // RANDOM TRAFFIC
    // Event density changes every 1,000 cycles, from sparse to a burst
    for (int index = 0; index < cycles; index++) begin
      if (index % 1000 == 0) event_percent = $urandom_range(40, 1);
      if (reset_at > 0 && index == reset_at) begin
        #3 rst_n = 1'b0;
        model_reset();
        @(posedge clk);
        if (status !== '0 || inject_arm !== '0 || inject_armed !== '0 || memory_inject !== '0 ||
            irq_ras || scrub_tick)
          fail("state survived reset");
        #2 rst_n = 1'b1;
      end
      cycle(1'b1);
    end

    // SATURATION
    // Preload both counters near the top, then push every source at once
    repeat (EVENT_DELAY + 1) cycle(1'b0);
    @(negedge clk);
    force u_dut.corrected_count_q = COUNT_MAX - 32'd20;
    force u_dut.uncorrected_count_q = COUNT_MAX - 32'd9;
    #1 release u_dut.corrected_count_q;
    release u_dut.uncorrected_count_q;
    model.corrected_count = COUNT_MAX - 32'd20;
    model.uncorrected_count = COUNT_MAX - 32'd9;
    event_percent = 100;
    allow_counter_clear = 1'b0;
    repeat (40) cycle(1'b1);
    repeat (EVENT_DELAY + 1) cycle(1'b0);

    if (overruns == 0) fail("no overrun was seen");
    if (saturations == 0) fail("no counter saturated");
    if (multi_logs == 0) fail("never logged one of several errors in a cycle");
    if (handoffs == 0) fail("no injection was handed off");
    if (late_takes == 0) fail("no take was reported while an arm was on its way");
    if (flips_taken > arms_sent) begin
      fail($sformatf("%0d flips taken for %0d arms", flips_taken, arms_sent));
    end
    if (irq_raised == 0) fail("irq_ras never rose");
    if (scrub_ticks == 0) fail("no scrub tick was seen");
    if (collect_full_cycles < 30) fail("the collector never had every source report for 30 cycles");
    if (collect_counted != collect_sent) begin
      fail($sformatf("collector counted %0d of %0d events", collect_counted, collect_sent));
    end
    $display("ras: collector counted %0d events, %0d cycles with all %0d sources", collect_counted,
             collect_full_cycles, COLLECT_SOURCES);
    $display("ras: %0d overruns, %0d saturating updates, %0d logs among several errors,", overruns,
             saturations, multi_logs, " %0d injection hand-offs, %0d irq cycles, %0d scrub ticks", handoffs,
             irq_raised, scrub_ticks);
    $display("ras: %0d arms reached a memory, %0d flips taken, %0d takes during an arm", arms_sent,
             flips_taken, late_takes);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule

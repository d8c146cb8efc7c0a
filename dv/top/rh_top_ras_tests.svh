  // ==========================================================================
  // RAS: HELPERS
  // ==========================================================================
  localparam int MEM_REASSEMBLY = 0;
  localparam int UNIT_FRONT_END = 0;
  localparam int UNIT_READ_ENGINE = 1;
  localparam int UNIT_HASH_TABLE = 5;
  localparam int KIND_CORRECTED = 1;
  localparam int KIND_UNCORRECTABLE = 2;
  localparam int unsigned SCRUB_PASS = 512;  // scrub addresses per bank
  localparam int unsigned SCRUB_SLACK = 200;  // cycles of logging and polling allowed on top

  longint unsigned victim_key = 64'h0BAD_F00D;
  int              victim_bank;
  int              victim_row;

  // Keys whose bank is not the victim's, drawn with duplicates from a domain
  function automatic int other_bank_keys(int count, int unsigned domain,
                                         longint unsigned hash_seed);
    int set = rh_keys_new();
    while (rh_keys_count(set) < count) begin
      longint unsigned key = 64'h7000_0000 + 64'(next_random() % domain);
      if (rh_hash_bank(rh_hash(hash_seed, key, 0, 0)) != victim_bank) rh_keys_push(set, key, 0);
    end
    return set;
  endfunction

  task automatic ras_clear();
    axil_write(REG_SCRUB_CONTROL, 32'h0);
    axil_write(REG_RAS_CLEAR, 32'h1);
    axil_write(REG_RAS_IRQ_STATUS, 32'h3);
    axil_write(REG_RAS_IRQ_MASK, 32'h3);
  endtask

  task automatic expect_ras_log(int kind, int memory, int unit, bit overrun,
                                longint signed address);
    logic [31:0] status;
    logic [31:0] logged;
    axil_read(REG_RAS_STATUS, status);
    if (!status[0] || status[1] != overrun || status[3:2] != kind || status[11:8] != memory ||
        (unit >= 0 && status[7:4] != unit)) begin
      error($sformatf("RAS_STATUS %h, expected LOG_VALID, LOG_OVERRUN %0d, KIND %0d, MEMORY %0d, UNIT %0d",
                      status, overrun, kind, memory, unit));
    end
    if (address >= 0) begin
      axil_read(REG_RAS_LOG_ADDRESS, logged);
      if (logged != 32'(address)) begin
        error($sformatf("RAS_LOG_ADDRESS %h, expected %h", logged, address));
      end
    end
  endtask

  // Log address of the victim key's left bucket, where a key goes in an empty bank
  function automatic longint unsigned victim_log_address();
    return (64'(victim_bank) << 10) | 64'(victim_row);
  endfunction

  // A table of keys outside the victim's bank, then the victim key alone in a BUILD without
  // NEW, whose single insert takes the armed flip. The clear of a BUILD with NEW writes every
  // bucket, so the flip is armed only after it.
  task automatic table_with_victim(longint unsigned hash_seed, bit double_bit,
                                   output side_t first);
    longint unsigned hash = rh_hash(hash_seed, victim_key, 0, 0);
    longint unsigned descriptor;
    side_t second = side_default(sequential_keys(1, victim_key, 1));
    victim_bank = rh_hash_bank(hash);
    victim_row = rh_hash_left(hash);
    first = with_rowids(side_default(other_bank_keys(400, 300, hash_seed)), 64'h5_0000);
    void'(post_build(0, first, hash_seed, 1'b1, 1'b0, CODE_SUCCESS));
    table_add(first, 1'b1);
    doorbell(0);
    complete_jobs(1);

    axil_write(REG_INJECT, {24'd0, 4'(MEM_BUCKETS), 2'b00, double_bit, !double_bit});
    descriptor = post_build(0, second, hash_seed, 1'b0, 1'b0, CODE_SUCCESS);
    table_add(second, 1'b0);
    doorbell(0);
    complete_jobs(1);
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_BUCKETS), 4'd0});
    axil_expect(REG_RAS_CORRECTED, 0);
    axil_expect(REG_RAS_UNCORRECTED, 0);
  endtask

  // Polls a RAS counter until it reaches count; returns the cycle at which it was seen.
  task automatic wait_ras_count(logic [15:0] counter, int unsigned count, longint unsigned limit,
                                output longint unsigned seen_at);
    logic [31:0] value;
    longint unsigned start = cycle;
    do begin
      axil_read(counter, value);
      if (cycle - start > limit) begin
        error($sformatf("RAS counter %h at %0d after %0d cycles, waiting for %0d", counter, value,
                        limit, count));
        break;
      end
    end while (value < count);
    seen_at = cycle;
  endtask

  // ==========================================================================
  // RAS: SCRUBBING
  // ==========================================================================
  // A corrected word found by the scrubber is written back, so later passes and the PROBE
  // that reads it find nothing more.
  task automatic test_scrub_corrects_bucket();
    longint unsigned hash_seed = 64'h5C2B;
    longint unsigned seen_at;
    longint unsigned descriptor;
    side_t first;
    side_t probe = side_default(rh_keys_new());
    engine_enable();
    setup_ring(0, 16);
    ras_clear();
    table_with_victim(hash_seed, 1'b0, first);

    // Scrubber at its fastest
    axil_write(REG_SCRUB_CONTROL, 32'h1);
    wait_ras_count(REG_RAS_CORRECTED, 1, 2 * SCRUB_PASS + SCRUB_SLACK, seen_at);
    note($sformatf("scrubber corrected the victim word at cycle %0d", seen_at));
    axil_expect(REG_RAS_CORRECTED, 1);
    axil_expect(REG_RAS_UNCORRECTED, 0);
    expect_ras_log(KIND_CORRECTED, MEM_BUCKETS, UNIT_HASH_TABLE, 1'b0, victim_log_address());
    axil_expect(REG_RAS_IRQ_STATUS, 32'h1);
    if (!irq_ras) error("irq_ras low with RAS_IRQ_STATUS.CORRECTED set and enabled");

    // Three more passes find the word repaired
    wait_cycles(3 * SCRUB_PASS);
    axil_expect(REG_RAS_CORRECTED, 1);
    expect_ras_log(KIND_CORRECTED, MEM_BUCKETS, UNIT_HASH_TABLE, 1'b0, victim_log_address());

    // The PROBE sees the right rows and no correction, with the scrubber still running
    for (int i = 0; i < 3; i++) rh_keys_push(probe.key0, victim_key, 0);
    rh_keys_append(probe.key0, probe_keys_from(first.key0, 200, 64));
    rh_keys_shuffle(probe.key0, 64'(seed));
    probe = with_rowids(probe, 64'h8_0000);
    descriptor = post_probe(0, probe, hash_seed, JOIN_INNER, 1'b0, 1'b0, CODE_SUCCESS);
    jobs[descriptor].expect_corrected = 0;
    void'(post_probe(0, probe, hash_seed, JOIN_ANTI, 1'b1, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(2);
    axil_expect(REG_RAS_CORRECTED, 1);
    axil_expect(REG_RAS_UNCORRECTED, 0);
    axil_write(REG_SCRUB_CONTROL, 32'h0);

    // RAS_CLEAR empties the log and both counters
    axil_write(REG_RAS_CLEAR, 32'h1);
    axil_expect(REG_RAS_STATUS, 0, 32'h3);
    axil_expect(REG_RAS_CORRECTED, 0);
    axil_write(REG_RAS_IRQ_STATUS, 32'h1);
    wait_cycles(4);
    if (irq_ras) error("irq_ras high after RAS_IRQ_STATUS was cleared");
    check_jobs_done();
  endtask

  // An uncorrectable word is left as it is: every pass counts it again, a job running
  // meanwhile is not failed, and the PROBE that reads the word fails with ECC_ERROR.
  task automatic test_scrub_leaves_uncorrectable();
    longint unsigned hash_seed = 64'h5C2C;
    longint unsigned seen_at;
    longint unsigned descriptor;
    side_t first;
    side_t probe;
    side_t victim_probe = side_default(rh_keys_new());
    engine_enable();
    setup_ring(0, 16);
    ras_clear();
    table_with_victim(hash_seed, 1'b1, first);

    // PROBE of the other banks while the scrubber finds the word, half of its keys stored
    probe = with_rowids(side_default(other_bank_keys(3000, 600, hash_seed)), 64'h9_0000);
    descriptor = post_probe(0, probe, hash_seed, JOIN_INNER, 1'b0, 1'b0, CODE_SUCCESS);
    jobs[descriptor].expect_corrected = 0;
    axil_write(REG_SCRUB_CONTROL, 32'h1);
    doorbell(0);
    complete_jobs(1);
    wait_ras_count(REG_RAS_UNCORRECTED, 2, 4 * SCRUB_PASS + SCRUB_SLACK, seen_at);
    axil_expect(REG_RAS_CORRECTED, 0);
    expect_ras_log(KIND_UNCORRECTABLE, MEM_BUCKETS, UNIT_HASH_TABLE, 1'b1,
                   victim_log_address());
    axil_expect(REG_RAS_IRQ_STATUS, 32'h2);
    if (!irq_ras) error("irq_ras low with RAS_IRQ_STATUS.UNCORRECTED set and enabled");

    // Scrub findings leave the table valid
    axil_expect(REG_STATUS, rh_model_global_status_table(), 32'h1F8);

    // The PROBE that reads the word fails and the table is invalid
    rh_keys_push(victim_probe.key0, 64'h7000_0001, 0);
    rh_keys_push(victim_probe.key0, victim_key, 0);
    descriptor = post_probe(0, victim_probe, hash_seed, JOIN_INNER, 1'b0, 1'b0, CODE_ECC_ERROR);
    jobs[descriptor].forced_code = CODE_ECC_ERROR;
    jobs[descriptor].expect_error_address = (64'(MEM_BUCKETS) << 24) | victim_log_address();
    doorbell(0);
    complete_jobs(1);
    rh_model_table_invalidate();
    axil_expect(REG_STATUS, rh_model_global_status_table(), 32'h1F8);
    begin
      logic [31:0] status = rh_desc_status_word(descriptor);
      if (status[19:16] != UNIT_HASH_TABLE) error($sformatf("ECC_ERROR with DETAIL %0d", status[19:16]));
    end
    void'(post_probe(0, probe, hash_seed, JOIN_SEMI, 1'b1, 1'b0, CODE_TABLE_ERROR));
    doorbell(0);
    complete_jobs(1);
    axil_write(REG_SCRUB_CONTROL, 32'h0);
    axil_expect(REG_STATUS, 0, 32'h1F8);
    check_jobs_done();
  endtask

  // Scrubbing at INTERVAL 0 while probes run at full rate
  task automatic test_scrub_under_traffic();
    int key = uniform_keys(32_768, 64'hABCD);
    side_t probe = with_rowids(side_default(probe_keys_from(key, 32_768, 64)), 0);
    longint unsigned descriptor;
    longint unsigned column;
    int watch;
    real rate;
    engine_enable();
    setup_ring(0, 8);
    ras_clear();
    axil_write(REG_SCRUB_CONTROL, 32'h1);
    axil_expect(REG_SCRUB_CONTROL, 32'h1);
    void'(post_build(0, side_default(key), 64'h600D, 1'b1, 1'b0, CODE_SUCCESS));
    table_add(side_default(key), 1'b1);
    doorbell(0);
    complete_jobs(1, 3_000_000);

    descriptor = post_probe(0, probe, 64'h600D, JOIN_INNER, 1'b1, 1'b0, CODE_SUCCESS);
    column = rh_param_word(jobs[descriptor].param, 4);
    watch = u_mem.add_watch(column, column + rh_param_word(jobs[descriptor].param, 5));
    doorbell(0);
    complete_jobs(1, 3_000_000);
    rate = 32_768.0 / real'(u_mem.last_write_cycle[descriptor] - u_mem.watch_first_read[watch]);
    $display("MEASURE probe_rate_scrubbing %0.2f", rate);
    if (rate < 3.2) error($sformatf("probe rate %0.2f per cycle while scrubbing, target 3.2", rate));

    // Long duplicate chains joined with the scrubber still running
    begin
      int set = rh_keys_new();
      side_t build;
      side_t heavy_probe = side_default(rh_keys_new());
      int joins[3] = '{JOIN_INNER, JOIN_SEMI, JOIN_ANTI};
      for (int i = 0; i < 900; i++) rh_keys_push(set, 64'h11 + 64'(next_random() % 4), 0);
      rh_keys_append(set, domain_keys(300, 200, 64'h1000));
      rh_keys_shuffle(set, 64'(seed) + 9);
      build = with_rowids(side_default(set), 64'h50);
      for (int i = 0; i < 40; i++) rh_keys_push(heavy_probe.key0, 64'h10 + 64'(i % 6), 0);
      rh_keys_append(heavy_probe.key0, probe_keys_from(set, 200, 64));
      heavy_probe = with_rowids(heavy_probe, 64'h9_0000);
      foreach (joins[j]) begin
        join_pair(0, build, heavy_probe, joins[j], 64'hD00D + 64'(j));
        complete_jobs(2);
      end
    end
    axil_expect(REG_RAS_CORRECTED, 0);
    axil_expect(REG_RAS_UNCORRECTED, 0);
    axil_expect(REG_RAS_STATUS, 0, 32'h3);
    axil_write(REG_SCRUB_CONTROL, 32'h0);
    check_jobs_done();
  endtask

  // Measures the cycles between two findings of the same uncorrectable word, which is one
  // pass of 512 scrub requests on an idle table.
  task automatic scrub_period(int unsigned interval);
    logic [31:0] count;
    longint unsigned first_at;
    longint unsigned second_at;
    longint unsigned expected = 64'(SCRUB_PASS) * (64'(interval) + 1);
    longint unsigned period;
    axil_read(REG_RAS_UNCORRECTED, count);
    axil_write(REG_SCRUB_CONTROL, {16'(interval), 15'd0, 1'b1});
    wait_ras_count(REG_RAS_UNCORRECTED, count + 1, expected + SCRUB_SLACK, first_at);
    wait_ras_count(REG_RAS_UNCORRECTED, count + 2, expected + SCRUB_SLACK, second_at);
    period = second_at - first_at;
    note($sformatf("INTERVAL %0d: the word was found again after %0d cycles", interval, period));
    if (period + 32 < expected || period > expected + 32) begin
      error($sformatf("INTERVAL %0d gave a scrub pass of %0d cycles, expected %0d", interval,
                      period, expected));
    end
  endtask

  task automatic test_scrub_control_register();
    side_t first;
    logic [31:0] count;
    engine_enable();
    setup_ring(0, 16);

    // Reset value, fields and strobes
    axil_expect(REG_SCRUB_CONTROL, 0);
    axil_write(REG_SCRUB_CONTROL, 32'hFFFF_FFFF);
    axil_expect(REG_SCRUB_CONTROL, 32'hFFFF_0001);
    axil_write(REG_SCRUB_CONTROL, 32'h0000_0000, 4'b0001);
    axil_expect(REG_SCRUB_CONTROL, 32'hFFFF_0000);
    axil_write(REG_SCRUB_CONTROL, 32'h1234_0001, 4'b1000);
    axil_expect(REG_SCRUB_CONTROL, 32'h12FF_0000);
    axil_write(REG_SCRUB_CONTROL, 32'h0);
    axil_expect(REG_SCRUB_CONTROL, 0);

    // With ENABLE clear nothing is scrubbed, whatever INTERVAL holds
    ras_clear();
    table_with_victim(64'h5C2D, 1'b1, first);
    axil_write(REG_SCRUB_CONTROL, 32'h0000_0000);
    wait_cycles(4 * SCRUB_PASS);
    axil_expect(REG_RAS_UNCORRECTED, 0);

    // INTERVAL sets the pass time
    scrub_period(0);
    scrub_period(3);
    scrub_period(12);

    // Clearing ENABLE stops the findings, allowing one request already waiting
    axil_write(REG_SCRUB_CONTROL, 32'h0);
    axil_read(REG_RAS_UNCORRECTED, count);
    wait_cycles(4 * SCRUB_PASS);
    begin
      logic [31:0] later;
      axil_read(REG_RAS_UNCORRECTED, later);
      if (later > count + 1) error($sformatf("%0d findings after ENABLE was cleared", later - count));
    end

    // A soft reset keeps the register, rst_n clears it
    axil_write(REG_SCRUB_CONTROL, 32'h0040_0001);
    axil_write(REG_CONTROL, 32'h101);
    wait_soft_reset_end();
    rh_model_soft_reset();
    axil_expect(REG_SCRUB_CONTROL, 32'h0040_0001);
    axil_write(REG_SCRUB_CONTROL, 32'h0);
    drain_checked();
    apply_reset();
    completion_cursor = u_monitor.completions.size();
    rh_model_reset();
    axil_expect(REG_SCRUB_CONTROL, 0);
    axil_expect(REG_RAS_UNCORRECTED, 0);
    axil_expect(REG_RAS_STATUS, 0, 32'h3);
  endtask

  // ==========================================================================
  // RAS: POISON
  // ==========================================================================
  // The flip is armed on the reassembly buffer once the parameter block read of the ring 0
  // job is on the bus and nothing else is in flight, so its first returned line takes it.
  // Ring 0 has one descriptor, so no second descriptor read can come back first.
  longint unsigned poison_param;
  bit              poison_seen;
  bit              poison_recording;
  longint unsigned poison_issued_at;
  longint unsigned poison_reads[8][$];  // read addresses by ID, in issue order

  task automatic record_reads();
    while (poison_recording) begin
      @(posedge clk);
      if (m_axi_arvalid && m_axi_arready) begin
        poison_reads[m_axi_arid].push_back(m_axi_araddr);
        if (!poison_seen && m_axi_araddr >= poison_param && m_axi_araddr < poison_param + 512)
        begin
          poison_seen = 1'b1;
          poison_issued_at = cycle;
        end
      end
    end
  endtask

  task automatic test_descriptor_poison();
    longint unsigned descriptor;
    longint unsigned line = 0;
    longint unsigned start;
    logic [31:0] status;
    engine_enable();
    for (int r = 1; r < 4; r++) setup_ring(r, 8);
    setup_ring(0, 1);
    rh_model_set_opcodes(RH_OPCODES_ALL);
    ras_clear();
    wait_cycles(2 * u_mem.read_latency);

    descriptor = mix_sort(0, 1'b0, 300);
    jobs[descriptor].expect_code = CODE_ECC_ERROR;
    jobs[descriptor].forced_code = CODE_ECC_ERROR;
    poison_param = jobs[descriptor].param;
    poison_seen = 1'b0;
    poison_recording = 1'b1;
    fork
      record_reads();
    join_none
    doorbell(0);
    start = cycle;
    while (!poison_seen) begin
      @(posedge clk);
      if (cycle - start > 100_000) begin
        error("the parameter block read of ring 0 was never issued");
        poison_recording = 1'b0;
        return;
      end
    end
    axil_write(REG_INJECT, {24'd0, 4'(MEM_REASSEMBLY), 2'b00, 1'b1, 1'b0});
    if (cycle - poison_issued_at > u_mem.read_latency / 2) error("the flip was armed too late");

    // The first read beat after arming is the first line of its burst
    do @(posedge clk); while (!(m_axi_rvalid && m_axi_rready));
    if (poison_reads[m_axi_rid].size() == 0) error("read data with no read outstanding");
    else line = poison_reads[m_axi_rid][0];
    poison_recording = 1'b0;
    note($sformatf("the flip lands on line %h of the parameter block at %h", line, poison_param));
    if (line < poison_param || line >= poison_param + 512) begin
      error("the flip does not land on the parameter block");
    end
    jobs[descriptor].expect_error_address = line;
    wait_cycles(2);
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_REASSEMBLY), 4'd0});

    // Traffic on the other rings meanwhile
    mix_join(1, 1'b0);
    void'(mix_sort(2, 1'b0));
    void'(mix_sort(2, 1'b0));
    void'(mix_smj(2, 1'b0));
    mix_join(3, 1'b0);
    for (int r = 1; r < 4; r++) doorbell(r);
    complete_jobs(pending_jobs(), 1_000_000);
    status = rh_desc_status_word(descriptor);
    if (status[19:16] != UNIT_FRONT_END) error($sformatf("ECC_ERROR with DETAIL %0d", status[19:16]));
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
    axil_expect(ring_reg(0, RING_STATUS), 32'h0, 32'h1 << RING_STOPPED);
    expect_ras_log(KIND_UNCORRECTABLE, MEM_REASSEMBLY, UNIT_READ_ENGINE, 1'b0, -1);

    // Ring 0 goes on with its next descriptor
    void'(mix_sort(0, 1'b0, 200));
    doorbell(0);
    complete_jobs(1);
    if (last_job_id_code != CODE_SUCCESS) error("the job behind the poisoned one did not succeed");
    axil_expect(REG_RAS_UNCORRECTED, 1);
    check_jobs_done();
  endtask

  // A poisoned descriptor line is handled as a bus error on a descriptor read: the ring
  // stops with no status written, and the other rings go on. Nothing is in flight when the
  // flip is armed and ring 0 has one descriptor, so its one descriptor read takes the flip.
  task automatic test_descriptor_line_poison();
    longint unsigned descriptor;
    logic [31:0] status;
    engine_enable();
    setup_ring(0, 1);
    setup_ring(1, 8);
    rh_model_set_opcodes(RH_OPCODES_ALL);
    ras_clear();
    wait_cycles(2 * u_mem.read_latency);

    axil_write(REG_INJECT, {24'd0, 4'(MEM_REASSEMBLY), 2'b00, 1'b1, 1'b0});
    descriptor = post_build(0, side_default(domain_keys(50, 40, 0)), 64'h9, 1'b1);
    doorbell(0);
    wait_cycles(3 * u_mem.read_latency);
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_REASSEMBLY), 4'd0});
    axil_read(ring_reg(0, RING_STATUS), status);
    if (!status[RING_STOPPED]) error($sformatf("ring 0 STATUS %h after a poisoned descriptor line", status));
    axil_expect(ring_reg(0, RING_ERROR_ADDR_LO), descriptor[31:0]);
    axil_expect(ring_reg(0, RING_ERROR_ADDR_HI), {16'd0, descriptor[47:32]});
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
    axil_expect(REG_RAS_UNCORRECTED, 1);
    expect_ras_log(KIND_UNCORRECTABLE, MEM_REASSEMBLY, UNIT_READ_ENGINE, 1'b0, -1);
    if (status_done(descriptor)) error("a status was written into the poisoned descriptor");

    // Another ring runs, then a ring reset restarts ring 0
    mix_join(1, 1'b0);
    doorbell(1);
    complete_jobs(2);
    revoke(8'h01, 1'b1);
    axil_write(ring_reg(0, RING_CONTROL), 32'h5);
    wait_ring_reset_end(0);
    ring_index[0] = 0;
    void'(mix_sort(0, 1'b0, 200));
    axil_write(ring_reg(0, RING_CONTROL), 32'h1);
    doorbell(0);
    complete_jobs(1);
    if (last_job_id_code != CODE_SUCCESS) error("ring 0 did not run a job after its reset");
    axil_expect(REG_RAS_UNCORRECTED, 1);
    check_jobs_done();
  endtask

  // ==========================================================================
  // RAS: DISPATCH
  // ==========================================================================
  task automatic run_ras_test(string name, output bit found);
    random_state = seed * 2_654_435_761 + 1;
    found = 1'b1;
    case (name)
      "scrub_corrects_bucket":     fork test_scrub_corrects_bucket(); join
      "scrub_leaves_uncorrectable": fork test_scrub_leaves_uncorrectable(); join
      "scrub_under_traffic":       fork test_scrub_under_traffic(); join
      "scrub_control_register":    fork test_scrub_control_register(); join
      "descriptor_poison":         fork test_descriptor_poison(); join
      "descriptor_line_poison":    fork test_descriptor_line_poison(); join
      default: found = 1'b0;
    endcase
  endtask

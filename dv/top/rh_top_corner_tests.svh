  // ==========================================================================
  // CORNERS: HELPERS
  // ==========================================================================
  localparam int MEM_SAVED_BUILDS = 10;
  localparam int unsigned SAVED_BUILD_ENTRIES = 8;

  // Reads ring STATUS back to back until RUNNING is set; returns the cycle it was seen at.
  task automatic wait_running(int unsigned ring, longint unsigned limit, output bit running);
    /*verilator no_inline_task*/
    logic [31:0] status;
    longint unsigned start = cycle;
    running = 1'b0;
    while (!running && cycle - start < limit) begin
      axil_read(ring_reg(ring, RING_STATUS), status);
      running = status[RING_RUNNING];
    end
  endtask

  // ABORT of a ring whose job reads RUNNING and cannot have ended yet
  task automatic abort_running(int unsigned ring, longint unsigned descriptor, string step);
    /*verilator no_inline_task*/
    bit running;
    wait_running(ring, 20_000, running);
    if (!running) error($sformatf("%s: ring %0d never read RUNNING", step, ring));
    if (status_done(descriptor)) error($sformatf("%s: the job ended before the abort", step));
    axil_write(ring_reg(ring, RING_CONTROL), 32'h3);
    jobs[descriptor].forced_code = CODE_ABORTED;
    jobs[descriptor].expect_code = CODE_ABORTED;
    note($sformatf("%s: ring %0d aborted while the job at %h runs", step, ring, descriptor));
  endtask

  // Waits for count more write bursts into the scratch region of a recovering PROBE, or its end
  task automatic scratch_bursts(longint unsigned descriptor, int unsigned count);
    /*verilator no_inline_task*/
    longint unsigned scratch = recovery_scratch_base[descriptor];
    longint unsigned top = scratch + recovery_scratch_bytes[descriptor];
    int unsigned seen = 0;
    while (seen < count && !status_done(descriptor)) begin
      @(posedge clk);
      if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= scratch[47:0] &&
          m_axi_awaddr < top[47:0]) begin
        seen++;
      end
    end
  endtask

  // Distinct keys whose depth-1 split field is field, counted up from first
  function automatic int field_keys(longint unsigned hash_seed, int field, int count,
                                    longint unsigned first);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    for (longint unsigned key = first; rh_keys_count(set) < count; key++) begin
      if (split_field(hash_seed, key, 0, 1'b0, 1) == 64'(field)) rh_keys_push(set, key, 0);
    end
    return set;
  endfunction

  // ==========================================================================
  // CORNERS: RECOVERY ISSUE WITH THE SEQUENCER BUSY
  // ==========================================================================
  // FLAGS of one recovered PROBE, read from its own status word
  function automatic void expect_probe_recovered(longint unsigned descriptor);
    /*verilator no_inline_task*/
    logic [31:0] status = rh_desc_status_word(descriptor);
    if (status[7:0] != CODE_SUCCESS || status[15:8] != FLAG_RECOVERED) begin
      error($sformatf("recovered PROBE at %h has status %h", descriptor, status));
    end
  endfunction

  // Long FILTERs and SORTs on rings 1 to 7, and a job on each that fails before it reads data
  function automatic void busy_rings(int round);
    /*verilator no_inline_task*/
    for (int r = 1; r < NUM_RINGS; r++) begin
      if ((r + round) % 2) void'(mix_filter(r, 1'b0));
      else void'(mix_sort(r, 1'b0, 300));
      void'(post_job(r, 0, JOIN_INNER, new_param(64'(r)), 0, 0, 1'b0, 1'b0, 1'b0,
                     CODE_DESC_ERROR));
    end
  endfunction

  // A recovering PROBE on ring 0 while rings 1 to 7 hold long FILTERs and SORTs and jobs that
  // fail before they read data, posted again each time the recovery writes more scratch, so
  // that other jobs wait for the sequencer whenever the recovery controller has an internal
  // job to issue. The write latency is raised so that each job's settle takes longer. A
  // second recovering PROBE then meets QUIESCE, which must let it run to its end.
  task automatic test_recovery_issue_stalled();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h155E_0001;
    longint unsigned descriptor;
    side_t probe;
    engine_enable();
    for (int r = 0; r < NUM_RINGS; r++) setup_ring(r, 16);
    marked_table(0, hash_seed, 600, probe);
    u_mem.write_latency = 300;

    busy_rings(0);
    for (int r = 1; r < NUM_RINGS; r++) doorbell(r);
    descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_SUCCESS);
    doorbell(0);
    for (int round = 1; round < 3 && !status_done(descriptor); round++) begin
      scratch_bursts(descriptor, 2);
      busy_rings(round);
      for (int r = 1; r < NUM_RINGS; r++) doorbell(r);
    end
    closure_complete(pending_jobs(), 1_000_000);
    expect_probe_recovered(descriptor);
    u_mem.write_latency = u_mem.read_latency / 4;

    // QUIESCE while the table stays marked and a second PROBE recovers: that PROBE is the
    // running job and finishes, and no job of the other rings starts until QUIESCE clears
    descriptor = recovery_probe(0, probe, hash_seed, JOIN_ANTI, CODE_SUCCESS, 1'b1);
    doorbell(0);
    scratch_bursts(descriptor, 4);
    for (int r = 1; r < NUM_RINGS; r++) begin
      void'(mix_filter(r, 1'b0));
      doorbell(r);
    end
    if (status_done(descriptor)) error("the second PROBE ended before QUIESCE");
    axil_write(REG_CONTROL, 32'h3);
    begin
      logic [31:0] status;
      longint unsigned start = cycle;
      int unsigned completions;
      do begin
        axil_read(REG_STATUS, status);
        if (cycle - start > 200_000) begin
          error("QUIESCED never set while a PROBE recovered");
          break;
        end
      end while (!status[STATUS_QUIESCED]);
      if (!status_done(descriptor)) error("QUIESCED set before the running PROBE wrote its status");
      completions = u_monitor.completions.size();
      wait_cycles(1000);
      if (u_monitor.completions.size() != completions) error("a job completed while quiesced");
    end
    axil_write(REG_CONTROL, 32'h1);
    closure_complete(pending_jobs(), 1_000_000);
    expect_probe_recovered(descriptor);
    axil_expect(REG_STATUS, 32'h0, 32'h188);
    check_jobs_done();
  endtask

  // ==========================================================================
  // CORNERS: UNCORRECTABLE WORD IN THE SAVED BUILD LIST
  // ==========================================================================
  // A double flip armed on the saved BUILD list lands on the entry of the one BUILD since NEW.
  // The recovering PROBE that reads the entry fails with ECC_ERROR, DETAIL 9 and
  // ERROR_ADDRESS 0, and leaves the table invalid until a PROBE with RELEASE.
  task automatic test_recovery_build_list_ecc();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h5A7E_0001;
    int targeted = rh_keys_new();
    int key = domain_keys(300, 200, 64'h100_0000);
    side_t build;
    side_t probe;
    longint unsigned descriptor;
    logic [31:0] ras;
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 8);
    ras_clear();

    if (rh_keys_gen_targeted(targeted, 17, hash_seed, 64, 0, 7, 40, 90, 64'(seed)) != 17) begin
      error("no 17 keys found for one bucket pair");
    end
    rh_keys_append(key, targeted);
    rh_keys_shuffle(key, 64'(seed) + 3);
    build = with_rowids(side_default(key), 64'h2_0000);
    axil_write(REG_INJECT, {24'd0, 4'(MEM_SAVED_BUILDS), 4'b0010});
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_SAVED_BUILDS), 4'b0010});
    void'(recovery_build(0, build, hash_seed, 1'b1));
    doorbell(0);
    complete_jobs(1);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on the BUILD of 17 keys for one bucket pair");
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_SAVED_BUILDS), 4'd0});
    axil_expect(REG_RAS_UNCORRECTED, 0);
    axil_expect(REG_STATUS, rh_model_global_status_table(), STATUS_TABLE_BITS);

    probe = recovery_probe_side(build, 120, 1'b1, 64'h3_0000);
    descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_ECC_ERROR);
    expect_poison(descriptor, MEM_SAVED_BUILDS, UNIT_RECOVERY, 0);
    doorbell(0);
    complete_jobs(1, 1_000_000);
    axil_expect(REG_STATUS, 32'h88, 32'h188);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
    axil_expect(REG_RAS_UNCORRECTED, 1);
    expect_ras_log(KIND_UNCORRECTABLE, MEM_SAVED_BUILDS, -1, 1'b0, -1);
    axil_read(REG_RAS_STATUS, ras);
    note($sformatf("the saved BUILD list error is logged with UNIT %0d", ras[7:4]));
    axil_read(REG_RAS_LOG_ADDRESS, ras);
    if (ras >= SAVED_BUILD_ENTRIES) error($sformatf("RAS_LOG_ADDRESS %h is no saved BUILD entry", ras));

    // The invalid table turns the next PROBE away and RELEASE frees it for ring 1
    void'(recovery_probe(0, probe, hash_seed, JOIN_SEMI, CODE_TABLE_ERROR, 1'b1));
    doorbell(0);
    complete_jobs(1);
    axil_expect(REG_STATUS, 32'h0, 32'h188);
    begin
      int other = domain_keys(300, 200, 0);
      join_pair(1, side_default(other), side_default(probe_keys_from(other, 300, 64)), JOIN_ANTI,
                64'h5A7E_0002);
      complete_jobs(2);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // CORNERS: ABORT BETWEEN TWO SUB-PARTITIONS
  // ==========================================================================
  // Probe rows fall in two depth-1 sub-partitions only. The first one's 128 probe rows each
  // match one build row, so its output is exactly one 2 KB line-aligned burst at the start of
  // output 0. The ring is aborted as soon as that much output has been accepted, while the
  // controller moves on to the second sub-partition, whose build is long.
  task automatic test_recovery_abort_between();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'hAB0B_0001;
    localparam int FIRST_FIELD = 2;
    localparam int SECOND_FIELD = 13;
    localparam int FIRST_ROWS = 128;
    int targeted = rh_keys_new();
    int first = field_keys(hash_seed, FIRST_FIELD, FIRST_ROWS, 64'h4000_0000);
    int second = field_keys(hash_seed, SECOND_FIELD, 1500, 64'h4800_0000);
    int key = rh_keys_new();
    side_t build;
    side_t probe = side_default(rh_keys_new());
    longint unsigned descriptor;
    longint unsigned output_address;
    longint unsigned accepted = 0;
    longint unsigned later = 0;
    longint unsigned start;
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 8);

    // 17 keys of one bucket pair mark the table
    if (rh_keys_gen_targeted(targeted, 17, hash_seed, 64, 0, 3, 21, 170, 64'(seed)) != 17) begin
      error("no 17 keys found for one bucket pair");
    end
    rh_keys_append(key, first);
    rh_keys_append(key, second);
    rh_keys_append(key, targeted);
    rh_keys_append(key, domain_keys(400, 300, 64'h5000_0000));
    rh_keys_shuffle(key, 64'(seed) + 1);
    build = with_rowids(side_default(key), 64'h6_0000);
    build.rows_per_page = 333;
    void'(recovery_build(0, build, hash_seed, 1'b1));
    doorbell(0);
    complete_jobs(1);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on the BUILD of 17 keys for one bucket pair");

    // Every first-field row in input order, then 200 rows of the second field
    rh_keys_append(probe.key0, first);
    for (int i = 0; i < 200; i++) rh_keys_push(probe.key0, rh_keys_value(second, i * 7), 0);
    probe = with_rowids(probe, 64'h7_0000);
    probe.rows_per_page = 64;
    descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_ABORTED, 1'b0, 0, 0, 4096);
    jobs[descriptor].forced_code = CODE_ABORTED;
    output_address = jobs[descriptor].output_address;
    if (output_address[10:0] != 0) error($sformatf("output 0 at %h is not 2 KB aligned", output_address));
    void'(recovery_probe(0, probe, hash_seed, JOIN_SEMI, CODE_TABLE_ERROR, 1'b1));
    doorbell(0);

    // Output bytes accepted, up to the first sub-partition's 2 KB
    start = cycle;
    while (accepted < 16 * FIRST_ROWS && !status_done(descriptor) && cycle - start < 2_000_000) begin
      @(posedge clk);
      if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= output_address[47:0] &&
          m_axi_awaddr < output_address[47:0] + 48'(16 * FIRST_ROWS)) begin
        accepted += 64 * (longint'(m_axi_awlen) + 1);
      end
    end
    if (accepted < 16 * FIRST_ROWS) error($sformatf("%0d output bytes before the PROBE ended", accepted));
    axil_write(ring_reg(0, RING_CONTROL), 32'h3);
    note("ring 0 aborted once the first sub-partition's output was accepted");
    start = cycle;
    while (!status_done(descriptor) && cycle - start < 1_000_000) begin
      @(posedge clk);
      if (m_axi_awvalid && m_axi_awready &&
          m_axi_awaddr >= output_address[47:0] + 48'(16 * FIRST_ROWS) &&
          m_axi_awaddr < output_address[47:0] + 48'(jobs[descriptor].output_bytes)) begin
        later += 64 * (longint'(m_axi_awlen) + 1);
      end
    end
    complete_jobs(2, 1_000_000);
    note($sformatf("%0d bytes of the second sub-partition's output accepted around the abort", later));
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
    axil_expect(REG_STATUS, 32'h0, 32'h188);

    begin
      int other = domain_keys(300, 200, 0);
      join_pair(1, side_default(other), side_default(probe_keys_from(other, 300, 64)), JOIN_INNER,
                64'hAB0B_0002);
      complete_jobs(2);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // CORNERS: ABORT WHILE THE SEQUENCER WAITS
  // ==========================================================================
  // An ABORT that reaches a job as soon as its ring reads RUNNING: a BUILD with NEW in its table
  // clear, a BUILD without NEW and a PROBE opening the held table, and a FILTER started while
  // the previous job's write responses are held. A BUILD with NEW that waits for the table
  // held by another ring is not running, so an ABORT of its ring leaves it to run later.
  task automatic test_sequencer_abort_waits();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h5E0A_0001;
    int key = domain_keys(3000, 2000, 64'h9_0000);
    int table_key = domain_keys(200, 150, 64'h9_0000);
    side_t build = with_rowids(side_default(key), 64'h1000);
    side_t probe = with_rowids(side_default(probe_keys_from(key, 3000, 64)), 64'h8_0000);
    longint unsigned descriptor;
    logic [31:0] status;
    int unsigned b_percent = u_mem.bvalid_percent;
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 16);

    // BUILD with NEW, aborted in its table clear
    descriptor = post_build(0, build, hash_seed, 1'b1);
    doorbell(0);
    abort_running(0, descriptor, "BUILD with NEW");
    complete_jobs(1);
    axil_expect(REG_STATUS, 32'h88, 32'h188);

    // A new table, then a BUILD without NEW aborted as it opens it
    void'(post_build(0, side_default(table_key), hash_seed, 1'b1, 1'b0, CODE_SUCCESS));
    table_add(side_default(table_key), 1'b1);
    doorbell(0);
    complete_jobs(1);
    descriptor = post_build(0, build, hash_seed, 1'b0);
    doorbell(0);
    abort_running(0, descriptor, "BUILD without NEW");
    complete_jobs(1);
    axil_expect(REG_STATUS, 32'h88, 32'h188);

    // PROBE of a valid table, aborted as it opens the table
    void'(post_build(0, side_default(table_key), hash_seed, 1'b1, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(1);
    descriptor = post_probe(0, probe, hash_seed, JOIN_INNER, 1'b0);
    doorbell(0);
    abort_running(0, descriptor, "PROBE");
    void'(post_probe(0, side_default(probe_keys_from(table_key, 100, 64)), hash_seed, JOIN_SEMI,
                     1'b1));
    doorbell(0);
    complete_jobs(2);
    axil_expect(REG_STATUS, rh_model_global_status_table(), 32'h188);

    // FILTER started behind a job whose write responses are held
    u_mem.bvalid_percent = 0;
    void'(mix_filter(1, 1'b0));
    doorbell(1);
    wait_cycles(3 * u_mem.read_latency);
    descriptor = mix_filter(0, 1'b0);
    doorbell(0);
    begin
      bit running;
      wait_running(0, 4000, running);
      if (!running) note("the FILTER did not start while the write responses were held");
      else begin
        axil_write(ring_reg(0, RING_CONTROL), 32'h3);
        jobs[descriptor].forced_code = CODE_ABORTED;
        jobs[descriptor].expect_code = CODE_ABORTED;
      end
      u_mem.bvalid_percent = b_percent;
      if (!running) abort_running(0, descriptor, "FILTER");
    end
    complete_jobs(2);
    verify_op_jobs();

    // BUILD with NEW waiting for the table that ring 1 holds
    void'(post_build(1, side_default(table_key), hash_seed, 1'b1, 1'b0, CODE_SUCCESS));
    doorbell(1);
    complete_jobs(1);
    table_add(side_default(table_key), 1'b1);
    descriptor = post_build(0, side_default(table_key), hash_seed + 1, 1'b1, 1'b0, CODE_SUCCESS);
    doorbell(0);
    wait_cycles(4 * u_mem.read_latency);
    axil_read(ring_reg(0, RING_STATUS), status);
    if (status[RING_RUNNING]) error("ring 0 reads RUNNING while ring 1 holds the table");
    axil_write(ring_reg(0, RING_CONTROL), 32'h3);
    wait_cycles(500);
    if (status_done(descriptor)) error("the waiting BUILD completed while ring 1 held the table");
    void'(post_probe(1, side_default(probe_keys_from(table_key, 100, 64)), hash_seed, JOIN_ANTI,
                     1'b1));
    doorbell(1);
    complete_jobs(2);
    axil_expect(REG_STATUS, rh_model_global_status_table(), 32'h1F8);
    check_jobs_done();
  endtask

  // ==========================================================================
  // CORNERS: RIGHT HALF OF A BUCKET
  // ==========================================================================
  // One key takes the left bucket of the victim key, so the victim goes to its right bucket
  // and takes the armed flip there. A double flip fails the PROBE that reads the word with
  // ERROR_ADDRESS naming the right half; a single flip is corrected.
  task automatic right_half_case(bit double_bit);
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h416E_0000 + 64'(double_bit);
    longint unsigned hash = rh_hash(hash_seed, victim_key, 0, 0);
    longint unsigned log_address;
    longint unsigned descriptor;
    int neighbour = rh_keys_new();
    side_t first;
    side_t second = side_default(sequential_keys(1, victim_key, 1));
    side_t probe = side_default(rh_keys_new());
    victim_bank = rh_hash_bank(hash);
    victim_row = rh_hash_right(hash);
    log_address = (64'(victim_bank) << 10) | (64'h1 << 9) | 64'(victim_row);
    if (rh_keys_gen_targeted(neighbour, 1, hash_seed, 64, 0, victim_bank, rh_hash_left(hash), -1,
                             64'(seed) + 64'(double_bit)) != 1) begin
      error("no key found for the victim's left bucket");
    end
    first = side_default(other_bank_keys(300, 250, hash_seed));
    rh_keys_append(first.key0, neighbour);
    first = with_rowids(first, 64'h5_0000);
    ras_clear();
    void'(post_build(0, first, hash_seed, 1'b1, 1'b0, CODE_SUCCESS));
    table_add(first, 1'b1);
    doorbell(0);
    complete_jobs(1);

    if (double_bit) rh_model_inject_buckets();
    axil_write(REG_INJECT, {24'd0, 4'(MEM_BUCKETS), 2'b00, double_bit, !double_bit});
    descriptor = post_build(0, second, hash_seed, 1'b0, 1'b0, CODE_SUCCESS);
    jobs[descriptor].expect_corrected = -1;
    table_add(second, 1'b0);
    doorbell(0);
    complete_jobs(1);
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_BUCKETS), 4'd0});
    if (double_bit && rh_model_poisoned_bucket() != int'(log_address)) begin
      error($sformatf("the model puts the flip at %h, the right bucket is %h",
                      rh_model_poisoned_bucket(), log_address));
    end

    rh_keys_push(probe.key0, rh_keys_value(first.key0, 0), 0);
    rh_keys_push(probe.key0, victim_key, 0);
    rh_keys_append(probe.key0, probe_keys_from(first.key0, 100, 64));
    probe = with_rowids(probe, 64'h6_0000);
    descriptor = post_probe(0, probe, hash_seed, JOIN_INNER, 1'b0, 1'b0,
                            double_bit ? CODE_ECC_ERROR : CODE_SUCCESS);
    if (!double_bit) jobs[descriptor].expect_corrected = 1;
    doorbell(0);
    complete_jobs(1);
    expect_ras_log(double_bit ? KIND_UNCORRECTABLE : KIND_CORRECTED, MEM_BUCKETS, UNIT_HASH_TABLE,
                   1'b0, log_address);
    begin
      logic [31:0] count;
      axil_read(double_bit ? REG_RAS_UNCORRECTED : REG_RAS_CORRECTED, count);
      if (count == 0) error("the RAS counter missed the right half flip");
    end
    axil_expect(REG_STATUS, rh_model_global_status_table(), 32'h1F8);
    if (double_bit) begin
      logic [31:0] status = rh_desc_status_word(descriptor);
      longint unsigned seen = rh_mem_read_u64(descriptor + 24);
      if (status[19:16] != UNIT_HASH_TABLE) error($sformatf("ECC_ERROR with DETAIL %0d", status[19:16]));
      if (seen != ((64'(MEM_BUCKETS) << 24) | log_address)) begin
        error($sformatf("ERROR_ADDRESS %h, expected the right bucket %h", seen, log_address));
      end
    end
    // A job read that corrects the word need not write it back, so the next PROBE may
    // correct it again
    descriptor = post_probe(0, probe, hash_seed, JOIN_SEMI, 1'b1, 1'b0,
                            double_bit ? CODE_TABLE_ERROR : CODE_SUCCESS);
    if (!double_bit) jobs[descriptor].expect_corrected = -1;
    doorbell(0);
    complete_jobs(1);
    axil_expect(REG_STATUS, 32'h0, 32'h1F8);
  endtask

  task automatic test_bucket_right_half();
    /*verilator no_inline_task*/
    engine_enable();
    setup_ring(0, 16);
    right_half_case(1'b1);
    right_half_case(1'b0);
    check_jobs_done();
  endtask

  // ==========================================================================
  // CORNERS: DISPATCH
  // ==========================================================================
  task automatic run_corner_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 1;
    found = 1'b1;
    case (name)
      "recovery_issue_stalled":   fork test_recovery_issue_stalled(); join
      "recovery_build_list_ecc":  fork test_recovery_build_list_ecc(); join
      "recovery_abort_between":   fork test_recovery_abort_between(); join
      "sequencer_abort_waits":    fork test_sequencer_abort_waits(); join
      "bucket_right_half":        fork test_bucket_right_half(); join
      default: found = 1'b0;
    endcase
  endtask

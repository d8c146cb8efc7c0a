  // ==========================================================================
  // CONTAINMENT 2: CONSTANTS AND HELPERS
  // ==========================================================================
  localparam int MEM_GROUP_BUFFER = 11;
  localparam int FLAG_CORRECTED = 8'h04;
  localparam int CORRECTED_FILTER_ROWS = 3000;
  localparam int unsigned DOUBLE_FLIP_BITS = 2;

  // SMJ re-read shapes: build groups of 2,144 to 2,530 records among 200 others
  localparam int REREAD_OTHERS = 200;
  localparam int REREAD_NULLS = 10;          // 5% of the others
  localparam int REREAD_NEAR = 500;          // other keys lie within this of the group key
  localparam int REREAD_PROBES = 43;
  localparam int REREAD_GROUP_PROBES = 3;
  localparam int REREAD_GROUP_FIRST = 2244;  // the first case: build records 114 to 2,357
  localparam int REREAD_INDEX_FIRST = 114;
  localparam int REREAD_GROUP_LOW = 2144;
  localparam int REREAD_GROUP_HIGH = 2530;
  localparam longint unsigned REREAD_LIMIT = 40_000;

  // Build records below the group in the later cases
  int contain2_reread_index[4] = '{109, 113, 114, 115};

  // RAS log of a corrected error: KIND 1 and the memory, UNIT unless it is negative. The
  // word may be read and corrected more than once, so later findings may set LOG_OVERRUN.
  task automatic contain2_expect_corrected_log(int memory, int unit);
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] count;
    axil_read(REG_RAS_STATUS, status);
    if (!status[0] || status[3:2] != KIND_CORRECTED || status[11:8] != memory ||
        (unit >= 0 && status[7:4] != unit)) begin
      error($sformatf("RAS_STATUS %h, expected LOG_VALID, KIND %0d, MEMORY %0d, UNIT %0d", status,
                      KIND_CORRECTED, memory, unit));
    end
    axil_read(REG_RAS_CORRECTED, count);
    if (count == 0) error($sformatf("RAS_CORRECTED 0 after a single flip in memory %0d", memory));
    note($sformatf("memory %0d: RAS_CORRECTED %0d, RAS_STATUS %h", memory, count, status));
    axil_expect(REG_RAS_UNCORRECTED, 0);
    axil_expect(REG_RAS_IRQ_STATUS, 32'h1, 32'h3);
  endtask

  // FLAGS bit 2 of one job, read from its own status word
  function automatic void contain2_expect_flag(longint unsigned descriptor, int flags);
    /*verilator no_inline_task*/
    logic [31:0] status = rh_desc_status_word(descriptor);
    if (status[7:0] != CODE_SUCCESS || status[15:8] != flags) begin
      error($sformatf("job at %h has status %h, expected SUCCESS with FLAGS %h", descriptor,
                      status, flags));
    end
  endfunction

  // ==========================================================================
  // FLAGS BIT 2 AFTER A CORRECTED ERROR
  // ==========================================================================
  // A single flip armed on the reassembly buffer (MEMORY 0) or the null bitmap buffers
  // (MEMORY 7) once a FILTER of 3,000 rows from pages with null bitmaps, alone on a ring of
  // one descriptor, has its first input line back. The next line or bitmap word written takes
  // the flip, and the FILTER must succeed with FLAGS bit 2. A second FILTER then runs clean.
  task automatic test_corrected_filter(int memory, int unit);
    /*verilator no_inline_task*/
    op_job_t job = filter_job(CORRECTED_FILTER_ROWS, 64, 1'b0);
    longint unsigned descriptor;
    longint unsigned column;
    longint unsigned start;
    int watch;
    engine_enable();
    setup_ring(0, 1);
    ras_clear();
    job.predicate[0] = random_predicate(job, COLUMN_KEY0, PREDICATE_UNEQUAL);
    descriptor = post_op(0, job, '{0, 0, 0}, CODE_SUCCESS);
    jobs[descriptor].expect_corrected = 1;
    column = rh_param_word(jobs[descriptor].param, 4);
    watch = u_mem.add_watch(column, column + rh_param_word(jobs[descriptor].param, 5));
    doorbell(0);

    start = cycle;
    while (u_mem.watch_first_read[watch] == 0 && cycle - start < 100_000) @(posedge clk);
    if (u_mem.watch_first_read[watch] == 0) begin
      error("the FILTER never read its key column");
      return;
    end
    axil_write(REG_INJECT, {24'd0, 4'(memory), 4'b0001});
    complete_op_jobs(1, max_cycles);
    axil_expect(REG_INJECT, {24'd0, 4'(memory), 4'd0});
    contain2_expect_corrected_log(memory, unit);
    contain2_expect_flag(descriptor, FLAG_CORRECTED);

    ras_clear();
    job = filter_job(CORRECTED_FILTER_ROWS / 4, 64, 1'b0);
    void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
    doorbell(0);
    complete_op_jobs(1, max_cycles);
    axil_expect(REG_RAS_CORRECTED, 0);
    check_jobs_done();
  endtask

  // A single flip armed on the saved BUILD list (MEMORY 10) is taken by the entry of the one
  // overflowing BUILD since NEW. The PROBE that recovers reads the entry, and must succeed
  // with RECOVERED and CORRECTED.
  task automatic test_corrected_saved_build();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h5A7E_0C01;
    int targeted = rh_keys_new();
    int key = domain_keys(300, 200, 64'h100_0000);
    side_t build;
    side_t probe;
    longint unsigned descriptor;
    engine_enable();
    setup_ring(0, 16);
    ras_clear();

    if (rh_keys_gen_targeted(targeted, 17, hash_seed, 64, 0, 7, 40, 90, 64'(seed)) != 17) begin
      error("no 17 keys found for one bucket pair");
    end
    rh_keys_append(key, targeted);
    rh_keys_shuffle(key, 64'(seed) + 3);
    build = with_rowids(side_default(key), 64'h2_0000);
    axil_write(REG_INJECT, {24'd0, 4'(MEM_SAVED_BUILDS), 4'b0001});
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_SAVED_BUILDS), 4'b0001});
    descriptor = recovery_build(0, build, hash_seed, 1'b1);
    jobs[descriptor].expect_corrected = -1;
    doorbell(0);
    complete_jobs(1);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on the BUILD of 17 keys for one bucket pair");
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_SAVED_BUILDS), 4'd0});
    axil_expect(REG_RAS_UNCORRECTED, 0);

    probe = recovery_probe_side(build, 120, 1'b1, 64'h3_0000);
    descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_SUCCESS, 1'b1);
    jobs[descriptor].expect_corrected = 1;
    doorbell(0);
    complete_jobs(1, 1_000_000);
    contain2_expect_flag(descriptor, FLAG_RECOVERED | FLAG_CORRECTED);
    contain2_expect_corrected_log(MEM_SAVED_BUILDS, -1);
    axil_expect(REG_STATUS, rh_model_global_status_table(), STATUS_TABLE_BITS);
    check_jobs_done();
  endtask

  // A single flip armed on the merge-join group buffer (MEMORY 11) before an inner SMJ whose
  // 16 build keys each have a group of about 25 records and about 12 probe rows, so every
  // group is buffered and read back. The SMJ must succeed with FLAGS bit 2.
  task automatic test_corrected_group_buffer();
    /*verilator no_inline_task*/
    side_t build = sort_record_side(domain_keys(400, 16, 64'h4000), 64, 1'b0);
    side_t probe = sort_record_side(domain_keys(200, 16, 64'h4000), 64, 1'b0);
    longint unsigned descriptor;
    engine_enable();
    setup_ring(0, 8);
    ras_clear();
    probe.rowid_base = 64'h5_0000_0000;
    axil_write(REG_INJECT, {24'd0, 4'(MEM_GROUP_BUFFER), 4'b0001});
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_GROUP_BUFFER), 4'b0001});
    descriptor = post_smj(0, probe, build, JOIN_INNER);
    jobs[descriptor].expect_corrected = 1;
    doorbell(0);
    sort_complete(1, max_cycles);
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_GROUP_BUFFER), 4'd0});
    contain2_expect_corrected_log(MEM_GROUP_BUFFER, UNIT_SORT);
    contain2_expect_flag(descriptor, FLAG_CORRECTED);

    ras_clear();
    void'(post_smj(0, probe, build, JOIN_INNER));
    doorbell(0);
    sort_complete(1, max_cycles);
    axil_expect(REG_RAS_CORRECTED, 0);
    check_jobs_done();
  endtask

  // ==========================================================================
  // DOUBLE FLIP IN A PARITY QUEUE
  // ==========================================================================
  // Status, counts, ERROR_ADDRESS and every output of a job against the model, allowing at
  // most the bits of one double flip to differ
  function automatic void contain2_compare_flipped(longint unsigned descriptor);
    /*verilator no_inline_task*/
    job_t job = jobs[descriptor];
    int id = rh_job_predict(job.ring, descriptor, job.chain_mode);
    int unsigned bits = 0;
    bits += $countones(rh_desc_status_word(descriptor) ^ rh_job_status_word(id));
    bits += $countones(rh_mem_read_u32(descriptor + 4));
    bits += $countones(rh_mem_read_u64(descriptor + 8) ^ rh_job_rows_in(id));
    bits += $countones(rh_mem_read_u64(descriptor + 16) ^ rh_job_rows_out(id));
    bits += $countones(rh_mem_read_u64(descriptor + 24) ^ rh_job_error_address(id));
    for (int index = 0; index < 3; index++) begin
      longint unsigned address = rh_job_buffer_address(id, index);
      for (longint unsigned offset = 0; offset < rh_job_buffer_length(id, index); offset++) begin
        byte unsigned expected = byte'(rh_job_buffer_byte(id, index, offset));
        byte unsigned seen = byte'(rh_mem_read_u8(address + offset));
        bits += $countones(expected ^ seen);
      end
    end
    $display("MEASURE parity_double_bits_differing %0d (status %h, model %h)", bits,
             rh_desc_status_word(descriptor), rh_job_status_word(id));
    if (bits > DOUBLE_FLIP_BITS) begin
      error($sformatf("job at %h: %0d bits of its status and outputs differ from the model, at most %0d",
                      descriptor, bits, DOUBLE_FLIP_BITS));
    end
    rh_job_free(id);
  endfunction

  // A double flip armed on MEMORY 9 (front end queues) or MEMORY 5 (write engine status
  // queue) while the engine is idle is taken by the first entry of a FILTER that the queue
  // holds. Two flipped data bits keep the parity good, so nothing is found: no log, no count,
  // and the FILTER reports with at most those two bits changed. The ring then runs a second
  // FILTER that matches the model.
  localparam logic [63:0] STATUS_STROBE_DOUBLE_FLIP = 64'h0000_0000_FFFF_FFFC;

  task automatic test_parity_double(int memory);
    /*verilator no_inline_task*/
    op_job_t job = filter_job(600, 64, 1'b0);
    longint unsigned descriptor;
    engine_enable();
    setup_ring(0, 4);
    ras_clear();
    axil_write(REG_INJECT, {24'd0, 4'(memory), 4'b0010});
    axil_expect(REG_INJECT, {24'd0, 4'(memory), 4'b0010});
    descriptor = post_op(0, job, '{0, 0, 0}, -1);

    // Compared here with the flipped bits allowed, so check_job passes it by
    jobs[descriptor].revoked = 1'b1;
    // The status line is the write engine's next entry, and its low bits are the strobes of
    // bytes 0 and 1
    if (memory == MEM_DATAPATH_FIFOS) begin
      u_monitor.expect_status_strobe_once(descriptor, STATUS_STROBE_DOUBLE_FLIP);
    end
    doorbell(0);
    complete_jobs(1, max_cycles);
    contain2_compare_flipped(descriptor);
    axil_expect(REG_INJECT, {24'd0, 4'(memory), 4'd0});
    axil_expect(REG_RAS_STATUS, 0, 32'h1);
    axil_expect(REG_RAS_UNCORRECTED, 0);
    axil_expect(REG_RAS_CORRECTED, 0);
    axil_expect(REG_RAS_IRQ_STATUS, 0);
    if (irq_ras) error("irq_ras high after a double flip in a parity memory");

    job = filter_job(400, 64, 1'b0);
    void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
    doorbell(0);
    complete_op_jobs(1, max_cycles);
    axil_expect(REG_RAS_STATUS, 0, 32'h1);
    check_jobs_done();
  endtask

  // ==========================================================================
  // SMJ ORDER ERROR IN THE JOIN PASS
  // ==========================================================================
  // Inner, semi and anti SMJs of 100 to 400 records a side from record streams. The memory
  // model swaps the first and last record of the third line of one side's sorted run after it
  // was written, so the join pass takes a record below the one before it. The side has at most
  // 256 records, one run that only the join pass reads. Each SMJ must end with SORT_ORDER,
  // DETAIL 7 and ERROR_ADDRESS 0, and the same SMJ undamaged then matches the model.
  task automatic test_smj_order_join();
    /*verilator no_inline_task*/
    int joins[3] = '{JOIN_INNER, JOIN_SEMI, JOIN_ANTI};
    engine_enable();
    setup_ring(0, 32);
    for (int damaged_side = 0; damaged_side < 2; damaged_side++) begin
      foreach (joins[j]) begin
        int damaged_rows = 100 + int'(next_random() % 157);
        int other_rows = 100 + int'(next_random() % 301);
        int probe_rows = damaged_side == 0 ? damaged_rows : other_rows;
        int build_rows = damaged_side == 0 ? other_rows : damaged_rows;
        side_t probe = sort_record_side(sort_keys(probe_rows, 64, 1600, 30), 64, 1'b0, 1'b1);
        side_t build = sort_record_side(sort_keys(build_rows, 64, 1600, 30), 64, 1'b0, 1'b1);
        longint unsigned descriptor;
        longint unsigned rowid_low;
        sort_job_t job;
        probe.rowid_base = 64'h5_0000_0000;
        rowid_low = damaged_side == 0 ? probe.rowid_base : build.rowid_base;
        descriptor = post_smj(0, probe, build, joins[j], CODE_SORT_ORDER);
        jobs[descriptor].forced_code = CODE_SORT_ORDER;
        job = sort_jobs[descriptor];
        note($sformatf("SMJ join %0d, %0d probe and %0d build records, side %s damaged", joins[j],
                       probe_rows, build_rows, damaged_side == 0 ? "A" : "B"));
        u_mem.clear_damage();
        u_mem.add_damage_range(job.scratch_address, job.scratch_address + job.scratch_bytes);
        u_mem.arm_damage(DAMAGE_SWAP, rowid_low, rowid_low + 64'(damaged_rows), 2);
        doorbell(0);
        complete_jobs(1, REREAD_LIMIT);
        if (u_mem.damage_cycle == 0) error($sformatf("the damaged line %h was never read back",
                                                      u_mem.damage_line));
        u_mem.clear_damage();

        void'(post_smj(0, probe, build, joins[j]));
        doorbell(0);
        sort_complete(1, REREAD_LIMIT);
      end
    end
    contain_check_flags(0, 1);
    check_jobs_done();
  endtask

  // ==========================================================================
  // SMJ RE-READ OF A LARGE BUILD GROUP
  // ==========================================================================
  // Inner SMJs whose build side is a group of one key K, larger than the 32 KB group buffer,
  // among 200 records with keys within 500 of K, 10 of them null. The probe side has 43
  // records: 3 of key K, the others keys of the build side or random, 2 of them null. Both
  // sides are record streams with null arrays. Reads are answered 2 to 8 cycles after AR and
  // writes 1 to 4 cycles after their last beat, in any order across IDs. The first case puts
  // the group at build records 114 to 2,357, and the later ones (+cases) draw the group from
  // 2,144 to 2,530 records with 109 to 115 records below it. Every SMJ must succeed with
  // every pair in SMJ order; a join pass that stops is caught by the per-job limit.
  task automatic test_smj_reread_fast_memory();
    /*verilator no_inline_task*/
    int cases = 3;
    void'($value$plusargs("cases=%d", cases));
    engine_enable();
    setup_ring(0, 16);
    u_mem.read_latency = 2;
    u_mem.read_latency_spread = 6;
    u_mem.write_latency = 1;
    u_mem.write_latency_spread = 3;
    u_mem.set_backpressure(100);
    for (int c = 0; c < cases; c++) begin
      int group = c == 0 ? REREAD_GROUP_FIRST :
          REREAD_GROUP_LOW + int'(next_random() % (REREAD_GROUP_HIGH - REREAD_GROUP_LOW + 1));
      int below = c == 0 ? REREAD_INDEX_FIRST : contain2_reread_index[next_random() % 4];
      longint unsigned group_key = 64'h10_0000 + (next_random64() % 64'h100_0000_0000);
      int build_key = rh_keys_new();
      int probe_key = rh_keys_new();
      longint unsigned near[$];
      side_t build;
      side_t probe;
      longint unsigned descriptor;
      longint unsigned start;

      // BUILD SIDE
      for (int i = 0; i < group; i++) rh_keys_push(build_key, group_key, 0);
      for (int i = 0; i < REREAD_NULLS; i++) begin
        rh_keys_push(build_key, group_key - 1 - 64'(next_random() % REREAD_NEAR), 1);
      end
      for (int i = REREAD_NULLS; i < REREAD_OTHERS; i++) begin
        longint unsigned offset = 1 + 64'(next_random() % REREAD_NEAR);
        near.push_back(i < below ? group_key - offset : group_key + offset);
        rh_keys_push(build_key, near[$], 0);
      end
      rh_keys_shuffle(build_key, next_random64());

      // PROBE SIDE
      for (int i = 0; i < REREAD_GROUP_PROBES; i++) rh_keys_push(probe_key, group_key, 0);
      for (int i = REREAD_GROUP_PROBES; i < REREAD_PROBES; i++) begin
        bit is_null = i < REREAD_GROUP_PROBES + 2;
        if (i % 2) rh_keys_push(probe_key, next_random64(), is_null);
        else rh_keys_push(probe_key, near[next_random() % near.size()], is_null);
      end
      rh_keys_shuffle(probe_key, next_random64());

      build = sort_record_side(build_key, 64, 1'b0, 1'b1);
      probe = sort_record_side(probe_key, 64, 1'b0, 1'b1);
      probe.rowid_base = 64'h5_0000_0000;
      descriptor = post_smj(0, probe, build, JOIN_INNER);
      note($sformatf("case %0d: key %h, group of %0d build records from index %0d, %0d build records",
                     c, group_key, group, below, group + REREAD_OTHERS));
      start = cycle;
      doorbell(0);
      sort_complete(1, REREAD_LIMIT);
      $display("MEASURE smj_reread_fast_memory case %0d group %0d index %0d pairs %0d cycles %0d", c,
               group, below, sort_jobs[descriptor].output_bytes / 16, cycle - start);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // CONTAINMENT 2: DISPATCH
  // ==========================================================================
  task automatic run_contain2_test(string name, output bit found);
    /*verilator no_inline_task*/
    int unsigned released = rh_model_opcodes();
    random_state = seed * 2_654_435_761 + 11;
    found = 1'b1;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    case (name)
      "corrected_reassembly":   fork test_corrected_filter(MEM_REASSEMBLY, UNIT_READ_ENGINE); join
      "corrected_null_bitmap":  fork test_corrected_filter(MEM_NULL_BITMAP, UNIT_PAGE_DECODER); join
      "corrected_saved_build":  fork test_corrected_saved_build(); join
      "corrected_group_buffer": fork test_corrected_group_buffer(); join
      "parity_double_front_end": fork test_parity_double(MEM_FRONT_END_QUEUES); join
      "parity_double_write":    fork test_parity_double(MEM_DATAPATH_FIFOS); join
      "smj_order_join":         fork test_smj_order_join(); join
      "smj_reread_fast_memory": fork test_smj_reread_fast_memory(); join
      default: begin
        found = 1'b0;
        rh_model_set_opcodes(released);
      end
    endcase
  endtask

  // ==========================================================================
  // CLOSURE: HELPERS
  // ==========================================================================
  localparam int MEM_DATAPATH_FIFOS = 5;
  localparam int MEM_NULL_BITMAP = 7;
  localparam int MEM_VALUE_QUEUE = 8;
  localparam int MEM_FRONT_END_QUEUES = 9;
  localparam int UNIT_PAGE_DECODER = 2;
  localparam int UNIT_WRITE_ENGINE = 8;
  localparam int KIND_PARITY = 3;
  localparam int PHASE_FETCH = 0;
  localparam int PHASE_READ = 1;
  localparam int PHASE_WRITE = 2;
  localparam int PHASE_STATUS = 3;
  localparam logic [31:0] TABLE_STATE_BITS = 32'h188;  // TABLE_HELD, TABLE_INVALID, TABLE_RECOVERY

  // Poison expectations by descriptor, handed to the model's prediction in check_job
  int              expected_poison_memory[longint unsigned];
  int              expected_poison_unit[longint unsigned];
  longint unsigned expected_poison_where[longint unsigned];
  int              expected_poison_queue[longint unsigned];

  function automatic void closure_prepare(longint unsigned descriptor, int id);
    /*verilator no_inline_task*/
    if (expected_poison_queue.exists(descriptor)) begin
      rh_job_expect_queue_poison(id, expected_poison_queue[descriptor],
                                 expected_poison_where[descriptor]);
      expected_poison_queue.delete(descriptor);
      return;
    end
    if (!expected_poison_memory.exists(descriptor)) return;
    rh_job_expect_poison(id, expected_poison_memory[descriptor], expected_poison_unit[descriptor],
                         expected_poison_where[descriptor]);
    expected_poison_memory.delete(descriptor);
  endfunction

  function automatic void expect_poison(longint unsigned descriptor, int memory, int unit,
                                        longint unsigned where);
    /*verilator no_inline_task*/
    jobs[descriptor].forced_code = CODE_ECC_ERROR;
    jobs[descriptor].expect_code = CODE_ECC_ERROR;
    expected_poison_memory[descriptor] = memory;
    expected_poison_unit[descriptor] = unit;
    expected_poison_where[descriptor] = where;
  endfunction

  // A parity error in a tagged write engine or front end queue entry that names this job
  function automatic void expect_queue_poison(longint unsigned descriptor, int queue,
                                              longint unsigned where);
    /*verilator no_inline_task*/
    jobs[descriptor].forced_code = CODE_ECC_ERROR;
    jobs[descriptor].expect_code = CODE_ECC_ERROR;
    expected_poison_queue[descriptor] = queue;
    expected_poison_where[descriptor] = where;
  endfunction

  // Checks every completion the bench placed: model, FILTER and PARTITION rules, SORT order
  task automatic closure_complete(int unsigned count, longint unsigned limit = 1_000_000);
    /*verilator no_inline_task*/
    complete_jobs(count, limit);
    verify_op_jobs();
    sort_check_done();
  endtask

  // Jobs that completed before a reset get every check before their slots are posted again
  task automatic drain_verified();
    /*verilator no_inline_task*/
    drain_checked();
    verify_op_jobs();
    sort_check_done();
  endtask

  // Completions of revoked jobs and answered status writes, counted for JOBS_DONE only
  function automatic void skip_completions();
    /*verilator no_inline_task*/
    while (completion_cursor < u_monitor.completions.size()) begin
      if (u_monitor.completions[completion_cursor].resp == OKAY) begin
        ring_good[u_monitor.completions[completion_cursor].ring]++;
      end
      completion_cursor++;
    end
  endfunction

  // Waits for an accepted read (write = 0) or write burst that starts in [low, high).
  task automatic wait_burst(bit write, longint unsigned low, longint unsigned high,
                            longint unsigned limit, output bit seen);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    seen = 1'b0;
    while (!seen && cycle - start < limit) begin
      @(posedge clk);
      if (!write && m_axi_arvalid && m_axi_arready && m_axi_araddr >= low && m_axi_araddr < high)
      begin
        seen = 1'b1;
      end
      if (write && m_axi_awvalid && m_axi_awready && m_axi_awaddr >= low && m_axi_awaddr < high)
      begin
        seen = 1'b1;
      end
    end
  endtask

  // Waits until a recovering PROBE has sent count write bursts into its scratch region.
  task automatic wait_scratch_writes(longint unsigned descriptor, int unsigned count);
    /*verilator no_inline_task*/
    longint unsigned scratch = recovery_scratch_base[descriptor];
    longint unsigned top = scratch + recovery_scratch_bytes[descriptor];
    int unsigned seen = 0;
    longint unsigned start = cycle;
    while (seen < count && !status_done(descriptor) && cycle - start < 2_000_000) begin
      @(posedge clk);
      if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= scratch && m_axi_awaddr < top) seen++;
    end
    if (seen < count) error($sformatf("the recovering PROBE wrote %0d scratch bursts", seen));
    note($sformatf("%0d scratch bursts of the recovering PROBE at %h", seen, descriptor));
  endtask

  // Two BUILDs that mark the table, and a recovering PROBE side drawn from them
  task automatic marked_table(int unsigned ring, longint unsigned hash_seed, int unsigned rows,
                              output side_t probe);
    /*verilator no_inline_task*/
    side_t build = bucket_overflow_builds(ring, hash_seed, rows);
    logic [31:0] table_bits;
    doorbell(ring);
    complete_jobs(2, 1_000_000);
    table_bits = rh_model_global_status_table();
    axil_expect(REG_STATUS, table_bits, STATUS_TABLE_BITS);
    if (!table_bits[STATUS_TABLE_RECOVERY]) error("the table is not marked");
    probe = recovery_probe_side(build, rows / 4, 1'b0, 64'h76_0000);
  endtask

  // Short jobs of every unit on rings 1 to 3
  function automatic void other_ring_jobs();
    /*verilator no_inline_task*/
    void'(mix_sort(1, 1'b0, 300));
    void'(mix_filter(2, 1'b0));
    void'(mix_partition(3, 1'b0, 400));
    void'(mix_smj(1, 1'b0));
  endfunction

  task automatic other_ring_doorbells();
    /*verilator no_inline_task*/
    for (int r = 1; r < 4; r++) doorbell(r);
  endtask

  // ==========================================================================
  // CLOSURE: RESET, ABORT AND RING RESET IN MID-RECOVERY
  // ==========================================================================
  // A soft reset while a PROBE recovers and other rings wait: no status for any aborted job,
  // the table free and not invalid, every ring running again from BASE.
  task automatic test_recovery_soft_reset();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h50F7_0001;
    longint unsigned descriptor;
    side_t probe;
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 8);
    setup_ring(2, 8, 1'b1);
    setup_ring(3, 8);
    marked_table(0, hash_seed, 6000, probe);

    other_ring_jobs();
    descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, -1);
    other_ring_jobs();
    other_ring_doorbells();
    doorbell(0);
    wait_scratch_writes(descriptor, 20);
    axil_write(REG_CONTROL, 32'h101);
    drain_verified();
    revoke('1, 1'b1, 1'b1);
    forget_revoked();
    u_monitor.clear_causes();
    wait_soft_reset_end();
    skip_completions();
    if (status_done(descriptor)) error("the PROBE aborted by the soft reset wrote its status");
    axil_expect(REG_STATUS, 32'h0, TABLE_STATE_BITS);
    rh_model_soft_reset();
    foreach (ring_good[r]) ring_good[r] = 0;
    check_jobs_done();

    // Every ring starts again from BASE
    for (int r = 0; r < 4; r++) ring_index[r] = 0;
    chain_tail[2] = ring_base[2];
    begin
      int key = domain_keys(400, 300, 0);
      join_pair(0, with_rowids(side_default(key), 64'h100), side_default(probe_keys_from(key, 300, 64)),
                JOIN_ANTI, 64'h50F7_0002);
    end
    other_ring_jobs();
    other_ring_doorbells();
    closure_complete(pending_jobs());
    axil_expect(REG_STATUS, 32'h0, TABLE_STATE_BITS);
    check_jobs_done();
  endtask

  // ABORT of a recovering PROBE while other rings have jobs queued. The PROBE fails with
  // ABORTED and leaves the table invalid, the PROBE behind it fails with TABLE_ERROR and
  // releases it, and every other ring completes.
  task automatic test_recovery_abort_rings();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'hAB07_0001;
    longint unsigned descriptor;
    side_t probe;
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 8);
    setup_ring(2, 8, 1'b1);
    setup_ring(3, 8);
    marked_table(0, hash_seed, 6000, probe);

    descriptor = recovery_probe(0, probe, hash_seed, JOIN_SEMI, CODE_ABORTED);
    jobs[descriptor].forced_code = CODE_ABORTED;
    void'(recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_TABLE_ERROR, 1'b1));
    other_ring_jobs();
    doorbell(0);
    other_ring_doorbells();
    wait_scratch_writes(descriptor, 20);
    axil_write(ring_reg(0, RING_CONTROL), 32'h3);
    other_ring_jobs();
    other_ring_doorbells();
    closure_complete(pending_jobs(), 2_000_000);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
    axil_expect(REG_STATUS, 32'h0, TABLE_STATE_BITS);

    // A new table on another ring
    begin
      int key = domain_keys(300, 200, 0);
      join_pair(1, side_default(key), side_default(probe_keys_from(key, 300, 64)), JOIN_INNER,
                64'hAB07_0002);
      closure_complete(2);
    end
    check_jobs_done();
  endtask

  // Ring reset of a recovering PROBE while ring 1 waits with a BUILD with NEW. The reset
  // releases the table, so ring 1 takes it, and the other rings complete.
  task automatic test_recovery_reset_ring_rings();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h2E5E_0001;
    longint unsigned descriptor;
    side_t probe;
    int key = domain_keys(300, 200, 64'h3_0000);
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 8);
    setup_ring(2, 8, 1'b1);
    setup_ring(3, 8);
    marked_table(0, hash_seed, 6000, probe);

    descriptor = recovery_probe(0, probe, hash_seed, JOIN_ANTI, -1);
    doorbell(0);
    wait_scratch_writes(descriptor, 10);

    // Ring 1 waits for the table with a BUILD with NEW, and takes it once the reset frees it
    join_pair(1, side_default(key), side_default(probe_keys_from(key, 300, 64)), JOIN_SEMI,
              64'h2E5E_0002);
    void'(mix_sort(2, 1'b0, 300));
    void'(mix_filter(3, 1'b0));
    other_ring_doorbells();
    wait_scratch_writes(descriptor, 10);
    axil_write(ring_reg(0, RING_CONTROL), 32'h5);
    drain_verified();
    revoke(8'h01, 1'b1);
    forget_revoked();
    rh_model_ring_reset(0);
    wait_ring_reset_end(0);
    axil_expect(ring_reg(0, RING_STATUS), 32'h0, 32'h1 << RING_HOLDS_TABLE);
    axil_expect(ring_reg(0, RING_CONTROL), 32'h0, 32'h1);
    closure_complete(pending_jobs());
    if (status_done(descriptor)) error("the PROBE taken back by the ring reset wrote its status");
    axil_expect(REG_STATUS, 32'h0, TABLE_STATE_BITS);

    // Ring 0 runs again from BASE
    ring_index[0] = 0;
    join_pair(0, side_default(key), side_default(probe_keys_from(key, 200, 64)), JOIN_INNER,
              64'h2E5E_0003, 1'b0);
    axil_write(ring_reg(0, RING_CONTROL), 32'h1);
    doorbell(0);
    other_ring_jobs();
    other_ring_doorbells();
    closure_complete(pending_jobs());
    check_jobs_done();
  endtask

  // ==========================================================================
  // CLOSURE: UNCORRECTABLE BUCKET WORD IN A SUB-PARTITION BUILD
  // ==========================================================================
  // Every probe row and most build rows share one depth-1 field, so one sub-partition is
  // built and probed. The flip is armed on the buckets once the engine reads back scratch
  // lines that the split wrote, which is the sub-partition build, after the table clear.
  longint unsigned split_lines[longint unsigned];
  bit              split_watch = 1'b0;
  bit              split_seen = 1'b0;

  task automatic watch_split(longint unsigned scratch, longint unsigned top);
    /*verilator no_inline_task*/
    bit scratch_read = 1'b0;
    split_lines.delete();
    split_seen = 1'b0;
    while (split_watch && !split_seen) begin
      @(posedge clk);
      if (m_axi_awvalid && m_axi_awready && scratch_read && m_axi_awaddr >= scratch &&
          m_axi_awaddr < top) begin
        for (int beat = 0; beat <= int'(m_axi_awlen); beat++) begin
          split_lines[longint'(m_axi_awaddr) + 64 * beat] = cycle;
        end
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_araddr >= scratch && m_axi_araddr < top) begin
        scratch_read = 1'b1;
        for (int beat = 0; beat <= int'(m_axi_arlen); beat++) begin
          if (split_lines.exists(longint'(m_axi_araddr) + 64 * beat)) split_seen = 1'b1;
        end
      end
    end
  endtask

  task automatic test_recovery_table_ecc();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'hECC0_0001;
    longint unsigned field = split_field(hash_seed, 64'h4000_0000, 0, 1'b0, 1);
    int distinct = rh_keys_new();
    int build_keys = rh_keys_new();
    int targeted = rh_keys_new();
    bit candidate_word[int];
    side_t build;
    side_t probe;
    longint unsigned descriptor;
    longint unsigned start;
    logic [31:0] logged;
    logic [31:0] status;
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 8);
    setup_ring(2, 8);
    setup_ring(3, 8);
    ras_clear();

    // Keys of one depth-1 field, eight rows each, and the bucket words they can take
    for (longint unsigned key = 64'h4000_0000; rh_keys_count(distinct) < 1500; key++) begin
      if (split_field(hash_seed, key, 0, 1'b0, 1) == field) begin
        longint unsigned hash = rh_hash(hash_seed, key, 0, 0);
        rh_keys_push(distinct, key, 0);
        candidate_word[(rh_hash_bank(hash) << 10) | rh_hash_left(hash)] = 1'b1;
        candidate_word[(rh_hash_bank(hash) << 10) | 512 | rh_hash_right(hash)] = 1'b1;
      end
    end
    for (int copy = 0; copy < 8; copy++) rh_keys_append(build_keys, distinct);
    rh_keys_shuffle(build_keys, 64'(seed) + 5);
    build = with_rowids(side_default(build_keys), 64'h1_0000);
    void'(recovery_build(0, build, hash_seed, 1'b1));

    // Seventeen keys of one bucket pair overflow the second BUILD
    if (rh_keys_gen_targeted(targeted, 17, hash_seed, 64, 0, 5, 33, 200, 64'(seed)) != 17) begin
      error("no 17 keys found for one bucket pair");
    end
    rh_keys_append(targeted, targeted);
    void'(recovery_build(0, with_rowids(side_default(targeted), 64'h9_0000), hash_seed, 1'b0));
    doorbell(0);
    complete_jobs(2, 1_000_000);
    axil_expect(REG_STATUS, rh_model_global_status_table(), STATUS_TABLE_BITS);

    // The recovering PROBE, with other rings' jobs beside it
    probe = with_rowids(side_default(distinct), 64'h7_0000);
    descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_ECC_ERROR);
    void'(recovery_probe(0, probe, hash_seed, JOIN_SEMI, CODE_TABLE_ERROR, 1'b1));
    other_ring_jobs();
    split_watch = 1'b1;
    fork
      watch_split(recovery_scratch_base[descriptor],
                  recovery_scratch_base[descriptor] + recovery_scratch_bytes[descriptor]);
    join_none
    doorbell(0);
    other_ring_doorbells();
    start = cycle;
    while (!split_seen && !status_done(descriptor) && cycle - start < 3_000_000) @(posedge clk);
    split_watch = 1'b0;
    if (!split_seen) begin
      error("no read of a line written by the split was seen");
      return;
    end
    axil_write(REG_INJECT, {24'd0, 4'(MEM_BUCKETS), 4'b0010});
    note($sformatf("flip armed on the buckets in the sub-partition build at cycle %0d", cycle));
    wait_status_done(descriptor, 3_000_000);
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_BUCKETS), 4'd0});

    // The log names a bucket word that a key of the sub-partition can take
    axil_read(REG_RAS_STATUS, status);
    if (!status[0] || status[3:2] != KIND_UNCORRECTABLE || status[11:8] != MEM_BUCKETS ||
        status[7:4] != UNIT_HASH_TABLE) begin
      error($sformatf("RAS_STATUS %h after the bucket flip", status));
    end
    axil_read(REG_RAS_UNCORRECTED, status);
    if (status == 0) error("RAS_UNCORRECTED did not count the bucket flip");
    axil_read(REG_RAS_LOG_ADDRESS, logged);
    expect_poison(descriptor, MEM_BUCKETS, UNIT_HASH_TABLE, 64'(logged));
    if (!candidate_word.exists(int'(logged))) begin
      error($sformatf("RAS_LOG_ADDRESS %h is no bucket word of the sub-partition's keys", logged));
    end
    status = rh_desc_status_word(descriptor);
    if (status[7:0] != CODE_ECC_ERROR || status[19:16] != UNIT_HASH_TABLE) begin
      error($sformatf("the recovering PROBE ended with status %h", status));
    end
    if (rh_mem_read_u64(descriptor + 24) != ((64'(MEM_BUCKETS) << 24) | 64'(logged))) begin
      error($sformatf("ERROR_ADDRESS %h, expected MEMORY 1 above log address %h",
                      rh_mem_read_u64(descriptor + 24), logged));
    end
    closure_complete(pending_jobs());
    axil_expect(REG_STATUS, 32'h0, TABLE_STATE_BITS);

    // A new table works
    begin
      int key = domain_keys(300, 200, 0);
      join_pair(2, side_default(key), side_default(probe_keys_from(key, 300, 64)), JOIN_INNER,
                64'hECC0_0002);
      closure_complete(2);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // CLOSURE: ERROR_ADDRESS OF POISONED INPUT
  // ==========================================================================
  // Line and cycle of every read beat since the watch started
  longint unsigned watched_reads[8][$];
  int unsigned     watched_beat[8];
  longint unsigned beat_line[$];
  longint unsigned beat_cycle[$];
  bit              reads_watch = 1'b0;

  task automatic watch_reads();
    /*verilator no_inline_task*/
    foreach (watched_reads[i]) watched_reads[i].delete();
    foreach (watched_beat[i]) watched_beat[i] = 0;
    beat_line.delete();
    beat_cycle.delete();
    while (reads_watch) begin
      @(posedge clk);
      if (m_axi_arvalid && m_axi_arready) watched_reads[m_axi_arid].push_back(m_axi_araddr);
      if (m_axi_rvalid && m_axi_rready && watched_reads[m_axi_rid].size() != 0) begin
        beat_line.push_back(watched_reads[m_axi_rid][0] + 64 * watched_beat[m_axi_rid]);
        beat_cycle.push_back(cycle);
        watched_beat[m_axi_rid]++;
        if (m_axi_rlast) begin
          void'(watched_reads[m_axi_rid].pop_front());
          watched_beat[m_axi_rid] = 0;
        end
      end
    end
  endtask

  // A BUILD whose first data line in the reassembly buffer takes a double flip. Ring 0 has
  // one descriptor and the other rings are idle, so after the first data read is issued the
  // next beat into the buffer is a data beat.
  task automatic reassembly_case(side_t side, longint unsigned hash_seed);
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    longint unsigned column;
    longint unsigned line = 0;
    longint unsigned armed_at;
    longint unsigned start;
    longint unsigned param;
    int unit = UNIT_PAGE_DECODER;
    bit seen;
    ras_clear();
    descriptor = post_build(0, side, hash_seed, 1'b1, 1'b0, CODE_ECC_ERROR);
    column = rh_param_word(jobs[descriptor].param, 4);
    reads_watch = 1'b1;
    fork
      watch_reads();
    join_none
    doorbell(0);
    wait_burst(1'b0, column, column + rh_param_word(jobs[descriptor].param, 5), 100_000, seen);
    if (!seen) begin
      error("the BUILD never read its input");
      reads_watch = 1'b0;
      return;
    end
    armed_at = cycle;
    axil_write(REG_INJECT, {24'd0, 4'(MEM_REASSEMBLY), 4'b0010});

    // The first beat after arming takes the flip: an input line, or a late parameter line
    start = cycle;
    while (cycle - start < 10_000) begin
      @(posedge clk);
      if (beat_cycle.size() != 0 && beat_cycle[$] >= armed_at) break;
    end
    foreach (beat_cycle[i]) begin
      if (beat_cycle[i] >= armed_at) begin
        line = beat_line[i];
        break;
      end
    end
    reads_watch = 1'b0;
    param = jobs[descriptor].param;
    if (line >= param && line < param + 512) unit = UNIT_FRONT_END;
    else if (line < column || line >= column + rh_param_word(param, 5)) begin
      error($sformatf("the flip lands on line %h outside the BUILD input at %h", line, column));
    end
    note($sformatf("the flip lands on line %h, unit %0d fails the job", line, unit));
    expect_poison(descriptor, MEM_REASSEMBLY, unit, line);
    complete_jobs(1);
    rh_model_table_invalidate();
    expect_ras_log(KIND_UNCORRECTABLE, MEM_REASSEMBLY, UNIT_READ_ENGINE, 1'b0, -1);
    axil_expect(REG_RAS_UNCORRECTED, 1);
  endtask

  // A flip armed on a page decoder memory before the BUILD lands on its first page
  task automatic page_memory_case(side_t side, longint unsigned hash_seed, int memory, int kind);
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    ras_clear();
    axil_write(REG_INJECT, {24'd0, 4'(memory), 4'(kind == KIND_PARITY ? 2'b01 : 2'b10)});
    axil_expect(REG_INJECT, {24'd0, 4'(memory), 4'(kind == KIND_PARITY ? 2'b01 : 2'b10)});
    descriptor = post_build(0, side, hash_seed, 1'b1, 1'b0, CODE_ECC_ERROR);
    expect_poison(descriptor, memory, UNIT_PAGE_DECODER, rh_param_word(jobs[descriptor].param, 4));
    doorbell(0);
    complete_jobs(1);
    rh_model_table_invalidate();
    axil_expect(REG_INJECT, {24'd0, 4'(memory), 4'd0});
    expect_ras_log(kind, memory, UNIT_PAGE_DECODER, 1'b0, -1);
    axil_expect(REG_RAS_UNCORRECTED, 1);
  endtask

  task automatic test_ecc_error_address();
    /*verilator no_inline_task*/
    side_t side;
    engine_enable();
    setup_ring(0, 1);
    wait_cycles(2 * u_mem.read_latency);

    // Page line and record line in the reassembly buffer
    side = side_default(domain_keys(3000, 2000, 64'h10));
    side.rows_per_page = 700;
    reassembly_case(side, 64'hADD0_0001);
    side = with_rowids(side_default(domain_keys(3000, 2000, 64'h20)), 64'h500);
    side.records = 1'b1;
    reassembly_case(side, 64'hADD0_0002);

    // Null bitmap buffer and value queue: the error names the first page
    side = side_default(domain_keys(3000, 2000, 64'h30));
    rh_keys_set_nulls(side.key0, 100, 64'(seed));
    side.nulls = 1'b1;
    side.rows_per_page = 900;
    page_memory_case(side, 64'hADD0_0003, MEM_NULL_BITMAP, KIND_UNCORRECTABLE);
    side = side_default(domain_keys(3000, 2000, 64'h40));
    side.rows_per_page = 800;
    page_memory_case(side, 64'hADD0_0004, MEM_VALUE_QUEUE, KIND_PARITY);

    // The ring goes on
    begin
      int key = domain_keys(300, 200, 0);
      void'(post_build(0, side_default(key), 64'hADD0_0005, 1'b1, 1'b0, CODE_SUCCESS));
      table_add(side_default(key), 1'b1);
      doorbell(0);
      complete_jobs(1);
      void'(post_probe(0, side_default(probe_keys_from(key, 300, 64)), 64'hADD0_0005, JOIN_INNER,
                       1'b1, 1'b0, CODE_SUCCESS));
      doorbell(0);
      complete_jobs(1);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // CLOSURE: PARITY IN THE WRITE ENGINE STATUS QUEUE AND THE FRONT END QUEUES
  // ==========================================================================
  task automatic wait_status_done(longint unsigned descriptor, longint unsigned limit);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (!status_done(descriptor) && cycle - start < limit) @(posedge clk);
    if (!status_done(descriptor)) error($sformatf("no status written at %h", descriptor));
  endtask

  // Ring flags, the written-back ERROR flag checked alone
  task automatic expect_ring_error_flag(int unsigned ring, bit expected);
    /*verilator no_inline_task*/
    logic [31:0] flags;
    axil_read(ring_reg(ring, RING_IRQ_STATUS), flags);
    if (flags[IRQ_ERROR] != expected) begin
      error($sformatf("ring %0d ERROR flag %0d, expected %0d", ring, flags[IRQ_ERROR], expected));
    end
  endtask

  // A parity flip on the write engine status entry of a ring 0 job that fails with DESC_ERROR,
  // with a ring 1 SORT behind it. Two rings' status entries may reach the queue in either
  // order, so the flip is armed with no other job in the engine and the SORT is posted only
  // once the ring 0 status line is presented. Both write channels stay held, so the damaged
  // line waits in the engine while the SORT runs. Only the ring 0 job fails, with the status
  // that the tag alone gives, and the SORT completes as the model predicts.
  task automatic test_parity_write_status();
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    longint unsigned held;
    longint unsigned start;
    int unsigned aw_percent = u_mem.awready_percent;
    int unsigned w_percent = u_mem.wready_percent;
    bit presented = 1'b0;
    bit seen;
    engine_enable();
    for (int r = 0; r < 4; r++) setup_ring(r, 8);
    ras_clear();
    other_ring_jobs();
    other_ring_doorbells();
    closure_complete(pending_jobs());
    wait_cycles(500);

    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h3);
    axil_write(ring_reg(1, RING_IRQ_STATUS), 32'h3);

    // Flip armed with nothing in the engine, then the ring 0 job alone
    u_mem.awready_percent = 0;
    u_mem.wready_percent = 0;
    axil_write(REG_INJECT, {24'd0, 4'(MEM_DATAPATH_FIFOS), 4'b0001});
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_DATAPATH_FIFOS), 4'b0001});
    descriptor = post_job(0, 0, JOIN_INNER, new_param(1), 0, 0, 1'b0, 1'b0, 1'b0,
                          CODE_DESC_ERROR);
    expect_queue_poison(descriptor, RH_QUEUE_WRITE_STATUS, 0);
    doorbell(0);
    start = cycle;
    while (!presented && cycle - start < 20_000) begin
      @(posedge clk);
      presented = m_axi_awvalid && m_axi_awaddr == descriptor[47:0];
    end
    if (!presented) error($sformatf("the status line of the ring 0 job at %h was never presented",
                                    descriptor));
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_DATAPATH_FIFOS), 4'd0});

    // Ring 1 SORT behind the held status line
    held = mix_sort(1, 1'b0, 300);
    doorbell(1);
    wait_burst(1'b0, rh_param_word(jobs[held].param, 4),
               rh_param_word(jobs[held].param, 4) + rh_param_word(jobs[held].param, 5), 6000,
               seen);
    if (!seen) note("the ring 1 SORT read no input while the status line was held");
    wait_cycles(2000);
    if (status_done(held)) error("the ring 1 SORT completed while its writes were held");
    u_mem.awready_percent = aw_percent;
    u_mem.wready_percent = w_percent;
    closure_complete(pending_jobs());
    expect_ras_log(KIND_PARITY, MEM_DATAPATH_FIFOS, UNIT_WRITE_ENGINE, 1'b0, -1);
    axil_expect(REG_RAS_UNCORRECTED, 1);
    expect_ring_error_flag(0, 1'b1);
    expect_ring_error_flag(1, (rh_desc_status_word(held) & 32'hFF) != CODE_SUCCESS);

    // The ring and the others go on
    void'(post_job(0, OP_SORT, JOIN_INNER, new_param(2), 0, 0, 1'b0, 1'b0, 1'b0, CODE_OVERFLOW));
    doorbell(0);
    other_ring_jobs();
    other_ring_doorbells();
    closure_complete(pending_jobs());
    check_jobs_done();
  endtask

  // A parity flip on the front end status entry of a ring 0 SORT, armed once its descriptor
  // and parameter block are read and while no other ring has a job, so that the entry is the
  // next write to MEMORY 9. The SORT fails with the status that the tag alone gives, and
  // every ring then runs its jobs against the model.
  task automatic test_parity_front_end();
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    bit seen;
    engine_enable();
    for (int r = 0; r < 4; r++) setup_ring(r, 8);
    ras_clear();
    other_ring_jobs();
    other_ring_doorbells();
    closure_complete(pending_jobs());
    wait_cycles(500);

    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h3);
    descriptor = mix_sort(0, 1'b0, 6000);
    doorbell(0);
    wait_burst(1'b0, jobs[descriptor].param, jobs[descriptor].param + 512, 50_000, seen);
    if (!seen) error($sformatf("no parameter block read of the SORT at %h", descriptor));
    wait_cycles(4 * u_mem.read_latency + 200);
    if (status_done(descriptor)) error("the SORT completed before the flip was armed");
    axil_write(REG_INJECT, {24'd0, 4'(MEM_FRONT_END_QUEUES), 4'b0001});
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_FRONT_END_QUEUES), 4'b0001});
    expect_queue_poison(descriptor, RH_QUEUE_FRONT_STATUS, 0);
    closure_complete(pending_jobs());
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_FRONT_END_QUEUES), 4'd0});
    expect_ras_log(KIND_PARITY, MEM_FRONT_END_QUEUES, UNIT_FRONT_END, 1'b0, 1);
    axil_expect(REG_RAS_UNCORRECTED, 1);
    expect_ring_error_flag(0, 1'b1);

    // Every ring runs its jobs against the model
    void'(mix_sort(0, 1'b0, 300));
    doorbell(0);
    other_ring_jobs();
    other_ring_doorbells();
    closure_complete(pending_jobs());
    check_jobs_done();
  endtask

  // ==========================================================================
  // CLOSURE: JOB KINDS, FAN-OUTS AND MERGE PASSES
  // ==========================================================================
  function automatic side_t kind_side(int rows, bit records, bit nulls, longint unsigned offset);
    /*verilator no_inline_task*/
    side_t side = with_rowids(side_default(domain_keys(rows, rows / 2 + 1, offset)), offset);
    if (nulls) rh_keys_set_nulls(side.key0, 80, offset + 1);
    side.records = records;
    side.record_nulls = records && nulls;
    side.nulls = !records && nulls;
    side.rows_per_page = 70 + rows / 3;
    return side;
  endfunction

  function automatic side_t sort_kind_side(int rows, bit records, bit nulls);
    /*verilator no_inline_task*/
    int key = sort_keys(rows, 64, 0, nulls ? 80 : 0);
    return records ? sort_record_side(key, 64, 1'b0, nulls) : sort_page_side(key, 64, 1'b0, nulls);
  endfunction

  // Every operation from pages and from records, with and without nulls, every fan-out, and
  // SORTs of one and two merge passes
  task automatic test_job_kinds();
    /*verilator no_inline_task*/
    engine_enable();
    setup_ring(0, 32);
    setup_ring(1, 16);
    setup_ring(2, 16);
    setup_ring(3, 16, 1'b1);
    for (int kind = 0; kind < 4; kind++) begin
      bit records = kind[1];
      bit nulls = kind[0];
      op_job_t job = op_job_default(kind_side(300, records, nulls, 64'h1000 * (kind + 1)));
      job.opcode = OP_FILTER;
      job.output_nulls = nulls;
      void'(post_op(1, job, '{0, 0, 0}, CODE_SUCCESS));
      void'(post_partition(1, kind_side(400, records, nulls, 64'h2000 * (kind + 1)), 4 + kind,
                           kind, 64'h7A00 + 64'(kind), nulls, CODE_SUCCESS));
      void'(post_sort(2, sort_kind_side(200 + 100 * kind, records, nulls), nulls));
      for (int join_kind = 0; join_kind < 3; join_kind++) begin
        void'(post_smj(3, sort_kind_side(150, records, nulls),
                       sort_kind_side(120, (kind + join_kind) % 2 == 1, join_kind == 1),
                       join_kind));
      end
    end
    void'(post_partition(1, kind_side(500, 1'b0, 1'b0, 64'h9000), 8, 2, 64'h7A10, 1'b0,
                         CODE_SUCCESS));
    void'(post_sort(2, sort_kind_side(5000, 1'b1, 1'b0), 1'b0));
    void'(post_sort(2, sort_kind_side(3000, 1'b0, 1'b1), 1'b1));
    for (int r = 1; r < 4; r++) doorbell(r);

    // BUILD kinds, each probed three ways from the other kinds
    for (int kind = 0; kind < 4; kind++) begin
      side_t build = kind_side(400, kind[1], kind[0], 64'h3000 * (kind + 1));
      void'(post_build(0, build, 64'h4B00 + 64'(kind), 1'b1, 1'b0, CODE_SUCCESS));
      table_add(build, 1'b1);
      for (int join_kind = 0; join_kind < 3; join_kind++) begin
        int probe_kind = (kind + join_kind) % 4;
        side_t probe = kind_side(300, probe_kind[1], probe_kind[0], 64'h3000 * (kind + 1));
        void'(post_probe(0, probe, 64'h4B00 + 64'(kind), join_kind, join_kind == 2, 1'b0,
                         CODE_SUCCESS));
      end
    end
    doorbell(0);
    closure_complete(pending_jobs(), 3_000_000);
    check_jobs_done();
  endtask

  // ==========================================================================
  // CLOSURE: SLVERR AND DECERR ON EVERY CHANNEL
  // ==========================================================================
  task automatic test_bus_error_channels();
    /*verilator no_inline_task*/
    logic [1:0] responses[2] = '{SLVERR, DECERR};
    longint unsigned descriptor;
    longint unsigned bad[4];
    logic [31:0] status;
    engine_enable();
    for (int r = 0; r < NUM_RINGS; r++) setup_ring(r, 8);

    // Data read, data write and parameter read on ring 0, one job each
    foreach (responses[i]) begin
      longint unsigned column;
      descriptor = mix_sort(0, 1'b0, 400);
      jobs[descriptor].expect_code = CODE_BUS_ERROR;
      column = rh_param_word(jobs[descriptor].param, 4);
      rh_mem_set_response(column + 64 * 3, 0, responses[i]);
      descriptor = mix_sort(0, 1'b0, 400);
      jobs[descriptor].expect_code = CODE_BUS_ERROR;
      rh_mem_set_response(sort_jobs[descriptor].output_address + 64, 1, responses[i]);
      descriptor = mix_sort(0, 1'b0, 100);
      jobs[descriptor].expect_code = CODE_BUS_ERROR;
      rh_mem_set_response(jobs[descriptor].param + 64 * 4, 0, responses[i]);
    end
    void'(mix_sort(0, 1'b0, 200));
    doorbell(0);

    // Descriptor reads on rings 4 and 5, status writes on rings 6 and 7
    for (int r = 4; r < 8; r++) begin
      descriptor = post_job(r, OP_SORT, JOIN_INNER, new_param(r), 0, 0, 1'b0, 1'b0, 1'b0,
                            CODE_OVERFLOW);
      if (r >= 6) begin
        bad[r - 4] = descriptor;
        rh_mem_set_response(descriptor, 1, responses[r - 6]);
      end else begin
        bad[r - 4] = ring_base[r] + 64;
      end
      doorbell(r);
    end
    wait_cycles(3000);
    for (int r = 4; r < 6; r++) begin
      rh_mem_set_response(bad[r - 4], 0, responses[r - 4]);
      descriptor = post_job(r, OP_SORT, JOIN_INNER, new_param(r + 8), 0, 0);
      doorbell(r);
    end
    closure_complete(9);
    wait_cycles(3000);
    for (int r = 4; r < 8; r++) begin
      axil_read(ring_reg(r, RING_STATUS), status);
      if (!status[RING_STOPPED]) error($sformatf("ring %0d STATUS %h after its bus error", r, status));
      axil_expect(ring_reg(r, RING_ERROR_ADDR_LO), bad[r - 4][31:0]);
      axil_expect(ring_reg(r, RING_IRQ_STATUS), 32'h2, 32'h2);
      rh_model_ring_stopped(r);
    end
    skip_completions();
    revoke(8'hF0, 1'b1);
    forget_revoked();
    rh_mem_clear_responses();
    check_jobs_done();
  endtask

  // ==========================================================================
  // CLOSURE: EACH RESET IN EACH PHASE OF A JOB
  // ==========================================================================
  // A SORT of 3000 records on ring 1, reset when its descriptor read, first input read, first
  // write or status write is accepted on the bus. A join on ring 2 then runs against the model.
  bit burst_watch_seen = 1'b0;

  task automatic burst_watch(bit write, longint unsigned low, longint unsigned high);
    /*verilator no_inline_task*/
    bit seen;
    wait_burst(write, low, high, 1_000_000, seen);
    burst_watch_seen = seen;
  endtask

  task automatic reset_in_phase(int kind, int phase);
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    longint unsigned low;
    longint unsigned high;
    longint unsigned start;
    bit write = 1'b0;
    axil_write(ring_reg(1, RING_CONTROL), 32'h0);
    axil_write(ring_reg(2, RING_CONTROL), 32'h0);
    setup_ring(1, 4, 1'b0, 1, 1'b0);
    descriptor = post_sort(1, sort_kind_side(3000, 1'b1, 1'b0), 1'b0, -1);
    case (phase)
      PHASE_FETCH: begin
        low = descriptor;
        high = descriptor + 64;
      end
      PHASE_READ: begin
        low = rh_param_word(jobs[descriptor].param, 4);
        high = low + rh_param_word(jobs[descriptor].param, 5);
      end
      PHASE_WRITE: begin
        low = sort_jobs[descriptor].scratch_address;
        high = low + sort_jobs[descriptor].scratch_bytes;
        write = 1'b1;
      end
      default: begin
        low = descriptor;
        high = descriptor + 64;
        write = 1'b1;
      end
    endcase
    burst_watch_seen = 1'b0;
    fork
      burst_watch(write, low, high);
    join_none
    axil_write(ring_reg(1, RING_CONTROL), 32'h1);
    doorbell(1);
    start = cycle;
    while (!burst_watch_seen && cycle - start < 1_000_000) @(posedge clk);
    if (!burst_watch_seen) error($sformatf("phase %0d of the SORT never seen", phase));
    case (kind)
      0: begin
        drain_verified();
        revoke('1, 1'b1);
        forget_revoked();
        apply_reset();
        completion_cursor = u_monitor.completions.size();
        rh_model_reset();
      end
      1: begin
        axil_write(REG_CONTROL, 32'h101);
        drain_verified();
        revoke('1, 1'b1, 1'b1);
        forget_revoked();
        u_monitor.clear_causes();
        wait_soft_reset_end();
        skip_completions();
        rh_model_soft_reset();
        foreach (ring_good[r]) ring_good[r] = 0;
      end
      default: begin
        axil_write(ring_reg(1, RING_CONTROL), 32'h5);
        drain_verified();
        revoke(8'h02, 1'b1);
        forget_revoked();
        wait_ring_reset_end(1);
        skip_completions();
        rh_model_ring_reset(1);
      end
    endcase
    note($sformatf("reset kind %0d taken in phase %0d", kind, phase));

    // The engine runs a join afterwards
    begin
      int key = domain_keys(200, 150, 64'(kind * 4 + phase) << 20);
      if (kind == 0) engine_enable();
      axil_write(ring_reg(2, RING_CONTROL), 32'h0);
      setup_ring(2, 4);
      join_pair(2, side_default(key), side_default(probe_keys_from(key, 200, 64)), JOIN_INNER,
                64'hF0 + 64'(kind * 4 + phase));
      closure_complete(2);
    end
    check_jobs_done();
  endtask

  task automatic test_reset_phases();
    /*verilator no_inline_task*/
    engine_enable();
    for (int kind = 0; kind < 3; kind++) begin
      for (int phase = 0; phase < 4; phase++) reset_in_phase(kind, phase);
    end
  endtask

  // ==========================================================================
  // CLOSURE: DISPATCH
  // ==========================================================================
  task automatic run_closure_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 7;
    found = 1'b1;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    case (name)
      "recovery_soft_reset":      fork test_recovery_soft_reset(); join
      "recovery_abort_rings":     fork test_recovery_abort_rings(); join
      "recovery_reset_ring_rings": fork test_recovery_reset_ring_rings(); join
      "recovery_table_ecc":       fork test_recovery_table_ecc(); join
      "ecc_error_address":        fork test_ecc_error_address(); join
      "parity_write_status":      fork test_parity_write_status(); join
      "parity_front_end":         fork test_parity_front_end(); join
      "job_kinds":                fork test_job_kinds(); join
      "bus_error_channels":       fork test_bus_error_channels(); join
      "reset_phases":             fork test_reset_phases(); join
      default: found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // CLOSURE: RECOVERY WITH SIGNED NARROW KEYS
  // ==========================================================================
  // Raw two's complement words of values from -domain to domain - 1
  function automatic int signed_keys(int count, int unsigned domain);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    for (int i = 0; i < count; i++) begin
      longint signed value = longint'(next_random() % (2 * domain)) - longint'(domain);
      rh_keys_push(set, 64'(value), 0);
    end
    return set;
  endfunction

  // A positive key of the negative key's bank, on another sub-partition at depth 1
  function automatic longint unsigned signed_partner(longint unsigned hash_seed,
                                                     longint unsigned negative);
    /*verilator no_inline_task*/
    longint unsigned normal = rh_normalize(negative, 16, 1'b1);
    int bank = rh_hash_bank(rh_hash(hash_seed, normal, 0, 0));
    for (longint unsigned candidate = 1; candidate < 64'h8000; candidate++) begin
      longint unsigned other = rh_normalize(candidate, 16, 1'b1);
      if (rh_hash_bank(rh_hash(hash_seed, other, 0, 0)) == bank &&
          split_field(hash_seed, other, 0, 1'b0, 1) != split_field(hash_seed, normal, 0, 1'b0, 1))
      begin
        return candidate;
      end
    end
    error("no positive key shares the bank of the negative one");
    return 1;
  endfunction

  // Bytes of the join had the probe side been read as unsigned
  function automatic longint unsigned unsigned_probe_bytes(side_t probe);
    /*verilator no_inline_task*/
    side_t as_unsigned = probe;
    as_unsigned.signed0 = 1'b0;
    return probe_bytes(as_unsigned, JOIN_INNER);
  endfunction

  // Recovering inner PROBE with KEY0_SIGNED set also on a record stream, whose keys are
  // already normalized.
  function automatic longint unsigned signed_recovery_probe(int unsigned ring, side_t side,
                                                            longint unsigned hash_seed,
                                                            bit release_table);
    /*verilator no_inline_task*/
    longint unsigned param = new_param(hash_seed);
    longint unsigned bytes = probe_bytes(side, JOIN_INNER);
    longint unsigned output_address = allocate(bytes == 0 ? 64 : bytes);
    longint unsigned scratch_bytes = recovery_need(side);
    longint unsigned scratch = allocate(scratch_bytes);
    longint unsigned descriptor;
    rh_param_set_config(param, place_side_a(param, side) | CFG_KEY0_SIGNED);
    rh_param_set_output(param, 3, scratch, scratch_bytes);
    rh_mem_fill(output_address, (bytes + 63) & ~64'h3F, 8'hA5);
    descriptor = post_job(ring, OP_PROBE, JOIN_INNER, param, output_address, bytes, 1'b0, 1'b0,
                          release_table, CODE_SUCCESS);
    u_monitor.add_region(descriptor, scratch, scratch_bytes);
    recovery_scratch_base[descriptor] = scratch;
    recovery_scratch_bytes[descriptor] = scratch_bytes;
    return descriptor;
  endfunction

  task automatic expect_signed_recovery(longint unsigned descriptor);
    /*verilator no_inline_task*/
    int unsigned status_word = rh_desc_status_word(descriptor);
    if (status_word[7:0] == CODE_SUCCESS && status_word[15:8] != FLAG_RECOVERED) begin
      error($sformatf("signed recovering PROBE flags %h, expected %h", status_word[15:8],
                      FLAG_RECOVERED));
    end
    expect_depth(1, 1'b0);
    axil_expect(REG_STATUS, rh_model_global_status_table(), STATUS_TABLE_BITS);
  endtask

  // Two signed BUILDs (16-bit pages with nulls, then 32-bit pages) mark the table through the
  // duplicates of a negative and a positive key of one bank. The PROBE side holds 16-bit signed
  // keys around zero, so most of its matches exist only after sign extension. It is probed
  // from pages, then from records while rings 1 to 3 keep the sequencer busy.
  task automatic test_recovery_signed_keys();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h5161_0001;
    longint unsigned negative = 64'hFFFF_FFFF_FFFF_FFFE;
    longint unsigned positive = signed_partner(hash_seed, negative);
    int first = signed_keys(800, 300);
    int second = signed_keys(400, 70_000);
    int both = rh_keys_new();
    side_t build;
    side_t probe;
    longint unsigned descriptor;
    logic [31:0] table_bits;
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 8);
    setup_ring(2, 8, 1'b1);
    setup_ring(3, 8);

    // Build keys
    push_copies(first, negative, 600);
    push_copies(first, positive, 500);
    push_copies(first, 64'hFFFF_FFFF_FFFF_8000, 20);
    push_copies(first, 64'h7FFF, 20);
    rh_keys_shuffle(first, 64'(seed) + 11);
    rh_keys_set_nulls(first, 40, 64'(seed) + 12);
    rh_keys_mask(first, 16);
    push_copies(second, negative, 600);
    push_copies(second, positive, 600);
    for (int i = 0; i < 40; i++) rh_keys_push(second, 64'h1_0000 - 64'(i % 8), 0);
    for (int i = 0; i < 40; i++) rh_keys_push(second, 64'(i % 8) - 64'd4, 0);
    rh_keys_shuffle(second, 64'(seed) + 13);
    rh_keys_mask(second, 32);

    // Builds
    build = with_rowids(side_default(first, 16), 64'h31_0000);
    build.signed0 = 1'b1;
    build.nulls = 1'b1;
    build.rows_per_page = 173;
    void'(recovery_build(0, build, hash_seed, 1'b1));
    build = with_rowids(side_default(second, 32), 64'h32_0000);
    build.signed0 = 1'b1;
    build.rows_per_page = 229;
    void'(recovery_build(0, build, hash_seed, 1'b0));
    doorbell(0);
    complete_jobs(2, 1_000_000);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on the second signed BUILD");
    table_bits = rh_model_global_status_table();
    axil_expect(REG_STATUS, table_bits, STATUS_TABLE_BITS);
    if (!table_bits[STATUS_TABLE_RECOVERY]) error("the signed BUILDs left the table unmarked");
    rh_keys_append(both, first);
    rh_keys_append(both, second);

    // Probe keys
    probe = side_default(probe_keys_from(both, 360, 16), 16);
    for (int i = 0; i < 6; i++) rh_keys_push(probe.key0, negative, 0);
    for (int i = 0; i < 4; i++) rh_keys_push(probe.key0, positive, 0);
    for (int i = 0; i < 8; i++) rh_keys_push(probe.key0, 64'(i) - 64'd4, 0);
    rh_keys_push(probe.key0, 64'hFFFF, 0);
    rh_keys_push(probe.key0, 64'h8000, 0);
    rh_keys_push(probe.key0, 64'h7FFF, 0);
    rh_keys_shuffle(probe.key0, 64'(seed) + 14);
    rh_keys_set_nulls(probe.key0, 50, 64'(seed) + 15);
    rh_keys_mask(probe.key0, 16);
    probe.signed0 = 1'b1;

    // Pages
    probe = with_rowids(probe, 64'h33_0000);
    probe.nulls = 1'b1;
    probe.rows_per_page = 67;
    if (unsigned_probe_bytes(probe) == probe_bytes(probe, JOIN_INNER)) begin
      error("the signed probe side joins the same when read as unsigned");
    end
    descriptor = signed_recovery_probe(0, probe, hash_seed, 1'b0);
    doorbell(0);
    complete_jobs(1, 2_000_000);
    expect_signed_recovery(descriptor);

    // Records beside other rings
    probe.records = 1'b1;
    probe.record_nulls = 1'b1;
    probe.rowid = sequential_keys(rh_keys_count(probe.key0), 64'h34_0000, 5);
    other_ring_jobs();
    descriptor = signed_recovery_probe(0, probe, hash_seed, 1'b1);
    other_ring_jobs();
    doorbell(0);
    wait_scratch_writes(descriptor, 4);
    other_ring_doorbells();
    closure_complete(pending_jobs(), 3_000_000);
    expect_signed_recovery(descriptor);
    axil_expect(REG_STATUS, 32'h0, STATUS_TABLE_BITS);
    check_jobs_done();
  endtask

  task automatic run_signed_recovery_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 9;
    found = name == "recovery_signed_keys";
    if (!found) return;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    fork test_recovery_signed_keys(); join
  endtask

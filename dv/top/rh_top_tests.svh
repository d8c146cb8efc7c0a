  // ==========================================================================
  // KEY SET HELPERS
  // ==========================================================================
  int unsigned random_state = 1;

  function automatic int unsigned next_random();
    /*verilator no_inline_task*/
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic longint unsigned next_random64();
    /*verilator no_inline_task*/
    return {next_random(), next_random()};
  endfunction

  // Build keys drawn from a small domain so that probes find duplicates and misses.
  function automatic int domain_keys(int count, int unsigned domain, longint unsigned offset);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    for (int i = 0; i < count; i++) rh_keys_push(set, offset + next_random() % domain, 0);
    return set;
  endfunction

  function automatic int sequential_keys(int count, longint unsigned start,
                                         longint unsigned step);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    rh_keys_gen_sequential(set, count, start, step);
    return set;
  endfunction

  function automatic int uniform_keys(int count, longint unsigned key_seed);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    rh_keys_gen_uniform(set, count, key_seed);
    return set;
  endfunction

  // Half of the probe keys come from the build set and half are new.
  function automatic int probe_keys_from(int build, int count, int unsigned width);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    int build_count = rh_keys_count(build);
    for (int i = 0; i < count; i++) begin
      if (next_random() % 2 == 0 && build_count > 0) begin
        int pick = next_random() % build_count;
        rh_keys_push(set, rh_keys_value(build, pick), rh_keys_is_null(build, pick));
      end else begin
        rh_keys_push(set, next_random64(), 0);
      end
    end
    if (width < 64) rh_keys_mask(set, width);
    return set;
  endfunction

  // ==========================================================================
  // JOB HELPERS
  // ==========================================================================
  function automatic bit status_done(longint unsigned descriptor);
    /*verilator no_inline_task*/
    return u_monitor.descriptors.exists(descriptor) && u_monitor.descriptors[descriptor].status_done;
  endfunction

  // Waits until the checker process has checked the job at this descriptor.
  task automatic wait_checked(longint unsigned descriptor, longint unsigned limit = 300_000);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (!(jobs.exists(descriptor) && jobs[descriptor].checked)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        error($sformatf("job at %h never completed", descriptor));
        return;
      end
    end
  endtask

  // One BUILD with NEW and one PROBE with RELEASE on a ring
  task automatic join_pair(int unsigned ring, side_t build, side_t probe, int join_kind,
                           longint unsigned hash_seed, bit ring_doorbell = 1'b1);
    /*verilator no_inline_task*/
    void'(post_build(ring, build, hash_seed, 1'b1, 1'b0, CODE_SUCCESS));
    table_add(build, 1'b1);
    void'(post_probe(ring, probe, hash_seed, join_kind, 1'b1, 1'b0, CODE_SUCCESS));
    if (ring_doorbell) doorbell(ring);
  endtask

  function automatic side_t with_rowids(side_t side, longint unsigned start);
    /*verilator no_inline_task*/
    side.rowid = sequential_keys(rh_keys_count(side.key0), start, 3);
    return side;
  endfunction

  // ==========================================================================
  // 1. BUILD AND PROBE
  // ==========================================================================
  task automatic test_build_probe(int join_kind);
    /*verilator no_inline_task*/
    int widths[4] = '{8, 16, 32, 17};
    side_t build;
    side_t probe;
    int key;
    engine_enable();
    setup_ring(0, 16);

    // One 64-bit key with a row identifier column
    key = domain_keys(150, 100, 64'hFFFF_FFFF_0000_0000);
    build = with_rowids(side_default(key), 1000);
    probe = with_rowids(side_default(probe_keys_from(key, 200, 64)), 50_000);
    probe.rows_per_page = 37;
    join_pair(0, build, probe, join_kind, 64'h0123_4567_89AB_CDEF);
    complete_jobs(2);

    // Two keys
    build = with_rowids(side_default(domain_keys(120, 6, 0)), 7);
    build.key1 = domain_keys(120, 6, 100);
    probe = with_rowids(side_default(domain_keys(90, 6, 0)), 9000);
    probe.key1 = domain_keys(90, 6, 100);
    join_pair(0, build, probe, join_kind, 64'h5555);
    complete_jobs(2);

    // Narrow widths, unsigned then signed, including corner values
    foreach (widths[w]) begin
      for (int signed_keys = 0; signed_keys < 2; signed_keys++) begin
        key = rh_keys_new();
        rh_keys_gen_corners(key, 10, widths[w], signed_keys, seed + w);
        rh_keys_append(key, domain_keys(60, 40, 0));
        rh_keys_mask(key, widths[w]);
        build = with_rowids(side_default(key, widths[w]), 20);
        build.signed0 = signed_keys;
        probe = with_rowids(side_default(probe_keys_from(key, 80, widths[w]), widths[w]), 300);
        probe.signed0 = signed_keys;
        probe.rows_per_page = 29;
        join_pair(0, build, probe, join_kind, 64'(widths[w]) * 977 + signed_keys);
        complete_jobs(2);
      end
    end

    // Mixed widths on the two sides, compared in normalized form
    key = domain_keys(80, 50, 0);
    build = side_default(key, 32);
    probe = side_default(probe_keys_from(key, 70, 17), 17);
    join_pair(0, with_rowids(build, 1), with_rowids(probe, 2), join_kind, 64'h77);
    complete_jobs(2);

    // Nulls on both sides
    key = domain_keys(150, 60, 5);
    rh_keys_set_nulls(key, 150, seed);
    build = with_rowids(side_default(key, 64), 100);
    build.nulls = 1'b1;
    probe = with_rowids(side_default(probe_keys_from(key, 160, 64), 64), 600);
    rh_keys_set_nulls(probe.key0, 200, seed + 1);
    probe.nulls = 1'b1;
    join_pair(0, build, probe, join_kind, 64'hAAAA);
    complete_jobs(2);

    // Implicit row identifiers
    build = side_default(domain_keys(100, 70, 0), 64);
    build.rowid_base = 64'h10_0000_0000;
    probe = side_default(probe_keys_from(build.key0, 100, 64), 64);
    probe.rowid_base = 64'h20_0000_0000;
    probe.rows_per_page = 33;
    join_pair(0, build, probe, join_kind, 64'h1234);
    complete_jobs(2);

    // Record inputs without and with a null array
    for (int with_nulls = 0; with_nulls < 2; with_nulls++) begin
      key = domain_keys(100, 50, 0);
      if (with_nulls) rh_keys_set_nulls(key, 100, seed + 7);
      build = side_default(key, 64);
      build.records = 1'b1;
      build.record_nulls = with_nulls;
      build.rowid = sequential_keys(100, 500, 1);
      probe = side_default(probe_keys_from(key, 120, 64), 64);
      if (with_nulls) rh_keys_set_nulls(probe.key0, 100, seed + 8);
      probe.records = 1'b1;
      probe.record_nulls = with_nulls;
      probe.rowid_base = 64'h4000;
      join_pair(0, build, probe, join_kind, 64'h99 + with_nulls);
      complete_jobs(2);
    end

    // Two keys in records with a null array
    build = side_default(domain_keys(90, 5, 0), 64);
    build.key1 = domain_keys(90, 5, 10);
    rh_keys_set_nulls(build.key1, 100, seed + 3);
    build.records = 1'b1;
    build.record_nulls = 1'b1;
    probe = side_default(domain_keys(60, 5, 0), 64);
    probe.key1 = domain_keys(60, 5, 10);
    probe.records = 1'b1;
    probe.record_nulls = 1'b1;
    join_pair(0, build, probe, join_kind, 64'h31);
    complete_jobs(2);

    poll_jobs_done(0, ring_good[0]);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 2. HEAVY DUPLICATES
  // ==========================================================================
  task automatic test_heavy_duplicates();
    /*verilator no_inline_task*/
    side_t build;
    side_t probe;
    int key = rh_keys_new();
    int probe_set = rh_keys_new();
    engine_enable();
    setup_ring(0, 8);

    // Three keys with 300, 200 and 120 copies, interleaved in build order
    for (int i = 0; i < 620; i++) begin
      int unsigned choice = next_random() % 3;
      rh_keys_push(key, (choice == 0) ? 64'h11 : (choice == 1) ? 64'h22 : 64'h33, 0);
    end
    for (int i = 0; i < 12; i++) rh_keys_push(key, 64'h1000 + i, 0);
    for (int i = 0; i < 24; i++) begin
      rh_keys_push(probe_set, (i % 4 == 0) ? 64'h11 : (i % 4 == 1) ? 64'h22 :
                   (i % 4 == 2) ? 64'h1000 + i : 64'h7777, 0);
    end
    rh_keys_push(probe_set, 64'h33, 0);
    build = with_rowids(side_default(key), 10);
    probe = with_rowids(side_default(probe_set), 100_000);
    join_pair(0, build, probe, JOIN_INNER, 64'hD00D);
    complete_jobs(2);

    // Semi and anti over the same chains
    join_pair(0, build, probe, JOIN_SEMI, 64'hD00E);
    complete_jobs(2);
    join_pair(0, build, probe, JOIN_ANTI, 64'hD00F);
    complete_jobs(2);
    check_jobs_done();
  endtask

  // Several keys of one bank share its 512 overflow chunks. K1 with 4 duplicates holds two
  // chunks (the 4th takes the second at once), K2 with 1 holds one and K3 with 2,036 holds
  // the other 509, with 2,041 duplicates stored. K1 and K2 then fill their open chunks and
  // close their chains, a new key still takes a way, and its first duplicate overflows.
  // Rows of other banks are mixed in between.
  function automatic int bank_rows(int set, longint unsigned key, int copies,
                                   int filler, ref int taken);
    for (int i = 0; i < copies; i++) begin
      rh_keys_push(set, key, 0);
      if (next_random() % 4 == 0 && taken < rh_keys_count(filler)) begin
        rh_keys_push(set, rh_keys_value(filler, taken), 0);
        taken++;
      end
    end
    return set;
  endfunction

  task automatic test_duplicates_several_keys();
    longint unsigned hash_seed = 64'hC4C4;
    longint unsigned bank_key[5];
    int bank = rh_hash_bank(rh_hash(hash_seed, 64'h100, 0, 0));
    int found = 0;
    int filler = rh_keys_new();
    int taken = 0;
    int set;
    int joins[3] = '{JOIN_INNER, JOIN_SEMI, JOIN_ANTI};
    side_t build;
    side_t probe = side_default(rh_keys_new());
    engine_enable();
    setup_ring(0, 16);
    for (longint unsigned candidate = 64'h100; found < 5; candidate++) begin
      if (rh_hash_bank(rh_hash(hash_seed, candidate, 0, 0)) == bank) bank_key[found++] = candidate;
    end
    while (rh_keys_count(filler) < 1200) begin
      longint unsigned key = 64'h5_0000 + 64'(next_random() % 800);
      if (rh_hash_bank(rh_hash(hash_seed, key, 0, 0)) != bank) rh_keys_push(filler, key, 0);
    end

    // Every chunk taken without an overflow
    set = rh_keys_new();
    void'(bank_rows(set, bank_key[0], 5, filler, taken));
    void'(bank_rows(set, bank_key[1], 2, filler, taken));
    void'(bank_rows(set, bank_key[2], 2037, filler, taken));
    build = with_rowids(side_default(set), 64'h1_0000);
    build.rows_per_page = 333;
    void'(post_build(0, build, hash_seed, 1'b1, 1'b0, CODE_SUCCESS));
    table_add(build, 1'b1);
    doorbell(0);
    complete_jobs(1);
    if (last_job_flags != 0) error($sformatf("flags %h with the last chunk taken", last_job_flags));

    // Open chunks of K1 and K2 fill and close, and K4 takes a way
    set = rh_keys_new();
    void'(bank_rows(set, bank_key[0], 4, filler, taken));
    void'(bank_rows(set, bank_key[1], 3, filler, taken));
    void'(bank_rows(set, bank_key[3], 1, filler, taken));
    build = with_rowids(side_default(set), 64'h2_0000);
    void'(post_build(0, build, hash_seed, 1'b0, 1'b0, CODE_SUCCESS));
    table_add(build, 1'b0);
    doorbell(0);
    complete_jobs(1);
    if (last_job_flags != 0) error($sformatf("flags %h when the open chunks filled", last_job_flags));

    // Every key of the bank, a miss in it, and rows of other banks
    for (int k = 0; k < 5; k++) begin
      rh_keys_push(probe.key0, bank_key[k], 0);
      rh_keys_push(probe.key0, bank_key[k], 0);
    end
    for (int i = 0; i < 150; i++) rh_keys_push(probe.key0, 64'h5_0000 + 64'(next_random() % 900), 0);
    rh_keys_push(probe.key0, 0, 1);
    rh_keys_shuffle(probe.key0, 64'(seed) + 3);
    probe = with_rowids(probe, 64'h9_0000);
    probe.nulls = 1'b1;
    foreach (joins[j]) void'(post_probe(0, probe, hash_seed, joins[j], 1'b0, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(3);

    // K1 past its closed chain, then K4's first duplicate with no chunk left
    set = rh_keys_new();
    rh_keys_push(set, bank_key[0], 0);
    void'(post_build(0, side_default(set), hash_seed, 1'b0, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(1);
    if (last_job_flags[0] != 1'b1) error("no TABLE_OVERFLOW on a duplicate past a closed chain");
    void'(post_probe(0, probe, hash_seed, JOIN_SEMI, 1'b1, 1'b0, CODE_SCRATCH));
    doorbell(0);
    complete_jobs(1);

    set = rh_keys_new();
    void'(bank_rows(set, bank_key[0], 5, filler, taken));
    void'(bank_rows(set, bank_key[1], 2, filler, taken));
    void'(bank_rows(set, bank_key[2], 2037, filler, taken));
    void'(bank_rows(set, bank_key[3], 2, filler, taken));
    build = with_rowids(side_default(set), 64'h3_0000);
    void'(post_build(0, build, hash_seed, 1'b1, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(1);
    if (last_job_flags[0] != 1'b1) error("no TABLE_OVERFLOW on a first duplicate with no chunk left");
    void'(post_probe(0, probe, hash_seed, JOIN_INNER, 1'b1, 1'b0, CODE_SCRATCH));
    doorbell(0);
    complete_jobs(1);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 3. MULTI RING
  // ==========================================================================
  task automatic test_multi_ring();
    /*verilator no_inline_task*/
    u_mem.set_backpressure(70);
    engine_enable();
    for (int r = 0; r < NUM_RINGS; r++) begin
      setup_ring(r, 8, r % 2, r + 1);
      setup_msi(r);
    end

    // Each ring posts two BUILD and PROBE pairs before any doorbell
    for (int pair = 0; pair < 2; pair++) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        int key = domain_keys(60 + 10 * r, 40, 64'(r) << 40);
        side_t build = with_rowids(side_default(key), 64'(r) * 1000);
        side_t probe = side_default(probe_keys_from(key, 50, 64));
        probe.rowid_base = 64'(r) << 20;
        join_pair(r, build, probe, (r + pair) % 3, 64'(r * 17 + pair), 1'b0);
      end
    end
    for (int r = 0; r < NUM_RINGS; r++) doorbell(r);
    complete_jobs(4 * NUM_RINGS, 500_000);
    for (int r = 0; r < NUM_RINGS; r++) poll_jobs_done(r, 4);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 4. WEIGHTED ROUND-ROBIN
  // ==========================================================================
  task automatic test_wrr_weights();
    /*verilator no_inline_task*/
    int unsigned weights[4] = '{1, 2, 3, 4};
    int unsigned per_ring = 16;
    int unsigned round_counts[4];
    int previous = -1;
    int unsigned rounds = 0;
    engine_enable(1'b0);
    for (int r = 0; r < 4; r++) setup_ring(r, 32, 1'b0, weights[r]);
    for (int r = 0; r < 4; r++) begin
      for (int i = 0; i < per_ring; i++) begin
        void'(post_job(r, OP_SORT, JOIN_INNER, new_param(i), 0, 0, 1'b0, 1'b0, 1'b0,
                       CODE_OVERFLOW));
      end
      doorbell(r);
    end

    // Let every ring prefetch before the engine starts
    wait_cycles(3000);
    engine_enable();
    complete_jobs(4 * per_ring);

    // A round ends where the ring index goes down in completion order
    foreach (round_counts[r]) round_counts[r] = 0;
    foreach (completion_order[i]) begin
      int ring = jobs[completion_order[i]].ring;
      if (ring <= previous) begin
        rounds++;
        foreach (round_counts[r]) round_counts[r] = 0;
      end
      round_counts[ring]++;
      if (round_counts[ring] > weights[ring]) begin
        error($sformatf("ring %0d ran %0d jobs in round %0d, weight %0d", ring, round_counts[ring],
                        rounds, weights[ring]));
      end
      previous = ring;
    end

    $display("MEASURE wrr_rounds %0d", rounds);
  endtask

  // ==========================================================================
  // 5. SMALL RINGS AND LOOPED CHAINS
  // ==========================================================================
  task automatic repost_loop(int unsigned ring, longint unsigned slots[$], int unsigned rounds);
    /*verilator no_inline_task*/
    for (int k = 0; k < rounds; k++) begin
      foreach (slots[i]) begin
        longint unsigned descriptor = slots[i];
        longint unsigned next = slots[(i + 1) % slots.size()];
        if (jobs.exists(descriptor)) wait_checked(descriptor);
        void'(post_descriptor(ring, descriptor, next, OP_SORT, JOIN_INNER, new_param(k), 0, 0,
                              1'b0, 1'b0, 1'b0, CODE_OVERFLOW));
        doorbell(ring);
      end
    end
  endtask

  task automatic test_small_rings();
    /*verilator no_inline_task*/
    longint unsigned slots[5][$];
    int unsigned rounds = 4;
    int unsigned total = 0;
    engine_enable();
    setup_ring(0, 1);
    setup_ring(1, 2);
    setup_ring(2, 3);
    setup_ring(3, 1, 1'b1);
    setup_ring(4, 1, 1'b1);
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i <= r; i++) slots[r].push_back(ring_base[r] + 64 * i);
    end

    // A chain of three that links back to its head, and a chain of one that links to itself
    slots[3].push_back(ring_base[3]);
    slots[3].push_back(allocate(64));
    slots[3].push_back(allocate(64));
    slots[4].push_back(ring_base[4]);
    for (int r = 0; r < 5; r++) total += rounds * slots[r].size();

    fork
      repost_loop(0, slots[0], rounds);
      repost_loop(1, slots[1], rounds);
      repost_loop(2, slots[2], rounds);
      repost_loop(3, slots[3], rounds);
      repost_loop(4, slots[4], rounds);
      complete_jobs(total);
    join
    check_jobs_done();
  endtask

  // ==========================================================================
  // 6. RING WRAPS ONTO A DESCRIPTOR SOFTWARE OWNS
  // ==========================================================================
  task automatic test_wrap_not_owned();
    /*verilator no_inline_task*/
    logic [31:0] status;
    longint unsigned descriptor;
    engine_enable();
    setup_ring(0, 4);
    for (int i = 0; i < 4; i++) begin
      void'(post_job(0, OP_SORT, JOIN_INNER, new_param(i), 0, 0, 1'b0, 1'b0, 1'b0,
                     CODE_OVERFLOW));
    end
    doorbell(0);
    complete_jobs(4);

    // Slot 0 is back with software, so the fetch stalls there
    wait_cycles(2000);
    axil_read(ring_reg(0, RING_STATUS), status);
    if (!status[RING_FETCH_STALLED]) error($sformatf("FETCH_STALLED clear after wrap, STATUS %h",
                                                     status));
    axil_expect(ring_reg(0, RING_HEAD), 0, 32'hFFFF);
    axil_expect(ring_reg(0, RING_NEXT_ADDR_LO), ring_base[0][31:0]);
    axil_expect(ring_reg(0, RING_NEXT_ADDR_HI), {16'd0, ring_base[0][47:32]});

    // Repost slot 0 and ring the doorbell
    descriptor = post_build(0, side_default(domain_keys(50, 20, 0)), 64'h1, 1'b1, 1'b0,
                            CODE_SUCCESS);
    if (descriptor != ring_base[0]) error("software index out of step with the ring");
    doorbell(0);
    complete_jobs(1);
    wait_cycles(1000);
    axil_expect(ring_reg(0, RING_HEAD), 1, 32'hFFFF);
    axil_expect(ring_reg(0, RING_STATUS), 32'h1 << RING_FETCH_STALLED,
                32'h1 << RING_FETCH_STALLED);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 7. DOORBELL RACING A NOT-OWNED READ
  // ==========================================================================
  task automatic race_one(int unsigned ring);
    /*verilator no_inline_task*/
    longint unsigned first;
    longint unsigned second;
    longint unsigned start = cycle;
    first = post_job(ring, OP_SORT, JOIN_INNER, new_param(1), 0, 0, 1'b0, 1'b0, 1'b0,
                     CODE_OVERFLOW);
    second = ring_chain[ring] ? chain_tail[ring] : ring_base[ring] + 64 * ring_index[ring];
    doorbell(ring);

    // Post the next slot while the engine's read of it is in flight
    while (!u_mem.read_in_flight(second)) begin
      @(posedge clk);
      if (cycle - start > 20_000) begin
        error($sformatf("ring %0d never read descriptor %h", ring, second));
        return;
      end
    end
    void'(post_job(ring, OP_SORT, JOIN_INNER, new_param(2), 0, 0, 1'b0, 1'b0, 1'b0,
                   CODE_OVERFLOW));
    doorbell(ring);
    if (!u_mem.read_in_flight(second)) note("the doorbell landed after the read returned");
    complete_jobs(2, 50_000);
  endtask

  task automatic test_doorbell_race();
    /*verilator no_inline_task*/
    engine_enable();
    setup_ring(0, 4);
    setup_ring(1, 1, 1'b1);
    race_one(0);
    race_one(1);
    race_one(0);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 8. LAST JOB OF A BATCH WHILE ANOTHER RING IS BUSY
  // ==========================================================================
  task automatic test_last_job_other_busy();
    /*verilator no_inline_task*/
    int key = domain_keys(2000, 1500, 0);
    engine_enable();
    setup_ring(0, 8);
    setup_ring(1, 32);
    for (int i = 0; i < 24; i++) begin
      void'(post_job(1, OP_SORT, JOIN_INNER, new_param(i), 0, 0, 1'b0, 1'b0, 1'b0,
                     CODE_OVERFLOW));
    end
    doorbell(1);
    wait_cycles(300);
    join_pair(0, with_rowids(side_default(key), 0), side_default(probe_keys_from(key, 1500, 64)),
              JOIN_INNER, 64'h42);
    complete_jobs(26);
    poll_jobs_done(0, 2);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 9. SLVERR ON THE LAST BEAT WITH 31 OTHERS OUTSTANDING
  // ==========================================================================
  task automatic test_slverr_last_beat();
    /*verilator no_inline_task*/
    int key = uniform_keys(24_000, seed);
    side_t build = side_default(key);
    longint unsigned param;
    longint unsigned faulted;
    longint unsigned column;
    longint unsigned column_bytes;
    int watches[$];
    int unsigned outstanding = 32;
    void'($value$plusargs("slverr_outstanding=%d", outstanding));
    engine_enable();
    for (int r = 0; r < NUM_RINGS; r++) setup_ring(r, 8);

    param = new_param(64'h5150);
    rh_param_set_config(param, place_side_a(param, build));
    column = rh_param_word(param, 4);
    column_bytes = rh_param_word(param, 5);
    u_mem.add_error(1'b0, 0, column, column + column_bytes, 0, 1, SLVERR, 1, outstanding);
    faulted = post_job(0, OP_BUILD, JOIN_INNER, param, 0, 0, 1'b0, 1'b1, 1'b0, CODE_BUS_ERROR);
    watch_job(faulted, watches);
    void'(post_probe(0, side_default(domain_keys(20, 10, 0)), 64'h5150, JOIN_INNER, 1'b1, 1'b0,
                     CODE_TABLE_ERROR));

    doorbell(0);

    // The engine keeps one read slot for descriptor and parameter reads, so the
    // other rings post a pair of their own one by one while the BUILD input
    // fills the other 31. Each posting's descriptor read then puts 32 reads in
    // flight.
    begin
      longint unsigned start = cycle;
      while (u_mem.reads_outstanding_peak < 31 && cycle - start < 20_000) @(posedge clk);
    end
    for (int r = 1; r < NUM_RINGS; r++) begin
      int other = domain_keys(200, 150, 64'(r) << 32);
      join_pair(r, with_rowids(side_default(other), 0), side_default(probe_keys_from(other, 200,
                                                                                    64)),
                JOIN_INNER, 64'(r), 1'b0);
      doorbell(r);
      wait_cycles(40);
    end

    // The faulted job is checked with the faulted line in the model's response map
    while (u_mem.error_events.size() == 0 && !status_done(faulted)) @(posedge clk);
    if (u_mem.error_events.size() == 0) begin
      error($sformatf("no BUILD input burst ended while %0d reads were outstanding, peak %0d",
                      outstanding, u_mem.reads_outstanding_peak));
    end else begin
      jobs[faulted].fault_line = u_mem.error_events[0].address;
      $display("MEASURE slverr_reads_outstanding %0d", u_mem.error_events[0].outstanding);
      if (u_mem.error_events[0].outstanding < outstanding) begin
        error($sformatf("the SLVERR beat was sent with %0d reads outstanding",
                        u_mem.error_events[0].outstanding));
      end
    end
    complete_jobs(2 + 2 * (NUM_RINGS - 1), 3_000_000);
    if (u_mem.error_events.size() != 0) begin
      longint unsigned report = u_mem.last_write_cycle[faulted] - watched_last_response(watches);
      $display("MEASURE fault_report_cycles %0d", report);
      if (report > 2000) begin
        error($sformatf("the faulted job reported %0d cycles after its last response", report));
      end
      axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
    end
    for (int r = 1; r < NUM_RINGS; r++) poll_jobs_done(r, 2);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 10. BUS AND DESCRIPTOR ERRORS
  // ==========================================================================
  task automatic test_decerr_read();
    /*verilator no_inline_task*/
    int key = domain_keys(300, 100, 0);
    side_t probe = with_rowids(side_default(probe_keys_from(key, 2000, 64)), 0);
    longint unsigned descriptor;
    longint unsigned column;
    engine_enable();
    setup_ring(0, 8);
    setup_ring(1, 8);
    void'(post_build(0, side_default(key), 64'h3, 1'b1, 1'b0, CODE_SUCCESS));
    table_add(side_default(key), 1'b1);
    descriptor = post_probe(0, probe, 64'h3, JOIN_INNER, 1'b0, 1'b0, CODE_BUS_ERROR);
    column = rh_param_word(jobs[descriptor].param, 8);  // row identifier column
    rh_mem_set_response(column + 64 * 9, 0, DECERR);
    void'(post_probe(0, side_default(probe_keys_from(key, 100, 64)), 64'h3, JOIN_SEMI, 1'b1,
                     1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(3);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
    check_jobs_done();
  endtask

  task automatic test_bresp_error();
    /*verilator no_inline_task*/
    int key = domain_keys(300, 50, 0);
    side_t probe = side_default(probe_keys_from(key, 1000, 64));
    longint unsigned descriptor;
    engine_enable();
    setup_ring(0, 8);
    void'(post_build(0, side_default(key), 64'h4, 1'b1, 1'b0, CODE_SUCCESS));
    table_add(side_default(key), 1'b1);
    descriptor = post_probe(0, probe, 64'h4, JOIN_INNER, 1'b0, 1'b0, CODE_BUS_ERROR);
    rh_mem_set_response(jobs[descriptor].output_address + 64 * 3, 1, SLVERR);
    void'(post_probe(0, side_default(probe_keys_from(key, 100, 64)), 64'h4, JOIN_ANTI, 1'b1,
                     1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(3);
    check_jobs_done();
  endtask

  task automatic test_param_read_error();
    /*verilator no_inline_task*/
    int key = domain_keys(100, 50, 0);
    longint unsigned descriptor;
    engine_enable();
    setup_ring(0, 8);
    void'(post_build(0, side_default(key), 64'h5, 1'b1, 1'b0, CODE_SUCCESS));
    table_add(side_default(key), 1'b1);
    descriptor = post_probe(0, side_default(key), 64'h5, JOIN_SEMI, 1'b0, 1'b0, CODE_BUS_ERROR);
    rh_mem_set_response(jobs[descriptor].param + 64 * 2, 0, SLVERR);
    void'(post_probe(0, side_default(key), 64'h5, JOIN_SEMI, 1'b1, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(3);
    check_jobs_done();
  endtask

  task automatic test_desc_read_error();
    /*verilator no_inline_task*/
    int key = domain_keys(100, 50, 0);
    longint unsigned bad;
    logic [31:0] status;
    engine_enable();
    setup_ring(0, 4);
    setup_ring(1, 8);
    setup_ring(2, 8);

    // Ring 0 takes the table, then its next descriptor read fails
    void'(post_build(0, side_default(key), 64'h6, 1'b1, 1'b0, CODE_SUCCESS));
    for (int i = 0; i < 6; i++) begin
      void'(post_job(2, OP_SORT, JOIN_INNER, new_param(i), 0, 0, 1'b0, 1'b0, 1'b0,
                     CODE_OVERFLOW));
    end
    doorbell(0);
    doorbell(2);
    complete_jobs(7);
    axil_expect(ring_reg(0, RING_STATUS), 32'h1 << RING_HOLDS_TABLE, 32'h1 << RING_HOLDS_TABLE);
    bad = ring_base[0] + 64;
    rh_mem_set_response(bad, 0, DECERR);
    doorbell(0);
    wait_cycles(2000);
    axil_read(ring_reg(0, RING_STATUS), status);
    if (!status[RING_STOPPED] || status[RING_HOLDS_TABLE]) begin
      error($sformatf("ring 0 STATUS %h after a descriptor read error", status));
    end
    axil_expect(ring_reg(0, RING_ERROR_ADDR_LO), bad[31:0]);
    axil_expect(ring_reg(0, RING_ERROR_ADDR_HI), {16'd0, bad[47:32]});
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
    axil_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_TABLE_HELD);
    rh_model_ring_stopped(0);
    rh_mem_set_response(bad, 0, OKAY);

    // Another ring can now take the table
    join_pair(1, side_default(key), side_default(probe_keys_from(key, 80, 64)), JOIN_INNER, 64'h7);
    complete_jobs(2);
    check_jobs_done();
  endtask

  task automatic test_status_write_error();
    /*verilator no_inline_task*/
    longint unsigned first;
    logic [31:0] status;
    engine_enable();
    setup_ring(0, 8);
    setup_ring(1, 8);
    first = post_job(0, OP_SORT, JOIN_INNER, new_param(1), 0, 0, 1'b0, 1'b0, 1'b0,
                     CODE_OVERFLOW);
    void'(post_job(0, OP_SORT, JOIN_INNER, new_param(2), 0, 0));
    rh_mem_set_response(first, 1, SLVERR);
    join_pair(1, side_default(domain_keys(50, 20, 0)), side_default(domain_keys(50, 20, 0)),
              JOIN_SEMI, 64'h8, 1'b0);
    doorbell(0);
    doorbell(1);
    complete_jobs(2);
    wait_cycles(2000);
    axil_read(ring_reg(0, RING_STATUS), status);
    if (!status[RING_STOPPED]) error($sformatf("ring 0 STATUS %h after a status write error",
                                               status));
    axil_expect(ring_reg(0, RING_ERROR_ADDR_LO), first[31:0]);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
    if (u_monitor.status_count[0] != 1) error("the stopped ring wrote another status");
    check_jobs_done();
  endtask

  // ==========================================================================
  // 11. PAGE ERRORS
  // ==========================================================================
  task automatic test_page_errors();
    /*verilator no_inline_task*/
    int kinds[4] = '{1, 3, 6, 2};  // CRC, magic, length, data with a stale CRC
    engine_enable();
    setup_ring(0, 16);
    foreach (kinds[k]) begin
      side_t build = side_default(domain_keys(700, 300, 0));
      longint unsigned descriptor;
      build.rows_per_page = 200;
      descriptor = post_build(0, build, 64'h11, 1'b1, 1'b0, CODE_PAGE_ERROR);
      rh_page_corrupt(rh_column_page_address(rh_param_word(jobs[descriptor].param, 4), k % 3),
                      kinds[k]);
      doorbell(0);
      complete_jobs(1);
    end

    // Key and row identifier columns of different row counts
    begin
      side_t build = side_default(domain_keys(300, 300, 0));
      build.rowid = sequential_keys(299, 0, 1);
      void'(post_build(0, build, 64'h12, 1'b1, 1'b0, CODE_PAGE_ERROR));
      doorbell(0);
      complete_jobs(1);
    end

    // A clean join afterwards
    join_pair(0, side_default(domain_keys(100, 50, 0)), side_default(domain_keys(100, 50, 0)),
              JOIN_INNER, 64'h13);
    complete_jobs(2);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 12. FAILED BUILD, THEN PROBE
  // ==========================================================================
  task automatic test_build_fail_then_probe();
    /*verilator no_inline_task*/
    side_t build = side_default(domain_keys(2000, 900, 0));
    longint unsigned descriptor;
    longint unsigned column;
    engine_enable();
    setup_ring(0, 16);
    build.rows_per_page = 256;

    // CRC error in the fifth of eight pages
    descriptor = post_build(0, build, 64'h21, 1'b1, 1'b0, CODE_PAGE_ERROR);
    rh_page_corrupt(rh_column_page_address(rh_param_word(jobs[descriptor].param, 4), 4), 1);
    void'(post_probe(0, side_default(probe_keys_from(build.key0, 100, 64)), 64'h21, JOIN_INNER,
                     1'b1, 1'b0, CODE_TABLE_ERROR));
    doorbell(0);
    complete_jobs(2);

    // SLVERR on a line past the middle of the key column
    build = side_default(domain_keys(2000, 900, 0));
    descriptor = post_build(0, build, 64'h22, 1'b1, 1'b0, CODE_BUS_ERROR);
    column = rh_param_word(jobs[descriptor].param, 4);
    rh_mem_set_response(column + 64 * 200, 0, SLVERR);
    void'(post_probe(0, side_default(probe_keys_from(build.key0, 100, 64)), 64'h22, JOIN_SEMI,
                     1'b1, 1'b0, CODE_TABLE_ERROR));
    doorbell(0);
    complete_jobs(2);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 13. ECC ON THE HASH TABLE
  // ==========================================================================
  task automatic ecc_case(bit double_bit);
    /*verilator no_inline_task*/
    side_t first = side_default(domain_keys(300, 300, 0));
    side_t second = side_default(sequential_keys(1, 64'h0BAD_F00D, 1));
    side_t probe = side_default(rh_keys_new());
    longint unsigned descriptor;
    logic [31:0] ras;
    logic [31:0] count;
    rh_keys_append(probe.key0, second.key0);
    rh_keys_append(probe.key0, first.key0);
    axil_write(REG_RAS_CLEAR, 32'h1);
    axil_write(REG_RAS_IRQ_STATUS, 32'h3);
    axil_write(REG_RAS_IRQ_MASK, 32'h3);

    void'(post_build(0, first, 64'h31, 1'b1, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(1);

    // The armed flip lands on the single insert of the second BUILD, and the model follows
    // it to the bucket word, which names the ERROR_ADDRESS of the PROBE that reads it
    if (double_bit) rh_model_inject_buckets();
    axil_write(REG_INJECT, {24'd0, 4'(MEM_BUCKETS), 2'b00, double_bit, !double_bit});
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_BUCKETS), 2'b00, double_bit, !double_bit});
    descriptor = post_build(0, second, 64'h31, 1'b0, 1'b0, CODE_SUCCESS);
    jobs[descriptor].expect_corrected = -1;
    doorbell(0);
    complete_jobs(1);
    if (double_bit && rh_model_poisoned_bucket() < 0) error("the model lost the bucket flip");
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_BUCKETS), 4'd0});
    table_add(first, 1'b1);
    table_add(second, 1'b0);
    descriptor = post_probe(0, probe, 64'h31, JOIN_INNER, 1'b1, 1'b0,
                            double_bit ? CODE_ECC_ERROR : CODE_SUCCESS);
    if (!double_bit) jobs[descriptor].expect_corrected = 1;
    doorbell(0);
    complete_jobs(1);

    // The flipped word is the left or right bucket of the single key
    if (double_bit) begin
      longint unsigned hash = rh_hash(64'h31, 64'h0BAD_F00D, 0, 0);
      longint unsigned base = (64'(MEM_BUCKETS) << 24) | (64'(rh_hash_bank(hash)) << 10);
      longint unsigned seen = rh_mem_read_u64(descriptor + 24);
      if (seen != (base | 64'(rh_hash_left(hash))) &&
          seen != (base | (64'h1 << 9) | 64'(rh_hash_right(hash)))) begin
        error($sformatf("ERROR_ADDRESS %h, expected memory 1 and a bucket of bank %0d", seen,
                        rh_hash_bank(hash)));
      end
    end

    // RAS log, counters and interrupt
    axil_read(REG_RAS_STATUS, ras);
    if (!ras[0] || ras[3:2] != (double_bit ? 2 : 1) || ras[11:8] != MEM_BUCKETS || ras[7:4] != 5)
    begin
      error($sformatf("RAS_STATUS %h after a %s error", ras, double_bit ? "double" : "single"));
    end
    axil_read(double_bit ? REG_RAS_UNCORRECTED : REG_RAS_CORRECTED, count);
    if (count == 0) error("RAS counter did not count the injected error");
    axil_expect(REG_RAS_IRQ_STATUS, double_bit ? 32'h2 : 32'h1, double_bit ? 32'h2 : 32'h1);
    if (!irq_ras) error("irq_ras low with an enabled RAS flag");
    axil_write(REG_RAS_CLEAR, 32'h1);
    axil_expect(REG_RAS_STATUS, 0, 32'h1);
    axil_expect(REG_RAS_CORRECTED, 0);
    axil_expect(REG_RAS_UNCORRECTED, 0);
    axil_write(REG_RAS_IRQ_STATUS, 32'h3);
    wait_cycles(4);
    if (irq_ras) error("irq_ras high after the RAS flags were cleared");
  endtask

  task automatic test_ecc_double_bit();
    /*verilator no_inline_task*/
    engine_enable();
    setup_ring(0, 16);
    ecc_case(1'b1);
    ecc_case(1'b0);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 14. TABLE CAPACITY
  // ==========================================================================
  // Picks distinct keys whose greedy two-choice placement fills every way exactly.
  function automatic int capacity_keys(longint unsigned hash_seed);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    byte unsigned fill[16][2][256];
    int unsigned placed = 0;
    longint unsigned candidate = 64'h1;
    foreach (fill[b, h, k]) fill[b][h][k] = 0;
    while (placed < 65_536) begin
      longint unsigned hash = rh_hash(hash_seed, candidate, 0, 0);
      int bank = rh_hash_bank(hash);
      int left = rh_hash_left(hash);
      int right = rh_hash_right(hash);
      int half = (fill[bank][1][right] < fill[bank][0][left]) ? 1 : 0;
      int bucket = half ? right : left;
      if (fill[bank][half][bucket] < 8) begin
        fill[bank][half][bucket]++;
        rh_keys_push(set, candidate, 0);
        placed++;
      end
      candidate++;
    end
    return set;
  endfunction

  task automatic test_table_capacity();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'hCAFE;
    int key = capacity_keys(hash_seed);
    side_t build = side_default(key);
    side_t probe = side_default(rh_keys_new());
    longint unsigned descriptor;
    engine_enable();
    setup_ring(0, 8);
    for (int i = 0; i < 200; i++) rh_keys_push(probe.key0, rh_keys_value(key, i * 300), 0);
    descriptor = post_build(0, build, hash_seed, 1'b1, 1'b0, CODE_SUCCESS);
    table_add(build, 1'b1);
    void'(post_probe(0, probe, hash_seed, JOIN_SEMI, 1'b0, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(2, 3_000_000);
    if (last_job_flags != 0) error($sformatf("flags %h on the build at capacity", last_job_flags));

    // One key more overflows, and a PROBE without scratch cannot recover
    void'(post_build(0, side_default(sequential_keys(1, 64'hFFFF_FFFF_FFFF_0000, 1)), hash_seed,
                     1'b0, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(1);
    if (last_job_flags[0] != 1'b1) error("no TABLE_OVERFLOW on the key past capacity");
    void'(post_probe(0, probe, hash_seed, JOIN_SEMI, 1'b1, 1'b0, CODE_SCRATCH, 0));
    doorbell(0);
    complete_jobs(1);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 15. HALF FILL
  // ==========================================================================
  task automatic test_half_fill();
    /*verilator no_inline_task*/
    side_t build = side_default(uniform_keys(32_768, seed * 7919));
    logic [63:0] rows_out;
    engine_enable();
    setup_ring(0, 8);
    void'(post_build(0, build, 64'(seed) * 31, 1'b1, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(1, 3_000_000);
    if (last_job_flags != 0) error($sformatf("flags %h at half fill", last_job_flags));

    // A long uniform build until the first overflow
    if (seed == 1) begin
      build = side_default(uniform_keys(65_536, 64'h5EED));
      void'(post_build(0, build, 64'h77, 1'b1, 1'b0, -1));
      doorbell(0);
      complete_jobs(1, 4_000_000);
      rows_out = rh_mem_read_u64(completion_order[$] + 16);
      if (last_job_flags[0] != 1'b1) error("no overflow in a build of 65,536 uniform keys");
      $display("MEASURE fill_at_first_overflow %0.3f", real'(rows_out) / 65_536.0);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // 16. PROBE RATE
  // ==========================================================================
  task automatic test_probe_rate();
    /*verilator no_inline_task*/
    int key = uniform_keys(32_768, 64'hABCD * 64'(seed));
    side_t probe = with_rowids(side_default(probe_keys_from(key, 32_768, 64)), 0);
    longint unsigned descriptor;
    longint unsigned column;
    int watch;
    real rate;
    engine_enable();
    setup_ring(0, 8);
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
    $display("MEASURE probe_rate %0.2f", rate);
    if (rate < 3.2) error($sformatf("probe rate %0.2f per cycle, target 3.2", rate));
    check_jobs_done();
  endtask

  // ==========================================================================
  // 17. RESETS
  // ==========================================================================
  // Software takes back the descriptors it posted on the rings in the mask. With clear_own
  // the OWN bits are cleared in memory as well.
  function automatic void revoke(bit [NUM_RINGS-1:0] rings, bit clear_own,
                                 bit close_buffers = 1'b0);
    /*verilator no_inline_task*/
    foreach (jobs[descriptor]) begin
      if (!jobs[descriptor].checked && rings[jobs[descriptor].ring]) begin
        u_monitor.revoke(descriptor);
        if (close_buffers) u_monitor.close_regions(descriptor);
        if (clear_own) rh_desc_unpost(descriptor);
        jobs[descriptor].revoked = 1'b1;
      end
    end
  endfunction

  function automatic int unsigned pending_jobs();
    /*verilator no_inline_task*/
    int unsigned total = 0;
    foreach (jobs[descriptor]) if (!jobs[descriptor].checked && !jobs[descriptor].revoked) total++;
    return total;
  endfunction

  task automatic start_traffic();
    /*verilator no_inline_task*/
    int key = domain_keys(3000, 2000, 0);
    setup_ring(0, 8);
    setup_ring(1, 8, 1'b1);
    setup_msi(0);
    setup_msi(1);
    join_pair(0, with_rowids(side_default(key), 0), side_default(probe_keys_from(key, 3000, 64)),
              JOIN_INNER, 64'h17, 1'b0);
    for (int i = 0; i < 6; i++) begin
      void'(post_job(1, OP_SORT, JOIN_INNER, new_param(i), 0, 0, 1'b1, 1'b0, 1'b0,
                     CODE_OVERFLOW));
    end
    doorbell(0);
    doorbell(1);
  endtask

  // Jobs that already completed are checked, then the rest are dropped.
  task automatic drain_checked();
    /*verilator no_inline_task*/
    while (completion_cursor < u_monitor.completions.size()) complete_jobs(1, 10);
  endtask

  task automatic restart_and_join(int unsigned ring);
    /*verilator no_inline_task*/
    int key = domain_keys(200, 100, 0);
    setup_ring(ring, 8);
    join_pair(ring, side_default(key), side_default(probe_keys_from(key, 200, 64)), JOIN_INNER,
              64'h18);
    complete_jobs(2);
  endtask

  task automatic test_reset_rst_n();
    /*verilator no_inline_task*/
    logic [31:0] data;
    engine_enable();
    start_traffic();
    wait_cycles(1500);
    drain_checked();
    revoke('1, 1'b1);
    apply_reset();
    completion_cursor = u_monitor.completions.size();
    rh_model_reset();

    // First access right after the release, then every register at its reset value
    axil_expect(REG_ID, ID_VALUE);
    axil_expect(REG_CONTROL, 0);
    axil_expect(REG_STATUS, 0, 32'h1F9);
    for (int r = 0; r < NUM_RINGS; r++) begin
      axil_expect(ring_reg(r, RING_BASE_LO), 0);
      axil_expect(ring_reg(r, RING_CONTROL), 0);
      axil_expect(ring_reg(r, RING_JOBS_DONE), 0);
      axil_expect(ring_reg(r, RING_IRQ_STATUS), 0);
      axil_expect(ring_reg(r, RING_MSI_CONTROL), 0);
    end
    if (irq_ring != 0) error("irq_ring set after rst_n");
    engine_enable();
    restart_and_join(2);
    check_jobs_done();
  endtask

  task automatic wait_soft_reset_end();
    /*verilator no_inline_task*/
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      axil_read(REG_STATUS, status);
      if (cycle - start > 200_000) begin
        error("SOFT_RESET_BUSY never cleared");
        return;
      end
    end while (status[STATUS_SOFT_RESET_BUSY]);
  endtask

  // One cycle of the check monitor's write channels, then its failure count against expected
  task automatic check_monitor_cycle(int unsigned expected, string step);
    /*verilator no_inline_task*/
    @(posedge clk);
    check_awvalid <= 1'b0;
    check_awready <= 1'b0;
    check_wvalid <= 1'b0;
    check_wready <= 1'b0;
    check_bvalid <= 1'b0;
    check_answer <= 1'b0;
    #1;
    if (u_monitor_check.failures != expected) begin
      error($sformatf("monitor check, %s: %0d failures, expected %0d", step,
                      u_monitor_check.failures, expected));
    end
  endtask

  // The soft reset write rules of the monitor on driven beats. What was presented in the answer
  // cycle and strobe-free beats pass, and a new data address or a beat with a strobe fails.
  task automatic test_monitor_soft_reset();
    /*verilator no_inline_task*/
    u_monitor_check.quiet = 1'b1;
    u_monitor_check.add_region(64'h9000, 64'h10000, 4096);
    u_monitor_check.post(64'h9000, 0);
    @(posedge clk);

    // Data address accepted before the answer
    check_awvalid <= 1'b1;
    check_awready <= 1'b1;
    check_awid <= 3'd1;
    check_awaddr <= 48'h10040;
    check_awlen <= 8'd0;
    check_monitor_cycle(0, "data address before the answer");

    // Answer cycle: its W beat and a second address are presented and not taken
    check_answer <= 1'b1;
    check_awvalid <= 1'b1;
    check_awid <= 3'd2;
    check_awaddr <= 48'h10000;
    check_awlen <= 8'd1;
    check_wvalid <= 1'b1;
    check_wstrb <= '1;
    check_monitor_cycle(0, "answer cycle");

    // Both are taken after the answer, the beat with its strobes
    check_awvalid <= 1'b1;
    check_awready <= 1'b1;
    check_wvalid <= 1'b1;
    check_wready <= 1'b1;
    check_wstrb <= '1;
    check_monitor_cycle(0, "address and beat presented in the answer cycle");

    // Beats of the held address: strobes off pass, one strobe fails
    check_wvalid <= 1'b1;
    check_wready <= 1'b1;
    check_wstrb <= '0;
    check_monitor_cycle(0, "beat with every strobe off");
    check_wvalid <= 1'b1;
    check_wready <= 1'b1;
    check_wstrb <= 64'h1;
    check_monitor_cycle(1, "beat with one strobe after the answer");

    // A new data address fails, a status line with every strobe off passes
    check_awvalid <= 1'b1;
    check_awready <= 1'b1;
    check_awid <= 3'd3;
    check_awaddr <= 48'h10080;
    check_awlen <= 8'd0;
    check_wvalid <= 1'b1;
    check_wready <= 1'b1;
    check_wstrb <= '0;
    check_monitor_cycle(2, "new data address after the answer");
    check_awvalid <= 1'b1;
    check_awready <= 1'b1;
    check_awid <= 3'd4;
    check_awaddr <= 48'h9000;
    check_awlen <= 8'd0;
    check_wvalid <= 1'b1;
    check_wready <= 1'b1;
    check_wstrb <= '0;
    check_monitor_cycle(2, "status line with every strobe off");

    // A status line with its strobes on fails as well
    check_awvalid <= 1'b1;
    check_awready <= 1'b1;
    check_awid <= 3'd5;
    check_awaddr <= 48'h9000;
    check_wvalid <= 1'b1;
    check_wready <= 1'b1;
    check_wstrb <= 64'hFFFF_FFFF;
    check_monitor_cycle(3, "status line with its strobes on");

    // Responses of every write, none of them a completion
    for (int id = 1; id <= 5; id++) begin
      check_bvalid <= 1'b1;
      check_bid <= 3'(id);
      check_monitor_cycle(3, $sformatf("response on ID %0d", id));
    end
    if (u_monitor_check.completions.size() != 0) error("a status line after the answer completed");
    if (u_monitor_check.writes.size() != 0) error("writes left in the check monitor");
    finish_test();
  endtask

  task automatic test_reset_soft();
    /*verilator no_inline_task*/
    logic [31:0] status;
    engine_enable();
    start_traffic();
    wait_until_writes();
    axil_write(REG_CONTROL, 32'h101);
    drain_checked();
    revoke('1, 1'b1, 1'b1);
    u_monitor.clear_causes();
    axil_read(REG_STATUS, status);
    if (!status[STATUS_SOFT_RESET_BUSY]) note("soft reset ended before STATUS was read");

    // Register writes are accepted meanwhile
    axil_write(ring_reg(3, RING_COALESCE), 32'h5);
    axil_expect(ring_reg(3, RING_COALESCE), 32'h5);
    wait_soft_reset_end();
    axil_expect(ring_reg(3, RING_COALESCE), 32'h5);
    axil_expect(REG_STATUS, 0, 32'h1 << STATUS_TABLE_HELD);
    rh_model_soft_reset();

    // Read-only ring state returns to its reset value, JOBS_DONE included
    for (int r = 0; r < NUM_RINGS; r++) begin
      axil_expect(ring_reg(r, RING_JOBS_DONE), 0);
      ring_good[r] = 0;
    end

    // Both rings start again from BASE
    ring_index[0] = 0;
    chain_tail[1] = ring_base[1];
    begin
      int key = domain_keys(200, 100, 0);
      join_pair(0, side_default(key), side_default(probe_keys_from(key, 200, 64)), JOIN_SEMI,
                64'h19);
      void'(post_job(1, OP_SORT, JOIN_INNER, new_param(1), 0, 0, 1'b1, 1'b0, 1'b0,
                     CODE_OVERFLOW));
      doorbell(1);
      complete_jobs(pending_jobs());
    end
    check_jobs_done();
  endtask

  task automatic wait_until_writes();
    /*verilator no_inline_task*/
    int unsigned initial_bursts = u_monitor.data_write_bursts;
    longint unsigned start = cycle;
    while (u_monitor.data_write_bursts < initial_bursts + 3 && cycle - start < 100_000) @(posedge clk);
    if (u_monitor.data_write_bursts < initial_bursts + 3) error("the PROBE wrote no output");
  endtask

  task automatic wait_ring_reset_end(int unsigned ring);
    /*verilator no_inline_task*/
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      axil_read(ring_reg(ring, RING_STATUS), status);
      if (cycle - start > 200_000) begin
        error($sformatf("ring %0d RESET_BUSY never cleared", ring));
        return;
      end
    end while (status[RING_RESET_BUSY]);
  endtask

  task automatic test_reset_ring();
    /*verilator no_inline_task*/
    logic [31:0] status;
    int key = domain_keys(200, 100, 0);
    engine_enable();
    start_traffic();
    axil_write(ring_reg(0, RING_COALESCE), 32'h3);
    wait_until_writes();
    axil_write(ring_reg(0, RING_CONTROL), 32'h5);
    note("ring 0 reset written");
    drain_checked();
    revoke(8'h01, 1'b1);
    u_monitor.msi_causes[0] = 0;

    // Software reposts at once, and register writes are ignored while busy
    ring_index[0] = 0;
    join_pair(0, side_default(key), side_default(probe_keys_from(key, 200, 64)), JOIN_INNER,
              64'h1A, 1'b0);
    axil_read(ring_reg(0, RING_STATUS), status);
    if (!status[RING_RESET_BUSY]) begin
      error($sformatf("RESET_BUSY clear with the aborted job's transactions outstanding, %h",
                      status));
    end
    axil_write(ring_reg(0, RING_COALESCE), 32'h9);
    axil_read(ring_reg(0, RING_STATUS), status);
    if (status[RING_RESET_BUSY]) axil_expect(ring_reg(0, RING_COALESCE), 32'h3);
    wait_ring_reset_end(0);

    // The ring reset cleared ENABLE; software enables the ring once it has reposted
    axil_expect(ring_reg(0, RING_CONTROL), 32'h0, 32'h7);
    axil_write(ring_reg(0, RING_CONTROL), 32'h1);
    doorbell(0);
    rh_model_ring_reset(0);
    axil_expect(ring_reg(0, RING_CONTROL), 32'h1, 32'h7);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 0);
    complete_jobs(pending_jobs());
    check_jobs_done();
  endtask

  task automatic test_reset_ring_prefetch();
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    longint unsigned start = cycle;
    engine_enable();
    setup_ring(2, 4);
    setup_ring(3, 4);
    descriptor = post_job(2, OP_SORT, JOIN_INNER, new_param(1), 0, 0);
    doorbell(2);
    while (!u_mem.read_in_flight(descriptor) && cycle - start < 10_000) @(posedge clk);
    if (!u_mem.read_in_flight(descriptor)) error("descriptor read never seen");
    axil_write(ring_reg(2, RING_CONTROL), 32'h5);

    // OWN stays set in memory, so only the reset can keep the stale copy from running
    revoke(8'h04, 1'b0);
    wait_ring_reset_end(2);

    // The discarded copy must not run, and the reposted job runs once
    ring_index[2] = 0;
    axil_expect(ring_reg(2, RING_CONTROL), 32'h0, 32'h7);
    void'(post_job(2, OP_SORT, JOIN_INNER, new_param(2), 0, 0, 1'b0, 1'b0, 1'b0,
                   CODE_OVERFLOW));
    axil_write(ring_reg(2, RING_CONTROL), 32'h1);
    doorbell(2);
    complete_jobs(1);
    wait_cycles(3000);
    if (u_monitor.status_count[2] != 1) error("ring 2 wrote more than one status");
    check_jobs_done();
  endtask

  // ==========================================================================
  // 18. INTERRUPTS
  // ==========================================================================
  // A small BUILD with NEW succeeds; opcode 0 fails with DESC_ERROR.
  task automatic one_job(int unsigned ring, bit ioc, bit fail = 1'b0);
    /*verilator no_inline_task*/
    if (fail) begin
      void'(post_job(ring, 0, JOIN_INNER, new_param(1), 0, 0, ioc, 1'b0, 1'b0, CODE_DESC_ERROR));
    end else begin
      void'(post_build(ring, side_default(domain_keys(10, 10, 0)), 64'h1, 1'b1, ioc,
                       CODE_SUCCESS));
    end
    doorbell(ring);
    complete_jobs(1);
    wait_cycles(20);
  endtask

  task automatic expect_msis(int unsigned ring, int unsigned count);
    /*verilator no_inline_task*/
    wait_cycles(400);
    if (u_monitor.msi_count[ring] != count) begin
      error($sformatf("ring %0d sent %0d MSIs, expected %0d", ring, u_monitor.msi_count[ring],
                      count));
    end
  endtask

  task automatic test_interrupts();
    /*verilator no_inline_task*/
    longint unsigned start;
    longint unsigned descriptor;
    engine_enable();
    setup_ring(0, 32);
    setup_msi(0);

    // IOC
    one_job(0, 1'b1);
    if (!irq_ring[0]) error("irq_ring[0] low after an IOC completion");
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h1);
    axil_expect(REG_IRQ_SUMMARY, 32'h1, 32'h1FF);
    expect_msis(0, 1);
    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h1);
    wait_cycles(4);
    if (irq_ring[0]) error("irq_ring[0] high after W1C");
    expect_msis(0, 1);

    // Coalescing count of three
    axil_write(ring_reg(0, RING_COALESCE), 32'h3);
    one_job(0, 1'b0);
    one_job(0, 1'b0);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h0);
    one_job(0, 1'b0);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h1);
    expect_msis(0, 2);
    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h1);

    // Coalescing watchdog
    axil_write(ring_reg(0, RING_COALESCE), 32'h8);
    axil_write(ring_reg(0, RING_WATCHDOG), 32'd600);
    one_job(0, 1'b0);
    start = cycle;
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h0);
    while (!irq_ring[0] && cycle - start < 3000) @(posedge clk);
    if (!irq_ring[0]) error("the coalescing watchdog never flagged the completion");
    else if (cycle - start < 500) error($sformatf("watchdog fired after %0d cycles", cycle - start));
    expect_msis(0, 3);
    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h1);
    axil_write(ring_reg(0, RING_WATCHDOG), 32'd0);
    axil_write(ring_reg(0, RING_COALESCE), 32'd0);

    // Masked flag, then unmasked
    axil_write(ring_reg(0, RING_IRQ_MASK), 32'h0);
    one_job(0, 1'b1);
    if (irq_ring[0]) error("irq_ring[0] high with the flag masked");
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h1);
    expect_msis(0, 3);
    axil_write(ring_reg(0, RING_IRQ_MASK), 32'h3);
    wait_cycles(4);
    if (!irq_ring[0]) error("irq_ring[0] low after unmasking a set flag");
    expect_msis(0, 4);

    // ERROR and COMPLETION both set, a W1C of COMPLETION re-fires the MSI
    one_job(0, 1'b1, 1'b1);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h3);
    expect_msis(0, 4);
    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h1);
    expect_msis(0, 5);
    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h2);
    expect_msis(0, 5);
    if (irq_ring[0]) error("irq_ring[0] high with both flags clear");

    // A clear racing the set of COMPLETION: the set must win
    descriptor = post_build(0, side_default(domain_keys(10, 10, 0)), 64'h1, 1'b1, 1'b1,
                            CODE_SUCCESS);
    doorbell(0);
    while (!status_done(descriptor)) axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h1);
    complete_jobs(1);
    wait_cycles(4);
    if (axil_last_accept_time <= completion_b_time(descriptor) && !irq_ring[0]) begin
      error("a W1C no later than the status response cleared COMPLETION");
    end
    if (axil_last_accept_time > completion_b_time(descriptor)) begin
      note("the last W1C landed after the status response, so the race was not hit");
    end
    check_jobs_done();
  endtask

  function automatic longint unsigned completion_b_time(longint unsigned descriptor);
    /*verilator no_inline_task*/
    foreach (u_monitor.completions[i]) begin
      if (u_monitor.completions[i].address == descriptor) return u_monitor.completions[i].stamp;
    end
    return 0;
  endfunction

  // ==========================================================================
  // 19. REGISTERS
  // ==========================================================================
  task automatic rw_check(logic [15:0] address, logic [31:0] mask);
    /*verilator no_inline_task*/
    axil_write(address, 32'hFFFF_FFFF);
    axil_expect(address, mask);
    axil_write(address, 32'h0);
    axil_expect(address, 32'h0);
  endtask

  task automatic test_registers();
    /*verilator no_inline_task*/
    logic [15:0] unmapped[7] = '{16'h0014, 16'h00FC, 16'h0124, 16'h0800, 16'h1054, 16'h1400,
                                 16'hFFFC};
    logic [31:0] data;

    // Reset values
    axil_expect(REG_ID, ID_VALUE);
    axil_expect(REG_CAPABILITIES, {16'h0510, 8'(rh_model_opcodes()), 8'h07});
    axil_expect(REG_CONTROL, 0);
    axil_expect(REG_STATUS, 0, 32'h1F9);
    axil_expect(REG_IRQ_SUMMARY, 0);
    for (int offset = 'h100; offset <= 'h120; offset += 4) axil_expect(16'(offset), 0);
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int offset = 0; offset <= 'h50; offset += 4) begin
        if (offset == 'h18) axil_expect(ring_reg(r, 16'(offset)), 0, 32'h15);
        else axil_expect(ring_reg(r, 16'(offset)), 0);
      end
    end

    // Read-write fields and reserved bits
    rw_check(ring_reg(5, RING_BASE_LO), 32'hFFFF_FFC0);
    rw_check(ring_reg(5, RING_BASE_HI), 32'h0000_FFFF);
    rw_check(ring_reg(5, RING_COUNT), 32'h0000_FFFF);
    rw_check(ring_reg(5, RING_MODE), 32'h0000_1F01);
    rw_check(ring_reg(5, RING_IRQ_MASK), 32'h3);
    rw_check(ring_reg(5, RING_COALESCE), 32'hFF);
    rw_check(ring_reg(5, RING_WATCHDOG), 32'hFFFF_FFFF);
    rw_check(ring_reg(5, RING_MSI_ADDR_LO), 32'hFFFF_FFFC);
    rw_check(ring_reg(5, RING_MSI_ADDR_HI), 32'h0000_FFFF);
    rw_check(ring_reg(5, RING_MSI_DATA), 32'hFFFF_FFFF);
    rw_check(ring_reg(5, RING_MSI_CONTROL), 32'h1);
    rw_check(REG_RAS_IRQ_MASK, 32'h3);
    rw_check(REG_SCRUB_CONTROL, 32'hFFFF_0001);
    axil_write(REG_CONTROL, 32'h3);
    axil_expect(REG_CONTROL, 32'h3);
    axil_write(REG_CONTROL, 32'h0);
    axil_write(REG_INJECT, 32'h50);
    axil_expect(REG_INJECT, 32'h50);
    axil_write(REG_INJECT, 32'h0);

    // Byte strobes
    axil_write(ring_reg(6, RING_MSI_DATA), 32'h1122_3344);
    axil_write(ring_reg(6, RING_MSI_DATA), 32'hAABB_CCDD, 4'b0101);
    axil_expect(ring_reg(6, RING_MSI_DATA), 32'h11BB_33DD);

    // Read-only, write-only and W1S registers
    axil_write(REG_ID, 32'h0);
    axil_expect(REG_ID, ID_VALUE);
    axil_write(REG_CAPABILITIES, 32'h0);
    axil_expect(REG_CAPABILITIES, {16'h0510, 8'(rh_model_opcodes()), 8'h07});
    axil_write(ring_reg(1, RING_JOBS_DONE), 32'h55);
    axil_expect(ring_reg(1, RING_JOBS_DONE), 0);
    axil_write(ring_reg(1, RING_HEAD), 32'h55);
    axil_expect(ring_reg(1, RING_HEAD), 0);
    axil_write(ring_reg(1, RING_DOORBELL), 32'h1);
    axil_expect(ring_reg(1, RING_DOORBELL), 0);
    axil_write(REG_RAS_CLEAR, 32'h1);
    axil_expect(REG_RAS_CLEAR, 0);
    axil_write(ring_reg(1, RING_IRQ_STATUS), 32'h3);
    axil_expect(ring_reg(1, RING_IRQ_STATUS), 0);

    // Unmapped addresses
    foreach (unmapped[i]) begin
      axil_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, SLVERR);
      axil_read(unmapped[i], data, SLVERR);
      if (data != 0) error($sformatf("unmapped read of %h returned %h", unmapped[i], data));
    end
  endtask

  // ==========================================================================
  // 20. UNSUPPORTED OPCODES
  // ==========================================================================
  // The model decides every opcode that CAPABILITIES lists. The others complete with
  // UNSUPPORTED, and so does a BUILD without NEW on a table marked for recovery.
  task automatic test_unsupported_opcodes();
    /*verilator no_inline_task*/
    int opcodes[4] = '{OP_FILTER, OP_PARTITION, OP_SORT, OP_SMJ};
    longint unsigned descriptors[4];
    logic [31:0] capabilities;
    side_t overflow = side_default(rh_keys_new());
    engine_enable();
    setup_ring(0, 8);
    setup_ring(1, 8);
    axil_read(REG_CAPABILITIES, capabilities);
    if (capabilities[15:8] != 8'(rh_model_opcodes())) begin
      error($sformatf("CAPABILITIES lists opcodes %h, not %h", capabilities[15:8], 8'(rh_model_opcodes())));
    end

    foreach (opcodes[i]) begin
      side_t side = side_default(domain_keys(100, 50, 0));
      longint unsigned param = new_param(64'h1234);
      longint unsigned output_address = allocate(65_536);
      longint unsigned table_address = allocate(512);
      longint unsigned scratch = allocate(16_384);
      longint unsigned config_bits = place_side_a(param, side);
      if (opcodes[i] == OP_PARTITION) config_bits |= rh_config_field("FANOUT_LOG2", 4);
      if (opcodes[i] == OP_SMJ) begin
        longint unsigned bytes;
        longint unsigned column = place_column(domain_keys(100, 50, 0), 64, 1'b0, 512, bytes);
        rh_param_set_column(param, 1, 0, column, bytes);
      end
      rh_param_set_config(param, config_bits);
      rh_param_set_output(param, 1, table_address, 512);
      rh_param_set_output(param, 3, scratch, 16_384);
      descriptors[i] = post_job(0, opcodes[i], JOIN_INNER, param, output_address, 65_536);
      u_monitor.add_region(descriptors[i], output_address, 65_536);
      u_monitor.add_region(descriptors[i], table_address, 512);
      u_monitor.add_region(descriptors[i], scratch, 16_384);
    end
    doorbell(0);
    complete_jobs(4);
    // An opcode left out of CAPABILITIES completes with UNSUPPORTED
    foreach (descriptors[i]) begin
      int unsigned status_word = rh_desc_status_word(descriptors[i]);
      bit listed = capabilities[8+opcodes[i]];
      if (listed && status_word[7:0] == CODE_UNSUPPORTED) begin
        error($sformatf("opcode %0d completed UNSUPPORTED", opcodes[i]));
      end
      if (!listed && status_word[7:0] != CODE_UNSUPPORTED) begin
        error($sformatf("opcode %0d completed %h, not UNSUPPORTED", opcodes[i], status_word[7:0]));
      end
    end

    // Seventeen keys for one pair of buckets overflow and mark the table for recovery
    if (rh_keys_gen_targeted(overflow.key0, 17, 64'h5EED, 64, 0, 3, 10, 20, 64'h1) != 17) begin
      error("no 17 keys found for one pair of buckets");
    end
    void'(post_build(1, overflow, 64'h5EED, 1'b1, 1'b0, CODE_SUCCESS));
    doorbell(1);
    complete_jobs(1);
    if (last_job_flags[0] != 1'b1) error("no TABLE_OVERFLOW on the seventeenth key");
    axil_expect(REG_STATUS, 32'h100, 32'h100);

    // RELEASE still frees the table, whatever the outcome
    // A BUILD without NEW is refused, and a PROBE without scratch fails recovery
    void'(post_build(1, overflow, 64'h5EED, 1'b0, 1'b0, CODE_UNSUPPORTED));
    void'(post_probe(1, overflow, 64'h5EED, JOIN_INNER, 1'b0, 1'b0, CODE_SCRATCH));
    void'(post_probe(1, overflow, 64'h5EED, JOIN_SEMI, 1'b1, 1'b0));
    doorbell(1);
    complete_jobs(3);
    axil_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_TABLE_HELD);

    // Another ring takes a new table
    begin
      int key = domain_keys(100, 50, 0);
      join_pair(0, side_default(key), side_default(probe_keys_from(key, 80, 64)), JOIN_INNER,
                64'h77);
      complete_jobs(2);
    end
    poll_jobs_done(0, 6);
    check_jobs_done();
  endtask

  task automatic run_test(string name);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 1;
    case (name)
      "build_probe_inner": fork test_build_probe(JOIN_INNER); join
      "build_probe_semi": fork test_build_probe(JOIN_SEMI); join
      "build_probe_anti": fork test_build_probe(JOIN_ANTI); join
      "heavy_duplicates": fork test_heavy_duplicates(); join
      "duplicates_several_keys": fork test_duplicates_several_keys(); join
      "multi_ring": fork test_multi_ring(); join
      "wrr_weights": fork test_wrr_weights(); join
      "small_rings": fork test_small_rings(); join
      "wrap_not_owned": fork test_wrap_not_owned(); join
      "doorbell_race": fork test_doorbell_race(); join
      "last_job_other_busy": fork test_last_job_other_busy(); join
      "slverr_last_beat": fork test_slverr_last_beat(); join
      "decerr_read": fork test_decerr_read(); join
      "bresp_error": fork test_bresp_error(); join
      "param_read_error": fork test_param_read_error(); join
      "desc_read_error": fork test_desc_read_error(); join
      "status_write_error": fork test_status_write_error(); join
      "page_errors": fork test_page_errors(); join
      "build_fail_then_probe": fork test_build_fail_then_probe(); join
      "ecc_double_bit": fork test_ecc_double_bit(); join
      "table_capacity": fork test_table_capacity(); join
      "half_fill": fork test_half_fill(); join
      "probe_rate": fork test_probe_rate(); join
      "reset_rst_n": fork test_reset_rst_n(); join
      "reset_soft": fork test_reset_soft(); join
      "monitor_soft_reset": fork test_monitor_soft_reset(); join
      "reset_ring": fork test_reset_ring(); join
      "reset_ring_prefetch": fork test_reset_ring_prefetch(); join
      "interrupts": fork test_interrupts(); join
      "registers": fork test_registers(); join
      "unsupported_opcodes": fork test_unsupported_opcodes(); join
      default: error($sformatf("unknown test %s", name));
    endcase
  endtask

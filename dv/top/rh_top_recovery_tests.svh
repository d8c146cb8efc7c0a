  // ==========================================================================
  // RECOVERY: HELPERS
  // ==========================================================================
  localparam int FLAG_TABLE_OVERFLOW = 8'h01;
  localparam int FLAG_RECOVERED = 8'h02;
  localparam int FLAG_SMJ_FALLBACK = 8'h08;
  localparam int UNIT_RECOVERY = 9;
  localparam int unsigned STATUS_TABLE_RECOVERY = 8;
  localparam logic [31:0] STATUS_TABLE_BITS = 32'h1F8;
  localparam longint unsigned RECOVERY_FIXED = 16_384;

  int unsigned     recovery_build_rows = 0;  // rows read by the BUILDs since NEW
  longint unsigned recovery_scratch_base[longint unsigned];
  longint unsigned recovery_scratch_bytes[longint unsigned];

  // Scratch that recovery needs for the saved BUILDs and this probe side
  function automatic longint unsigned recovery_need(side_t probe);
    /*verilator no_inline_task*/
    longint unsigned record_size = (probe.key1 >= 0) ? 24 : 16;
    return 8 * (64'(recovery_build_rows) + 64'(rh_keys_count(probe.key0))) * (record_size + 1) +
        RECOVERY_FIXED;
  endfunction

  function automatic longint unsigned recovery_build(int unsigned ring, side_t side,
                                                     longint unsigned hash_seed, bit new_table);
    /*verilator no_inline_task*/
    if (new_table) recovery_build_rows = 0;
    recovery_build_rows += rh_keys_count(side.key0);
    table_add(side, new_table);
    return post_build(ring, side, hash_seed, new_table, 1'b0, CODE_SUCCESS);
  endfunction

  // PROBE with its own scratch region, scratch_delta bytes off the bound and output 0
  // output_short bytes under the join result.
  function automatic longint unsigned recovery_probe(int unsigned ring, side_t side,
                                                     longint unsigned hash_seed, int join_kind,
                                                     int expect_code = CODE_SUCCESS,
                                                     bit release_table = 1'b0,
                                                     longint signed scratch_delta = 0,
                                                     longint unsigned output_short = 0,
                                                     longint unsigned output_align = 64);
    /*verilator no_inline_task*/
    longint unsigned param = new_param(hash_seed);
    longint unsigned bytes = probe_bytes(side, join_kind) - output_short;
    longint unsigned output_address = allocate(bytes == 0 ? 64 : bytes, output_align);
    longint unsigned scratch_bytes = 64'(longint'(recovery_need(side)) + scratch_delta);
    longint unsigned scratch = allocate(scratch_bytes);
    longint unsigned descriptor;
    rh_param_set_config(param, place_side_a(param, side));
    rh_param_set_output(param, 3, scratch, scratch_bytes);
    rh_mem_fill(output_address, (bytes + 63) & ~64'h3F, 8'hA5);
    descriptor = post_job(ring, OP_PROBE, join_kind, param, output_address, bytes, 1'b0, 1'b0,
                          release_table, expect_code);
    u_monitor.add_region(descriptor, scratch, scratch_bytes);
    recovery_scratch_base[descriptor] = scratch;
    recovery_scratch_bytes[descriptor] = scratch_bytes;
    return descriptor;
  endfunction

  function automatic longint unsigned split_field(longint unsigned hash_seed,
                                                  longint unsigned key0, longint unsigned key1,
                                                  bit two_keys, int depth);
    /*verilator no_inline_task*/
    longint unsigned hash = rh_hash(hash_seed, key0, key1, two_keys);
    return (hash >> (32 + 4 * (depth - 1))) & 64'hF;
  endfunction

  // A key of first's bank whose sub-partition path matches first's above depth and parts at it
  function automatic longint unsigned parting_key(longint unsigned hash_seed,
                                                  longint unsigned first, int depth);
    /*verilator no_inline_task*/
    int bank = rh_hash_bank(rh_hash(hash_seed, first, 0, 0));
    for (longint unsigned candidate = first + 1; candidate < first + 64'd10_000_000; candidate++)
    begin
      bit same = rh_hash_bank(rh_hash(hash_seed, candidate, 0, 0)) == bank;
      for (int level = 1; level < depth && same; level++) begin
        same = split_field(hash_seed, candidate, 0, 1'b0, level) ==
            split_field(hash_seed, first, 0, 1'b0, level);
      end
      if (same && split_field(hash_seed, candidate, 0, 1'b0, depth) !=
                  split_field(hash_seed, first, 0, 1'b0, depth)) begin
        return candidate;
      end
    end
    error($sformatf("no key parts from %h at depth %0d", first, depth));
    return first;
  endfunction

  // True when the key's split path follows heavy's down to depth, or leaves it for a
  // neighbouring sub-partition at some level
  function automatic bit near_path(longint unsigned hash_seed, longint unsigned key,
                                   longint unsigned heavy, int depth);
    /*verilator no_inline_task*/
    for (int level = 1; level <= depth; level++) begin
      longint unsigned field = split_field(hash_seed, key, 0, 1'b0, level);
      longint unsigned path = split_field(hash_seed, heavy, 0, 1'b0, level);
      if (field != path) return ((field - path) & 64'hF) == 1 || ((path - field) & 64'hF) == 1;
    end
    return 1'b1;
  endfunction

  // Probe keys drawn as probe_keys_from draws them, kept only on a path near heavy's. Every
  // sub-partition with probe rows is built and probed, so each level then joins two or three
  // of them besides the one that splits again, instead of all sixteen.
  function automatic int near_probe_keys(int build, int count, longint unsigned hash_seed,
                                         longint unsigned heavy, int depth);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    int build_count = rh_keys_count(build);
    while (rh_keys_count(set) < count) begin
      int pick = int'(next_random() % build_count);
      bit from_build = next_random() % 2 == 0;
      longint unsigned key = from_build ? rh_keys_value(build, pick) : next_random64();
      bit is_null = from_build && rh_keys_is_null(build, pick) != 0;
      if (near_path(hash_seed, is_null ? 64'h0 : key, heavy, depth)) begin
        rh_keys_push(set, key, is_null);
      end
    end
    return set;
  endfunction

  function automatic void push_copies(int set, longint unsigned key, int unsigned copies);
    /*verilator no_inline_task*/
    for (int unsigned i = 0; i < copies; i++) rh_keys_push(set, key, 0);
  endfunction

  // The status flags of the last completion, and the table bits of STATUS against the model
  task automatic expect_recovered(int flags);
    /*verilator no_inline_task*/
    if (last_job_id_code == CODE_SUCCESS && last_job_flags != flags) begin
      error($sformatf("recovered PROBE flags %h, expected %h", last_job_flags, flags));
    end
    axil_expect(REG_STATUS, rh_model_global_status_table(), STATUS_TABLE_BITS);
  endtask

  task automatic expect_depth(int depth, bit fallback);
    /*verilator no_inline_task*/
    if (rh_model_recovery_depth() != depth || rh_model_recovery_fallback() != int'(fallback)) begin
      error($sformatf("the model's recovery reached depth %0d (fallback %0d), the run aims at %0d",
                      rh_model_recovery_depth(), rh_model_recovery_fallback(), depth));
    end
  endtask

  // Seventeen keys for one bucket pair overflow the second of two BUILDs, among random keys
  // with duplicates and nulls. Returns a side holding the keys of both, to draw probes from.
  function automatic side_t bucket_overflow_builds(int unsigned ring, longint unsigned hash_seed,
                                                   int unsigned rows);
    /*verilator no_inline_task*/
    int targeted = rh_keys_new();
    int first = domain_keys(rows, rows / 2, 64'h100_0000);
    int second = domain_keys(rows / 2, rows / 4, 64'h200_0000);
    int both = rh_keys_new();
    side_t side;
    if (rh_keys_gen_targeted(targeted, 17, hash_seed, 64, 0, 5, 33, 200, 64'(seed)) != 17) begin
      error("no 17 keys found for one bucket pair");
    end
    rh_keys_set_nulls(first, 50, 64'(seed) + 1);
    side = with_rowids(side_default(first), 64'h1_0000);
    side.nulls = 1'b1;
    side.rows_per_page = 97;
    void'(recovery_build(ring, side, hash_seed, 1'b1));
    rh_keys_append(second, targeted);
    rh_keys_append(second, targeted);
    side = with_rowids(side_default(second), 64'h9_0000);
    void'(recovery_build(ring, side, hash_seed, 1'b0));
    rh_keys_append(both, first);
    rh_keys_append(both, second);
    return side_default(both);
  endfunction

  // Probe keys from both BUILDs, misses and nulls. With a hash seed, only keys near the first
  // build key's depth-1 sub-partition are kept.
  function automatic side_t recovery_probe_side(side_t build, int unsigned rows, bit records,
                                                longint unsigned rowid_start,
                                                longint unsigned near_seed = 0);
    /*verilator no_inline_task*/
    side_t probe = side_default(near_seed == 0 ? probe_keys_from(build.key0, rows, 64) :
                                near_probe_keys(build.key0, rows, near_seed,
                                                rh_keys_value(build.key0, 0), 1));
    rh_keys_set_nulls(probe.key0, 60, next_random64());
    if (records) begin
      probe.records = 1'b1;
      probe.record_nulls = 1'b1;
      probe.rowid = sequential_keys(rows, rowid_start, 7);
    end else begin
      probe = with_rowids(probe, rowid_start);
      probe.nulls = 1'b1;
      probe.rows_per_page = 61;
    end
    return probe;
  endfunction

  // ==========================================================================
  // RECOVERY: JOINS
  // ==========================================================================
  // A bucket overflow over two BUILDs, probed from pages and from records, then three pairs of
  // two keys whose duplicates overflow one bank and part at depth 1.
  task automatic test_recovery_join(int join_kind);
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h7EC0_0000 + 64'(join_kind);
    side_t build;
    side_t probe;
    engine_enable();
    setup_ring(0, 16);
    setup_msi(0);

    build = bucket_overflow_builds(0, hash_seed, 600);
    doorbell(0);
    complete_jobs(2);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on the second BUILD");
    axil_expect(REG_STATUS, 32'h100, 32'h180);
    for (int records = 0; records < 2; records++) begin
      probe = recovery_probe_side(build, 300, records, 64'h50_0000 + 64'(records) * 1000);
      void'(recovery_probe(0, probe, hash_seed, join_kind, CODE_SUCCESS, records == 1));
      doorbell(0);
      complete_jobs(1, 1_000_000);
      expect_recovered(FLAG_RECOVERED);
      expect_depth(1, 1'b0);
    end

    // Two keys in records with null arrays
    begin
      int key0 = rh_keys_new();
      int key1 = rh_keys_new();
      int pairs = 0;
      int bank = -1;
      longint unsigned fields = 0;
      for (longint unsigned candidate = 1; pairs < 3; candidate++) begin
        longint unsigned hash = rh_hash(hash_seed, candidate, 64'h77, 1'b1);
        longint unsigned field = split_field(hash_seed, candidate, 64'h77, 1'b1, 1);
        if ((bank < 0 || rh_hash_bank(hash) == bank) && !fields[field]) begin
          bank = rh_hash_bank(hash);
          fields[field] = 1'b1;
          push_copies(key0, candidate, 800);
          push_copies(key1, 64'h77, 800);
          pairs++;
        end
      end
      rh_keys_append(key0, domain_keys(200, 50, 64'h5000));
      rh_keys_append(key1, domain_keys(200, 3, 64'h77));
      rh_keys_shuffle(key0, 64'(seed));
      rh_keys_shuffle(key1, 64'(seed));
      rh_keys_set_nulls(key1, 30, 64'(seed) + 2);
      build = side_default(key0);
      build.key1 = key1;
      build.records = 1'b1;
      build.record_nulls = 1'b1;
      build.rowid = sequential_keys(rh_keys_count(key0), 64'h7_0000, 1);
      void'(recovery_build(0, build, hash_seed, 1'b1));
      doorbell(0);
      complete_jobs(1);
      if (!last_job_flags[0]) error("no TABLE_OVERFLOW on the two-key BUILD");
      probe = side_default(rh_keys_new());
      probe.key1 = rh_keys_new();
      for (int i = 0; i < 120; i++) begin
        int pick = int'(next_random() % rh_keys_count(key0));
        bit miss = next_random() % 5 == 0;
        rh_keys_push(probe.key0, rh_keys_value(key0, pick), 0);
        rh_keys_push(probe.key1, miss ? 64'h78 : rh_keys_value(key1, pick),
                     rh_keys_is_null(key1, pick));
      end
      probe.records = 1'b1;
      probe.record_nulls = 1'b1;
      probe.rowid = sequential_keys(120, 64'h8_0000, 3);
      void'(recovery_probe(0, probe, hash_seed, join_kind, CODE_SUCCESS, 1'b1));
      doorbell(0);
      complete_jobs(1, 1_000_000);
      expect_recovered(FLAG_RECOVERED);
      expect_depth(1, 1'b0);
    end
    check_jobs_done();
  endtask

  // Keys of first's bank whose split path matches first's above depth, counted up from first
  function automatic int path_keys(longint unsigned hash_seed, longint unsigned first, int depth,
                                   int count);
    /*verilator no_inline_task*/
    int bank = rh_hash_bank(rh_hash(hash_seed, first, 0, 0));
    int set = rh_keys_new();
    for (longint unsigned candidate = first; rh_keys_count(set) < count; candidate++) begin
      bit same = rh_hash_bank(rh_hash(hash_seed, candidate, 0, 0)) == bank;
      for (int level = 1; level < depth && same; level++) begin
        same = split_field(hash_seed, candidate, 0, 1'b0, level) ==
            split_field(hash_seed, first, 0, 1'b0, level);
      end
      if (same) rh_keys_push(set, candidate, 0);
    end
    return set;
  endfunction

  // 530 keys of one bank, two copies each, share the path down to the depth above. A key's
  // first duplicate takes an overflow chunk of its own, so together they need more than the
  // bank's 512 chunks, and exactly one sub-partition per level overflows again until they spread
  // over the sub-partitions at depth. Two keys of 1,100 and 1,000 copies reach the same depths,
  // but made each recovering PROBE about 100,000 cycles long.
  task automatic test_recovery_depth(int depth);
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'hDEE9_0000 + 64'(depth);
    longint unsigned first = 64'h1234_5678_0000 + 64'(seed);
    int path = path_keys(hash_seed, first, depth, 530);
    int key = rh_keys_new();
    side_t build;
    side_t probe = side_default(rh_keys_new());
    int joins[3] = '{JOIN_INNER, JOIN_ANTI, JOIN_SEMI};
    engine_enable();
    setup_ring(0, 16);
    rh_keys_append(key, path);
    rh_keys_append(key, path);
    rh_keys_append(key, domain_keys(400, 300, 64'h9000));
    rh_keys_shuffle(key, 64'(seed) + 5);
    build = with_rowids(side_default(key), 64'h40_0000);
    build.rows_per_page = 300;
    void'(recovery_build(0, build, hash_seed, 1'b1));
    doorbell(0);
    complete_jobs(1);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on the BUILD of one bank's duplicates");

    rh_keys_append(probe.key0, near_probe_keys(key, 120, hash_seed, first, depth));
    rh_keys_shuffle(probe.key0, 64'(seed) + 6);
    rh_keys_set_nulls(probe.key0, 40, 64'(seed) + 7);
    probe = with_rowids(probe, 64'h60_0000);
    probe.nulls = 1'b1;
    foreach (joins[j]) begin
      void'(recovery_probe(0, probe, hash_seed, joins[j], CODE_SUCCESS, j == 2));
      doorbell(0);
      complete_jobs(1, 1_000_000);
      expect_recovered(FLAG_RECOVERED);
      expect_depth(depth, 1'b0);
    end
    check_jobs_done();
  endtask

  // Every build key equal (all ones, against the merge sentinels), more rows than a bank's
  // overflow region holds, so each depth overflows again and depth 3 falls back to sort-merge.
  task automatic test_recovery_smj_fallback();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h5A1E;
    longint unsigned all_ones = '1;
    int key = rh_keys_new();
    side_t build;
    side_t probe = side_default(rh_keys_new());
    int joins[3] = '{JOIN_INNER, JOIN_SEMI, JOIN_ANTI};
    engine_enable();
    setup_ring(0, 16);
    push_copies(key, all_ones, 2100);
    build = with_rowids(side_default(key), 64'h3000);
    build.rowid = sequential_keys(2100, 64'h9_0000, 64'hFFFF_FFFF_FFFF_FFFD);
    void'(recovery_build(0, build, hash_seed, 1'b1));
    doorbell(0);
    complete_jobs(1);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on 2,100 equal keys");

    // Probe rows of the same key in descending row identifier order, nulls and misses
    for (int i = 0; i < 24; i++) rh_keys_push(probe.key0, all_ones, 0);
    for (int i = 0; i < 4; i++) rh_keys_push(probe.key0, 0, 1);
    rh_keys_push(probe.key0, 0, 0);
    rh_keys_push(probe.key0, all_ones - 1, 0);
    probe.rowid = sequential_keys(30, 64'h100, 64'hFFFF_FFFF_FFFF_FFFF);
    probe.nulls = 1'b1;
    foreach (joins[j]) begin
      void'(recovery_probe(0, probe, hash_seed, joins[j], CODE_SUCCESS, j == 2));
      doorbell(0);
      complete_jobs(1, 2_000_000);
      expect_recovered(FLAG_RECOVERED | FLAG_SMJ_FALLBACK);
      expect_depth(3, 1'b1);
    end
    check_jobs_done();
  endtask

  // One random key 2,100 times among keys of other sub-partitions, probed from records with a
  // null array, for one join type per run.
  task automatic test_recovery_smj_fallback_join(int join_kind);
    longint unsigned hash_seed = 64'h5A1F + 64'(join_kind);
    longint unsigned heavy = next_random64();
    int key = rh_keys_new();
    int others = domain_keys(600, 400, 64'hA000);
    side_t build;
    side_t probe = side_default(rh_keys_new());
    engine_enable();
    setup_ring(0, 16);

    // Nulls only among the other keys, so that every heavy row is inserted
    rh_keys_set_nulls(others, 40, 64'(seed) + 12);
    push_copies(key, heavy, 2100);
    rh_keys_append(key, others);
    rh_keys_shuffle(key, 64'(seed) + 11);
    build = with_rowids(side_default(key), 64'h4_0000);
    build.nulls = 1'b1;
    build.rows_per_page = 257;
    void'(recovery_build(0, build, hash_seed, 1'b1));
    doorbell(0);
    complete_jobs(1);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on 2,100 copies of one key");

    // The heavy key, other stored keys, misses and nulls, in record form
    for (int i = 0; i < 20; i++) rh_keys_push(probe.key0, heavy, 0);
    rh_keys_append(probe.key0, probe_keys_from(key, 120, 64));
    for (int i = 0; i < 5; i++) rh_keys_push(probe.key0, 0, 1);
    rh_keys_shuffle(probe.key0, 64'(seed) + 13);
    probe.records = 1'b1;
    probe.record_nulls = 1'b1;
    probe.rowid = sequential_keys(rh_keys_count(probe.key0), 64'h7_0000, 64'hFFFF_FFFF_FFFF_FFF9);
    void'(recovery_probe(0, probe, hash_seed, join_kind, CODE_SUCCESS, 1'b1));
    doorbell(0);
    complete_jobs(1, 2_000_000);
    expect_recovered(FLAG_RECOVERED | FLAG_SMJ_FALLBACK);
    expect_depth(3, 1'b1);
    check_jobs_done();
  endtask

  // Four keys of one bank: F (2,100 copies) and G (1,000) share their path to depth 2 and part
  // at depth 3, H (500) parts from them at depth 2 and I (300) at depth 1. Only F's depth-3
  // sub-partition falls back to sort-merge, and G's is joined through the table.
  task automatic test_recovery_smj_fallback_partial();
    longint unsigned hash_seed = 64'h5A2E;
    longint unsigned heavy = 64'h0F0F_0000 + 64'(seed);
    longint unsigned third = parting_key(hash_seed, heavy, 3);
    longint unsigned second = parting_key(hash_seed, heavy, 2);
    longint unsigned first = parting_key(hash_seed, heavy, 1);
    int key = rh_keys_new();
    int joins[2] = '{JOIN_INNER, JOIN_ANTI};
    side_t build;
    side_t probe = side_default(rh_keys_new());
    engine_enable();
    setup_ring(0, 16);
    push_copies(key, heavy, 2100);
    push_copies(key, third, 1000);
    push_copies(key, second, 500);
    push_copies(key, first, 300);
    rh_keys_append(key, domain_keys(300, 200, 64'hB000));
    rh_keys_shuffle(key, 64'(seed) + 21);
    build = with_rowids(side_default(key), 64'h5_0000);
    build.rows_per_page = 411;
    void'(recovery_build(0, build, hash_seed, 1'b1));
    doorbell(0);
    complete_jobs(1);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on the BUILD of four heavy keys");

    for (int i = 0; i < 6; i++) begin
      rh_keys_push(probe.key0, heavy, 0);
      rh_keys_push(probe.key0, third, 0);
      rh_keys_push(probe.key0, second, 0);
      rh_keys_push(probe.key0, first, 0);
    end
    rh_keys_append(probe.key0, probe_keys_from(key, 100, 64));
    rh_keys_shuffle(probe.key0, 64'(seed) + 22);
    rh_keys_set_nulls(probe.key0, 30, 64'(seed) + 23);
    probe = with_rowids(probe, 64'h8_0000);
    probe.nulls = 1'b1;
    probe.rows_per_page = 50;
    foreach (joins[j]) begin
      void'(recovery_probe(0, probe, hash_seed, joins[j], CODE_SUCCESS, j == 1));
      doorbell(0);
      complete_jobs(1, 2_000_000);
      expect_recovered(FLAG_RECOVERED | FLAG_SMJ_FALLBACK);
      expect_depth(3, 1'b1);
    end
    check_jobs_done();
  endtask

  // Eight BUILDs since NEW, with pages, records and their own configuration words. When the
  // eighth overflows, a recovering PROBE reads all eight again. When none overflows, a ninth
  // BUILD fails with TABLE_ERROR and leaves the table invalid.
  task automatic eight_builds(longint unsigned hash_seed, bit overflow, output side_t all);
    all = side_default(rh_keys_new());
    for (int b = 0; b < 8; b++) begin
      int key = domain_keys(150, 120, 64'h10_0000 * (b % 3));
      side_t build;
      if (b == 7 && overflow) begin
        int targeted = rh_keys_new();
        if (rh_keys_gen_targeted(targeted, 17, hash_seed, 64, 0, 9, 17, 140, 64'(seed)) != 17) begin
          error("no 17 keys found for one bucket pair");
        end
        rh_keys_append(key, targeted);
      end
      if (b == 2 || b == 3) rh_keys_set_nulls(key, 40, 64'(seed) + 64'(b));
      build = with_rowids(side_default(key), 64'h100_0000 * (b + 1));
      if (b % 2 == 1) begin
        build.records = 1'b1;
        build.record_nulls = b == 3;
      end else begin
        build.nulls = b == 2;
        build.rows_per_page = 40 + 13 * b;
      end
      void'(recovery_build(0, build, hash_seed, b == 0));
      rh_keys_append(all.key0, key);
    end
    doorbell(0);
    complete_jobs(8);
    if (last_job_flags[0] != overflow) error($sformatf("flags %h on the eighth BUILD", last_job_flags));
    axil_expect(REG_STATUS, rh_model_global_status_table(), STATUS_TABLE_BITS);
  endtask

  task automatic test_recovery_eight_builds();
    longint unsigned hash_seed = 64'h8B01;
    side_t all;
    side_t probe;
    engine_enable();
    setup_ring(0, 32);
    eight_builds(hash_seed, 1'b1, all);
    probe = recovery_probe_side(all, 400, 1'b0, 64'h77_0000, hash_seed);
    void'(recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_SUCCESS));
    void'(recovery_probe(0, probe, hash_seed, JOIN_ANTI, CODE_SUCCESS, 1'b1));
    doorbell(0);
    complete_jobs(2, 2_000_000);
    expect_recovered(FLAG_RECOVERED);
    axil_expect(REG_STATUS, 32'h0, STATUS_TABLE_BITS);

    // A ninth BUILD on a table that is not marked
    eight_builds(hash_seed + 1, 1'b0, all);
    probe = recovery_probe_side(all, 300, 1'b1, 64'h78_0000);
    void'(post_probe(0, probe, hash_seed + 1, JOIN_SEMI, 1'b0, 1'b0, CODE_SUCCESS));
    void'(post_build(0, side_default(domain_keys(20, 20, 0)), hash_seed + 1, 1'b0, 1'b0,
                     CODE_TABLE_ERROR));
    doorbell(0);
    complete_jobs(2);
    if (rh_model_table_state() != 3) error("the model keeps the table valid after a ninth BUILD");
    axil_expect(REG_STATUS, rh_model_global_status_table(), STATUS_TABLE_BITS);
    void'(post_probe(0, probe, hash_seed + 1, JOIN_INNER, 1'b1, 1'b0, CODE_TABLE_ERROR));
    doorbell(0);
    complete_jobs(1);
    axil_expect(REG_STATUS, 32'h0, STATUS_TABLE_BITS);
    check_jobs_done();
  endtask

  // The table at capacity probed directly, then the same keys and one more through recovery
  task automatic test_recovery_capacity();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'hCAFE;
    int key = capacity_keys(hash_seed);
    int more = rh_keys_new();
    side_t build = side_default(key);
    side_t probe = side_default(rh_keys_new());
    engine_enable();
    setup_ring(0, 8);
    for (int i = 0; i < 200; i++) rh_keys_push(probe.key0, rh_keys_value(key, i * 327), 0);
    rh_keys_push(probe.key0, 64'hFFFF_FFFF_FFFF_0000, 0);
    rh_keys_push(probe.key0, 64'hFFFF_FFFF_FFFF_0001, 0);
    probe = with_rowids(probe, 64'h2_0000);
    void'(recovery_build(0, build, hash_seed, 1'b1));
    void'(post_probe(0, probe, hash_seed, JOIN_INNER, 1'b0, 1'b0, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(2, 4_000_000);
    axil_expect(REG_STATUS, 32'h0, 32'h180);

    // One row past capacity
    rh_keys_append(more, key);
    rh_keys_push(more, 64'hFFFF_FFFF_FFFF_0000, 0);
    build = side_default(more);
    void'(recovery_build(0, build, hash_seed, 1'b1));
    doorbell(0);
    complete_jobs(1, 4_000_000);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on the row past capacity");
    void'(recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_SUCCESS, 1'b1));
    doorbell(0);
    complete_jobs(1, 6_000_000);
    expect_recovered(FLAG_RECOVERED);
    expect_depth(1, 1'b0);
    check_jobs_done();
  endtask

  // ==========================================================================
  // RECOVERY: LIMITS AND TABLE STATE
  // ==========================================================================
  // Scratch one byte short fails with SCRATCH and leaves the table invalid; exactly enough
  // passes. Record input is checked before any write, page input after the copies.
  task automatic test_recovery_scratch();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h5C7A;
    side_t build;
    side_t probe;
    longint unsigned descriptor;
    logic [31:0] status;
    engine_enable();
    setup_ring(0, 16);
    for (int records = 1; records >= 0; records--) begin
      build = bucket_overflow_builds(0, hash_seed, 400);
      doorbell(0);
      complete_jobs(2);
      probe = recovery_probe_side(build, 200, records, 64'h70_0000, hash_seed);
      descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_SCRATCH, 1'b0, -1);
      doorbell(0);
      complete_jobs(1, 1_000_000);
      status = rh_desc_status_word(descriptor);
      if (status[19:16] != UNIT_RECOVERY) error($sformatf("SCRATCH with DETAIL %0d", status[19:16]));
      axil_expect(REG_STATUS, 32'h80, 32'h180);
      void'(recovery_probe(0, probe, hash_seed, JOIN_SEMI, CODE_TABLE_ERROR, 1'b0));
      doorbell(0);
      complete_jobs(1);

      // A new table, and the exact bound
      build = bucket_overflow_builds(0, hash_seed, 400);
      doorbell(0);
      complete_jobs(2);
      void'(recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_SUCCESS, 1'b1, 0));
      doorbell(0);
      complete_jobs(1, 1_000_000);
      expect_recovered(FLAG_RECOVERED);
    end
    check_jobs_done();
  endtask

  // Output 0 one record short fails with OVERFLOW, writes nothing outside it, and leaves the
  // table invalid until RELEASE.
  task automatic test_recovery_overflow();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h0F10;
    side_t build;
    side_t probe;
    engine_enable();
    setup_ring(0, 16);
    build = bucket_overflow_builds(0, hash_seed, 500);
    doorbell(0);
    complete_jobs(2);
    probe = recovery_probe_side(build, 300, 1'b0, 64'h71_0000);
    void'(recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_OVERFLOW, 1'b0, 0, 16));
    doorbell(0);
    complete_jobs(1, 1_000_000);
    axil_expect(REG_STATUS, 32'h88, 32'h188);
    void'(recovery_probe(0, probe, hash_seed, JOIN_ANTI, CODE_TABLE_ERROR, 1'b1));
    doorbell(0);
    complete_jobs(1);
    axil_expect(REG_STATUS, 32'h0, 32'h188);
    check_jobs_done();
  endtask

  // A recovered table stays marked, so each PROBE recovers again until RELEASE.
  task automatic test_recovery_twice();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h2A2A;
    side_t build;
    side_t probe;
    engine_enable();
    setup_ring(0, 16);
    build = bucket_overflow_builds(0, hash_seed, 700);
    doorbell(0);
    complete_jobs(2);
    probe = recovery_probe_side(build, 250, 1'b1, 64'h72_0000, hash_seed);
    void'(recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_SUCCESS));
    void'(recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_SUCCESS));
    doorbell(0);
    complete_jobs(2, 2_000_000);
    expect_recovered(FLAG_RECOVERED);
    axil_expect(REG_STATUS, 32'h108, 32'h188);
    void'(recovery_probe(0, probe, hash_seed, JOIN_SEMI, CODE_SUCCESS, 1'b1));
    doorbell(0);
    complete_jobs(1, 1_000_000);
    expect_recovered(FLAG_RECOVERED);
    axil_expect(REG_STATUS, 32'h0, 32'h188);
    check_jobs_done();
  endtask

  // SLVERR on every scratch read: the copies are written, the first read back fails. The
  // PROBE reports BUS_ERROR at a scratch line and the table is invalid.
  task automatic test_recovery_bus_error();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'hB0E5;
    side_t build;
    side_t probe;
    longint unsigned descriptor;
    longint unsigned scratch;
    longint unsigned error_address;
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 16);
    build = bucket_overflow_builds(0, hash_seed, 800);
    doorbell(0);
    complete_jobs(2);
    probe = recovery_probe_side(build, 300, 1'b0, 64'h73_0000);
    descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_BUS_ERROR, 1'b0);
    scratch = recovery_scratch_base[descriptor];
    for (longint unsigned line = scratch; line < scratch + recovery_scratch_bytes[descriptor];
         line += 64) begin
      rh_mem_set_response(line, 0, SLVERR);
    end
    doorbell(0);
    complete_jobs(1, 1_000_000);
    rh_mem_clear_responses();
    error_address = rh_mem_read_u64(descriptor + 24);
    if (error_address < scratch || error_address >= scratch + recovery_scratch_bytes[descriptor]) begin
      error($sformatf("ERROR_ADDRESS %h outside the scratch region %h", error_address, scratch));
    end
    axil_expect(REG_STATUS, 32'h88, 32'h188);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);

    // The invalid table turns PROBE away, RELEASE frees it, and a new table works
    void'(recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_TABLE_ERROR, 1'b1));
    doorbell(0);
    complete_jobs(1);
    begin
      int key = domain_keys(300, 200, 0);
      join_pair(1, side_default(key), side_default(probe_keys_from(key, 300, 64)), JOIN_INNER,
                64'hB0E6);
      complete_jobs(2);
    end
    check_jobs_done();
  endtask

  // A recovery long enough to abort or reset in its copies: 20,000 build rows
  function automatic side_t long_recovery(int unsigned ring, longint unsigned hash_seed,
                                          output side_t probe);
    /*verilator no_inline_task*/
    side_t build = bucket_overflow_builds(ring, hash_seed, 20_000);
    probe = recovery_probe_side(build, 4000, 1'b0, 64'h74_0000);
    return build;
  endfunction

  task automatic wait_recovery_writes(longint unsigned descriptor);
    /*verilator no_inline_task*/
    longint unsigned scratch = recovery_scratch_base[descriptor];
    int watch = u_mem.add_watch(scratch, scratch + recovery_scratch_bytes[descriptor]);
    longint unsigned start = cycle;
    int unsigned bursts = u_monitor.data_write_bursts;
    while (u_monitor.data_write_bursts < bursts + 20 && !status_done(descriptor) &&
           cycle - start < 1_000_000) begin
      @(posedge clk);
    end
    if (status_done(descriptor)) error("the recovering PROBE ended before the event");
    note($sformatf("%0d write bursts into the recovery, scratch first read at %0d",
                   u_monitor.data_write_bursts - bursts, u_mem.watch_first_read[watch]));
  endtask

  // ABORT in mid-recovery: ABORTED, the table invalid, and the job behind it runs.
  task automatic test_recovery_abort();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'hAB07;
    side_t probe;
    longint unsigned descriptor;
    engine_enable();
    setup_ring(0, 16);
    void'(long_recovery(0, hash_seed, probe));
    doorbell(0);
    complete_jobs(2, 1_000_000);
    descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, CODE_ABORTED);
    jobs[descriptor].forced_code = CODE_ABORTED;
    void'(recovery_probe(0, probe, hash_seed, JOIN_SEMI, CODE_TABLE_ERROR, 1'b1));
    doorbell(0);
    wait_recovery_writes(descriptor);
    axil_write(ring_reg(0, RING_CONTROL), 32'h3);
    complete_jobs(2, 1_000_000);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
    axil_expect(REG_STATUS, 32'h0, 32'h188);
    begin
      int key = domain_keys(300, 200, 0);
      join_pair(0, side_default(key), side_default(probe_keys_from(key, 300, 64)), JOIN_ANTI,
                64'hAB08);
      complete_jobs(2);
    end
    check_jobs_done();
  endtask

  // Ring reset in mid-recovery: no status, the table released once RESET_BUSY is clear, and
  // the ring runs again from BASE.
  task automatic test_recovery_reset_ring();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h2E5E;
    side_t probe;
    longint unsigned descriptor;
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 16);
    void'(long_recovery(0, hash_seed, probe));
    doorbell(0);
    complete_jobs(2, 1_000_000);
    descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, -1);
    doorbell(0);
    wait_recovery_writes(descriptor);
    axil_write(ring_reg(0, RING_CONTROL), 32'h5);
    drain_checked();
    revoke(8'h01, 1'b1);
    wait_ring_reset_end(0);
    axil_expect(REG_STATUS, 32'h0, 32'h188);
    axil_expect(ring_reg(0, RING_STATUS), 32'h0, 32'h1 << RING_HOLDS_TABLE);
    rh_model_ring_reset(0);

    // Ring 1 takes a new table, then ring 0 runs again
    begin
      int key = domain_keys(300, 200, 0);
      join_pair(1, side_default(key), side_default(probe_keys_from(key, 300, 64)), JOIN_INNER,
                64'h2E5F);
      complete_jobs(2);
      ring_index[0] = 0;
      join_pair(0, side_default(key), side_default(probe_keys_from(key, 200, 64)), JOIN_SEMI,
                64'h2E60, 1'b0);
      axil_write(ring_reg(0, RING_CONTROL), 32'h1);
      doorbell(0);
      complete_jobs(2);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // RECOVERY: DISPATCH
  // ==========================================================================
  task automatic run_recovery_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 1;
    found = 1'b1;
    rh_model_set_recovery(1);
    case (name)
      "recovery_inner":        fork test_recovery_join(JOIN_INNER); join
      "recovery_semi":         fork test_recovery_join(JOIN_SEMI); join
      "recovery_anti":         fork test_recovery_join(JOIN_ANTI); join
      "recovery_depth2":       fork test_recovery_depth(2); join
      "recovery_depth3":       fork test_recovery_depth(3); join
      "recovery_smj_fallback": fork test_recovery_smj_fallback(); join
      "recovery_smj_fallback_semi": fork test_recovery_smj_fallback_join(JOIN_SEMI); join
      "recovery_smj_fallback_anti": fork test_recovery_smj_fallback_join(JOIN_ANTI); join
      "recovery_smj_fallback_partial": fork test_recovery_smj_fallback_partial(); join
      "recovery_capacity":     fork test_recovery_capacity(); join
      "recovery_eight_builds": fork test_recovery_eight_builds(); join
      "recovery_scratch":      fork test_recovery_scratch(); join
      "recovery_overflow":     fork test_recovery_overflow(); join
      "recovery_twice":        fork test_recovery_twice(); join
      "recovery_bus_error":    fork test_recovery_bus_error(); join
      "recovery_abort":        fork test_recovery_abort(); join
      "recovery_reset_ring":   fork test_recovery_reset_ring(); join
      default: found = 1'b0;
    endcase
  endtask

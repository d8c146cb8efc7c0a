  // ==========================================================================
  // RECOVERY 2: SIGNED NARROW KEYS AFTER A BUCKET OVERFLOW
  // ==========================================================================
  localparam int unsigned SIGNED_BUCKET_BANK = 6;
  localparam int unsigned SIGNED_BUCKET_LEFT = 71;
  localparam int unsigned SIGNED_BUCKET_RIGHT = 154;
  localparam int unsigned SIGNED_BUCKET_ROWS = 120;      // build rows around zero
  localparam int unsigned SIGNED_BUCKET_DOMAIN = 48;
  localparam int unsigned SIGNED_BUCKET_PROBES = 90;

  // One BUILD of 32-bit signed pages overflows one bucket pair with seventeen keys, among
  // values on both sides of zero. One inner PROBE of 16-bit signed pages then recovers, and
  // its negative keys match only after sign extension.
  task automatic test_recovery_signed_bucket();
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h5161_0002;
    int build_keys = signed_keys(SIGNED_BUCKET_ROWS, SIGNED_BUCKET_DOMAIN);
    int targeted = rh_keys_new();
    side_t build;
    side_t probe;
    longint unsigned descriptor;
    logic [31:0] table_bits;
    engine_enable();
    setup_ring(0, 4);

    // Build keys
    if (rh_keys_gen_targeted(targeted, 17, hash_seed, 32, 1, SIGNED_BUCKET_BANK,
                             SIGNED_BUCKET_LEFT, SIGNED_BUCKET_RIGHT, 64'(seed)) != 17) begin
      error("no 17 signed 32-bit keys found for one bucket pair");
    end
    rh_keys_push(build_keys, 64'hFFFF_FFFF_FFFF_8000, 0);
    rh_keys_push(build_keys, 64'h7FFF, 0);
    rh_keys_push(build_keys, 64'hFFFF_FFFF_FFFF_FFFF, 0);
    rh_keys_mask(build_keys, 32);
    rh_keys_set_nulls(build_keys, 40, 64'(seed) + 21);
    rh_keys_append(build_keys, targeted);
    rh_keys_shuffle(build_keys, 64'(seed) + 22);

    // Build
    build = with_rowids(side_default(build_keys, 32), 64'h35_0000);
    build.signed0 = 1'b1;
    build.nulls = 1'b1;
    build.rows_per_page = 53;
    void'(recovery_build(0, build, hash_seed, 1'b1));
    doorbell(0);
    complete_jobs(1, 200_000);
    if (!last_job_flags[0]) error("no TABLE_OVERFLOW on the signed BUILD");
    table_bits = rh_model_global_status_table();
    axil_expect(REG_STATUS, table_bits, STATUS_TABLE_BITS);
    if (!table_bits[STATUS_TABLE_RECOVERY]) error("the signed BUILD left the table unmarked");

    // Probe keys
    probe = side_default(probe_keys_from(build_keys, SIGNED_BUCKET_PROBES, 16), 16);
    for (int i = 0; i < 8; i++) rh_keys_push(probe.key0, 64'(i) - 64'd4, 0);
    rh_keys_push(probe.key0, 64'hFFFF, 0);
    rh_keys_push(probe.key0, 64'h8000, 0);
    rh_keys_push(probe.key0, 64'h7FFF, 0);
    rh_keys_shuffle(probe.key0, 64'(seed) + 23);
    rh_keys_set_nulls(probe.key0, 50, 64'(seed) + 24);
    rh_keys_mask(probe.key0, 16);
    probe.signed0 = 1'b1;
    probe = with_rowids(probe, 64'h36_0000);
    probe.nulls = 1'b1;
    probe.rows_per_page = 41;
    if (unsigned_probe_bytes(probe) == probe_bytes(probe, JOIN_INNER)) begin
      error("the signed probe side joins the same when read as unsigned");
    end

    // Recovering PROBE
    descriptor = signed_recovery_probe(0, probe, hash_seed, 1'b0);
    doorbell(0);
    complete_jobs(1, 1_000_000);
    expect_signed_recovery(descriptor);
    check_jobs_done();
  endtask

  // ==========================================================================
  // RECOVERY 2: DISPATCH
  // ==========================================================================
  task automatic run_recovery2_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 15;
    found = name == "recovery_signed_bucket";
    if (!found) return;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    fork test_recovery_signed_bucket(); join
  endtask

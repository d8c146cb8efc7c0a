  // ==========================================================================
  // CONTAINMENT: CONSTANTS AND STATE
  // ==========================================================================
  localparam int MEM_MERGE_TREE = 12;
  localparam int UNIT_SORT = 7;
  localparam int DAMAGE_SWAP = 0;  // memory model damage kinds
  localparam int DAMAGE_KEY = 1;
  localparam int DAMAGE_HIGH = 2;
  localparam int ORDER_SORT_ROWS = 5000;   // 20 runs, then 2, then 1: two merge passes
  localparam int ORDER_SMJ_ROWS = 3000;    // 12 runs a side, merged once before the join pass
  localparam int PARITY_SORT_ROWS = 5000;
  localparam int unsigned FLIP_BITS = 2;   // data bits an INJECT DOUBLE flips in a parity memory

  // Jobs whose output 0 may differ from the model in one record by up to FLIP_BITS bits
  bit contain_flip_tolerant[longint unsigned];

  // Called by check_job before the model compares the job
  function automatic void contain_prepare(longint unsigned descriptor, int id);
    /*verilator no_inline_task*/
    if (jobs[descriptor].forced_code == CODE_SORT_ORDER) rh_job_expect_sort_order(id);
    if (contain_flip_tolerant.exists(descriptor)) begin
      contain_compare_flipped(descriptor, id);
      rh_job_skip_output(id);
    end
  endfunction

  // Output 0 against the model, allowing the bits of one flipped merge tree entry
  function automatic void contain_compare_flipped(longint unsigned descriptor, int id);
    /*verilator no_inline_task*/
    longint unsigned address = rh_job_output_address(id);
    longint unsigned length = rh_job_output_length(id);
    int unsigned bits = 0;
    bit records[longint unsigned];
    for (longint unsigned offset = 0; offset < length; offset++) begin
      byte unsigned expected = byte'(rh_job_output_byte(id, offset));
      byte unsigned seen = byte'(rh_mem_read_u8(address + offset));
      if (expected != seen) begin
        bits += $countones(expected ^ seen);
        records[offset / 16] = 1'b1;
        note($sformatf("output 0 byte %0d is %h, the model gives %h", offset, seen, expected));
      end
    end
    $display("MEASURE merge_tree_double_flipped_bits %0d records %0d", bits, records.size());
    if (bits > FLIP_BITS || records.size() > 1) begin
      error($sformatf("job at %h: %0d bits differ in %0d records of output 0, one entry of %0d bits at most",
                      descriptor, bits, records.size(), FLIP_BITS));
    end
  endfunction

  // ==========================================================================
  // CONTAINMENT: OTHER RINGS
  // ==========================================================================
  // A FILTER on ring 1, a BUILD and PROBE on ring 2 and a PARTITION on ring 3; returns the
  // number of jobs
  function automatic int unsigned contain_other_jobs();
    /*verilator no_inline_task*/
    void'(mix_filter(1, 1'b0));
    mix_join(2, 1'b0, 300);
    void'(mix_partition(3, 1'b0, 600));
    return 4;
  endfunction

  task automatic contain_check_flags(int failed_ring, int unsigned rings);
    /*verilator no_inline_task*/
    logic [31:0] flags;
    for (int r = 0; r < rings; r++) begin
      axil_read(ring_reg(r, RING_IRQ_STATUS), flags);
      if (r == failed_ring && !flags[IRQ_ERROR]) error($sformatf("ring %0d ERROR flag clear", r));
      if (r != failed_ring && flags[IRQ_ERROR]) error($sformatf("ring %0d ERROR flag set", r));
    end
  endtask

  // ==========================================================================
  // SCRATCH DAMAGED BETWEEN PASSES
  // ==========================================================================
  // The memory model damages one line of a run after the engine wrote it and before a later
  // pass reads it back: a line of run formation (stage 0) or of the first merge pass (stage 1)
  // of a SORT of two merge passes, or a line of the sorted build side of an SMJ that its join
  // pass reads (stage 2). Lines are counted among those holding four records of the chosen
  // side, so a skip of a pass's record lines and a quarter more lands in the next pass. With
  // high_key the damaged key is set to all ones instead, so the record is above the ones after
  // it rather than below the one before it.
  task automatic test_sort_order(int stage, bit high_key = 1'b0);
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    sort_job_t job;
    longint unsigned rowid_low;
    int rows;
    int unsigned others;
    longint unsigned skip;
    int kind;
    engine_enable();
    for (int r = 0; r < 4; r++) setup_ring(r, 8);

    if (stage < 2) begin
      side_t side = sort_record_side(sort_keys(ORDER_SORT_ROWS, 64, 0, 16), 64, 1'b0, 1'b1);
      rows = ORDER_SORT_ROWS;
      descriptor = post_sort(0, side, 1'b1, CODE_SORT_ORDER);
      rowid_low = side.rowid_base;
      skip = stage == 0 ? 100 : 64'(rows / 4 + rows / 16);
      kind = stage == 0 ? DAMAGE_SWAP : DAMAGE_KEY;
    end else begin
      int build_key = sort_keys(ORDER_SMJ_ROWS, 64);
      int probe_key = sort_keys(ORDER_SMJ_ROWS - 200, 64);
      side_t probe;
      side_t build;
      rows = ORDER_SMJ_ROWS;
      for (int i = 0; i < 200; i++) rh_keys_push(probe_key, rh_keys_value(build_key, 7 * i), 0);
      probe = sort_record_side(probe_key, 64, 1'b0);
      build = sort_record_side(build_key, 64, 1'b0);
      probe.rowid_base = 64'h5_0000_0000;
      descriptor = post_smj(0, probe, build, JOIN_INNER, CODE_SORT_ORDER);
      rowid_low = build.rowid_base;
      skip = 64'(rows / 4 + rows / 16);
      kind = DAMAGE_KEY;
    end
    if (high_key) kind = DAMAGE_HIGH;
    job = sort_jobs[descriptor];
    jobs[descriptor].forced_code = CODE_SORT_ORDER;
    u_mem.clear_damage();
    u_mem.add_damage_range(job.scratch_address, job.scratch_address + job.scratch_bytes);
    u_mem.add_damage_range(job.output_address, job.output_address + job.output_bytes);
    u_mem.arm_damage(kind, rowid_low, rowid_low + 64'(rows), skip);
    others = contain_other_jobs();
    for (int r = 0; r < 4; r++) doorbell(r);

    // A merge tree that locks up on the damaged run ends at the watchdog
    complete_jobs(1 + others, max_cycles);
    if (u_mem.damage_cycle == 0) begin
      error($sformatf("the damaged line %h was never read back", u_mem.damage_line));
    end else begin
      bit in_scratch = u_mem.damage_line >= job.scratch_address &&
                       u_mem.damage_line < job.scratch_address + job.scratch_bytes;
      string region = in_scratch ? "scratch" : "output 0";
      longint unsigned offset = u_mem.damage_line - (in_scratch ? job.scratch_address :
                                                                  job.output_address);
      note($sformatf("line %h (%s offset %h) written at cycle %0d, damaged at its read at cycle %0d",
                     u_mem.damage_line, region, offset, u_mem.damage_written_cycle,
                     u_mem.damage_cycle));
    end
    u_mem.clear_damage();
    contain_check_flags(0, 4);
    check_jobs_done();
  endtask

  // ==========================================================================
  // MERGE TREE PARITY
  // ==========================================================================
  // A flip armed on the merge tree while the engine is idle, so that INJECT can be read back
  // armed, and taken by the SORT's first write into the tree. SINGLE is a parity error when the
  // entry is popped and fails the SORT. DOUBLE keeps the parity good, so the SORT succeeds and
  // at most the flipped bits of one record differ. A FILTER on ring 1 then runs.
  task automatic test_merge_tree_parity(bit double_bit);
    /*verilator no_inline_task*/
    side_t side = sort_record_side(sort_keys(PARITY_SORT_ROWS, 64), 64, 1'b0);
    longint unsigned descriptor;
    logic [31:0] value;
    engine_enable();
    setup_ring(0, 8);
    setup_ring(1, 8);
    ras_clear();
    descriptor = post_sort(0, side, 1'b0, double_bit ? CODE_SUCCESS : CODE_ECC_ERROR);
    if (double_bit) begin
      contain_flip_tolerant[descriptor] = 1'b1;
      void'(sort_pending.pop_back());
    end else begin
      expect_poison(descriptor, MEM_MERGE_TREE, UNIT_SORT, 0);
    end
    void'(mix_filter(1, 1'b0));
    axil_write(REG_INJECT, {24'd0, 4'(MEM_MERGE_TREE), 2'b00, double_bit, !double_bit});
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_MERGE_TREE), 2'b00, double_bit, !double_bit});
    doorbell(0);
    doorbell(1);
    complete_jobs(2, max_cycles);

    axil_expect(REG_INJECT, {24'd0, 4'(MEM_MERGE_TREE), 4'd0});
    if (double_bit) begin
      axil_expect(REG_RAS_STATUS, 0, 32'h1);
      axil_expect(REG_RAS_UNCORRECTED, 0);
      contain_check_flags(-1, 2);
    end else begin
      expect_ras_log(KIND_PARITY, MEM_MERGE_TREE, UNIT_SORT, 1'b0, -1);
      axil_read(REG_RAS_LOG_ADDRESS, value);
      if (value > 14) error($sformatf("RAS_LOG_ADDRESS %0d names no merge node", value));
      axil_expect(REG_RAS_UNCORRECTED, 1);
      axil_expect(REG_RAS_CORRECTED, 0);
      contain_check_flags(0, 2);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // SMJ RE-READ OF A GROUP LARGER THAN THE RUN BUFFER
  // ==========================================================================
  // An inner SMJ whose build group of key 0 holds more records than the 512 KB run buffer.
  // Null keys, stored as 0 as well, sort just ahead of it, so the block that holds the group's
  // head holds them too, and a re-read that took another block's null flags would join them.
  // Three probe rows have key 0, and two probe rows a null key.
  localparam int LARGE_GROUP_ROWS = 33_000;
  localparam int LARGE_GROUP_NULLS = 120;
  localparam int LARGE_GROUP_OTHERS = 400;
  localparam int LARGE_GROUP_PROBES = 3;
  localparam int RECORDS_PER_BLOCK = 256;

  task automatic test_smj_group_large();
    /*verilator no_inline_task*/
    int build_key = rh_keys_new();
    int probe_key = rh_keys_new();
    side_t build;
    side_t probe;
    longint unsigned descriptor;
    sort_job_t job;
    group_place_t place;
    join_pass_t pass;
    read_burst_t reads[$];
    int unsigned windows = 0;
    int unsigned blocks = (LARGE_GROUP_NULLS + LARGE_GROUP_ROWS) / RECORDS_PER_BLOCK + 1;
    engine_enable();
    setup_ring(0, 8);

    // KEYS
    for (int i = 0; i < LARGE_GROUP_ROWS; i++) rh_keys_push(build_key, 0, 0);
    for (int i = 0; i < LARGE_GROUP_NULLS; i++) rh_keys_push(build_key, next_random64(), 1);
    for (int i = 0; i < LARGE_GROUP_OTHERS; i++) rh_keys_push(build_key, 1 + next_random() % 100, 0);
    rh_keys_shuffle(build_key, next_random64());
    for (int i = 0; i < 200; i++) rh_keys_push(probe_key, 1 + next_random() % 120, 0);
    for (int i = 0; i < LARGE_GROUP_PROBES; i++) rh_keys_push(probe_key, 0, 0);
    rh_keys_push(probe_key, 0, 1);
    rh_keys_push(probe_key, next_random64(), 1);
    rh_keys_shuffle(probe_key, next_random64());
    build = sort_record_side(build_key, 64, 1'b0, 1'b1);
    probe = sort_record_side(probe_key, 64, 1'b0, 1'b1);
    probe.rowid_base = 64'h5_0000_0000;
    smj_group_rowids.delete();
    for (int i = 0; i < rh_keys_count(build_key); i++) begin
      if (rh_keys_value(build_key, i) == 0 && rh_keys_is_null(build_key, i) == 0) begin
        smj_group_rowids[build.rowid_base + 64'(i)] = 1'b1;
      end
    end

    descriptor = post_smj(0, probe, build, JOIN_INNER);
    job = sort_jobs[descriptor];
    smj_log_job(job);
    doorbell(0);
    sort_complete(1, max_cycles);
    pass = smj_join_pass(job);
    if (pass.stop > pass.start) begin
      $display("MEASURE smj_large_group_pairs_per_cycle %0.2f pairs %0d cycles %0d",
               real'(job.output_bytes / 16) / real'(pass.stop - pass.start + 1),
               job.output_bytes / 16, pass.stop - pass.start + 1);
    end

    // RE-READS OF THE GROUP
    // A read more than REREAD_JUMP below the highest line read so far opens a new window.
    // Window 0 is the first read of the side and every later one a re-read, which must read
    // every line of the group and at most two lines on either side of the group's records, plus
    // one null flag line for each block of 256 records that it touches, wherever they lie.
    place = smj_find_group(job, 0);
    if (place.records == 0) return;
    foreach (u_mem.burst_log[i]) begin
      longint unsigned address = u_mem.burst_log[i].address;
      if (!u_mem.burst_log[i].write && u_mem.burst_log[i].cycle > pass.last_scratch_write &&
          address >= place.part_low && address < place.part_high) begin
        reads.push_back('{address, u_mem.burst_log[i].beats});
      end
    end
    smj_dump_bursts(job);
    begin
      int first = 0;
      longint unsigned highest = reads.size() != 0 ? reads[0].address : 0;
      for (int i = 1; i <= reads.size(); i++) begin
        if (i < reads.size() && reads[i].address + REREAD_JUMP >= highest) begin
          if (reads[i].address > highest) highest = reads[i].address;
        end else begin
          bit read_lines[longint unsigned];
          int unsigned outside = 0;
          int unsigned missing = 0;
          for (int k = first; k < i; k++) begin
            for (int beat = 0; beat < reads[k].beats; beat++) begin
              read_lines[reads[k].address + 64 * beat] = 1'b1;
            end
          end
          foreach (read_lines[line]) if (line < place.first_line || line > place.last_line) outside++;
          foreach (smj_group_lines[line]) if (!read_lines.exists(line)) missing++;
          $display("MEASURE smj_large_group_window %0d lines %0d outside_group %0d group_lines_missing %0d",
                   windows, read_lines.size(), outside, missing);
          if (windows > 0 && missing != 0) begin
            error($sformatf("re-read %0d missed %0d lines of the build group", windows, missing));
          end
          if (windows > 0 && i < reads.size() && outside > 4 + blocks) begin
            error($sformatf("re-read %0d read %0d lines outside the group's records, at most %0d allowed",
                            windows, outside, 4 + blocks));
          end
          windows++;
          first = i;
          if (i < reads.size()) highest = reads[i].address;
        end
      end
    end
    $display("MEASURE smj_large_group_rereads %0d probe_rows_of_group %0d", windows - 1,
             LARGE_GROUP_PROBES);
    if (windows < 2) error("the join never read the build group again");
    if (windows - 1 > LARGE_GROUP_PROBES) begin
      error($sformatf("%0d re-reads of the build group for %0d probe rows", windows - 1,
                      LARGE_GROUP_PROBES));
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // CONTAINMENT: DISPATCH
  // ==========================================================================
  task automatic run_contain_test(string name, output bit found);
    /*verilator no_inline_task*/
    int unsigned released = rh_model_opcodes();
    random_state = seed * 2_654_435_761 + 1;
    found = 1'b1;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    case (name)
      "sort_order_runs":          fork test_sort_order(0); join
      "sort_order_merge":         fork test_sort_order(1); join
      "smj_order":                fork test_sort_order(2); join
      "sort_order_runs_high":     fork test_sort_order(0, 1'b1); join
      "sort_order_merge_high":    fork test_sort_order(1, 1'b1); join
      "merge_tree_parity_single": fork test_merge_tree_parity(1'b0); join
      "merge_tree_parity_double": fork test_merge_tree_parity(1'b1); join
      "smj_group_large":          fork test_smj_group_large(); join
      default: begin
        found = 1'b0;
        rh_model_set_opcodes(released);
      end
    endcase
  endtask

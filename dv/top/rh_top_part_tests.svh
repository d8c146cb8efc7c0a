  // ==========================================================================
  // PARTITION AND FILTER: CONSTANTS AND STATE
  // ==========================================================================
  localparam longint unsigned CFG_FILTER_SIGNED = 64'h8;
  localparam longint unsigned CFG_OUTPUT_NULLS = 64'h400;
  localparam int unsigned FILL_PATTERN = 32'hA5;
  localparam int PREDICATE_RANGE = 0;
  localparam int PREDICATE_EQUAL = 1;
  localparam int PREDICATE_UNEQUAL = 2;
  localparam int PREDICATE_SET = 3;
  localparam int COLUMN_KEY0 = 0;
  localparam int COLUMN_KEY1 = 1;
  localparam int COLUMN_FILTER = 2;

  typedef struct {
    bit              enable;
    int              column;
    int              op;
    longint unsigned lo;
    longint unsigned hi;
  } predicate_t;

  // One PARTITION or FILTER job as the testbench placed it
  typedef struct {
    longint unsigned descriptor;
    int              opcode;
    side_t           side;
    int              filter;          // key set of the filter column, -1 for none
    int unsigned     filter_width;
    bit              filter_signed;
    bit              filter_nulls;
    predicate_t      predicate[4];
    longint unsigned set_value[16];
    longint unsigned address[3];
    longint unsigned capacity[3];
    longint unsigned allocated[3];
    int unsigned     rows;
    int unsigned     record_bytes;
    int unsigned     fanout_log2;
    int unsigned     radix_shift;
    longint unsigned hash_seed;
    bit              output_nulls;
    bit              bitmap;
    bit              ioc;
    bit              untouched;       // every output keeps its fill pattern
    bit              checked;
  } op_job_t;

  op_job_t op_jobs[$];
  int unsigned op_jobs_verified = 0;

  // ==========================================================================
  // REFERENCE ARITHMETIC OF THE TESTBENCH
  // ==========================================================================
  // Normalization and hash are computed here again, so that the checks on output 0 and the
  // dumps do not depend on the C model.
  function automatic longint unsigned normal_value(longint unsigned raw, int unsigned width,
                                                   bit is_signed);
    /*verilator no_inline_task*/
    longint unsigned value = raw;
    if (width < 64) begin
      value = raw & ((64'h1 << width) - 1);
      if (is_signed && value[width-1]) value |= ~((64'h1 << width) - 1);
    end
    return is_signed ? value ^ (64'h1 << 63) : value;
  endfunction

  function automatic longint unsigned rotate_left(longint unsigned value, int unsigned amount);
    /*verilator no_inline_task*/
    return (value << amount) | (value >> (64 - amount));
  endfunction

  function automatic longint unsigned spec_mix(longint unsigned value);
    /*verilator no_inline_task*/
    int unsigned rotate_a[4] = '{11, 23, 37, 47};
    int unsigned rotate_b[4] = '{29, 13, 41, 19};
    longint unsigned constant[4] = '{64'h9E3779B97F4A7C15, 64'hC2B2AE3D27D4EB4F,
                                     64'h165667B19E3779F9, 64'hD6E8FEB86659FD93};
    for (int i = 0; i < 4; i++) begin
      value = value + (rotate_left(value, rotate_a[i]) ^ constant[i]);
      value = value ^ rotate_left(value, rotate_b[i]);
    end
    return value;
  endfunction

  function automatic int unsigned partition_of(longint unsigned hash_seed, longint unsigned key0,
                                               longint unsigned key1, bit two_keys,
                                               int unsigned radix_shift,
                                               int unsigned fanout_log2);
    /*verilator no_inline_task*/
    longint unsigned hash = spec_mix(hash_seed ^ key0);
    if (two_keys) hash = spec_mix(hash ^ key1);
    return int'((hash >> (32 + radix_shift)) & ((64'h1 << fanout_log2) - 1));
  endfunction

  // The values the engine sees for one input row: normalized keys, 0 for a null.
  typedef struct {
    longint unsigned key0;
    longint unsigned key1;
    longint unsigned filter;
    longint unsigned rowid;
    bit              null0;
    bit              null1;
    bit              null_filter;
  } input_row_t;

  function automatic input_row_t input_row(op_job_t job, int index);
    /*verilator no_inline_task*/
    input_row_t row;
    side_t side = job.side;
    bit record_input = side.records;
    row.null0 = record_input ? side.record_nulls && rh_keys_is_null(side.key0, index) != 0
                             : side.nulls && rh_keys_is_null(side.key0, index) != 0;
    row.key0 = row.null0 ? 0 : normal_value(rh_keys_value(side.key0, index), side.width0,
                                            side.signed0);
    row.null1 = 1'b0;
    row.key1 = 0;
    if (side.key1 >= 0) begin
      row.null1 = record_input ? side.record_nulls && rh_keys_is_null(side.key1, index) != 0
                               : side.nulls && rh_keys_is_null(side.key1, index) != 0;
      // The record writer normalizes both keys with the width and sign of key 0.
      if (!row.null1) begin
        row.key1 = record_input ? normal_value(rh_keys_value(side.key1, index), side.width0,
                                               side.signed0)
                                : normal_value(rh_keys_value(side.key1, index), side.width1,
                                               side.signed1);
      end
    end
    row.null_filter = 1'b0;
    row.filter = 0;
    if (job.filter >= 0 && !record_input) begin
      row.null_filter = job.filter_nulls && rh_keys_is_null(job.filter, index) != 0;
      if (!row.null_filter) begin
        row.filter = normal_value(rh_keys_value(job.filter, index), job.filter_width,
                                  job.filter_signed);
      end
    end
    if (side.rowid >= 0) begin
      row.rowid = rh_keys_value(side.rowid, index);
      if (!record_input && side.rowid_width < 64) row.rowid &= (64'h1 << side.rowid_width) - 1;
    end else begin
      row.rowid = side.rowid_base + 64'(index);
    end
    return row;
  endfunction

  function automatic bit predicate_holds(predicate_t predicate, longint unsigned set_value[16],
                                         input_row_t row);
    /*verilator no_inline_task*/
    longint unsigned value;
    bit is_null;
    case (predicate.column)
      COLUMN_KEY0: begin
        value = row.key0;
        is_null = row.null0;
      end
      COLUMN_KEY1: begin
        value = row.key1;
        is_null = row.null1;
      end
      default: begin
        value = row.filter;
        is_null = row.null_filter;
      end
    endcase
    if (is_null) return 1'b0;
    case (predicate.op)
      PREDICATE_RANGE:   return predicate.lo <= value && value <= predicate.hi;
      PREDICATE_EQUAL:   return value == predicate.lo;
      PREDICATE_UNEQUAL: return value != predicate.lo;
      default: begin
        for (int i = 0; i < int'(predicate.hi[4:0]) && i < 16; i++) begin
          if (set_value[i] == value) return 1'b1;
        end
        return 1'b0;
      end
    endcase
  endfunction

  function automatic bit row_selected(op_job_t job, int index);
    /*verilator no_inline_task*/
    input_row_t row = input_row(job, index);
    foreach (job.predicate[p]) begin
      if (job.predicate[p].enable && !predicate_holds(job.predicate[p], job.set_value, row)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int unsigned selected_rows(op_job_t job);
    /*verilator no_inline_task*/
    int unsigned total = 0;
    for (int i = 0; i < int'(job.rows); i++) total += row_selected(job, i);
    return total;
  endfunction

  // ==========================================================================
  // JOB PLACEMENT
  // ==========================================================================
  function automatic op_job_t op_job_default(side_t side);
    /*verilator no_inline_task*/
    op_job_t job;
    job.descriptor = 0;
    job.opcode = OP_PARTITION;
    job.side = side;
    job.filter = -1;
    job.filter_width = 64;
    job.filter_signed = 1'b0;
    job.filter_nulls = 1'b0;
    foreach (job.predicate[p]) begin
      job.predicate[p].enable = 1'b0;
      job.predicate[p].column = 0;
      job.predicate[p].op = 0;
      job.predicate[p].lo = 0;
      job.predicate[p].hi = 0;
    end
    foreach (job.set_value[i]) job.set_value[i] = 0;
    job.rows = rh_keys_count(side.key0);
    job.record_bytes = (side.key1 >= 0) ? 24 : 16;
    job.fanout_log2 = 4;
    job.radix_shift = 0;
    job.hash_seed = 64'h5EED;
    job.output_nulls = 1'b0;
    job.bitmap = 1'b1;
    job.ioc = 1'b0;
    job.untouched = 1'b0;
    job.checked = 1'b0;
    return job;
  endfunction

  function automatic longint unsigned fill_buffer(longint unsigned bytes);
    /*verilator no_inline_task*/
    longint unsigned address = allocate(bytes == 0 ? 64 : bytes);
    rh_mem_fill(address, (bytes + 63) & ~64'h3F, FILL_PATTERN);
    return address;
  endfunction

  function automatic predicate_t predicate_new(int column, int op, longint unsigned lo,
                                               longint unsigned hi);
    /*verilator no_inline_task*/
    predicate_t predicate;
    predicate.enable = 1'b1;
    predicate.column = column;
    predicate.op = op;
    predicate.lo = lo;
    predicate.hi = hi;
    return predicate;
  endfunction

  // Places the job's inputs and outputs and posts it. shortfall[i] takes that many bytes off
  // output i's exact size.
  function automatic longint unsigned post_op(int unsigned ring, ref op_job_t job,
                                              input int shortfall[3],
                                              input int expect_code = -1);
    /*verilator no_inline_task*/
    longint unsigned param = new_param(job.hash_seed);
    longint unsigned config_bits = place_side_a(param, job.side);
    longint unsigned exact[3];
    longint unsigned descriptor;
    if (job.opcode == OP_PARTITION) begin
      config_bits |= rh_config_field("FANOUT_LOG2", job.fanout_log2);
      config_bits |= rh_config_field("RADIX_SHIFT", job.radix_shift);
      exact[0] = 64'(job.rows) * job.record_bytes;
      exact[1] = ((64'h1 << job.fanout_log2) + 1) * 8;
      exact[2] = job.output_nulls ? 64'(job.rows) : 0;
    end else begin
      int unsigned selected = selected_rows(job);
      if (job.filter >= 0 && !job.side.records) begin
        longint unsigned bytes;
        longint unsigned address = place_column(job.filter, job.filter_width, job.filter_nulls,
                                                job.side.rows_per_page, bytes);
        rh_param_set_column(param, 0, 3, address, bytes);
      end
      if (job.filter_signed) config_bits |= CFG_FILTER_SIGNED;
      foreach (job.predicate[p]) begin
        longint unsigned word = {59'd0, 2'(job.predicate[p].op), 2'(job.predicate[p].column),
                                 job.predicate[p].enable};
        rh_param_set_predicate(param, p, word, job.predicate[p].lo, job.predicate[p].hi);
      end
      foreach (job.set_value[i]) rh_param_set_set_value(param, i, job.set_value[i]);
      exact[0] = 64'(selected) * job.record_bytes;
      exact[1] = job.bitmap ? (64'(job.rows) + 7) / 8 : 0;
      exact[2] = job.output_nulls ? 64'(selected) : 0;
    end
    if (job.output_nulls) config_bits |= CFG_OUTPUT_NULLS;
    rh_param_set_config(param, config_bits);
    for (int i = 0; i < 3; i++) begin
      job.capacity[i] = exact[i] - 64'(shortfall[i]);
      job.allocated[i] = (exact[i] + 63) & ~64'h3F;
      job.address[i] = fill_buffer(exact[i]);
    end
    rh_param_set_output(param, 1, job.address[1], job.capacity[1]);
    rh_param_set_output(param, 2, job.address[2], job.capacity[2]);
    descriptor = post_job(ring, job.opcode, JOIN_INNER, param, job.address[0], job.capacity[0],
                          job.ioc, 1'b0, 1'b0, expect_code);
    for (int i = 0; i < 3; i++) u_monitor.add_region(descriptor, job.address[i], job.capacity[i]);
    job.descriptor = descriptor;
    job.checked = 1'b0;
    op_jobs.push_back(job);
    return descriptor;
  endfunction

  function automatic longint unsigned post_partition(int unsigned ring, side_t side,
                                                     int unsigned fanout_log2,
                                                     int unsigned radix_shift,
                                                     longint unsigned hash_seed,
                                                     bit output_nulls = 1'b0,
                                                     int expect_code = CODE_SUCCESS);
    /*verilator no_inline_task*/
    op_job_t job = op_job_default(side);
    job.fanout_log2 = fanout_log2;
    job.radix_shift = radix_shift;
    job.hash_seed = hash_seed;
    job.output_nulls = output_nulls;
    return post_op(ring, job, '{0, 0, 0}, expect_code);
  endfunction

  // ==========================================================================
  // CHECKS AFTER COMPLETION
  // ==========================================================================
  function automatic longint unsigned read_word(longint unsigned address);
    /*verilator no_inline_task*/
    return rh_mem_read_u64(address);
  endfunction

  // Every input row leaves a PARTITION exactly once, in the partition its keys hash to, and
  // the offset table and null array agree with output 0.
  function automatic void partition_invariant(op_job_t job);
    /*verilator no_inline_task*/
    int unsigned fanout = 1 << job.fanout_log2;
    longint unsigned offset[$];
    int index_of[longint unsigned];
    bit seen[];
    int unsigned bad = 0;
    bit two_keys = job.side.key1 >= 0;
    for (int p = 0; p <= int'(fanout); p++) offset.push_back(read_word(job.address[1] + 8 * p));
    if (offset[0] != 0 || offset[fanout] != 64'(job.rows) * job.record_bytes) begin
      error($sformatf("PARTITION %h offset table spans %0d to %0d, expected 0 to %0d",
                      job.descriptor, offset[0], offset[fanout], job.rows * job.record_bytes));
      return;
    end
    for (int p = 0; p < int'(fanout); p++) begin
      if (offset[p] > offset[p+1] || offset[p] % job.record_bytes != 0) begin
        error($sformatf("PARTITION %h offset %0d of partition %0d out of order or off a record",
                        job.descriptor, offset[p], p));
        return;
      end
    end
    for (int i = 0; i < int'(job.rows); i++) begin
      input_row_t row = input_row(job, i);
      index_of[row.rowid] = i;
    end
    if (index_of.size() != job.rows) begin
      error("the PARTITION check needs distinct row identifiers");
      return;
    end
    seen = new[job.rows];
    for (int p = 0; p < int'(fanout); p++) begin
      for (longint unsigned at = offset[p]; at < offset[p+1]; at += job.record_bytes) begin
        longint unsigned record = job.address[0] + at;
        longint unsigned key0 = read_word(record);
        longint unsigned key1 = two_keys ? read_word(record + 8) : 0;
        longint unsigned rowid = read_word(record + job.record_bytes - 8);
        longint unsigned position = at / job.record_bytes;
        input_row_t row;
        if (!index_of.exists(rowid)) begin
          if (bad++ < 5) error($sformatf("PARTITION %h record %0d has unknown row identifier %h",
                                         job.descriptor, position, rowid));
          continue;
        end
        if (seen[index_of[rowid]]) begin
          if (bad++ < 5) error($sformatf("PARTITION %h row %h leaves twice", job.descriptor,
                                         rowid));
          continue;
        end
        seen[index_of[rowid]] = 1'b1;
        row = input_row(job, index_of[rowid]);
        if (key0 != row.key0 || key1 != row.key1) begin
          if (bad++ < 5) error($sformatf("PARTITION %h row %h keys %h %h, input %h %h",
                                         job.descriptor, rowid, key0, key1, row.key0, row.key1));
        end
        if (partition_of(job.hash_seed, row.key0, row.key1, two_keys, job.radix_shift,
                         job.fanout_log2) != p) begin
          if (bad++ < 5) error($sformatf("PARTITION %h row %h in partition %0d", job.descriptor,
                                         rowid, p));
        end
        if (job.output_nulls &&
            rh_mem_read_u8(job.address[2] + position) != {row.null1, row.null0}) begin
          if (bad++ < 5) error($sformatf("PARTITION %h null byte %0d is %h", job.descriptor,
                                         position, rh_mem_read_u8(job.address[2] + position)));
        end
      end
    end
    foreach (seen[i]) begin
      if (!seen[i] && bad++ < 5) error($sformatf("PARTITION %h lost input row %0d",
                                                 job.descriptor, i));
    end
  endfunction

  // Runs the checks of the testbench on every completed job it placed.
  function automatic void verify_op_jobs();
    /*verilator no_inline_task*/
    foreach (op_jobs[j]) begin
      op_job_t job = op_jobs[j];
      int unsigned status_word;
      if (job.checked || !jobs.exists(job.descriptor) || !jobs[job.descriptor].checked) continue;
      if (jobs[job.descriptor].revoked) continue;
      op_jobs[j].checked = 1'b1;
      op_jobs_verified++;
      status_word = rh_desc_status_word(job.descriptor);
      if (status_word[7:0] == CODE_UNSUPPORTED) begin
        error($sformatf("opcode %0d at %h completed UNSUPPORTED", job.opcode, job.descriptor));
      end
      if (job.untouched) begin
        for (int i = 0; i < 3; i++) begin
          if (rh_mem_count_unlike(job.address[i], job.allocated[i], FILL_PATTERN) != 0) begin
            error($sformatf("job at %h failed with code %h but wrote output %0d",
                            job.descriptor, status_word[7:0], i));
          end
        end
      end
      if (status_word[7:0] != CODE_SUCCESS) continue;
      if (job.opcode == OP_PARTITION) begin
        partition_invariant(job);
      end else if (rh_mem_read_u64(job.descriptor + 16) != 64'(selected_rows(job))) begin
        error($sformatf("FILTER at %h selected %0d rows, the testbench counts %0d",
                        job.descriptor, rh_mem_read_u64(job.descriptor + 16), selected_rows(job)));
      end
    end
  endfunction

  task automatic complete_op_jobs(int unsigned count, longint unsigned limit = 300_000);
    /*verilator no_inline_task*/
    complete_jobs(count, limit);
    verify_op_jobs();
  endtask

  // ==========================================================================
  // KEY SETS
  // ==========================================================================
  function automatic int masked_keys(int count, int unsigned width, longint unsigned key_seed);
    /*verilator no_inline_task*/
    int set = uniform_keys(count, key_seed);
    if (width < 64) rh_keys_mask(set, width);
    return set;
  endfunction

  function automatic side_t part_side(int rows, int unsigned width = 64, bit two_keys = 1'b0,
                                      bit records = 1'b0, bit nulls = 1'b0);
    /*verilator no_inline_task*/
    side_t side = side_default(masked_keys(rows, width, next_random64()), width);
    if (two_keys) side.key1 = masked_keys(rows, width, next_random64());
    side.rowid_base = 64'h0100_0000_0000 + 64'(next_random());
    side.rows_per_page = 97 + next_random() % 300;
    side.records = records;
    if (nulls) begin
      rh_keys_set_nulls(side.key0, 100, next_random64());
      if (two_keys) rh_keys_set_nulls(side.key1, 100, next_random64());
      side.nulls = !records;
      side.record_nulls = records;
    end
    return side;
  endfunction

  // ==========================================================================
  // 21. PARTITION FAN-OUTS AND SHIFTS
  // ==========================================================================
  task automatic test_partition_fanouts();
    /*verilator no_inline_task*/
    int unsigned shifts[5] = '{0, 7, 13, 24, 28};
    engine_enable();
    setup_ring(0, 16);
    for (int log2 = 4; log2 <= 8; log2++) begin
      foreach (shifts[s]) begin
        int unsigned shift = (shifts[s] + log2 > 32) ? 32 - log2 : shifts[s];
        int rows = 150 + next_random() % 700;
        void'(post_partition(0, part_side(rows, 64, s % 2, s == 3, s == 4), log2, shift,
                             next_random64(), s >= 2));
      end
      doorbell(0);
      complete_op_jobs(5);
    end

    // Empty partitions: fewer rows than partitions, and no rows at all
    void'(post_partition(0, part_side(40), 8, 3, 64'h11));
    void'(post_partition(0, part_side(0), 6, 0, 64'h12, 1'b1));

    // One partition holds every row: equal keys, and keys that are all null
    begin
      side_t side = side_default(rh_keys_new());
      rh_keys_gen_equal(side.key0, 500, 64'hDEAD_BEEF);
      side.rowid = sequential_keys(500, 9, 7);
      void'(post_partition(0, side, 8, 11, 64'h13));
      side = side_default(rh_keys_new());
      rh_keys_gen_equal(side.key0, 300, 64'h1234);
      rh_keys_set_nulls(side.key0, 1000, 1);
      side.nulls = 1'b1;
      void'(post_partition(0, side, 5, 0, 64'h14, 1'b1));
    end

    // Partition edges off the 64-byte lines: a few 16-byte records, and 24-byte records
    void'(post_partition(0, part_side(16), 4, 0, 64'h15));
    void'(post_partition(0, part_side(333, 64, 1'b1), 4, 2, 64'h16, 1'b1));
    doorbell(0);
    complete_op_jobs(6);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 22. PARTITION INPUTS
  // ==========================================================================
  task automatic test_partition_inputs();
    /*verilator no_inline_task*/
    int unsigned widths[5] = '{8, 13, 16, 32, 64};
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 4, 1'b1);

    // Pages of every kind, one and two keys, signed and unsigned, with and without nulls
    foreach (widths[w]) begin
      for (int kind = 0; kind < 4; kind++) begin
        side_t side = part_side(200 + next_random() % 400, widths[w], kind[0], 1'b0, kind[1]);
        side.signed0 = (w + kind) % 2;
        side.signed1 = !side.signed0;
        side.width1 = widths[(w + 2) % 5];
        if (side.key1 >= 0) rh_keys_mask(side.key1, side.width1);
        if (kind == 3) side = with_rowids(side, 64'h7700 + w);
        void'(post_partition(0, side, 4 + (w + kind) % 5, kind * 3, next_random64(), kind[1]));
      end
      doorbell(0);
      complete_op_jobs(4);
    end

    // Record streams, with and without a null array and OUTPUT_NULLS
    for (int kind = 0; kind < 8; kind++) begin
      side_t side = part_side(100 + next_random() % 500, 64, kind[0], 1'b1, kind[1]);
      if (kind == 5) side.rowid = sequential_keys(rh_keys_count(side.key0), 64'hF000, 5);
      void'(post_partition(0, side, 4 + kind % 5, 20 - kind, next_random64(), kind[2]));
    end
    doorbell(0);
    complete_op_jobs(8);

    // Chain mode, where output 0 is at word 20
    for (int i = 0; i < 3; i++) begin
      void'(post_partition(1, part_side(300, 32, i[0], i == 2, 1'b1), 6, 9, next_random64(),
                           1'b1));
    end
    doorbell(1);
    complete_op_jobs(3);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 23. PARTITION OUTPUT SIZES
  // ==========================================================================
  task automatic test_partition_capacity();
    /*verilator no_inline_task*/
    engine_enable();
    setup_ring(0, 16);
    for (int records = 0; records < 2; records++) begin
      side_t side = part_side(257, 64, records[0], records[0], 1'b1);
      op_job_t job = op_job_default(side);
      job.fanout_log2 = 5 + records;
      job.radix_shift = 3;
      job.output_nulls = 1'b1;

      // Every output exactly at capacity, then each one byte short
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
      for (int i = 0; i < 3; i++) begin
        int shortfall[3] = '{0, 0, 0};
        shortfall[i] = 1;
        job.untouched = 1'b1;
        void'(post_op(0, job, shortfall, CODE_OVERFLOW));
        job.untouched = 1'b0;
      end

      // Without OUTPUT_NULLS output 2 may be empty
      job.output_nulls = 1'b0;
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
      doorbell(0);
      complete_op_jobs(5);
    end

    // No rows still needs the offset table
    begin
      op_job_t job = op_job_default(part_side(0));
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
      job.untouched = 1'b1;
      void'(post_op(0, job, '{0, 1, 0}, CODE_OVERFLOW));
      doorbell(0);
      complete_op_jobs(2);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // 24. PARTITION PARAMETER RULES
  // ==========================================================================
  task automatic test_partition_rules();
    /*verilator no_inline_task*/
    int unsigned rules[5][2] = '{'{3, 0}, '{9, 0}, '{4, 29}, '{8, 25}, '{6, 63}};
    engine_enable();
    setup_ring(0, 16);
    foreach (rules[r]) begin
      op_job_t job = op_job_default(part_side(100));
      job.fanout_log2 = rules[r][0];
      job.radix_shift = rules[r][1];
      job.untouched = 1'b1;
      void'(post_op(0, job, '{0, 0, 0}, CODE_DESC_ERROR));
    end

    // The largest legal field, misaligned outputs 1 and 2, a record stream of bad length
    begin
      op_job_t job = op_job_default(part_side(100));
      longint unsigned descriptor;
      job.fanout_log2 = 8;
      job.radix_shift = 24;
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
      job.output_nulls = 1'b1;
      job.untouched = 1'b1;
      descriptor = post_op(0, job, '{0, 0, 0}, CODE_DESC_ERROR);
      rh_param_set_output(jobs[descriptor].param, 2, op_jobs[$].address[2] + 8, 100);
      descriptor = post_op(0, job, '{0, 0, 0}, CODE_DESC_ERROR);
      rh_param_set_output(jobs[descriptor].param, 1, op_jobs[$].address[1] + 16, 2056);
      job = op_job_default(part_side(90, 64, 1'b0, 1'b1, 1'b1));
      job.untouched = 1'b1;
      descriptor = post_op(0, job, '{0, 0, 0}, CODE_DESC_ERROR);
      rh_param_set_word(jobs[descriptor].param, 5, rh_param_word(jobs[descriptor].param, 5) - 8);
      descriptor = post_op(0, job, '{0, 0, 0}, CODE_DESC_ERROR);
      rh_param_set_word(jobs[descriptor].param, 7, 89);
    end
    doorbell(0);
    complete_op_jobs(10);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 25. PARTITION CROSS-CHECK WITH NUMPY
  // ==========================================================================
  // Dumps the input rows and the outputs of each job, then has a short script redo the
  // partition with a stable argsort on the partition index.
  function automatic void partition_dump(op_job_t job, string path);
    /*verilator no_inline_task*/
    int file = $fopen(path, "w");
    int unsigned fanout = 1 << job.fanout_log2;
    bit two_keys = job.side.key1 >= 0;
    if (file == 0) begin
      error($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(file, "job %h %0d %0d %0d %0d %0d", job.hash_seed, job.fanout_log2, job.radix_shift,
              two_keys, job.output_nulls, job.rows);
    for (int i = 0; i < int'(job.rows); i++) begin
      input_row_t row = input_row(job, i);
      $fdisplay(file, "in %h %h %h %0d", row.key0, row.key1, row.rowid, {row.null1, row.null0});
    end
    for (int i = 0; i < int'(job.rows); i++) begin
      longint unsigned record = job.address[0] + 64'(i) * job.record_bytes;
      $fdisplay(file, "out %h %h %h %0d", read_word(record),
                two_keys ? read_word(record + 8) : 64'h0, read_word(record + job.record_bytes - 8),
                job.output_nulls ? rh_mem_read_u8(job.address[2] + i) : 0);
    end
    for (int p = 0; p <= int'(fanout); p++) begin
      $fdisplay(file, "offset %h", read_word(job.address[1] + 8 * p));
    end
    $fclose(file);
  endfunction

  task automatic test_partition_numpy();
    /*verilator no_inline_task*/
    string out_dir = "build";
    string run_name = "partition_numpy";
    string paths = "";
    int status;
    void'($value$plusargs("out_dir=%s", out_dir));
    void'($value$plusargs("run_name=%s", run_name));
    engine_enable();
    setup_ring(0, 16);
    for (int i = 0; i < 6; i++) begin
      side_t side = part_side(400 + 300 * i, i == 2 ? 20 : 64, i[0], i >= 4, i >= 2);
      if (i == 3) side.signed0 = 1'b1;
      void'(post_partition(0, side, 4 + (3 * i) % 5, (11 * i) % 25, next_random64(), i[1]));
    end
    doorbell(0);
    complete_op_jobs(6);
    foreach (op_jobs[j]) begin
      string path = $sformatf("%s/%s.job%0d.txt", out_dir, run_name, j);
      if (rh_desc_status_word(op_jobs[j].descriptor) % 256 != CODE_SUCCESS) continue;
      partition_dump(op_jobs[j], path);
      paths = {paths, " ", path};
    end
    if (paths == "") begin
      error("no PARTITION job succeeded, so nothing was cross-checked");
    end else begin
      status = $system($sformatf("python3 dv/scripts/partition_check.py%s", paths));
      if (status != 0) error($sformatf("the NumPy cross-check failed with status %0d", status));
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // 26. SCATTER AND FILTER RATES
  // ==========================================================================
  // Write beats inside one range, counted from the W channel in write address order
  longint unsigned rate_low = 0;
  longint unsigned rate_high = 0;
  longint unsigned rate_first = 0;
  longint unsigned rate_last = 0;
  longint unsigned rate_bytes = 0;
  longint unsigned rate_burst_address[$];
  int unsigned     rate_burst_beats[$];
  int unsigned     rate_beat = 0;
  longint unsigned rate_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      rate_burst_address.delete();
      rate_burst_beats.delete();
      rate_beat = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        rate_burst_address.push_back(longint'(m_axi_awaddr));
        rate_burst_beats.push_back(int'(m_axi_awlen) + 1);
      end
      if (m_axi_wvalid && m_axi_wready && rate_burst_address.size() != 0) begin
        rate_line = rate_burst_address[0] + 64 * rate_beat;
        if (rate_line >= rate_low && rate_line < rate_high) begin
          if (rate_first == 0) rate_first = cycle;
          rate_last = cycle;
          rate_bytes += $countones(m_axi_wstrb);
        end
        rate_beat++;
        if (rate_beat == rate_burst_beats[0]) begin
          void'(rate_burst_address.pop_front());
          void'(rate_burst_beats.pop_front());
          rate_beat = 0;
        end
      end
    end
  end

  task automatic test_partition_rate(int unsigned fanout_log2);
    /*verilator no_inline_task*/
    side_t side = part_side(32_768, 64, 1'b0, 1'b1);
    longint unsigned descriptor;
    real rate;
    engine_enable();
    setup_ring(0, 8);
    descriptor = post_partition(0, side, fanout_log2, 0, 64'hFA57 + fanout_log2);
    rate_low = op_jobs[$].address[0];
    rate_high = rate_low + op_jobs[$].capacity[0];
    rate_first = 0;
    rate_bytes = 0;
    doorbell(0);
    complete_op_jobs(1, 2_000_000);
    if (rate_bytes < 64'(32_768) * 16) begin
      error($sformatf("the scatter pass wrote %0d bytes of output 0", rate_bytes));
    end else begin
      rate = 32_768.0 / real'(rate_last - rate_first + 1);
      $display("MEASURE partition_scatter_rate_fanout_%0d %0.2f", 1 << fanout_log2, rate);
      $display("MEASURE partition_writes_outstanding_peak %0d", u_mem.writes_outstanding_peak);
      if (rate < 3.6) error($sformatf("scatter rate %0.2f records per cycle, at least 3.6 needed",
                                      rate));
    end
    check_jobs_done();
  endtask

  task automatic test_filter_rate();
    /*verilator no_inline_task*/
    side_t side = side_default(uniform_keys(65_536, 64'hF117 * 64'(seed)));
    op_job_t job;
    longint unsigned column;
    int watch;
    real rate;
    engine_enable();
    setup_ring(0, 8);
    side.rows_per_page = 4096;
    job = op_job_default(side);
    job.opcode = OP_FILTER;
    job.bitmap = 1'b1;
    job.predicate[0] = predicate_new(COLUMN_KEY0, PREDICATE_RANGE, 0, 64'h7FFF_FFFF_FFFF_FFFF);
    void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
    column = rh_param_word(jobs[op_jobs[$].descriptor].param, 4);
    watch = u_mem.add_watch(column, column + rh_param_word(jobs[op_jobs[$].descriptor].param, 5));
    rate_low = op_jobs[$].address[0];
    rate_high = rate_low + op_jobs[$].capacity[0];
    rate_first = 0;
    rate_bytes = 0;
    doorbell(0);
    complete_op_jobs(1, 2_000_000);

    // From the first read of the column to the last record written
    if (rate_bytes == 0 || rate_last < u_mem.watch_first_read[watch]) begin
      error("the FILTER wrote no output, so its rate is not measured");
    end else begin
      rate = 65_536.0 / real'(rate_last - u_mem.watch_first_read[watch] + 1);
      $display("MEASURE filter_rows_per_cycle %0.2f (selected %0d of 65536)", rate,
               rh_mem_read_u64(op_jobs[$].descriptor + 16));
    end
    check_jobs_done();
  endtask

  // A quarter of the rows selected: 8 rows of 8 bytes come in per beat and 2 records of 16
  // bytes leave, with 1 byte of bitmap, so the output stays under the 64 bytes per cycle of
  // the write port and the input side sets the rate. The input is timed on the column's own
  // read beats, header and trailer lines included, so the read latency does not count.
  task automatic test_filter_rate_quarter();
    side_t side = side_default(uniform_keys(65_536, 64'hF118 * 64'(seed)));
    op_job_t job;
    longint unsigned column;
    longint unsigned column_bytes;
    int watch;
    real input_rate;
    real rate;
    engine_enable();
    setup_ring(0, 8);
    side.rows_per_page = 4096;
    job = op_job_default(side);
    job.opcode = OP_FILTER;
    job.bitmap = 1'b1;
    job.predicate[0] = predicate_new(COLUMN_KEY0, PREDICATE_RANGE, 0, 64'h3FFF_FFFF_FFFF_FFFF);
    void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
    column = rh_param_word(jobs[op_jobs[$].descriptor].param, 4);
    column_bytes = rh_param_word(jobs[op_jobs[$].descriptor].param, 5);
    watch = u_mem.add_watch(column, column + column_bytes);
    rate_low = op_jobs[$].address[0];
    rate_high = rate_low + op_jobs[$].capacity[0];
    rate_first = 0;
    rate_bytes = 0;
    doorbell(0);
    complete_op_jobs(1, 2_000_000);

    if (rate_bytes == 0 || u_mem.watch_last_read[watch] <= u_mem.watch_first_read[watch]) begin
      error("the FILTER read or wrote nothing, so its rate is not measured");
    end else begin
      input_rate = real'(column_bytes) /
          real'(u_mem.watch_last_read[watch] - u_mem.watch_first_read[watch] + 1);
      rate = 65_536.0 / real'(rate_last - u_mem.watch_first_read[watch] + 1);
      $display("MEASURE filter_input_bytes_per_cycle_quarter %0.2f (selected %0d of 65536)",
               input_rate, rh_mem_read_u64(op_jobs[$].descriptor + 16));
      $display("MEASURE filter_rows_per_cycle_quarter %0.2f, first read to last record", rate);
      if (input_rate < 64.0) begin
        error($sformatf("FILTER input %0.2f bytes per cycle with its output under the port rate, target 64",
                        input_rate));
      end
    end
    check_jobs_done();
  endtask

  // Predicates that would hold on the value 0 never hold on a null, which reads as 0. Key 0,
  // key 1 and the filter column carry zeros and nulls, from pages and from records.
  function automatic int zero_keys(int count, int unsigned width);
    int set = rh_keys_new();
    longint unsigned values[4] = '{0, 1, 2, 64'hFF};
    for (int i = 0; i < count; i++) rh_keys_push(set, values[next_random() % 4], 0);
    rh_keys_mask(set, width);
    rh_keys_set_nulls(set, 300, next_random64());
    return set;
  endfunction

  task automatic test_filter_nulls();
    int posted = 0;
    engine_enable();
    setup_ring(0, 16);
    for (int records = 0; records < 2; records++) begin
      for (int column = 0; column < (records ? 2 : 3); column++) begin
        for (int op = 0; op < 4; op++) begin
          int unsigned width = records ? 32 : 16;
          side_t side = side_default(zero_keys(180, width), width);
          op_job_t job;
          side.key1 = zero_keys(180, width);
          side.signed0 = records;
          side.signed1 = records;
          side.nulls = !records;
          side.records = records;
          side.record_nulls = records;
          side.rows_per_page = 61;
          job = op_job_default(side);
          job.opcode = OP_FILTER;
          if (!records) begin
            job.filter = zero_keys(180, width);
            job.filter_width = width;
            job.filter_nulls = 1'b1;
          end
          case (op)
            PREDICATE_RANGE:   job.predicate[op] = predicate_new(column, op, 0, 64'h1);
            PREDICATE_EQUAL:   job.predicate[op] = predicate_new(column, op, 0, 0);
            PREDICATE_UNEQUAL: job.predicate[op] = predicate_new(column, op, 64'h2, 0);
            default: begin
              job.set_value[0] = 64'h2;
              job.set_value[1] = 0;
              job.predicate[op] = predicate_new(column, op, 0, 64'h2);
            end
          endcase
          job.output_nulls = 1'b1;
          void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
          posted++;
        end
      end
      doorbell(0);
      complete_op_jobs(records ? 8 : 12);
    end
    check_jobs_done();
  endtask

  // Pages of 8-bit and 32-bit keys with implicit row identifiers write 16 and 4 times their
  // input bytes, so output 0 is sized from rows times the record size and nothing else.
  task automatic test_partition_capacity_narrow();
    int unsigned widths[2] = '{8, 32};
    engine_enable();
    setup_ring(0, 16);
    foreach (widths[w]) begin
      side_t side = part_side(1500, widths[w], 1'b0, 1'b0, w == 1);
      op_job_t job = op_job_default(side);
      side.rows_per_page = 700;
      job.side = side;
      job.fanout_log2 = 8;
      job.output_nulls = w == 1;
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
      for (int i = 0; i < 3; i++) begin
        int shortfall[3] = '{0, 0, 0};
        if (i == 2 && !job.output_nulls) continue;
        shortfall[i] = i == 0 ? 16 : 1;
        job.untouched = 1'b1;
        void'(post_op(0, job, shortfall, CODE_OVERFLOW));
        job.untouched = 1'b0;
      end
      doorbell(0);
      complete_op_jobs(w == 1 ? 4 : 3);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // 27. FILTER PREDICATES
  // ==========================================================================
  // Key 0, key 1 and the filter column drawn from a small domain around the corners of the
  // width, each with nulls.
  function automatic int corner_keys(int count, int unsigned width, bit is_signed);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    rh_keys_gen_corners(set, count / 4, width, is_signed, next_random64());
    for (int i = count / 4; i < count; i++) rh_keys_push(set, next_random() % 12, 0);
    rh_keys_shuffle(set, next_random64());
    rh_keys_mask(set, width);
    rh_keys_set_nulls(set, 120, next_random64());
    return set;
  endfunction

  function automatic op_job_t filter_job(int rows, int unsigned width, bit is_signed,
                                         bit records = 1'b0);
    /*verilator no_inline_task*/
    side_t side = side_default(corner_keys(rows, width, is_signed), width);
    op_job_t job;
    side.key1 = corner_keys(rows, width, !is_signed);
    side.signed0 = is_signed;
    side.signed1 = records ? is_signed : !is_signed;
    side.nulls = !records;
    side.records = records;
    side.record_nulls = records;
    side.rows_per_page = 50 + next_random() % 100;
    side.rowid_base = 64'h0200_0000 + 64'(next_random() % 1000);
    job = op_job_default(side);
    job.opcode = OP_FILTER;
    if (!records) begin
      job.filter = corner_keys(rows, width, is_signed);
      job.filter_width = width;
      job.filter_signed = is_signed;
      job.filter_nulls = 1'b1;
    end
    return job;
  endfunction

  // A value of the column taken from a random row, null rows read as 0
  function automatic longint unsigned column_value(op_job_t job, int column);
    /*verilator no_inline_task*/
    input_row_t row = input_row(job, int'(next_random() % job.rows));
    case (column)
      COLUMN_KEY0: return row.key0;
      COLUMN_KEY1: return row.key1;
      default:     return row.filter;
    endcase
  endfunction

  function automatic predicate_t random_predicate(ref op_job_t job, input int column, int op,
                                                  int set_count = 1);
    /*verilator no_inline_task*/
    longint unsigned a = column_value(job, column);
    longint unsigned b = column_value(job, column);
    case (op)
      PREDICATE_RANGE: return predicate_new(column, op, a < b ? a : b, a < b ? b : a);
      PREDICATE_SET: begin
        for (int i = 0; i < 16; i++) begin
          job.set_value[i] = (i % 3 == 2) ? next_random64() : column_value(job, column);
        end
        return predicate_new(column, op, 0, 64'hFFFF_FF00 | 64'(set_count));
      end
      default: return predicate_new(column, op, a, 0);
    endcase
  endfunction

  task automatic test_filter_predicates();
    /*verilator no_inline_task*/
    int unsigned widths[6] = '{8, 16, 32, 64, 64, 24};
    bit signs[6] = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
    int set_counts[3] = '{0, 1, 16};
    int posted = 0;
    engine_enable();
    setup_ring(0, 16);

    // Every OP on every column, signed and unsigned widths
    foreach (widths[w]) begin
      for (int column = 0; column < 3; column++) begin
        for (int op = 0; op < 4; op++) begin
          op_job_t job = filter_job(150 + next_random() % 150, widths[w], signs[w]);
          job.predicate[(column + op) % 4] = random_predicate(job, column, op,
                                                              set_counts[(w + column) % 3]);
          job.output_nulls = op[0];
          job.bitmap = !(op == 2 && column == 1);
          void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
          posted++;
        end
        doorbell(0);
        complete_op_jobs(4);
      end
    end

    // Set predicates of 0, 1 and 16 values
    foreach (set_counts[c]) begin
      op_job_t job = filter_job(200, 32, 1'b0);
      job.predicate[0] = random_predicate(job, c, PREDICATE_SET, set_counts[c]);
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
    end

    // No predicate, then two, three and four ANDed
    for (int count = 0; count <= 4; count++) begin
      op_job_t job = filter_job(300, 16, count[0]);
      if (count == 1) continue;
      for (int p = 0; p < count; p++) begin
        job.predicate[p] = random_predicate(job, int'(next_random() % 3),
                                            p == 0 ? PREDICATE_UNEQUAL : int'(next_random() % 4),
                                            16);
      end
      job.output_nulls = 1'b1;
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
    end
    doorbell(0);
    complete_op_jobs(7);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 28. FILTER OUTPUTS AND RULES
  // ==========================================================================
  task automatic test_filter_outputs();
    /*verilator no_inline_task*/
    engine_enable();
    setup_ring(0, 16);

    // Pages and records, bitmap on and off, with and without OUTPUT_NULLS
    for (int kind = 0; kind < 8; kind++) begin
      op_job_t job = filter_job(301 + kind, kind[2] ? 64 : 20, kind[0], kind[2]);
      job.predicate[1] = random_predicate(job, kind[0], PREDICATE_RANGE);
      job.bitmap = kind[1];
      job.output_nulls = kind[0] ^ kind[1];
      if (kind == 6) job.side.key1 = -1;
      if (kind == 6) job.record_bytes = 16;
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
    end
    doorbell(0);
    complete_op_jobs(8);

    // Each output one byte short; the buffers may hold part of the output, but nothing
    // lands outside them
    for (int i = 0; i < 3; i++) begin
      op_job_t job = filter_job(260, 32, 1'b1);
      int shortfall[3] = '{0, 0, 0};
      shortfall[i] = 1;
      job.predicate[0] = random_predicate(job, COLUMN_FILTER, PREDICATE_UNEQUAL);
      job.output_nulls = 1'b1;
      void'(post_op(0, job, shortfall, CODE_OVERFLOW));
    end

    // No rows, and a bitmap capacity of 0 with a misaligned address that is never used
    begin
      op_job_t job = filter_job(0, 32, 1'b0);
      longint unsigned descriptor;
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
      job = filter_job(70, 64, 1'b0);
      job.bitmap = 1'b0;
      descriptor = post_op(0, job, '{0, 0, 0}, CODE_SUCCESS);
      rh_param_set_output(jobs[descriptor].param, 1, op_jobs[$].address[1] + 8, 0);
    end
    doorbell(0);
    complete_op_jobs(5);

    // DESC_ERROR: COLUMN 3, key 1 without KEY1_ENABLE, an absent filter column, 17 set values
    for (int rule = 0; rule < 4; rule++) begin
      op_job_t job = filter_job(120, 16, 1'b0);
      job.untouched = 1'b1;
      case (rule)
        0: job.predicate[2] = predicate_new(3, PREDICATE_EQUAL, 0, 0);
        1: begin
          job.side.key1 = -1;
          job.record_bytes = 16;
          job.predicate[3] = predicate_new(COLUMN_KEY1, PREDICATE_EQUAL, 0, 0);
        end
        2: begin
          job.filter = -1;
          job.predicate[0] = predicate_new(COLUMN_FILTER, PREDICATE_RANGE, 0, 5);
        end
        default: job.predicate[1] = predicate_new(COLUMN_KEY0, PREDICATE_SET, 0, 17);
      endcase
      void'(post_op(0, job, '{0, 0, 0}, CODE_DESC_ERROR));
    end

    // The same predicates disabled are ignored
    begin
      op_job_t job = filter_job(120, 16, 1'b0);
      job.predicate[0] = predicate_new(3, PREDICATE_EQUAL, 0, 0);
      job.predicate[1] = predicate_new(COLUMN_KEY0, PREDICATE_SET, 0, 17);
      job.predicate[0].enable = 1'b0;
      job.predicate[1].enable = 1'b0;
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
    end
    doorbell(0);
    complete_op_jobs(5);
    check_jobs_done();
  endtask

  // ==========================================================================
  // 29. ERRORS, ABORT AND RING RESET IN MID-JOB
  // ==========================================================================
  // A PARTITION or FILTER large enough to be caught in its scatter or write phase
  function automatic op_job_t long_job(int opcode);
    /*verilator no_inline_task*/
    op_job_t job;
    if (opcode == OP_PARTITION) begin
      job = op_job_default(part_side(12_000, 64, 1'b0, 1'b0, 1'b1));
      job.fanout_log2 = 7;
      job.output_nulls = 1'b1;
    end else begin
      job = filter_job(12_000, 64, 1'b0);
      job.predicate[0] = predicate_new(COLUMN_KEY1, PREDICATE_UNEQUAL, 64'h7, 0);
      job.output_nulls = 1'b1;
    end
    return job;
  endfunction

  function automatic op_job_t small_job(int opcode);
    /*verilator no_inline_task*/
    op_job_t job;
    if (opcode == OP_PARTITION) begin
      job = op_job_default(part_side(500, 32, 1'b1));
      job.fanout_log2 = 6;
    end else begin
      job = filter_job(500, 32, 1'b1);
      job.predicate[2] = predicate_new(COLUMN_FILTER, PREDICATE_RANGE, 0, 64'h8000_0000_0000_0005);
    end
    return job;
  endfunction

  task automatic wait_output_writes(op_job_t job, longint unsigned limit = 200_000);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    rate_low = job.address[0];
    rate_high = job.address[0] + job.capacity[0];
    rate_first = 0;
    rate_bytes = 0;
    while (rate_bytes < 4096 && cycle - start < limit) @(posedge clk);
    if (rate_bytes < 4096) error($sformatf("job at %h wrote no output", job.descriptor));
  endtask

  task automatic test_op_errors(int opcode);
    /*verilator no_inline_task*/
    op_job_t job;
    longint unsigned descriptor;
    longint unsigned line;
    engine_enable();
    setup_ring(0, 8);
    setup_ring(1, 8);

    // Read error in the key column, write errors in outputs 0, 1 and 2
    for (int fault = 0; fault < 4; fault++) begin
      job = (opcode == OP_PARTITION) ? op_job_default(part_side(900, 64, 1'b1, 1'b0, 1'b1))
                                     : filter_job(900, 64, 1'b0);
      job.opcode = opcode;
      job.output_nulls = 1'b1;
      if (opcode == OP_FILTER) job.predicate[0] = predicate_new(COLUMN_KEY0, PREDICATE_UNEQUAL,
                                                                 64'h5, 0);
      descriptor = post_op(0, job, '{0, 0, 0}, CODE_BUS_ERROR);
      case (fault)
        0: line = rh_param_word(jobs[descriptor].param, 4) + 64 * 5;
        1: line = op_jobs[$].address[0] + 64 * 7;
        2: line = op_jobs[$].address[1];
        default: line = op_jobs[$].address[2] + 64;
      endcase
      rh_mem_set_response(line, fault != 0, fault[0] ? SLVERR : DECERR);
      doorbell(0);
      complete_op_jobs(1);
      rh_mem_set_response(line, fault != 0, OKAY);

      // A clean job on the same ring
      job.descriptor = 0;
      void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
      doorbell(0);
      complete_op_jobs(1);
    end

    // Abort in mid-job, with the next job already posted behind it
    job = long_job(opcode);
    descriptor = post_op(0, job, '{0, 0, 0}, CODE_ABORTED);
    jobs[descriptor].forced_code = CODE_ABORTED;
    job = small_job(opcode);
    void'(post_op(0, job, '{0, 0, 0}, CODE_SUCCESS));
    doorbell(0);
    wait_output_writes(op_jobs[$-1]);
    axil_write(ring_reg(0, RING_CONTROL), 32'h3);
    complete_op_jobs(2, 1_000_000);
    axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);

    // Ring reset in mid-job; software takes the descriptors back and reposts
    job = long_job(opcode);
    void'(post_op(1, job, '{0, 0, 0}, -1));
    doorbell(1);
    wait_output_writes(op_jobs[$]);
    axil_write(ring_reg(1, RING_CONTROL), 32'h5);
    drain_checked();
    revoke(8'h02, 1'b1);
    op_jobs[$].checked = 1'b1;
    begin
      logic [31:0] status;
      longint unsigned start = cycle;
      do begin
        axil_read(ring_reg(1, RING_STATUS), status);
      end while (status[RING_RESET_BUSY] && cycle - start < 50_000);
      if (status[RING_RESET_BUSY]) begin
        error("the ring reset in mid-job never ended, so no clean job can follow it");
        dump_rings();
        finish_test();
      end
    end
    rh_model_ring_reset(1);
    ring_index[1] = 0;
    job = small_job(opcode);
    void'(post_op(1, job, '{0, 0, 0}, CODE_SUCCESS));
    axil_write(ring_reg(1, RING_CONTROL), 32'h1);
    doorbell(1);
    complete_op_jobs(pending_jobs(), 1_000_000);
    check_jobs_done();
  endtask

  // ==========================================================================
  // DISPATCH
  // ==========================================================================
  task automatic run_part_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 1;
    found = 1'b1;
    if (spec_mix(0) != 64'h7609_5B8B_B5E0_E358) error("the testbench hash misses its vector");
    case (name)
      "partition_fanouts":  fork test_partition_fanouts(); join
      "partition_inputs":   fork test_partition_inputs(); join
      "partition_capacity": fork test_partition_capacity(); join
      "partition_capacity_narrow": fork test_partition_capacity_narrow(); join
      "partition_rules":    fork test_partition_rules(); join
      "partition_numpy":    fork test_partition_numpy(); join
      "partition_rate_16":  fork test_partition_rate(4); join
      "partition_rate_256": fork test_partition_rate(8); join
      "partition_errors":   fork test_op_errors(OP_PARTITION); join
      "filter_predicates":  fork test_filter_predicates(); join
      "filter_outputs":     fork test_filter_outputs(); join
      "filter_rate":        fork test_filter_rate(); join
      "filter_rate_quarter": fork test_filter_rate_quarter(); join
      "filter_nulls":       fork test_filter_nulls(); join
      "filter_errors":      fork test_op_errors(OP_FILTER); join
      default:              found = 1'b0;
    endcase
    if (found && op_jobs_verified == 0) error("no PARTITION or FILTER job was checked");
  endtask

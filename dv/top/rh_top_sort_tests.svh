  // ==========================================================================
  // SORT AND SMJ: CONSTANTS AND STATE
  // ==========================================================================
  localparam longint unsigned SORT_CFG_SIDE_B_RECORDS = 64'h20;
  localparam longint unsigned SORT_CFG_SIDE_B_ROWID_COL = 64'h80;
  localparam longint unsigned SORT_CFG_SIDE_B_NULLS = 64'h200;
  localparam longint unsigned SORT_CFG_OUTPUT_NULLS = 64'h400;
  localparam int SORT_SHORT_NONE = 0;
  localparam int SORT_SHORT_OUTPUT = 1;
  localparam int SORT_SHORT_NULLS = 2;
  localparam int SORT_SHORT_SCRATCH = 3;
  localparam int SORT_MATCH_RANGE = 0;   // memory model error rule kinds
  localparam int SORT_BEAT_ALL = 0;
  localparam int SORT_BEAT_FIRST = 2;
  localparam int unsigned SORT_FILL = 8'hA5;

  // One SORT or SMJ as the testbench placed it
  typedef struct {
    longint unsigned descriptor;
    bit              smj;
    int              join_kind;
    side_t           side;             // side A, the probe side of an SMJ
    side_t           build;            // side B of an SMJ
    bit              output_nulls;
    longint unsigned output_address;
    longint unsigned output_bytes;
    longint unsigned nulls_address;
    longint unsigned nulls_bytes;
    longint unsigned scratch_address;
    longint unsigned scratch_bytes;
  } sort_job_t;

  // A row as the specification defines it, worked out here without the C model
  typedef struct {
    bit              null0;
    bit              null1;
    longint unsigned key0;
    longint unsigned key1;
    longint unsigned rowid;
  } sort_row_t;

  sort_job_t       sort_jobs[longint unsigned];
  longint unsigned sort_pending[$];
  int unsigned     sort_outputs_checked = 0;
  int unsigned     sort_dumps = 0;

  // ==========================================================================
  // SORT AND SMJ: REFERENCE ARITHMETIC
  // ==========================================================================
  function automatic longint unsigned sort_record_bytes(bit two_keys);
    /*verilator no_inline_task*/
    return two_keys ? 24 : 16;
  endfunction

  function automatic longint unsigned sort_scratch_need(longint unsigned rows, bit two_keys);
    /*verilator no_inline_task*/
    return rows * (sort_record_bytes(two_keys) + 1) + 128;
  endfunction

  function automatic longint unsigned sort_normalize(longint unsigned raw, int unsigned width,
                                                     bit is_signed);
    /*verilator no_inline_task*/
    longint unsigned mask = (width >= 64) ? ~64'h0 : (64'h1 << width) - 1;
    longint unsigned value = raw & mask;
    if (!is_signed) return value;
    if (width < 64 && ((value >> (width - 1)) & 64'h1) != 0) value |= ~mask;
    return value ^ 64'h8000_0000_0000_0000;
  endfunction

  // Row i of a side: a null key only exists where the input carries null flags, and it is
  // taken as 0. Record keys were normalized with the first key's width and sign.
  function automatic sort_row_t sort_row(side_t side, int index);
    /*verilator no_inline_task*/
    sort_row_t row;
    bit flags = side.records ? side.record_nulls : side.nulls;
    int unsigned width1 = side.records ? side.width0 : side.width1;
    bit signed1 = side.records ? side.signed0 : side.signed1;
    row.null0 = flags && rh_keys_is_null(side.key0, index) != 0;
    row.key0 = row.null0 ? 0 : sort_normalize(rh_keys_value(side.key0, index), side.width0,
                                              side.signed0);
    row.null1 = 1'b0;
    row.key1 = 0;
    if (side.key1 >= 0) begin
      row.null1 = flags && rh_keys_is_null(side.key1, index) != 0;
      row.key1 = row.null1 ? 0 : sort_normalize(rh_keys_value(side.key1, index), width1, signed1);
    end
    if (side.rowid < 0) row.rowid = side.rowid_base + 64'(index);
    else if (side.records) row.rowid = rh_keys_value(side.rowid, index);
    else row.rowid = sort_normalize(rh_keys_value(side.rowid, index), side.rowid_width, 1'b0);
    return row;
  endfunction

  // (key 0 not null, key 0, key 1 not null, key 1, row identifier) as one unsigned number
  function automatic bit [193:0] sort_tuple(sort_row_t row);
    /*verilator no_inline_task*/
    return {~row.null0, row.key0, ~row.null1, row.key1, row.rowid};
  endfunction

  function automatic longint unsigned smj_bytes(side_t probe, side_t build, int join_kind);
    /*verilator no_inline_task*/
    int unsigned groups[bit [127:0]];
    longint unsigned total = 0;
    for (int i = 0; i < rh_keys_count(build.key0); i++) begin
      sort_row_t row = sort_row(build, i);
      if (!row.null0 && !row.null1) begin
        if (groups.exists({row.key1, row.key0})) groups[{row.key1, row.key0}]++;
        else groups[{row.key1, row.key0}] = 1;
      end
    end
    for (int i = 0; i < rh_keys_count(probe.key0); i++) begin
      sort_row_t row = sort_row(probe, i);
      int unsigned found = 0;
      if (!row.null0 && !row.null1 && groups.exists({row.key1, row.key0})) begin
        found = groups[{row.key1, row.key0}];
      end
      case (join_kind)
        JOIN_INNER: total += 16 * longint'(found);
        JOIN_SEMI:  total += (found != 0) ? 8 : 0;
        default:    total += (found == 0) ? 8 : 0;
      endcase
    end
    return total;
  endfunction

  // ==========================================================================
  // SORT AND SMJ: SIDES AND JOBS
  // ==========================================================================
  // Keys of one column below a domain (0 for the whole width), a share of them null
  function automatic int sort_keys(int count, int unsigned width, longint unsigned domain = 0,
                                   int unsigned null_permille = 0);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    for (int i = 0; i < count; i++) begin
      longint unsigned value = next_random64();
      if (domain != 0) value = value % domain;
      rh_keys_push(set, value, 0);
    end
    if (null_permille != 0) rh_keys_set_nulls(set, null_permille, next_random64());
    if (width < 64) rh_keys_mask(set, width);
    return set;
  endfunction

  // Row identifiers below count / 2, so that some rows are equal in every field
  function automatic int sort_rowids(int count);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    for (int i = 0; i < count; i++) rh_keys_push(set, next_random() % (count / 2 + 1), 0);
    return set;
  endfunction

  function automatic side_t sort_page_side(int key0, int unsigned width0, bit signed0,
                                           bit nulls = 1'b0);
    /*verilator no_inline_task*/
    side_t side = side_default(key0, width0);
    side.signed0 = signed0;
    side.nulls = nulls;
    side.rows_per_page = 300 + next_random() % 400;
    side.rowid_base = 64'h7_0000_0000 + 64'(next_random() % 1000);
    return side;
  endfunction

  function automatic side_t sort_record_side(int key0, int unsigned width0, bit signed0,
                                             bit nulls = 1'b0);
    /*verilator no_inline_task*/
    side_t side = side_default(key0, width0);
    side.signed0 = signed0;
    side.records = 1'b1;
    side.record_nulls = nulls;
    side.rowid_base = 64'h9_0000_0000;
    return side;
  endfunction

  // Side B of an SMJ, laid out as place_side_a lays out side A
  function automatic longint unsigned sort_place_side_b(longint unsigned param, side_t side);
    /*verilator no_inline_task*/
    longint unsigned config_bits = 0;
    longint unsigned address;
    longint unsigned bytes;
    int unsigned rows = rh_keys_count(side.key0);
    rh_param_set_rowid_base(param, 1, side.rowid_base);
    if (side.records) begin
      address = allocate(rows * sort_record_bytes(side.key1 >= 0));
      bytes = rh_records_write(address, side.key0, side.key1, side.rowid, side.rowid_base,
                               side.width0, side.signed0);
      rh_param_set_column(param, 1, 0, address, bytes);
      config_bits |= SORT_CFG_SIDE_B_RECORDS;
      if (side.record_nulls) begin
        address = allocate(rows);
        bytes = rh_null_array_write(address, side.key0, side.key1);
        rh_param_set_column(param, 1, 1, address, bytes);
        config_bits |= SORT_CFG_SIDE_B_NULLS;
      end
      return config_bits;
    end
    if (side.signed0) config_bits |= CFG_KEY0_SIGNED;
    if (side.signed1) config_bits |= CFG_KEY1_SIGNED;
    address = place_column(side.key0, side.width0, side.nulls, side.rows_per_page, bytes);
    rh_param_set_column(param, 1, 0, address, bytes);
    if (side.key1 >= 0) begin
      address = place_column(side.key1, side.width1, side.nulls, side.rows_per_page, bytes);
      rh_param_set_column(param, 1, 1, address, bytes);
    end
    if (side.rowid >= 0) begin
      address = place_column(side.rowid, side.rowid_width, 1'b0, side.rows_per_page, bytes);
      rh_param_set_column(param, 1, 2, address, bytes);
      config_bits |= SORT_CFG_SIDE_B_ROWID_COL;
    end
    return config_bits;
  endfunction

  function automatic longint unsigned sort_buffer(longint unsigned bytes);
    /*verilator no_inline_task*/
    longint unsigned address = allocate(bytes == 0 ? 64 : bytes);
    rh_mem_fill(address, (bytes + 63) & ~64'h3F, SORT_FILL);
    return address;
  endfunction

  // Registers the job and the exact extent of every buffer it may write.
  function automatic void sort_register(sort_job_t job);
    /*verilator no_inline_task*/
    u_monitor.add_region(job.descriptor, job.output_address, job.output_bytes);
    if (job.output_nulls) u_monitor.add_region(job.descriptor, job.nulls_address, job.nulls_bytes);
    u_monitor.add_region(job.descriptor, job.scratch_address, job.scratch_bytes);
    sort_jobs[job.descriptor] = job;
    sort_pending.push_back(job.descriptor);
  endfunction

  // Posts a SORT whose buffers are exactly the required size, or one of them a byte short.
  // A scratch_bytes of 0 or more replaces the required scratch size.
  function automatic longint unsigned post_sort(int unsigned ring, side_t side,
                                                bit output_nulls = 1'b0,
                                                int expect_code = CODE_SUCCESS,
                                                int short_buffer = SORT_SHORT_NONE,
                                                longint scratch_bytes = -1);
    /*verilator no_inline_task*/
    longint unsigned param = new_param(64'h50F7);
    longint unsigned rows = rh_keys_count(side.key0);
    bit two_keys = side.key1 >= 0;
    longint unsigned config_bits;
    sort_job_t job;
    job.smj = 1'b0;
    job.join_kind = JOIN_INNER;
    job.side = side;
    job.build = side;
    job.output_nulls = output_nulls;
    job.output_bytes = rows * sort_record_bytes(two_keys);
    job.nulls_bytes = output_nulls ? rows : 0;
    job.scratch_bytes = scratch_bytes >= 0 ? scratch_bytes : sort_scratch_need(rows, two_keys);
    case (short_buffer)
      SORT_SHORT_OUTPUT:  job.output_bytes--;
      SORT_SHORT_NULLS:   job.nulls_bytes--;
      SORT_SHORT_SCRATCH: job.scratch_bytes--;
      default: ;
    endcase
    job.output_address = sort_buffer(job.output_bytes);
    job.nulls_address = sort_buffer(job.nulls_bytes);
    job.scratch_address = sort_buffer(job.scratch_bytes);
    config_bits = place_side_a(param, side);
    if (output_nulls) config_bits |= SORT_CFG_OUTPUT_NULLS;
    rh_param_set_config(param, config_bits);
    rh_param_set_output(param, 2, job.nulls_address, job.nulls_bytes);
    rh_param_set_output(param, 3, job.scratch_address, job.scratch_bytes);
    job.descriptor = post_job(ring, OP_SORT, JOIN_INNER, param, job.output_address,
                              job.output_bytes, 1'b0, 1'b0, 1'b0, expect_code);
    sort_register(job);
    return job.descriptor;
  endfunction

  // Posts an SMJ with four equal scratch parts just large enough for the larger side.
  function automatic longint unsigned post_smj(int unsigned ring, side_t probe, side_t build,
                                               int join_kind, int expect_code = CODE_SUCCESS,
                                               int short_buffer = SORT_SHORT_NONE);
    /*verilator no_inline_task*/
    longint unsigned param = new_param(64'h53A1);
    bit two_keys = probe.key1 >= 0;
    longint unsigned need_a = sort_scratch_need(rh_keys_count(probe.key0), two_keys);
    longint unsigned need_b = sort_scratch_need(rh_keys_count(build.key0), two_keys);
    longint unsigned part = ((need_a > need_b ? need_a : need_b) + 63) & ~64'h3F;
    longint unsigned config_bits;
    sort_job_t job;
    job.smj = 1'b1;
    job.join_kind = join_kind;
    job.side = probe;
    job.build = build;
    job.output_nulls = 1'b0;
    job.output_bytes = smj_bytes(probe, build, join_kind);
    job.nulls_bytes = 0;
    job.scratch_bytes = 4 * part;
    if (short_buffer == SORT_SHORT_OUTPUT) job.output_bytes--;
    if (short_buffer == SORT_SHORT_SCRATCH) job.scratch_bytes--;
    job.output_address = sort_buffer(job.output_bytes);
    job.nulls_address = 0;
    job.scratch_address = sort_buffer(job.scratch_bytes);
    config_bits = place_side_a(param, probe) | sort_place_side_b(param, build);
    rh_param_set_config(param, config_bits);
    rh_param_set_output(param, 3, job.scratch_address, job.scratch_bytes);
    job.descriptor = post_job(ring, OP_SMJ, join_kind, param, job.output_address,
                              job.output_bytes, 1'b0, 1'b0, 1'b0, expect_code);
    sort_register(job);
    return job.descriptor;
  endfunction

  // ==========================================================================
  // SORT AND SMJ: OUTPUT CHECKS
  // ==========================================================================
  // Every input row leaves exactly once: the records of output 0 (with their null flags when
  // output 2 has them) must be the multiset of input rows, and in the specification's order.
  function automatic void sort_check_output(sort_job_t job);
    /*verilator no_inline_task*/
    int unsigned counts[bit [193:0]];
    bit two_keys = job.side.key1 >= 0;
    longint unsigned size = sort_record_bytes(two_keys);
    int rows = rh_keys_count(job.side.key0);
    bit input_nulls = job.side.records ? job.side.record_nulls : job.side.nulls;
    bit flags_known = job.output_nulls || !input_nulls;
    bit [193:0] previous = '0;
    int unsigned missing = 0;
    int unsigned extra = 0;
    int unsigned disorder = 0;

    for (int i = 0; i < rows; i++) begin
      sort_row_t row = sort_row(job.side, i);
      if (!flags_known) begin
        row.null0 = 1'b0;
        row.null1 = 1'b0;
      end
      if (counts.exists(sort_tuple(row))) counts[sort_tuple(row)]++;
      else counts[sort_tuple(row)] = 1;
    end

    for (int i = 0; i < rows; i++) begin
      longint unsigned record = job.output_address + size * 64'(i);
      sort_row_t row;
      int flags = job.output_nulls ? rh_mem_read_u8(job.nulls_address + 64'(i)) : 0;
      row.key0 = rh_mem_read_u64(record);
      row.key1 = two_keys ? rh_mem_read_u64(record + 8) : 0;
      row.rowid = rh_mem_read_u64(record + size - 8);
      row.null0 = flags[0];
      row.null1 = flags[1];
      if (!counts.exists(sort_tuple(row)) || counts[sort_tuple(row)] == 0) begin
        if (extra++ < 5) error($sformatf("SORT at %h: record %0d (%h %h %h, nulls %0d) is not an input row left over",
                                         job.descriptor, i, row.key0, row.key1, row.rowid, flags));
      end else begin
        counts[sort_tuple(row)]--;
      end
      if (flags_known && i > 0 && sort_tuple(row) < previous) begin
        if (disorder++ < 5) error($sformatf("SORT at %h: record %0d is out of order", job.descriptor, i));
      end
      previous = sort_tuple(row);
    end
    foreach (counts[tuple]) missing += counts[tuple];
    if (missing != 0) error($sformatf("SORT at %h: %0d input rows never left", job.descriptor, missing));
    sort_outputs_checked++;
  endfunction

  // Output checks of the SORTs that have been checked against the model
  function automatic void sort_check_done();
    /*verilator no_inline_task*/
    longint unsigned waiting[$];
    foreach (sort_pending[i]) begin
      longint unsigned descriptor = sort_pending[i];
      int unsigned status_word;
      if (!jobs.exists(descriptor) || !jobs[descriptor].checked) begin
        waiting.push_back(descriptor);
        continue;
      end
      status_word = rh_desc_status_word(descriptor);
      if (!sort_jobs[descriptor].smj && status_word[7:0] == CODE_SUCCESS) begin
        sort_check_output(sort_jobs[descriptor]);
      end
    end
    sort_pending = waiting;
  endfunction

  task automatic sort_complete(int unsigned count, longint unsigned limit = 300_000);
    /*verilator no_inline_task*/
    complete_jobs(count, limit);
    sort_check_done();
  endtask

  // Dumps the input rows and output 0 of a SORT, and checks them with NumPy.
  task automatic sort_numpy_check(longint unsigned descriptor);
    /*verilator no_inline_task*/
    sort_job_t job = sort_jobs[descriptor];
    bit two_keys = job.side.key1 >= 0;
    bit input_nulls = job.side.records ? job.side.record_nulls : job.side.nulls;
    longint unsigned size = sort_record_bytes(two_keys);
    int rows = rh_keys_count(job.side.key0);
    string out_dir;
    string run_name;
    string path;
    int file;
    int status;
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = "build";
    if (!$value$plusargs("run_name=%s", run_name)) run_name = test_name;
    path = $sformatf("%s/%s.sort%0d.txt", out_dir, run_name, sort_dumps++);
    file = $fopen(path, "w");
    if (file == 0) begin
      error($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(file, "sort keys %0d output_nulls %0d width0 %0d signed0 %0d width1 %0d signed1 %0d rows %0d",
              two_keys ? 2 : 1, job.output_nulls, job.side.width0, job.side.signed0,
              job.side.records ? job.side.width0 : job.side.width1,
              job.side.records ? job.side.signed0 : job.side.signed1, rows);
    for (int i = 0; i < rows; i++) begin
      sort_row_t row = sort_row(job.side, i);
      longint unsigned raw1 = two_keys ? rh_keys_value(job.side.key1, i) : 0;
      bit null1 = two_keys && input_nulls && rh_keys_is_null(job.side.key1, i) != 0;
      $fdisplay(file, "in %h %0d %h %0d %h", rh_keys_value(job.side.key0, i),
                input_nulls && rh_keys_is_null(job.side.key0, i) != 0, raw1, null1, row.rowid);
    end
    for (int i = 0; i < rows; i++) begin
      longint unsigned record = job.output_address + size * 64'(i);
      int flags = job.output_nulls ? rh_mem_read_u8(job.nulls_address + 64'(i)) : 0;
      $fdisplay(file, "out %h %h %h %0d", rh_mem_read_u64(record),
                two_keys ? rh_mem_read_u64(record + 8) : 64'h0, rh_mem_read_u64(record + size - 8),
                flags);
    end
    $fclose(file);
    $fflush();
    status = $system($sformatf("python3 dv/scripts/sort_check.py %s", path));
    if (status != 0) error($sformatf("NumPy cross-check of %s failed with status %0d", path, status));
    else note($sformatf("NumPy cross-check of %0d rows in %s passed", rows, path));
  endtask

  // Write beats into [sort_watch_low, sort_watch_high), for the merge rate. Output 0 may
  // also hold an earlier pass, so the last write of each line marks the last pass.
  longint unsigned sort_watch_low = 0;
  longint unsigned sort_watch_high = 0;
  longint unsigned sort_watch_beats = 0;
  longint unsigned sort_watch_line_cycle[longint unsigned];
  longint unsigned sort_write_lines[$];
  longint unsigned sort_write_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      sort_write_lines.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        for (int beat = 0; beat <= int'(m_axi_awlen); beat++) begin
          sort_write_lines.push_back(longint'(m_axi_awaddr) + 64 * beat);
        end
      end
      if (m_axi_wvalid && m_axi_wready && sort_write_lines.size() != 0) begin
        sort_write_line = sort_write_lines.pop_front();
        if (sort_write_line >= sort_watch_low && sort_write_line < sort_watch_high) begin
          sort_watch_line_cycle[sort_write_line] = cycle;
          sort_watch_beats++;
        end
      end
    end
  end

  // Waits until the job reads back its scratch region, which it does only in a merge pass.
  task automatic sort_wait_merge(longint unsigned descriptor, int watch, longint unsigned delay);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (u_mem.watch_first_read[watch] == 0 && !status_done(descriptor) && cycle - start < 500_000) begin
      @(posedge clk);
    end
    if (u_mem.watch_first_read[watch] == 0) begin
      error($sformatf("the SORT at %h never read its scratch region", descriptor));
    end
    wait_cycles(delay);
    if (status_done(descriptor)) error($sformatf("the SORT at %h ended before the event", descriptor));
  endtask

  // ==========================================================================
  // SORT SIZES, WIDTHS AND PASSES
  // ==========================================================================
  task automatic test_sort_sizes();
    /*verilator no_inline_task*/
    int counts[8] = '{0, 1, 15, 16, 17, 255, 256, 257};
    engine_enable();
    setup_ring(0, 32);
    foreach (counts[c]) begin
      side_t side;

      // Records, one 64-bit key with a null array and duplicate row identifiers
      side = sort_record_side(sort_keys(counts[c], 64, 16, 100), 64, 1'b0, 1'b1);
      side.rowid = sort_rowids(counts[c]);
      void'(post_sort(0, side, c % 2));

      // Pages, signed 24-bit and unsigned 9-bit keys with null bitmaps
      side = sort_page_side(sort_keys(counts[c], 24, 0, 80), 24, 1'b1, 1'b1);
      side.key1 = sort_keys(counts[c], 9, 5, 80);
      side.width1 = 9;
      side.rows_per_page = 7;
      void'(post_sort(0, side, 1'b1));
    end
    doorbell(0);
    sort_complete(16);
    check_jobs_done();
  endtask

  task automatic test_sort_widths();
    /*verilator no_inline_task*/
    int widths[6] = '{8, 13, 16, 32, 63, 64};
    engine_enable();
    setup_ring(0, 32);
    foreach (widths[w]) begin
      for (int signed_keys = 0; signed_keys < 2; signed_keys++) begin
        side_t side;
        int key = rh_keys_new();
        rh_keys_gen_corners(key, 60, widths[w], signed_keys, seed + w);
        rh_keys_append(key, sort_keys(540, widths[w]));
        rh_keys_mask(key, widths[w]);
        if (signed_keys) begin
          side = sort_page_side(key, widths[w], 1'b1, 1'b1);
          rh_keys_set_nulls(key, 40, next_random64());
          side.key1 = sort_keys(600, widths[5 - w], 4);
          side.width1 = widths[5 - w];
          side.signed1 = w % 2;
          side.rowid = sort_rowids(600);
          side.rowid_width = 40;
        end else begin
          side = sort_record_side(key, widths[w], 1'b0, w % 2);
          if (w % 2) rh_keys_set_nulls(key, 60, next_random64());
        end
        void'(post_sort(0, side, signed_keys));
      end
    end
    doorbell(0);
    sort_complete(12, 1_000_000);
    check_jobs_done();
  endtask

  // One merge pass (4,000 rows), two (20,000) or three (66,000).
  task automatic test_sort_passes(int unsigned passes);
    /*verilator no_inline_task*/
    side_t side;
    engine_enable();
    setup_ring(0, 8);
    case (passes)
      1: begin
        side = sort_page_side(sort_keys(4000, 24, 0, 50), 24, 1'b1, 1'b1);
        side.key1 = sort_keys(4000, 13, 9, 50);
        side.width1 = 13;
        void'(post_sort(0, side, 1'b1));
      end
      2: begin
        side = sort_record_side(sort_keys(20_000, 64, 0, 30), 64, 1'b0, 1'b1);
        side.rowid = sort_rowids(20_000);
        void'(post_sort(0, side, 1'b0));
      end
      default: begin
        side = sort_page_side(sort_keys(66_000, 48), 48, 1'b0);
        side.rows_per_page = 4096;
        void'(post_sort(0, side, 1'b0));
      end
    endcase
    doorbell(0);
    sort_complete(1, max_cycles);
    check_jobs_done();
  endtask

  // ==========================================================================
  // SORT CORNER CASES
  // ==========================================================================
  // Null keys, zero keys and all-ones keys and row identifiers in one record stream, so that
  // real records look like whatever the merge tree uses to mark the end of a run.
  function automatic side_t sort_extreme_side(int count, bit two_keys);
    /*verilator no_inline_task*/
    int key0 = rh_keys_new();
    int key1 = rh_keys_new();
    int rowid = rh_keys_new();
    side_t side;
    for (int i = 0; i < count; i++) begin
      int unsigned pick = next_random() % 6;
      longint unsigned value = (pick < 2) ? ~64'h0 : (pick == 2) ? 64'h0 : next_random64();
      rh_keys_push(key0, value, pick == 3);
      rh_keys_push(key1, (next_random() % 2) ? ~64'h0 : 64'h0, next_random() % 5 == 0);
      rh_keys_push(rowid, (next_random() % 3 == 0) ? ~64'h0 : (next_random() % 3 == 0) ? 64'h0 : 64'(i), 0);
    end
    side = sort_record_side(key0, 64, 1'b0, 1'b1);
    if (two_keys) side.key1 = key1;
    side.rowid = rowid;
    return side;
  endfunction

  task automatic test_sort_extremes();
    /*verilator no_inline_task*/
    engine_enable();
    setup_ring(0, 16);

    // Short runs, one pass and two passes
    void'(post_sort(0, sort_extreme_side(200, 1'b0), 1'b1));
    void'(post_sort(0, sort_extreme_side(3000, 1'b0), 1'b1));
    void'(post_sort(0, sort_extreme_side(3000, 1'b1), 1'b0));
    void'(post_sort(0, sort_extreme_side(9000, 1'b1), 1'b1));

    // Every key all-ones, and every key null
    begin
      int key = rh_keys_new();
      side_t side;
      rh_keys_gen_equal(key, 1500, ~64'h0);
      side = sort_record_side(key, 64, 1'b0, 1'b0);
      side.rowid = sort_rowids(1500);
      void'(post_sort(0, side, 1'b0));
      key = rh_keys_new();
      rh_keys_gen_equal(key, 1500, 64'h1234);
      rh_keys_set_nulls(key, 1000, 5);
      void'(post_sort(0, sort_page_side(key, 64, 1'b1, 1'b1), 1'b1));
    end
    doorbell(0);
    sort_complete(6, 2_000_000);
    check_jobs_done();
  endtask

  // All keys equal, presorted and reverse-sorted input, with one or two merge passes
  task automatic test_sort_orders();
    /*verilator no_inline_task*/
    side_t side;
    int key;
    engine_enable();
    setup_ring(0, 16);

    key = rh_keys_new();
    rh_keys_gen_equal(key, 5000, 77);
    side = sort_page_side(key, 16, 1'b0);
    side.rowid = sort_rowids(5000);
    void'(post_sort(0, side, 1'b0));

    side = sort_record_side(sequential_keys(5000, 10, 3), 64, 1'b0);
    void'(post_sort(0, side, 1'b0));

    side = sort_record_side(sequential_keys(5000, 64'hFFFF_FFFF_FFFF_0000, -64'sd5), 64, 1'b0);
    void'(post_sort(0, side, 1'b0));

    // Signed keys from -2,500 up, and the same reversed
    side = sort_page_side(sequential_keys(5000, -64'sd2500, 1), 32, 1'b1);
    void'(post_sort(0, side, 1'b0));
    side = sort_page_side(sequential_keys(5000, 64'sd2500, -64'sd1), 32, 1'b1);
    void'(post_sort(0, side, 1'b1));
    doorbell(0);
    sort_complete(5, 2_000_000);
    check_jobs_done();
  endtask

  // The last leaf of a merge holds every record that remains: a tiny last run, and input
  // whose last runs hold keys larger than everything before them.
  task automatic test_sort_last_leaf();
    /*verilator no_inline_task*/
    side_t side;
    int key;
    engine_enable();
    setup_ring(0, 16);

    // 16 x 256 + 5 records: the second pass merges a 4,096-record run with a 5-record run
    side = sort_record_side(sort_keys(4101, 64), 64, 1'b0);
    void'(post_sort(0, side, 1'b0));
    side = sort_record_side(sort_keys(4096 + 256 + 1, 64), 64, 1'b0);
    void'(post_sort(0, side, 1'b0));

    // Last run of a one-pass merge above all others
    key = sort_keys(3840, 64, 64'h1_0000_0000);
    rh_keys_append(key, sequential_keys(256, 64'h2_0000_0000, 1));
    void'(post_sort(0, sort_record_side(key, 64, 1'b0), 1'b0));

    // Last 4,096-record run of a two-pass merge above all others, its runs in reverse
    key = sort_keys(8192, 64, 64'h1_0000_0000);
    rh_keys_append(key, sequential_keys(4096, 64'h3_0000_0000, -64'sd1));
    void'(post_sort(0, sort_record_side(key, 64, 1'b0), 1'b0));

    // First runs above all others, so the other leaves empty first
    key = sequential_keys(512, 64'h5_0000_0000, 1);
    rh_keys_append(key, sort_keys(3000, 64, 64'h1_0000_0000));
    side = sort_page_side(key, 64, 1'b0);
    void'(post_sort(0, side, 1'b0));
    doorbell(0);
    sort_complete(5, 2_000_000);
    check_jobs_done();
  endtask

  // ==========================================================================
  // SORT AND SMJ BUFFER SIZES
  // ==========================================================================
  task automatic test_sort_overflow();
    /*verilator no_inline_task*/
    int shorts[4] = '{SORT_SHORT_NONE, SORT_SHORT_OUTPUT, SORT_SHORT_NULLS, SORT_SHORT_SCRATCH};
    int unsigned posted = 0;
    engine_enable();
    setup_ring(0, 32);

    // Records (checked before any write) and pages (checked once the input is read)
    foreach (shorts[s]) begin
      side_t side = sort_record_side(sort_keys(1000, 64, 100, 50), 64, 1'b0, 1'b1);
      side.key1 = sort_keys(1000, 64, 3);
      void'(post_sort(0, side, 1'b1, s == 0 ? CODE_SUCCESS : CODE_OVERFLOW, shorts[s]));
      side = sort_page_side(sort_keys(1000, 20, 0, 50), 20, 1'b1, 1'b1);
      void'(post_sort(0, side, 1'b1, s == 0 ? CODE_SUCCESS : CODE_OVERFLOW, shorts[s]));
      posted += 2;
    end

    // 256 records need no scratch at all, 257 do
    void'(post_sort(0, sort_record_side(sort_keys(256, 64), 64, 1'b0), 1'b0, CODE_SUCCESS,
                    SORT_SHORT_NONE, 0));
    void'(post_sort(0, sort_record_side(sort_keys(257, 64), 64, 1'b0), 1'b0, CODE_OVERFLOW,
                    SORT_SHORT_NONE, 0));

    // Pages of no rows still need 128 bytes of scratch
    void'(post_sort(0, sort_page_side(rh_keys_new(), 64, 1'b0), 1'b0, CODE_SUCCESS));
    void'(post_sort(0, sort_page_side(rh_keys_new(), 64, 1'b0), 1'b0, CODE_OVERFLOW,
                    SORT_SHORT_SCRATCH));
    posted += 4;

    // SMJ output 0 and scratch parts
    for (int s = 0; s < 3; s++) begin
      side_t probe = sort_page_side(sort_keys(900, 16, 200, 30), 16, 1'b0, 1'b1);
      side_t build = sort_record_side(sort_keys(1100, 16, 200, 30), 16, 1'b0, 1'b1);
      int short_buffer = s == 0 ? SORT_SHORT_NONE : s == 1 ? SORT_SHORT_OUTPUT : SORT_SHORT_SCRATCH;
      void'(post_smj(0, probe, build, JOIN_INNER, s == 0 ? CODE_SUCCESS : CODE_OVERFLOW, short_buffer));
      posted++;
    end
    doorbell(0);
    sort_complete(posted, 2_000_000);
    check_jobs_done();
  endtask

  // ==========================================================================
  // SORT FAULTS, ABORT AND RESETS
  // ==========================================================================
  // A two-pass SORT whose merge passes last long enough to be hit in the middle
  function automatic side_t sort_long_side(int rows = 12_000);
    /*verilator no_inline_task*/
    side_t side = sort_page_side(sort_keys(rows, 64), 64, 1'b0);
    side.rows_per_page = 2048;
    return side;
  endfunction

  // Other rings keep running a BUILD and PROBE pair and a small SORT meanwhile.
  task automatic sort_other_rings(output int unsigned posted);
    /*verilator no_inline_task*/
    int key = domain_keys(400, 300, 0);
    join_pair(1, with_rowids(side_default(key), 0), side_default(probe_keys_from(key, 400, 64)),
              JOIN_INNER, 64'h5077, 1'b0);
    void'(post_sort(2, sort_record_side(sort_keys(900, 64, 50), 64, 1'b0), 1'b0));
    doorbell(1);
    doorbell(2);
    posted = 3;
  endtask

  // Faults on a data read and a data write, each followed by a clean SORT on the ring.
  // +long_rows and +clean_rows change the two SORTs' sizes, and the faulted lines scale with
  // the long one.
  task automatic test_sort_bus_errors();
    /*verilator no_inline_task*/
    int long_rows = 12_000;
    int clean_rows = 3000;
    void'($value$plusargs("long_rows=%d", long_rows));
    void'($value$plusargs("clean_rows=%d", clean_rows));
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 16);
    setup_ring(2, 16);
    for (int fault = 0; fault < 4; fault++) begin
      side_t side = sort_long_side(long_rows);
      sort_job_t job;
      longint unsigned descriptor;
      longint unsigned expected_address = 0;
      longint unsigned need = sort_scratch_need(long_rows, 1'b0);
      longint unsigned line = 0;
      bit is_write = fault >= 2;
      int unsigned others;
      descriptor = post_sort(0, side, 1'b0, CODE_BUS_ERROR);
      job = sort_jobs[descriptor];
      void'(post_sort(0, sort_record_side(sort_keys(clean_rows, 64), 64, 1'b0), 1'b0));
      u_mem.clear_errors();
      case (fault)
        // SLVERR on a line in the middle of the key column
        0: begin
          expected_address = rh_param_word(jobs[descriptor].param, 4) +
                             64 * 64'(800 * long_rows / 12_000);
          rh_mem_set_response(expected_address, 0, SLVERR);
        end
        // DECERR on a read of the upper half of scratch, in a merge pass
        1: u_mem.add_error(1'b0, SORT_MATCH_RANGE, job.scratch_address + ((need / 2) & ~64'h3F),
                           job.scratch_address + job.scratch_bytes, 0, SORT_BEAT_FIRST, DECERR, 1);
        // SLVERR on an output 0 write in the last pass
        2: rh_mem_set_response(job.output_address + 64 * 64'(1500 * long_rows / 12_000), 1,
                               SLVERR);
        // DECERR on a scratch write
        default: u_mem.add_error(1'b1, SORT_MATCH_RANGE, job.scratch_address + ((need / 2) & ~64'h3F),
                                 job.scratch_address + job.scratch_bytes, 0, SORT_BEAT_ALL, DECERR, 1);
      endcase
      doorbell(0);
      sort_other_rings(others);

      // Show the model the line that the memory model faulted, before the job is checked
      while (u_mem.error_events.size() == 0 && !status_done(descriptor)) @(posedge clk);
      if (u_mem.error_events.size() == 0) begin
        error($sformatf("fault %0d was never injected", fault));
      end else begin
        line = u_mem.error_events[0].address;
        if (fault != 0) expected_address = line;
        rh_mem_set_response(line, is_write, u_mem.error_events[0].resp);
      end
      sort_complete(2 + others, 2_000_000);
      if (rh_mem_read_u64(descriptor + 24) != expected_address) begin
        error($sformatf("fault %0d: ERROR_ADDRESS %h, the faulted %s was at %h", fault,
                        rh_mem_read_u64(descriptor + 24), is_write ? "burst" : "line",
                        expected_address));
      end
      rh_mem_clear_responses();
      u_mem.clear_errors();
      axil_expect(ring_reg(0, RING_IRQ_STATUS), 32'h2, 32'h2);
      axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h2);
    end
    check_jobs_done();
  endtask

  task automatic test_sort_abort();
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    int unsigned posted;
    int watch;
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 16);
    setup_ring(2, 16);
    descriptor = post_sort(0, sort_long_side(), 1'b0, -1);
    jobs[descriptor].forced_code = CODE_ABORTED;
    void'(post_sort(0, sort_page_side(sort_keys(2000, 32, 0, 20), 32, 1'b1, 1'b1), 1'b1));
    watch = u_mem.add_watch(sort_jobs[descriptor].scratch_address,
                            sort_jobs[descriptor].scratch_address + sort_jobs[descriptor].scratch_bytes);
    doorbell(0);
    sort_wait_merge(descriptor, watch, 300);
    axil_write(ring_reg(0, RING_CONTROL), 32'h3);
    sort_other_rings(posted);
    sort_complete(5, 2_000_000);
    if (rh_desc_status_word(descriptor) % 256 != CODE_ABORTED) error("the aborted SORT did not report ABORTED");
    check_jobs_done();
  endtask

  task automatic test_sort_reset_ring();
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    int unsigned posted;
    int watch;
    engine_enable();
    setup_ring(0, 8);
    setup_ring(1, 16);
    setup_ring(2, 16);
    descriptor = post_sort(0, sort_long_side(), 1'b0, -1);
    watch = u_mem.add_watch(sort_jobs[descriptor].scratch_address,
                            sort_jobs[descriptor].scratch_address + sort_jobs[descriptor].scratch_bytes);
    doorbell(0);
    sort_other_rings(posted);
    sort_wait_merge(descriptor, watch, 300);
    axil_write(ring_reg(0, RING_CONTROL), 32'h5);
    drain_checked();
    revoke(8'h01, 1'b1);
    u_monitor.msi_causes[0] = 0;
    wait_ring_reset_end(0);
    u_monitor.close_regions(descriptor);
    rh_model_ring_reset(0);

    // Software takes the ring back, posts a clean SORT at BASE and enables the ring again
    ring_index[0] = 0;
    void'(post_sort(0, sort_page_side(sort_keys(3000, 16, 0, 20), 16, 1'b0, 1'b1), 1'b1));
    axil_write(ring_reg(0, RING_CONTROL), 32'h1);
    doorbell(0);
    sort_complete(pending_jobs(), 2_000_000);
    if (u_monitor.status_count[0] != 1) error("ring 0 wrote a status for the SORT its reset aborted");
    check_jobs_done();
  endtask

  task automatic test_sort_reset_soft();
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    int watch;
    engine_enable();
    setup_ring(0, 8);
    setup_ring(1, 8);
    descriptor = post_sort(0, sort_long_side(), 1'b0, -1);
    watch = u_mem.add_watch(sort_jobs[descriptor].scratch_address,
                            sort_jobs[descriptor].scratch_address + sort_jobs[descriptor].scratch_bytes);
    void'(post_sort(1, sort_record_side(sort_keys(5000, 64), 64, 1'b0), 1'b0, -1));
    doorbell(0);
    doorbell(1);
    sort_wait_merge(descriptor, watch, 300);
    axil_write(REG_CONTROL, 32'h101);
    drain_checked();
    revoke('1, 1'b1, 1'b1);
    u_monitor.clear_causes();
    wait_soft_reset_end();
    rh_model_soft_reset();
    for (int r = 0; r < NUM_RINGS; r++) begin
      axil_expect(ring_reg(r, RING_JOBS_DONE), 0);
      ring_good[r] = 0;
    end
    if (u_monitor.status_count[0] != 0) error("ring 0 wrote a status for the SORT the soft reset aborted");

    // Both rings start again from BASE
    ring_index[0] = 0;
    ring_index[1] = 0;
    void'(post_sort(0, sort_record_side(sort_keys(3000, 64, 0, 30), 64, 1'b0, 1'b1), 1'b1));
    doorbell(0);
    sort_complete(pending_jobs(), 2_000_000);
    check_jobs_done();
  endtask

  // ==========================================================================
  // SMJ
  // ==========================================================================
  // Unsorted inputs of both sides in every mix of pages and records, nulls on both sides,
  // duplicates on both sides, and one or two keys.
  task automatic test_smj_joins(int join_kind);
    /*verilator no_inline_task*/
    int unsigned posted = 0;
    int probe_rows = join_kind == JOIN_INNER ? 350 : 700;  // an inner join makes about one pair
    int build_rows = join_kind == JOIN_INNER ? 400 : 800;  // in 36 of all row pairs
    engine_enable();
    setup_ring(0, 32);

    // Pages against records, two keys, nulls on both sides
    for (int form = 0; form < 4; form++) begin
      side_t probe;
      side_t build;
      int probe0 = sort_keys(probe_rows, 16, 12, 40);
      int build0 = sort_keys(build_rows, 16, 12, 40);
      if (form[0]) probe = sort_record_side(probe0, 16, 1'b1, 1'b1);
      else probe = sort_page_side(probe0, 16, 1'b1, 1'b1);
      if (form[1]) build = sort_record_side(build0, 16, 1'b1, 1'b1);
      else build = sort_page_side(build0, 16, 1'b1, 1'b1);
      probe.key1 = sort_keys(probe_rows, 16, 3, 40);
      build.key1 = sort_keys(build_rows, 16, 3, 40);
      probe.width1 = 16;
      build.width1 = 16;

      // A record side's second key is normalized like its first, so both keys are signed
      probe.signed1 = 1'b1;
      build.signed1 = 1'b1;
      if (!form[1]) build.rowid = sort_rowids(build_rows);
      void'(post_smj(0, probe, build, join_kind));
      posted++;
    end

    // One 64-bit key, half the probe keys from the build side
    begin
      int key = domain_keys(1500, 900, 64'hFFFF_FFFF_FFFF_0000);
      side_t build = with_rowids(sort_page_side(key, 64, 1'b0), 7);
      side_t probe = sort_record_side(probe_keys_from(key, 1200, 64), 64, 1'b0);
      void'(post_smj(0, probe, build, join_kind));
      posted++;
    end

    // Narrow signed keys of different widths on the two sides, compared in normalized form
    begin
      int key = sort_keys(600, 7, 0, 50);
      side_t build = sort_page_side(key, 7, 1'b1, 1'b1);
      side_t probe = sort_page_side(sort_keys(500, 7, 0, 50), 7, 1'b1, 1'b1);
      probe.width0 = 21;
      rh_keys_clear(probe.key0);
      for (int i = 0; i < 500; i++) begin
        longint unsigned value = rh_keys_value(key, next_random() % 600);
        if (value[6]) value |= 64'h1F_FF80;
        rh_keys_push(probe.key0, value, next_random() % 20 == 0);
      end
      void'(post_smj(0, probe, build, join_kind));
      posted++;
    end
    doorbell(0);
    sort_complete(posted, 2_000_000);
    check_jobs_done();
  endtask

  // An inner join whose build key group is larger than the on-chip buffer
  task automatic test_smj_big_group();
    /*verilator no_inline_task*/
    int build_key = rh_keys_new();
    int probe_key = rh_keys_new();
    side_t build;
    side_t probe;
    engine_enable();
    setup_ring(0, 8);
    for (int i = 0; i < 3600; i++) begin
      rh_keys_push(build_key, (next_random() % 3 == 0) ? next_random() % 500 : 64'd777, 0);
    end
    for (int i = 0; i < 400; i++) begin
      rh_keys_push(probe_key, (i % 60 == 7) ? 64'd777 : next_random() % 500, 0);
    end
    build = sort_page_side(build_key, 32, 1'b0);
    build.rowid = sort_rowids(3600);
    probe = sort_record_side(probe_key, 32, 1'b0);
    void'(post_smj(0, probe, build, JOIN_INNER));
    void'(post_smj(0, probe, build, JOIN_SEMI));
    doorbell(0);
    sort_complete(2, 3_000_000);
    check_jobs_done();
  endtask

  // All keys equal, 8,192 rows a side: a semi or anti join must not pay for the square.
  task automatic test_smj_equal(int join_kind);
    /*verilator no_inline_task*/
    int rows = 8192;
    int probe_key = rh_keys_new();
    int build_key = rh_keys_new();
    side_t probe;
    side_t build;
    longint unsigned descriptor;
    longint unsigned elapsed;
    longint unsigned bound = 16 * (2 * 64'(rows)) + 20_000;
    int watch;
    engine_enable();
    setup_ring(0, 8);
    rh_keys_gen_equal(probe_key, rows, 64'h4242);
    rh_keys_gen_equal(build_key, rows, 64'h4242);
    probe = sort_page_side(probe_key, 16, 1'b0);
    probe.rowid = rh_keys_new();
    rh_keys_gen_sequential(probe.rowid, rows, 1, 1);
    rh_keys_shuffle(probe.rowid, seed);
    build = sort_record_side(build_key, 16, 1'b0);
    descriptor = post_smj(0, probe, build, join_kind);
    watch = u_mem.add_watch(jobs[descriptor].param, jobs[descriptor].param + 512);
    doorbell(0);
    sort_complete(1, 4 * bound);

    // Dispatch comes after the parameter block has arrived, so this overstates the time.
    elapsed = u_mem.last_write_cycle[descriptor] - u_mem.watch_last_read[watch];
    $display("MEASURE smj_%s_equal_cycles %0d bound %0d", join_kind == JOIN_SEMI ? "semi" : "anti",
             elapsed, bound);
    if (elapsed > bound) error($sformatf("SMJ with all keys equal took %0d cycles, bound %0d",
                                         elapsed, bound));
    check_jobs_done();
  endtask

  // ==========================================================================
  // NUMPY CROSS-CHECK AND MERGE RATE
  // ==========================================================================
  task automatic test_sort_numpy();
    /*verilator no_inline_task*/
    longint unsigned first;
    longint unsigned second;
    longint unsigned third;
    side_t side;
    engine_enable();
    setup_ring(0, 8);

    side = sort_page_side(sort_keys(5000, 20, 0, 60), 20, 1'b1, 1'b1);
    side.key1 = sort_keys(5000, 7, 0, 60);
    side.width1 = 7;
    side.rowid = sort_rowids(5000);
    first = post_sort(0, side, 1'b1);

    side = sort_extreme_side(3000, 1'b0);
    second = post_sort(0, side, 1'b0);

    side = sort_record_side(sort_keys(4500, 64, 40, 0), 64, 1'b0);
    side.key1 = sort_keys(4500, 64, 0, 0);
    side.rowid = sort_rowids(4500);
    third = post_sort(0, side, 1'b1);
    doorbell(0);
    sort_complete(3, 2_000_000);
    sort_numpy_check(first);
    sort_numpy_check(second);
    sort_numpy_check(third);
    check_jobs_done();
  endtask

  // 16 x 256 x 4 records of 16 bytes: two merge passes, the last one merging four runs. The
  // pass is timed as in test_sort_merge_rate.
  task automatic test_sort_rate(int unsigned order);
    /*verilator no_inline_task*/
    int rows = 16 * 256 * 4;
    int key;
    longint unsigned descriptor;
    string name;
    engine_enable();
    setup_ring(0, 8);
    case (order)
      0: begin
        key = sort_keys(rows, 64);
        name = "random";
      end
      1: begin
        key = sequential_keys(rows, 100, 7);
        name = "presorted";
      end
      default: begin
        key = rh_keys_new();
        rh_keys_gen_equal(key, rows, 64'h55);
        name = "equal";
      end
    endcase
    descriptor = post_sort(0, sort_record_side(key, 64, 1'b0), 1'b0);
    sort_log_job(sort_jobs[descriptor]);
    doorbell(0);
    sort_complete(1, 2_000_000);
    sort_check_last_pass(descriptor, rows, name);
    check_jobs_done();
  endtask

  // ==========================================================================
  // SORT AND SMJ: DISPATCH
  // ==========================================================================
  // The runs check the specified result, so the model predicts SORT and SMJ even in a release
  // whose CAPABILITIES leaves them out.
  task automatic run_sort_test(string name, output bit found);
    /*verilator no_inline_task*/
    int unsigned released = rh_model_opcodes();
    random_state = seed * 2_654_435_761 + 1;
    found = 1'b1;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    case (name)
      "sort_sizes":          fork test_sort_sizes(); join
      "sort_widths":         fork test_sort_widths(); join
      "sort_one_pass":       fork test_sort_passes(1); join
      "sort_two_pass":       fork test_sort_passes(2); join
      "sort_three_pass":     fork test_sort_passes(3); join
      "sort_extremes":       fork test_sort_extremes(); join
      "sort_orders":         fork test_sort_orders(); join
      "sort_last_leaf":      fork test_sort_last_leaf(); join
      "sort_overflow":       fork test_sort_overflow(); join
      "sort_bus_errors":     fork test_sort_bus_errors(); join
      "sort_abort":          fork test_sort_abort(); join
      "sort_reset_ring":     fork test_sort_reset_ring(); join
      "sort_reset_soft":     fork test_sort_reset_soft(); join
      "sort_numpy":          fork test_sort_numpy(); join
      "sort_rate_random":    fork test_sort_rate(0); join
      "sort_rate_presorted": fork test_sort_rate(1); join
      "sort_rate_equal":     fork test_sort_rate(2); join
      "smj_inner":           fork test_smj_joins(JOIN_INNER); join
      "smj_semi":            fork test_smj_joins(JOIN_SEMI); join
      "smj_anti":            fork test_smj_joins(JOIN_ANTI); join
      "smj_big_group":       fork test_smj_big_group(); join
      "smj_equal_semi":      fork test_smj_equal(JOIN_SEMI); join
      "smj_equal_anti":      fork test_smj_equal(JOIN_ANTI); join
      default: begin
        found = 1'b0;
        rh_model_set_opcodes(released);
      end
    endcase
    if (found && sort_jobs.size() == 0) error("no SORT or SMJ job was posted");
  endtask

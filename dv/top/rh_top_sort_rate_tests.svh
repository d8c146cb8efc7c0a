  // ==========================================================================
  // MERGE PASS RATE: CONSTANTS
  // ==========================================================================
  localparam real MERGE_RATE_TARGET = 3.6;
  localparam int MERGE_ROWS_TWO_PASS = 4 * 16 * 256;     // 64 runs, four on each leaf
  localparam int MERGE_ROWS_THREE_PASS = 17 * 16 * 256;  // 17 runs of 4,096 after the first pass
  localparam int MERGE_RANDOM = 0;
  localparam int MERGE_PRESORTED = 1;
  localparam int MERGE_REVERSE = 2;
  localparam int MERGE_EQUAL = 3;
  localparam int MERGE_FEW = 4;
  localparam int MERGE_FEW_VALUES = 16;
  localparam int unsigned BURST_LINES = 32;             // one 2 KB burst
  localparam longint unsigned REREAD_JUMP = 8192;       // bytes back that start a re-read

  // ==========================================================================
  // MERGE PASS RATE: SORT
  // ==========================================================================
  // One 64-bit key with about one row in 64 null. Presorted and equal keys put their null rows
  // first and reversed keys put them last, so that the input stays in (or exactly against) the
  // sort order.
  function automatic int merge_keys(int rows, int order);
    /*verilator no_inline_task*/
    int key = rh_keys_new();
    int nulls = rows / 64;
    longint unsigned values[MERGE_FEW_VALUES];
    case (order)
      MERGE_RANDOM: begin
        rh_keys_gen_uniform(key, rows, next_random64());
        rh_keys_set_nulls(key, 16, next_random64());
      end
      MERGE_PRESORTED: begin
        for (int i = 0; i < nulls; i++) rh_keys_push(key, 0, 1);
        rh_keys_gen_sequential(key, rows - nulls, 64'h100, 7);
      end
      MERGE_REVERSE: begin
        rh_keys_gen_sequential(key, rows - nulls, 64'hFFFF_FFFF_FFF0_0000, -64'sd7);
        for (int i = 0; i < nulls; i++) rh_keys_push(key, 0, 1);
      end
      MERGE_EQUAL: begin
        for (int i = 0; i < nulls; i++) rh_keys_push(key, 0, 1);
        rh_keys_gen_equal(key, rows - nulls, 64'h55);
      end
      default: begin
        foreach (values[v]) values[v] = next_random64();
        for (int i = 0; i < rows; i++) begin
          rh_keys_push(key, values[next_random() % MERGE_FEW_VALUES], 0);
        end
        rh_keys_set_nulls(key, 16, next_random64());
      end
    endcase
    return key;
  endfunction

  function automatic string merge_order_name(int order);
    /*verilator no_inline_task*/
    case (order)
      MERGE_RANDOM:    return "random";
      MERGE_PRESORTED: return "presorted";
      MERGE_REVERSE:   return "reverse";
      MERGE_EQUAL:     return "equal";
      default:         return "few";
    endcase
  endfunction

  // ==========================================================================
  // MERGE PASS RATE: WINDOW
  // ==========================================================================
  // The last pass of a SORT is timed at the ports, from its first leaf read to its last record
  // out. It reads the runs that the pass before it wrote to scratch, so the window opens at the
  // first read burst into scratch accepted at or after the last write burst into scratch, and
  // it closes at the last write beat into output 0 or output 2. Every record line of scratch
  // must be read inside the window, or the pass began reading before the pass ahead of it had
  // written its last line, and the window cannot be taken.
  localparam int LOG_SCRATCH = 0;  // logged ranges of a timed SORT
  localparam int LOG_OUTPUT = 1;
  localparam int LOG_NULLS = 2;
  localparam int LOG_PARAM = 3;
  localparam int LOG_DESCRIPTOR = 4;

  typedef struct {
    longint unsigned start;         // first scratch read of the last pass
    longint unsigned stop;          // last write beat into output 0 or output 2
    longint unsigned job_start;     // first read of the parameter block
    longint unsigned job_stop;      // status write
    longint unsigned source_lines;  // scratch lines read in the window
    longint unsigned output_first;  // first of the last writes of the output 0 lines
    longint unsigned output_last;
  } pass_window_t;

  function automatic void sort_log_job(sort_job_t job);
    /*verilator no_inline_task*/
    longint unsigned param = jobs[job.descriptor].param;
    u_mem.clear_log();
    u_mem.add_log(job.scratch_address, job.scratch_address + job.scratch_bytes);
    u_mem.add_log(job.output_address, job.output_address + job.output_bytes);
    u_mem.add_log(job.nulls_address, job.nulls_address + job.nulls_bytes);
    u_mem.add_log(param, param + 512);
    u_mem.add_log(job.descriptor, job.descriptor + 64);
    sort_watch_low = job.output_address;
    sort_watch_high = job.output_address + job.output_bytes;
    sort_watch_beats = 0;
    sort_watch_line_cycle.delete();
  endfunction

  function automatic bit logged_in(int index, longint unsigned address);
    /*verilator no_inline_task*/
    return address >= u_mem.log_low[index] && address < u_mem.log_high[index];
  endfunction

  function automatic pass_window_t sort_last_pass(sort_job_t job);
    /*verilator no_inline_task*/
    pass_window_t window = '{0, 0, 0, 0, 0, '1, 0};
    longint unsigned last_scratch_write = 0;
    bit found = 1'b0;
    bit read_lines[longint unsigned];
    foreach (u_mem.burst_log[i]) begin
      if (u_mem.burst_log[i].write && logged_in(LOG_SCRATCH, u_mem.burst_log[i].address)) begin
        last_scratch_write = u_mem.burst_log[i].cycle;
      end
    end
    foreach (u_mem.burst_log[i]) begin
      longint unsigned address = u_mem.burst_log[i].address;
      longint unsigned when = u_mem.burst_log[i].cycle;
      if (u_mem.burst_log[i].write) begin
        if (logged_in(LOG_DESCRIPTOR, address)) window.job_stop = when;
      end else if (logged_in(LOG_PARAM, address)) begin
        if (window.job_start == 0) window.job_start = when;
      end else if (logged_in(LOG_SCRATCH, address) && when >= last_scratch_write) begin
        if (!found) window.start = when;
        found = 1'b1;
        for (int beat = 0; beat < u_mem.burst_log[i].beats; beat++) read_lines[address + 64 * beat] = 1'b1;
      end
    end
    window.source_lines = read_lines.size();
    window.stop = u_mem.log_last_beat[LOG_OUTPUT];
    if (u_mem.log_last_beat[LOG_NULLS] > window.stop) window.stop = u_mem.log_last_beat[LOG_NULLS];
    foreach (sort_watch_line_cycle[line]) begin
      if (sort_watch_line_cycle[line] < window.output_first) window.output_first = sort_watch_line_cycle[line];
      if (sort_watch_line_cycle[line] > window.output_last) window.output_last = sort_watch_line_cycle[line];
    end
    return window;
  endfunction

  // Prints and checks the rate of the last merge pass of a SORT of rows 16-byte records
  task automatic sort_check_last_pass(longint unsigned descriptor, int rows, string name);
    /*verilator no_inline_task*/
    sort_job_t job = sort_jobs[descriptor];
    pass_window_t window = sort_last_pass(job);
    real rate;
    $display("MEASURE sort_output_beats_%s %0d", name, sort_watch_beats);
    if (sort_watch_line_cycle.size() != rows / 4) begin
      error($sformatf("output 0 has %0d lines written, %0d expected", sort_watch_line_cycle.size(),
                      rows / 4));
    end
    if (window.start == 0 || window.stop <= window.start || window.job_stop <= window.job_start) begin
      error($sformatf("no last merge pass found in the burst log (start %0d, stop %0d, job %0d to %0d)",
                      window.start, window.stop, window.job_start, window.job_stop));
      return;
    end
    if (window.source_lines < rows / 4) begin
      error($sformatf("the last pass read %0d scratch lines after the last scratch write, fewer than the %0d record lines it merges",
                      window.source_lines, rows / 4));
      return;
    end
    rate = real'(rows) / real'(window.stop - window.start + 1);
    $display("MEASURE sort_merge_rate_%s %0.3f over %0d cycles, job %0d cycles, output lines %0.3f over %0d cycles",
             name, rate, window.stop - window.start + 1, window.job_stop - window.job_start + 1,
             real'(rows) / real'(window.output_last - window.output_first + 1),
             window.output_last - window.output_first + 1);
    if (rate < MERGE_RATE_TARGET) begin
      error($sformatf("last merge pass ran at %0.3f records per cycle, at least %0.1f needed", rate,
                      MERGE_RATE_TARGET));
    end
  endtask

  // The last merge pass of a SORT of record input with a null array and OUTPUT_NULLS
  task automatic test_sort_merge_rate(int rows, int order);
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    int unsigned checked_before;
    string name = $sformatf("%s_%0d_latency_%0d", merge_order_name(order), rows, u_mem.read_latency);
    engine_enable();
    setup_ring(0, 8);
    descriptor = post_sort(0, sort_record_side(merge_keys(rows, order), 64, 1'b0, 1'b1), 1'b1);
    sort_log_job(sort_jobs[descriptor]);
    checked_before = sort_outputs_checked;
    doorbell(0);
    sort_complete(1, max_cycles);
    if (sort_outputs_checked != checked_before + 1) error("the SORT output was never checked");
    sort_check_last_pass(descriptor, rows, name);
    sort_numpy_check(descriptor);
    check_jobs_done();
  endtask

  // ==========================================================================
  // MERGE PASS RATE: SMJ
  // ==========================================================================
  typedef struct {
    longint unsigned start;  // first scratch read after the last scratch write
    longint unsigned stop;   // last output 0 burst
    longint unsigned last_scratch_write;
  } join_pass_t;

  // The join pass runs from the first read of scratch after its last write to the last
  // output burst, in the memory model's cycles.
  function automatic join_pass_t smj_join_pass(sort_job_t job);
    /*verilator no_inline_task*/
    join_pass_t pass = '{0, 0, 0};
    longint unsigned scratch_end = job.scratch_address + job.scratch_bytes;
    foreach (u_mem.burst_log[i]) begin
      longint unsigned address = u_mem.burst_log[i].address;
      if (u_mem.burst_log[i].write && address >= job.scratch_address && address < scratch_end) begin
        pass.last_scratch_write = u_mem.burst_log[i].cycle;
      end
    end
    foreach (u_mem.burst_log[i]) begin
      longint unsigned address = u_mem.burst_log[i].address;
      longint unsigned when = u_mem.burst_log[i].cycle;
      if (u_mem.burst_log[i].write && address >= job.output_address &&
          address < job.output_address + job.output_bytes) begin
        pass.stop = when;
      end
      if (!u_mem.burst_log[i].write && pass.start == 0 && when > pass.last_scratch_write &&
          address >= job.scratch_address && address < scratch_end) begin
        pass.start = when;
      end
    end
    if (pass.start == 0 || pass.stop <= pass.start) begin
      error($sformatf("SMJ at %h: no join pass found in the burst log (start %0d, stop %0d)",
                      job.descriptor, pass.start, pass.stop));
    end
    return pass;
  endfunction

  // Writes the logged bursts of the job to a file beside the run's log, by region and offset
  function automatic void smj_dump_bursts(sort_job_t job);
    /*verilator no_inline_task*/
    longint unsigned part = (job.scratch_bytes / 4) & ~64'h3F;
    string out_dir;
    string run_name;
    int file;
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = "build";
    if (!$value$plusargs("run_name=%s", run_name)) run_name = test_name;
    file = $fopen($sformatf("%s/%s.bursts.txt", out_dir, run_name), "w");
    if (file == 0) return;
    $fdisplay(file, "cycle kind region offset beats (scratch parts of %0d bytes)", part);
    foreach (u_mem.burst_log[i]) begin
      longint unsigned address = u_mem.burst_log[i].address;
      string region;
      longint unsigned offset;
      if (address >= job.output_address && address < job.output_address + job.output_bytes) begin
        region = "output";
        offset = address - job.output_address;
      end else begin
        offset = address - job.scratch_address;
        region = $sformatf("part%0d", offset / part);
        offset = offset % part;
      end
      $fdisplay(file, "%0d %s %s %h %0d", u_mem.burst_log[i].cycle,
                u_mem.burst_log[i].write ? "W" : "R", region, offset, u_mem.burst_log[i].beats);
    end
    $fclose(file);
  endfunction

  function automatic void smj_log_job(sort_job_t job);
    /*verilator no_inline_task*/
    u_mem.burst_log.delete();
    u_mem.add_log(job.scratch_address, job.scratch_address + job.scratch_bytes);
    u_mem.add_log(job.output_address, job.output_address + job.output_bytes);
  endfunction

  // Two presorted sides of 16,384 rows, three quarters of their keys in common
  task automatic test_smj_rate_presorted();
    /*verilator no_inline_task*/
    int rows = MERGE_ROWS_TWO_PASS;
    side_t probe = sort_record_side(sequential_keys(rows, 64'h1_0000, 1), 64, 1'b0);
    side_t build = sort_record_side(sequential_keys(rows, 64'h1_0000 + rows / 4, 1), 64, 1'b0);
    longint unsigned descriptor;
    join_pass_t pass;
    longint unsigned cycles;
    longint unsigned pairs;
    engine_enable();
    setup_ring(0, 8);
    probe.rowid_base = 64'h5_0000_0000;
    descriptor = post_smj(0, probe, build, JOIN_INNER);
    smj_log_job(sort_jobs[descriptor]);
    doorbell(0);
    sort_complete(1, max_cycles);
    pairs = sort_jobs[descriptor].output_bytes / 16;
    if (pairs != 3 * rows / 4) error($sformatf("%0d pairs expected, the key sets give %0d", 3 * rows / 4, pairs));
    pass = smj_join_pass(sort_jobs[descriptor]);
    smj_dump_bursts(sort_jobs[descriptor]);
    if (pass.stop > pass.start) begin
      cycles = pass.stop - pass.start + 1;
      $display("MEASURE smj_join_pass_presorted cycles %0d rows %0d records_per_cycle %0.2f pairs_per_cycle %0.2f",
               cycles, 2 * rows, real'(2 * rows) / real'(cycles), real'(pairs) / real'(cycles));
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // SMJ BUILD GROUP RE-READS
  // ==========================================================================
  // The part of scratch that holds the sorted build group, and the span from the first line
  // with a record of the group to the last
  typedef struct {
    longint unsigned part_low;
    longint unsigned part_high;
    longint unsigned first_line;
    longint unsigned last_line;
    int unsigned     records;
  } group_place_t;

  typedef struct {
    longint unsigned address;
    int unsigned     beats;
  } read_burst_t;

  bit smj_group_rowids[longint unsigned];
  bit smj_group_lines[longint unsigned];  // lines of the chosen part with a record of the group
  bit smj_part_lines[longint unsigned];

  // Finds the build group in parts 2 and 3 of scratch after the job. The part that holds
  // every record of the group in the shortest span is the sorted side that the join read.
  function automatic group_place_t smj_find_group(sort_job_t job, longint unsigned group_key);
    /*verilator no_inline_task*/
    longint unsigned part = (job.scratch_bytes / 4) & ~64'h3F;
    group_place_t best;
    best.records = 0;
    best.first_line = 0;
    best.last_line = '1;
    for (int index = 2; index < 4; index++) begin
      group_place_t place;
      place.part_low = job.scratch_address + part * index;
      place.part_high = place.part_low + part;
      place.records = 0;
      place.first_line = '1;
      place.last_line = 0;
      smj_part_lines.delete();
      for (longint unsigned address = place.part_low; address < place.part_high; address += 16) begin
        if (rh_mem_read_u64(address) == group_key &&
            smj_group_rowids.exists(rh_mem_read_u64(address + 8))) begin
          longint unsigned line = address & ~64'h3F;
          place.records++;
          smj_part_lines[line] = 1'b1;
          if (line < place.first_line) place.first_line = line;
          if (line > place.last_line) place.last_line = line;
        end
      end
      note($sformatf("scratch part %0d holds %0d records of the group over lines %h to %h", index,
                     place.records, place.first_line, place.last_line));
      if (place.records == smj_group_rowids.size() &&
          (best.records == 0 || place.last_line - place.first_line < best.last_line - best.first_line)) begin
        best = place;
        smj_group_lines = smj_part_lines;
      end
    end
    if (best.records == 0) begin
      error($sformatf("SMJ at %h: no part of scratch holds the %0d records of the build group",
                      job.descriptor, smj_group_rowids.size()));
    end
    return best;
  endfunction

  // An inner SMJ whose build group of one key (2,600 records, 41,600 bytes) is larger than
  // the 32 KB on-chip buffer. Four probe rows have the key, and the group sits between other
  // keys, so that a read past its end reads records of the next keys.
  task automatic test_smj_group_reread();
    /*verilator no_inline_task*/
    int group_rows = 2600;
    int other_rows = 1400;
    int probe_rows = 600;
    int group_probes = 4;
    longint unsigned group_key = 64'h1800;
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
    longint unsigned pairs;
    engine_enable();
    setup_ring(0, 8);

    // KEYS
    for (int i = 0; i < group_rows; i++) rh_keys_push(build_key, group_key, 0);
    for (int i = 0; i < other_rows; i++) begin
      rh_keys_push(build_key, (i % 2 ? 64'h2000 : 64'h1000) + next_random() % 1024, 0);
    end
    rh_keys_shuffle(build_key, next_random64());
    for (int i = 0; i < probe_rows; i++) begin
      if (i % (probe_rows / group_probes) == 77) rh_keys_push(probe_key, group_key, 0);
      else rh_keys_push(probe_key, (i % 2 ? 64'h2000 : 64'h1000) + next_random() % 1100, 0);
    end
    build = sort_record_side(build_key, 64, 1'b0);
    probe = sort_record_side(probe_key, 64, 1'b0);
    probe.rowid_base = 64'h5_0000_0000;
    for (int i = 0; i < group_rows + other_rows; i++) begin
      if (rh_keys_value(build_key, i) == group_key) smj_group_rowids[build.rowid_base + 64'(i)] = 1'b1;
    end

    descriptor = post_smj(0, probe, build, JOIN_INNER);
    job = sort_jobs[descriptor];
    smj_log_job(job);
    doorbell(0);
    sort_complete(1, max_cycles);

    // JOIN PASS AND PAIRS PER CYCLE
    pairs = job.output_bytes / 16;
    pass = smj_join_pass(job);
    if (pass.stop > pass.start) begin
      $display("MEASURE smj_group_pairs_per_cycle %0.2f pairs %0d cycles %0d",
               real'(pairs) / real'(pass.stop - pass.start + 1), pairs, pass.stop - pass.start + 1);
    end

    // RE-READS OF THE GROUP
    place = smj_find_group(job, group_key);
    if (place.records == 0) return;
    foreach (u_mem.burst_log[i]) begin
      longint unsigned address = u_mem.burst_log[i].address;
      if (!u_mem.burst_log[i].write && u_mem.burst_log[i].cycle > pass.last_scratch_write &&
          address >= place.part_low && address < place.part_high) begin
        reads.push_back('{address, u_mem.burst_log[i].beats});
      end
    end

    // A read more than REREAD_JUMP below the highest line read so far starts a new window,
    // because lines a few apart may be read out of order. Window 0 is the first read of the
    // side, every later window a re-read. Reads outside the group are bounded in every re-read
    // that ends with a jump back, and the last one may go on to the next keys.
    smj_dump_bursts(job);
    begin
      int first = 0;
      longint unsigned highest = reads.size() != 0 ? reads[0].address : 0;
      for (int i = 1; i <= reads.size(); i++) begin
        if (i < reads.size() && reads[i].address + REREAD_JUMP >= highest) begin
          if (reads[i].address > highest) highest = reads[i].address;
        end else begin
          bit read_lines[longint unsigned];
          int unsigned lines_before = 0;
          int unsigned lines_after = 0;
          int unsigned missing = 0;
          bit last_window = i == reads.size();
          for (int k = first; k < i; k++) begin
            for (int beat = 0; beat < reads[k].beats; beat++) begin
              read_lines[reads[k].address + 64 * beat] = 1'b1;
            end
          end
          foreach (read_lines[line]) begin
            if (line < place.first_line) lines_before++;
            if (line > place.last_line) lines_after++;
          end
          foreach (smj_group_lines[line]) if (!read_lines.exists(line)) missing++;
          $display("MEASURE smj_group_window %0d lines %0d before_group %0d after_group %0d group_lines_missing %0d",
                   windows, read_lines.size(), lines_before, lines_after, missing);
          if (windows > 0 && missing != 0) begin
            error($sformatf("re-read %0d missed %0d lines of the build group", windows, missing));
          end
          if (windows > 0 && lines_before > BURST_LINES) begin
            error($sformatf("re-read %0d read %0d lines before the build group", windows, lines_before));
          end
          if (windows > 0 && !last_window && lines_after + lines_before > BURST_LINES) begin
            error($sformatf("re-read %0d read %0d lines outside the build group, at most one 2 KB burst allowed",
                            windows, lines_after + lines_before));
          end
          windows++;
          first = i;
          if (i < reads.size()) highest = reads[i].address;
        end
      end
    end
    $display("MEASURE smj_group_rereads %0d probe_rows_of_group %0d", windows - 1, group_probes);
    if (windows < 2) error("the join never read the build group again");
    if (windows - 1 > group_probes) begin
      error($sformatf("%0d re-reads of the build group for %0d probe rows", windows - 1, group_probes));
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // MERGE PASS RATE: DISPATCH
  // ==========================================================================
  task automatic run_sort_rate_test(string name, output bit found);
    /*verilator no_inline_task*/
    int unsigned released = rh_model_opcodes();
    random_state = seed * 2_654_435_761 + 1;
    found = 1'b1;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    case (name)
      "sort_merge_two_random":      fork test_sort_merge_rate(MERGE_ROWS_TWO_PASS, MERGE_RANDOM); join
      "sort_merge_two_presorted":   fork test_sort_merge_rate(MERGE_ROWS_TWO_PASS, MERGE_PRESORTED); join
      "sort_merge_two_reverse":     fork test_sort_merge_rate(MERGE_ROWS_TWO_PASS, MERGE_REVERSE); join
      "sort_merge_two_equal":       fork test_sort_merge_rate(MERGE_ROWS_TWO_PASS, MERGE_EQUAL); join
      "sort_merge_two_few":         fork test_sort_merge_rate(MERGE_ROWS_TWO_PASS, MERGE_FEW); join
      "sort_merge_three_random":    fork test_sort_merge_rate(MERGE_ROWS_THREE_PASS, MERGE_RANDOM); join
      "sort_merge_three_presorted": fork test_sort_merge_rate(MERGE_ROWS_THREE_PASS, MERGE_PRESORTED); join
      "sort_merge_three_reverse":   fork test_sort_merge_rate(MERGE_ROWS_THREE_PASS, MERGE_REVERSE); join
      "sort_merge_three_equal":     fork test_sort_merge_rate(MERGE_ROWS_THREE_PASS, MERGE_EQUAL); join
      "sort_merge_three_few":       fork test_sort_merge_rate(MERGE_ROWS_THREE_PASS, MERGE_FEW); join
      "smj_group_reread":           fork test_smj_group_reread(); join
      "smj_rate_presorted":         fork test_smj_rate_presorted(); join
      default: begin
        found = 1'b0;
        rh_model_set_opcodes(released);
      end
    endcase
    if (found && sort_jobs.size() == 0) error("no SORT or SMJ job was posted");
  endtask

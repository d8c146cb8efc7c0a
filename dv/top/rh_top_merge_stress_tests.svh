  // ==========================================================================
  // MERGE STRESS: CONSTANTS AND STATE
  // ==========================================================================
  localparam int MERGE_STRESS_RUN = 256;           // records of a run formed on chip
  localparam int MERGE_STRESS_LEAVES = 16;
  localparam longint unsigned MERGE_STRESS_PAGE = 4096;
  localparam int MERGE_STRESS_SWEEP_ROWS = 15 * 256 + 145;
  localparam int MERGE_STRESS_TAIL_LINES = 8;      // output lines left at the last sweep point
  localparam int MERGE_STRESS_FILTER_ROWS = 1500;
  localparam longint unsigned MERGE_STRESS_JOB_LIMIT = 200_000;

  // Sweep points inside the merge pass of a one-pass SORT
  localparam int POINT_FIRST_REQUEST = 0;  // first leaf read accepted
  localparam int POINT_FIRST_LINE = 1;     // first scratch line returned
  localparam int POINT_MIDDLE = 2;
  localparam int POINT_LAST_BUT_ONE = 3;
  localparam int POINT_LAST_LINE = 4;      // the last leaf's last line returned
  localparam int POINT_AFTER_LAST = 5;
  localparam int POINT_TAIL = 6;           // reads done, output still being written
  localparam int MERGE_STRESS_POINTS = 7;

  typedef struct {
    longint unsigned address;
    int unsigned     beats;
    int unsigned     beat;
  } merge_stress_burst_t;

  // Ranges of the SORT under watch and the beats seen in them
  longint unsigned     merge_stress_scratch_low = 0;
  longint unsigned     merge_stress_scratch_high = 0;
  longint unsigned     merge_stress_output_low = 0;
  longint unsigned     merge_stress_output_high = 0;
  longint unsigned     merge_stress_scratch_requests = 0;  // AR into scratch
  longint unsigned     merge_stress_scratch_lines = 0;     // R beats of scratch lines
  longint unsigned     merge_stress_output_lines = 0;      // W beats into output 0
  merge_stress_burst_t merge_stress_reads[8][$];           // by ARID, in AR order
  longint unsigned     merge_stress_write_lines[$];        // AW lines waiting for their W beat

  // Memory knobs driven from here
  bit              merge_stress_active = 1'b0;
  bit              merge_stress_stalls = 1'b0;
  bit              merge_stress_walk = 1'b0;
  int unsigned     merge_stress_ready = 85;
  int unsigned     merge_stress_stall_count = 0;
  int unsigned     merge_stress_latency_steps = 0;

  // ==========================================================================
  // MERGE STRESS: BEAT TRACKING
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (merge_stress_reads[id]) merge_stress_reads[id].delete();
      merge_stress_write_lines.delete();
    end else begin
      // R beats follow the bursts of their ID in order
      if (m_axi_rvalid && m_axi_rready && merge_stress_reads[m_axi_rid].size() != 0) begin
        automatic merge_stress_burst_t head = merge_stress_reads[m_axi_rid][0];
        automatic longint unsigned line = head.address + 64 * head.beat;
        if (line >= merge_stress_scratch_low && line < merge_stress_scratch_high) begin
          merge_stress_scratch_lines++;
        end
        head.beat++;
        if (head.beat == head.beats) void'(merge_stress_reads[m_axi_rid].pop_front());
        else merge_stress_reads[m_axi_rid][0] = head;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_araddr >= merge_stress_scratch_low && m_axi_araddr < merge_stress_scratch_high) begin
          merge_stress_scratch_requests++;
        end
        merge_stress_reads[m_axi_arid].push_back('{longint'(m_axi_araddr), int'(m_axi_arlen) + 1, 0});
      end

      // W beats follow AW order
      if (m_axi_awvalid && m_axi_awready) begin
        for (int beat = 0; beat <= int'(m_axi_awlen); beat++) begin
          merge_stress_write_lines.push_back(longint'(m_axi_awaddr) + 64 * beat);
        end
      end
      if (m_axi_wvalid && m_axi_wready && merge_stress_write_lines.size() != 0) begin
        automatic longint unsigned line = merge_stress_write_lines.pop_front();
        if (line >= merge_stress_output_low && line < merge_stress_output_high) begin
          merge_stress_output_lines++;
        end
      end
    end
  end

  function automatic void merge_stress_watch(longint unsigned descriptor);
    /*verilator no_inline_task*/
    sort_job_t job = sort_jobs[descriptor];
    merge_stress_scratch_low = job.scratch_address;
    merge_stress_scratch_high = job.scratch_address + job.scratch_bytes;
    merge_stress_output_low = job.output_address;
    merge_stress_output_high = job.output_address + job.output_bytes;
    merge_stress_scratch_requests = 0;
    merge_stress_scratch_lines = 0;
    merge_stress_output_lines = 0;
  endfunction

  // ==========================================================================
  // MERGE STRESS: MEMORY KNOBS
  // ==========================================================================
  // Stalls of one write channel at a time, between spells at the normal ready rate
  task automatic merge_stress_write_stalls();
    /*verilator no_inline_task*/
    while (merge_stress_active) begin
      wait_cycles(100 + next_random() % 500);
      if (!merge_stress_active) break;
      case (next_random() % 4)
        0: u_mem.wready_percent = 0;
        1: u_mem.awready_percent = 0;
        2: u_mem.bvalid_percent = 0;
        default: begin
          u_mem.awready_percent = 0;
          u_mem.wready_percent = 0;
        end
      endcase
      merge_stress_stall_count++;
      wait_cycles(30 + next_random() % 400);
      u_mem.awready_percent = merge_stress_ready;
      u_mem.wready_percent = merge_stress_ready;
      u_mem.bvalid_percent = merge_stress_ready;
    end
  endtask

  // The base read latency moves every few hundred cycles, so that bursts issued close together
  // see latencies far apart and return out of order across IDs
  task automatic merge_stress_latency_walk();
    /*verilator no_inline_task*/
    int unsigned latencies[6] = '{2, 9, 40, 130, 300, 600};
    while (merge_stress_active) begin
      u_mem.read_latency = latencies[next_random() % 6];
      u_mem.read_latency_spread = u_mem.read_latency;
      merge_stress_latency_steps++;
      wait_cycles(150 + next_random() % 900);
    end
  endtask

  // +spread and +write_spread add up to that many cycles to each burst, +interleave mixes the
  // beats of read bursts, +stalls stops write channels at random and +walk moves the latency
  task automatic merge_stress_start();
    /*verilator no_inline_task*/
    int unsigned spread = 0;
    int unsigned write_spread = 0;
    void'($value$plusargs("ready=%d", merge_stress_ready));
    if ($value$plusargs("spread=%d", spread)) u_mem.read_latency_spread = spread;
    if ($value$plusargs("write_spread=%d", write_spread)) u_mem.write_latency_spread = write_spread;
    u_mem.read_interleave = $test$plusargs("interleave");
    u_mem.reorder = 1'b1;
    merge_stress_stalls = $test$plusargs("stalls");
    merge_stress_walk = $test$plusargs("walk");
    merge_stress_active = 1'b1;
    if (merge_stress_stalls) begin
      fork
        merge_stress_write_stalls();
      join_none
    end
    if (merge_stress_walk) begin
      fork
        merge_stress_latency_walk();
      join_none
    end
  endtask

  // Ends the stalls and the walk, so that the last status writes meet a plain memory
  task automatic merge_stress_stop();
    /*verilator no_inline_task*/
    merge_stress_active = 1'b0;
    u_mem.awready_percent = merge_stress_ready;
    u_mem.wready_percent = merge_stress_ready;
    u_mem.bvalid_percent = merge_stress_ready;
    if (merge_stress_stalls) begin
      $display("MEASURE merge_stress_write_stalls %0d", merge_stress_stall_count);
      if (merge_stress_stall_count == 0) error("no write channel stall happened");
    end
    if (merge_stress_walk) begin
      $display("MEASURE merge_stress_latency_steps %0d", merge_stress_latency_steps);
      if (merge_stress_latency_steps < 2) error("the read latency never moved");
    end
  endtask

  // ==========================================================================
  // MERGE STRESS: JOBS
  // ==========================================================================
  // A SORT as post_sort places it, with its scratch region starting page_offset bytes past a
  // 4 KB boundary, so that the page cuts of the leaf reads fall elsewhere in each run
  function automatic longint unsigned merge_stress_post_sort(int unsigned ring, side_t side,
                                                            bit output_nulls,
                                                            longint unsigned page_offset);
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
    job.scratch_bytes = sort_scratch_need(rows, two_keys);
    job.output_address = sort_buffer(job.output_bytes);
    job.nulls_address = sort_buffer(job.nulls_bytes);
    heap_next = ((heap_next + MERGE_STRESS_PAGE - 1) & ~(MERGE_STRESS_PAGE - 1)) + page_offset;
    job.scratch_address = sort_buffer(job.scratch_bytes);
    config_bits = place_side_a(param, side);
    if (output_nulls) config_bits |= SORT_CFG_OUTPUT_NULLS;
    rh_param_set_config(param, config_bits);
    rh_param_set_output(param, 2, job.nulls_address, job.nulls_bytes);
    rh_param_set_output(param, 3, job.scratch_address, job.scratch_bytes);
    job.descriptor = post_job(ring, OP_SORT, JOIN_INNER, param, job.output_address,
                              job.output_bytes, 1'b0, 1'b0, 1'b0, CODE_SUCCESS);
    sort_register(job);
    return job.descriptor;
  endfunction

  // Every run of 256 rows holds the same keys in its own order, the largest all ones, so the
  // tree takes one record from each leaf in turn and every leaf ends in the same few cycles
  function automatic int merge_stress_paced_keys(int rows);
    /*verilator no_inline_task*/
    int key = rh_keys_new();
    for (int i = 0; i < rows; i++) begin
      int unsigned block = i / MERGE_STRESS_RUN;
      int unsigned slot = (i * 97 + block * 13) % MERGE_STRESS_RUN;
      rh_keys_push(key, slot == MERGE_STRESS_RUN - 1 ? ~64'h0 : 64'(slot) * 64'h0100_0000_0001, 0);
    end
    return key;
  endfunction

  // 15 full runs of random keys and a last run of tail rows, its keys below every other key
  // (placement -1), above them (+1) or among them (0)
  function automatic int merge_stress_tail_keys(int tail, int placement);
    /*verilator no_inline_task*/
    int key = sort_keys((MERGE_STRESS_LEAVES - 1) * MERGE_STRESS_RUN, 64, 64'h4000_0000_0000_0000);
    for (int i = 0; i < tail; i++) begin
      longint unsigned value = 64'h1000_0000_0000_0000 + next_random64() % 64'h4000_0000_0000_0000;
      if (placement < 0) value = 64'(next_random() % 1000);
      if (placement > 0) value = ~64'h0 - 64'(next_random() % 1000);
      rh_keys_push(key, value, 0);
    end
    return key;
  endfunction

  function automatic longint unsigned merge_stress_filter(int unsigned ring);
    /*verilator no_inline_task*/
    op_job_t job = filter_job(MERGE_STRESS_FILTER_ROWS, 32, next_random() % 2);
    job.predicate[0] = random_predicate(job, COLUMN_KEY0, PREDICATE_RANGE);
    job.output_nulls = 1'b1;
    return post_op(ring, job, '{0, 0, 0}, CODE_SUCCESS);
  endfunction

  // ==========================================================================
  // TWO-PASS SORTS UNDER A MOVING MEMORY
  // ==========================================================================
  // Two-pass SORTs of 16-byte and 24-byte records on two rings, with read latency varying per
  // burst, responses reordered across IDs and the write channels stalling at random
  task automatic test_merge_jitter();
    /*verilator no_inline_task*/
    side_t side;
    int unsigned posted = 0;
    engine_enable();
    setup_ring(0, 8);
    setup_ring(1, 8);
    merge_stress_start();

    // Records with a null array, about one row in 64 null
    side = sort_record_side(sort_keys(6000, 64, 0, 16), 64, 1'b0, 1'b1);
    side.rowid = sort_rowids(6000);
    void'(post_sort(0, side, 1'b1));

    // Pages, signed 24-bit and 13-bit keys with null bitmaps
    side = sort_page_side(sort_keys(5000, 24, 0, 30), 24, 1'b1, 1'b1);
    side.key1 = sort_keys(5000, 13, 40, 30);
    side.width1 = 13;
    void'(post_sort(0, side, 1'b1));

    // Records with two keys of few values, so that long stretches tie on both
    side = sort_record_side(sort_keys(4400, 64, 6), 64, 1'b0);
    side.key1 = sort_keys(4400, 64, 5);
    void'(post_sort(1, side, 1'b0));
    posted = 3;

    doorbell(0);
    doorbell(1);
    sort_complete(posted, max_cycles);
    merge_stress_stop();
    if (sort_outputs_checked != posted) error($sformatf("%0d SORT outputs checked, %0d expected",
                                                        sort_outputs_checked, posted));
    check_jobs_done();
  endtask

  // ==========================================================================
  // RUNS ENDING AT CHUNK AND LINE EDGES
  // ==========================================================================
  // One-pass SORTs whose last leaf holds one record, ends its first 4-line command, ends one line
  // into its second command, fills its second chunk to the last slot or spills one line into a
  // third, each with its keys placed below, among or above the others. Then 16 leaves ending
  // together on all-ones keys, with 16-byte and 24-byte records, and a two-pass SORT whose
  // second pass merges two such runs with a short one. Each scratch region starts at another
  // offset in its 4 KB page.
  task automatic test_merge_leaf_ends();
    /*verilator no_inline_task*/
    int tails[5] = '{1, 16, 17, 144, 145};
    int unsigned posted = 0;
    side_t side;
    engine_enable();
    setup_ring(0, 32);
    merge_stress_start();

    foreach (tails[t]) begin
      int placement = int'(t % 3) - 1;
      side = sort_record_side(merge_stress_tail_keys(tails[t], placement), 64, 1'b0);
      void'(merge_stress_post_sort(0, side, 1'b0, 64 * 64'((23 * t + 5) % 64)));
      posted++;
    end

    // All leaves end together
    side = sort_record_side(merge_stress_paced_keys(MERGE_STRESS_LEAVES * MERGE_STRESS_RUN), 64,
                            1'b0);
    void'(merge_stress_post_sort(0, side, 1'b0, 64 * 63));
    side = sort_record_side(merge_stress_paced_keys(MERGE_STRESS_LEAVES * MERGE_STRESS_RUN), 64,
                            1'b0, 1'b1);
    side.key1 = sort_keys(MERGE_STRESS_LEAVES * MERGE_STRESS_RUN, 64, 3, 20);
    void'(merge_stress_post_sort(0, side, 1'b1, 64 * 31));
    side = sort_page_side(merge_stress_paced_keys(2 * MERGE_STRESS_LEAVES * MERGE_STRESS_RUN + 144),
                          64, 1'b0);
    void'(merge_stress_post_sort(0, side, 1'b0, 64 * 17));
    posted += 3;

    doorbell(0);
    sort_complete(posted, max_cycles);
    merge_stress_stop();
    if (sort_outputs_checked != posted) error($sformatf("%0d SORT outputs checked, %0d expected",
                                                        sort_outputs_checked, posted));
    check_jobs_done();
  endtask

  // ==========================================================================
  // ABORT AND RING RESET INSIDE A MERGE PASS
  // ==========================================================================
  function automatic string merge_stress_point_name(int point);
    /*verilator no_inline_task*/
    case (point)
      POINT_FIRST_REQUEST: return "first leaf request";
      POINT_FIRST_LINE:    return "first scratch line";
      POINT_MIDDLE:        return "middle of the scratch reads";
      POINT_LAST_BUT_ONE:  return "last scratch line but one";
      POINT_LAST_LINE:     return "last scratch line";
      POINT_AFTER_LAST:    return "four cycles after the last scratch line";
      default:             return "output tail";
    endcase
  endfunction

  // Waits for the point in the merge pass of the SORT under watch, whose clean run read
  // total_lines scratch lines and wrote output_lines lines of output 0
  task automatic merge_stress_wait_point(int point, longint unsigned descriptor,
                                         longint unsigned total_lines,
                                         longint unsigned output_lines, output bit reached);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    longint unsigned target;
    reached = 1'b0;
    case (point)
      POINT_FIRST_LINE:   target = 1;
      POINT_MIDDLE:       target = total_lines / 2;
      POINT_LAST_BUT_ONE: target = total_lines - 1;
      default:            target = total_lines;
    endcase
    while (cycle - start < MERGE_STRESS_JOB_LIMIT && !status_done(descriptor)) begin
      if (point == POINT_FIRST_REQUEST && merge_stress_scratch_requests != 0) break;
      if (point == POINT_TAIL &&
          merge_stress_output_lines + MERGE_STRESS_TAIL_LINES >= output_lines) break;
      if (point != POINT_FIRST_REQUEST && point != POINT_TAIL &&
          merge_stress_scratch_lines >= target) break;
      @(posedge clk);
    end
    if (point == POINT_AFTER_LAST) wait_cycles(4);
    reached = !status_done(descriptor) && cycle - start < MERGE_STRESS_JOB_LIMIT;
  endtask

  // A one-pass SORT of 16 leaves, the last with 37 lines, is aborted or its ring reset at each
  // point of the sweep. A FILTER on ring 1 runs meanwhile, and after each event ring 0 runs a
  // clean SORT of the same input, which must match the model. A clean run first counts the
  // scratch lines that the merge pass reads.
  task automatic test_merge_sweep(bit ring_reset);
    /*verilator no_inline_task*/
    side_t side = sort_page_side(sort_keys(MERGE_STRESS_SWEEP_ROWS, 64, 0, 20), 64, 1'b0, 1'b1);
    longint unsigned descriptor;
    longint unsigned total_lines;
    longint unsigned output_lines;
    int unsigned clean = 0;
    engine_enable();
    setup_ring(0, 8);
    setup_ring(1, 16);
    merge_stress_start();

    // CLEAN RUN
    descriptor = post_sort(0, side, 1'b1);
    merge_stress_watch(descriptor);
    doorbell(0);
    sort_complete(1, MERGE_STRESS_JOB_LIMIT);
    clean++;
    total_lines = merge_stress_scratch_lines;
    output_lines = merge_stress_output_lines;
    note($sformatf("clean SORT read %0d scratch lines and wrote %0d output lines", total_lines,
                   output_lines));
    if (total_lines < MERGE_STRESS_SWEEP_ROWS / 4 || output_lines < (MERGE_STRESS_SWEEP_ROWS + 3) / 4) begin
      error($sformatf("the clean SORT read %0d scratch lines and wrote %0d output lines",
                      total_lines, output_lines));
      return;
    end

    for (int point = 0; point < MERGE_STRESS_POINTS; point++) begin
      bit reached;
      void'(merge_stress_filter(1));
      doorbell(1);
      descriptor = post_sort(0, side, 1'b1, -1);
      merge_stress_watch(descriptor);
      doorbell(0);
      merge_stress_wait_point(point, descriptor, total_lines, output_lines, reached);
      if (!reached) begin
        error($sformatf("the SORT at %h ended before the %s", descriptor,
                        merge_stress_point_name(point)));
        return;
      end
      note($sformatf("%s at the %s (%0d scratch lines, %0d output lines)",
                     ring_reset ? "ring reset" : "abort", merge_stress_point_name(point),
                     merge_stress_scratch_lines, merge_stress_output_lines));

      if (!ring_reset) begin
        // The aborted job reports ABORTED, and the ring goes on
        jobs[descriptor].forced_code = CODE_ABORTED;
        axil_write(ring_reg(0, RING_CONTROL), 32'h3);
        while (!jobs[descriptor].checked) complete_jobs(1, MERGE_STRESS_JOB_LIMIT);
        if (rh_desc_status_word(descriptor) % 256 != CODE_ABORTED) begin
          error($sformatf("the SORT aborted at the %s reported code %h",
                          merge_stress_point_name(point), rh_desc_status_word(descriptor) % 256));
        end
      end else begin
        // Software takes the ring back and reposts from BASE
        axil_write(ring_reg(0, RING_CONTROL), 32'h5);
        drain_checked();
        revoke(8'h01, 1'b1);
        u_monitor.msi_causes[0] = 0;
        wait_ring_reset_end(0);
        u_monitor.close_regions(descriptor);
        rh_model_ring_reset(0);
        if (status_done(descriptor)) begin
          error($sformatf("ring 0 wrote a status for the SORT reset at the %s",
                          merge_stress_point_name(point)));
        end
        ring_index[0] = 0;
      end

      // Clean SORT on the same ring
      descriptor = post_sort(0, side, 1'b1);
      merge_stress_watch(descriptor);
      if (ring_reset) axil_write(ring_reg(0, RING_CONTROL), 32'h1);
      doorbell(0);
      sort_complete(pending_jobs(), MERGE_STRESS_JOB_LIMIT);
      clean++;
      if (merge_stress_scratch_lines != total_lines) begin
        error($sformatf("the clean SORT after the %s read %0d scratch lines, %0d before",
                        merge_stress_point_name(point), merge_stress_scratch_lines, total_lines));
      end
    end
    merge_stress_stop();
    if (sort_outputs_checked != clean) error($sformatf("%0d SORT outputs checked, %0d expected",
                                                       sort_outputs_checked, clean));
    check_jobs_done();
  endtask

  // ==========================================================================
  // SMJ BUILD GROUPS RE-READ UNDER A MOVING LATENCY
  // ==========================================================================
  // Inner SMJs with build groups above the group buffer (re-read from memory for each probe
  // row of their key) and groups above one burst but inside it. Two large groups have
  // adjacent keys, so a re-read that runs past one group reads the other. Every group key has
  // two to four probe rows. The second SMJ has two keys, build pages and 24-byte records.
  task automatic test_merge_smj_groups();
    /*verilator no_inline_task*/
    int group_rows[5] = '{2100, 2300, 2200, 150, 700};
    int group_probes[5] = '{3, 2, 2, 3, 2};
    int unsigned posted = 0;
    engine_enable();
    setup_ring(0, 8);
    merge_stress_start();

    for (int form = 0; form < 2; form++) begin
      int groups = form == 0 ? 5 : 2;
      int build_key = rh_keys_new();
      int build_second = rh_keys_new();
      int probe_key = rh_keys_new();
      int probe_second = rh_keys_new();
      longint unsigned keys[5];
      int rows;
      side_t build;
      side_t probe;

      // GROUP KEYS
      keys[0] = 64'h10_0000 + 64'(next_random() % 4096);
      keys[1] = keys[0] + 1;
      keys[2] = keys[0] + 64'h4000;
      keys[3] = keys[0] + 64'h8000;
      keys[4] = keys[0] + 64'hC000;

      // BUILD SIDE
      for (int g = 0; g < groups; g++) begin
        int count = form == 0 ? group_rows[g] : group_rows[g] - 50;
        for (int i = 0; i < count; i++) begin
          rh_keys_push(build_key, keys[g], 0);
          rh_keys_push(build_second, 7, 0);
        end
      end
      for (int i = 0; i < 600; i++) begin
        longint unsigned offset = 2 + 64'(next_random() % 300);
        longint unsigned base = keys[next_random() % groups];
        rh_keys_push(build_key, i % 2 ? base + offset : base - offset, i < 20);
        rh_keys_push(build_second, 64'(next_random() % 4), 0);
      end

      // PROBE SIDE
      for (int g = 0; g < groups; g++) begin
        for (int i = 0; i < group_probes[g]; i++) begin
          rh_keys_push(probe_key, keys[g], 0);
          rh_keys_push(probe_second, 7, 0);
        end
      end
      for (int i = 0; i < 150; i++) begin
        bit is_null = i < 3;
        if (i % 2) rh_keys_push(probe_key, rh_keys_value(build_key, int'(next_random() % 600) +
                                                          rh_keys_count(build_key) - 600), is_null);
        else rh_keys_push(probe_key, keys[0] + next_random64() % 64'h1_0000, is_null);
        rh_keys_push(probe_second, 64'(next_random() % 4), 0);
      end
      rows = rh_keys_count(build_key);
      rh_keys_shuffle(build_key, 64'(seed) + 64'(form));
      rh_keys_shuffle(build_second, 64'(seed) + 64'(form));
      rh_keys_shuffle(probe_key, 64'(seed) + 64'(form) + 2);
      rh_keys_shuffle(probe_second, 64'(seed) + 64'(form) + 2);

      if (form == 0) begin
        build = sort_record_side(build_key, 64, 1'b0, 1'b1);
        probe = sort_record_side(probe_key, 64, 1'b0, 1'b1);
      end else begin
        build = sort_page_side(build_key, 64, 1'b0, 1'b1);
        build.key1 = build_second;
        build.width1 = 64;
        build.rowid = sort_rowids(rows);
        probe = sort_record_side(probe_key, 64, 1'b0, 1'b1);
        probe.key1 = probe_second;
      end
      probe.rowid_base = 64'h5_0000_0000;
      void'(post_smj(0, probe, build, JOIN_INNER));
      posted++;
    end
    doorbell(0);
    sort_complete(posted, max_cycles);
    merge_stress_stop();
    check_jobs_done();
  endtask

  // ==========================================================================
  // MERGE STRESS: DISPATCH
  // ==========================================================================
  task automatic run_merge_stress_test(string name, output bit found);
    /*verilator no_inline_task*/
    int unsigned released = rh_model_opcodes();
    random_state = seed * 2_654_435_761 + 19;
    found = 1'b1;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    case (name)
      "merge_jitter":      fork test_merge_jitter(); join
      "merge_leaf_ends":   fork test_merge_leaf_ends(); join
      "merge_abort_sweep": fork test_merge_sweep(1'b0); join
      "merge_reset_sweep": fork test_merge_sweep(1'b1); join
      "merge_smj_groups":  fork test_merge_smj_groups(); join
      default: begin
        found = 1'b0;
        rh_model_set_opcodes(released);
      end
    endcase
    if (found && sort_jobs.size() == 0) error("no SORT or SMJ job was posted");
  endtask

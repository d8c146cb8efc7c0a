  // ==========================================================================
  // MIXED TRAFFIC: CONSTANTS AND STATE
  // ==========================================================================
  localparam int MIX_FILTER = 0;
  localparam int MIX_PARTITION = 1;
  localparam int MIX_SORT = 2;
  localparam int MIX_JOIN = 3;
  localparam int MIX_SMJ = 4;
  localparam int MIX_KINDS = 5;

  localparam int EVENT_NONE = 0;
  localparam int EVENT_ABORT = 1;
  localparam int EVENT_RING_RESET = 2;
  localparam int EVENT_SOFT_RESET = 3;
  localparam int EVENT_QUIESCE = 4;
  localparam int EVENT_BUCKET_DOUBLE = 5;
  localparam int EVENT_BUCKET_SINGLE = 6;
  localparam int EVENT_RUN_SINGLE = 7;
  localparam int EVENT_PARTITION_DOUBLE = 8;

  localparam int MEM_RUN_BUFFER = 3;   // INJECT.MEMORY values
  localparam int MEM_PARTITION = 4;
  localparam int unsigned FAULT_REPORT_LIMIT = 2000;

  // Byte lanes of ring registers that a ring reset probe stamps, one write each
  localparam int MIX_SLOTS = 15;
  localparam logic [15:0] SLOT_OFFSET[MIX_SLOTS] = '{
      RING_WATCHDOG, RING_WATCHDOG, RING_WATCHDOG, RING_WATCHDOG,
      RING_MSI_DATA, RING_MSI_DATA, RING_MSI_DATA, RING_MSI_DATA,
      RING_COUNT, RING_COUNT, RING_BASE_HI, RING_BASE_HI,
      RING_MSI_ADDR_HI, RING_MSI_ADDR_HI, RING_COALESCE};
  localparam int SLOT_LANE[MIX_SLOTS] = '{0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 0, 1, 0, 1, 0};

  bit              mix_stop = 1'b0;
  bit [MIX_KINDS-1:0] mix_kinds = '1;        // +kinds=<hex mask> leaves job kinds out
  bit              mix_abort_target[longint unsigned];
  int unsigned     mix_aborts_hit = 0;
  int unsigned     mix_codes[int];            // completions by code
  int unsigned     mix_successes[int];        // successful completions by opcode
  int unsigned     mix_events_done[int];
  int unsigned     mix_posted[NUM_RINGS][MIX_KINDS];  // postings by ring and kind

  // Injection window: jobs of the memory's users that complete while it is open
  bit              window_open = 1'b0;
  int              window_memory = 0;
  bit              window_double = 1'b0;
  int unsigned     window_hits = 0;

  // Busy-bit polls and stamped writes of one reset probe
  longint unsigned poll_accept[$];
  bit              poll_busy[$];
  int              poll_clear;                // index of the first poll reading clear, -1 for none
  logic [31:0]     after_value[$];
  bit              writes_running = 1'b0;
  longint unsigned stamp_accept[$];
  byte unsigned    stamp_value[$];
  int              stamp_slot[$];
  int unsigned     stamp_errors = 0;
  byte unsigned    stamp_before[MIX_SLOTS];

  // ==========================================================================
  // MIXED TRAFFIC: JOB PLACEMENT
  // ==========================================================================
  function automatic int unsigned mix_width();
    /*verilator no_inline_task*/
    int unsigned widths[7] = '{8, 16, 17, 32, 64, 64, 64};
    return widths[next_random() % 7];
  endfunction

  // Read ranges of a placed job: its side A and side B columns and its scratch region
  function automatic void job_read_ranges(longint unsigned param, output longint unsigned low[$],
                                          output longint unsigned high[$]);
    /*verilator no_inline_task*/
    low.delete();
    high.delete();
    for (int word = 4; word < 20; word += 2) begin
      longint unsigned length = rh_param_word(param, word + 1);
      if (length != 0) begin
        low.push_back(rh_param_word(param, word));
        high.push_back(rh_param_word(param, word) + length);
      end
    end
    if (rh_param_word(param, 27) != 0) begin
      low.push_back(rh_param_word(param, 26));
      high.push_back(rh_param_word(param, 26) + rh_param_word(param, 27));
    end
  endfunction

  // Every range a job reads or writes, its status word left out, watched for its last response
  function automatic void watch_job(longint unsigned descriptor, ref int watches[$]);
    /*verilator no_inline_task*/
    longint unsigned param = jobs[descriptor].param;
    longint unsigned low[$];
    longint unsigned high[$];
    job_read_ranges(param, low, high);
    low.push_back(param);
    high.push_back(param + 512);
    if (rh_param_word(param, 21) != 0) begin
      low.push_back(jobs[descriptor].output_address);
      high.push_back(jobs[descriptor].output_address + rh_param_word(param, 21));
    end
    for (int word = 22; word < 26; word += 2) begin
      if (rh_param_word(param, word + 1) != 0) begin
        low.push_back(rh_param_word(param, word));
        high.push_back(rh_param_word(param, word) + rh_param_word(param, word + 1));
      end
    end
    foreach (low[i]) watches.push_back(u_mem.add_watch(low[i], high[i]));
  endfunction

  function automatic longint unsigned watched_last_response(int watches[$]);
    /*verilator no_inline_task*/
    longint unsigned last = 0;
    foreach (watches[i]) begin
      if (u_mem.watch_last_response(watches[i]) > last) last = u_mem.watch_last_response(watches[i]);
    end
    return last;
  endfunction

  // SLVERR or DECERR on one line of key column 0
  function automatic longint unsigned fault_read(longint unsigned descriptor);
    /*verilator no_inline_task*/
    longint unsigned column = rh_param_word(jobs[descriptor].param, 4);
    longint unsigned lines = (rh_param_word(jobs[descriptor].param, 5) + 63) / 64;
    longint unsigned line = column + 64 * (next_random64() % lines);
    rh_mem_set_response(line, 0, next_random() % 2 ? SLVERR : DECERR);
    return line;
  endfunction

  // SLVERR or DECERR on one line of the bytes a job writes to output 0
  function automatic void fault_write(longint unsigned descriptor, longint unsigned address,
                                      longint unsigned bytes);
    /*verilator no_inline_task*/
    if (bytes == 0) return;
    rh_mem_set_response(address + 64 * (next_random64() % ((bytes + 63) / 64)), 1,
                        next_random() % 2 ? SLVERR : DECERR);
  endfunction

  function automatic longint unsigned mix_filter(int unsigned ring, bit fault);
    /*verilator no_inline_task*/
    bit records = next_random() % 4 == 0;
    op_job_t job = filter_job(60 + next_random() % 400, mix_width(), next_random() % 2, records);
    int column = int'(next_random() % (records ? 2 : 3));
    longint unsigned descriptor;
    job.predicate[next_random() % 4] = random_predicate(job, column, int'(next_random() % 4),
                                                        1 + int'(next_random() % 16));
    if (next_random() % 3 == 0) begin
      job.predicate[next_random() % 4] = random_predicate(job, 0, PREDICATE_UNEQUAL);
    end
    job.output_nulls = next_random() % 2;
    job.bitmap = next_random() % 2;
    descriptor = post_op(ring, job, '{0, 0, 0}, -1);
    if (fault) begin
      if (next_random() % 2) void'(fault_read(descriptor));
      else fault_write(descriptor, op_jobs[$].address[0], op_jobs[$].capacity[0]);
    end
    return descriptor;
  endfunction

  function automatic longint unsigned mix_partition(int unsigned ring, bit fault,
                                                    int unsigned rows = 0);
    /*verilator no_inline_task*/
    side_t side = part_side(rows != 0 ? rows : 100 + next_random() % 700, mix_width(),
                            next_random() % 3 == 0, next_random() % 3 == 0, next_random() % 2);
    longint unsigned descriptor = post_partition(ring, side, 4 + next_random() % 5,
                                                 next_random() % 21, next_random64(),
                                                 next_random() % 2, -1);
    if (fault) begin
      if (next_random() % 2) void'(fault_read(descriptor));
      else fault_write(descriptor, op_jobs[$].address[0], op_jobs[$].capacity[0]);
    end
    return descriptor;
  endfunction

  function automatic side_t mix_sort_side(int count, int unsigned width, bit is_signed,
                                          longint unsigned domain, bit records);
    /*verilator no_inline_task*/
    bit nulls = next_random() % 3 == 0;
    int key = sort_keys(count, width, domain, nulls ? 80 : 0);
    return records ? sort_record_side(key, width, is_signed, nulls)
                   : sort_page_side(key, width, is_signed, nulls);
  endfunction

  function automatic longint unsigned mix_sort(int unsigned ring, bit fault, int unsigned rows = 0);
    /*verilator no_inline_task*/
    int count = rows != 0 ? rows : 50 + next_random() % 900;
    int unsigned width = mix_width();
    side_t side = mix_sort_side(count, width, next_random() % 2,
                                next_random() % 2 ? 64'(count / 4 + 1) : 64'h0, next_random() % 2);
    longint unsigned descriptor;
    if (next_random() % 3 == 0) begin
      side.key1 = sort_keys(count, width, 16, (side.nulls || side.record_nulls) ? 80 : 0);
    end
    descriptor = post_sort(ring, side, next_random() % 2, -1);
    if (fault) begin
      if (next_random() % 2) void'(fault_read(descriptor));
      else fault_write(descriptor, sort_jobs[descriptor].output_address,
                       sort_jobs[descriptor].output_bytes);
    end
    return descriptor;
  endfunction

  function automatic longint unsigned mix_smj(int unsigned ring, bit fault);
    /*verilator no_inline_task*/
    int unsigned width = next_random() % 2 ? 64 : 32;
    bit is_signed = next_random() % 2;
    longint unsigned domain = 64'(60 + next_random() % 300);
    side_t probe = mix_sort_side(40 + next_random() % 300, width, is_signed, domain,
                                 next_random() % 2);
    side_t build = mix_sort_side(40 + next_random() % 300, width, is_signed, domain,
                                 next_random() % 2);
    longint unsigned descriptor = post_smj(ring, probe, build, int'(next_random() % 3), -1);
    if (fault) begin
      if (next_random() % 2) void'(fault_read(descriptor));
      else fault_write(descriptor, sort_jobs[descriptor].output_address,
                       sort_jobs[descriptor].output_bytes);
    end
    return descriptor;
  endfunction

  // BUILD with NEW and PROBE with RELEASE; a fault goes on the BUILD input or the PROBE output
  function automatic void mix_join(int unsigned ring, bit fault, int unsigned build_rows = 0);
    /*verilator no_inline_task*/
    int key = domain_keys(build_rows != 0 ? build_rows : 60 + next_random() % 400,
                          50 + next_random() % 400, 64'(ring) << 40);
    side_t build = with_rowids(side_default(key), 64'(ring) * 100_000);
    side_t probe = side_default(probe_keys_from(key, 60 + next_random() % 400, 64));
    longint unsigned hash_seed = next_random64();
    longint unsigned descriptor;
    int join_kind = int'(next_random() % 3);
    probe.rowid_base = 64'(ring) << 24;
    probe.rows_per_page = 40 + next_random() % 400;
    if (next_random() % 3 == 0) begin
      rh_keys_set_nulls(probe.key0, 150, next_random64());
      probe.nulls = 1'b1;
    end
    descriptor = post_build(ring, build, hash_seed, 1'b1, 1'b0, -1);
    if (fault && next_random() % 2) begin
      void'(fault_read(descriptor));
      fault = 1'b0;
    end
    table_add(build, 1'b1);
    descriptor = post_probe(ring, probe, hash_seed, join_kind, 1'b1, 1'b0, -1);
    if (fault) fault_write(descriptor, jobs[descriptor].output_address,
                           jobs[descriptor].output_bytes);
  endfunction

  function automatic void mix_post(int unsigned ring, int kind, bit fault);
    /*verilator no_inline_task*/
    while (!mix_kinds[kind]) kind = (kind + 1) % MIX_KINDS;
    mix_posted[ring][kind]++;
    case (kind)
      MIX_FILTER:    void'(mix_filter(ring, fault));
      MIX_PARTITION: void'(mix_partition(ring, fault));
      MIX_SORT:      void'(mix_sort(ring, fault));
      MIX_JOIN:      mix_join(ring, fault);
      default:       void'(mix_smj(ring, fault));
    endcase
  endfunction

  // ==========================================================================
  // MIXED TRAFFIC: COMPLETIONS
  // ==========================================================================
  function automatic bit window_user(int opcode);
    /*verilator no_inline_task*/
    if (window_memory == MEM_RUN_BUFFER) return opcode == OP_SORT || opcode == OP_SMJ;
    if (window_memory == MEM_PARTITION) return opcode == OP_PARTITION;
    return 1'b0;
  endfunction

  // Forced predictions for what the model cannot see: an abort that hit, and the one job
  // that met an injected error while its window was open.
  function automatic void mix_prepare(longint unsigned descriptor);
    /*verilator no_inline_task*/
    int unsigned status_word = rh_desc_status_word(descriptor);
    if (!jobs.exists(descriptor) || jobs[descriptor].revoked) return;
    if (mix_abort_target.exists(descriptor)) begin
      if (status_word[7:0] == CODE_ABORTED) begin
        jobs[descriptor].forced_code = CODE_ABORTED;
        mix_aborts_hit++;
      end
      mix_abort_target.delete(descriptor);
    end
    if (window_open && window_user(jobs[descriptor].opcode)) begin
      if (window_double && status_word[7:0] == CODE_ECC_ERROR && window_hits == 0) begin
        jobs[descriptor].forced_code = CODE_ECC_ERROR;
        window_hits++;
      end else if (!window_double) begin
        jobs[descriptor].expect_corrected = -1;
        if (status_word[7:0] == CODE_SUCCESS && status_word[10]) window_hits++;
      end
    end
  endfunction

  function automatic void mix_check_available();
    /*verilator no_inline_task*/
    while (completion_cursor < u_monitor.completions.size()) begin
      longint unsigned address = u_monitor.completions[completion_cursor].address;
      int unsigned ring = u_monitor.completions[completion_cursor].ring;
      logic [1:0] resp = u_monitor.completions[completion_cursor].resp;
      completion_cursor++;
      if (resp != OKAY) begin
        note($sformatf("status write to %h answered %0d", address, resp));
        continue;
      end
      ring_good[ring]++;
      mix_prepare(address);
      check_job(address);
      if (jobs.exists(address) && jobs[address].checked) begin
        int unsigned status_word = rh_desc_status_word(address);
        int code = int'(status_word[7:0]);
        if (mix_codes.exists(code)) mix_codes[code]++;
        else mix_codes[code] = 1;
        if (code == CODE_SUCCESS) begin
          if (mix_successes.exists(jobs[address].opcode)) mix_successes[jobs[address].opcode]++;
          else mix_successes[jobs[address].opcode] = 1;
        end
      end
      verify_op_jobs();
      sort_check_done();
    end
  endfunction

  task automatic mix_checker();
    /*verilator no_inline_task*/
    while (!mix_stop) begin
      mix_check_available();
      @(posedge clk);
    end
  endtask

  // Output checks of the SORT and PARTITION helpers must not see a posting software took back.
  function automatic void forget_revoked();
    /*verilator no_inline_task*/
    longint unsigned keep[$];
    foreach (sort_pending[i]) begin
      if (!(jobs.exists(sort_pending[i]) && jobs[sort_pending[i]].revoked)) begin
        keep.push_back(sort_pending[i]);
      end
    end
    sort_pending = keep;
    foreach (op_jobs[j]) begin
      if (jobs.exists(op_jobs[j].descriptor) && jobs[op_jobs[j].descriptor].revoked) begin
        op_jobs[j].checked = 1'b1;
      end
    end
  endfunction

  function automatic void close_revoked(int unsigned ring);
    /*verilator no_inline_task*/
    foreach (jobs[descriptor]) begin
      if (jobs[descriptor].revoked && jobs[descriptor].ring == ring) begin
        u_monitor.close_regions(descriptor);
      end
    end
  endfunction

  // pending_jobs walks every posting, so the waits below look every 64 cycles.
  task automatic wait_all_checked(longint unsigned limit);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (pending_jobs() != 0) begin
      wait_cycles(64);
      if (cycle - start > limit) begin
        error($sformatf("%0d jobs still pending after %0d cycles", pending_jobs(), limit));
        dump_rings();
        finish_test();
      end
    end
  endtask

  // Checks completions in the calling process, for the tests without a checker process.
  task automatic complete_all(longint unsigned limit);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (pending_jobs() != 0) begin
      for (int i = 0; i < 64; i++) begin
        mix_check_available();
        @(posedge clk);
      end
      mix_check_available();
      if (cycle - start > limit) begin
        error($sformatf("%0d jobs still pending after %0d cycles", pending_jobs(), limit));
        dump_rings();
        finish_test();
      end
    end
  endtask

  // ==========================================================================
  // RESET PROBES
  // ==========================================================================
  // Reads one busy bit back to back until it reads clear, then reads each after address. Each
  // read is presented in the cycle after the previous read's data.
  task automatic poll_until_clear(logic [15:0] address, int busy_bit, logic [15:0] after[$]);
    /*verilator no_inline_task*/
    logic [31:0] data;
    int unsigned waited;
    int index = 0;
    poll_accept.delete();
    poll_busy.delete();
    after_value.delete();
    poll_clear = -1;
    while (poll_clear < 0 || index < after.size()) begin
      logic [15:0] target;
      longint unsigned accepted;
      target = poll_clear < 0 ? address : after[index];
      s_axil_arvalid <= 1'b1;
      s_axil_araddr  <= target;
      axil_reads_issued++;
      waited = 0;
      do begin
        @(posedge clk);
        if (++waited == axil_timeout) begin
          error($sformatf("read of %h not accepted", target));
          return;
        end
      end while (!s_axil_arready);
      accepted = cycle;
      s_axil_arvalid <= 1'b0;
      do @(posedge clk); while (!s_axil_rvalid);
      data = s_axil_rdata;
      if (s_axil_rresp != OKAY) error($sformatf("read of %h answered %0d", target, s_axil_rresp));
      if (poll_clear < 0) begin
        poll_accept.push_back(accepted);
        poll_busy.push_back(data[busy_bit]);
        if (!data[busy_bit]) poll_clear = poll_accept.size() - 1;
        if (poll_accept.size() > 100_000) begin
          error($sformatf("bit %0d of %h never cleared", busy_bit, address));
          return;
        end
      end else begin
        after_value.push_back(data);
        index++;
      end
    end
  endtask

  function automatic byte unsigned slot_byte(logic [31:0] word, int slot);
    /*verilator no_inline_task*/
    return word[8*SLOT_LANE[slot]+:8];
  endfunction

  // Writes one byte lane at a time, back to back, until stop_after writes were accepted after
  // the first poll that read clear.
  task automatic stamp_writes(int unsigned ring, int unsigned stop_after);
    /*verilator no_inline_task*/
    int unsigned after = 0;
    int unsigned responses = 0;
    int unsigned issued = 0;
    stamp_accept.delete();
    stamp_value.delete();
    stamp_slot.delete();
    stamp_errors = 0;
    while (after < stop_after && issued < 50_000) begin
      int slot = int'(issued % MIX_SLOTS);
      byte unsigned stamp = 8'h40 + 8'(issued % 8'h7F);
      bit aw_done = 1'b0;
      bit w_done = 1'b0;
      if (stamp == stamp_before[slot]) stamp++;
      s_axil_awvalid <= 1'b1;
      s_axil_awaddr  <= ring_reg(ring, SLOT_OFFSET[slot]);
      s_axil_wvalid  <= 1'b1;
      s_axil_wdata   <= 32'(stamp) << (8 * SLOT_LANE[slot]);
      s_axil_wstrb   <= 4'(1 << SLOT_LANE[slot]);
      axil_writes_issued++;
      while (!(aw_done && w_done)) begin
        @(posedge clk);
        if (s_axil_bvalid) begin
          responses++;
          if (s_axil_bresp != OKAY) stamp_errors++;
        end
        if (s_axil_awvalid && s_axil_awready) begin
          aw_done = 1'b1;
          s_axil_awvalid <= 1'b0;
        end
        if (s_axil_wvalid && s_axil_wready) begin
          w_done = 1'b1;
          s_axil_wvalid <= 1'b0;
        end
      end
      stamp_accept.push_back(cycle);
      stamp_value.push_back(stamp);
      stamp_slot.push_back(slot);
      u_monitor.note_register_write(ring);
      issued++;
      if (poll_clear >= 0 && cycle > poll_accept[poll_clear]) after++;
    end
    while (responses < issued) begin
      @(posedge clk);
      if (s_axil_bvalid) begin
        responses++;
        if (s_axil_bresp != OKAY) stamp_errors++;
      end
    end
  endtask

  task automatic read_slots(int unsigned ring);
    /*verilator no_inline_task*/
    logic [31:0] word;
    foreach (stamp_before[s]) begin
      axil_read(ring_reg(ring, SLOT_OFFSET[s]), word);
      stamp_before[s] = slot_byte(word, s);
    end
  endtask

  // Polls the busy bit while stamping the ring's registers, then reads the after addresses.
  // The port is held for the whole probe.
  task automatic reset_probe(logic [15:0] address, int busy_bit, logic [15:0] after[$],
                             int stamp_ring);
    /*verilator no_inline_task*/
    axil_lock.get(1);
    if (stamp_ring < 0) begin
      poll_until_clear(address, busy_bit, after);
    end else begin
      fork
        poll_until_clear(address, busy_bit, after);
        stamp_writes(stamp_ring, 4);
      join
    end
    axil_lock.put(1);
  endtask

  // Which stamped writes took effect, from the last write to each slot. Writes that were ignored
  // leave the byte as it was before the probe.
  task automatic stamp_effects(int unsigned ring, output bit effective[$], output int first);
    /*verilator no_inline_task*/
    byte unsigned final_byte[MIX_SLOTS];
    int count = stamp_accept.size() < MIX_SLOTS ? stamp_accept.size() : MIX_SLOTS;
    first = stamp_accept.size() - count;
    foreach (final_byte[s]) begin
      logic [31:0] word;
      axil_read(ring_reg(ring, SLOT_OFFSET[s]), word);
      final_byte[s] = slot_byte(word, s);
    end
    effective.delete();
    for (int i = first; i < stamp_accept.size(); i++) begin
      int slot = stamp_slot[i];
      effective.push_back(final_byte[slot] == stamp_value[i]);
      if (final_byte[slot] != stamp_value[i] && final_byte[slot] != stamp_before[slot]) begin
        error($sformatf("ring %0d register %h byte %0d reads %h, written %h, before %h", ring,
                        SLOT_OFFSET[slot], SLOT_LANE[slot], final_byte[slot], stamp_value[i],
                        stamp_before[slot]));
      end
    end
  endtask

  // Ring reset: a write is ignored exactly while RESET_BUSY is set. The polls and the writes
  // are compared with two cycles of slack for the register read's sampling point.
  task automatic check_ring_probe(int unsigned ring, bit expect_busy);
    /*verilator no_inline_task*/
    bit effective[$];
    int first;
    int first_effective = -1;
    longint unsigned clear_at;
    longint unsigned last_busy_at = 0;
    if (poll_clear < 0) return;
    if (poll_clear == 0 && expect_busy) begin
      error($sformatf("ring %0d RESET_BUSY read clear at once with its reads in flight", ring));
    end
    clear_at = poll_accept[poll_clear];
    if (poll_clear > 0) last_busy_at = poll_accept[poll_clear-1];
    stamp_effects(ring, effective, first);
    foreach (effective[k]) begin
      longint unsigned accepted = stamp_accept[first+k];
      if (k > 0 && effective[k-1] && !effective[k]) begin
        error($sformatf("ring %0d write %0d ignored after an earlier write took effect", ring,
                        first + k));
      end
      if (!effective[k] && accepted > clear_at + 2) begin
        error($sformatf("ring %0d write accepted %0d cycles after RESET_BUSY read clear was ignored",
                        ring, accepted - clear_at));
      end
      if (effective[k] && accepted + 2 < last_busy_at) begin
        error($sformatf("ring %0d write took effect %0d cycles before RESET_BUSY last read set",
                        ring, last_busy_at - accepted));
      end
      if (effective[k] && first_effective < 0) first_effective = k;
    end
    if (first_effective > 0) begin
      longint signed gap = longint'(stamp_accept[first+first_effective]) - longint'(clear_at);
      longint unsigned previous = stamp_accept[first+first_effective-1];
      $display("MEASURE ring_reset_first_write %0d cycles from the clear poll, %0d after the last ignored write",
               gap, stamp_accept[first+first_effective] - previous);
    end else if (first_effective == 0) begin
      note("every observed write took effect, so the RESET_BUSY edge fell before the window");
    end else begin
      error($sformatf("ring %0d: no stamped write took effect after RESET_BUSY cleared", ring));
    end
    note($sformatf("ring %0d reset probe: %0d polls busy, %0d stamped writes, %0d answered SLVERR",
                   ring, poll_clear, stamp_accept.size(), stamp_errors));
  endtask

  // Soft reset: register writes are accepted throughout.
  task automatic check_soft_probe(int unsigned ring);
    /*verilator no_inline_task*/
    bit effective[$];
    int first;
    stamp_effects(ring, effective, first);
    foreach (effective[k]) begin
      if (!effective[k]) begin
        error($sformatf("ring %0d write accepted at cycle %0d during or after the soft reset was lost",
                        ring, stamp_accept[first+k]));
      end
    end
    if (stamp_errors != 0) error($sformatf("%0d register writes answered SLVERR", stamp_errors));
  endtask

  // Ring reset in mid-traffic, with software taking the ring back at once.
  task automatic ring_reset_event(int unsigned ring, bit expect_busy);
    /*verilator no_inline_task*/
    logic [15:0] after[$];
    int unsigned statuses;
    after.push_back(ring_reg(ring, RING_CONTROL));
    after.push_back(ring_reg(ring, RING_IRQ_STATUS));
    read_slots(ring);
    statuses = u_monitor.status_count[ring];
    axil_write(ring_reg(ring, RING_CONTROL), 32'h5);
    mix_check_available();
    revoke(8'(1 << ring), 1'b1);
    forget_revoked();
    rh_model_ring_reset(ring);
    u_monitor.msi_causes[ring] = 0;
    reset_probe(ring_reg(ring, RING_STATUS), RING_RESET_BUSY, after, int'(ring));
    if (after_value.size() == 2) begin
      if (after_value[0][RING_ENABLE]) error($sformatf("ring %0d ENABLE set after its reset", ring));
      // A status write issued before the reset may still set a flag when it completes.
      if (after_value[1][1:0] != 0 && u_monitor.status_count[ring] == statuses) begin
        error($sformatf("ring %0d IRQ_STATUS %h after its reset", ring, after_value[1]));
      end else if (after_value[1][1:0] != 0) begin
        note($sformatf("ring %0d IRQ_STATUS %h after a status write completed in its reset",
                       ring, after_value[1]));
      end
    end
    check_ring_probe(ring, expect_busy);
    close_revoked(ring);
    axil_write(ring_reg(ring, RING_WATCHDOG), 32'h0);
    axil_write(ring_reg(ring, RING_COALESCE), 32'h0);
    axil_write(ring_reg(ring, RING_MSI_DATA), 32'h0);
    axil_write(ring_reg(ring, RING_MSI_ADDR_HI), 32'h0);
  endtask

  // Soft reset in mid-traffic. The first reads after SOFT_RESET_BUSY falls must see the ring
  // state at its reset value.
  task automatic soft_reset_event(int stamp_ring);
    /*verilator no_inline_task*/
    int unsigned watched_ring = 0;
    logic [15:0] after[$];
    for (int r = 0; r < NUM_RINGS; r++) if (ring_good[r] > ring_good[watched_ring]) watched_ring = r;
    after.push_back(ring_reg(watched_ring, RING_JOBS_DONE));
    after.push_back(ring_reg(watched_ring, RING_HEAD));
    after.push_back(ring_reg(watched_ring, RING_ERROR_ADDR_LO));
    after.push_back(REG_STATUS);
    if (stamp_ring >= 0) read_slots(stamp_ring);
    axil_write(REG_CONTROL, 32'h101);
    mix_check_available();
    revoke('1, 1'b1, 1'b1);
    forget_revoked();
    u_monitor.clear_causes();
    reset_probe(REG_STATUS, STATUS_SOFT_RESET_BUSY, after, stamp_ring);
    if (poll_clear == 0) note("SOFT_RESET_BUSY read clear at the first poll");
    if (after_value.size() == 4) begin
      if (after_value[0] != 0) begin
        error($sformatf("ring %0d JOBS_DONE %0d in the first read after the soft reset",
                        watched_ring, after_value[0]));
      end
      if (after_value[1][15:0] != 0) begin
        error($sformatf("ring %0d HEAD %0d in the first read after the soft reset", watched_ring,
                        after_value[1][15:0]));
      end
      if (after_value[2] != 0) error($sformatf("ring %0d ERROR_ADDR_LO %h after the soft reset",
                                               watched_ring, after_value[2]));
      if (after_value[3][STATUS_TABLE_HELD]) error("TABLE_HELD set after the soft reset");
    end
    if (stamp_ring >= 0) check_soft_probe(stamp_ring);
    rh_model_soft_reset();
    foreach (ring_good[r]) ring_good[r] = 0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_index[r] = 0;
      if (ring_chain[r]) chain_tail[r] = ring_base[r];
    end
  endtask

  // ==========================================================================
  // RANDOM RUN: EVENTS
  // ==========================================================================
  task automatic abort_event();
    /*verilator no_inline_task*/
    int unsigned ring = next_random() % NUM_RINGS;
    longint unsigned descriptor;
    longint unsigned low[$];
    longint unsigned high[$];
    int watches[$];
    longint unsigned start = cycle;
    bit reading = 1'b0;

    // A long job of its own at the ring's tail, aborted once it reads its input
    descriptor = next_random() % 2 ? mix_sort(ring, 1'b0, 2000 + next_random() % 1000)
                                   : mix_partition(ring, 1'b0, 2500 + next_random() % 1500);
    doorbell(ring);
    job_read_ranges(jobs[descriptor].param, low, high);
    foreach (low[i]) watches.push_back(u_mem.add_watch(low[i], high[i]));
    while (!reading && !status_done(descriptor) && cycle - start < 400_000) begin
      @(posedge clk);
      foreach (watches[i]) if (u_mem.watch_first_read[watches[i]] != 0) reading = 1'b1;
    end
    if (!reading) begin
      note($sformatf("the job at %h never started reading, no abort", descriptor));
      return;
    end
    wait_cycles(50 + next_random() % 400);
    mix_abort_target[descriptor] = 1'b1;
    axil_write(ring_reg(ring, RING_CONTROL), 32'h3);
    note($sformatf("ring %0d aborted while the job at %h runs", ring, descriptor));
  endtask

  task automatic quiesce_event();
    /*verilator no_inline_task*/
    logic [31:0] status;
    int unsigned completions;
    int unsigned bursts;
    longint unsigned start = cycle;
    axil_write(REG_CONTROL, 32'h3);
    do begin
      axil_read(REG_STATUS, status);
      if (cycle - start > 600_000) begin
        error("QUIESCED never set");
        axil_write(REG_CONTROL, 32'h1);
        return;
      end
    end while (!status[STATUS_QUIESCED]);
    if (u_mem.outstanding_writes() != 0) begin
      error($sformatf("QUIESCED read set with %0d writes outstanding", u_mem.outstanding_writes()));
    end
    completions = u_monitor.completions.size();
    bursts = u_monitor.data_write_bursts;
    if (pending_jobs() == 0) note("quiesced with no job waiting");
    wait_cycles(1500);
    if (u_monitor.completions.size() != completions || u_monitor.data_write_bursts != bursts) begin
      error("a job ran while the engine was quiesced");
    end
    axil_expect(REG_STATUS, 32'h1 << STATUS_QUIESCED, 32'h1 << STATUS_QUIESCED);
    axil_write(REG_CONTROL, 32'h1);
  endtask

  // A flip armed on the hash table buckets lands on the one insert of a second BUILD.
  task automatic bucket_event(int unsigned ring, bit double_bit);
    /*verilator no_inline_task*/
    side_t first = side_default(domain_keys(300, 300, 64'h77));
    side_t second = side_default(sequential_keys(1, 64'h0BAD_F00D, 1));
    side_t probe = side_default(rh_keys_new());
    longint unsigned hash_seed = next_random64();
    longint unsigned descriptor;
    logic [31:0] ras;
    rh_keys_append(probe.key0, second.key0);
    rh_keys_append(probe.key0, first.key0);
    axil_expect(REG_STATUS, 0, 32'h1 << STATUS_TABLE_HELD);
    descriptor = post_build(ring, first, hash_seed, 1'b1, 1'b0, CODE_SUCCESS);
    doorbell(ring);
    wait_checked(descriptor, 1_000_000);
    axil_write(REG_RAS_CLEAR, 32'h1);
    axil_write(REG_RAS_IRQ_STATUS, 32'h3);
    axil_write(REG_RAS_IRQ_MASK, 32'h3);
    axil_write(REG_INJECT, {24'd0, 4'(MEM_BUCKETS), 2'b00, double_bit, !double_bit});
    descriptor = post_build(ring, second, hash_seed, 1'b0, 1'b0, CODE_SUCCESS);
    jobs[descriptor].expect_corrected = -1;
    table_add(first, 1'b1);
    table_add(second, 1'b0);
    descriptor = post_probe(ring, probe, hash_seed, JOIN_INNER, 1'b1, 1'b0,
                            double_bit ? CODE_ECC_ERROR : CODE_SUCCESS);
    if (double_bit) jobs[descriptor].forced_code = CODE_ECC_ERROR;
    else jobs[descriptor].expect_corrected = 1;
    doorbell(ring);
    wait_checked(descriptor, 1_000_000);
    axil_read(REG_RAS_STATUS, ras);
    if (!ras[0] || ras[3:2] != (double_bit ? 2 : 1) || ras[11:8] != MEM_BUCKETS) begin
      error($sformatf("RAS_STATUS %h after a %s bucket error", ras, double_bit ? "double" : "single"));
    end
    axil_read(double_bit ? REG_RAS_UNCORRECTED : REG_RAS_CORRECTED, ras);
    if (ras == 0) error("the RAS counter missed the injected bucket error");
    if (!irq_ras) error("irq_ras low with an enabled RAS flag");
    axil_write(REG_RAS_CLEAR, 32'h1);
    axil_write(REG_RAS_IRQ_STATUS, 32'h3);
  endtask

  // A flip armed on a datapath memory lands in whichever job of its users writes it next.
  task automatic open_window(int memory, bit double_bit);
    /*verilator no_inline_task*/
    axil_write(REG_RAS_CLEAR, 32'h1);
    axil_write(REG_RAS_IRQ_STATUS, 32'h3);
    window_memory = memory;
    window_double = double_bit;
    window_hits = 0;
    window_open = 1'b1;
    axil_write(REG_INJECT, {24'd0, 4'(memory), 2'b00, double_bit, !double_bit});
  endtask

  task automatic close_window();
    /*verilator no_inline_task*/
    logic [31:0] ras;
    axil_read(REG_INJECT, ras);
    window_open = 1'b0;
    if (ras[1:0] != 0) begin
      error($sformatf("INJECT %h: the flip on memory %0d was never used", ras, window_memory));
      axil_write(REG_INJECT, 32'h0);
      return;
    end
    if (window_hits != 1 && window_double) begin
      error($sformatf("%0d jobs failed with ECC_ERROR after one double flip in memory %0d",
                      window_hits, window_memory));
    end
    if (window_hits == 0 && !window_double) begin
      error($sformatf("no job reported CORRECTED after a single flip in memory %0d", window_memory));
    end
    axil_read(REG_RAS_STATUS, ras);
    if (!ras[0] || ras[3:2] != (window_double ? 2 : 1) || ras[11:8] != window_memory) begin
      error($sformatf("RAS_STATUS %h after a %s flip in memory %0d", ras,
                      window_double ? "double" : "single", window_memory));
    end
    axil_read(window_double ? REG_RAS_UNCORRECTED : REG_RAS_CORRECTED, ras);
    if (ras == 0) error($sformatf("the RAS counter missed the flip in memory %0d", window_memory));
    axil_write(REG_RAS_CLEAR, 32'h1);
    axil_write(REG_RAS_IRQ_STATUS, 32'h3);
  endtask

  // ==========================================================================
  // RANDOM RUN
  // ==========================================================================
  int unsigned mix_fault_percent = 12;

  task automatic mix_setup_rings();
    /*verilator no_inline_task*/
    for (int r = 0; r < NUM_RINGS; r++) begin
      setup_ring(r, 16, r % 3 == 2, 1 + next_random() % 4);
      if (r % 2 == 0) setup_msi(r);
    end
  endtask

  // Posts one unit on about half of the rings, except joins while the table is in use.
  // The engine runs one job at a time, so the run's length follows the number of jobs, and
  // the kinds that a ring has not run by the end are posted to it then.
  task automatic post_traffic(bit joins, int skip_ring = -1);
    /*verilator no_inline_task*/
    int unsigned order[NUM_RINGS];
    foreach (order[r]) order[r] = r;
    for (int i = NUM_RINGS - 1; i > 0; i--) begin
      int j = int'(next_random() % (i + 1));
      int unsigned held = order[i];
      order[i] = order[j];
      order[j] = held;
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      int kind;
      if (r == skip_ring || next_random() % 2 == 0) continue;
      kind = int'(next_random() % MIX_KINDS);
      if (kind == MIX_JOIN && !joins) kind = MIX_SORT;
      mix_post(r, kind, next_random() % 100 < mix_fault_percent);
    end
    foreach (order[i]) begin
      doorbell(order[i]);
      wait_cycles(next_random() % 200);
    end
  endtask

  task automatic wait_traffic(int unsigned bursts);
    /*verilator no_inline_task*/
    int unsigned initial_bursts = u_monitor.data_write_bursts;
    longint unsigned start = cycle;
    while (u_monitor.data_write_bursts < initial_bursts + bursts && cycle - start < 200_000) begin
      @(posedge clk);
      if (cycle % 64 == 0 && pending_jobs() == 0) break;
    end
  endtask

  task automatic mix_phase(int event_kind);
    /*verilator no_inline_task*/
    int unsigned table_ring = next_random() % NUM_RINGS;
    bit table_event = event_kind == EVENT_BUCKET_DOUBLE || event_kind == EVENT_BUCKET_SINGLE;
    int unsigned fault_percent = mix_fault_percent;
    note($sformatf("phase with event %0d", event_kind));

    // A job that meets a bus error and an injected flip may report either, so the
    // injection phases run without bus errors.
    if (event_kind >= EVENT_BUCKET_DOUBLE) mix_fault_percent = 0;
    case (event_kind)
      EVENT_RUN_SINGLE: open_window(MEM_RUN_BUFFER, 1'b0);
      EVENT_PARTITION_DOUBLE: open_window(MEM_PARTITION, 1'b1);
      default: ;
    endcase
    post_traffic(!table_event, table_event ? int'(table_ring) : -1);

    // Make sure the memory under injection has users
    if (event_kind == EVENT_RUN_SINGLE) begin
      void'(mix_sort(next_random() % NUM_RINGS, 1'b0, 300 + next_random() % 500));
      void'(mix_sort(next_random() % NUM_RINGS, 1'b0, 300 + next_random() % 500));
    end
    if (event_kind == EVENT_PARTITION_DOUBLE) begin
      void'(mix_partition(next_random() % NUM_RINGS, 1'b0, 400 + next_random() % 600));
      void'(mix_partition(next_random() % NUM_RINGS, 1'b0, 400 + next_random() % 600));
    end
    for (int r = 0; r < NUM_RINGS; r++) doorbell(r);
    mix_fault_percent = fault_percent;

    wait_traffic(2 + next_random() % 30);
    case (event_kind)
      EVENT_ABORT: begin
        abort_event();
        abort_event();
      end
      EVENT_RING_RESET: begin
        int unsigned ring = 2 * (next_random() % 4) + 1;
        ring_reset_event(ring, 1'b0);
        setup_ring(ring, 16, ring % 3 == 2, 1 + next_random() % 4);
        for (int u = 0; u < 2; u++) mix_post(ring, int'(next_random() % MIX_KINDS), 1'b0);
        doorbell(ring);
      end
      EVENT_SOFT_RESET: begin
        soft_reset_event(-1);
        post_traffic(1'b1);
      end
      EVENT_QUIESCE: quiesce_event();
      EVENT_BUCKET_DOUBLE: bucket_event(table_ring, 1'b1);
      EVENT_BUCKET_SINGLE: bucket_event(table_ring, 1'b0);
      default: ;
    endcase
    wait_all_checked(400_000);
    if (window_open) close_window();
    if (mix_events_done.exists(event_kind)) mix_events_done[event_kind]++;
    else mix_events_done[event_kind] = 1;
    check_jobs_done();
    axil_expect(REG_STATUS, 0, 32'h1 << STATUS_TABLE_HELD);
  endtask

  task automatic test_mix_random();
    /*verilator no_inline_task*/
    int events[$] = '{EVENT_NONE, EVENT_ABORT, EVENT_BUCKET_DOUBLE, EVENT_RING_RESET,
                      EVENT_RUN_SINGLE, EVENT_QUIESCE, EVENT_PARTITION_DOUBLE, EVENT_SOFT_RESET,
                      EVENT_BUCKET_SINGLE, EVENT_RING_RESET, EVENT_ABORT, EVENT_NONE};
    int phases = events.size();
    void'($value$plusargs("phases=%d", phases));
    void'($value$plusargs("fault_percent=%d", mix_fault_percent));
    if ($test$plusargs("interleave")) u_mem.read_interleave = 1'b1;
    for (int i = events.size() - 1; i > 0; i--) begin
      int j = int'(next_random() % (i + 1));
      int held = events[i];
      events[i] = events[j];
      events[j] = held;
    end
    engine_enable();
    mix_setup_rings();
    fork
      mix_checker();
    join_none
    for (int i = 0; i < phases && i < events.size(); i++) mix_phase(events[i]);

    // Every kind on every ring: the kinds the random phases left out of a ring are posted now
    if (phases >= events.size()) begin
      int unsigned added = 0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int kind = 0; kind < MIX_KINDS; kind++) begin
          if (mix_kinds[kind] && mix_posted[r][kind] == 0) begin
            mix_post(r, kind, 1'b0);
            added++;
          end
        end
      end
      $display("MEASURE mix_kinds_added %0d", added);
      for (int r = 0; r < NUM_RINGS; r++) doorbell(r);
      wait_all_checked(400_000);
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int kind = 0; kind < MIX_KINDS; kind++) begin
          if (mix_kinds[kind] && mix_posted[r][kind] == 0) begin
            error($sformatf("ring %0d ran no job of kind %0d", r, kind));
          end
        end
      end
    end
    mix_stop = 1'b1;
    wait_cycles(2);
    mix_check_available();

    // Every opcode and outcome the run was built to reach
    $display("MEASURE mix_jobs_checked %0d", jobs_checked);
    foreach (mix_codes[code]) $display("MEASURE mix_code_%02h %0d", code, mix_codes[code]);
    foreach (mix_events_done[kind]) $display("MEASURE mix_event_%0d %0d", kind, mix_events_done[kind]);
    if (phases >= events.size()) begin
      int opcodes[6] = '{OP_FILTER, OP_PARTITION, OP_SORT, OP_BUILD, OP_PROBE, OP_SMJ};
      foreach (opcodes[i]) begin
        if (!mix_successes.exists(opcodes[i])) begin
          error($sformatf("no opcode %0d job succeeded", opcodes[i]));
        end
      end
      if (!mix_codes.exists(CODE_BUS_ERROR)) error("no job failed with BUS_ERROR");
      if (!mix_codes.exists(CODE_ECC_ERROR)) error("no job failed with ECC_ERROR");
      if (mix_aborts_hit == 0) error("no abort hit a running job");
    end
    if (sort_outputs_checked == 0 && mix_successes.exists(OP_SORT)) error("no SORT output checked");
    if (op_jobs_verified == 0) error("no PARTITION or FILTER output checked");
  endtask

  // ==========================================================================
  // RESETS ALONE
  // ==========================================================================
  // Traffic on every ring but the idle one, and the in-flight counts to reset under.
  task automatic reset_traffic(int idle_ring);
    /*verilator no_inline_task*/
    engine_enable();
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (r == idle_ring) begin
        setup_ring(r, 16, 1'b0, 1, 1'b0);
        continue;
      end
      setup_ring(r, 16, r % 3 == 2, 1 + r % 3);
      if (r % 2 == 0) setup_msi(r);
    end
    mix_post(0, MIX_JOIN, 1'b0);
    for (int r = 1; r < NUM_RINGS; r++) begin
      if (r != idle_ring) mix_post(r, (r - 1) % MIX_KINDS, 1'b0);
      if (r != idle_ring) mix_post(r, int'(next_random() % MIX_KINDS), 1'b0);
    end
    for (int r = 0; r < NUM_RINGS; r++) if (r != idle_ring) doorbell(r);
  endtask

  task automatic wait_in_flight();
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    wait_traffic(3);
    while (!(u_mem.reads_outstanding >= 4 && u_mem.outstanding_writes() != 0) &&
           cycle - start < 200_000) begin
      @(posedge clk);
    end
    note($sformatf("reset with %0d reads and %0d writes outstanding", u_mem.reads_outstanding,
                   u_mem.outstanding_writes()));
  endtask

  // rst_n released with a read and a write presented in the first cycle after. Neither may be
  // accepted in that cycle, and both must complete from the next.
  task automatic rst_n_probe();
    /*verilator no_inline_task*/
    longint unsigned released;
    longint unsigned read_at = 0;
    longint unsigned write_at = 0;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit ar_done = 1'b0;
    bit r_done = 1'b0;
    bit b_done = 1'b0;
    logic [31:0] data;
    axil_lock.get(1);
    rst_n <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    repeat (10) @(posedge clk);
    u_mem.flush();
    u_monitor.reset_state();
    rst_n <= 1'b1;

    // First edge that samples rst_n high; the first cycle after release follows it
    @(posedge clk);
    released = cycle;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= REG_ID;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= ring_reg(3, RING_MSI_DATA);
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= 32'h600D_F00D;
    s_axil_wstrb   <= 4'hF;
    axil_reads_issued++;
    axil_writes_issued++;
    @(negedge clk);
    if (s_axil_awready || s_axil_wready || s_axil_arready) begin
      error("AXI4-Lite ready high in the first cycle after rst_n release");
    end
    if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid) error("manager port active after rst_n");
    @(posedge clk);
    if ((s_axil_arvalid && s_axil_arready) || (s_axil_awvalid && s_axil_awready) ||
        (s_axil_wvalid && s_axil_wready)) begin
      error("an AXI4-Lite transfer was accepted in the first cycle after rst_n release");
    end

    // The same read and write go on from the next cycle
    while (!(r_done && b_done)) begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_done = 1'b1;
        read_at = cycle;
        s_axil_arvalid <= 1'b0;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (aw_done && w_done && write_at == 0) write_at = cycle;
      @(posedge clk);
      if (s_axil_rvalid) begin
        r_done = 1'b1;
        data = s_axil_rdata;
        if (data != ID_VALUE) error($sformatf("ID read %h right after rst_n", data));
      end
      if (s_axil_bvalid) begin
        b_done = 1'b1;
        if (s_axil_bresp != OKAY) error("the write right after rst_n answered SLVERR");
      end
      if (cycle - released > axil_timeout) begin
        error("the accesses presented after rst_n never completed");
        break;
      end
    end
    $display("MEASURE rst_n_read_accepted %0d cycles after the first edge with rst_n high",
             read_at - released);
    $display("MEASURE rst_n_write_accepted %0d cycles after the first edge with rst_n high",
             write_at - released);
    axil_lock.put(1);
    foreach (ring_posted[r]) begin
      ring_posted[r] = 0;
      ring_good[r] = 0;
    end
    axil_expect(ring_reg(3, RING_MSI_DATA), 32'h600D_F00D);
  endtask

  task automatic test_mix_reset_rst_n();
    /*verilator no_inline_task*/
    reset_traffic(-1);
    wait_in_flight();
    mix_check_available();
    revoke('1, 1'b1);
    forget_revoked();
    rst_n_probe();
    completion_cursor = u_monitor.completions.size();
    rh_model_reset();

    // Registers are at their reset values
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

    // Software sets every ring up again and runs a full mix
    reset_traffic(-1);
    complete_all(600_000);
    wait_cycles(1000);
    check_jobs_done();
  endtask

  task automatic test_mix_reset_soft();
    /*verilator no_inline_task*/
    reset_traffic(7);
    wait_in_flight();
    soft_reset_event(7);

    // Every ring starts again from BASE once software reposts
    for (int r = 0; r < NUM_RINGS - 1; r++) mix_post(r, (r + 2) % MIX_KINDS, 1'b0);
    for (int r = 0; r < NUM_RINGS - 1; r++) doorbell(r);
    complete_all(600_000);
    if (u_monitor.status_count[7] != 0) error("the idle ring wrote a status");
    check_jobs_done();
  endtask

  // Ring 1 resets while it runs a long PARTITION or FILTER; the other rings keep their traffic,
  // including a BUILD with NEW waiting on ring 0 if ring 1 holds the table.
  task automatic test_mix_reset_ring(int victim);
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    longint unsigned low[$];
    longint unsigned high[$];
    longint unsigned start;
    bit reading = 1'b0;
    int watches[$];
    reset_traffic(-1);
    if (victim == OP_FILTER) begin
      op_job_t job = long_job(OP_FILTER);
      descriptor = post_op(1, job, '{0, 0, 0}, -1);
    end else begin
      descriptor = mix_partition(1, 1'b0, 6000);
    end
    doorbell(1);
    job_read_ranges(jobs[descriptor].param, low, high);
    foreach (low[i]) watches.push_back(u_mem.add_watch(low[i], high[i]));
    start = cycle;
    while (!reading && cycle - start < 1_000_000) begin
      @(posedge clk);
      foreach (watches[i]) if (u_mem.watch_first_read[watches[i]] != 0) reading = 1'b1;
    end
    if (!reading) error($sformatf("the long opcode %0d job on ring 1 never started", victim));
    wait_cycles(300);
    if (status_done(descriptor)) error("the long job on ring 1 ended before the ring reset");
    mix_post(0, MIX_JOIN, 1'b0);
    doorbell(0);
    ring_reset_event(1, 1'b1);

    // Software reclaims the ring, reposts from BASE and enables it again
    setup_ring(1, 16, 1'b0, 1, 1'b0);
    mix_post(1, MIX_SORT, 1'b0);
    mix_post(1, MIX_JOIN, 1'b0);
    axil_write(ring_reg(1, RING_CONTROL), 32'h1);
    doorbell(1);
    complete_all(600_000);
    check_jobs_done();
  endtask

  // ==========================================================================
  // BUS ERROR ON ONE RING
  // ==========================================================================
  // The faulted job on ring 0 must report within the specification's 2,000 cycles of its last
  // outstanding response, read or write, and every job of the seven other rings must complete
  // with its rows.
  task automatic fault_round(int kind);
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    longint unsigned line = 0;
    longint unsigned report;
    int watches[$];
    logic [31:0] flags;

    case (kind)
      0: begin
        int key = domain_keys(8000, 6000, 0);
        descriptor = post_build(0, side_default(key), 64'h0F17, 1'b1, 1'b0, CODE_BUS_ERROR);
        void'(post_probe(0, side_default(probe_keys_from(key, 300, 64)), 64'h0F17, JOIN_INNER,
                         1'b1, 1'b0, CODE_TABLE_ERROR));
      end
      1: descriptor = mix_sort(0, 1'b0, 6000);
      default: descriptor = mix_partition(0, 1'b0, 6000);
    endcase
    jobs[descriptor].expect_code = CODE_BUS_ERROR;
    if (kind < 2) begin
      longint unsigned column = rh_param_word(jobs[descriptor].param, 4);
      longint unsigned lines = rh_param_word(jobs[descriptor].param, 5) / 64;
      line = column + 64 * (lines / 2);
      rh_mem_set_response(line, 0, kind == 0 ? SLVERR : DECERR);
    end else begin
      line = op_jobs[$].address[0] + 64 * (op_jobs[$].capacity[0] / 128);
      rh_mem_set_response(line, 1, SLVERR);
    end
    void'(mix_filter(0, 1'b0));
    watch_job(descriptor, watches);

    // Seven other rings: SORT, PARTITION, joins, SMJ and FILTER. Without SORT and SMJ in the
    // kinds, PARTITION, joins and FILTER take their places.
    if (mix_kinds[MIX_SORT]) void'(mix_sort(1, 1'b0, 2500));
    else void'(mix_partition(1, 1'b0, 2500));
    void'(mix_partition(2, 1'b0, 3000));
    mix_join(3, 1'b0, 800);
    if (mix_kinds[MIX_SMJ]) void'(mix_smj(4, 1'b0));
    else mix_join(4, 1'b0, 600);
    void'(mix_filter(5, 1'b0));
    if (mix_kinds[MIX_SORT]) void'(mix_sort(6, 1'b0, 1200));
    else void'(mix_filter(6, 1'b0));
    void'(mix_partition(7, 1'b0, 1500));
    if (mix_kinds[MIX_SMJ]) void'(mix_smj(7, 1'b0));
    else void'(mix_filter(7, 1'b0));
    for (int r = 0; r < NUM_RINGS; r++) doorbell(r);
    complete_all(600_000);

    report = u_mem.last_write_cycle[descriptor] - watched_last_response(watches);
    $display("MEASURE fault_report_cycles_%0d %0d", kind, report);
    if (report > FAULT_REPORT_LIMIT) begin
      error($sformatf("the faulted job reported %0d cycles after its last response", report));
    end
    axil_read(ring_reg(0, RING_IRQ_STATUS), flags);
    if (!flags[IRQ_ERROR]) error("ring 0 ERROR flag clear after its bus error");
    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h3);
    for (int r = 1; r < NUM_RINGS; r++) begin
      axil_read(ring_reg(r, RING_IRQ_STATUS), flags);
      if (flags[IRQ_ERROR]) error($sformatf("ring %0d ERROR flag set by ring 0's bus error", r));
      axil_write(ring_reg(r, RING_IRQ_STATUS), 32'h3);
    end
  endtask

  task automatic test_mix_fault_isolation();
    /*verilator no_inline_task*/
    engine_enable();
    for (int r = 0; r < NUM_RINGS; r++) setup_ring(r, 16, r == 5, 1 + r % 4);
    for (int kind = 0; kind < 3; kind++) if (kind != 1 || mix_kinds[MIX_SORT]) fault_round(kind);
    if (sort_outputs_checked == 0 && mix_kinds[MIX_SORT]) error("no SORT output was checked");
    if (op_jobs_verified == 0) error("no PARTITION output was checked");
    check_jobs_done();
  endtask

  // ==========================================================================
  // MIXED TRAFFIC: DISPATCH
  // ==========================================================================
  task automatic run_mix_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 1;
    found = 1'b1;
    void'($value$plusargs("kinds=%h", mix_kinds));
    if (mix_kinds == 0) mix_kinds = '1;
    case (name)
      "mix_random":          fork test_mix_random(); join
      "mix_reset_rst_n":     fork test_mix_reset_rst_n(); join
      "mix_reset_soft":      fork test_mix_reset_soft(); join
      "mix_reset_ring":      fork test_mix_reset_ring(OP_PARTITION); join
      "mix_reset_ring_filter": fork test_mix_reset_ring(OP_FILTER); join
      "mix_fault_isolation": fork test_mix_fault_isolation(); join
      default:               found = 1'b0;
    endcase
  endtask

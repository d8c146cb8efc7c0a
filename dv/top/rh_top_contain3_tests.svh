  // ==========================================================================
  // CONTAINMENT 3: CONSTANTS AND STATE
  // ==========================================================================
  localparam int unsigned CORRECTED_READ_LATENCY = 80;
  localparam int unsigned CORRECTED_WRITE_LATENCY = 20;
  localparam int unsigned CORRECTED_IDLE = 200;       // cycles with nothing outstanding
  localparam int unsigned CORRECTED_FLIP_DELAY = 2;   // INJECT answer to the armed flip
  localparam longint unsigned CORRECTED_HOLD = 64'hffff_ffff_ffff_ffff;  // never answered
  localparam int unsigned CORRECTED_ROWS_LOW = 20;
  localparam int unsigned CORRECTED_ROWS_HIGH = 200;
  localparam longint unsigned CORRECTED_LIMIT = 100_000;
  localparam int CORRECTED_FILTER = 0;
  localparam int CORRECTED_SORT = 1;
  localparam int CORRECTED_BUILD = 2;

  localparam int unsigned FIRST_READ_SLOTS = 4;
  localparam int unsigned FIRST_READ_OTHER_ROWS = 20;

  localparam int unsigned STRESS_RINGS = 4;
  localparam int unsigned STRESS_SLOTS = 8;
  localparam int unsigned STRESS_PENDING = 3;         // jobs kept waiting on a ring
  localparam int unsigned STRESS_GAP_LOW = 50;        // cycles between two events
  localparam int unsigned STRESS_GAP_HIGH = 900;
  localparam int unsigned STRESS_RESET_PERCENT = 35;
  localparam longint unsigned STRESS_LIMIT = 200_000;

  bit contain3_tracking = 1'b0;

  // Lines of every read in flight by ID, and the first line returned after a mark
  longint unsigned contain3_lines[8][$];
  longint unsigned contain3_mark = 0;
  longint unsigned contain3_first_line = 0;
  longint unsigned contain3_first_line_cycle = 0;

  // Data ranges of the jobs under watch, keyed by parameter block
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    longint unsigned key;
    bit              write;
  } contain3_range_t;

  contain3_range_t contain3_ranges[$];
  bit              contain3_known[longint unsigned];
  int unsigned     contain3_sequence[longint unsigned];      // posting order
  int unsigned     contain3_postings = 0;
  longint unsigned contain3_first_read[longint unsigned];    // first data read address
  longint unsigned contain3_last_write[longint unsigned];    // last data write response
  longint unsigned contain3_writes[8][$];                    // write addresses awaiting B

  // ABORT and ring reset state
  longint unsigned contain3_aborts[NUM_RINGS][$];            // ABORT answers
  bit              contain3_open[longint unsigned];          // may report ABORTED
  int unsigned     contain3_carry[NUM_RINGS] = '{default: 0};
  longint unsigned contain3_reset_answer[NUM_RINGS] = '{default: 0};
  bit              contain3_stop = 1'b0;
  int unsigned     contain3_aborted = 0;
  int unsigned     contain3_aborted_running = 0;
  int unsigned     contain3_abort_events = 0;
  int unsigned     contain3_reset_events = 0;
  int unsigned     contain3_reset_revoked = 0;

  // ==========================================================================
  // CONTAINMENT 3: PORT TRACKER
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (contain3_lines[i]) contain3_lines[i].delete();
      foreach (contain3_writes[i]) contain3_writes[i].delete();
    end else if (contain3_tracking) begin
      if (m_axi_arvalid && m_axi_arready) begin
        automatic longint unsigned address = longint'(m_axi_araddr);
        for (int beat = 0; beat <= int'(m_axi_arlen); beat++) begin
          contain3_lines[m_axi_arid].push_back(address + 64 * beat);
        end
        foreach (contain3_ranges[i]) begin
          if (!contain3_ranges[i].write && address >= contain3_ranges[i].low &&
              address < contain3_ranges[i].high &&
              !contain3_first_read.exists(contain3_ranges[i].key)) begin
            contain3_first_read[contain3_ranges[i].key] = cycle;
          end
        end
      end

      if (m_axi_rvalid && m_axi_rready && contain3_lines[m_axi_rid].size() != 0) begin
        automatic longint unsigned line = contain3_lines[m_axi_rid].pop_front();
        if (contain3_mark != 0 && cycle > contain3_mark && contain3_first_line == 0) begin
          contain3_first_line = line;
          contain3_first_line_cycle = cycle;
        end
      end

      if (m_axi_awvalid && m_axi_awready) begin
        contain3_writes[m_axi_awid].push_back(longint'(m_axi_awaddr));
      end
      if (m_axi_bvalid && m_axi_bready && contain3_writes[m_axi_bid].size() != 0) begin
        automatic longint unsigned address = contain3_writes[m_axi_bid].pop_front();
        foreach (contain3_ranges[i]) begin
          if (contain3_ranges[i].write && address >= contain3_ranges[i].low &&
              address < contain3_ranges[i].high) begin
            contain3_last_write[contain3_ranges[i].key] = cycle;
          end
        end
      end
    end
  end

  // ==========================================================================
  // CONTAINMENT 3: HELPERS
  // ==========================================================================
  function automatic void contain3_add_range(longint unsigned key, longint unsigned low,
                                             longint unsigned bytes, bit write);
    /*verilator no_inline_task*/
    contain3_range_t range;
    if (bytes == 0) return;
    range.low = low;
    range.high = low + bytes;
    range.key = key;
    range.write = write;
    contain3_ranges.push_back(range);
  endfunction

  // Notes the data ranges of every posting not yet watched, in posting order. Parameter blocks
  // are allocated in posting order, so a BUILD comes before the PROBE posted with it.
  function automatic void contain3_note_postings();
    /*verilator no_inline_task*/
    longint unsigned fresh[$];
    foreach (jobs[descriptor]) begin
      if (jobs[descriptor].checked || jobs[descriptor].revoked) continue;
      if (!contain3_known.exists(jobs[descriptor].param)) fresh.push_back(descriptor);
    end
    fresh.sort() with (jobs[item].param);
    foreach (fresh[i]) begin
      job_t job = jobs[fresh[i]];
      longint unsigned low[$];
      longint unsigned high[$];
      contain3_known[job.param] = 1'b1;
      contain3_sequence[job.param] = contain3_postings++;
      job_read_ranges(job.param, low, high);
      foreach (low[k]) contain3_add_range(job.param, low[k], high[k] - low[k], 1'b0);
      contain3_add_range(job.param, job.output_address, rh_param_word(job.param, 21), 1'b1);
      for (int word = 22; word < 28; word += 2) begin
        contain3_add_range(job.param, rh_param_word(job.param, word),
                           rh_param_word(job.param, word + 1), 1'b1);
      end
      if (contain3_carry[job.ring] != 0) begin
        contain3_open[job.param] = 1'b1;
        contain3_carry[job.ring]--;
      end
    end
  endfunction

  // Jobs of a ring without their status response, in posting order
  function automatic void contain3_pending(int unsigned ring, output longint unsigned list[$]);
    /*verilator no_inline_task*/
    list.delete();
    foreach (jobs[descriptor]) begin
      if (jobs[descriptor].ring != ring || jobs[descriptor].checked || jobs[descriptor].revoked)
        continue;
      if (status_done(descriptor)) continue;
      list.push_back(descriptor);
    end
    list.sort() with (contain3_sequence[jobs[item].param]);
  endfunction

  // A job that had issued its first data read before an ABORT of its ring was answered and
  // whose last data write had its response after that answer was running then, and must
  // report ABORTED.
  function automatic void contain3_abort_rule(longint unsigned descriptor, int code);
    /*verilator no_inline_task*/
    longint unsigned key = jobs[descriptor].param;
    int unsigned ring = jobs[descriptor].ring;
    if (code == CODE_ABORTED) return;
    if (!contain3_first_read.exists(key) || !contain3_last_write.exists(key)) return;
    foreach (contain3_aborts[ring][i]) begin
      longint unsigned answer = contain3_aborts[ring][i];
      if (contain3_first_read[key] < answer && contain3_last_write[key] > answer) begin
        error($sformatf("ring %0d job at %h reports %h after an ABORT answered at cycle %0d, between its first data read at %0d and its last data write response at %0d",
                        ring, descriptor, code, answer, contain3_first_read[key],
                        contain3_last_write[key]));
      end
    end
  endfunction

  // Status word of one job: SUCCESS with exactly these FLAGS
  function automatic void contain3_expect_flags(longint unsigned descriptor, int flags);
    /*verilator no_inline_task*/
    logic [31:0] status = rh_desc_status_word(descriptor);
    if (status[7:0] != CODE_SUCCESS || status[15:8] != flags) begin
      error($sformatf("job at %h has status %h, SUCCESS with FLAGS %02h expected", descriptor,
                      status, flags));
    end
  endfunction

  // ==========================================================================
  // FLAGS BIT 2 AFTER A CORRECTED DESCRIPTOR OR PARAMETER BLOCK LINE
  // ==========================================================================
  // Sets when the model may answer the read burst at this address, which must be outstanding
  function automatic bit contain3_hold_read(longint unsigned address, longint unsigned ready);
    /*verilator no_inline_task*/
    foreach (u_mem.read_queue[id]) begin
      foreach (u_mem.read_queue[id][k]) begin
        if (u_mem.read_queue[id][k].address == address && u_mem.read_queue[id][k].beat == 0) begin
          u_mem.read_queue[id][k].ready_cycle = ready;
          return 1'b1;
        end
      end
    end
    error($sformatf("the read of %h is not outstanding in the memory model", address));
    return 1'b0;
  endfunction

  task automatic contain3_wait_idle();
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    int unsigned quiet = 0;
    while (quiet < CORRECTED_IDLE && cycle - start < CORRECTED_LIMIT) begin
      @(posedge clk);
      if (u_mem.reads_outstanding == 0 && u_mem.outstanding_writes() == 0) quiet++;
      else quiet = 0;
    end
    if (quiet < CORRECTED_IDLE) error("the engine never went idle");
  endtask

  function automatic longint unsigned contain3_corrected_job(int kind, int rows);
    /*verilator no_inline_task*/
    case (kind)
      CORRECTED_FILTER: begin
        op_job_t job = filter_job(rows, 64, 1'b0);
        job.predicate[0] = random_predicate(job, COLUMN_KEY0, PREDICATE_UNEQUAL);
        return post_op(0, job, '{0, 0, 0}, CODE_SUCCESS);
      end
      CORRECTED_SORT: begin
        side_t side = sort_record_side(sort_keys(rows, 64, 0, 100), 64, 1'b0, 1'b1);
        return post_sort(0, side, 1'b1, CODE_SUCCESS);
      end
      default: begin
        side_t side = with_rowids(side_default(domain_keys(rows, rows, 64'h100)), 64'h4_0000);
        return post_build(0, side, next_random64(), 1'b1, 1'b0, CODE_SUCCESS);
      end
    endcase
  endfunction

  // One job of the given kind takes a single flip in the reassembly buffer: on its descriptor
  // line (INJECT written while the engine is idle, before the doorbell) or on the first line of
  // its parameter block (INJECT written once the block's read is the only read outstanding,
  // with its response held until the INJECT answer). The first line returned after the INJECT
  // answer must be that line. The job must succeed with FLAGS bit 2 alone, the error be logged
  // once, and a FILTER behind it must have FLAGS bit 2 clear.
  task automatic contain3_corrected_case(bit block, int kind, int rows);
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    longint unsigned follower;
    longint unsigned target;
    longint unsigned answer;
    longint unsigned start;
    string line_kind = "descriptor";
    if (block) line_kind = "parameter block";
    contain3_wait_idle();
    ras_clear();
    descriptor = contain3_corrected_job(kind, rows);
    jobs[descriptor].expect_corrected = 1;
    target = block ? jobs[descriptor].param : descriptor;
    contain3_first_line = 0;
    contain3_mark = 0;
    note($sformatf("job kind %0d of %0d rows at %h, flip aimed at the %s line %h", kind, rows,
                   descriptor, line_kind, target));

    if (!block) begin
      axil_write(REG_INJECT, {24'd0, 4'(MEM_REASSEMBLY), 4'b0001});
      reset_irq_answer(answer);
      contain3_mark = answer;
      doorbell(0);
    end else begin
      doorbell(0);
      start = cycle;
      do begin
        @(posedge clk);
        if (cycle - start > CORRECTED_LIMIT) begin
          error($sformatf("the parameter block read of %h was never seen", target));
          return;
        end
      end while (!(m_axi_arvalid && m_axi_arready && longint'(m_axi_araddr) == target));

      // Hold the block's response until INJECT is armed. Every other read then returns before
      // the INJECT write or after the block, the descriptor prefetch read beside it included.
      @(posedge clk);
      if (!contain3_hold_read(target, CORRECTED_HOLD)) return;
      start = cycle;
      while (u_mem.reads_outstanding != 1) begin
        @(posedge clk);
        if (cycle - start > CORRECTED_LIMIT) begin
          error($sformatf("reads other than the parameter block read of %h never drained", target));
          return;
        end
      end

      axil_write(REG_INJECT, {24'd0, 4'(MEM_REASSEMBLY), 4'b0001});
      reset_irq_answer(answer);
      contain3_mark = answer;
      if (!contain3_hold_read(target, u_mem.cycle + CORRECTED_FLIP_DELAY)) return;
    end

    complete_jobs(1, CORRECTED_LIMIT);
    verify_op_jobs();
    sort_check_done();
    if (contain3_first_line != target || contain3_first_line_cycle < answer + CORRECTED_FLIP_DELAY)
    begin
      error($sformatf("the first line returned after the INJECT answer at %0d was %h at %0d, not %h",
                      answer, contain3_first_line, contain3_first_line_cycle, target));
    end
    contain3_mark = 0;
    axil_expect(REG_INJECT, {24'd0, 4'(MEM_REASSEMBLY), 4'd0});
    contain3_expect_flags(descriptor, FLAG_CORRECTED);
    expect_ras_log(KIND_CORRECTED, MEM_REASSEMBLY, UNIT_READ_ENGINE, 1'b0, -1);
    axil_expect(REG_RAS_CORRECTED, 1);
    axil_expect(REG_RAS_UNCORRECTED, 0);

    follower = contain3_corrected_job(CORRECTED_FILTER, CORRECTED_ROWS_LOW + next_random() % 40);
    doorbell(0);
    complete_jobs(1, CORRECTED_LIMIT);
    verify_op_jobs();
    contain3_expect_flags(follower, 0);
    axil_expect(REG_RAS_CORRECTED, 1);
  endtask

  // Reads answered in order 80 cycles after AR, write responses 20 cycles after the last W
  // beat, every ready high, ring 0 of two descriptors. FILTER, SORT and BUILD jobs of 20 to 200
  // rows take turns.
  task automatic test_corrected_front_end(bit block);
    /*verilator no_inline_task*/
    int cases = 6;
    void'($value$plusargs("cases=%d", cases));
    u_mem.read_latency = CORRECTED_READ_LATENCY;
    u_mem.write_latency = CORRECTED_WRITE_LATENCY;
    u_mem.set_backpressure(100);
    u_mem.reorder = 1'b0;
    contain3_tracking = 1'b1;
    engine_enable();
    setup_ring(0, 2);
    for (int c = 0; c < cases; c++) begin
      int rows = CORRECTED_ROWS_LOW +
                 int'(next_random() % (CORRECTED_ROWS_HIGH - CORRECTED_ROWS_LOW + 1));
      contain3_corrected_case(block, c % 3, rows);
    end
    check_jobs_done();
  endtask

  // ==========================================================================
  // ABORT AROUND A JOB'S FIRST DATA READ
  // ==========================================================================
  // A FILTER of 100 rows from a record stream on ring 1, with ABORT answered offset cycles from
  // its first data read (none without with_abort), then a FILTER of 20 rows on ring 2. Each
  // reports exactly one status, the first ABORTED, or SUCCESS when the ABORT was answered no
  // later than the cycle its first data read address was presented. Returns the first data read
  // and the ABORT answer relative to the doorbell answer, and whether the engine hung.
  task automatic contain3_first_read_trial(bit with_abort, int offset, int read_delta,
                                           output int read_at, output int answer_at,
                                           output int code, output bit hung);
    /*verilator no_inline_task*/
    longint unsigned first;
    longint unsigned other;
    longint unsigned bell;
    longint unsigned answer = 0;
    longint unsigned waiting[$];
    int unsigned statuses[2] = '{u_monitor.status_count[1], u_monitor.status_count[2]};
    bit done;

    first = reset_irq_filter(1, RESET_IRQ_ROWS, -1);
    reset_irq_open[first] = 1'b1;
    reset_irq_watch(first);
    contain3_note_postings();
    reset_irq_doorbell(1, bell);
    if (with_abort) begin
      reset_irq_write_at(bell + longint'(read_delta + offset), ring_reg(1, RING_CONTROL), 32'h3,
                         answer);
      contain3_aborts[1].push_back(answer);
    end
    other = reset_irq_filter(2, FIRST_READ_OTHER_ROWS);
    contain3_note_postings();
    doorbell(2);

    waiting = {first, other};
    reset_irq_wait_done(waiting, RESET_IRQ_HANG_LIMIT, done);
    read_at = reset_irq_read_cycle == 0 ? -1 : int'(reset_irq_read_cycle - bell);
    answer_at = with_abort ? int'(answer - bell) : -1;
    code = -1;
    hung = !done;
    if (hung) begin
      error($sformatf("ABORT %0d cycles from the first data read: the FILTER %s and the FILTER on ring 2 %s after %0d cycles",
                      answer_at - read_delta, status_done(first) ? "reported" : "never reported",
                      status_done(other) ? "ran" : "never ran", RESET_IRQ_HANG_LIMIT));
      reset_irq_dump("hung");
      return;
    end
    code = reset_irq_code(first);
    if (code == CODE_SUCCESS && with_abort && reset_irq_read_cycle != 0 &&
        answer > reset_irq_read_cycle) begin
      error($sformatf("ABORT answered %0d cycles after the FILTER's first data read address, and the FILTER reports SUCCESS",
                      answer - reset_irq_read_cycle));
    end
    contain3_abort_rule(first, code);
    reset_irq_check_completions();
    if (!with_abort && code != CODE_SUCCESS) error($sformatf("FILTER without ABORT reports %h", code));
    if (code != CODE_SUCCESS && code != CODE_ABORTED) begin
      error($sformatf("FILTER reports %h, SUCCESS or ABORTED expected", code));
    end
    wait_cycles(RESET_IRQ_SETTLE);
    if (u_monitor.status_count[1] != statuses[0] + 1 || u_monitor.status_count[2] != statuses[1] + 1)
    begin
      error($sformatf("%0d status writes on ring 1 and %0d on ring 2, one each expected",
                      u_monitor.status_count[1] - statuses[0],
                      u_monitor.status_count[2] - statuses[1]));
    end
    reset_irq_expect_flags(1, code == CODE_ABORTED ? 32'h2 : 32'h1, "aborted ring");
    reset_irq_expect_flags(2, 32'h1, "other ring");
  endtask

  task automatic contain3_first_read_reference(output int read_delta);
    /*verilator no_inline_task*/
    int answer_at;
    int code;
    bit hung;
    for (int i = 0; i < 2; i++) begin
      contain3_first_read_trial(1'b0, 0, 0, read_delta, answer_at, code, hung);
    end
    if (read_delta < 0) error("the FILTER without ABORT read no data");
  endtask

  // Reads answered in order 12 cycles after AR, write responses 10 cycles after the last W
  // beat, every ready high, rings 1 and 2 of four descriptors. ABORT of ring 1 answered at
  // every cycle from 24 before to 4 after its FILTER's first data read, as measured without
  // ABORT. A hung engine is taken through rst_n and the sweep goes on, up to RESET_IRQ_HANGS
  // hangs.
  task automatic test_abort_first_read();
    /*verilator no_inline_task*/
    int read_delta;
    int read_at;
    int answer_at;
    int code;
    bit hung;
    bit reached[int];
    int targets[$];
    int hung_at[$];
    int unsigned aborted = 0;
    int unsigned succeeded = 0;
    int unsigned rings[$] = {1, 2};
    reset_irq_memory();
    contain3_tracking = 1'b1;
    engine_enable();
    foreach (rings[i]) setup_ring(rings[i], FIRST_READ_SLOTS);
    reset_irq_learn_lag();
    contain3_first_read_reference(read_delta);
    if (read_delta < 0) return;
    $display("MEASURE abort_first_read first data read %0d cycles after the doorbell answer",
             read_delta);

    for (int offset = RESET_IRQ_ABORT_FIRST; offset <= RESET_IRQ_ABORT_LAST; offset++) begin
      targets.push_back(offset);
    end
    for (int pass = 0; pass < 2 && targets.size() != 0 && hung_at.size() < RESET_IRQ_HANGS;
         pass++) begin
      int missed[$];
      foreach (targets[i]) begin
        int achieved;
        if (hung_at.size() == RESET_IRQ_HANGS) break;
        contain3_first_read_trial(1'b1, targets[i], read_delta, read_at, answer_at, code, hung);
        achieved = answer_at - (read_at >= 0 ? read_at : read_delta);
        reached[achieved] = 1'b1;
        if (hung) begin
          $display("MEASURE abort_first_read target %0d answered %0d from the first data read: hung",
                   targets[i], achieved);
          hung_at.push_back(achieved);
          reset_irq_recover(rings, FIRST_READ_SLOTS);
          reset_irq_learn_lag();
          contain3_first_read_reference(read_delta);
        end else begin
          $display("MEASURE abort_first_read target %0d answered %0d from the first data read: code %0h",
                   targets[i], achieved, code);
          if (code == CODE_ABORTED) aborted++;
          else succeeded++;
          if (read_at >= 0) read_delta = read_at;
        end
      end
      foreach (targets[i]) if (!reached.exists(targets[i])) missed.push_back(targets[i]);
      targets = missed;
    end
    if (hung_at.size() == RESET_IRQ_HANGS) begin
      error($sformatf("the sweep stopped after %0d hangs, at ABORT offsets %p", hung_at.size(),
                      hung_at));
    end else begin
      foreach (targets[i]) begin
        error($sformatf("no ABORT was answered %0d cycles from the first data read", targets[i]));
      end
    end
    $display("MEASURE abort_first_read %0d offsets reached, %0d hung, %0d ABORTED, %0d SUCCESS",
             reached.size(), hung_at.size(), aborted, succeeded);
    if (aborted == 0) error("no ABORT of the sweep reached the running FILTER");
    check_jobs_done();
  endtask

  // ==========================================================================
  // RANDOM ABORTS AND RING RESETS UNDER TRAFFIC
  // ==========================================================================
  // Ring 0 runs joins and FILTERs, rings 1 and 2 SORTs, PARTITIONs and FILTERs, and ring 3, in
  // chain mode, the same. Joins stay on ring 0, because the model takes the table in
  // completion order and a BUILD with NEW on another ring could complete before the reset
  // that released the table is mirrored.
  function automatic void contain3_post(int unsigned ring);
    /*verilator no_inline_task*/
    int unsigned pick = next_random() % 3;
    if (ring == 0 && pick != 0) begin
      mix_join(0, 1'b0, 60 + next_random() % 240);
      return;
    end
    case (pick)
      0: void'(mix_filter(ring, 1'b0));
      1: void'(mix_sort(ring, 1'b0, 50 + next_random() % 450));
      default: void'(mix_partition(ring, 1'b0, 100 + next_random() % 300));
    endcase
  endfunction

  function automatic void contain3_check_available();
    /*verilator no_inline_task*/
    while (completion_cursor < u_monitor.completions.size()) begin
      longint unsigned address = u_monitor.completions[completion_cursor].address;
      int unsigned ring = u_monitor.completions[completion_cursor].ring;
      logic [1:0] resp = u_monitor.completions[completion_cursor].resp;
      longint unsigned key;
      int code;
      completion_cursor++;
      if (resp != OKAY) begin
        error($sformatf("status write to %h answered %0d", address, resp));
        continue;
      end
      ring_good[ring]++;
      if (!jobs.exists(address) || jobs[address].revoked) begin
        check_job(address);
        continue;
      end
      key = jobs[address].param;
      code = int'(rh_desc_status_word(address) & 32'hFF);
      if (contain3_reset_answer[ring] != 0 && contain3_last_write.exists(key) &&
          contain3_last_write[key] > contain3_reset_answer[ring]) begin
        error($sformatf("ring %0d job at %h wrote its status after the ring reset answered at %0d, with a data write response at %0d",
                        ring, address, contain3_reset_answer[ring], contain3_last_write[key]));
      end
      if (code == CODE_ABORTED) begin
        if (contain3_open.exists(key)) begin
          jobs[address].forced_code = CODE_ABORTED;
          contain3_aborted++;
          if (contain3_first_read.exists(key)) contain3_aborted_running++;
        end else begin
          error($sformatf("ring %0d job at %h reports ABORTED, and no ABORT could reach it", ring,
                          address));
        end
      end
      contain3_abort_rule(address, code);
      check_job(address);
      verify_op_jobs();
      sort_check_done();
    end
  endfunction

  task automatic contain3_checker();
    /*verilator no_inline_task*/
    while (!contain3_stop) begin
      contain3_check_available();
      @(posedge clk);
    end
  endtask

  // The ring's first two jobs without a status response at the answer may report ABORTED; with
  // fewer, the next postings of the ring take their place.
  task automatic contain3_abort_event(int unsigned ring);
    /*verilator no_inline_task*/
    longint unsigned answer;
    longint unsigned pending[$];
    axil_write(ring_reg(ring, RING_CONTROL), 32'h3);
    reset_irq_answer(answer);
    contain3_aborts[ring].push_back(answer);
    contain3_pending(ring, pending);
    for (int i = 0; i < 2 && i < pending.size(); i++) contain3_open[jobs[pending[i]].param] = 1'b1;
    contain3_carry[ring] = pending.size() < 2 ? 2 - pending.size() : 0;
    contain3_abort_events++;
    note($sformatf("ring %0d ABORT answered with %0d jobs pending", ring, pending.size()));
  endtask

  // Software takes the ring's descriptors back once RESET_BUSY is clear. Meanwhile a status may
  // still come only from a job whose data writes all had their responses at the answer.
  task automatic contain3_reset_event(int unsigned ring);
    /*verilator no_inline_task*/
    longint unsigned answer;
    longint unsigned pending[$];
    axil_write(ring_reg(ring, RING_CONTROL), 32'h5);
    reset_irq_answer(answer);
    contain3_reset_answer[ring] = answer;
    wait_ring_reset_end(ring);
    axil_expect(ring_reg(ring, RING_CONTROL), 32'h0, 32'h1 << RING_ENABLE);
    contain3_check_available();
    contain3_pending(ring, pending);
    contain3_reset_revoked += pending.size();
    revoke(8'(1 << ring), 1'b1);
    forget_revoked();
    rh_model_ring_reset(ring);
    close_revoked(ring);
    contain3_reset_answer[ring] = 0;
    contain3_carry[ring] = 0;
    setup_ring(ring, STRESS_SLOTS, ring == STRESS_RINGS - 1);
    contain3_reset_events++;
    note($sformatf("ring %0d reset answered at %0d, %0d jobs taken back", ring, answer,
                   pending.size()));
  endtask

  task automatic contain3_top_up();
    /*verilator no_inline_task*/
    for (int unsigned ring = 0; ring < STRESS_RINGS; ring++) begin
      longint unsigned pending[$];
      contain3_pending(ring, pending);
      if (pending.size() < STRESS_PENDING - 1) contain3_post(ring);
    end
    contain3_note_postings();
    for (int unsigned ring = 0; ring < STRESS_RINGS; ring++) doorbell(ring);
  endtask

  task automatic contain3_wait_checked(longint unsigned limit);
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

  // Reads answered after 30 to 60 cycles and writes after 10 to 30, in any order across IDs,
  // with 90% readiness. Events come 50 to 900 cycles apart on a random ring: an ABORT of a
  // ring with jobs pending, or a ring reset. Every job must match the model or report ABORTED
  // where the Errors section allows it, and every ring must run a FILTER at the end.
  task automatic test_abort_reset_stress();
    /*verilator no_inline_task*/
    int events = 40;
    void'($value$plusargs("events=%d", events));
    u_mem.read_latency = 30;
    u_mem.read_latency_spread = 30;
    u_mem.write_latency = 10;
    u_mem.write_latency_spread = 20;
    u_mem.set_backpressure(90);
    contain3_tracking = 1'b1;
    engine_enable();
    for (int unsigned ring = 0; ring < STRESS_RINGS; ring++) begin
      setup_ring(ring, STRESS_SLOTS, ring == STRESS_RINGS - 1, 1 + next_random() % 3);
    end
    fork
      contain3_checker();
    join_none

    for (int e = 0; e < events; e++) begin
      int unsigned ring = next_random() % STRESS_RINGS;
      longint unsigned pending[$];
      contain3_top_up();
      wait_cycles(STRESS_GAP_LOW + next_random() % (STRESS_GAP_HIGH - STRESS_GAP_LOW + 1));
      contain3_pending(ring, pending);
      if (next_random() % 100 < STRESS_RESET_PERCENT) contain3_reset_event(ring);
      else if (pending.size() != 0) contain3_abort_event(ring);
    end
    contain3_wait_checked(STRESS_LIMIT);

    // Every ring runs a FILTER at the end
    for (int unsigned ring = 0; ring < STRESS_RINGS; ring++) begin
      longint unsigned descriptor;
      contain3_carry[ring] = 0;
      descriptor = mix_filter(ring, 1'b0);
      jobs[descriptor].expect_code = CODE_SUCCESS;
    end
    contain3_note_postings();
    for (int unsigned ring = 0; ring < STRESS_RINGS; ring++) doorbell(ring);
    contain3_wait_checked(STRESS_LIMIT);
    contain3_stop = 1'b1;
    wait_cycles(2);
    contain3_check_available();

    $display("MEASURE abort_reset_stress jobs %0d, ABORT events %0d, ring resets %0d, jobs aborted %0d (%0d after reading), jobs taken back %0d",
             jobs_checked, contain3_abort_events, contain3_reset_events, contain3_aborted,
             contain3_aborted_running, contain3_reset_revoked);
    if (contain3_aborted_running == 0) error("no ABORT reached a job that had read data");
    if (contain3_reset_revoked == 0) error("no ring reset took back a pending job");
    axil_expect(REG_STATUS, 0, 32'h1 << STATUS_TABLE_HELD);
    check_jobs_done();
  endtask

  // ==========================================================================
  // CONTAINMENT 3: DISPATCH
  // ==========================================================================
  task automatic run_contain3_test(string name, output bit found);
    /*verilator no_inline_task*/
    int unsigned released = rh_model_opcodes();
    random_state = seed * 2_654_435_761 + 13;
    found = 1'b1;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    case (name)
      "corrected_descriptor":      fork test_corrected_front_end(1'b0); join
      "corrected_parameter_block": fork test_corrected_front_end(1'b1); join
      "abort_first_read":          fork test_abort_first_read(); join
      "abort_reset_stress":        fork test_abort_reset_stress(); join
      default: begin
        found = 1'b0;
        rh_model_set_opcodes(released);
      end
    endcase
  endtask

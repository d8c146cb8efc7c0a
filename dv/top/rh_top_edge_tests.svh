  // ==========================================================================
  // EDGE CASES: CONSTANTS AND STATE
  // ==========================================================================
  localparam longint unsigned ADDRESS_TOP = 64'h1_0000_0000_0000;  // first byte past 48 bits
  localparam int unsigned EDGE_ROWS_PER_PAGE = 128;
  localparam int unsigned EDGE_PAGE_LINES = 18;  // header, 16 value lines of 64-bit keys, trailer
  localparam longint unsigned EDGE_SELECT_MAX = 64'd100_000;
  localparam longint unsigned EDGE_REJECT_BASE = 64'h100_0000_0000;
  localparam int unsigned EDGE_RINGS = 4;
  localparam int unsigned EDGE_WATCHED = 2;
  localparam int unsigned EDGE_RECORD_BYTES = 16;

  typedef struct {
    longint unsigned address;
    int unsigned     beats;
    int unsigned     beat;
  } edge_burst_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    longint unsigned descriptor;
  } edge_region_t;

  edge_burst_t     edge_reads[8][$];
  longint unsigned edge_writes[8][$];  // write addresses by ID, awaiting their B
  edge_region_t    edge_regions[$];    // outputs that take no write once their status is issued
  longint unsigned edge_posted[$];
  bit              edge_open[longint unsigned];  // jobs whose code is taken from their status

  // Watched traffic of one trial, in bench cycles, 0 until seen
  longint unsigned edge_read_low = 0;
  longint unsigned edge_read_high = 0;
  longint unsigned edge_fault_line = 0;
  longint unsigned edge_fault_cycle = 0;
  longint unsigned edge_last_read_cycle = 0;
  longint unsigned edge_output_low = 0;
  longint unsigned edge_output_high = 0;
  longint unsigned edge_output_aw_cycle = 0;  // first write address into the output
  longint unsigned edge_output_b_cycle = 0;   // last write response from the output
  longint unsigned edge_status_line[EDGE_WATCHED] = '{default: 0};
  longint unsigned edge_status_aw_cycle[EDGE_WATCHED] = '{default: 0};
  longint unsigned edge_status_b_cycle[EDGE_WATCHED] = '{default: 0};
  longint unsigned edge_msi_line = 0;
  longint unsigned edge_msi_aw_cycle = 0;
  longint unsigned edge_msi_b_cycle = 0;
  logic [15:0]     edge_abort_register = '1;
  bit              edge_abort_pending = 1'b0;
  longint unsigned edge_abort_cycle = 0;      // the watched ABORT write is answered
  int              edge_irq_ring = -1;
  bit              edge_irq_last = 1'b1;
  longint unsigned edge_irq_cycle = 0;        // the watched ring's interrupt rises

  // ==========================================================================
  // EDGE CASES: PORT TRACKER
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (edge_reads[i]) edge_reads[i].delete();
      foreach (edge_writes[i]) edge_writes[i].delete();
      edge_abort_pending = 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        edge_reads[m_axi_arid].push_back('{longint'(m_axi_araddr), int'(m_axi_arlen) + 1, 0});
      end

      if (m_axi_rvalid && m_axi_rready && edge_reads[m_axi_rid].size() != 0) begin
        automatic edge_burst_t head = edge_reads[m_axi_rid][0];
        automatic longint unsigned line = head.address + 64 * head.beat;
        if (line >= edge_read_low && line < edge_read_high) edge_last_read_cycle = cycle;
        if (line == edge_fault_line && m_axi_rresp != OKAY) edge_fault_cycle = cycle;
        head.beat++;
        if (head.beat == head.beats) void'(edge_reads[m_axi_rid].pop_front());
        else edge_reads[m_axi_rid][0] = head;
      end

      if (m_axi_awvalid && m_axi_awready) begin
        automatic longint unsigned address = longint'(m_axi_awaddr);
        automatic bit line_write;  // a status or MSI line
        edge_writes[m_axi_awid].push_back(address);
        if (address >= edge_output_low && address < edge_output_high &&
            edge_output_aw_cycle == 0) begin
          edge_output_aw_cycle = cycle;
        end
        foreach (edge_status_line[i]) begin
          if (edge_status_line[i] != 0 && address == edge_status_line[i]) begin
            edge_status_aw_cycle[i] = cycle;
          end
        end
        if (edge_msi_line != 0 && address == edge_msi_line) edge_msi_aw_cycle = cycle;

        // A data write into a job's output once that job's status write is issued
        if (m_axi_awlen == 0 && u_monitor.descriptors.exists(address)) line_write = 1'b1;
        else line_write = 1'b0;
        for (int r = 0; r < NUM_RINGS; r++) begin
          if (m_axi_awlen == 0 && u_monitor.msi_enabled[r] &&
              (u_monitor.msi_address[r] & ~64'h3F) == address) begin
            line_write = 1'b1;
          end
        end
        foreach (edge_regions[i]) begin
          if (!line_write && address >= edge_regions[i].low && address < edge_regions[i].high &&
              u_monitor.descriptors.exists(edge_regions[i].descriptor) &&
              u_monitor.descriptors[edge_regions[i].descriptor].status_issued) begin
            error($sformatf("write at %h into the output of job %h after its status write",
                            address, edge_regions[i].descriptor));
          end
        end
      end

      if (m_axi_bvalid && m_axi_bready && edge_writes[m_axi_bid].size() != 0) begin
        automatic longint unsigned address = edge_writes[m_axi_bid].pop_front();
        if (address >= edge_output_low && address < edge_output_high) edge_output_b_cycle = cycle;
        foreach (edge_status_line[i]) begin
          if (edge_status_line[i] != 0 && address == edge_status_line[i]) begin
            edge_status_b_cycle[i] = cycle;
          end
        end
        if (edge_msi_line != 0 && address == edge_msi_line) edge_msi_b_cycle = cycle;
      end

      // The interrupt output may follow a W1C a cycle late, so only a rising edge counts
      if (edge_irq_ring >= 0) begin
        if (edge_irq_cycle == 0 && !edge_irq_last && irq_ring[edge_irq_ring]) begin
          edge_irq_cycle = cycle;
        end
        edge_irq_last = irq_ring[edge_irq_ring];
      end else begin
        edge_irq_last = 1'b1;
      end

      // ABORT answer
      if (s_axil_awvalid && s_axil_awready && s_axil_awaddr == edge_abort_register &&
          s_axil_wdata[RING_ABORT]) begin
        edge_abort_pending = 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready && edge_abort_pending) begin
        edge_abort_cycle = cycle;
        edge_abort_pending = 1'b0;
      end
    end
  end

  // ==========================================================================
  // EDGE CASES: HELPERS
  // ==========================================================================
  function automatic void edge_watch_clear();
    /*verilator no_inline_task*/
    edge_read_low = 0;
    edge_read_high = 0;
    edge_fault_line = 0;
    edge_fault_cycle = 0;
    edge_last_read_cycle = 0;
    edge_output_low = 0;
    edge_output_high = 0;
    edge_output_aw_cycle = 0;
    edge_output_b_cycle = 0;
    foreach (edge_status_line[i]) begin
      edge_status_line[i] = 0;
      edge_status_aw_cycle[i] = 0;
      edge_status_b_cycle[i] = 0;
    end
    edge_msi_line = 0;
    edge_msi_aw_cycle = 0;
    edge_msi_b_cycle = 0;
    edge_abort_cycle = 0;
    edge_irq_ring = -1;
    edge_irq_last = 1'b1;
    edge_irq_cycle = 0;
  endfunction

  // Selected rows first, with keys up to EDGE_SELECT_MAX, then rejected rows above it
  function automatic int edge_keys(int unsigned selected, int unsigned rejected);
    /*verilator no_inline_task*/
    int set = rh_keys_new();
    for (int unsigned i = 0; i < selected; i++) rh_keys_push(set, 64'(next_random() % 100_000), 0);
    for (int unsigned i = 0; i < rejected; i++) rh_keys_push(set, EDGE_REJECT_BASE + 64'(i), 0);
    return set;
  endfunction

  // Rows of a column of 128-row pages of 64-bit keys that is exactly lines long, or -1. A last
  // page of r rows takes r / 8 value lines, so 1 and 2 lines past a whole page cannot be made.
  function automatic int edge_rows_for_lines(int unsigned lines);
    /*verilator no_inline_task*/
    int unsigned rest = lines % EDGE_PAGE_LINES;
    if (rest == 0) return int'(lines / EDGE_PAGE_LINES * EDGE_ROWS_PER_PAGE);
    if (rest < 3) return -1;
    return int'(lines / EDGE_PAGE_LINES * EDGE_ROWS_PER_PAGE + 8 * (rest - 2));
  endfunction

  // FILTER of one 64-bit key column that selects keys 0 to EDGE_SELECT_MAX. The column is written
  // at column and output 0 is at output_address, each allocated when 0. Output 0 is filled up to
  // the top of the address space at most.
  function automatic longint unsigned edge_filter(int unsigned ring, int key,
                                                  longint unsigned column,
                                                  longint unsigned output_address,
                                                  longint unsigned capacity, bit ioc = 1'b0,
                                                  int expect_code = CODE_SUCCESS);
    /*verilator no_inline_task*/
    side_t side = side_default(key);
    op_job_t job;
    longint unsigned param;
    longint unsigned bytes = rh_column_bytes(rh_keys_count(key), 64, 0, EDGE_ROWS_PER_PAGE);
    longint unsigned filled;
    longint unsigned descriptor;
    side.rows_per_page = EDGE_ROWS_PER_PAGE;
    job = op_job_default(side);
    job.opcode = OP_FILTER;
    job.bitmap = 1'b0;
    job.predicate[0] = predicate_new(COLUMN_KEY0, PREDICATE_RANGE, 0, EDGE_SELECT_MAX);
    param = new_param(job.hash_seed);

    // Input and predicate
    if (column == 0) column = allocate(bytes, 4096);
    void'(rh_column_write(column, key, 64, 0, EDGE_ROWS_PER_PAGE));
    rh_param_set_column(param, 0, 0, column, bytes);
    rh_param_set_predicate(param, 0, {59'd0, 2'(PREDICATE_RANGE), 2'(COLUMN_KEY0), 1'b1}, 0,
                           EDGE_SELECT_MAX);
    rh_param_set_config(param, 0);

    // Outputs
    if (output_address == 0) output_address = allocate(capacity == 0 ? 64 : capacity, 2048);
    filled = (capacity + 63) & ~64'h3F;
    if (output_address + filled > ADDRESS_TOP) filled = ADDRESS_TOP - output_address;
    rh_mem_fill(output_address, filled, FILL_PATTERN);
    job.address[0] = output_address;
    job.capacity[0] = capacity;
    job.allocated[0] = filled;
    for (int i = 1; i < 3; i++) begin
      job.address[i] = allocate(64);
      job.capacity[i] = 0;
      job.allocated[i] = 64;
      rh_param_set_output(param, i, job.address[i], 0);
    end

    descriptor = post_job(ring, OP_FILTER, JOIN_INNER, param, output_address, capacity, ioc,
                          1'b0, 1'b0, expect_code);
    u_monitor.add_region(descriptor, output_address, capacity);
    for (int i = edge_regions.size() - 1; i >= 0; i--) begin
      if (edge_regions[i].low < output_address + capacity &&
          output_address < edge_regions[i].high) begin
        edge_regions.delete(i);
      end
    end
    edge_regions.push_back('{output_address, output_address + capacity, descriptor});
    edge_posted.push_back(descriptor);
    job.descriptor = descriptor;
    op_jobs.push_back(job);
    return descriptor;
  endfunction

  // A clean FILTER of 40 to 110 rows on another ring
  function automatic longint unsigned edge_other(int unsigned ring);
    /*verilator no_inline_task*/
    int unsigned selected = 32 + next_random() % 64;
    return edge_filter(ring, edge_keys(selected, 8 + next_random() % 8), 0, 0,
                       EDGE_RECORD_BYTES * selected);
  endfunction

  // Waits for count good status writes and checks each job. An open job is checked against
  // the code it reported when that code is not SUCCESS.
  task automatic edge_complete(int unsigned count, longint unsigned limit = 100_000);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    int unsigned seen = 0;
    while (seen < count) begin
      if (completion_cursor < u_monitor.completions.size()) begin
        longint unsigned address = u_monitor.completions[completion_cursor].address;
        int unsigned ring = u_monitor.completions[completion_cursor].ring;
        logic [1:0] resp = u_monitor.completions[completion_cursor].resp;
        completion_cursor++;
        if (resp != OKAY) begin
          error($sformatf("status write to %h answered %0d", address, resp));
          continue;
        end
        ring_good[ring]++;
        if (edge_open.exists(address)) begin
          logic [31:0] status = rh_desc_status_word(address);
          if (status[7:0] != CODE_SUCCESS) jobs[address].forced_code = int'(status[7:0]);
          edge_open.delete(address);
        end
        check_job(address);
        seen++;
      end else begin
        @(posedge clk);
        if (cycle - start > limit) begin
          error($sformatf("%0d of %0d completions after %0d cycles", seen, count, limit));
          dump_rings();
          finish_test();
        end
      end
    end
    verify_op_jobs();
  endtask

  function automatic int unsigned edge_status_count(longint unsigned descriptor);
    /*verilator no_inline_task*/
    int unsigned count = 0;
    foreach (u_monitor.completions[i]) count += u_monitor.completions[i].address == descriptor;
    return count;
  endfunction

  // Every posting of the run has exactly one status write
  function automatic void edge_check_single();
    /*verilator no_inline_task*/
    int unsigned postings[longint unsigned];
    foreach (edge_posted[i]) begin
      if (postings.exists(edge_posted[i])) postings[edge_posted[i]]++;
      else postings[edge_posted[i]] = 1;
    end
    foreach (postings[descriptor]) begin
      int unsigned count = edge_status_count(descriptor);
      if (count != postings[descriptor]) begin
        error($sformatf("descriptor %h has %0d status writes for %0d postings", descriptor, count,
                        postings[descriptor]));
      end
    end
  endfunction

  function automatic int edge_code(longint unsigned descriptor);
    /*verilator no_inline_task*/
    logic [31:0] status = rh_desc_status_word(descriptor);
    return int'(status[7:0]);
  endfunction

  // ==========================================================================
  // EDGE CASES: READ FAULT AROUND THE LAST WRITE RESPONSE
  // ==========================================================================
  // The first page of each faulted FILTER selects all of its 128 rows, which fill one 2 KB
  // aligned burst of output 0, and the later pages select none, so the job has written and
  // settled its whole output while it still reads. SLVERR is placed on the trailer, the last
  // value line or the line before it, and the column is cut so that the faulted line is the
  // last or nearly the last line read. Each trial moves the fault by the offset it measured, so
  // that the SLVERR beat sweeps the cycles around the output's write response. Three other
  // rings run clean FILTERs meanwhile, and the faulted ring turns with each trial.
  task automatic test_edge_read_fault_end();
    /*verilator no_inline_task*/
    int targets[] = '{0, -2, -1, 0, 1, 2, -3, 3, -1, 0, 1, -2, 2, 0, 4};
    int estimate = 100;  // column line that arrives with the output's write response
    int earliest = 0;
    int latest = 0;
    int within_one = 0;
    engine_enable();
    for (int r = 0; r < EDGE_RINGS; r++) setup_ring(r, 32);
    u_mem.reorder = 1'b0;

    foreach (targets[trial]) begin
      int unsigned ring = trial % EDGE_RINGS;
      int from_end = trial % 3;
      int fault_index = estimate + targets[trial];
      int rows;
      int key;
      longint unsigned descriptor;
      longint unsigned column;
      longint unsigned line;
      string offset_text = "no output write response";
      longint unsigned start;
      int flag_lag = -1;

      // Column cut so that the fault is from_end lines before its end
      if (fault_index < int'(EDGE_PAGE_LINES) + 2) fault_index = EDGE_PAGE_LINES + 2;
      rows = edge_rows_for_lines(fault_index + 1 + from_end);
      while (rows < 0) begin
        from_end = (from_end + 1) % 3;
        rows = edge_rows_for_lines(fault_index + 1 + from_end);
      end
      key = edge_keys(EDGE_ROWS_PER_PAGE, rows - EDGE_ROWS_PER_PAGE);
      descriptor = edge_filter(ring, key, 0, 0, EDGE_RECORD_BYTES * EDGE_ROWS_PER_PAGE, 1'b0,
                               CODE_BUS_ERROR);
      column = rh_param_word(jobs[descriptor].param, 4);
      line = column + 64 * fault_index;
      rh_mem_set_response(line, 0, SLVERR);
      jobs[descriptor].fault_line = line;
      jobs[descriptor].expect_error_address = longint'(line);

      edge_watch_clear();
      edge_read_low = column;
      edge_read_high = column + rh_param_word(jobs[descriptor].param, 5);
      edge_fault_line = line;
      edge_output_low = jobs[descriptor].output_address;
      edge_output_high = edge_output_low + EDGE_RECORD_BYTES * EDGE_ROWS_PER_PAGE;
      edge_status_line[0] = descriptor;
      edge_irq_ring = ring;

      // Other rings, rung before or after the faulted one
      for (int r = 0; r < EDGE_RINGS; r++) if (r != ring) void'(edge_other(r));
      if (trial % 2 == 0) doorbell(ring);
      for (int r = 0; r < EDGE_RINGS; r++) if (r != ring) doorbell(r);
      if (trial % 2 == 1) doorbell(ring);
      edge_complete(EDGE_RINGS);

      // Where the fault fell
      if (edge_fault_cycle == 0) begin
        error($sformatf("trial %0d: no SLVERR beat on line %h", trial, line));
      end else if (edge_output_b_cycle != 0) begin
        int offset = int'(edge_fault_cycle) - int'(edge_output_b_cycle);
        if (offset < earliest) earliest = offset;
        if (offset > latest) latest = offset;
        if (offset >= -1 && offset <= 1) within_one++;
        estimate = fault_index - offset;
        offset_text = $sformatf("SLVERR %0d cycles after the output's write response", offset);
      end else begin
        estimate = fault_index + 24;
      end
      if (edge_status_aw_cycle[0] < edge_last_read_cycle ||
          edge_status_aw_cycle[0] - edge_last_read_cycle > FAULT_REPORT_LIMIT) begin
        error($sformatf("trial %0d: status issued at %0d, the last column beat came at %0d", trial,
                        edge_status_aw_cycle[0], edge_last_read_cycle));
      end

      // The faulted ring's flags were clear, so its interrupt rises once, for ERROR alone
      start = cycle;
      while (edge_irq_cycle == 0 && cycle - start < FAULT_REPORT_LIMIT) @(posedge clk);
      if (edge_irq_cycle == 0) begin
        error($sformatf("trial %0d: ring %0d raised no interrupt", trial, ring));
      end else begin
        flag_lag = int'(edge_irq_cycle) - int'(edge_status_b_cycle[0]);
      end
      axil_expect(ring_reg(ring, RING_IRQ_STATUS), 32'h2);
      for (int r = 0; r < EDGE_RINGS; r++) axil_write(ring_reg(r, RING_IRQ_STATUS), 32'h3);
      $display("MEASURE edge_read_fault trial %0d ring %0d line %0d of %0d: %s, flag %0d later",
               trial, ring, fault_index, fault_index + 1 + from_end, offset_text, flag_lag);
    end

    // The sweep must have met the write response, or it tested nothing of its window
    $display("MEASURE edge_read_fault offsets %0d to %0d, %0d within one cycle", earliest, latest,
             within_one);
    if (within_one == 0) error("no SLVERR beat came within one cycle of the output's write response");
    wait_cycles(500);
    edge_check_single();
    check_jobs_done();
  endtask

  // ==========================================================================
  // EDGE CASES: ABORT AROUND COMPLETION
  // ==========================================================================
  // Outcome of one ABORT trial on ring 0: cycles relative to the first output write address
  typedef struct {
    int output_b;
    int status_aw;
    int status_b;
    int msi_aw;
    int msi_b;
    int answer;
    int flag;
  } edge_times_t;

  function automatic int edge_relative(longint unsigned event_cycle, longint unsigned anchor);
    /*verilator no_inline_task*/
    return event_cycle == 0 ? -1 : int'(event_cycle) - int'(anchor);
  endfunction

  // One FILTER with IOC on ring 0, and on odd trials a second one behind it, with ABORT written
  // delay cycles after the first one's output write address (no ABORT for a negative delay).
  // Ring 0 flags each completion and sends one MSI per trial, because its flags are cleared
  // between trials.
  task automatic edge_abort_trial(int trial, int delay, output edge_times_t times);
    /*verilator no_inline_task*/
    longint unsigned first;
    longint unsigned second = 0;
    longint unsigned start;
    int unsigned msis = u_monitor.msi_count[0];
    int first_code;
    int second_code = -1;
    bit behind = trial % 2 == 1;
    int unsigned other = 1 + trial % 2;
    logic [31:0] flags;
    bit aborted;
    bit succeeded;

    first = edge_filter(0, edge_keys(64, 0), 0, 0, 64 * EDGE_RECORD_BYTES, 1'b1, -1);
    edge_open[first] = 1'b1;
    if (behind) begin
      second = edge_filter(0, edge_keys(48, 4), 0, 0, 48 * EDGE_RECORD_BYTES, 1'b1, -1);
      edge_open[second] = 1'b1;
    end
    void'(edge_other(other));

    edge_watch_clear();
    edge_output_low = jobs[first].output_address;
    edge_output_high = edge_output_low + 64 * EDGE_RECORD_BYTES;
    edge_status_line[0] = first;
    edge_status_line[1] = second;
    edge_msi_line = (msi_base + 64 * 0) & ~64'h3F;
    edge_abort_register = ring_reg(0, RING_CONTROL);
    edge_irq_ring = 0;
    doorbell(0);
    doorbell(other);

    // ABORT at its offset
    if (delay >= 0) begin
      start = cycle;
      while (edge_output_aw_cycle == 0 && !status_done(first) && cycle - start < 20_000) begin
        @(posedge clk);
      end
      if (edge_output_aw_cycle == 0) begin
        error($sformatf("trial %0d: no output write before the status", trial));
      end
      wait_cycles(delay);
      axil_write(ring_reg(0, RING_CONTROL), 32'h3);
    end
    edge_complete(behind ? 3 : 2);
    start = cycle;
    while (u_monitor.msi_count[0] == msis && cycle - start < 5_000) @(posedge clk);
    wait_cycles(100);

    times.output_b = edge_relative(edge_output_b_cycle, edge_output_aw_cycle);
    times.status_aw = edge_relative(edge_status_aw_cycle[0], edge_output_aw_cycle);
    times.status_b = edge_relative(edge_status_b_cycle[0], edge_output_aw_cycle);
    times.msi_aw = edge_relative(edge_msi_aw_cycle, edge_output_aw_cycle);
    times.msi_b = edge_relative(edge_msi_b_cycle, edge_output_aw_cycle);
    times.answer = delay < 0 ? -1 : edge_relative(edge_abort_cycle, edge_output_aw_cycle);
    times.flag = edge_relative(edge_irq_cycle, edge_output_aw_cycle);

    // Codes: ABORT fails the running job only, so at most one of the trial's jobs
    first_code = edge_code(first);
    if (behind) second_code = edge_code(second);
    if (first_code != CODE_SUCCESS && first_code != CODE_ABORTED) begin
      error($sformatf("trial %0d: first job reports %h", trial, first_code));
    end
    if (behind && second_code != CODE_SUCCESS && second_code != CODE_ABORTED) begin
      error($sformatf("trial %0d: second job reports %h", trial, second_code));
    end
    aborted = first_code == CODE_ABORTED || second_code == CODE_ABORTED;
    succeeded = first_code == CODE_SUCCESS || second_code == CODE_SUCCESS;
    if (first_code == CODE_ABORTED && second_code == CODE_ABORTED) begin
      error($sformatf("trial %0d: one ABORT failed both jobs", trial));
    end
    if (delay < 0 && aborted) error($sformatf("trial %0d: ABORTED with no ABORT written", trial));

    // A job with writes still unanswered is running, so the ABORT must fail it; one that reports
    // ABORTED must have been running when the ABORT was answered
    if (delay >= 0 && first_code == CODE_SUCCESS && edge_abort_cycle < edge_output_b_cycle) begin
      error($sformatf("trial %0d: ABORT answered %0d cycles before the last output B, SUCCESS",
                      trial, int'(edge_output_b_cycle) - int'(edge_abort_cycle)));
    end
    if (first_code == CODE_ABORTED && edge_status_aw_cycle[0] <= edge_abort_cycle) begin
      error($sformatf("trial %0d: ABORTED status issued before the ABORT was answered", trial));
    end
    if (second_code == CODE_ABORTED && edge_abort_cycle < edge_status_aw_cycle[0]) begin
      error($sformatf("trial %0d: the job behind was aborted while the first still ran", trial));
    end

    // Flags and the one MSI of the trial
    axil_read(ring_reg(0, RING_IRQ_STATUS), flags);
    if (flags[IRQ_ERROR] != aborted || flags[IRQ_COMPLETION] != succeeded) begin
      error($sformatf("trial %0d: IRQ_STATUS %h after codes %h and %0d", trial, flags, first_code,
                      second_code));
    end
    if (u_monitor.msi_count[0] != msis + 1) begin
      error($sformatf("trial %0d: %0d MSIs, expected one", trial, u_monitor.msi_count[0] - msis));
    end
    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h3);
    $display("MEASURE edge_abort trial %0d: ABORT %0d, B %0d, status %0d/%0d, flag %0d, MSI %0d/%0d, codes %0h %0d",
             trial, times.answer, times.output_b, times.status_aw, times.status_b, times.flag,
             times.msi_aw, times.msi_b, first_code, second_code);
  endtask

  // ABORT of ring 0 swept over the cycles around its job's end: the last output write response,
  // the status write and its response, and the MSI and its response. A first trial without
  // ABORT gives the times, and the answer's lag behind the request is learned on the way.
  task automatic test_edge_abort_completion();
    /*verilator no_inline_task*/
    edge_times_t times;
    int targets[$];
    int lag = 3;
    int last_aborted = -1;
    int first_success = -1;
    engine_enable();
    setup_ring(0, 64);
    setup_ring(1, 32);
    setup_ring(2, 32);
    setup_msi(0);

    edge_abort_trial(0, -1, times);
    for (int at = 0; at <= times.msi_b + 8; at += 21) targets.push_back(at);
    for (int at = times.output_b - 2; at <= times.status_aw + 1; at++) targets.push_back(at);
    targets.push_back(times.status_b);
    targets.push_back(times.msi_aw);

    foreach (targets[i]) begin
      int delay = targets[i] - lag;
      if (delay < 0) continue;
      edge_abort_trial(i + 1, delay, times);
      if (times.answer >= 0) lag = times.answer - delay;
      if (edge_code(edge_status_line[0]) == CODE_ABORTED && times.answer > last_aborted) begin
        last_aborted = times.answer;
      end
      if (edge_code(edge_status_line[0]) == CODE_SUCCESS &&
          (first_success < 0 || times.answer < first_success)) begin
        first_success = times.answer;
      end
    end
    $display("MEASURE edge_abort latest ABORT answer that aborted %0d, earliest that did not %0d",
             last_aborted, first_success);
    wait_cycles(500);
    edge_check_single();
    check_jobs_done();
  endtask

  // ==========================================================================
  // EDGE CASES: TOP OF THE ADDRESS SPACE
  // ==========================================================================
  task automatic edge_ring_at(int unsigned ring, longint unsigned base, int unsigned count);
    /*verilator no_inline_task*/
    for (int unsigned i = 0; i < count; i++) rh_desc_write(base + 64 * i, 0, 0, 0, 0);
    ring_base[ring]  = base;
    ring_count[ring] = count;
    ring_chain[ring] = 1'b0;
    ring_index[ring] = 0;
    axil_write(ring_reg(ring, RING_BASE_LO), base[31:0]);
    axil_write(ring_reg(ring, RING_BASE_HI), {16'd0, base[47:32]});
    axil_write(ring_reg(ring, RING_COUNT), count);
    axil_write(ring_reg(ring, RING_MODE), 32'h100);
    axil_write(ring_reg(ring, RING_IRQ_MASK), 32'h3);
  endtask

  // Buffers, descriptors, a parameter block and an MSI address that end at the last byte of the
  // 48-bit space must work as anywhere else. Two output buffers whose capacity runs past the top
  // are left open by the specification: they are checked for one status and no write outside
  // their buffer below the top, and their codes are printed.
  task automatic test_edge_address_top();
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    longint unsigned bytes;
    longint unsigned column;
    longint unsigned block = ADDRESS_TOP - 256 - 512;
    engine_enable();
    setup_ring(0, 16);

    // Output 0 ends at the top
    void'(edge_filter(0, edge_keys(256, 20), 0, ADDRESS_TOP - 4096, 4096));
    doorbell(0);
    edge_complete(1);

    // Input column ends at the top, then its trailer answers SLVERR
    bytes = rh_column_bytes(256 + 40, 64, 0, EDGE_ROWS_PER_PAGE);
    column = ADDRESS_TOP - bytes;
    void'(edge_filter(0, edge_keys(256, 40), column, 0, 4096));
    doorbell(0);
    edge_complete(1);
    descriptor = edge_filter(0, edge_keys(256, 40), column, 0, 4096, 1'b0, CODE_BUS_ERROR);
    rh_mem_set_response(ADDRESS_TOP - 64, 0, SLVERR);
    jobs[descriptor].fault_line = ADDRESS_TOP - 64;
    jobs[descriptor].expect_error_address = longint'(ADDRESS_TOP - 64);
    doorbell(0);
    edge_complete(1);
    if (rh_mem_read_u64(descriptor + 24) != ADDRESS_TOP - 64) begin
      error($sformatf("ERROR_ADDRESS %h, expected the last line %h",
                      rh_mem_read_u64(descriptor + 24), ADDRESS_TOP - 64));
    end
    axil_write(ring_reg(0, RING_IRQ_STATUS), 32'h3);

    // Capacity past the top: 4 KB of records, then 2 KB that fit below it
    descriptor = edge_filter(0, edge_keys(256, 8), 0, ADDRESS_TOP - 2048, 4096, 1'b0, -1);
    edge_open[descriptor] = 1'b1;
    doorbell(0);
    edge_complete(1);
    $display("MEASURE edge_address_top 4096 bytes from 2048 below the top: code %0h",
             edge_code(descriptor));
    if (edge_code(descriptor) == CODE_SUCCESS) begin
      error("a job reported SUCCESS with half of its output above the address space");
    end
    descriptor = edge_filter(0, edge_keys(128, 8), 0, ADDRESS_TOP - 2048, 4096, 1'b0, -1);
    edge_open[descriptor] = 1'b1;
    doorbell(0);
    edge_complete(1);
    $display("MEASURE edge_address_top 2048 bytes, capacity 4096 from 2048 below the top: code %0h",
             edge_code(descriptor));

    // A descriptor read fault high in the space stops ring 2 with bits 47:32 in ERROR_ADDR_HI
    edge_ring_at(2, ADDRESS_TOP - 4096, 1);
    rh_mem_set_response(ADDRESS_TOP - 4096, 0, DECERR);
    axil_write(ring_reg(2, RING_CONTROL), 32'h1);
    doorbell(2);
    wait_cycles(1000);
    axil_expect(ring_reg(2, RING_STATUS), 32'h1 << RING_STOPPED, 32'h1 << RING_STOPPED);
    axil_expect(ring_reg(2, RING_ERROR_ADDR_LO), 32'hFFFF_F000);
    axil_expect(ring_reg(2, RING_ERROR_ADDR_HI), 32'h0000_FFFF);
    rh_mem_set_response(ADDRESS_TOP - 4096, 0, OKAY);

    // Ring 3 sends its MSI to the last four bytes of the space
    setup_ring(3, 8);
    u_monitor.set_msi(3, 1'b1, ADDRESS_TOP - 4, 32'hC0DE_0003);
    axil_write(ring_reg(3, RING_MSI_ADDR_LO), 32'hFFFF_FFFC);
    axil_write(ring_reg(3, RING_MSI_ADDR_HI), 32'h0000_FFFF);
    axil_write(ring_reg(3, RING_MSI_DATA), 32'hC0DE_0003);
    axil_write(ring_reg(3, RING_MSI_CONTROL), 32'h1);
    for (int i = 0; i < 2; i++) begin
      int unsigned msis = u_monitor.msi_count[3];
      longint unsigned start;
      void'(edge_filter(3, edge_keys(40 + i, 3), 0, 0, (40 + i) * EDGE_RECORD_BYTES, 1'b1));
      doorbell(3);
      edge_complete(1);
      start = cycle;
      while (u_monitor.msi_count[3] == msis && cycle - start < 2000) @(posedge clk);
      wait_cycles(50);
      if (u_monitor.msi_count[3] != msis + 1) begin
        error($sformatf("job %0d of ring 3 sent %0d MSIs", i, u_monitor.msi_count[3] - msis));
      end
      axil_write(ring_reg(3, RING_IRQ_STATUS), 32'h3);
    end
    axil_write(ring_reg(3, RING_MSI_CONTROL), 32'h0);
    u_monitor.set_msi(3, 1'b0, ADDRESS_TOP - 4, 32'hC0DE_0003);

    // Ring 1's four descriptors end at the top, with the first job's parameter block below
    // them. Six jobs wrap the ring.
    edge_ring_at(1, ADDRESS_TOP - 256, 4);
    axil_write(ring_reg(1, RING_CONTROL), 32'h1);
    for (int i = 0; i < 6; i++) begin
      descriptor = edge_filter(1, edge_keys(40 + i, 3), 0, 0, (40 + i) * EDGE_RECORD_BYTES);
      if (i == 0) begin
        for (int word = 0; word < 64; word++) begin
          rh_param_set_word(block, word, rh_param_word(jobs[descriptor].param, word));
        end
        rh_desc_write(descriptor, rh_mem_read_u64(descriptor + 32), block,
                      rh_mem_read_u64(descriptor + 48), rh_mem_read_u64(descriptor + 56));
        rh_desc_post(descriptor);
        jobs[descriptor].param = block;
      end
      doorbell(1);
      edge_complete(1);
    end

    wait_cycles(500);
    edge_check_single();
    check_jobs_done();
  endtask

  // ==========================================================================
  // EDGE CASES: DISPATCH
  // ==========================================================================
  task automatic run_edge_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 5;
    found = 1'b1;
    case (name)
      "edge_read_fault_end":       fork test_edge_read_fault_end(); join
      "edge_abort_completion":     fork test_edge_abort_completion(); join
      "edge_address_top":          fork test_edge_address_top(); join
      default: found = 1'b0;
    endcase
  endtask

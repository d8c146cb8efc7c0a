  // ==========================================================================
  // RESET HOLD: CONSTANTS AND STATE
  // ==========================================================================
  localparam int unsigned HOLD_SLOTS = 16;
  localparam int unsigned HOLD_MIX_RINGS = 4;
  localparam int unsigned HOLD_MIX_SLOTS = 8;
  localparam int unsigned HOLD_READ_LATENCY = 12;
  localparam int unsigned HOLD_WRITE_LATENCY = 10;
  localparam int unsigned HOLD_FILTER_ROWS = 100;
  localparam int unsigned HOLD_BUILD_ROWS = 60;
  localparam int unsigned HOLD_POLL = 300;           // RESET_BUSY polled with the port still held
  localparam int unsigned HOLD_CLEAR_LIMIT = 4000;   // port released to RESET_BUSY clear
  localparam int unsigned HOLD_MIX_CLEAR_LIMIT = 20_000;
  localparam int unsigned HOLD_SETTLE = 200;         // ring closed with the port free
  localparam int unsigned HOLD_QUIET = 300;          // no input read for this long ends a BUILD
  localparam int unsigned HOLD_MSI_RINGS = 4;
  localparam int unsigned HOLD_MSI_RUN = 2500;       // three small FILTERs run in this time
  localparam int HOLD_MSI_OFFSETS = 5;
  localparam longint unsigned HOLD_JOB_LIMIT = 60_000;
  localparam longint unsigned HOLD_MIX_LIMIT = 300_000;
  localparam longint unsigned HOLD_EVENT_LIMIT = 20_000;  // wait for the moment of a reset
  localparam int unsigned HOLD_REPORTS = 20;         // port failures printed in full

  // Backpressure patterns of the data run
  localparam int HOLD_AW = 0;
  localparam int HOLD_W = 1;
  localparam int HOLD_B = 2;
  localparam int HOLD_AW_W = 3;
  localparam int HOLD_ALL = 4;
  localparam int HOLD_THROTTLE = 5;
  localparam int HOLD_BEHIND = 6;     // another ring's status line held on the port
  localparam int HOLD_PATTERNS = 7;
  localparam int unsigned HOLD_THROTTLE_PERCENT = 15;

  // Ring state of the port check
  localparam int HOLD_OPEN = 0;
  localparam int HOLD_BUSY = 1;       // RESET answered, RESET_BUSY not yet read clear
  localparam int HOLD_CLOSED = 2;     // RESET_BUSY read clear, ENABLE not yet written

  // Write addresses of a ring: the status lines of its postings and its jobs' buffers
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    int unsigned     ring;
    longint unsigned owner;      // descriptor of a job buffer, 0 for a status line
    longint unsigned retired;    // cycle its ring's RESET_BUSY read clear, 0 while in use
  } hold_range_t;

  typedef struct {
    logic [2:0]      id;
    longint unsigned address;
    int              ring;       // -1 for an address of no ring
    int              range;      // -1 for an MSI line
    int unsigned     beats;      // W beats still owed
    longint unsigned accepted;
  } hold_write_t;

  bit              hold_checking = 1'b0;
  hold_range_t     hold_ranges[$];
  bit              hold_known[longint unsigned];      // parameter blocks with their ranges noted
  hold_write_t     hold_writes[$];                    // accepted, in AW order, until their B
  bit              hold_aw_waiting = 1'b0;            // AW presented and not taken last cycle
  bit              hold_w_waiting = 1'b0;
  int              hold_state[NUM_RINGS] = '{default: HOLD_OPEN};
  longint unsigned hold_answer[NUM_RINGS] = '{default: 0};
  longint unsigned hold_clear[NUM_RINGS] = '{default: 0};
  int unsigned     hold_pending_at_answer[NUM_RINGS] = '{default: 0};
  longint unsigned hold_msi_aw[NUM_RINGS] = '{default: 0};  // last MSI address presented
  longint unsigned hold_data_aw[longint unsigned];    // last data write accepted, by job
  longint unsigned hold_data_b[longint unsigned];     // last data write response, by job
  int unsigned     hold_data_bursts[longint unsigned];
  int unsigned     hold_failures = 0;
  int unsigned     hold_resets = 0;
  int unsigned     hold_resets_pending = 0;           // answered with writes of the ring open
  int unsigned     hold_busy_statuses = 0;            // status lines first presented in RESET_BUSY
  int unsigned     hold_busy_msis = 0;

  // AXI4-Lite
  logic [15:0]     hold_lite_write = '0;
  logic [31:0]     hold_lite_data = '0;
  logic [15:0]     hold_lite_read = '0;
  longint unsigned hold_lite_answer = 0;
  int              hold_lag = 0;

  // One status line held on the port while the other addresses pass
  bit              hold_line_on = 1'b0;
  longint unsigned hold_line = 0;
  longint unsigned hold_line_seen = 0;

  // Input reads of one job
  longint unsigned hold_read_low = 0;
  longint unsigned hold_read_high = 0;
  longint unsigned hold_read_first = 0;
  longint unsigned hold_read_last = 0;
  longint unsigned hold_read_lines[8][$];

  int              hold_keys[int];                    // key set by row count
  bit              hold_stop = 1'b0;
  bit              hold_pause = 1'b0;                 // backpressure process leaves every ready high
  int unsigned     hold_irq_clears = 0;
  int unsigned     hold_event_counts[string];         // mixed run resets by kind

  // AWREADY dropped at the next status response of a ring in use
  bit              hold_trap_armed = 1'b0;
  int              hold_trap_ring = -1;
  int              hold_last_status_ring = -1;        // ring of the latest status response
  longint unsigned hold_status_b[NUM_RINGS] = '{default: 0};  // latest status response
  int unsigned     hold_outcomes[string];             // status trials by outcome

  // ==========================================================================
  // RESET HOLD: PORT CHECK
  // ==========================================================================
  function automatic void hold_fail(string text);
    hold_failures++;
    if (hold_failures <= HOLD_REPORTS) error(text);
    else errors++;
  endfunction

  function automatic int hold_lite_ring(logic [15:0] address);
    if (address < RING_BLOCK || address >= RING_BLOCK + RING_STRIDE * NUM_RINGS) return -1;
    return int'((address - RING_BLOCK) / RING_STRIDE);
  endfunction

  function automatic logic [15:0] hold_lite_offset(logic [15:0] address);
    return (address - RING_BLOCK) % RING_STRIDE;
  endfunction

  // Ring of a write address, or -1; range is -1 for an MSI line
  function automatic int hold_ring_of(longint unsigned address, output int range);
    range = -1;
    for (int i = hold_ranges.size() - 1; i >= 0; i--) begin
      if (address >= hold_ranges[i].low && address < hold_ranges[i].high) begin
        range = i;
        return int'(hold_ranges[i].ring);
      end
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (u_monitor.msi_address[r] != 0 && (u_monitor.msi_address[r] & ~64'h3F) == address)
        return r;
    end
    return -1;
  endfunction

  function automatic string hold_kind(int range);
    if (range < 0) return "MSI";
    return hold_ranges[range].owner == 0 ? "status" : "data";
  endfunction

  // True from the cycle after the ring's RESET_BUSY read clear for an address of the ring
  function automatic bit hold_forbidden(int ring, int range);
    if (range >= 0) return hold_ranges[range].retired != 0 && cycle > hold_ranges[range].retired;
    return hold_state[ring] == HOLD_CLOSED && cycle > hold_clear[ring];
  endfunction

  function automatic void hold_reset_answered(int ring);
    int unsigned open = 0;
    foreach (hold_writes[i]) if (hold_writes[i].ring == ring) open++;
    hold_state[ring] = HOLD_BUSY;
    hold_answer[ring] = cycle;
    hold_pending_at_answer[ring] = open;
    hold_resets++;
    if (open != 0) hold_resets_pending++;
  endfunction

  // Every write of the ring presented so far must have had its B
  function automatic void hold_read_clear(int ring);
    hold_state[ring] = HOLD_CLOSED;
    hold_clear[ring] = cycle;
    foreach (hold_writes[i]) begin
      if (hold_writes[i].ring != ring) continue;
      hold_fail($sformatf("ring %0d RESET_BUSY read clear at cycle %0d, %0d cycles after its RESET answer, while its %s write to %h accepted at cycle %0d has no B",
                          ring, cycle, cycle - hold_answer[ring], hold_kind(hold_writes[i].range),
                          hold_writes[i].address, hold_writes[i].accepted));
    end
    if (m_axi_awvalid) begin
      int range;
      int owner = hold_ring_of(longint'(m_axi_awaddr), range);
      if (owner == ring) begin
        hold_fail($sformatf("ring %0d RESET_BUSY read clear at cycle %0d while its %s write address %h is presented",
                            ring, cycle, hold_kind(range), m_axi_awaddr));
      end
    end
    foreach (hold_ranges[i]) begin
      if (hold_ranges[i].ring == ring && hold_ranges[i].retired == 0) hold_ranges[i].retired = cycle;
    end
  endfunction

  function automatic void hold_aw_presented(longint unsigned address);
    int range;
    int ring = hold_ring_of(address, range);
    if (hold_line_on && address == hold_line && hold_line_seen == 0) hold_line_seen = cycle;
    if (ring < 0) begin
      hold_fail($sformatf("write address %h presented at cycle %0d belongs to no ring", address,
                          cycle));
      return;
    end
    if (hold_forbidden(ring, range)) begin
      hold_fail($sformatf("ring %0d %s write address %h presented at cycle %0d, %0d cycles after its RESET_BUSY read clear",
                          ring, hold_kind(range), address, cycle,
                          cycle - (range >= 0 ? hold_ranges[range].retired : hold_clear[ring])));
    end
    if (range < 0) hold_msi_aw[ring] = cycle;
    if (hold_state[ring] != HOLD_BUSY) return;
    if (range < 0) begin
      hold_busy_msis++;
    end else if (hold_ranges[range].owner == 0) begin
      // Only a job whose data writes all had their responses at the answer may write its status
      hold_busy_statuses++;
      if (hold_data_b.exists(address) && hold_data_b[address] > hold_answer[ring]) begin
        hold_fail($sformatf("ring %0d status of the job at %h presented at cycle %0d, and its data write had its response at cycle %0d after the RESET answer at %0d",
                            ring, address, cycle, hold_data_b[address], hold_answer[ring]));
      end else if (hold_data_aw.exists(address) && hold_data_aw[address] > hold_answer[ring]) begin
        hold_fail($sformatf("ring %0d status of the job at %h presented at cycle %0d, and its data write was accepted at cycle %0d after the RESET answer at %0d",
                            ring, address, cycle, hold_data_aw[address], hold_answer[ring]));
      end
    end
  endfunction

  function automatic void hold_aw_accepted(logic [2:0] id, longint unsigned address,
                                           int unsigned beats);
    hold_write_t item;
    int range;
    item.id = id;
    item.address = address;
    item.ring = hold_ring_of(address, range);
    item.range = range;
    item.beats = beats;
    item.accepted = cycle;
    hold_writes.push_back(item);
    if (range >= 0 && hold_ranges[range].owner != 0) begin
      automatic longint unsigned owner = hold_ranges[range].owner;
      hold_data_aw[owner] = cycle;
      if (hold_data_bursts.exists(owner)) hold_data_bursts[owner]++;
      else hold_data_bursts[owner] = 1;
    end
  endfunction

  // A W beat belongs to the oldest write address still owed beats, or to the one presented
  function automatic void hold_w_presented();
    int range = -1;
    int ring = -1;
    longint unsigned address = 0;
    foreach (hold_writes[i]) begin
      if (hold_writes[i].beats != 0) begin
        ring = hold_writes[i].ring;
        range = hold_writes[i].range;
        address = hold_writes[i].address;
        break;
      end
    end
    if (ring < 0 && m_axi_awvalid) begin
      address = longint'(m_axi_awaddr);
      ring = hold_ring_of(address, range);
    end
    if (ring >= 0 && hold_forbidden(ring, range)) begin
      hold_fail($sformatf("ring %0d W beat of its %s write to %h presented at cycle %0d after its RESET_BUSY read clear",
                          ring, hold_kind(range), address, cycle));
    end
  endfunction

  function automatic void hold_b_taken(logic [2:0] id);
    foreach (hold_writes[i]) begin
      if (hold_writes[i].id != id) continue;
      if (hold_writes[i].range >= 0 && hold_ranges[hold_writes[i].range].owner != 0) begin
        hold_data_b[hold_ranges[hold_writes[i].range].owner] = cycle;
      end else if (hold_writes[i].range >= 0 && hold_state[hold_writes[i].ring] == HOLD_OPEN) begin
        hold_last_status_ring = hold_writes[i].ring;
        hold_status_b[hold_writes[i].ring] = cycle;
        if (hold_trap_armed) begin
          u_mem.awready_percent = 0;
          hold_trap_armed = 1'b0;
          hold_trap_ring = hold_writes[i].ring;
        end
      end
      hold_writes.delete(i);
      return;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_writes.delete();
      foreach (hold_read_lines[i]) hold_read_lines[i].delete();
      hold_aw_waiting = 1'b0;
      hold_w_waiting = 1'b0;
    end else if (hold_checking) begin
      // AXI4-Lite: RESET answers, ENABLE writes and RESET_BUSY reads
      if (s_axil_rvalid && s_axil_rready) begin
        automatic int ring = hold_lite_ring(hold_lite_read);
        if (ring >= 0 && hold_lite_offset(hold_lite_read) == RING_STATUS &&
            !s_axil_rdata[RING_RESET_BUSY] && hold_state[ring] == HOLD_BUSY) begin
          hold_read_clear(ring);
        end
      end
      if (s_axil_arvalid && s_axil_arready) hold_lite_read = s_axil_araddr;
      if (s_axil_bvalid && s_axil_bready) begin
        automatic int ring = hold_lite_ring(hold_lite_write);
        hold_lite_answer = cycle;
        if (ring >= 0 && hold_lite_offset(hold_lite_write) == RING_CONTROL) begin
          if (hold_lite_data[RING_RESET]) begin
            if (hold_state[ring] != HOLD_BUSY) hold_reset_answered(ring);
          end else if (hold_lite_data[RING_ENABLE] && hold_state[ring] == HOLD_CLOSED) begin
            hold_state[ring] = HOLD_OPEN;
          end
        end
      end
      if (s_axil_awvalid && s_axil_awready) hold_lite_write = s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) hold_lite_data = s_axil_wdata;

      // Write channels
      if (m_axi_awvalid && !hold_aw_waiting) hold_aw_presented(longint'(m_axi_awaddr));
      if (m_axi_awvalid && m_axi_awready) begin
        hold_aw_accepted(m_axi_awid, longint'(m_axi_awaddr), int'(m_axi_awlen) + 1);
      end
      hold_aw_waiting = m_axi_awvalid && !m_axi_awready;
      if (m_axi_wvalid && !hold_w_waiting) hold_w_presented();
      if (m_axi_wvalid && m_axi_wready) begin
        foreach (hold_writes[i]) begin
          if (hold_writes[i].beats != 0) begin
            hold_writes[i].beats--;
            break;
          end
        end
      end
      hold_w_waiting = m_axi_wvalid && !m_axi_wready;
      if (m_axi_bvalid && m_axi_bready) hold_b_taken(m_axi_bid);

      // Input lines of the watched job
      if (m_axi_arvalid && m_axi_arready) begin
        for (int beat = 0; beat <= int'(m_axi_arlen); beat++) begin
          hold_read_lines[m_axi_arid].push_back(longint'(m_axi_araddr) + 64 * beat);
        end
      end
      if (m_axi_rvalid && m_axi_rready && hold_read_lines[m_axi_rid].size() != 0) begin
        automatic longint unsigned line = hold_read_lines[m_axi_rid].pop_front();
        if (line >= hold_read_low && line < hold_read_high) begin
          if (hold_read_first == 0) hold_read_first = cycle;
          hold_read_last = cycle;
        end
      end
    end
  end

  // Holds AWREADY low while the held line is presented and gives every other address one
  // cycle of AWREADY. Set between edges, so that the memory model sees it at the next edge.
  always @(negedge clk) begin
    if (hold_line_on) begin
      if (m_axi_awvalid && !m_axi_awready && longint'(m_axi_awaddr) != hold_line) begin
        u_mem.awready_percent = 100;
      end else begin
        u_mem.awready_percent = 0;
      end
    end
  end

  // ==========================================================================
  // RESET HOLD: HELPERS
  // ==========================================================================
  function automatic void hold_add_range(longint unsigned low, longint unsigned bytes,
                                         int unsigned ring, longint unsigned owner);
    /*verilator no_inline_task*/
    hold_range_t range;
    if (bytes == 0) return;
    range.low = low;
    range.high = low + ((bytes + 63) & ~64'h3F);
    range.ring = ring;
    range.owner = owner;
    range.retired = 0;
    hold_ranges.push_back(range);
  endfunction

  // Notes the status line and the output, null and scratch buffers of every new posting
  function automatic void hold_note_jobs();
    /*verilator no_inline_task*/
    foreach (jobs[descriptor]) begin
      longint unsigned param = jobs[descriptor].param;
      int unsigned ring = jobs[descriptor].ring;
      if (jobs[descriptor].checked || jobs[descriptor].revoked || hold_known.exists(param)) continue;
      hold_known[param] = 1'b1;
      hold_data_aw.delete(descriptor);
      hold_data_b.delete(descriptor);
      hold_data_bursts.delete(descriptor);
      hold_add_range(descriptor, 64, ring, 0);
      hold_add_range(jobs[descriptor].output_address, rh_param_word(param, 21), ring, descriptor);
      for (int word = 22; word < 28; word += 2) begin
        hold_add_range(rh_param_word(param, word), rh_param_word(param, word + 1), ring,
                       descriptor);
      end
    end
  endfunction

  function automatic void hold_memory();
    /*verilator no_inline_task*/
    u_mem.read_latency = HOLD_READ_LATENCY;
    u_mem.write_latency = HOLD_WRITE_LATENCY;
    u_mem.set_backpressure(100);
    u_mem.reorder = 1'b0;
  endfunction

  function automatic void hold_release();
    /*verilator no_inline_task*/
    hold_line_on = 1'b0;
    u_mem.awready_percent = 100;
    u_mem.wready_percent = 100;
    u_mem.bvalid_percent = 100;
  endfunction

  function automatic void hold_watch_reads(longint unsigned descriptor);
    /*verilator no_inline_task*/
    longint unsigned param = jobs[descriptor].param;
    hold_read_low = rh_param_word(param, 4);
    hold_read_high = hold_read_low + rh_param_word(param, 5);
    hold_read_first = 0;
    hold_read_last = 0;
  endfunction

  // FILTER of a record stream, about half selected, bitmap in output 1. Buffers start on a
  // 4 KB page, so that every trial of a sweep moves the same bytes at the same cycles.
  function automatic longint unsigned hold_filter(int unsigned ring, int unsigned rows);
    /*verilator no_inline_task*/
    side_t side;
    op_job_t job;
    if (!hold_keys.exists(rows)) hold_keys[rows] = domain_keys(rows, 1000, 0);
    heap_next = (heap_next + 4095) & ~64'hFFF;
    side = side_default(hold_keys[rows]);
    side.records = 1'b1;
    side.record_nulls = 1'b0;
    side.rowid_base = 64'h0400_0000;
    job = op_job_default(side);
    job.opcode = OP_FILTER;
    job.bitmap = 1'b1;
    job.predicate[0] = predicate_new(COLUMN_KEY0, PREDICATE_RANGE, 0, 499);
    return post_op(ring, job, '{0, 0, 0}, CODE_SUCCESS);
  endfunction

  // BUILD with NEW, which writes nothing but its status
  function automatic longint unsigned hold_build(int unsigned ring);
    /*verilator no_inline_task*/
    if (!hold_keys.exists(-1)) hold_keys[-1] = domain_keys(HOLD_BUILD_ROWS, 40, 64'h7000);
    heap_next = (heap_next + 4095) & ~64'hFFF;
    return post_build(ring, side_default(hold_keys[-1]), 64'h0B0D, 1'b1, 1'b0, CODE_SUCCESS);
  endfunction

  function automatic longint unsigned hold_partition(int unsigned ring, int unsigned rows);
    /*verilator no_inline_task*/
    return post_partition(ring, part_side(rows, 64, 1'b0, 1'b1, 1'b0), 4 + next_random() % 3,
                          next_random() % 20, next_random64(), 1'b0, CODE_SUCCESS);
  endfunction

  task automatic hold_answer_now(output longint unsigned answer);
    /*verilator no_inline_task*/
    @(negedge clk);
    answer = hold_lite_answer;
  endtask

  task automatic hold_doorbell(int unsigned ring, output longint unsigned answer);
    /*verilator no_inline_task*/
    doorbell(ring);
    hold_answer_now(answer);
  endtask

  task automatic hold_learn_lag();
    /*verilator no_inline_task*/
    longint unsigned answer;
    longint unsigned start;
    wait_cycles(1);
    start = cycle;
    axil_write(ring_reg(NUM_RINGS - 1, RING_COALESCE), 32'h0);
    hold_answer_now(answer);
    hold_lag = int'(answer - start);
  endtask

  // Writes a register so that its answer lands at cycle target
  task automatic hold_write_at(longint unsigned target, logic [15:0] address, logic [31:0] data,
                               output longint unsigned answer);
    /*verilator no_inline_task*/
    longint unsigned start = target - longint'(hold_lag);
    if (cycle > start) error($sformatf("write to %h cannot start by cycle %0d", address, start));
    while (cycle < start) @(posedge clk);
    start = cycle;
    axil_write(address, data);
    hold_answer_now(answer);
    hold_lag = int'(answer - start);
  endtask

  task automatic hold_reset(int unsigned ring, output longint unsigned answer);
    /*verilator no_inline_task*/
    axil_write(ring_reg(ring, RING_CONTROL), 32'h4);
    hold_answer_now(answer);
  endtask

  // Reads RESET_BUSY until it reads clear or limit cycles have passed
  task automatic hold_poll(int unsigned ring, longint unsigned limit, output bit cleared);
    /*verilator no_inline_task*/
    logic [31:0] status;
    longint unsigned start = cycle;
    cleared = 1'b0;
    while (!cleared && cycle - start < limit) begin
      axil_read(ring_reg(ring, RING_STATUS), status);
      cleared = !status[RING_RESET_BUSY];
    end
  endtask

  task automatic hold_dump(string what);
    /*verilator no_inline_task*/
    note($sformatf("%s: %0d reads and %0d writes outstanding at the memory, %0d writes tracked",
                   what, u_mem.reads_outstanding, u_mem.outstanding_writes(), hold_writes.size()));
    foreach (hold_writes[i]) begin
      note($sformatf("  ring %0d %s write to %h on ID %0d accepted at %0d, %0d beats owed",
                     hold_writes[i].ring, hold_kind(hold_writes[i].range), hold_writes[i].address,
                     hold_writes[i].id, hold_writes[i].accepted, hold_writes[i].beats));
    end
    dump_rings();
  endtask

  // RESET_BUSY must clear once the port is free
  task automatic hold_expect_clear(int unsigned ring, longint unsigned limit);
    /*verilator no_inline_task*/
    bit cleared;
    longint unsigned start = cycle;
    hold_poll(ring, limit, cleared);
    if (!cleared) begin
      error($sformatf("ring %0d RESET_BUSY still set %0d cycles after the write channels were released",
                      ring, cycle - start));
      hold_dump("ring reset hung");
      finish_test();
    end
  endtask

  function automatic void hold_check_completions();
    /*verilator no_inline_task*/
    bit any = 1'b0;
    while (completion_cursor < u_monitor.completions.size()) begin
      longint unsigned address = u_monitor.completions[completion_cursor].address;
      int unsigned ring = u_monitor.completions[completion_cursor].ring;
      logic [1:0] resp = u_monitor.completions[completion_cursor].resp;
      completion_cursor++;
      if (resp != OKAY) begin
        error($sformatf("status write to %h answered %0d", address, resp));
        continue;
      end
      ring_good[ring]++;
      check_job(address);
      any = 1'b1;
    end
    if (any) begin
      verify_op_jobs();
      sort_check_done();
    end
  endfunction

  function automatic int unsigned hold_ring_pending(int unsigned ring);
    /*verilator no_inline_task*/
    int unsigned total = 0;
    foreach (jobs[descriptor]) begin
      if (jobs[descriptor].ring == ring && !jobs[descriptor].checked && !jobs[descriptor].revoked)
        total++;
    end
    return total;
  endfunction

  // Waits until the listed rings have every posting checked
  task automatic hold_wait_rings(int unsigned rings[$], longint unsigned limit);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    int unsigned left;
    do begin
      hold_check_completions();
      left = 0;
      foreach (rings[i]) left += hold_ring_pending(rings[i]);
      if (left != 0) wait_cycles(32);
      if (cycle - start > limit) begin
        error($sformatf("%0d jobs of rings %p still pending after %0d cycles", left, rings, limit));
        hold_dump("other rings");
        finish_test();
      end
    end while (left != 0);
  endtask

  task automatic hold_wait_seen(string what, longint unsigned limit);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (hold_line_seen == 0 && cycle - start < limit) @(posedge clk);
    if (hold_line_seen == 0) begin
      error($sformatf("%s: the status line %h was never presented", what, hold_line));
      hold_dump(what);
      finish_test();
    end
  endtask

  // Software takes the ring back once RESET_BUSY is clear, and sets it up anew at a new base
  task automatic hold_renew_ring(int unsigned ring, int unsigned count, bit chain = 1'b0);
    /*verilator no_inline_task*/
    hold_check_completions();
    revoke(8'(1 << ring), 1'b1);
    forget_revoked();
    rh_model_ring_reset(ring);
    setup_ring(ring, count, chain);
  endtask

  // ==========================================================================
  // STATUS WRITE HELD BY THE PORT
  // ==========================================================================
  // With holder -1, ring 0 runs a FILTER whose status line is held on the port, and the
  // anchor is that line's first presentation. With holder 0 or 1, a FILTER on the holder ring
  // has its status line held first, then ring 0 runs a BUILD whose status waits inside the
  // engine behind it, and the anchor is the BUILD's last input beat. RESET of ring 0 is
  // answered offset cycles from the anchor, as measured without RESET, and RESET_BUSY is polled
  // with the line still held before the port is released. Times are from the doorbell answer.
  task automatic hold_status_trial(int holder, bit with_reset, int offset, int delta,
                                   output int anchor_at, output int answer_at, output int gap,
                                   output string outcome);
    /*verilator no_inline_task*/
    longint unsigned target;
    longint unsigned first = 0;
    longint unsigned bell;
    longint unsigned answer = 0;
    longint unsigned waiting[$];
    longint unsigned start;
    bit cleared_held = 1'b0;
    bit presented;
    bit settled;
    logic [31:0] flags;

    hold_line_seen = 0;
    hold_read_low = 0;
    hold_read_high = 0;
    if (holder < 0) begin
      target = hold_filter(0, HOLD_FILTER_ROWS);
      hold_line = target;
      hold_line_on = 1'b1;
      hold_note_jobs();
      hold_doorbell(0, bell);
    end else begin
      first = hold_filter(holder, HOLD_FILTER_ROWS);
      hold_line = first;
      hold_line_on = 1'b1;
      hold_note_jobs();
      doorbell(holder);
      hold_wait_seen("holder FILTER", HOLD_JOB_LIMIT);
      target = hold_build(0);
      hold_note_jobs();
      hold_watch_reads(target);
      hold_doorbell(0, bell);
    end

    if (with_reset) begin
      hold_write_at(bell + longint'(delta + offset), ring_reg(0, RING_CONTROL), 32'h4, answer);
      hold_poll(0, HOLD_POLL, cleared_held);
    end else if (holder < 0) begin
      hold_wait_seen("FILTER", HOLD_JOB_LIMIT);
      wait_cycles(50);
    end else begin
      start = cycle;
      while ((hold_read_last == 0 || cycle - hold_read_last < HOLD_QUIET) &&
             cycle - start < HOLD_JOB_LIMIT) @(posedge clk);
    end
    @(negedge clk);
    if (holder < 0) anchor_at = hold_line_seen == 0 ? -1 : int'(hold_line_seen - bell);
    else anchor_at = hold_read_last == 0 ? -1 : int'(hold_read_last - bell);
    answer_at = with_reset ? int'(answer - bell) : -1;
    gap = -1;
    if (holder < 0 && hold_line_seen != 0 && hold_data_b.exists(target)) begin
      gap = int'(hold_line_seen - hold_data_b[target]);
    end
    presented = hold_line_seen != 0 && hold_line_seen <= answer;
    settled = holder >= 0 ? hold_read_last != 0 && hold_read_last < answer :
        hold_data_b.exists(target) && hold_data_b[target] <= answer;

    // Port released, then the ring reset must end
    hold_release();
    if (with_reset) begin
      hold_expect_clear(0, HOLD_CLEAR_LIMIT);
      wait_cycles(HOLD_SETTLE);
    end
    if (first != 0 && (holder != 0 || !with_reset)) waiting.push_back(first);
    if (!with_reset) waiting.push_back(target);
    begin
      bit done;
      hold_wait_done(waiting, HOLD_JOB_LIMIT, done);
      if (!done) begin
        error("a job that the ring reset does not touch never completed");
        hold_dump("status trial");
        finish_test();
      end
    end
    hold_check_completions();

    if (with_reset) begin
      // A status line on the port at the answer cannot be withdrawn
      if (presented && !status_done(hold_line)) begin
        error($sformatf("the status line %h presented at cycle %0d before the RESET answer at %0d was never written",
                        hold_line, hold_line_seen, answer));
      end
      axil_read(ring_reg(0, RING_IRQ_STATUS), flags);
      if (flags != 0) begin
        error($sformatf("RESET answered %0d cycles from the anchor: ring 0 IRQ_STATUS %h after RESET_BUSY cleared",
                        answer_at - anchor_at, flags));
      end
      if (hold_msi_aw[0] > answer) begin
        error($sformatf("RESET answered %0d cycles from the anchor: ring 0 sent an MSI %0d cycles after the answer, with no status response before it",
                        answer_at - anchor_at, hold_msi_aw[0] - answer));
      end
      if (holder >= 0) outcome = settled ? "input read" : "input open";
      else if (presented) outcome = "status on the port";
      else outcome = settled ? "status inside" : "data writes open";
      if (holder < 0) outcome = {outcome, ", no holder"};
      else outcome = {outcome, $sformatf(", holder ring %0d", holder)};
      if (cleared_held) outcome = {outcome, ", RESET_BUSY cleared while held"};
      else outcome = {outcome, ", RESET_BUSY set while held"};
      if (status_done(target)) outcome = {outcome, ", status written"};
      else outcome = {outcome, ", status dropped"};
    end else begin
      outcome = "no RESET";
      hold_reset(0, answer);
      hold_expect_clear(0, HOLD_CLEAR_LIMIT);
    end
    hold_renew_ring(0, HOLD_SLOTS);
    if (holder == 1) axil_write(ring_reg(1, RING_IRQ_STATUS), 32'h3);
  endtask

  // Waits until every listed job has its status response
  task automatic hold_wait_done(longint unsigned descriptors[$], longint unsigned limit,
                                      output bit done);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    done = 1'b0;
    while (!done && cycle - start < limit) begin
      done = 1'b1;
      foreach (descriptors[i]) if (!status_done(descriptors[i])) done = 1'b0;
      if (!done) @(posedge clk);
    end
  endtask

  // Two trials without RESET give the anchor (the first job after setup starts late), then
  // the sweep. With holder -1 the offsets run from three cycles before the last data response
  // to three after the status line is presented, and are tried twice to reach each one.
  task automatic hold_status_sweep(int holder);
    /*verilator no_inline_task*/
    int delta;
    int anchor_at;
    int answer_at;
    int gap;
    int reference_gap = 0;
    string outcome;
    bit reached[int];
    int targets[$];
    for (int i = 0; i < 2; i++) begin
      hold_status_trial(holder, 1'b0, 0, 0, delta, answer_at, gap, outcome);
      if (gap > 0) reference_gap = gap;
    end
    if (delta < 0) begin
      error($sformatf("holder %0d: the anchor was never seen without RESET", holder));
      return;
    end
    $display("MEASURE reset_hold_status holder %0d anchor %0d cycles after the doorbell answer",
             holder, delta);
    if (holder < 0) begin
      $display("MEASURE reset_hold_status status line %0d cycles after the last data response",
               reference_gap);
    end
    if (holder < 0) begin
      for (int offset = -reference_gap - 3; offset <= 3; offset++) targets.push_back(offset);
    end else begin
      targets = {-4, 0, 2, 8, 16, 32, 48, 64, 80, 96, 128};
    end
    for (int pass = 0; pass < (holder < 0 ? 2 : 1) && targets.size() != 0; pass++) begin
      int missed[$];
      foreach (targets[i]) begin
        int achieved;
        hold_status_trial(holder, 1'b1, targets[i], delta, anchor_at, answer_at, gap, outcome);
        achieved = answer_at - (anchor_at >= 0 ? anchor_at : delta);
        reached[achieved] = 1'b1;
        if (hold_outcomes.exists(outcome)) hold_outcomes[outcome]++;
        else hold_outcomes[outcome] = 1;
        $display("MEASURE reset_hold_status holder %0d target %0d answered %0d from the anchor: %s",
                 holder, targets[i], achieved, outcome);
        if (anchor_at >= 0) delta = anchor_at;
      end
      foreach (targets[i]) if (!reached.exists(targets[i])) missed.push_back(targets[i]);
      targets = missed;
    end
    if (holder < 0 && targets.size() != 0) begin
      error($sformatf("no RESET was answered at offsets %p from the status line", targets));
    end
  endtask

  // FILTER that selects no row and has no bitmap, so it writes nothing but its status
  function automatic longint unsigned hold_empty_filter(int unsigned ring);
    /*verilator no_inline_task*/
    side_t side;
    op_job_t job;
    if (!hold_keys.exists(HOLD_FILTER_ROWS)) begin
      hold_keys[HOLD_FILTER_ROWS] = domain_keys(HOLD_FILTER_ROWS, 1000, 0);
    end
    heap_next = (heap_next + 4095) & ~64'hFFF;
    side = side_default(hold_keys[HOLD_FILTER_ROWS]);
    side.records = 1'b1;
    side.record_nulls = 1'b0;
    side.rowid_base = 64'h0500_0000;
    job = op_job_default(side);
    job.opcode = OP_FILTER;
    job.bitmap = 1'b0;
    job.predicate[0] = predicate_new(COLUMN_KEY0, PREDICATE_RANGE, 5000, 6000);
    return post_op(ring, job, '{0, 0, 0}, CODE_SUCCESS);
  endfunction

  // The FILTER of the last ring has its status line held while the FILTERs of the other rings,
  // which write only their status, end behind it. The status lines are then let through with B
  // held, and the B responses are released with AWREADY dropped at the first, so that the MSIs
  // of every ring meet on their way to the port. RESET of the victim ring is written offset
  // cycles after the last status response.
  task automatic hold_msi_trial(int unsigned victim, int offset, output string outcome);
    /*verilator no_inline_task*/
    longint unsigned waiting[$];
    longint unsigned answer;
    longint unsigned last_b = 0;
    longint unsigned start;
    longint unsigned previous[HOLD_MSI_RINGS];
    int unsigned holder = HOLD_MSI_RINGS - 1;
    bit cleared_held;
    bit done;
    int unsigned seen;
    hold_line_seen = 0;
    waiting.push_back(hold_filter(holder, HOLD_FILTER_ROWS));
    hold_line = waiting[0];
    hold_line_on = 1'b1;
    hold_note_jobs();
    doorbell(holder);
    hold_wait_seen("holder FILTER", HOLD_JOB_LIMIT);
    for (int unsigned ring = 0; ring < holder; ring++) waiting.push_back(hold_empty_filter(ring));
    hold_note_jobs();
    for (int unsigned ring = 0; ring < holder; ring++) doorbell(ring);
    wait_cycles(HOLD_MSI_RUN);

    // Every status line out, the responses held. The last FILTER may only run now, because the
    // engine holds a limited number of finished jobs' statuses.
    u_mem.bvalid_percent = 0;
    hold_line_on = 1'b0;
    u_mem.awready_percent = 100;
    start = cycle;
    do begin
      wait_cycles(10);
      seen = 0;
      foreach (waiting[i]) if (u_monitor.descriptors[waiting[i]].status_issued) seen++;
    end while (seen < waiting.size() && cycle - start < HOLD_CLEAR_LIMIT);
    wait_cycles(20);
    for (int r = 0; r < HOLD_MSI_RINGS; r++) previous[r] = hold_status_b[r];
    hold_trap_ring = -1;
    hold_trap_armed = 1'b1;
    u_mem.bvalid_percent = 100;
    start = cycle;
    do begin
      @(negedge clk);
      seen = 0;
      for (int r = 0; r < HOLD_MSI_RINGS; r++) if (hold_status_b[r] != previous[r]) seen++;
    end while (seen < HOLD_MSI_RINGS && cycle - start < HOLD_CLEAR_LIMIT);
    hold_trap_armed = 1'b0;
    if (seen < HOLD_MSI_RINGS) begin
      error($sformatf("%0d of the %0d status writes of the MSI trial had a response", seen,
                      HOLD_MSI_RINGS));
      hold_dump("MSI trial");
      finish_test();
    end
    for (int r = 0; r < HOLD_MSI_RINGS; r++) if (hold_status_b[r] > last_b) last_b = hold_status_b[r];
    wait_cycles(offset);
    hold_reset(victim, answer);
    hold_poll(victim, HOLD_POLL, cleared_held);
    hold_release();
    hold_expect_clear(victim, HOLD_CLEAR_LIMIT);
    wait_cycles(HOLD_SETTLE);
    hold_wait_done(waiting, HOLD_JOB_LIMIT, done);
    if (!done) error("a status write of the MSI trial never completed");
    hold_check_completions();

    outcome = $sformatf("answered %0d cycles after the last status response", answer - last_b);
    if (cleared_held) outcome = {outcome, ", RESET_BUSY cleared while held"};
    else outcome = {outcome, ", RESET_BUSY set while held"};
    if (hold_msi_aw[victim] > answer) begin
      outcome = {outcome, $sformatf(", ring %0d MSI presented after the answer", victim)};
    end
    hold_renew_ring(victim, HOLD_SLOTS);
    for (int r = 0; r < HOLD_MSI_RINGS; r++) begin
      if (r != victim) axil_write(ring_reg(r, RING_IRQ_STATUS), 32'h3);
    end
  endtask

  task automatic test_reset_hold_msi();
    /*verilator no_inline_task*/
    hold_memory();
    hold_checking = 1'b1;
    engine_enable();
    for (int unsigned ring = 0; ring < HOLD_MSI_RINGS; ring++) begin
      setup_ring(ring, HOLD_SLOTS);
      setup_msi(ring);
    end
    for (int unsigned victim = 0; victim < HOLD_MSI_RINGS; victim++) begin
      for (int offset = 0; offset <= HOLD_MSI_OFFSETS; offset++) begin
        string outcome;
        hold_msi_trial(victim, offset, outcome);
        $display("MEASURE reset_hold_msi ring %0d reset, offset %0d: %s", victim, offset,
                 outcome);
      end
    end
    $display("MEASURE reset_hold_msi ring resets %0d, MSIs presented in RESET_BUSY %0d, port failures %0d",
             hold_resets, hold_busy_msis, hold_failures);
    check_jobs_done();
  endtask

  task automatic test_reset_hold_status();
    /*verilator no_inline_task*/
    int unsigned held_inside = 0;
    hold_memory();
    hold_checking = 1'b1;
    engine_enable();
    setup_ring(0, HOLD_SLOTS);
    setup_ring(1, HOLD_SLOTS);
    setup_msi(0);
    setup_msi(1);
    hold_learn_lag();
    hold_status_sweep(-1);
    hold_status_sweep(1);
    hold_status_sweep(0);
    foreach (hold_outcomes[outcome]) begin
      $display("MEASURE reset_hold_status %0d trials: %s", hold_outcomes[outcome], outcome);
      if (outcome.substr(0, 12) == "status inside" || outcome.substr(0, 9) == "input read")
        held_inside += hold_outcomes[outcome];
    end
    $display("MEASURE reset_hold_status ring resets %0d, status lines presented in RESET_BUSY %0d, port failures %0d",
             hold_resets, hold_busy_statuses, hold_failures);
    if (held_inside == 0) error("no RESET was answered with a finished job's status inside the engine");
    check_jobs_done();
  endtask

  // ==========================================================================
  // DATA WRITES HELD BY THE PORT
  // ==========================================================================
  function automatic void hold_apply(int pattern);
    /*verilator no_inline_task*/
    case (pattern)
      HOLD_AW:   u_mem.awready_percent = 0;
      HOLD_W:    u_mem.wready_percent = 0;
      HOLD_B:    u_mem.bvalid_percent = 0;
      HOLD_AW_W: begin
        u_mem.awready_percent = 0;
        u_mem.wready_percent = 0;
      end
      HOLD_ALL: begin
        u_mem.awready_percent = 0;
        u_mem.wready_percent = 0;
        u_mem.bvalid_percent = 0;
      end
      HOLD_THROTTLE: begin
        u_mem.awready_percent = HOLD_THROTTLE_PERCENT;
        u_mem.wready_percent = HOLD_THROTTLE_PERCENT;
        u_mem.bvalid_percent = HOLD_THROTTLE_PERCENT;
      end
      default: ;
    endcase
  endfunction

  function automatic string hold_pattern_name(int pattern);
    /*verilator no_inline_task*/
    case (pattern)
      HOLD_AW:       return "AWREADY low";
      HOLD_W:        return "WREADY low";
      HOLD_B:        return "B held";
      HOLD_AW_W:     return "AWREADY and WREADY low";
      HOLD_ALL:      return "AWREADY, WREADY low and B held";
      HOLD_THROTTLE: return "AW, W and B at 15%";
      default:       return "behind a held status line";
    endcase
  endfunction

  task automatic hold_other_jobs(int unsigned rings[$]);
    /*verilator no_inline_task*/
    foreach (rings[i]) begin
      if (next_random() % 2) void'(mix_filter(rings[i], 1'b0));
      else void'(mix_partition(rings[i], 1'b0));
    end
    hold_note_jobs();
    foreach (rings[i]) doorbell(rings[i]);
  endtask

  // One FILTER or PARTITION of the victim ring writes its output. After its burst-th data
  // write address (or, behind a held status line, its first input beat) the pattern is
  // applied, and RESET is answered wait cycles later. RESET_BUSY is polled with the port still
  // held, then released, and the two other rings must complete their jobs.
  task automatic hold_data_trial(int trial, int pattern, ref int unsigned with_open);
    /*verilator no_inline_task*/
    int unsigned victim = trial % 3;
    int unsigned others[$] = {(victim + 1) % 3, (victim + 2) % 3};
    int unsigned burst = 1 + next_random() % 6;
    int unsigned wait_for = next_random() % 64;
    longint unsigned job;
    longint unsigned holder_job = 0;
    longint unsigned answer;
    longint unsigned released;
    longint unsigned start;
    int unsigned bursts_before;
    bit cleared_held;
    bit partition = (trial / 3) % 2;
    string kind = partition ? "PARTITION" : "FILTER";
    string busy = "set";
    string status = "dropped";

    if (pattern == HOLD_BEHIND) begin
      hold_line_seen = 0;
      holder_job = hold_filter(others[0], HOLD_FILTER_ROWS);
      hold_line = holder_job;
      hold_line_on = 1'b1;
      hold_note_jobs();
      doorbell(others[0]);
      hold_wait_seen("holder FILTER", HOLD_JOB_LIMIT);
    end
    job = partition ? hold_partition(victim, 1000 + next_random() % 1000)
                    : hold_filter(victim, 2000 + 100 * (next_random() % 10));
    hold_note_jobs();
    hold_watch_reads(job);
    doorbell(victim);

    // Behind a held status line the other rings wait, because a job of theirs that ran first
    // would keep the victim from starting until the line is released
    if (pattern != HOLD_BEHIND) hold_other_jobs(others);

    start = cycle;
    if (pattern == HOLD_BEHIND) begin
      while (hold_read_first == 0 && cycle - start < HOLD_JOB_LIMIT) @(posedge clk);
      wait_cycles(wait_for);
    end else begin
      while (!(hold_data_bursts.exists(job) && hold_data_bursts[job] >= burst) &&
             !status_done(job) && cycle - start < HOLD_JOB_LIMIT) @(posedge clk);
      hold_apply(pattern);
      wait_cycles(wait_for);
    end
    if (cycle - start >= HOLD_JOB_LIMIT) begin
      error($sformatf("trial %0d: the %s on ring %0d never reached the point of its ring reset",
                      trial, kind, victim));
      hold_dump("data trial");
      finish_test();
    end
    bursts_before = hold_data_bursts.exists(job) ? hold_data_bursts[job] : 0;
    hold_reset(victim, answer);
    if (hold_pending_at_answer[victim] != 0) with_open++;
    hold_poll(victim, HOLD_POLL, cleared_held);

    hold_release();
    released = cycle;
    hold_expect_clear(victim, HOLD_CLEAR_LIMIT);
    if (cleared_held) busy = "cleared";
    if (status_done(job)) status = "written";
    $display("MEASURE reset_hold_data trial %0d ring %0d %s, %s after %0d data bursts and %0d cycles: %0d writes open at the answer, RESET_BUSY %s while held, clear %0d cycles after release, status %s",
             trial, victim, kind, hold_pattern_name(pattern), bursts_before, wait_for,
             hold_pending_at_answer[victim], busy, cycle - released, status);
    wait_cycles(HOLD_SETTLE);

    if (pattern == HOLD_BEHIND) hold_other_jobs(others);
    hold_wait_rings(others, HOLD_JOB_LIMIT);
    hold_renew_ring(victim, HOLD_SLOTS);
    if (holder_job != 0) axil_write(ring_reg(others[0], RING_IRQ_STATUS), 32'h3);
  endtask

  task automatic test_reset_hold_data();
    /*verilator no_inline_task*/
    int trials = 2 * HOLD_PATTERNS;
    int unsigned with_open = 0;
    void'($value$plusargs("trials=%d", trials));
    u_mem.read_latency = 30;
    u_mem.write_latency = 20;
    u_mem.set_backpressure(100);
    hold_checking = 1'b1;
    engine_enable();
    for (int unsigned ring = 0; ring < 3; ring++) begin
      setup_ring(ring, HOLD_SLOTS);
      setup_msi(ring);
    end
    for (int trial = 0; trial < trials; trial++) hold_data_trial(trial, trial % HOLD_PATTERNS, with_open);
    $display("MEASURE reset_hold_data trials %0d, %0d with writes of the ring open at the answer, port failures %0d",
             trials, with_open, hold_failures);
    if (with_open == 0) error("no ring reset was answered with writes of its ring open");
    check_jobs_done();
  endtask

  // ==========================================================================
  // RANDOM BACKPRESSURE AND RING RESETS
  // ==========================================================================
  function automatic int unsigned hold_pick_percent();
    /*verilator no_inline_task*/
    int unsigned choices[5] = '{100, 100, 60, 20, 0};
    return choices[next_random() % 5];
  endfunction

  // Stretches of 30 to 700 cycles in which AW, W and B each keep a readiness of 100, 60, 20 or
  // 0%, between stretches of 50 to 500 cycles with every ready high. While paused, a reset
  // event owns the readiness.
  task automatic hold_pressure();
    /*verilator no_inline_task*/
    while (!hold_stop) begin
      int unsigned length = 30 + next_random() % 671;
      int unsigned gap = 50 + next_random() % 451;
      if (hold_pause) begin
        @(posedge clk);
        continue;
      end
      u_mem.awready_percent = hold_pick_percent();
      u_mem.wready_percent = hold_pick_percent();
      u_mem.bvalid_percent = hold_pick_percent();
      for (int unsigned i = 0; i < length && !hold_pause && !hold_stop; i++) @(posedge clk);
      if (hold_pause) continue;
      hold_release();
      for (int unsigned i = 0; i < gap && !hold_pause && !hold_stop; i++) @(posedge clk);
    end
  endtask

  // Software that clears the flags of every ring in use, so that each ring keeps sending MSIs
  task automatic hold_irq_handler();
    /*verilator no_inline_task*/
    logic [31:0] summary;
    while (!hold_stop) begin
      wait_cycles(50 + next_random() % 251);
      axil_read(REG_IRQ_SUMMARY, summary);
      for (int unsigned ring = 0; ring < HOLD_MIX_RINGS; ring++) begin
        if (summary[ring] && hold_state[ring] == HOLD_OPEN) begin
          axil_write(ring_reg(ring, RING_IRQ_STATUS), 32'h3);
          hold_irq_clears++;
        end
      end
    end
  endtask

  task automatic hold_checker();
    /*verilator no_inline_task*/
    while (!hold_stop) begin
      hold_check_completions();
      @(posedge clk);
    end
  endtask

  // Joins stay on ring 0, because the model takes the table in completion order
  function automatic void hold_mix_post(int unsigned ring);
    /*verilator no_inline_task*/
    int unsigned pick = next_random() % 4;
    if (ring == 0 && pick < 2) begin
      mix_join(0, 1'b0, 60 + next_random() % 240);
      return;
    end
    case (pick)
      0: void'(mix_sort(ring, 1'b0, 50 + next_random() % 400));
      1: void'(mix_partition(ring, 1'b0, 100 + next_random() % 500));
      default: void'(mix_filter(ring, 1'b0));
    endcase
  endfunction

  task automatic hold_mix_top_up();
    /*verilator no_inline_task*/
    for (int unsigned ring = 0; ring < HOLD_MIX_RINGS; ring++) begin
      if (hold_ring_pending(ring) < 2) hold_mix_post(ring);
    end
    hold_note_jobs();
    for (int unsigned ring = 0; ring < HOLD_MIX_RINGS; ring++) doorbell(ring);
  endtask

  function automatic int unsigned hold_open_writes(int unsigned ring);
    /*verilator no_inline_task*/
    int unsigned total = 0;
    foreach (hold_writes[i]) if (hold_writes[i].ring == int'(ring)) total++;
    return total;
  endfunction

  function automatic void hold_count_event(string kind);
    /*verilator no_inline_task*/
    if (hold_event_counts.exists(kind)) hold_event_counts[kind]++;
    else hold_event_counts[kind] = 1;
  endfunction

  // Once RESET_BUSY reads clear, every ready is held high for a while with the ring still
  // disabled, so that anything of the ring still inside the engine would come out where the
  // port check sees it. Then software takes the ring back and sets it up anew.
  task automatic hold_mix_renew(int unsigned ring, longint unsigned answer, string kind);
    /*verilator no_inline_task*/
    string msi = "";
    hold_pause = 1'b1;
    hold_release();
    wait_cycles(HOLD_SETTLE);
    hold_renew_ring(ring, HOLD_MIX_SLOTS, ring == HOLD_MIX_RINGS - 1);
    axil_write(ring_reg(ring, RING_IRQ_STATUS), 32'h3);
    hold_pause = 1'b0;
    hold_count_event(kind);
    if (hold_msi_aw[ring] > answer) msi = ", MSI presented after the answer";
    note($sformatf("ring %0d reset (%s) answered at %0d with %0d of its writes open%s", ring, kind,
                   answer, hold_pending_at_answer[ring], msi));
  endtask

  // A random ring at a random time, RESET_BUSY polled under the running backpressure
  task automatic hold_mix_reset_any();
    /*verilator no_inline_task*/
    int unsigned ring = next_random() % HOLD_MIX_RINGS;
    longint unsigned answer;
    hold_reset(ring, answer);
    hold_expect_clear(ring, HOLD_MIX_CLEAR_LIMIT);
    hold_mix_renew(ring, answer, "any time");
  endtask

  // A ring with jobs pending, 0 to 31 cycles after a write of that ring is accepted
  task automatic hold_mix_reset_writing();
    /*verilator no_inline_task*/
    int unsigned ring = next_random() % HOLD_MIX_RINGS;
    longint unsigned answer;
    longint unsigned start = cycle;
    for (int i = 0; i < HOLD_MIX_RINGS && hold_ring_pending(ring) == 0; i++) begin
      ring = (ring + 1) % HOLD_MIX_RINGS;
    end
    while (hold_open_writes(ring) == 0 && cycle - start < HOLD_EVENT_LIMIT) @(posedge clk);
    wait_cycles(next_random() % 32);
    hold_reset(ring, answer);
    hold_expect_clear(ring, HOLD_MIX_CLEAR_LIMIT);
    hold_mix_renew(ring, answer, "writes of the ring");
  endtask

  // B responses are held for 200 to 1,200 cycles, so that status writes of several rings
  // gather, then released with AWREADY dropped in the cycle of the first status response.
  // The ring of the latest status response is reset 0 to 15 cycles later, while flags and
  // MSIs of the responses are still on their way inside the engine, and RESET_BUSY is polled
  // with AWREADY low before it is released.
  task automatic hold_mix_reset_status();
    /*verilator no_inline_task*/
    longint unsigned answer;
    longint unsigned start;
    bit cleared_held;
    int ring;
    hold_pause = 1'b1;
    hold_release();
    u_mem.bvalid_percent = 0;
    wait_cycles(200 + next_random() % 1001);
    start = cycle;
    hold_trap_ring = -1;
    hold_trap_armed = 1'b1;
    u_mem.bvalid_percent = 100;
    while (hold_trap_ring < 0 && cycle - start < HOLD_EVENT_LIMIT) @(posedge clk);
    hold_trap_armed = 1'b0;
    if (hold_trap_ring < 0) begin
      hold_pause = 1'b0;
      hold_count_event("no status response to trap");
      return;
    end
    wait_cycles(next_random() % 16);
    ring = hold_last_status_ring >= 0 && hold_state[hold_last_status_ring] == HOLD_OPEN ?
        hold_last_status_ring : hold_trap_ring;
    hold_reset(ring, answer);
    hold_poll(ring, HOLD_POLL, cleared_held);
    hold_release();
    hold_expect_clear(ring, HOLD_MIX_CLEAR_LIMIT);
    if (cleared_held) hold_mix_renew(ring, answer, "after a status response, cleared while held");
    else hold_mix_renew(ring, answer, "after a status response, set while held");
  endtask

  // Four rings (ring 3 in chain mode) with MSIs and coalescing run joins, SORTs, PARTITIONs and
  // FILTERs under random backpressure on AW, W and B, while random rings are reset, set up
  // anew and reposted. Every job that completes must match the model.
  task automatic test_reset_hold_mixed();
    /*verilator no_inline_task*/
    int events = 30;
    int unsigned msis = 0;
    void'($value$plusargs("events=%d", events));
    u_mem.read_latency = 30;
    u_mem.read_latency_spread = 30;
    u_mem.write_latency = 10;
    u_mem.write_latency_spread = 30;
    u_mem.set_backpressure(100);
    hold_checking = 1'b1;
    engine_enable();
    for (int unsigned ring = 0; ring < HOLD_MIX_RINGS; ring++) begin
      setup_ring(ring, HOLD_MIX_SLOTS, ring == HOLD_MIX_RINGS - 1, 1 + next_random() % 3);
      setup_msi(ring);
      axil_write(ring_reg(ring, RING_COALESCE), next_random() % 4 < 2 ? 0 : next_random() % 3);
      axil_write(ring_reg(ring, RING_WATCHDOG), next_random() % 2 ? 32'd1500 : 32'd0);
    end
    fork
      hold_checker();
      hold_pressure();
      hold_irq_handler();
    join_none

    for (int e = 0; e < events; e++) begin
      hold_mix_top_up();
      wait_cycles(300 + next_random() % 1201);
      case (next_random() % 3)
        0: hold_mix_reset_any();
        1: hold_mix_reset_writing();
        default: hold_mix_reset_status();
      endcase
    end

    // Every ready high, every job checked, then each ring runs one more FILTER
    hold_pause = 1'b1;
    hold_release();
    wait_all_checked(HOLD_MIX_LIMIT);
    for (int unsigned ring = 0; ring < HOLD_MIX_RINGS; ring++) begin
      longint unsigned descriptor = mix_filter(ring, 1'b0);
      jobs[descriptor].expect_code = CODE_SUCCESS;
    end
    hold_note_jobs();
    for (int unsigned ring = 0; ring < HOLD_MIX_RINGS; ring++) doorbell(ring);
    wait_all_checked(HOLD_MIX_LIMIT);
    hold_stop = 1'b1;
    wait_cycles(700);
    hold_check_completions();

    for (int r = 0; r < NUM_RINGS; r++) msis += u_monitor.msi_count[r];
    $display("MEASURE reset_hold_mixed jobs %0d, ring resets %0d (%0d with writes of the ring open), status lines and MSIs presented in RESET_BUSY %0d and %0d, MSIs %0d, flag clears %0d, port failures %0d",
             jobs_checked, hold_resets, hold_resets_pending, hold_busy_statuses, hold_busy_msis,
             msis, hold_irq_clears, hold_failures);
    foreach (hold_event_counts[kind]) begin
      $display("MEASURE reset_hold_mixed %0d ring resets %s", hold_event_counts[kind], kind);
    end
    if (hold_resets_pending == 0) error("no ring reset was answered with writes of its ring open");
    if (msis == 0) error("no MSI was sent");
    check_jobs_done();
  endtask

  // ==========================================================================
  // RESET HOLD: DISPATCH
  // ==========================================================================
  task automatic run_reset_hold_test(string name, output bit found);
    /*verilator no_inline_task*/
    int unsigned released = rh_model_opcodes();
    random_state = seed * 2_654_435_761 + 19;
    found = 1'b1;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    case (name)
      "reset_hold_status": fork test_reset_hold_status(); join
      "reset_hold_data":   fork test_reset_hold_data(); join
      "reset_hold_mixed":  fork test_reset_hold_mixed(); join
      "reset_hold_msi":    fork test_reset_hold_msi(); join
      default: begin
        found = 1'b0;
        rh_model_set_opcodes(released);
      end
    endcase
  endtask

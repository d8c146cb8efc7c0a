module tb;
  import rh_pkg::*;

  localparam int unsigned SLOTS = 32;
  localparam int unsigned SLOT_LINES = 32;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam longint WATCHDOG_CYCLES = 400_000;

  logic                           clk = 1'b0;
  logic                           rst_n;

  logic                           m_axi_arvalid;
  logic                           m_axi_arready;
  axi_id_t                        m_axi_arid;
  addr_t                          m_axi_araddr;
  logic        [   AXI_LEN_W-1:0] m_axi_arlen;
  logic        [             2:0] m_axi_arsize;
  logic        [             1:0] m_axi_arburst;
  logic                           m_axi_rvalid;
  logic                           m_axi_rready;
  axi_id_t                        m_axi_rid;
  line_t                          m_axi_rdata;
  logic        [             1:0] m_axi_rresp;
  logic                           m_axi_rlast;
  logic        [ NUM_STREAMS-1:0] unit_rd_cmd_valid;
  logic        [ NUM_STREAMS-1:0] rd_unit_cmd_ready;
  rd_cmd_t     [ NUM_STREAMS-1:0] unit_rd_cmd;
  logic                           rd_unit_data_valid;
  rd_data_t                       rd_unit_data;
  logic                           rd_unit_data_corrected;
  logic        [ NUM_STREAMS-1:0] unit_rd_ready;
  logic                           rd_seq_fault_valid;
  rd_fault_t                      rd_seq_fault;
  logic                           seq_rd_abort_valid;
  job_tag_t                       seq_rd_abort_job;
  logic                           rd_seq_drained_valid;
  job_tag_t                       rd_seq_drained_job;
  logic        [NUM_JOB_TAGS-1:0] rd_seq_job_busy;
  logic                           rd_seq_corrected_valid;
  job_tag_t                       rd_seq_corrected_job;
  ras_event_t                     rd_ras_event;
  ras_inject_t                    ras_rd_inject;
  logic                           rd_ras_inject_taken;
  ras_scrub_t                     ras_rd_scrub = '0;
  ras_event_t                     rd_ras_scrub_event;
  logic                           reg_rd_hold;
  logic                           rd_fe_drained;

  always #1 clk = !clk;

  rh_read_engine #(
      .SLOTS     (SLOTS),
      .SLOT_LINES(SLOT_LINES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .unit_rd_cmd_valid   (unit_rd_cmd_valid),
      .rd_unit_cmd_ready   (rd_unit_cmd_ready),
      .unit_rd_cmd         (unit_rd_cmd),
      .rd_unit_data_valid  (rd_unit_data_valid),
      .rd_unit_data        (rd_unit_data),
      .rd_unit_data_corrected(rd_unit_data_corrected),
      .unit_rd_ready       (unit_rd_ready),
      .rd_seq_fault_valid  (rd_seq_fault_valid),
      .rd_seq_fault        (rd_seq_fault),
      .seq_rd_abort_valid  (seq_rd_abort_valid),
      .seq_rd_abort_job    (seq_rd_abort_job),
      .rd_seq_drained_valid(rd_seq_drained_valid),
      .rd_seq_drained_job  (rd_seq_drained_job),
      .rd_seq_job_busy     (rd_seq_job_busy),
      .rd_seq_corrected_valid(rd_seq_corrected_valid),
      .rd_seq_corrected_job  (rd_seq_corrected_job),
      .reg_rd_hold         (reg_rd_hold),
      .rd_fe_drained       (rd_fe_drained),
      .rd_ras_event        (rd_ras_event),
      .ras_rd_inject       (ras_rd_inject),
      .rd_ras_inject_taken (rd_ras_inject_taken),
      .ras_rd_scrub        (ras_rd_scrub),
      .rd_ras_scrub_event  (rd_ras_scrub_event)
  );

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  string  test_name;
  int     seed;
  int     latency;
  int     jitter;
  int     ar_stall_percent;
  int     r_stall_percent;
  int     error_per_mille;
  bit     interleave;
  int     aborts;
  longint cycle;
  int     errors;

  task automatic fail(input string message);
    /*verilator no_inline_task*/
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
  endtask

  function automatic bit is_decoder(int stream);
    return (stream >= STREAM_SIDE_A) && (stream < STREAM_LEAF);
  endfunction

  // ==========================================================================
  // MEMORY CONTENTS
  // ==========================================================================
  function automatic line_t line_data(input addr_t address);
    line_t        value;
    logic  [31:0] word;
    for (int index = 0; index < 16; index++) begin
      word = address[47:6] * 32'h9E37_79B1 + index * 32'h85EB_CA6B;
      word = word ^ (word >> 15) ^ address[37:6];
      value[index*32+:32] = word;
    end
    return value;
  endfunction

  // ==========================================================================
  // AXI SUBORDINATE MODEL
  // ==========================================================================
  typedef struct {
    addr_t  address;
    int     beats;
    int     sent;
    longint ready_at;
    bit     bad;
    int     number;
  } burst_t;

  burst_t id_queue[NUM_IDS][$];
  int bursts_outstanding;
  int bursts_outstanding_max;
  int bursts_issued;
  bit [1:0] error_map[addr_t];  // response forced on a line
  bit errored[addr_t];  // lines returned with an error response
  bit burst_end[addr_t];  // last line of an issued burst
  bit line_requested[addr_t];  // a line of an accepted read address
  bit ar_forced_low;
  bit r_busy;
  int r_id;
  bit r_locked;
  int error_watch_burst;  // burst whose last beat is watched
  int error_watch_others;  // bursts outstanding beside it when sent

  task automatic model_reset();
    /*verilator no_inline_task*/
    for (int id = 0; id < NUM_IDS; id++) id_queue[id].delete();
    bursts_outstanding = 0;
    r_busy = 0;
    r_locked = 0;
    burst_end.delete();
  endtask

  // AR side
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        automatic burst_t burst;
        if ((int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * 64) > 4096) begin
          fail($sformatf("AR at %h of %0d beats crosses 4 KB", m_axi_araddr, m_axi_arlen + 1));
        end
        if (m_axi_arlen > 8'd31 || m_axi_arsize != 3'd6 || m_axi_arburst != 2'b01 ||
            m_axi_araddr[5:0] != 0) begin
          fail($sformatf("AR at %h has a bad length, size, type or alignment", m_axi_araddr));
        end
        burst.address = m_axi_araddr;
        burst.beats = int'(m_axi_arlen) + 1;
        burst.sent = 0;
        burst.ready_at = cycle + latency + ((jitter > 0) ? $urandom_range(jitter) : 0);
        burst.bad = 0;
        burst.number = bursts_issued;
        bursts_issued++;
        id_queue[m_axi_arid].push_back(burst);
        bursts_outstanding++;
        if (bursts_outstanding > bursts_outstanding_max) begin
          bursts_outstanding_max = bursts_outstanding;
        end
        burst_end[m_axi_araddr+addr_t'(m_axi_arlen)*64] = 1;
        for (int beat = 0; beat <= int'(m_axi_arlen); beat++) begin
          line_requested[m_axi_araddr+addr_t'(beat)*64] = 1;
        end
        ar_burst_seen(m_axi_araddr);
      end
      m_axi_arready <= !ar_forced_low && ($urandom_range(99) >= ar_stall_percent);
    end
  end

  // R side
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
    end else begin
      // beat taken
      if (m_axi_rvalid && m_axi_rready) begin
        id_queue[r_id][0].sent++;
        r_accepted(m_axi_rid, m_axi_rresp,
                   id_queue[r_id][0].address + addr_t'(id_queue[r_id][0].sent - 1) * 64);
        if (id_queue[r_id][0].sent == id_queue[r_id][0].beats) begin
          void'(id_queue[r_id].pop_front());
          bursts_outstanding--;
          r_locked = 0;
        end
        r_busy = 0;
      end

      // next beat
      if (!r_busy) begin
        automatic int candidates[$];
        if (r_locked) begin
          candidates.push_back(r_id);
        end else begin
          for (int id = 0; id < NUM_IDS; id++) begin
            if (id_queue[id].size() != 0 && id_queue[id][0].ready_at <= cycle) begin
              candidates.push_back(id);
            end
          end
        end
        if (candidates.size() != 0 && $urandom_range(99) >= r_stall_percent) begin
          automatic addr_t address;
          automatic bit [1:0] response;
          r_id = candidates[$urandom_range(candidates.size()-1)];
          r_locked = !interleave;
          address = id_queue[r_id][0].address + addr_t'(id_queue[r_id][0].sent) * 64;
          response = 2'b00;
          if (error_map.exists(address)) begin
            response = error_map[address];
          end else if (id_queue[r_id][0].bad) begin
            response = 2'b10;
          end else if (error_per_mille > 0 && $urandom_range(999) < error_per_mille) begin
            response = $urandom_range(1) ? 2'b10 : 2'b11;
          end
          if (response[1]) begin
            id_queue[r_id][0].bad = 1;
            errored[address] = 1;
          end
          if (id_queue[r_id][0].number == error_watch_burst &&
              id_queue[r_id][0].sent == id_queue[r_id][0].beats - 1) begin
            error_watch_others = bursts_outstanding - 1;
          end
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= axi_id_t'(r_id);
          m_axi_rdata  <= line_data(address);
          m_axi_rresp  <= response;
          m_axi_rlast  <= (id_queue[r_id][0].sent == id_queue[r_id][0].beats - 1);
          r_busy = 1;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // COMMANDS AND SCOREBOARD
  // ==========================================================================
  typedef struct {
    job_tag_t job;
    addr_t    address;
    int       lines;
    longint   not_before;
  } command_t;

  typedef struct {
    addr_t    address;
    job_tag_t job;
    bit       last;
  } expect_t;

  typedef struct {
    int       stream;
    job_tag_t job;
  } owner_t;

  command_t command_queue      [ NUM_STREAMS]                                    [$];
  expect_t  expect_queue       [ NUM_STREAMS]                                    [$];
  owner_t   line_owner         [      addr_t];
  int       stream_bursts      [ NUM_STREAMS];  // issued and not fully delivered
  int       stream_bursts_max  [ NUM_STREAMS];
  int       lines_delivered    [ NUM_STREAMS];
  int       taken_lines        [ NUM_STREAMS];  // of the last command taken
  int       lines_total;
  int       poisoned_lines;
  bit       poison_allowed;
  addr_t    poisoned_address;
  addr_t    next_address;

  // Consumers
  int       occupancy          [ NUM_STREAMS];
  int       capacity           [ NUM_STREAMS];
  int       drain_percent      [ NUM_STREAMS];
  bit       stalled            [ NUM_STREAMS];

  // Faults and abort
  bit       job_aborted        [NUM_JOB_TAGS];
  bit       fault_expected     [NUM_JOB_TAGS];
  addr_t    fault_address      [NUM_JOB_TAGS];
  longint   fault_deadline     [NUM_JOB_TAGS];
  bit       fault_seen         [NUM_JOB_TAGS];
  bit       drained_seen       [NUM_JOB_TAGS];
  longint   drained_cycle      [NUM_JOB_TAGS];
  int       inject_taken_count;
  int       faults_seen;
  int       error_lines_seen;
  int       ras_correctable;
  int       corrected_reports  [NUM_JOB_TAGS];
  int       scrub_corrected;
  int       scrub_uncorrectable;
  int       ras_uncorrectable;
  int       ras_parity;

  task automatic add_command(input int stream, input job_tag_t job, input int lines,
                             input int delay = 0, input int page_offset = -1);
    /*verilator no_inline_task*/
    command_t command;
    int offset;
    offset = (page_offset < 0) ? $urandom_range(63) : page_offset;
    next_address = {next_address[47:12] + 36'd1, 12'd0} + addr_t'(offset * 64);
    command.job = job;
    command.address = next_address;
    command.lines = lines;
    command.not_before = cycle + delay;
    command_queue[stream].push_back(command);
    next_address = next_address + addr_t'(lines) * 64;
  endtask

  function automatic void ar_burst_seen(input addr_t address);
    if (line_owner.exists(address)) begin
      int stream = line_owner[address].stream;
      stream_bursts[stream]++;
      if (stream_bursts[stream] > stream_bursts_max[stream]) begin
        stream_bursts_max[stream] = stream_bursts[stream];
      end
    end
  endfunction

  function automatic void r_accepted(input axi_id_t id, input logic [1:0] response,
                                     input addr_t address);
    if (response[1] && line_owner.exists(address) &&
        line_owner[address].stream != STREAM_FRONTEND) begin
      job_tag_t job = line_owner[address].job;
      if (!job_aborted[job] && !fault_expected[job]) begin
        fault_expected[job] = 1;
        fault_address[job]  = address;
        fault_deadline[job] = cycle + 8;
      end
    end
  endfunction

  // Front end lines asked for on AR and not yet delivered
  function automatic int frontend_lines_due();
    int due = 0;
    foreach (expect_queue[STREAM_FRONTEND][index]) begin
      if (line_requested.exists(expect_queue[STREAM_FRONTEND][index].address)) due++;
    end
    return due;
  endfunction

  task automatic scoreboard_reset();
    /*verilator no_inline_task*/
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      command_queue[stream].delete();
      expect_queue[stream].delete();
      stream_bursts[stream] = 0;
      stream_bursts_max[stream] = 0;
      occupancy[stream] = 0;
    end
    for (int job = 0; job < NUM_JOB_TAGS; job++) begin
      job_aborted[job] = 0;
      fault_expected[job] = 0;
      fault_seen[job] = 0;
      drained_seen[job] = 0;
    end
    line_owner.delete();
    line_requested.delete();
    errored.delete();
    error_map.delete();
  endtask

  // Command drivers
  always @(posedge clk) begin
    if (!rst_n) begin
      unit_rd_cmd_valid <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        automatic bit taken;
        taken = unit_rd_cmd_valid[stream] && rd_unit_cmd_ready[stream];
        if (taken) begin
          automatic command_t command = command_queue[stream].pop_front();
          taken_lines[stream] = command.lines;
          if (!(seq_rd_abort_valid && seq_rd_abort_job == command.job && stream != STREAM_FRONTEND))
          begin
            for (int line = 0; line < command.lines; line++) begin
              automatic expect_t entry;
              entry.address = command.address + addr_t'(line) * 64;
              entry.job = command.job;
              entry.last = (line == command.lines - 1);
              expect_queue[stream].push_back(entry);
              line_owner[entry.address] = '{stream: stream, job: command.job};
            end
          end
        end
        if (seq_rd_abort_valid && stream != STREAM_FRONTEND) begin
          // The aborted job withdraws its commands, including one at the port
          automatic command_t kept[$];
          automatic bit withdrawn = 0;
          foreach (command_queue[stream][index]) begin
            if (command_queue[stream][index].job != seq_rd_abort_job) begin
              kept.push_back(command_queue[stream][index]);
            end else if (index == 0 && unit_rd_cmd_valid[stream] && !taken) begin
              withdrawn = 1;
            end
          end
          command_queue[stream] = kept;
          if (withdrawn) begin
            unit_rd_cmd_valid[stream] <= 1'b0;
            taken = 1;
          end
        end
        if ((taken || !unit_rd_cmd_valid[stream]) &&
            command_queue[stream].size() != 0 &&
            command_queue[stream][0].not_before <= cycle) begin
          unit_rd_cmd_valid[stream]   <= 1'b1;
          unit_rd_cmd[stream].stream  <= stream_t'(stream);
          unit_rd_cmd[stream].job     <= command_queue[stream][0].job;
          unit_rd_cmd[stream].address <= command_queue[stream][0].address;
          unit_rd_cmd[stream].lines   <= 32'(command_queue[stream][0].lines);
        end else if (taken) begin
          unit_rd_cmd_valid[stream] <= 1'b0;
        end
      end
    end
  end

  // Consumers and data check
  always @(posedge clk) begin
    if (!rst_n) begin
      unit_rd_ready <= '0;
    end else begin
      if (seq_rd_abort_valid) begin
        // Lines of the aborted job leave the scoreboard. Front end lines have no job.
        for (int stream = STREAM_FRONTEND + 1; stream < NUM_STREAMS; stream++) begin
          automatic expect_t kept[$];
          foreach (expect_queue[stream][index]) begin
            if (expect_queue[stream][index].job != seq_rd_abort_job) begin
              kept.push_back(expect_queue[stream][index]);
            end
          end
          expect_queue[stream] = kept;
        end
        job_aborted[seq_rd_abort_job] = 1;
        drained_seen[seq_rd_abort_job] = 0;
        fault_expected[seq_rd_abort_job] = 0;
        fault_seen[seq_rd_abort_job] = 0;
      end
      if (rd_unit_data_valid) begin
        automatic int stream = int'(rd_unit_data.stream);
        if (stream != STREAM_FRONTEND && seq_rd_abort_valid &&
            rd_unit_data.job == seq_rd_abort_job) begin
          // presented in the abort cycle itself, the consumer drops it
        end else if (stream != STREAM_FRONTEND && job_aborted[rd_unit_data.job] &&
                     !drained_seen[rd_unit_data.job]) begin
          fail($sformatf("line for aborted job %0d on stream %0d", rd_unit_data.job, stream));
        end else if (stream >= NUM_STREAMS || expect_queue[stream].size() == 0) begin
          fail($sformatf("unexpected line on stream %0d", stream));
        end else begin
          automatic expect_t entry = expect_queue[stream].pop_front();
          automatic bit expect_error = errored.exists(entry.address);
          if (rd_unit_data.job != entry.job || rd_unit_data.last != entry.last) begin
            fail($sformatf(
                 "stream %0d line %h: job %0d last %0d, expected job %0d last %0d",
                 stream,
                 entry.address,
                 rd_unit_data.job,
                 rd_unit_data.last,
                 entry.job,
                 entry.last
                 ));
          end
          if (rd_unit_data.error != expect_error) begin
            fail($sformatf(
                 "stream %0d line %h: error %0d, expected %0d",
                 stream,
                 entry.address,
                 rd_unit_data.error,
                 expect_error
                 ));
          end
          if (rd_unit_data.error) error_lines_seen++;
          if (rd_unit_data.poison) begin
            poisoned_lines++;
            poisoned_address = entry.address;
            if (!poison_allowed)
              fail($sformatf("stream %0d line %h poisoned", stream, entry.address));
          end else if (rd_unit_data.data != line_data(entry.address)) begin
            fail($sformatf("stream %0d line %h: wrong data", stream, entry.address));
          end
          if (burst_end.exists(entry.address)) begin
            burst_end.delete(entry.address);
            stream_bursts[stream]--;
          end
          lines_delivered[stream]++;
          lines_total++;
        end
        if (stream < NUM_STREAMS) begin
          occupancy[stream]++;
          if (occupancy[stream] > capacity[stream]) begin
            fail($sformatf("stream %0d took a line with its buffer full", stream));
          end
        end
      end
      // The front end's drained report may rise with its last line, never before it
      if (rd_fe_drained && frontend_lines_due() != 0) begin
        fail($sformatf("front end drained reported with %0d of its lines due",
                       frontend_lines_due()));
      end
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (!stalled[stream] && occupancy[stream] > 0 && $urandom_range(
                99
            ) < drain_percent[stream]) begin
          occupancy[stream]--;
        end
        unit_rd_ready[stream] <= !stalled[stream] &&
            (capacity[stream] - occupancy[stream] >= RD_DRAIN_SKID);
      end
    end
  end

  // Faults, drains and RAS events
  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_seq_fault_valid) begin
        automatic job_tag_t job = rd_seq_fault.job;
        if (!fault_expected[job] || fault_seen[job]) begin
          fail($sformatf("unexpected fault for job %0d at %h", job, rd_seq_fault.address));
        end else if (rd_seq_fault.address != fault_address[job]) begin
          fail($sformatf(
               "fault for job %0d at %h, expected %h", job, rd_seq_fault.address, fault_address[job]
               ));
        end
        fault_seen[job] = 1;
        faults_seen++;
      end
      for (int job = 0; job < NUM_JOB_TAGS; job++) begin
        if (fault_expected[job] && !fault_seen[job] && !job_aborted[job] &&
            cycle > fault_deadline[job]) begin
          fail($sformatf("no fault for job %0d at %h", job, fault_address[job]));
          fault_seen[job] = 1;
        end
      end
      if (rd_seq_drained_valid) begin
        automatic job_tag_t job = rd_seq_drained_job;
        if (!job_aborted[job] || drained_seen[job]) begin
          fail($sformatf("unexpected drained report for job %0d", job));
        end
        drained_seen[job]  = 1;
        drained_cycle[job] = cycle;
      end
      if (rd_ras_event.valid && rd_ras_event.kind == RAS_PARITY) begin
        if (rd_ras_event.unit != UNIT_READ || rd_ras_event.memory != MEM_FIFO ||
            rd_ras_event.address != 24'd0) begin
          fail("parity event names the wrong unit, memory or FIFO");
        end
        ras_parity++;
      end else if (rd_ras_event.valid) begin
        if (rd_ras_event.unit != UNIT_READ || rd_ras_event.memory != MEM_REASSEMBLY) begin
          fail("RAS event names the wrong unit or memory");
        end
        if (rd_ras_event.kind == RAS_CORRECTABLE) ras_correctable++;
        else if (rd_ras_event.kind == RAS_UNCORRECTABLE) ras_uncorrectable++;
        else fail("RAS event of an unexpected kind");
      end
      if (rd_ras_inject_taken) inject_taken_count++;
      if (rd_seq_corrected_valid) corrected_reports[rd_seq_corrected_job]++;
      if (rd_ras_scrub_event.valid) begin
        if (rd_ras_scrub_event.unit != UNIT_READ || rd_ras_scrub_event.memory != MEM_REASSEMBLY)
        begin
          fail("scrub event names the wrong unit or memory");
        end
        if (rd_ras_scrub_event.kind == RAS_CORRECTABLE) scrub_corrected++;
        else if (rd_ras_scrub_event.kind == RAS_UNCORRECTABLE) scrub_uncorrectable++;
        else fail("scrub event of an unexpected kind");
      end
    end
  end

  // Abort and inject are driven between clock edges, one cycle each
  task automatic abort_job(input job_tag_t job);
    /*verilator no_inline_task*/
    @(negedge clk);
    seq_rd_abort_valid = 1'b1;
    seq_rd_abort_job   = job;
    @(negedge clk);
    seq_rd_abort_valid = 1'b0;
  endtask

  task automatic inject_error(input bit double_bit);
    /*verilator no_inline_task*/
    int taken_before = inject_taken_count;
    @(negedge clk);
    ras_rd_inject.single_bit = !double_bit;
    ras_rd_inject.double_bit = double_bit;
    while (inject_taken_count == taken_before) @(negedge clk);
    ras_rd_inject = '0;
  endtask

  // Rate window counters
  bit rate_stats = 0;
  int stat_no_rvalid = 0;
  int stat_r_blocked = 0;
  int stat_drain_idle = 0;

  always @(posedge clk) begin
    if (rate_stats) begin
      if (!m_axi_rvalid) stat_no_rvalid++;
      if (m_axi_rvalid && !m_axi_rready) stat_r_blocked++;
      if (!rd_unit_data_valid) stat_drain_idle++;
    end
  end

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ==========================================================================
  // TEST STEPS
  // ==========================================================================
  task automatic apply_reset(input int cycles);
    /*verilator no_inline_task*/
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  task automatic set_consumers(input int percent, input bit decoder_random);
    /*verilator no_inline_task*/
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      stalled[stream] = 0;
      capacity[stream] = is_decoder(stream) ? 8 : 64;
      drain_percent[stream] = (decoder_random && is_decoder(stream)) ?
          $urandom_range(100, percent) : 100;
    end
  endtask

  function automatic bit traffic_done();
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (command_queue[stream].size() != 0 || expect_queue[stream].size() != 0) return 0;
    end
    return 1;
  endfunction

  task automatic wait_done(input string what, input int limit);
    /*verilator no_inline_task*/
    longint start = cycle;
    while (!traffic_done() && cycle - start < limit) @(posedge clk);
    if (!traffic_done()) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (expect_queue[stream].size() != 0 || command_queue[stream].size() != 0) begin
          fail($sformatf(
               "%s: stream %0d still expects %0d lines and %0d commands",
               what,
               stream,
               expect_queue[stream].size(),
               command_queue[stream].size()
               ));
        end
      end
    end
    repeat (16) @(posedge clk);
  endtask

  task automatic check_idle(input string what);
    /*verilator no_inline_task*/
    int used = 0;
    for (int id = 0; id < NUM_IDS; id++) used += id_queue[id].size();
    if (used != 0) fail($sformatf("%s: %0d bursts still outstanding on AXI", what, used));
    if (rd_seq_job_busy != '0) fail($sformatf("%s: jobs still busy %b", what, rd_seq_job_busy));
    if (u_dut.free_slots_q != SLOTS) begin
      fail($sformatf("%s: %0d of %0d slots free", what, u_dut.free_slots_q, SLOTS));
    end
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_basic();
    /*verilator no_inline_task*/
    set_consumers(100, 0);
    add_command(STREAM_FRONTEND, 0, 1);
    add_command(STREAM_FRONTEND, 0, 8, 0, 60);
    add_command(STREAM_FRONTEND, 0, 1);
    add_command(STREAM_SIDE_A, 1, 100, 0, 40);
    add_command(STREAM_SIDE_A + 1, 1, 33, 0, 0);
    add_command(STREAM_LEAF, 2, 64, 0, 63);
    add_command(STREAM_LEAF + 15, 2, 200);
    wait_done("basic", 20_000);
    check_idle("basic");
  endtask

  task automatic test_random(input int commands);
    /*verilator no_inline_task*/
    set_consumers(20, 1);
    for (int index = 0; index < commands; index++) begin
      int stream = $urandom_range(NUM_STREAMS - 1);
      int lines = ($urandom_range(3) == 0) ? $urandom_range(1, 4) : $urandom_range(1, 160);
      add_command(stream, job_tag_t'($urandom_range(NUM_JOB_TAGS - 1)), lines, $urandom_range(3000
                  ));
    end
    fork
      begin
        // Decoder consumers stall now and then
        longint start = cycle;
        while (!traffic_done() && cycle - start < 150_000) begin
          int stream = $urandom_range(STREAM_SIDE_A, STREAM_LEAF - 1);
          stalled[stream] = 1;
          repeat ($urandom_range(50, 400)) @(posedge clk);
          stalled[stream] = 0;
          repeat ($urandom_range(50, 200)) @(posedge clk);
        end
      end
      begin
        // Aborts of random jobs in mid-traffic, each tag reused once drained
        for (int round = 0; round < aborts; round++) begin
          job_tag_t job = job_tag_t'($urandom_range(NUM_JOB_TAGS - 1));
          longint   start;
          repeat ($urandom_range(1000, 2500)) @(posedge clk);
          abort_job(job);
          start = cycle;
          while (!drained_seen[job] && cycle - start < 10_000) @(posedge clk);
          if (!drained_seen[job]) fail($sformatf("job %0d not drained after its abort", job));
          else $display("job %0d aborted and drained after %0d cycles", job, cycle - start);
          job_aborted[job] = 0;
          for (int index = 0; index < 4; index++) begin
            add_command($urandom_range(NUM_STREAMS - 1), job, $urandom_range(1, 100),
                        $urandom_range(200));
          end
        end
        wait_done("random", 150_000);
      end
    join
    check_idle("random");
  endtask

  task automatic test_rate();
    /*verilator no_inline_task*/
    longint window_start;
    int     window_lines;
    set_consumers(100, 0);
    for (int stream = 1; stream <= 4; stream++) add_command(stream, 1, 1500);
    for (int stream = STREAM_LEAF; stream < STREAM_LEAF + 4; stream++) add_command(stream, 2, 1500);
    while (lines_total == 0) @(posedge clk);
    repeat (500) @(posedge clk);
    window_start = cycle;
    window_lines = lines_total;
    rate_stats   = 1;
    repeat (8000) @(posedge clk);
    rate_stats = 0;
    $display("window: %0d cycles without rvalid, %0d with rready low, %0d without data out",
             stat_no_rvalid, stat_r_blocked, stat_drain_idle);
    begin
      real rate = real'(lines_total - window_lines) / real'(cycle - window_start);
      $display("rate: %0.3f lines per cycle over %0d cycles (latency %0d)", rate,
               cycle - window_start, latency);
      if (rate < 0.999) fail($sformatf("rate %0.3f is below 1.0 line per cycle", rate));
    end
    wait_done("rate", 20_000);
    check_idle("rate");
  endtask

  // One-line commands on every leaf at a short latency, so the AR channel
  // and not the slots or the memory sets the pace. A burst must leave in
  // every cycle while some leaf has a command waiting.
  task automatic test_leaf_issue();
    /*verilator no_inline_task*/
    longint window_start;
    int     window_bursts;
    set_consumers(100, 0);
    for (int leaf = 0; leaf < NUM_LEAVES; leaf++) begin
      for (int command = 0; command < 300; command++) begin
        add_command(STREAM_LEAF + leaf, 1, 1);
      end
    end
    while (bursts_issued == 0) @(posedge clk);
    repeat (100) @(posedge clk);
    window_start  = cycle;
    window_bursts = bursts_issued;
    repeat (2000) @(posedge clk);
    begin
      real rate = real'(bursts_issued - window_bursts) / real'(cycle - window_start);
      $display("leaf issue: %0.3f bursts per cycle over %0d cycles (latency %0d)", rate,
               cycle - window_start, latency);
      if (rate < 0.95) fail($sformatf("leaf bursts issued at %0.3f per cycle, under 0.95", rate));
    end
    wait_done("leaf_issue", 20_000);
    check_idle("leaf_issue");
  endtask

  task automatic wait_streams(input int streams[$], input int limit);
    /*verilator no_inline_task*/
    longint start = cycle;
    bit     busy  = 1;
    while (busy && cycle - start < limit) begin
      busy = 0;
      foreach (streams[index]) begin
        if (expect_queue[streams[index]].size() != 0 ||
            command_queue[streams[index]].size() != 0) begin
          busy = 1;
        end
      end
      if (busy) @(posedge clk);
    end
  endtask

  task automatic test_stall();
    /*verilator no_inline_task*/
    int columns[$] = '{STREAM_SIDE_A, STREAM_SIDE_A + 1, STREAM_SIDE_B};
    int share;
    set_consumers(100, 0);

    // Three stalled columns split the shared slots evenly
    foreach (columns[index]) stalled[columns[index]] = 1;
    add_command(STREAM_SIDE_A, 1, 2000);
    add_command(STREAM_SIDE_A + 1, 1, 1200);
    add_command(STREAM_SIDE_B, 2, 1200);
    add_command(STREAM_LEAF + 3, 2, 1200);
    add_command(STREAM_FRONTEND, 3, 40, 300);
    wait_streams('{STREAM_LEAF + 3, STREAM_FRONTEND}, 20_000);
    if (expect_queue[STREAM_LEAF+3].size() != 0 || expect_queue[STREAM_FRONTEND].size() != 0) begin
      fail("streams beside the stalled columns did not finish");
    end
    share = (SLOTS - 1) / 3;
    foreach (columns[index]) begin
      $display("stalled column %0d held %0d bursts (share %0d)", columns[index],
               stream_bursts_max[columns[index]], share);
      if (stream_bursts_max[columns[index]] != share) begin
        fail($sformatf("stalled column %0d held %0d bursts, share is %0d", columns[index],
                       stream_bursts_max[columns[index]], share));
      end
    end

    // Once the others end, the last stalled column takes every slot but the front end's
    stalled[STREAM_SIDE_A+1] = 0;
    stalled[STREAM_SIDE_B] = 0;
    wait_streams('{STREAM_SIDE_A + 1, STREAM_SIDE_B}, 20_000);
    if (expect_queue[STREAM_SIDE_A+1].size() != 0 || expect_queue[STREAM_SIDE_B].size() != 0) begin
      fail("columns did not finish once they were released");
    end
    repeat (1000) @(posedge clk);
    if (lines_delivered[STREAM_SIDE_A] != 0) fail("stalled stream received data");
    $display("lone stalled column held %0d bursts", stream_bursts_max[STREAM_SIDE_A]);
    if (stream_bursts_max[STREAM_SIDE_A] != SLOTS - 1) begin
      fail($sformatf("lone stalled column held %0d bursts, expected %0d",
                     stream_bursts_max[STREAM_SIDE_A], SLOTS - 1));
    end

    // The front end still gets its reserved slot
    add_command(STREAM_FRONTEND, 3, 2);
    wait_streams('{STREAM_FRONTEND}, 2000);
    if (expect_queue[STREAM_FRONTEND].size() != 0 || command_queue[STREAM_FRONTEND].size() != 0)
    begin
      fail("front end read did not finish beside a lone stalled column");
    end
    stalled[STREAM_SIDE_A] = 0;
    wait_done("stall", 20_000);
    check_idle("stall");
  endtask

  task automatic test_one_column();
    /*verilator no_inline_task*/
    set_consumers(100, 0);
    add_command(STREAM_SIDE_A + 2, 1, 4000, 0, 0);
    wait_done("one_column", 60_000);
    $display("one column kept at most %0d bursts outstanding", bursts_outstanding_max);
    if (bursts_outstanding_max != SLOTS - 1) begin
      fail($sformatf("one column kept at most %0d bursts outstanding, expected %0d",
                     bursts_outstanding_max, SLOTS - 1));
    end
    check_idle("one_column");
  endtask

  task automatic test_leaf_slots();
    /*verilator no_inline_task*/
    set_consumers(100, 0);
    stalled[STREAM_LEAF+5] = 1;
    add_command(STREAM_LEAF + 5, 1, 2000);
    repeat (1500) @(posedge clk);
    $display("lone leaf held %0d bursts of %0d slots", stream_bursts_max[STREAM_LEAF+5], SLOTS);
    if (stream_bursts_max[STREAM_LEAF+5] != SLOTS - 1) begin
      fail($sformatf(
           "lone leaf held %0d bursts, expected %0d", stream_bursts_max[STREAM_LEAF+5], SLOTS - 1));
    end
    // The front end still gets the reserved slot
    add_command(STREAM_FRONTEND, 2, 2);
    add_command(STREAM_FRONTEND, 2, 1);
    begin
      longint start = cycle;
      while (cycle - start < 2000 && (command_queue[STREAM_FRONTEND].size() != 0 ||
                                      expect_queue[STREAM_FRONTEND].size() != 0)) begin
        @(posedge clk);
      end
    end
    if (expect_queue[STREAM_FRONTEND].size() != 0 || command_queue[STREAM_FRONTEND].size() != 0)
    begin
      fail("front end read did not finish while a leaf held the shared slots");
    end
    stalled[STREAM_LEAF+5] = 0;
    wait_done("leaf_slots", 20_000);
    check_idle("leaf_slots");
  endtask

  task automatic test_slverr_last();
    /*verilator no_inline_task*/
    set_consumers(100, 0);
    // Every slot outstanding at once: a leaf takes the shared slots, the front end the last
    add_command(STREAM_LEAF, 1, 31 * 32, 0, 0);
    add_command(STREAM_FRONTEND, 2, 32, 120, 0);
    error_watch_burst = 0;
    begin
      // Last beat of the first burst, which returns first with no jitter or interleaving
      addr_t target = command_queue[STREAM_LEAF][0].address + addr_t'(31) * 64;
      error_map[target] = 2'b10;
      wait_done("slverr_last", 20_000);
      $display("error beat sent with %0d other bursts outstanding", error_watch_others);
      if (error_watch_others != SLOTS - 1) begin
        fail($sformatf(
             "error beat sent with %0d other bursts outstanding, expected %0d",
             error_watch_others,
             SLOTS - 1
             ));
      end
      if (error_lines_seen != 1) fail($sformatf("%0d lines flagged, expected 1", error_lines_seen));
      if (!fault_seen[1]) fail("no fault report for the error beat");
      if (errored.size() != 1 || !errored.exists(target)) fail("error beat not at the target");
    end
    check_idle("slverr_last");
  endtask

  task automatic test_abort();
    /*verilator no_inline_task*/
    set_consumers(100, 0);
    // Job 1 reads on a stalled decoder stream and a leaf, job 2 keeps reading
    stalled[STREAM_SIDE_A+2] = 1;
    add_command(STREAM_SIDE_A + 2, 1, 600);
    add_command(STREAM_SIDE_A + 2, 1, 100);
    add_command(STREAM_LEAF + 1, 1, 900);
    add_command(STREAM_LEAF + 1, 1, 50);
    add_command(STREAM_FRONTEND, 1, 4, 200);
    add_command(STREAM_SIDE_B, 2, 1500);
    add_command(STREAM_LEAF + 2, 2, 1500);
    add_command(STREAM_FRONTEND, 2, 4, 600);
    repeat (700) @(posedge clk);
    if (lines_delivered[STREAM_LEAF+1] == 0) fail("job 1 had not started before the abort");
    abort_job(1);
    begin
      longint start = cycle;
      while (!drained_seen[1] && cycle - start < 5000) @(posedge clk);
      if (!drained_seen[1]) fail("no drained report after the abort");
      else $display("job 1 drained %0d cycles after the abort", drained_cycle[1] - start);
    end
    stalled[STREAM_SIDE_A+2] = 0;

    // A job with nothing outstanding drains at once
    abort_job(3);
    repeat (3) @(posedge clk);
    if (!drained_seen[3]) fail("idle job 3 was not reported drained two cycles after its abort");

    // The aborted tag reads again
    job_aborted[1] = 0;
    add_command(STREAM_SIDE_A + 2, 1, 70);
    add_command(STREAM_LEAF + 1, 1, 70);
    wait_done("abort", 20_000);
    if (lines_delivered[STREAM_SIDE_B] != 1500 || lines_delivered[STREAM_LEAF+2] != 1500) begin
      fail("job 2 lost lines across the abort of job 1");
    end
    check_idle("abort");
  endtask

  // An abort that meets a command in the cycle the engine would take it drops that command.
  // Front end reads carry the job's tag and are kept. Another job's command follows on each
  // stream, and the aborted tag reads again on the same streams once it has drained.
  task automatic test_abort_offered();
    /*verilator no_inline_task*/
    int streams[$] = '{STREAM_SIDE_A + 1, STREAM_LEAF + 4, STREAM_FRONTEND};
    set_consumers(100, 0);
    for (int round = 0; round < 3; round++) begin
      int delay = 20 + round * 7;
      int front_before = lines_delivered[STREAM_FRONTEND];
      foreach (streams[index]) add_command(streams[index], 1, 12 + round, delay);
      add_command(STREAM_SIDE_B, 2, 20, delay);
      foreach (streams[index]) add_command(streams[index], 2, 9, delay + round);

      // Wait for the offer, then abort job 1 in the same cycle
      @(negedge clk);
      while (!unit_rd_cmd_valid[STREAM_SIDE_A+1]) @(negedge clk);
      if (!rd_unit_cmd_ready[STREAM_SIDE_A+1] || !unit_rd_cmd_valid[STREAM_LEAF+4] ||
          !rd_unit_cmd_ready[STREAM_LEAF+4] || (unit_rd_cmd[STREAM_SIDE_A+1].job != 1)) begin
        fail("the commands of job 1 were not offered together with the engine ready");
      end
      seq_rd_abort_valid = 1'b1;
      seq_rd_abort_job   = 1;
      @(negedge clk);
      seq_rd_abort_valid = 1'b0;
      begin
        longint start = cycle;
        while (!drained_seen[1] && cycle - start < 2000) @(posedge clk);
        if (!drained_seen[1]) fail("no drained report after the abort");
      end
      wait_done("abort_offered", 20_000);
      if (lines_delivered[STREAM_FRONTEND] - front_before != 12 + round + 9) begin
        fail($sformatf("front end got %0d of %0d lines across the abort",
                       lines_delivered[STREAM_FRONTEND] - front_before, 12 + round + 9));
      end

      // The aborted tag reads again on the same streams
      job_aborted[1] = 0;
      foreach (streams[index]) add_command(streams[index], 1, 5);
      wait_done("abort_offered reuse", 20_000);
    end
    check_idle("abort_offered");
  endtask

  task automatic test_frontend_job();
    /*verilator no_inline_task*/
    addr_t bad_line;
    set_consumers(100, 0);
    // Front end reads carry the tag of a running job, and one of them answers SLVERR
    stalled[STREAM_SIDE_A] = 1;
    add_command(STREAM_SIDE_A, 1, 400);
    add_command(STREAM_FRONTEND, 1, 8, 100, 0);
    bad_line = command_queue[STREAM_FRONTEND][$].address + 2 * 64;
    error_map[bad_line] = 2'b10;
    add_command(STREAM_FRONTEND, 1, 8, 150, 0);

    // Abort the job while both front end reads are in flight
    repeat (260) @(posedge clk);
    if (lines_delivered[STREAM_FRONTEND] != 0) fail("front end lines came back before the abort");
    abort_job(1);
    begin
      longint start = cycle;
      while (!drained_seen[1] && cycle - start < 5000) @(posedge clk);
      if (!drained_seen[1]) fail("no drained report after the abort");
    end
    stalled[STREAM_SIDE_A] = 0;
    wait_done("frontend_job", 20_000);
    if (lines_delivered[STREAM_FRONTEND] != 16) begin
      fail($sformatf("front end got %0d of 16 lines across the abort",
                     lines_delivered[STREAM_FRONTEND]));
    end
    if (error_lines_seen == 0) fail("the front end line with SLVERR was not flagged");
    if (faults_seen != 0) fail("a front end read error was reported as a job fault");
    check_idle("frontend_job");
  endtask

  task automatic test_reset();
    /*verilator no_inline_task*/
    set_consumers(20, 1);
    for (int index = 0; index < 60; index++) begin
      add_command($urandom_range(NUM_STREAMS - 1), job_tag_t'($urandom_range(3)), $urandom_range(
                  1, 120), $urandom_range(600));
    end
    repeat (900) @(posedge clk);
    if (lines_total == 0) fail("no traffic before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    scoreboard_reset();
    repeat (3) begin
      @(posedge clk);
      #0.1;
      if (rd_unit_cmd_ready != '0 || m_axi_rready || m_axi_arvalid || rd_unit_data_valid) begin
        fail("a port is open during reset");
      end
    end
    // A command waits at the port from the first cycle after reset
    add_command(STREAM_LEAF + 7, 0, 50);
    add_command(STREAM_SIDE_A, 1, 40);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    if (rd_unit_cmd_ready != '0 || m_axi_rready)
      fail("a port is open in the first cycle after reset");
    for (int index = 0; index < 60; index++) begin
      add_command($urandom_range(NUM_STREAMS - 1), job_tag_t'($urandom_range(3)), $urandom_range(
                  1, 120), $urandom_range(600));
    end
    wait_done("reset", 60_000);
    check_idle("reset");
  endtask

  task automatic test_ecc();
    /*verilator no_inline_task*/
    set_consumers(100, 0);
    poison_allowed = 1;
    add_command(STREAM_LEAF, 1, 64);
    while (lines_total < 10) @(posedge clk);
    inject_error(0);
    wait_done("ecc single", 10_000);
    if (ras_correctable != 1 || poisoned_lines != 0) begin
      fail($sformatf(
           "single-bit error: %0d correctable events, %0d poisoned lines",
           ras_correctable,
           poisoned_lines
           ));
    end
    add_command(STREAM_SIDE_A, 1, 64);
    while (lines_total < 74) @(posedge clk);
    inject_error(1);
    wait_done("ecc double", 10_000);
    if (ras_uncorrectable != 1 || poisoned_lines != 1) begin
      fail($sformatf(
           "double-bit error: %0d uncorrectable events, %0d poisoned lines",
           ras_uncorrectable,
           poisoned_lines
           ));
    end
    check_idle("ecc");
  endtask

  function automatic int corrected_total();
    int total = 0;
    foreach (corrected_reports[job]) total += corrected_reports[job];
    return total;
  endfunction

  // A corrected line of a job is reported to the sequencer with its tag. A
  // front end line carrying the same tag belongs to no job and is not.
  task automatic test_ecc_corrected();
    /*verilator no_inline_task*/
    set_consumers(100, 0);
    poison_allowed = 1;
    add_command(STREAM_SIDE_B, 2, 64);
    inject_error(0);
    wait_done("corrected job line", 10_000);
    if (ras_correctable != 1 || corrected_reports[2] != 1 || corrected_total() != 1) begin
      fail($sformatf("job line: %0d correctable events, %0d reports for job 2, %0d in all",
                     ras_correctable, corrected_reports[2], corrected_total()));
    end

    add_command(STREAM_FRONTEND, 2, 8, 0, 0);
    inject_error(0);
    wait_done("corrected front end line", 10_000);
    if (ras_correctable != 2 || corrected_total() != 1) begin
      fail($sformatf("front end line: %0d correctable events, %0d reports",
                     ras_correctable, corrected_total()));
    end

    add_command(STREAM_LEAF + 3, 3, 64);
    inject_error(1);
    wait_done("uncorrectable job line", 10_000);
    if (ras_uncorrectable != 1 || poisoned_lines != 1 || corrected_total() != 1) begin
      fail($sformatf("double-bit error: %0d uncorrectable events, %0d poisoned lines, %0d reports",
                     ras_uncorrectable, poisoned_lines, corrected_total()));
    end
    check_idle("ecc corrected");
  endtask

  // Corrected marks delivered with the lines, by stream. With the alignment
  // check on, every corrected RAS event must follow a marked line by one cycle.
  int     corrected_marks[NUM_STREAMS] = '{default: 0};
  longint corrected_mark_cycle = -1;
  bit     corrected_mark_align = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_unit_data_valid && rd_unit_data_corrected) begin
        if (int'(rd_unit_data.stream) < NUM_STREAMS) corrected_marks[rd_unit_data.stream]++;
        if (rd_unit_data.poison) fail("a poisoned line is marked corrected");
        corrected_mark_cycle = cycle;
      end
      if (corrected_mark_align && rd_ras_event.valid && rd_ras_event.kind == RAS_CORRECTABLE
          && corrected_mark_cycle != cycle - 1) begin
        fail("corrected RAS event without a marked line the cycle before");
      end
    end
  end

  function automatic int corrected_marks_total();
    int total = 0;
    foreach (corrected_marks[stream]) total += corrected_marks[stream];
    return total;
  endfunction

  // A corrected front end line is marked for the front end and not reported
  // to the sequencer, a corrected job line is marked and reported, and an
  // uncorrectable front end line is poisoned and not marked.
  task automatic test_frontend_corrected();
    /*verilator no_inline_task*/
    set_consumers(100, 0);
    poison_allowed = 1;
    corrected_mark_align = 1;
    add_command(STREAM_FRONTEND, 0, 8, 0, 0);
    inject_error(0);
    wait_done("corrected front end line", 10_000);
    if (ras_correctable != 1 || corrected_marks[STREAM_FRONTEND] != 1
        || corrected_marks_total() != 1 || corrected_total() != 0) begin
      fail($sformatf("front end line: %0d correctable events, %0d front end marks, %0d in all, %0d reports",
                     ras_correctable, corrected_marks[STREAM_FRONTEND], corrected_marks_total(),
                     corrected_total()));
    end

    add_command(STREAM_FRONTEND, 0, 1);
    add_command(STREAM_FRONTEND, 0, 8, 40, 0);
    add_command(STREAM_FRONTEND, 0, 1, 80);
    repeat (100) @(posedge clk);
    inject_error(0);
    wait_done("corrected front end lines among others", 10_000);
    if (ras_correctable != 2 || corrected_marks[STREAM_FRONTEND] != 2
        || corrected_total() != 0) begin
      fail($sformatf("second front end line: %0d correctable events, %0d marks, %0d reports",
                     ras_correctable, corrected_marks[STREAM_FRONTEND], corrected_total()));
    end

    add_command(STREAM_SIDE_A, 3, 16);
    inject_error(0);
    wait_done("corrected job line", 10_000);
    if (ras_correctable != 3 || corrected_marks[STREAM_SIDE_A] != 1 || corrected_reports[3] != 1
        || corrected_total() != 1) begin
      fail($sformatf("job line: %0d correctable events, %0d marks, %0d reports for job 3",
                     ras_correctable, corrected_marks[STREAM_SIDE_A], corrected_reports[3]));
    end

    add_command(STREAM_FRONTEND, 0, 8, 0, 0);
    inject_error(1);
    wait_done("uncorrectable front end line", 10_000);
    if (ras_uncorrectable != 1 || poisoned_lines != 1 || corrected_marks_total() != 3) begin
      fail($sformatf("double-bit error: %0d uncorrectable events, %0d poisoned, %0d marks",
                     ras_uncorrectable, poisoned_lines, corrected_marks_total()));
    end
    check_idle("frontend corrected");
  endtask

  // Requests every cycle on an idle engine. One pass over the buffer's 1,024
  // lines takes at most two cycles a line and a write-back.
  task automatic scrub_cycles(input int cycles);
    /*verilator no_inline_task*/
    @(negedge clk);
    ras_rd_scrub = '{enable: 1'b1, request: 1'b1};
    repeat (cycles) @(negedge clk);
    ras_rd_scrub = '0;
    repeat (4) @(negedge clk);
  endtask

  // A line damaged after the job read it is repaired once, or counted on
  // every pass when it cannot be repaired
  task automatic test_scrub();
    /*verilator no_inline_task*/
    set_consumers(100, 0);
    poison_allowed = 1;
    add_command(STREAM_LEAF, 1, 64);
    while (lines_total < 10) @(posedge clk);
    inject_error(0);
    wait_done("scrub single", 10_000);
    scrub_cycles(2 * (2 * SLOTS * SLOT_LINES + 16));
    if (scrub_corrected != 1 || scrub_uncorrectable != 0) begin
      fail($sformatf("single-bit error: %0d corrected and %0d uncorrectable scrub events",
                     scrub_corrected, scrub_uncorrectable));
    end

    add_command(STREAM_SIDE_A, 1, 64);
    while (lines_total < 74) @(posedge clk);
    inject_error(1);
    wait_done("scrub double", 10_000);
    scrub_corrected = 0;
    scrub_cycles(2 * (2 * SLOTS * SLOT_LINES + 16));
    if (scrub_corrected != 0 || scrub_uncorrectable < 2) begin
      fail($sformatf("double-bit error: %0d corrected and %0d uncorrectable scrub events",
                     scrub_corrected, scrub_uncorrectable));
    end
    if (ras_correctable != 1 || ras_uncorrectable != 1) begin
      fail($sformatf("job reads found %0d corrected and %0d uncorrectable errors",
                     ras_correctable, ras_uncorrectable));
    end
    check_idle("scrub");
  endtask

  // ==========================================================================
  // BEAT ENTRY PARITY
  // ==========================================================================
  // One bit of the beat entry at the head of the R channel input is flipped
  // in the cycle before it is written into the buffer. Its line must be
  // delivered poisoned in its place, with one parity event and no bus fault,
  // and every other line must be delivered as it arrived.
  localparam int unsigned BEAT_W = 2 * (AXI_ID_W + 1) + AXI_DATA_W + 2;
  // Bits of an entry from bit 0: data parity, bus error flag, data, the ID
  // copy's parity, the ID copy, the ID's parity, the ID
  localparam int unsigned BEAT_ERROR_BIT = 1;
  localparam int unsigned BEAT_DATA_LSB = 2;
  localparam int unsigned BEAT_ID_COPY_LSB = BEAT_DATA_LSB + AXI_DATA_W;
  localparam int unsigned BEAT_ID_LSB = BEAT_ID_COPY_LSB + AXI_ID_W + 1;

  int    flip_position;
  event  flip_now;
  line_t flipped_line;

  // Forces are made outside the test tasks, which Verilator compiles as functions
  for (genvar entry = 0; entry < 2; entry++) begin : g_beat_flip
    logic [BEAT_W-1:0] value;
    always @(flip_now) begin
      if (u_dut.u_receive.beat_read_index_q == 1'(entry)) begin
        value = u_dut.u_receive.g_beat_entry[entry].entry_q;
        flipped_line = value[BEAT_DATA_LSB+:AXI_DATA_W];
        value[flip_position] = !value[flip_position];
        force u_dut.u_receive.g_beat_entry[entry].entry_q = value;
        release u_dut.u_receive.g_beat_entry[entry].entry_q;
      end
    end
  end

  task automatic test_beat_parity(input string field);
    /*verilator no_inline_task*/
    int position;
    set_consumers(100, 0);
    poison_allowed = 1;
    add_command(STREAM_SIDE_A, 1, 96);
    add_command(STREAM_LEAF + 3, 2, 64);
    add_command(STREAM_FRONTEND, 0, 8);
    while (lines_total < 40) @(posedge clk);
    do @(negedge clk); while (!u_dut.u_receive.beat_valid);
    case (field)
      "data": position = $urandom_range(1) ? 0 : BEAT_DATA_LSB + $urandom_range(AXI_DATA_W - 1);
      "error": position = BEAT_ERROR_BIT;
      "id": position = BEAT_ID_LSB + $urandom_range(AXI_ID_W);
      default: position = BEAT_ID_COPY_LSB + $urandom_range(AXI_ID_W);
    endcase
    flip_position = position;
    ->flip_now;
    #0;
    wait_done("beat parity", 20_000);
    if (poisoned_lines != 1 || ras_parity != 1 || ras_uncorrectable != 0 || faults_seen != 0) begin
      fail($sformatf("flip in the %s: %0d poisoned lines, %0d parity events, %0d ECC events, %0d faults",
                     field, poisoned_lines, ras_parity, ras_uncorrectable, faults_seen));
    end else if (line_data(poisoned_address) != flipped_line) begin
      fail($sformatf("line %h poisoned, not the line of the damaged beat", poisoned_address));
    end
    check_idle("beat parity");

    // The same streams and jobs again, clean
    add_command(STREAM_SIDE_A, 1, 64);
    add_command(STREAM_LEAF + 3, 2, 40);
    add_command(STREAM_FRONTEND, 0, 4);
    wait_done("after beat parity", 20_000);
    if (poisoned_lines != 1 || ras_parity != 1) fail("lines poisoned after the damaged beat");
    check_idle("after beat parity");
  endtask

  // ==========================================================================
  // SOFT RESET HOLD
  // ==========================================================================
  // The specification counts from the answer, which is no earlier than the hold, so a read
  // address first presented after ARREADY has been high in four cycles after the hold's first
  // fails. The latest first presentation is kept, counted in cycles from the hold's first.
  bit hold_watch = 0;
  int hold_after;
  int hold_ready_cycles;
  int hold_late_first;
  bit ar_waiting_q = 0;
  int ar_low_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting_q = 0;
    end else begin
      if (hold_watch) begin
        hold_after++;
        if (m_axi_arready) hold_ready_cycles++;
        if (m_axi_arvalid && !ar_waiting_q) begin
          hold_late_first = hold_after;
          if (hold_ready_cycles > 4) begin
            fail($sformatf("read address %h first presented %0d cycles after the hold, with ARREADY high in %0d",
                           m_axi_araddr, hold_after, hold_ready_cycles));
          end
        end
      end else if (reg_rd_hold) begin
        hold_watch = 1;
        hold_after = 0;
        hold_ready_cycles = 0;
        hold_late_first = -1;
      end
      ar_waiting_q = m_axi_arvalid && !m_axi_arready;
    end
  end

  // Every burst out on AXI keeps its job busy, and a front end burst keeps the front end's
  // drained report low, until its last beat is in
  always @(negedge clk) begin
    if (rst_n && reg_rd_hold) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        foreach (id_queue[id][index]) begin
          automatic addr_t address = id_queue[id][index].address;
          if (line_owner.exists(address)) begin
            if (line_owner[address].stream == STREAM_FRONTEND) begin
              if (rd_fe_drained) fail($sformatf("front end drained with its burst %h out", address));
            end else if (!rd_seq_job_busy[line_owner[address].job]) begin
              fail($sformatf("job %0d not busy with its burst %h out", line_owner[address].job,
                             address));
            end
          end
        end
      end
    end
  end

  // Streams whose command register holds a command with some of its lines in bursts and some not
  function automatic int partial_commands();
    int partial = 0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      bit in_issue = u_dut.issue_valid_q && (int'(u_dut.issue_stream_q) == stream);
      if (u_dut.u_issue.command_valid_q[stream] && !(in_issue && u_dut.issue_command_last_q) &&
          (in_issue || (int'(u_dut.u_issue.command_remaining_q[stream]) < taken_lines[stream]))) begin
        partial++;
      end
    end
    return partial;
  endfunction

  // Called at a falling edge. ARREADY is held low from two cycles before the hold for
  // ar_low_cycles in all.
  task automatic raise_hold(input string what);
    /*verilator no_inline_task*/
    int partial;
    if (ar_low_cycles > 0) begin
      ar_forced_low = 1'b1;
      repeat (2) @(negedge clk);
    end
    reg_rd_hold = 1'b1;
    partial = partial_commands();
    $display("MEASURE %s: hold at cycle %0d, %0d commands part issued, AR %s", what, cycle,
             partial, (m_axi_arvalid && !m_axi_arready) ? "waiting" : "not waiting");
    if (partial == 0) fail($sformatf("%s: no command was part issued at the hold", what));
    if (ar_low_cycles > 0) begin
      if (!m_axi_arvalid) fail($sformatf("%s: no read address waiting on ARREADY", what));
      fork
        begin
          repeat (ar_low_cycles - 2) @(negedge clk);
          ar_forced_low = 1'b0;
        end
      join_none
    end
  endtask

  // The aborts of the soft reset, the drain of what was presented, the unit reset with the
  // hold still on, and new traffic once it drops
  task automatic hold_drain(input string what, input job_tag_t aborted[$]);
    /*verilator no_inline_task*/
    longint start;
    int     issued_before;
    repeat (3) @(posedge clk);
    foreach (aborted[index]) abort_job(aborted[index]);

    // Lines never asked for on AR are given up, and they end each stream's lines
    @(negedge clk);
    while (m_axi_arvalid) @(negedge clk);
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      automatic int kept = 0;
      automatic bit gap = 0;
      automatic expect_t left[$];
      foreach (expect_queue[stream][index]) begin
        if (!line_requested.exists(expect_queue[stream][index].address)) begin
          gap = 1;
        end else if (gap) begin
          fail($sformatf("%s: stream %0d line %h asked for behind a given-up line", what,
                         stream, expect_queue[stream][index].address));
        end else begin
          left.push_back(expect_queue[stream][index]);
        end
      end
      expect_queue[stream] = left;
    end

    start = cycle;
    while (cycle - start < 20_000) begin
      automatic bit busy = 0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (expect_queue[stream].size() != 0) busy = 1;
      end
      for (int id = 0; id < NUM_IDS; id++) if (id_queue[id].size() != 0) busy = 1;
      if (!busy) break;
      @(negedge clk);
    end
    foreach (aborted[index]) begin
      start = cycle;
      while (!drained_seen[aborted[index]] && cycle - start < 100) @(negedge clk);
      if (!drained_seen[aborted[index]]) begin
        fail($sformatf("%s: job %0d not reported drained", what, aborted[index]));
      end
    end
    repeat (4) @(negedge clk);
    if (!rd_fe_drained) fail($sformatf("%s: front end drained not reported", what));
    check_idle(what);
    $display("MEASURE %s: latest read address first presented %0d cycles after the hold", what,
             hold_late_first);

    // Unit reset under the hold, which is still on for a while after it
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    scoreboard_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    issued_before = bursts_issued;
    for (int index = 0; index < 12; index++) begin
      add_command($urandom_range(NUM_STREAMS - 1), job_tag_t'($urandom_range(NUM_JOB_TAGS - 1)),
                  $urandom_range(1, 70), $urandom_range(20));
    end
    repeat (24) @(negedge clk);
    if (bursts_issued != issued_before) begin
      fail($sformatf("%s: reads issued under the hold after the reset", what));
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (expect_queue[stream].size() != 0) fail($sformatf("%s: command taken under the hold", what));
    end
    reg_rd_hold = 1'b0;
    hold_watch  = 0;
    wait_done({what, " after the reset"}, 20_000);
    check_idle({what, " after the reset"});
  endtask

  // Commands on five streams when the hold comes: the front end's 8-line read cut at a 4 KB
  // line after its first burst, with a descriptor read waiting at the port behind it, a leaf
  // and a decoder column in the middle of commands of several bursts, and second commands
  // waiting at two ports. Jobs 1 and 2 are aborted after it, job 3 is not.
  task automatic test_hold();
    /*verilator no_inline_task*/
    longint start;
    set_consumers(100, 0);
    add_command(STREAM_LEAF + 2, 1, 300, 0, 10);
    add_command(STREAM_LEAF + 2, 1, 40);
    add_command(STREAM_SIDE_A, 2, 200, 0, 50);
    add_command(STREAM_SIDE_B, 2, 20, 30);
    add_command(STREAM_LEAF + 9, 3, 90, 0, 0);
    add_command(STREAM_LEAF + 9, 3, 16);
    add_command(STREAM_FRONTEND, 0, 8, 40, 60);
    add_command(STREAM_FRONTEND, 0, 1);
    start = cycle;
    do @(negedge clk);
    while (!(taken_lines[STREAM_FRONTEND] == 8 &&
             u_dut.u_issue.command_valid_q[STREAM_FRONTEND] &&
             u_dut.u_issue.command_remaining_q[STREAM_FRONTEND] == 32'd4 &&
             !(u_dut.issue_valid_q && u_dut.issue_stream_q == stream_t'(STREAM_FRONTEND))) &&
           cycle - start < 5000);
    if (cycle - start >= 5000) fail("the front end read was never part issued");
    raise_hold("hold");
    if (ar_low_cycles == 0 && (!u_dut.u_issue.command_valid_q[STREAM_FRONTEND] ||
        !unit_rd_cmd_valid[STREAM_FRONTEND] || !unit_rd_cmd_valid[STREAM_LEAF+2])) begin
      fail("hold: the front end read was not part issued with commands waiting at the ports");
    end
    hold_drain("hold", '{1, 2});
    if (lines_delivered[STREAM_FRONTEND] < 4) fail("hold: the front end's first burst was lost");
  endtask

  // Random traffic with the hold at a random time and a random set of jobs aborted after it
  task automatic test_hold_random();
    /*verilator no_inline_task*/
    job_tag_t aborted[$];
    set_consumers(40, 1);
    for (int index = 0; index < 120; index++) begin
      int stream = $urandom_range(NUM_STREAMS - 1);
      int lines = ($urandom_range(3) == 0) ? $urandom_range(1, 8) : $urandom_range(1, 200);
      add_command(stream, job_tag_t'($urandom_range(NUM_JOB_TAGS - 1)), lines,
                  $urandom_range(3000));
    end
    repeat ($urandom_range(600, 2500)) @(posedge clk);
    do @(negedge clk); while (partial_commands() == 0);
    raise_hold("hold_random");
    for (int job = 0; job < NUM_JOB_TAGS; job++) begin
      if ($urandom_range(1)) aborted.push_back(job_tag_t'(job));
    end
    hold_drain("hold_random", aborted);
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 200;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 40;
    if (!$value$plusargs("ar_stall=%d", ar_stall_percent)) ar_stall_percent = 20;
    if (!$value$plusargs("r_stall=%d", r_stall_percent)) r_stall_percent = 20;
    if (!$value$plusargs("errors=%d", error_per_mille)) error_per_mille = 0;
    if (!$value$plusargs("interleave=%d", interleave)) interleave = 1;
    if (!$value$plusargs("aborts=%d", aborts)) aborts = 0;
    if (!$value$plusargs("ar_low=%d", ar_low_cycles)) ar_low_cycles = 0;
    void'($urandom(seed));
    $display("test %s seed %0d latency %0d", test_name, seed, latency);

    cycle = 0;
    errors = 0;
    bursts_issued = 0;
    bursts_outstanding_max = 0;
    error_watch_burst = -1;
    error_watch_others = -1;
    lines_total = 0;
    poisoned_lines = 0;
    poison_allowed = 0;
    error_lines_seen = 0;
    ras_correctable = 0;
    ras_uncorrectable = 0;
    ras_parity = 0;
    inject_taken_count = 0;
    faults_seen = 0;
    next_address = 48'h0001_0000_0000;
    seq_rd_abort_valid = 1'b0;
    seq_rd_abort_job = '0;
    reg_rd_hold = 1'b0;
    ar_forced_low = 1'b0;
    ras_rd_inject = '0;
    unit_rd_cmd = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      lines_delivered[stream] = 0;
      taken_lines[stream] = 0;
    end
    model_reset();
    scoreboard_reset();
    set_consumers(100, 0);
    apply_reset(5);

    case (test_name)
      "basic": test_basic();
      "random": test_random(160);
      "rate": test_rate();
      "stall": test_stall();
      "one_column": test_one_column();
      "leaf_slots": test_leaf_slots();
      "leaf_issue": test_leaf_issue();
      "slverr_last": test_slverr_last();
      "abort": test_abort();
      "abort_offered": test_abort_offered();
      "reset": test_reset();
      "frontend_job": test_frontend_job();
      "ecc": test_ecc();
      "ecc_corrected": test_ecc_corrected();
      "frontend_corrected": test_frontend_corrected();
      "scrub": test_scrub();
      "beat_parity_data": test_beat_parity("data");
      "beat_parity_error": test_beat_parity("error");
      "beat_parity_id": test_beat_parity("id");
      "beat_parity_id_copy": test_beat_parity("id_copy");
      "hold": test_hold();
      "hold_random": test_hold_random();
      default: fail({"unknown test ", test_name});
    endcase

    $display("%0d lines delivered in %0d cycles, %0d bursts, at most %0d outstanding", lines_total,
             cycle, bursts_issued, bursts_outstanding_max);
    $display("%0d lines flagged with a bus error, %0d faults reported", error_lines_seen,
             faults_seen);
    if (corrected_marks_total() > ras_correctable) begin
      fail($sformatf("%0d lines marked corrected for %0d corrected reads", corrected_marks_total(),
                     ras_correctable));
    end
    if (corrected_total() > ras_correctable) begin
      fail($sformatf("%0d corrected lines reported for %0d corrected reads", corrected_total(),
                     ras_correctable));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule

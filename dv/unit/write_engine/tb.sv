module tb;
  import rh_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam longint unsigned JOB_REGION = 64'h10_0000_0000;  // job j buffers at (j + 1) * this
  localparam longint unsigned STATUS_REGION = 64'h0000_1000_0000;
  localparam longint unsigned MSI_REGION = 64'h0000_2000_0000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                  m_axi_awvalid;
  logic                                  m_axi_awready;
  axi_id_t                               m_axi_awid;
  addr_t                                 m_axi_awaddr;
  logic        [AXI_LEN_W-1:0]           m_axi_awlen;
  logic        [2:0]                     m_axi_awsize;
  logic        [1:0]                     m_axi_awburst;
  logic                                  m_axi_wvalid;
  logic                                  m_axi_wready;
  line_t                                 m_axi_wdata;
  strb_t                                 m_axi_wstrb;
  logic                                  m_axi_wlast;
  logic                                  m_axi_bvalid;
  logic                                  m_axi_bready;
  axi_id_t                               m_axi_bid;
  logic        [1:0]                     m_axi_bresp;
  logic        [NUM_WR_STREAMS-1:0]      seq_wr_open_valid;
  logic        [NUM_WR_STREAMS-1:0]      wr_seq_open_ready;
  wr_open_t    [NUM_WR_STREAMS-1:0]      seq_wr_open;
  logic        [NUM_WR_STREAMS-1:0]      unit_wr_valid;
  logic        [NUM_WR_STREAMS-1:0]      wr_unit_ready;
  wr_bytes_t   [NUM_WR_STREAMS-1:0]      unit_wr_bytes;
  logic        [NUM_WR_STREAMS-1:0]      unit_wr_poison;
  logic        [NUM_WR_LINE_PORTS-1:0]   unit_wr_line_valid;
  logic        [NUM_WR_LINE_PORTS-1:0]   wr_unit_line_ready;
  wr_line_t    [NUM_WR_LINE_PORTS-1:0]   unit_wr_line;
  logic                                  seq_wr_job_valid;
  job_tag_t                              seq_wr_job_tag;
  buffer_t     [3:0]                     seq_wr_job_buffers;
  logic                                  seq_wr_settle_valid;
  job_tag_t                              seq_wr_settle_job;
  logic                                  wr_seq_settled_valid;
  wr_settled_t                           wr_seq_settled;
  logic                                  seq_wr_abort_valid;
  job_tag_t                              seq_wr_abort_job;
  logic                                  wr_fe_ack_valid;
  wr_ack_t                               wr_fe_ack;
  logic                                  wr_fe_ack_poisoned;
  logic                                  wr_irq_ack_valid;
  wr_ack_t                               wr_irq_ack;
  logic        [NUM_RINGS-1:0]           wr_fe_ring_busy;
  logic        [NUM_JOB_TAGS-1:0]        wr_fe_job_busy;
  ras_event_t                            wr_ras_event;
  ras_inject_t                           ras_wr_inject;
  logic                                  wr_ras_inject_taken;

  logic fe_wr_hold = 1'b0;
  logic fe_wr_soft_answered = 1'b0;

  rh_write_engine u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fe_wr_hold           (fe_wr_hold),
      .fe_wr_soft_answered  (fe_wr_soft_answered),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .seq_wr_open_valid    (seq_wr_open_valid),
      .wr_seq_open_ready    (wr_seq_open_ready),
      .seq_wr_open          (seq_wr_open),
      .unit_wr_valid        (unit_wr_valid),
      .wr_unit_ready        (wr_unit_ready),
      .unit_wr_bytes        (unit_wr_bytes),
      .unit_wr_poison       (unit_wr_poison),
      .unit_wr_line_valid   (unit_wr_line_valid),
      .wr_unit_line_ready   (wr_unit_line_ready),
      .unit_wr_line         (unit_wr_line),
      .seq_wr_job_valid     (seq_wr_job_valid),
      .seq_wr_job_tag       (seq_wr_job_tag),
      .seq_wr_job_buffers   (seq_wr_job_buffers),
      .seq_wr_settle_valid  (seq_wr_settle_valid),
      .seq_wr_settle_job    (seq_wr_settle_job),
      .wr_seq_settled_valid (wr_seq_settled_valid),
      .wr_seq_settled       (wr_seq_settled),
      .seq_wr_abort_valid   (seq_wr_abort_valid),
      .seq_wr_abort_job     (seq_wr_abort_job),
      .wr_fe_ack_valid      (wr_fe_ack_valid),
      .wr_fe_ack            (wr_fe_ack),
      .wr_fe_ack_poisoned   (wr_fe_ack_poisoned),
      .wr_irq_ack_valid     (wr_irq_ack_valid),
      .wr_irq_ack           (wr_irq_ack),
      .wr_fe_ring_busy      (wr_fe_ring_busy),
      .wr_fe_job_busy       (wr_fe_job_busy),
      .wr_ras_event         (wr_ras_event),
      .ras_wr_scrub         ('0),
      .wr_ras_scrub_event   (),
      .ras_wr_inject        (ras_wr_inject),
      .wr_ras_inject_taken  (wr_ras_inject_taken)
  );

  // ==========================================================================
  // RESULT BOOKKEEPING
  // ==========================================================================
  int  errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // ==========================================================================
  // AXI SUBORDINATE MODEL
  // ==========================================================================
  typedef struct {
    int unsigned     id;
    longint unsigned address;
    int unsigned     beats;
  } aw_t;

  typedef struct {
    int unsigned     id;
    longint unsigned address;
    logic [1:0]      resp;
    longint unsigned due;
  } b_t;

  byte unsigned    memory [longint unsigned];
  aw_t             aw_queue [$];
  b_t              b_queue [NUM_JOB_TAGS + 4][$];
  int unsigned     w_beat = 0;
  int unsigned     aw_ready_percent = 100;
  int unsigned     w_ready_percent = 100;
  int unsigned     b_ready_percent = 100;
  int unsigned     latency_min = 4;
  int unsigned     latency_max = 30;
  bit              w_hold = 1'b0;  // the test holds wready low
  longint unsigned bad_lines [longint unsigned];  // burst start address to response
  int unsigned     outstanding [NUM_JOB_TAGS];  // AWs of each job's region without B
  int unsigned     aw_count = 0;
  int unsigned     w_count = 0;
  longint unsigned first_bad [NUM_JOB_TAGS];
  bit              first_bad_seen [NUM_JOB_TAGS];
  longint unsigned last_w_cycle = 0;
  longint unsigned status_b_cycle = 0;

  // Which job a data address belongs to, or -1 for status and MSI lines
  function automatic int job_of(input longint unsigned address);
    if (address >= JOB_REGION && address < JOB_REGION * (NUM_JOB_TAGS + 1)) begin
      return int'(address / JOB_REGION) - 1;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    m_axi_awready <= ($urandom_range(99) < aw_ready_percent);
  end

  // Address channel
  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready) begin
      aw_t entry;
      longint unsigned start;
      start = longint'(m_axi_awaddr);
      entry.id      = m_axi_awid;
      entry.address = start;
      entry.beats   = int'(m_axi_awlen) + 1;
      if (m_axi_awsize != 3'd6) fail($sformatf("awsize %0d", m_axi_awsize));
      if (m_axi_awburst != 2'b01) fail("awburst is not INCR");
      if (entry.beats > MAX_BURST_BEATS) fail($sformatf("burst of %0d beats", entry.beats));
      if (start[5:0] != 0) fail($sformatf("unaligned AW %h", start));
      if ((start % 4096) + entry.beats * 64 > 4096) begin
        fail($sformatf("burst at %h of %0d beats crosses 4 KB", start, entry.beats));
      end
      if (job_of(start) >= 0) outstanding[job_of(start)]++;
      aw_queue.push_back(entry);
      aw_count++;
    end
  end

  // Data channel: beats land in memory in AW order
  always @(posedge clk) begin
    if (rst_n && m_axi_wvalid && m_axi_wready) begin
      if (aw_queue.size() == 0) begin
        fail("W beat with no AW accepted before it");
      end else begin
        aw_t             head;
        longint unsigned line;
        head = aw_queue[0];
        line = head.address + 64 * w_beat;
        for (int lane = 0; lane < 64; lane++) begin
          if (m_axi_wstrb[lane]) memory[line+lane] = m_axi_wdata[lane*8+:8];
        end
        if (m_axi_wlast != (w_beat == head.beats - 1)) begin
          fail($sformatf("wlast %0d on beat %0d of %0d", m_axi_wlast, w_beat, head.beats));
        end
        w_count++;
        last_w_cycle = cycle;
        if (w_beat == head.beats - 1) begin
          b_t response;
          response.id      = head.id;
          response.address = head.address;
          response.resp    = bad_lines.exists(head.address) ? 2'(bad_lines[head.address]) :
              AXI_RESP_OKAY;
          response.due     = cycle + $urandom_range(latency_max, latency_min);
          b_queue[head.id].push_back(response);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
    end
    // W is taken only for an accepted AW, like the top-level memory model
    m_axi_wready <= rst_n && !w_hold && aw_queue.size() != 0 &&
        ($urandom_range(99) < w_ready_percent);
  end

  // Response channel: any ID whose oldest response is due, so IDs reorder
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bvalid <= 1'b0;
    end else begin
      if (m_axi_bvalid && m_axi_bready) begin
        b_t done;
        done = b_queue[m_axi_bid].pop_front();
        if (job_of(done.address) >= 0) begin
          int job;
          job = job_of(done.address);
          outstanding[job]--;
          if (done.resp != AXI_RESP_OKAY && !first_bad_seen[job]) begin
            first_bad_seen[job] = 1'b1;
            first_bad[job]      = done.address;
          end
        end else begin
          status_b_cycle = cycle;
        end
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        automatic int candidates[$];
        m_axi_bvalid <= 1'b0;
        for (int id = 0; id < NUM_JOB_TAGS + 4; id++) begin
          if (b_queue[id].size() != 0 && b_queue[id][0].due <= cycle) candidates.push_back(id);
        end
        if (candidates.size() != 0 && $urandom_range(99) < b_ready_percent) begin
          int pick;
          pick = candidates[$urandom_range(candidates.size() - 1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= axi_id_t'(pick);
          m_axi_bresp  <= b_queue[pick][0].resp;
        end
      end
    end
  end

  // ==========================================================================
  // STREAM AND LINE DRIVERS
  // ==========================================================================
  wr_bytes_t beat_queue [NUM_WR_STREAMS][$];
  int unsigned stream_gap_percent = 0;
  wr_line_t line_queue [NUM_WR_LINE_PORTS][$];
  bit stream_pause [NUM_WR_STREAMS];
  bit line_flush = 1'b0;  // the data line producer drops its unsent lines, as at its abort
  // Beats presented on each stream since reset, with their bytes, and the one
  // beat sent with the poison flag
  longint unsigned beats_sent [NUM_WR_STREAMS];
  longint unsigned bytes_sent [NUM_WR_STREAMS];
  longint signed poison_at [NUM_WR_STREAMS] = '{-1, -1};
  longint unsigned poison_offset [NUM_WR_STREAMS];
  int unsigned poison_count [NUM_WR_STREAMS];
  longint unsigned bytes_before_round;

  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream_driver
    always @(posedge clk) begin
      if (!rst_n) begin
        unit_wr_valid[stream] <= 1'b0;
      end else if (!unit_wr_valid[stream] || wr_unit_ready[stream]) begin
        if (unit_wr_valid[stream]) void'(beat_queue[stream].pop_front());
        unit_wr_valid[stream] <= 1'b0;
        unit_wr_poison[stream] <= 1'b0;
        if (beat_queue[stream].size() != 0 && !stream_pause[stream] &&
            $urandom_range(99) >= stream_gap_percent) begin
          unit_wr_valid[stream] <= 1'b1;
          unit_wr_bytes[stream] <= beat_queue[stream][0];
          if (longint'(beats_sent[stream]) == poison_at[stream]) begin
            unit_wr_poison[stream] <= 1'b1;
            poison_offset[stream] = bytes_sent[stream];
            poison_count[stream] = int'(beat_queue[stream][0].count);
          end
          beats_sent[stream]++;
          bytes_sent[stream] += longint'(beat_queue[stream][0].count);
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_WR_LINE_PORTS; port++) begin : g_line_driver
    always @(posedge clk) begin
      if (!rst_n) begin
        unit_wr_line_valid[port] <= 1'b0;
      end else if (line_flush && port == WR_PORT_DATA) begin
        unit_wr_line_valid[port] <= 1'b0;
        line_queue[port].delete();
      end else if (!unit_wr_line_valid[port] || wr_unit_line_ready[port]) begin
        if (unit_wr_line_valid[port]) void'(line_queue[port].pop_front());
        unit_wr_line_valid[port] <= 1'b0;
        if (line_queue[port].size() != 0) begin
          unit_wr_line_valid[port] <= 1'b1;
          unit_wr_line[port]       <= line_queue[port][0];
        end
      end
    end
  end

  // ==========================================================================
  // ACK AND SETTLE MONITORS
  // ==========================================================================
  wr_settled_t settled [NUM_JOB_TAGS];
  int unsigned settled_count [NUM_JOB_TAGS];
  int unsigned fe_acks = 0;
  int unsigned fe_ack_errors = 0;
  int unsigned fe_ack_poisoned = 0;
  ring_t       fe_ack_ring;
  ring_t       irq_ack_ring;
  int unsigned irq_acks = 0;
  int unsigned irq_ack_errors = 0;
  int unsigned ras_events = 0;
  int unsigned inject_taken = 0;

  // An armed flip is held until the engine takes it, as in the RAS unit
  always @(posedge clk) begin
    if (rst_n && wr_ras_inject_taken) begin
      ras_wr_inject <= '0;
      inject_taken++;
    end
  end
  int unsigned ras_corrected = 0;
  ras_event_t  ras_last;

  always @(posedge clk) begin
    if (rst_n && wr_seq_settled_valid) begin
      int job;
      job = int'(wr_seq_settled.job);
      settled[job] = wr_seq_settled;
      settled_count[job]++;
      // The engine's own B for this job was seen a cycle or more before
      if (outstanding[job] != 0) begin
        fail($sformatf("job %0d settled with %0d writes awaiting B", job, outstanding[job]));
      end
    end
    if (rst_n && wr_fe_ack_valid) begin
      fe_acks++;
      if (wr_fe_ack.error) fe_ack_errors++;
      if (wr_fe_ack_poisoned) fe_ack_poisoned++;
      fe_ack_ring = wr_fe_ack.ring;
      if (wr_fe_ack.kind != WR_KIND_STATUS) fail("status ack of the wrong kind");
    end
    if (rst_n && wr_irq_ack_valid) begin
      irq_acks++;
      if (wr_irq_ack.error) irq_ack_errors++;
      irq_ack_ring = wr_irq_ack.ring;
      if (wr_irq_ack.kind != WR_KIND_MSI) fail("MSI ack of the wrong kind");
    end
    if (rst_n && wr_ras_event.valid) begin
      ras_events++;
      ras_last = wr_ras_event;
      if (wr_ras_event.kind == RAS_CORRECTABLE) ras_corrected++;
    end
  end

  // SOFT RESET MARKS
  // A status or MSI ack is marked late when its B was taken while
  // fe_wr_soft_answered was high, and a dropped line's ack when the hold was
  // up as it was dropped. The ack comes two cycles after its B.
  localparam axi_id_t STATUS_ID = axi_id_t'(NUM_JOB_TAGS);
  localparam axi_id_t MSI_ID = axi_id_t'(NUM_JOB_TAGS + 1);

  bit          status_b_seen [2];
  bit          status_b_late [2];
  bit          msi_b_seen [2];
  bit          msi_b_late [2];
  bit          hold_prev = 1'b0;
  int unsigned fe_acks_late = 0;
  int unsigned irq_acks_late = 0;
  bit          fe_ack_late;
  bit          irq_ack_late;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_b_seen = '{default: 1'b0};
      msi_b_seen    = '{default: 1'b0};
      hold_prev     = 1'b0;
    end else begin
      if (wr_fe_ack_valid) begin
        bit expected;
        expected    = status_b_seen[1] ? status_b_late[1] : hold_prev;
        fe_ack_late = wr_fe_ack.soft_late;
        if (wr_fe_ack.soft_late) fe_acks_late++;
        if (wr_fe_ack.soft_late != expected) begin
          fail($sformatf("status ack of ring %0d marked %0d, expected %0d", wr_fe_ack.ring,
                         wr_fe_ack.soft_late, expected));
        end
      end
      if (wr_irq_ack_valid) begin
        bit expected;
        expected     = msi_b_seen[1] ? msi_b_late[1] : hold_prev;
        irq_ack_late = wr_irq_ack.soft_late;
        if (wr_irq_ack.soft_late) irq_acks_late++;
        if (wr_irq_ack.soft_late != expected) begin
          fail($sformatf("MSI ack of ring %0d marked %0d, expected %0d", wr_irq_ack.ring,
                         wr_irq_ack.soft_late, expected));
        end
      end
      status_b_seen[1] = status_b_seen[0];
      status_b_late[1] = status_b_late[0];
      msi_b_seen[1]    = msi_b_seen[0];
      msi_b_late[1]    = msi_b_late[0];
      status_b_seen[0] = m_axi_bvalid && m_axi_bready && m_axi_bid == STATUS_ID;
      msi_b_seen[0]    = m_axi_bvalid && m_axi_bready && m_axi_bid == MSI_ID;
      status_b_late[0] = fe_wr_soft_answered;
      msi_b_late[0]    = fe_wr_soft_answered;
      hold_prev        = fe_wr_hold;
    end
  end

  // ==========================================================================
  // TEST HELPERS
  // ==========================================================================
  byte unsigned expected [longint unsigned];
  longint unsigned allowed_low [$];
  longint unsigned allowed_high [$];

  task automatic wait_cycles(input int count);
    /*verilator no_inline_task*/
    repeat (count) @(posedge clk);
  endtask

  function automatic longint unsigned job_base(input int job, input int buffer);
    return JOB_REGION * (job + 1) + 64'h1000_0000 * buffer;
  endfunction

  // Registers a job whose four buffers sit in its region with the given capacities
  task automatic register_job(input int job, input longint unsigned capacity[4]);
    /*verilator no_inline_task*/
    @(posedge clk);
    seq_wr_job_valid <= 1'b1;
    seq_wr_job_tag   <= job_tag_t'(job);
    for (int buffer = 0; buffer < 4; buffer++) begin
      seq_wr_job_buffers[buffer].address  <= job_base(job, buffer);
      seq_wr_job_buffers[buffer].capacity <= capacity[buffer];
      allowed_low.push_back(job_base(job, buffer));
      allowed_high.push_back(job_base(job, buffer) + capacity[buffer]);
    end
    @(posedge clk);
    seq_wr_job_valid <= 1'b0;
  endtask

  task automatic open_stream(input int stream, input int job, input longint unsigned address,
                             input longint unsigned capacity);
    @(posedge clk);
    seq_wr_open_valid[stream]       <= 1'b1;
    seq_wr_open[stream].job         <= job_tag_t'(job);
    seq_wr_open[stream].address     <= addr_t'(address);
    seq_wr_open[stream].capacity    <= capacity;
    do @(posedge clk); while (!wr_seq_open_ready[stream]);
    seq_wr_open_valid[stream] <= 1'b0;
  endtask

  // Queues total bytes in beats of random size; the first limit bytes are expected
  task automatic queue_stream(input int stream, input longint unsigned address,
                              input longint unsigned total, input longint unsigned limit,
                              input int min_count, input int max_count);
    longint unsigned sent = 0;
    while (sent < total || total == 0) begin
      wr_bytes_t beat;
      int count;
      count = $urandom_range(max_count, min_count);
      if (sent + count > total) count = int'(total - sent);
      beat       = '0;
      beat.count = WR_COUNT_W'(count);
      for (int lane = 0; lane < count; lane++) begin
        byte unsigned value;
        value = 8'($urandom);
        beat.data[lane*8+:8] = value;
        if (sent + lane < limit) expected[address+sent+lane] = value;
      end
      sent += count;
      beat.last = sent >= total;
      beat_queue[stream].push_back(beat);
      if (total == 0) break;
    end
  endtask

  task automatic settle(input int job);
    /*verilator no_inline_task*/
    @(posedge clk);
    seq_wr_settle_valid <= 1'b1;
    seq_wr_settle_job   <= job_tag_t'(job);
    @(posedge clk);
    seq_wr_settle_valid <= 1'b0;
  endtask

  task automatic wait_settled(input int job, input int count);
    /*verilator no_inline_task*/
    while (settled_count[job] < count) @(posedge clk);
  endtask

  task automatic wait_streams_idle();
    /*verilator no_inline_task*/
    while (beat_queue[0].size() != 0 || beat_queue[1].size() != 0) @(posedge clk);
    wait_cycles(4);
  endtask

  // Every expected byte is in memory, and nothing lies outside the allowed ranges
  function automatic void check_memory(input bit exact);
    foreach (expected[address]) begin
      if (!memory.exists(address)) begin
        if (exact) fail($sformatf("byte at %h was not written", address));
      end else if (memory[address] != expected[address]) begin
        fail($sformatf("byte at %h is %h, expected %h", address, memory[address],
                       expected[address]));
      end
    end
    foreach (memory[address]) begin
      bit inside_range = 1'b0;
      for (int range = 0; range < allowed_low.size(); range++) begin
        if (address >= allowed_low[range] && address < allowed_high[range]) inside_range = 1'b1;
      end
      if (!inside_range) fail($sformatf("write outside every buffer at %h", address));
      if (exact && !expected.exists(address)) fail($sformatf("unexpected byte at %h", address));
    end
  endfunction

  function automatic wr_line_t make_line(input wr_kind_e kind, input int job, input int ring,
                                         input longint unsigned address, input strb_t strobe);
    wr_line_t line;
    line         = '0;
    line.kind    = kind;
    line.job     = job_tag_t'(job);
    line.ring    = ring_t'(ring);
    line.address = addr_t'(address);
    line.strobe  = strobe;
    for (int word = 0; word < 16; word++) line.data[word*32+:32] = $urandom;
    return line;
  endfunction

  function automatic void expect_line(input wr_line_t line);
    for (int lane = 0; lane < 64; lane++) begin
      if (line.strobe[lane]) expected[longint'(line.address)+lane] = line.data[lane*8+:8];
    end
  endfunction

  function automatic void check_settled(input int job, input bit want_error,
                                        input bit want_overflow,
                                        input longint unsigned want_bytes, input bit check_bytes);
    if (settled[job].error != want_error) begin
      fail($sformatf("job %0d settled error %0d, expected %0d", job, settled[job].error,
                     want_error));
    end
    if (settled[job].overflow != want_overflow) begin
      fail($sformatf("job %0d settled overflow %0d, expected %0d", job, settled[job].overflow,
                     want_overflow));
    end
    if (check_bytes && settled[job].bytes_written != want_bytes) begin
      fail($sformatf("job %0d wrote %0d bytes, expected %0d", job, settled[job].bytes_written,
                     want_bytes));
    end
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  longint unsigned big[4] = '{64'h100_0000, 64'h100_0000, 64'h100_0000, 64'h100_0000};

  // Random byte counts on both streams of two jobs, against the memory image
  task automatic test_streams();
    /*verilator no_inline_task*/
    longint unsigned total0, total1;
    register_job(0, big);
    register_job(1, big);
    total0 = 64'($urandom_range(20000, 3000));
    total1 = 64'($urandom_range(20000, 3000));
    // Start inside a 4 KB page so the first burst is split early
    open_stream(0, 0, job_base(0, 0) + 64'hF40, 64'h10_0000);
    open_stream(1, 1, job_base(1, 2) + 64'h7C0, 64'h10_0000);
    queue_stream(0, job_base(0, 0) + 64'hF40, total0, total0, 0, 64);
    queue_stream(1, job_base(1, 2) + 64'h7C0, total1, total1, 1, 64);
    wait_streams_idle();
    settle(0);
    settle(1);
    wait_settled(0, 1);
    wait_settled(1, 1);
    check_settled(0, 1'b0, 1'b0, total0, 1'b1);
    check_settled(1, 1'b0, 1'b0, total1, 1'b1);

    // A second stream of job 0 on another buffer, after the first has settled
    register_job(0, big);
    total0 = 64'($urandom_range(5000, 100));
    open_stream(0, 0, job_base(0, 1), 64'h10_0000);
    queue_stream(0, job_base(0, 1), total0, total0, 1, 64);
    wait_streams_idle();
    settle(0);
    wait_settled(0, 2);
    check_settled(0, 1'b0, 1'b0, total0, 1'b1);
    check_memory(1'b1);
  endtask

  // ==========================================================================
  // PARITY ERRORS TO THEIR OWNERS
  // ==========================================================================
  // A flip is made by forcing the head of a queue to its value with chosen bits
  // inverted until that entry is popped, so the FIFO's own parity and the copies
  // of the tag see the same damaged word.
  // The forced values live in the module, because a force holds its
  // expression after the task that made it has moved on.
  logic [1023:0] flip_value;
  logic [1023:0] head_value;
  logic [   1:0] track_flip;

  `define FLIP_HEAD(FIFO, MASK) \
    begin \
      do @(negedge clk); while (!FIFO.pop_valid); \
      flip_value = 1024'(FIFO.head) ^ (MASK); \
      force FIFO.head = flip_value[$bits(FIFO.head)-1:0]; \
      #0; \
      while (!(FIFO.pop_valid && FIFO.pop_ready)) @(negedge clk); \
      @(negedge clk); \
      release FIFO.head; \
    end

  // Bits of a queue entry, from the top: the FIFO parity, the tag parity of the
  // entry's own field, the second copy of the tag and its parity
  function automatic logic [1023:0] bit_at(input int index);
    return 1024'(1) << index;
  endfunction

  // As FLIP_HEAD, with the job of the head's owner taken before the flip from
  // its first copy, whose lowest bit is OWNER_LOW
  `define FLIP_OWNED_HEAD(FIFO, OWNER_LOW, MASK, JOB) \
    begin \
      rh_write_pkg::w_owner_t owner_value; \
      do @(negedge clk); while (!FIFO.pop_valid); \
      head_value = 1024'(FIFO.head); \
      owner_value = rh_write_pkg::w_owner_t'(head_value >> (OWNER_LOW)); \
      JOB = int'(owner_value.job); \
      flip_value = head_value ^ (MASK); \
      force FIFO.head = flip_value[$bits(FIFO.head)-1:0]; \
      #0; \
      while (!(FIFO.pop_valid && FIFO.pop_ready)) @(negedge clk); \
      @(negedge clk); \
      release FIFO.head; \
    end

  // Every byte written lies in a buffer of some job
  function automatic void check_inside(input string name);
    foreach (memory[address]) begin
      bit inside_range = 1'b0;
      for (int range = 0; range < allowed_low.size(); range++) begin
        if (address >= allowed_low[range] && address < allowed_high[range]) inside_range = 1'b1;
      end
      if (!inside_range) begin
        fail($sformatf("%s: write outside every buffer at %h", name, address));
        break;
      end
    end
  endfunction

  // Flips the stored word of the next tracking write of one job
  task automatic flip_track(input int job, input logic [1:0] flip);
    /*verilator no_inline_task*/
    do @(negedge clk);
    while (!(u_dut.u_response.push_valid_q && u_dut.u_response.push_job_q == job_tag_t'(job)));
    track_flip = flip;
    force u_dut.u_response.u_track.inject = track_flip;
    @(negedge clk);
    release u_dut.u_response.u_track.inject;
  endtask

  // Jobs 0 and 1 write on both streams, job 2 on the line port, and one flip
  // lands in the queue named by place. Exactly the jobs in want fail.
  task automatic parity_round(input int place, input bit [2:0] want_given, input int round);
    /*verilator no_inline_task*/
    longint unsigned total0, total1;
    int unsigned     top;
    int              owner_job;
    bit [2:0]        want;
    int unsigned     burst_bits;
    longint unsigned line_bytes = 0;
    want = want_given;
    burst_bits = $bits(rh_write_pkg::wr_burst_t);
    bytes_before_round = bytes_sent[1];
    register_job(0, big);
    register_job(1, big);
    register_job(2, big);
    total0 = 64'($urandom_range(20000, 8000));
    total1 = 64'($urandom_range(20000, 8000));
    open_stream(0, 0, job_base(0, 0), 64'h100_0000);
    open_stream(1, 1, job_base(1, 1), 64'h100_0000);
    queue_stream(0, job_base(0, 0), total0, total0, 1, 64);
    queue_stream(1, job_base(1, 1), total1, total1, 1, 64);
    for (int index = 0; index < 40; index++) begin
      wr_line_t line;
      line = make_line(WR_KIND_DATA, 2, 0, job_base(2, 2) + 64 * index, '1);
      expect_line(line);
      line_bytes += 64;
      line_queue[WR_PORT_DATA].push_back(line);
    end
    // Every job has writes in the engine before the flip
    wait_cycles(40);
    case (place)
      // stream 0 burst: a byte count bit, then the job field, then both tag
      // parities. Below the copy of the job and length the entry holds the job,
      // the line, the length, the last bytes and the byte count, from the top.
      0: begin
        `FLIP_HEAD(u_dut.g_stream[0].u_packer.u_burst_queue, bit_at(0))
      end
      1: begin
        `FLIP_HEAD(u_dut.g_stream[0].u_packer.u_burst_queue, bit_at(burst_bits - 1))
      end
      2: begin
        top = $bits(u_dut.g_stream[0].u_packer.u_burst_queue.head) - 1;
        `FLIP_HEAD(u_dut.g_stream[0].u_packer.u_burst_queue,
                   bit_at(top - 1) | bit_at(burst_bits) | bit_at(0))
      end
      // data line: a strobe bit, then the job field, then both tag parities
      3: begin
        top = $bits(u_dut.u_line_check.u_queue.head) - 1;
        `FLIP_HEAD(u_dut.u_line_check.u_queue, bit_at(0))
      end
      4: begin
        top = $bits(u_dut.u_line_check.u_queue.head) - 1;
        `FLIP_HEAD(u_dut.u_line_check.u_queue, bit_at(top - 8))
      end
      5: begin
        top = $bits(u_dut.u_line_check.u_queue.head) - 1;
        `FLIP_HEAD(u_dut.u_line_check.u_queue,
                   bit_at(top - 1) | bit_at(top - 4) | bit_at(0))
      end
      // job 1's response tracking, whose RAM region is the tag: one flipped
      // bit, which the code corrects, and two
      6: flip_track(1, 2'b10);
      8: flip_track(1, 2'b01);
      // a strobe bit of the W beat queue. Its head is on the W channel, so the
      // flip waits for a head that has just come up there. Only the job that
      // owns the beat fails.
      7: begin
        do @(negedge clk);
        while (!(m_axi_wvalid && m_axi_wready && u_dut.u_issue.u_w_out.count > 1));
        top = $bits(u_dut.u_issue.u_w_out.head) - 1;
        `FLIP_OWNED_HEAD(u_dut.u_issue.u_w_out, top - $bits(rh_write_pkg::w_owner_t),
                         bit_at(5), owner_job)
        want = 3'b001 << owner_job;
      end
      // stream 0 burst: line bit 36, far above every buffer, then the lowest
      // length bit. The burst is dropped and only job 0 fails.
      9: begin
        `FLIP_HEAD(u_dut.g_stream[0].u_packer.u_burst_queue,
                   bit_at(burst_bits - JOB_TAG_W - rh_write_pkg::LINE_ADDR_W + 36))
      end
      10: begin
        `FLIP_HEAD(u_dut.g_stream[0].u_packer.u_burst_queue,
                   bit_at(burst_bits - JOB_TAG_W - rh_write_pkg::LINE_ADDR_W -
                          rh_write_pkg::BURST_LEN_W))
      end
      // data line: an address bit far above every buffer
      11: begin
        `FLIP_HEAD(u_dut.u_line_check.u_queue, bit_at(64 + 512 + 46))
      end
      // a length bit in the first copy of a W burst entry, whose owner is its
      // lowest field, and a data bit of a W line: the owner alone fails
      12: begin
        top = $bits(u_dut.u_issue.u_w_burst_queue.head) - 1;
        `FLIP_OWNED_HEAD(u_dut.u_issue.u_w_burst_queue, top - $bits(rh_write_pkg::w_burst_t),
                         bit_at(top - $bits(rh_write_pkg::w_burst_t) + 17), owner_job)
        want = 3'b001 << owner_job;
      end
      13: begin
        `FLIP_HEAD(u_dut.u_issue.u_w_line_queue, bit_at(70))
      end
      // an uncorrectable word in stream 1's line buffer, which job 1 writes
      14: begin
        do @(negedge clk); while (!u_dut.g_stream[1].u_packer.line_write);
        force u_dut.g_stream[1].u_packer.u_line_buffer.inject = 2'b01;
        @(negedge clk);
        release u_dut.g_stream[1].u_packer.u_line_buffer.inject;
      end
      // a beat of stream 1 that failed its parity before the port
      15: begin
        poison_at[1] = longint'(beats_sent[1]) + 20;
        while (longint'(beats_sent[1]) <= poison_at[1]) @(posedge clk);
        poison_at[1] = -1;
      end
      default: fail($sformatf("no flip %0d", place));
    endcase
    wait_streams_idle();
    while (line_queue[WR_PORT_DATA].size() != 0) @(posedge clk);
    wait_cycles(10);
    settle(0);
    settle(1);
    settle(2);
    wait_settled(0, round);
    wait_settled(1, round);
    wait_settled(2, round);
    for (int job = 0; job < 3; job++) begin
      if (settled[job].poisoned != want[job] || settled[job].error != want[job]) begin
        fail($sformatf("flip %0d: job %0d settled error %0d poisoned %0d, expected %0d", place,
                       job, settled[job].error, settled[job].poisoned, want[job]));
      end
    end
    if (!want[0]) check_settled(0, 1'b0, 1'b0, total0, 1'b1);
    if (!want[1]) check_settled(1, 1'b0, 1'b0, total1, 1'b1);
    if (!want[2]) check_settled(2, 1'b0, 1'b0, line_bytes, 1'b1);
    if (ras_events == 0) fail($sformatf("flip %0d: no parity event", place));
    if (place == 15) begin
      // Each of the one or two lines that hold the beat is logged under stream
      // 1's FIFO number, and no byte of the beat is written
      longint unsigned start;
      if (ras_events > 2 || ras_last.kind != RAS_PARITY || ras_last.memory != MEM_FIFO ||
          ras_last.address != 24'd10) begin
        fail($sformatf("poisoned beat: %0d events, last kind %0d memory %0d address %0d",
                       ras_events, ras_last.kind, ras_last.memory, ras_last.address));
      end
      start = job_base(1, 1) + poison_offset[1] - bytes_before_round;
      for (int lane = 0; lane < poison_count[1]; lane++) begin
        if (memory.exists(start + lane)) begin
          fail($sformatf("poisoned beat: byte at %h written", start + lane));
          break;
        end
      end
    end
    ras_events = 0;
    check_inside($sformatf("flip %0d", place));
    // The bytes of the jobs that did not fail are all in memory
    foreach (expected[address]) begin
      if (job_of(address) >= 0 && !want[job_of(address)] &&
          (!memory.exists(address) || memory[address] != expected[address])) begin
        fail($sformatf("flip %0d: byte at %h of a job that did not fail", place, address));
        break;
      end
    end
    expected.delete();
    memory.delete();
  endtask

  task automatic test_parity_jobs();
    /*verilator no_inline_task*/
    parity_round(0, 3'b001, 1);
    parity_round(1, 3'b001, 2);
    parity_round(2, 3'b111, 3);
    parity_round(3, 3'b100, 4);
    parity_round(4, 3'b100, 5);
    parity_round(5, 3'b111, 6);
    parity_round(6, 3'b010, 7);
    parity_round(8, 3'b010, 8);
  endtask

  // A clean job on both streams and the line port lands exactly, so the
  // stream buffers kept their place after the dropped bursts
  task automatic clean_round(input int round);
    /*verilator no_inline_task*/
    longint unsigned total0, total1;
    longint unsigned line_bytes = 0;
    register_job(0, big);
    register_job(1, big);
    register_job(2, big);
    total0 = 64'($urandom_range(6000, 2000));
    total1 = 64'($urandom_range(6000, 2000));
    open_stream(0, 0, job_base(0, 3), 64'h100_0000);
    open_stream(1, 1, job_base(1, 3), 64'h100_0000);
    queue_stream(0, job_base(0, 3), total0, total0, 1, 64);
    queue_stream(1, job_base(1, 3), total1, total1, 1, 64);
    for (int index = 0; index < 8; index++) begin
      wr_line_t line;
      line = make_line(WR_KIND_DATA, 2, 0, job_base(2, 3) + 64 * index, '1);
      expect_line(line);
      line_bytes += 64;
      line_queue[WR_PORT_DATA].push_back(line);
    end
    wait_streams_idle();
    while (line_queue[WR_PORT_DATA].size() != 0) @(posedge clk);
    wait_cycles(10);
    settle(0);
    settle(1);
    settle(2);
    wait_settled(0, round);
    wait_settled(1, round);
    wait_settled(2, round);
    check_settled(0, 1'b0, 1'b0, total0, 1'b1);
    check_settled(1, 1'b0, 1'b0, total1, 1'b1);
    check_settled(2, 1'b0, 1'b0, line_bytes, 1'b1);
    check_memory(1'b1);
    expected.delete();
    memory.delete();
  endtask

  // A burst or line whose address or length is damaged is dropped: nothing
  // lands outside the buffers and only its own job fails
  task automatic test_parity_drop();
    /*verilator no_inline_task*/
    parity_round(9, 3'b001, 1);
    parity_round(10, 3'b001, 2);
    parity_round(11, 3'b100, 3);
    clean_round(4);
  endtask

  // A beat that failed its parity before the stream port fails its own job
  // alone, and the line that takes it is written with every strobe off
  task automatic test_parity_stream_poison();
    /*verilator no_inline_task*/
    parity_round(15, 3'b010, 1);
    clean_round(2);
  endtask

  // A damaged W path entry fails only the job that owns it
  task automatic test_parity_w_owner();
    /*verilator no_inline_task*/
    parity_round(7, 3'b000, 1);
    parity_round(12, 3'b000, 2);
    parity_round(13, 3'b100, 3);
    parity_round(14, 3'b010, 4);
    clean_round(5);
  endtask

  // A damaged status line is written to its own descriptor as a failed status
  // and acked as poisoned. A damaged MSI line writes nothing and is acked as an
  // error. A damaged tracking entry acks its own ring. No data job fails.
  task automatic ring_round(input int place, input int round);
    wr_line_t        line;
    longint unsigned address;
    longint unsigned total;
    int unsigned     top;
    int unsigned     status_before;
    int unsigned     irq_before;
    int unsigned     poisoned_before;
    int unsigned     errors_before;
    int unsigned     irq_errors_before;
    bit              msi;
    msi = place == 3 || place == 6;
    register_job(0, big);
    total = 64'($urandom_range(8000, 2000));
    open_stream(0, 0, job_base(0, 0), 64'h100_0000);
    queue_stream(0, job_base(0, 0), total, total, 1, 64);
    address = (msi ? MSI_REGION : STATUS_REGION) + 64'h40 * (round + 1);
    allowed_low.push_back(STATUS_REGION);
    allowed_high.push_back(MSI_REGION + 64'h1000);
    line = make_line(msi ? WR_KIND_MSI : WR_KIND_STATUS, 2, 5, address,
                     msi ? 64'hF : DESC_STATUS_STRB);
    status_before     = fe_acks;
    irq_before        = irq_acks;
    poisoned_before   = fe_ack_poisoned;
    errors_before     = fe_ack_errors;
    irq_errors_before = irq_ack_errors;
    w_hold = 1'b1;
    if (place == 4) begin
      inject_taken = 0;
      ras_wr_inject.single_bit = 1'b1;
    end
    line_queue[msi ? WR_PORT_MSI : WR_PORT_STATUS].push_back(line);
    fork
      begin
        wait_cycles(20);
        w_hold = 1'b0;
      end
    join_none
    case (place)
      // a data bit of the status line, then an address bit
      0: `FLIP_HEAD(u_dut.u_status_queue.u_queue, bit_at(70))
      1: begin
        top = $bits(u_dut.u_status_queue.u_queue.head) - 1;
        `FLIP_HEAD(u_dut.u_status_queue.u_queue, bit_at(64 + 512 + 9))
      end
      // the ring of the status tracking entry
      2: `FLIP_HEAD(u_dut.u_response.u_status_track, bit_at(1))
      // armed through the injection port before the line is pushed
      4: wait (inject_taken != 0);
      // a data bit of the line on its way to the W channel
      5, 6: `FLIP_HEAD(u_dut.u_issue.u_w_line_queue, bit_at(70))
      default: `FLIP_HEAD(u_dut.u_msi_queue.u_queue, bit_at(100))
    endcase
    while ((msi ? irq_acks : fe_acks) == (msi ? irq_before : status_before)) @(posedge clk);
    wait_streams_idle();
    settle(0);
    wait_settled(0, round);
    check_settled(0, 1'b0, 1'b0, total, 1'b1);
    if (ras_events == 0) fail($sformatf("ring flip %0d: no parity event", place));
    if (place == 4 && (inject_taken != 1 || ras_wr_inject != '0)) begin
      fail($sformatf("the armed flip was taken %0d times", inject_taken));
    end
    if (place == 4 && (ras_last.memory != MEM_FIFO || ras_last.unit != UNIT_WRITE)) begin
      fail($sformatf("injected flip logged as memory %0d unit %0d", ras_last.memory,
                     ras_last.unit));
    end
    ras_events = 0;
    if (msi) begin
      if (irq_ack_errors != irq_errors_before + 1) fail("damaged MSI not acked as an error");
      if (irq_ack_ring != ring_t'(5)) fail($sformatf("MSI ack to ring %0d", irq_ack_ring));
      for (int lane = 0; lane < 64; lane++) begin
        if (memory.exists(address + lane)) fail("a damaged MSI line wrote a byte");
      end
    end else begin
      if (fe_ack_poisoned != poisoned_before + 1) fail("damaged status not acked as poisoned");
      if (fe_ack_errors != errors_before) fail("damaged status acked as a bus error");
      if (fe_ack_ring != ring_t'(5)) fail($sformatf("status ack to ring %0d", fe_ack_ring));
      for (int lane = 0; lane < 32; lane++) begin
        byte unsigned want;
        want = (place == 2) ? line.data[lane*8+:8] : 8'h00;
        if (place != 2 && lane == 0) want = CC_ECC_ERROR;
        if (place != 2 && lane == 2) want = 8'(UNIT_WRITE);
        if (!memory.exists(address + lane) || memory[address+lane] != want) begin
          fail($sformatf("ring flip %0d: status byte %0d is %h, expected %h", place, lane,
                         memory.exists(address + lane) ? memory[address+lane] : 8'hxx, want));
          break;
        end
      end
    end
    memory.delete();
    expected.delete();
  endtask

  task automatic test_parity_rings();
    ring_round(0, 1);
    ring_round(1, 2);
    ring_round(2, 3);
    ring_round(3, 4);
  endtask

  // A damaged W entry of a status line writes the failed status and acks it
  // as poisoned, and one of an MSI line writes nothing and acks an error
  task automatic test_parity_w_rings();
    ring_round(5, 1);
    ring_round(6, 2);
  endtask

  // A single flip armed on MEMORY 5 lands on the next status queue entry
  task automatic test_inject_status();
    ring_round(4, 1);
    ring_round(4, 2);
  endtask

  // A single-bit flip stored in stream 1's line buffer is corrected on the
  // way out: the bytes land as written, the job succeeds, and the corrected
  // read is logged as a corrected error of that stream's FIFO.
  task automatic test_corrected();
    /*verilator no_inline_task*/
    longint unsigned total = 64'd6000;
    register_job(1, big);
    open_stream(1, 1, job_base(1, 0), 64'h100_0000);
    queue_stream(1, job_base(1, 0), total, total, 64, 64);
    do @(negedge clk); while (!u_dut.g_stream[1].u_packer.line_write);
    force u_dut.g_stream[1].u_packer.u_line_buffer.inject = 2'b10;
    @(negedge clk);
    release u_dut.g_stream[1].u_packer.u_line_buffer.inject;
    wait_streams_idle();
    settle(1);
    wait_settled(1, 1);
    check_settled(1, 1'b0, 1'b0, total, 1'b1);
    if (!settled[1].corrected) fail("job 1 settled without its corrected read");
    check_memory(1'b1);
    if (ras_corrected != 1 || ras_events != 1) begin
      fail($sformatf("%0d corrected of %0d events, expected 1 of 1", ras_corrected, ras_events));
    end else if (ras_last.memory != MEM_FIFO || ras_last.unit != UNIT_WRITE ||
                 ras_last.address != 24'd10) begin
      fail($sformatf("corrected read logged as memory %0d unit %0d address %0d", ras_last.memory,
                     ras_last.unit, ras_last.address));
    end
    ras_events = 0;
  endtask

  // SOFT RESET HOLD
  // The soft reset request reaches the engine as a hold a few cycles before
  // the sequencer's abort. From the first held cycle no address is issued
  // unless it was already presented, and every beat first presented after it
  // carries no strobe, so nothing of the aborted job reaches memory.
  longint unsigned hold_cycle = 0;
  bit              hold_watch = 1'b0;
  bit              aw_grace;
  bit              w_grace;
  int unsigned     late_aws = 0;
  int unsigned     late_bytes = 0;

  always @(posedge clk) begin
    if (rst_n && hold_watch) begin
      if (cycle == hold_cycle) begin
        aw_grace = m_axi_awvalid && !m_axi_awready;
        w_grace  = m_axi_wvalid && !m_axi_wready;
      end else if (cycle > hold_cycle) begin
        if (m_axi_awvalid && m_axi_awready) begin
          if (aw_grace) aw_grace = 1'b0;
          else late_aws++;
        end
        if (m_axi_wvalid && m_axi_wready) begin
          if (w_grace) w_grace = 1'b0;
          else if (m_axi_wstrb != '0) late_bytes += $countones(m_axi_wstrb);
        end
      end
    end
  end

  task automatic test_soft_hold();
    /*verilator no_inline_task*/
    int unsigned aw_before;
    int unsigned lines_before;
    register_job(2, big);
    for (int index = 0; index < 200; index++) begin
      line_queue[WR_PORT_DATA].push_back(make_line(WR_KIND_DATA, 2, 0,
                                                   job_base(2, 0) + 64 * index, '1));
    end
    open_stream(0, 2, job_base(2, 1), 64'h100_0000);
    queue_stream(0, job_base(2, 1), 64'd30000, 64'd0, 64, 64);
    aw_before = aw_count;
    while (aw_count < aw_before + 20) @(posedge clk);
    @(negedge clk);
    fe_wr_hold = 1'b1;
    hold_cycle = cycle + 1;
    hold_watch = 1'b1;
    lines_before = line_queue[WR_PORT_DATA].size();
    // The sequencer's abort follows three cycles later, and the producer
    // drops its unsent lines with it
    repeat (3) @(posedge clk);
    @(negedge clk);
    seq_wr_abort_valid = 1'b1;
    seq_wr_abort_job   = 2'd2;
    line_flush         = 1'b1;
    if (line_queue[WR_PORT_DATA].size() == lines_before) fail("no line was taken in the hold");
    @(negedge clk);
    seq_wr_abort_valid = 1'b0;
    line_flush         = 1'b0;
    wait_settled(2, 1);
    wait_cycles(50);
    hold_watch = 1'b0;
    if (late_aws != 0) fail($sformatf("%0d addresses issued after the hold", late_aws));
    if (late_bytes != 0) fail($sformatf("%0d bytes written after the hold", late_bytes));
    if (aw_queue.size() != 0) fail("an issued address did not get its data beats");
    if (wr_fe_job_busy != '0) fail("a job is still busy after the hold");

    // The soft reset ends with a reset of the engine, after which it writes again
    rst_n <= 1'b0;
    @(posedge clk);
    fe_wr_hold = 1'b0;
    beat_queue[0].delete();
    memory.delete();
    expected.delete();
    settled_count = '{default: 0};
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(3);
    register_job(2, big);
    open_stream(0, 2, job_base(2, 2), 64'h10_0000);
    queue_stream(0, job_base(2, 2), 64'd4000, 64'd4000, 1, 64);
    wait_streams_idle();
    settle(2);
    wait_settled(2, 1);
    check_settled(2, 1'b0, 1'b0, 64'd4000, 1'b1);
    allowed_low  = '{job_base(2, 2)};
    allowed_high = '{job_base(2, 2) + 64'd4000};
    check_memory(1'b1);
  endtask

  // A parity error popped from stream 0's burst queue fails job 0, which has
  // writes in the engine, and leaves job 1, which has none yet, alone. The
  // check output of the queue is forced for one pop.
  task automatic test_parity();
    /*verilator no_inline_task*/
    longint unsigned total = 64'd20000;
    register_job(0, big);
    register_job(1, big);
    open_stream(0, 0, job_base(0, 0), 64'h100_0000);
    queue_stream(0, job_base(0, 0), total, total, 1, 64);
    do @(negedge clk);
    while (!(u_dut.g_stream[0].u_packer.u_burst_queue.pop_valid &&
             u_dut.g_stream[0].u_packer.u_burst_queue.pop_ready));
    force u_dut.g_stream[0].u_packer.u_burst_queue.parity_error = 1'b1;
    @(negedge clk);
    release u_dut.g_stream[0].u_packer.u_burst_queue.parity_error;
    wait_streams_idle();
    settle(0);
    wait_settled(0, 1);
    check_settled(0, 1'b1, 1'b0, total, 1'b0);
    if (!settled[0].poisoned) fail("job 0 settled without the parity error");
    if (ras_events == 0) fail("no parity event");
    ras_events = 0;

    total = 64'd3000;
    open_stream(1, 1, job_base(1, 2), 64'h100_0000);
    queue_stream(1, job_base(1, 2), total, total, 1, 64);
    wait_streams_idle();
    settle(1);
    wait_settled(1, 1);
    check_settled(1, 1'b0, 1'b0, total, 1'b1);
    if (settled[1].poisoned) fail("job 1 took a parity error from before its writes");
  endtask

  // A stream past its capacity, and one whose buffer is smaller than its capacity
  task automatic test_overflow();
    /*verilator no_inline_task*/
    longint unsigned capacity[4];
    longint unsigned stream_capacity;
    capacity = '{64'h2000, 64'd1000, 64'h1000, 64'd0};
    register_job(0, capacity);
    stream_capacity = 64'd5000;
    open_stream(0, 0, job_base(0, 0), stream_capacity);
    queue_stream(0, job_base(0, 0), 64'd9000, stream_capacity, 1, 64);
    // Buffer 1 holds 1000 bytes while the stream asks for 4096
    open_stream(1, 0, job_base(0, 1), 64'd4096);
    queue_stream(1, job_base(0, 1), 64'd3000, 64'd1000, 1, 64);
    wait_streams_idle();
    settle(0);
    wait_settled(0, 1);
    check_settled(0, 1'b1, 1'b1, 0, 1'b0);
    // Nothing may land past the stream's capacity or the buffer's end
    allowed_low  = '{job_base(0, 0), job_base(0, 1)};
    allowed_high = '{job_base(0, 0) + stream_capacity, job_base(0, 1) + 64'd1000};
    check_memory(1'b0);

    // A buffer of capacity 0 admits nothing, and a zero-byte stream is fine
    register_job(1, '{64'd0, 64'h1000, 64'h1000, 64'h1000});
    open_stream(0, 1, job_base(1, 0), 64'h1000);
    queue_stream(0, job_base(1, 0), 64'd0, 64'd0, 0, 0);
    wait_streams_idle();
    settle(1);
    wait_settled(1, 1);
    check_settled(1, 1'b0, 1'b0, 0, 1'b1);
    register_job(1, '{64'd0, 64'h1000, 64'h1000, 64'h1000});
    open_stream(0, 1, job_base(1, 0), 64'h1000);
    queue_stream(0, job_base(1, 0), 64'd100, 64'd0, 1, 64);
    wait_streams_idle();
    settle(1);
    wait_settled(1, 2);
    check_settled(1, 1'b1, 1'b1, 0, 1'b1);
    check_memory(1'b0);
  endtask

  // Streams of capacity 0 inside buffers with room: each admits nothing and overflows,
  // and a stream after them on the same buffer writes from the buffer's start
  task automatic test_zero_capacity();
    /*verilator no_inline_task*/
    longint unsigned total;
    register_job(2, big);
    allowed_low.delete();
    allowed_high.delete();
    open_stream(0, 2, job_base(2, 0), 64'd0);
    queue_stream(0, job_base(2, 0), 64'd700, 64'd0, 1, 64);
    open_stream(1, 2, job_base(2, 1) + 64'h1C0, 64'd0);
    queue_stream(1, job_base(2, 1) + 64'h1C0, 64'd64, 64'd0, 64, 64);
    wait_streams_idle();
    settle(2);
    wait_settled(2, 1);
    check_settled(2, 1'b1, 1'b1, 0, 1'b1);
    if (aw_count != 0 || w_count != 0) begin
      fail($sformatf("%0d bursts and %0d beats written for streams of capacity 0", aw_count,
                     w_count));
    end

    register_job(2, big);
    total = 64'($urandom_range(3000, 200));
    open_stream(0, 2, job_base(2, 0), total);
    queue_stream(0, job_base(2, 0), total, total, 1, 64);
    wait_streams_idle();
    settle(2);
    wait_settled(2, 2);
    check_settled(2, 1'b0, 1'b0, total, 1'b1);
    allowed_low  = '{job_base(2, 0)};
    allowed_high = '{job_base(2, 0) + total};
    check_memory(1'b1);
  endtask

  // Single-line writes with strobes, one of them outside the buffers
  task automatic test_lines();
    /*verilator no_inline_task*/
    longint unsigned capacity[4];
    longint unsigned bytes = 0;
    capacity = '{64'h1000, 64'd200, 64'h1000, 64'h1000};
    register_job(2, capacity);
    for (int index = 0; index < 300; index++) begin
      wr_line_t line;
      strb_t    strobe;
      strobe = {$urandom, $urandom};
      if (index % 7 == 0) strobe = '1;
      line = make_line(WR_KIND_DATA, 2, 0, job_base(2, 0) + 64 * $urandom_range(63), strobe);
      expect_line(line);
      bytes += $countones(strobe);
      line_queue[WR_PORT_DATA].push_back(line);
    end
    // Buffer 1 ends at byte 200: bytes 192..199 of its fourth line are inside
    begin
      wr_line_t line;
      line = make_line(WR_KIND_DATA, 2, 0, job_base(2, 1) + 192, 64'h0000_0000_0000_00FF);
      expect_line(line);
      bytes += 8;
      line_queue[WR_PORT_DATA].push_back(line);
    end
    while (line_queue[WR_PORT_DATA].size() != 0) @(posedge clk);
    wait_cycles(10);
    settle(2);
    wait_settled(2, 1);
    check_settled(2, 1'b0, 1'b0, bytes, 1'b1);
    check_memory(1'b0);

    // One byte past the end of buffer 1 is refused and fails the job
    register_job(2, capacity);
    line_queue[WR_PORT_DATA].push_back(make_line(WR_KIND_DATA, 2, 0, job_base(2, 1) + 192,
                                                 64'h0000_0000_0000_01FF));
    while (line_queue[WR_PORT_DATA].size() != 0) @(posedge clk);
    wait_cycles(10);
    settle(2);
    wait_settled(2, 2);
    check_settled(2, 1'b1, 1'b1, 0, 1'b1);
    check_memory(1'b0);
    if (settled[2].error_address != addr_t'(job_base(2, 1) + 192)) begin
      fail($sformatf("refused line reported at %h", settled[2].error_address));
    end
  endtask

  // SLVERR and DECERR on chosen bursts, with the first bad B reported
  task automatic test_errors();
    /*verilator no_inline_task*/
    longint unsigned total = 64'd40000;
    register_job(1, big);
    for (int index = 0; index < 6; index++) begin
      longint unsigned line;
      line = job_base(1, 0) + 64'h1000 * $urandom_range(8, 1);
      bad_lines[line] = (index % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    end
    open_stream(0, 1, job_base(1, 0), 64'h100_0000);
    queue_stream(0, job_base(1, 0), total, total, 1, 64);
    // A status line and an MSI line with errors too
    bad_lines[STATUS_REGION + 64'h40] = AXI_RESP_SLVERR;
    bad_lines[MSI_REGION] = AXI_RESP_DECERR;
    allowed_low.push_back(STATUS_REGION);
    allowed_high.push_back(MSI_REGION + 64'h1000);
    line_queue[WR_PORT_STATUS].push_back(make_line(WR_KIND_STATUS, 0, 3, STATUS_REGION + 64'h40,
                                                   DESC_STATUS_STRB));
    line_queue[WR_PORT_MSI].push_back(make_line(WR_KIND_MSI, 0, 5, MSI_REGION, 64'hF0));
    wait_streams_idle();
    settle(1);
    wait_settled(1, 1);
    check_settled(1, 1'b1, 1'b0, total, 1'b1);
    if (!first_bad_seen[1]) fail("no bad response was delivered");
    if (settled[1].error_address != addr_t'(first_bad[1])) begin
      fail($sformatf("error address %h, first bad write at %h", settled[1].error_address,
                     first_bad[1]));
    end
    while (fe_acks == 0 || irq_acks == 0) @(posedge clk);
    if (fe_ack_errors != 1 || irq_ack_errors != 1) fail("status or MSI error not reported");
  endtask

  // DOUBLE SETTLE
  // A fault that meets a job's settled report makes the sequencer abort a job
  // that has already settled. A settle or an abort that comes in the cycle of
  // the report, or in the cycle before it when the report is chosen, asks for
  // nothing more: the job is reported once, and the next job on its tag is
  // reported only after its own settle.
  task automatic test_double_settle();
    /*verilator no_inline_task*/
    longint unsigned total;
    for (int round = 0; round < 6; round++) begin
      longint unsigned address;
      int unsigned     reports_before;
      register_job(1, big);
      wait_cycles(20);
      if (settled_count[1] != round) begin
        fail($sformatf("round %0d: job 1 reported %0d times before its settle", round,
                       settled_count[1] - round));
      end
      address = job_base(1, round % 4) + 64'h1_0000;
      total   = 64'($urandom_range(3000, 200));
      open_stream(round % 2, 1, address, 64'h10_0000);
      queue_stream(round % 2, address, total, total, 1, 64);
      wait_streams_idle();
      reports_before = settled_count[1];
      @(negedge clk);
      seq_wr_settle_valid = 1'b1;
      seq_wr_settle_job   = 2'd1;
      @(negedge clk);
      seq_wr_settle_valid = 1'b0;
      // Rounds 0 to 2 meet the report, rounds 3 to 5 the cycle that chooses it
      if (round < 3) begin
        while (!wr_seq_settled_valid) @(negedge clk);
      end else begin
        while (!u_dut.u_job_account.settle_pick[1]) @(negedge clk);
      end
      seq_wr_abort_valid  = round % 3 != 1;
      seq_wr_abort_job    = 2'd1;
      seq_wr_settle_valid = round % 3 != 0;
      seq_wr_settle_job   = 2'd1;
      @(negedge clk);
      seq_wr_abort_valid  = 1'b0;
      seq_wr_settle_valid = 1'b0;
      wait_cycles(30);
      if (settled_count[1] != reports_before + 1) begin
        fail($sformatf("round %0d: job 1 reported %0d times for one settle", round,
                       settled_count[1] - reports_before));
      end
      check_settled(1, 1'b0, 1'b0, total, 1'b1);
      if (u_dut.u_job_account.job_aborted[1]) fail($sformatf("round %0d: job 1 aborted", round));
    end
    check_memory(1'b1);
  endtask

  // ==========================================================================
  // ABORTS THAT MEET OPENS, LINES AND REGISTRATIONS
  // ==========================================================================
  // A unit sees its abort in the cycle the engine does, or a stage later, so
  // it can still present an open or a line in that cycle or after it. The
  // aborted job must still settle once, hold nothing busy, and leave its
  // stream and the line port to the next job.

  // Waits up to limit cycles for the count-th report of a job
  function automatic bit settled_by(input int job, input int count);
    return settled_count[job] >= count;
  endfunction

  task automatic expect_settled(input string name, input int job, input int count,
                                input int limit, output bit ok);
    /*verilator no_inline_task*/
    int waited = 0;
    while (!settled_by(job, count) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    ok = settled_by(job, count);
    if (!ok) fail($sformatf("%s: job %0d did not settle within %0d cycles", name, job, limit));
  endtask

  task automatic expect_idle(input string name, input int job, input int stream, output bit ok);
    /*verilator no_inline_task*/
    wait_cycles(5);
    ok = !wr_fe_job_busy[job] && wr_seq_open_ready[stream];
    if (wr_fe_job_busy[job]) fail($sformatf("%s: job %0d still busy after its report", name, job));
    if (!wr_seq_open_ready[stream]) begin
      fail($sformatf("%s: stream %0d still held after the report", name, stream));
    end
  endtask

  // Drives one open for the cycle that follows, from a negative edge
  function automatic void drive_open(input int stream, input int job,
                                     input longint unsigned address, input bit valid);
    seq_wr_open_valid[stream]    = valid;
    seq_wr_open[stream].job      = job_tag_t'(job);
    seq_wr_open[stream].address  = addr_t'(address);
    seq_wr_open[stream].capacity = 64'h10_0000;
  endfunction

  // A clean job on one stream, to show that the stream serves again
  task automatic stream_job(input int stream, input int job, input int buffer, input int count);
    /*verilator no_inline_task*/
    longint unsigned total;
    bit              ok;
    register_job(job, big);
    total = 64'($urandom_range(3000, 200));
    open_stream(stream, job, job_base(job, buffer), 64'h10_0000);
    queue_stream(stream, job_base(job, buffer), total, total, 1, 64);
    wait_streams_idle();
    settle(job);
    expect_settled($sformatf("job %0d after the abort", job), job, count, 2000, ok);
    if (ok) check_settled(job, 1'b0, 1'b0, total, 1'b1);
  endtask

  // An open of the aborted job in the cycle of its abort, or one cycle after
  task automatic test_abort_open();
    /*verilator no_inline_task*/
    int round = 0;
    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      for (int delay = 0; delay < 2; delay++) begin
        string name;
        bit    ok;
        int    aw_before;
        name = $sformatf("open on stream %0d, %0d cycles after the abort", stream, delay);
        round++;
        register_job(1, big);
        wait_cycles(10);
        aw_before = aw_count;
        @(negedge clk);
        seq_wr_abort_valid = 1'b1;
        seq_wr_abort_job   = 2'd1;
        drive_open(stream, 1, job_base(1, round % 4), delay == 0);
        @(negedge clk);
        seq_wr_abort_valid = 1'b0;
        drive_open(stream, 1, job_base(1, round % 4), delay == 1);
        @(negedge clk);
        drive_open(stream, 1, job_base(1, round % 4), 1'b0);
        expect_settled(name, 1, round, 200, ok);
        if (!ok) return;
        check_settled(1, 1'b0, 1'b0, 0, 1'b1);
        if (aw_count != aw_before) fail($sformatf("%s: the aborted job wrote", name));
        expect_idle(name, 1, stream, ok);
        if (!ok) return;
        stream_job(stream, 2, round % 4, round);
      end
    end
    check_memory(1'b1);
  endtask

  // An abort in the second or third cycle of its job's registration, then an
  // open and a line of the job in the first cycle the ports take them
  task automatic test_abort_register();
    /*verilator no_inline_task*/
    for (int round = 1; round <= 2; round++) begin
      string    name;
      bit       ok;
      int       aw_before;
      wr_line_t line;
      name = $sformatf("abort %0d cycles after the registration", round);
      aw_before = aw_count;
      @(negedge clk);
      seq_wr_job_valid = 1'b1;
      seq_wr_job_tag   = 2'd3;
      for (int buffer = 0; buffer < 4; buffer++) begin
        seq_wr_job_buffers[buffer].address  = job_base(3, buffer);
        seq_wr_job_buffers[buffer].capacity = big[buffer];
      end
      for (int step = 1; step <= 3; step++) begin
        @(negedge clk);
        seq_wr_job_valid   = 1'b0;
        seq_wr_abort_valid = step == round;
        seq_wr_abort_job   = 2'd3;
        // The line driver presents a line from the edge after its push
        if (step == 2) begin
          line_queue[WR_PORT_DATA].push_back(make_line(WR_KIND_DATA, 3, 0, job_base(3, 1), '1));
        end
        if (step == 3) drive_open(round % 2, 3, job_base(3, 0), 1'b1);
      end
      @(negedge clk);
      seq_wr_abort_valid = 1'b0;
      drive_open(round % 2, 3, job_base(3, 0), 1'b0);
      if (line_queue[WR_PORT_DATA].size() != 0) fail($sformatf("%s: the line was not taken", name));
      expect_settled(name, 3, round, 200, ok);
      if (!ok) return;
      check_settled(3, 1'b0, 1'b0, 0, 1'b1);
      if (aw_count != aw_before) fail($sformatf("%s: the aborted job wrote", name));
      expect_idle(name, 3, round % 2, ok);
      if (!ok) return;
      stream_job(round % 2, 0, round, round);
    end
    check_memory(1'b1);
  endtask

  // Lines of an aborted job: in the cycle of the abort, after its report, and
  // in the cycle its tag is registered again. The line driver presents a line
  // from the edge after its push, so each is pushed a cycle early.
  task automatic test_abort_line();
    /*verilator no_inline_task*/
    bit              ok;
    int              aw_before;
    bit              busy_again;
    longint unsigned bytes = 0;
    register_job(2, big);
    wait_cycles(10);
    aw_before = aw_count;
    @(negedge clk);
    line_queue[WR_PORT_DATA].push_back(make_line(WR_KIND_DATA, 2, 0, job_base(2, 0), '1));
    @(negedge clk);
    seq_wr_abort_valid = 1'b1;
    seq_wr_abort_job   = 2'd2;
    @(negedge clk);
    seq_wr_abort_valid = 1'b0;
    if (line_queue[WR_PORT_DATA].size() != 0) fail("the line in the abort cycle was not taken");
    expect_settled("line in the abort cycle", 2, 1, 200, ok);
    if (!ok) return;

    @(negedge clk);
    line_queue[WR_PORT_DATA].push_back(make_line(WR_KIND_DATA, 2, 0, job_base(2, 0) + 64, '1));
    busy_again = 1'b0;
    repeat (20) begin
      @(negedge clk);
      busy_again |= wr_fe_job_busy[2];
    end
    if (busy_again) fail("a line after the report made the aborted job busy again");
    if (line_queue[WR_PORT_DATA].size() != 0) fail("the line after the report was not taken");

    @(negedge clk);
    line_queue[WR_PORT_DATA].push_back(make_line(WR_KIND_DATA, 2, 0, job_base(2, 0) + 128, '1));
    @(negedge clk);
    seq_wr_job_valid = 1'b1;
    seq_wr_job_tag   = 2'd2;
    for (int buffer = 0; buffer < 4; buffer++) begin
      seq_wr_job_buffers[buffer].address  = job_base(2, buffer);
      seq_wr_job_buffers[buffer].capacity = big[buffer];
    end
    @(negedge clk);
    seq_wr_job_valid = 1'b0;
    wait_cycles(20);
    if (line_queue[WR_PORT_DATA].size() != 0) fail("the line at the registration was not taken");
    if (aw_count != aw_before) fail("a line of the aborted job was written");

    // The new job on the tag writes its own lines and counts only them
    for (int index = 0; index < 10; index++) begin
      wr_line_t line;
      line = make_line(WR_KIND_DATA, 2, 0, job_base(2, 1) + 64 * index, '1);
      expect_line(line);
      bytes += 64;
      line_queue[WR_PORT_DATA].push_back(line);
    end
    while (line_queue[WR_PORT_DATA].size() != 0) @(posedge clk);
    wait_cycles(10);
    settle(2);
    expect_settled("the next job on the tag", 2, 2, 2000, ok);
    if (ok) check_settled(2, 1'b0, 1'b0, bytes, 1'b1);
    check_memory(1'b1);
  endtask

  // The soft reset's abort of a job whose stream opens in the same cycle
  task automatic test_soft_hold_open();
    /*verilator no_inline_task*/
    bit ok;
    int aw_before;
    register_job(1, big);
    wait_cycles(10);
    aw_before = aw_count;
    @(negedge clk);
    fe_wr_hold = 1'b1;
    repeat (3) @(negedge clk);
    seq_wr_abort_valid = 1'b1;
    seq_wr_abort_job   = 2'd1;
    drive_open(0, 1, job_base(1, 0), 1'b1);
    drive_open(1, 1, job_base(1, 1), 1'b1);
    @(negedge clk);
    seq_wr_abort_valid = 1'b0;
    drive_open(0, 1, job_base(1, 0), 1'b0);
    drive_open(1, 1, job_base(1, 1), 1'b0);
    expect_settled("soft reset", 1, 1, 200, ok);
    if (!ok) return;
    wait_cycles(5);
    if (wr_fe_job_busy != '0) fail("a job is still busy after the soft reset's abort");
    if (aw_count != aw_before) fail("an address was issued after the hold");
  endtask

  // Status and MSI lines that reach the engine after a soft reset request.
  // Four status lines are sent while every write address is refused, so the
  // last of them waits on its port, and an MSI line follows the hold. Only
  // the lines taken before the hold may still be issued.
  task automatic test_soft_hold_lines();
    /*verilator no_inline_task*/
    int unsigned taken_before;
    int unsigned aw_before;
    int unsigned issued;
    aw_ready_percent = 0;
    for (int ring = 1; ring <= 4; ring++) begin
      line_queue[WR_PORT_STATUS].push_back(make_line(WR_KIND_STATUS, ring, ring,
                                                     STATUS_REGION + 64 * ring,
                                                     DESC_STATUS_STRB));
    end
    wait_cycles(40);
    taken_before = 4 - line_queue[WR_PORT_STATUS].size();
    if (taken_before == 4) fail("no status line is left waiting on its port");

    @(negedge clk);
    fe_wr_hold = 1'b1;
    hold_cycle = cycle + 1;
    hold_watch = 1'b1;
    aw_before  = aw_count;
    wait_cycles(3);
    line_queue[WR_PORT_MSI].push_back(make_line(WR_KIND_MSI, 0, 5, MSI_REGION + 64 * 5,
                                                64'h0000_0000_0000_F000));
    wait_cycles(3);
    aw_ready_percent = 100;
    wait_cycles(300);
    hold_watch = 1'b0;

    issued = aw_count - aw_before;
    if (issued > taken_before) begin
      fail($sformatf("%0d status or MSI addresses issued after the hold, %0d lines taken before",
                     issued, taken_before));
    end
    if (late_bytes != 0) fail($sformatf("%0d bytes written after the hold", late_bytes));
    if (aw_queue.size() != 0) fail("an issued address did not get its data beat");
    if (wr_fe_ring_busy != '0) begin
      fail($sformatf("rings %b still busy after the hold", wr_fe_ring_busy));
    end
  endtask

  // The B of a status or MSI line is taken STEP cycles after
  // fe_wr_soft_answered rises, or before it for a negative STEP. The ack is
  // marked late from the cycle in which the flop rises.
  task automatic late_b_round(input bit msi, input int step);
    /*verilator no_inline_task*/
    axi_id_t         id;
    int unsigned     acks_before;
    int              rise;
    int              waited;
    bit              want_late;
    longint unsigned address;
    string           what;
    id      = msi ? MSI_ID : STATUS_ID;
    address = (msi ? MSI_REGION : STATUS_REGION) + 64'(64 * (step + 8));
    what    = $sformatf("B %0d cycles after the answer", step);
    what    = msi ? {"MSI ", what} : {"status ", what};
    b_ready_percent = 0;
    line_queue[msi ? WR_PORT_MSI : WR_PORT_STATUS].push_back(
        make_line(msi ? WR_KIND_MSI : WR_KIND_STATUS, 1, 3, address,
                  msi ? 64'h0000_0000_0000_00F0 : DESC_STATUS_STRB));
    waited = 0;
    while (b_queue[id].size() == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (b_queue[id].size() == 0) begin
      fail($sformatf("%s: the line was never written", what));
      b_ready_percent = 100;
      return;
    end
    wait_cycles(latency_max + 2);
    acks_before = msi ? irq_acks : fe_acks;

    // The B is presented at step 1, in the cycle after its release at step 0,
    // and answered rises at step 1 - STEP. The hold comes before both.
    rise = 1 - step;
    for (int index = -5; index <= 4; index++) begin
      @(negedge clk);
      if (index == ((rise < 0) ? rise : 0) - 2) fe_wr_hold = 1'b1;
      if (index == rise) fe_wr_soft_answered = 1'b1;
      if (index == 0) b_ready_percent = 100;
      if ((index == 1) != (m_axi_bvalid && m_axi_bid == id)) begin
        fail($sformatf("%s: B presented %0d at step %0d", what, m_axi_bvalid, index));
      end
    end
    waited = 0;
    while ((msi ? irq_acks : fe_acks) == acks_before && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    want_late = step >= 0;
    if ((msi ? irq_acks : fe_acks) != acks_before + 1) begin
      fail($sformatf("%s: %0d acks", what, (msi ? irq_acks : fe_acks) - acks_before));
    end else if ((msi ? irq_ack_late : fe_ack_late) != want_late) begin
      fail($sformatf("%s: ack marked %0d, expected %0d", what,
                     msi ? irq_ack_late : fe_ack_late, want_late));
    end
    @(negedge clk);
    fe_wr_hold          = 1'b0;
    fe_wr_soft_answered = 1'b0;
    wait_cycles(4);
  endtask

  // Status and MSI lines that reach the engine in the soft reset hold are
  // dropped, before and after the answer, and their acks are marked late.
  // Lines and acks outside the hold are not marked.
  task automatic drop_round(input bit answered, input bit hold);
    /*verilator no_inline_task*/
    int unsigned fe_before;
    int unsigned irq_before;
    int unsigned aw_before;
    int unsigned fe_errors_before;
    int unsigned irq_errors_before;
    int          waited;
    string       what;
    if (!hold) what = "lines after the hold";
    else if (answered) what = "lines in the hold after the answer";
    else what = "lines in the hold before the answer";
    @(negedge clk);
    fe_wr_hold          = hold;
    fe_wr_soft_answered = answered;
    wait_cycles(2);
    fe_before         = fe_acks;
    irq_before        = irq_acks;
    fe_errors_before  = fe_ack_errors;
    irq_errors_before = irq_ack_errors;
    aw_before         = aw_count;
    for (int ring = 0; ring < 3; ring++) begin
      line_queue[WR_PORT_STATUS].push_back(make_line(WR_KIND_STATUS, 0, ring,
                                                     STATUS_REGION + 64 * (ring + 40),
                                                     DESC_STATUS_STRB));
      line_queue[WR_PORT_MSI].push_back(make_line(WR_KIND_MSI, 0, ring + 4,
                                                  MSI_REGION + 64 * (ring + 40),
                                                  64'h0000_0000_0000_F000));
    end
    waited = 0;
    while ((fe_acks - fe_before < 3 || irq_acks - irq_before < 3) && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (fe_acks - fe_before != 3 || irq_acks - irq_before != 3) begin
      fail($sformatf("%s: %0d status and %0d MSI acks, expected 3 each", what,
                     fe_acks - fe_before, irq_acks - irq_before));
    end
    if (hold) begin
      if (aw_count != aw_before) fail($sformatf("%s: %0d lines issued", what,
                                                aw_count - aw_before));
      if (fe_ack_errors - fe_errors_before != 3 || irq_ack_errors - irq_errors_before != 3) begin
        fail($sformatf("%s: dropped lines not acked as failed writes", what));
      end
    end else begin
      if (aw_count - aw_before != 6) fail($sformatf("%s: %0d lines issued", what,
                                                    aw_count - aw_before));
      if (fe_ack_errors != fe_errors_before || irq_ack_errors != irq_errors_before) begin
        fail($sformatf("%s: failed acks", what));
      end
    end
    if (fe_ack_late != hold || irq_ack_late != hold) begin
      fail($sformatf("%s: last acks marked %0d and %0d", what, fe_ack_late, irq_ack_late));
    end
  endtask

  task automatic test_soft_late();
    /*verilator no_inline_task*/
    int unsigned late_before;
    allowed_low.push_back(STATUS_REGION);
    allowed_high.push_back(MSI_REGION + 64'h1000);
    drop_round(1'b0, 1'b0);
    if (fe_acks_late != 0 || irq_acks_late != 0) fail("ordinary acks marked late");
    for (int msi = 0; msi < 2; msi++) begin
      for (int step = -3; step <= 3; step++) late_b_round(1'(msi), step);
    end
    late_before = fe_acks_late + irq_acks_late;
    drop_round(1'b0, 1'b1);
    drop_round(1'b1, 1'b1);
    drop_round(1'b0, 1'b0);
    $display("soft_late: %0d status and %0d MSI acks marked late", fe_acks_late, irq_acks_late);
    if (fe_acks_late + irq_acks_late != late_before + 12) fail("dropped lines not marked late");
    check_memory(1'b0);
  endtask

  // A status or MSI line whose two owner copies are both damaged: an address
  // bit of the line, the check bit of the copy and a data bit, so the FIFO
  // parity fails too. The line is not written, and its ring, known as that of
  // the only line in the queue, gets an ack as for a failed write.
  task automatic lost_round(input bit msi, input int round);
    /*verilator no_inline_task*/
    wr_line_t        line;
    longint unsigned address;
    int              aw_before;
    int unsigned     acks_before;
    int unsigned     errors_before;
    int              waited;
    string           name;
    name    = msi ? "lost MSI owner" : "lost status owner";
    address = (msi ? MSI_REGION : STATUS_REGION) + 64'h40 * (round + 1);
    line    = make_line(msi ? WR_KIND_MSI : WR_KIND_STATUS, 2, 5, address,
                        msi ? 64'hF : DESC_STATUS_STRB);
    aw_before     = aw_count;
    acks_before   = msi ? irq_acks : fe_acks;
    errors_before = msi ? irq_ack_errors : fe_ack_errors;
    line_queue[msi ? WR_PORT_MSI : WR_PORT_STATUS].push_back(line);
    if (msi) begin
      `FLIP_HEAD(u_dut.u_msi_queue.u_queue,
                 bit_at(64 + 512 + 9) | bit_at($bits(wr_line_t)) | bit_at(70))
    end else begin
      `FLIP_HEAD(u_dut.u_status_queue.u_queue,
                 bit_at(64 + 512 + 9) | bit_at($bits(wr_line_t)) | bit_at(70))
    end
    waited = 0;
    while ((msi ? irq_acks : fe_acks) == acks_before && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(40);
    if (aw_count != aw_before) fail($sformatf("%s: the line was issued", name));
    if ((msi ? irq_acks : fe_acks) != acks_before + 1) begin
      fail($sformatf("%s: %0d acks, expected 1", name, (msi ? irq_acks : fe_acks) - acks_before));
    end
    if ((msi ? irq_ack_errors : fe_ack_errors) != errors_before + 1) begin
      fail($sformatf("%s: not acked as a failed write", name));
    end
    if ((msi ? irq_ack_ring : fe_ack_ring) != ring_t'(5)) begin
      fail($sformatf("%s: acked to ring %0d", name, msi ? irq_ack_ring : fe_ack_ring));
    end
    if (wr_fe_ring_busy != '0) fail($sformatf("%s: ring busy %b", name, wr_fe_ring_busy));
    if (ras_events == 0) fail($sformatf("%s: no parity event", name));
    ras_events = 0;

    // The next line of the ring is written as usual
    line = make_line(msi ? WR_KIND_MSI : WR_KIND_STATUS, 2, 5, address + 64'h800,
                     msi ? 64'hF : DESC_STATUS_STRB);
    expect_line(line);
    acks_before = msi ? irq_acks : fe_acks;
    line_queue[msi ? WR_PORT_MSI : WR_PORT_STATUS].push_back(line);
    waited = 0;
    while ((msi ? irq_acks : fe_acks) == acks_before && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if ((msi ? irq_acks : fe_acks) == acks_before) fail($sformatf("%s: next line not acked", name));
  endtask

  task automatic test_parity_lost_owner();
    /*verilator no_inline_task*/
    allowed_low.push_back(STATUS_REGION);
    allowed_high.push_back(MSI_REGION + 64'h1000);
    lost_round(1'b0, 1);
    lost_round(1'b1, 2);
    check_memory(1'b1);
  endtask

  // Abort with AWs issued and their W held back
  task automatic test_abort();
    /*verilator no_inline_task*/
    int unsigned aw_before;
    register_job(3, big);
    open_stream(0, 3, job_base(3, 0), 64'h100_0000);
    queue_stream(0, job_base(3, 0), 64'd60000, 64'd0, 64, 64);
    w_hold = 1'b1;
    aw_before = aw_count;
    while (aw_count < aw_before + 2) @(posedge clk);
    wait_cycles(50);
    @(posedge clk);
    seq_wr_abort_valid <= 1'b1;
    seq_wr_abort_job   <= 2'd3;
    @(posedge clk);
    seq_wr_abort_valid <= 1'b0;
    wait_cycles(30);
    w_hold = 1'b0;
    wait_streams_idle();
    wait_settled(3, 1);
    if (aw_queue.size() != 0) fail("an issued AW did not get its W data");
    if (beat_queue[0].size() != 0) fail("aborted stream was not drained");
    $display("abort: %0d AWs issued before the settle", aw_count - aw_before);

    // The tag is used again at once and writes correctly
    register_job(3, big);
    open_stream(0, 3, job_base(3, 1), 64'h10_0000);
    queue_stream(0, job_base(3, 1), 64'd3000, 64'd3000, 1, 64);
    wait_streams_idle();
    settle(3);
    wait_settled(3, 2);
    check_settled(3, 1'b0, 1'b0, 64'd3000, 1'b1);
    foreach (expected[address]) begin
      if (!memory.exists(address) || memory[address] != expected[address]) begin
        fail($sformatf("byte at %h after abort", address));
        break;
      end
    end
  endtask

  // Abort with data-port lines still queued while the job's B responses come back, so that
  // dropped lines and B responses of the same job land in the same cycles. The producer drops
  // its unsent lines at the abort.
  task automatic test_abort_lines();
    /*verilator no_inline_task*/
    int unsigned aw_before;
    latency_min = 2;
    latency_max = 12;
    register_job(2, big);
    for (int index = 0; index < 64; index++) begin
      line_queue[WR_PORT_DATA].push_back(make_line(WR_KIND_DATA, 2, 0,
                                                   job_base(2, 0) + 64 * index, '1));
    end
    w_hold = 1'b1;
    aw_before = aw_count;
    while (aw_count < aw_before + 4) @(posedge clk);
    aw_ready_percent = 0;
    wait_cycles(20);
    @(posedge clk);
    seq_wr_abort_valid <= 1'b1;
    seq_wr_abort_job   <= 2'd2;
    line_flush         <= 1'b1;
    @(posedge clk);
    seq_wr_abort_valid <= 1'b0;
    line_flush         <= 1'b0;
    aw_ready_percent = 100;
    w_hold = 1'b0;
    wait_settled(2, 1);
    if (aw_queue.size() != 0) fail("an issued AW did not get its W data");
    wait_cycles(5);
    if (wr_fe_job_busy[2]) fail("job 2 still busy after its abort settled");
    $display("abort_lines: %0d AWs issued before the settle", aw_count - aw_before);

    // The tag is used again at once and writes correctly
    register_job(2, big);
    for (int index = 0; index < 20; index++) begin
      wr_line_t line;
      line = make_line(WR_KIND_DATA, 2, 0, job_base(2, 1) + 64 * index, '1);
      expect_line(line);
      line_queue[WR_PORT_DATA].push_back(line);
    end
    while (line_queue[WR_PORT_DATA].size() != 0) @(posedge clk);
    wait_cycles(10);
    settle(2);
    wait_settled(2, 2);
    check_settled(2, 1'b0, 1'b0, 64'd1280, 1'b1);
    check_memory(1'b0);
  endtask

  // A status write must pass a data stream whose producer has stalled
  task automatic test_status_bypass();
    /*verilator no_inline_task*/
    longint unsigned start;
    register_job(0, big);
    open_stream(0, 0, job_base(0, 0), 64'h100_0000);
    queue_stream(0, job_base(0, 0), 64'd1000, 64'd1000, 64, 64);
    // Hold the last beat back: the open burst cannot close
    stream_pause[0] = 1'b0;
    while (beat_queue[0].size() > 1) @(posedge clk);
    stream_pause[0] = 1'b1;
    // Fill the data line port too
    register_job(1, big);
    for (int index = 0; index < 40; index++) begin
      line_queue[WR_PORT_DATA].push_back(make_line(WR_KIND_DATA, 1, 0, job_base(1, 0) + 64 * index,
                                                   '1));
    end
    allowed_low.push_back(STATUS_REGION);
    allowed_high.push_back(MSI_REGION + 64'h1000);
    start = cycle;
    line_queue[WR_PORT_STATUS].push_back(make_line(WR_KIND_STATUS, 2, 6, STATUS_REGION,
                                                   DESC_STATUS_STRB));
    while (fe_acks == 0 && cycle < start + 2000) @(posedge clk);
    if (fe_acks == 0) fail("status write waited behind a stalled stream");
    if (!wr_fe_job_busy[0]) fail("job 0 with an open stream is not busy");
    stream_pause[0] = 1'b0;
    wait_streams_idle();
    settle(0);
    settle(1);
    wait_settled(0, 1);
    wait_settled(1, 1);
    check_settled(0, 1'b0, 1'b0, 64'd1000, 1'b1);
  endtask

  // One long stream at full rate
  task automatic test_rate();
    /*verilator no_inline_task*/
    longint unsigned total = 64'd262144;
    longint unsigned start;
    real rate;
    aw_ready_percent = 100;
    w_ready_percent  = 100;
    latency_min      = 20;
    latency_max      = 20;
    register_job(0, big);
    open_stream(0, 0, job_base(0, 0), 64'h100_0000);
    queue_stream(0, job_base(0, 0), total, total, 64, 64);
    while (!(unit_wr_valid[0] && wr_unit_ready[0])) @(posedge clk);
    start = cycle;
    wait_streams_idle();
    while (w_count * 64 < total) @(posedge clk);
    rate = real'(total) / real'(last_w_cycle - start + 1);
    $display("rate: %0d bytes in %0d cycles, %.2f bytes per cycle (target 64)", total,
             last_w_cycle - start + 1, rate);
    if (rate < 60.8) fail("stream rate below 95% of 64 bytes per cycle");
    settle(0);
    wait_settled(0, 1);
    check_settled(0, 1'b0, 1'b0, total, 1'b1);
    check_memory(1'b1);
  endtask

  // Reset in the middle of traffic, and nothing accepted in the cycle after
  task automatic test_reset();
    /*verilator no_inline_task*/
    register_job(0, big);
    open_stream(0, 0, job_base(0, 0), 64'h100_0000);
    queue_stream(0, job_base(0, 0), 64'd20000, 64'd20000, 1, 64);
    wait_cycles(100);
    rst_n <= 1'b0;
    @(posedge clk);
    beat_queue[0].delete();
    aw_queue.delete();
    for (int id = 0; id < NUM_JOB_TAGS + 4; id++) b_queue[id].delete();
    w_beat = 0;
    foreach (outstanding[job]) outstanding[job] = 0;
    wait_cycles(5);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    // Values sampled here are those of the first cycle after the release
    if (wr_seq_open_ready != '0 || wr_unit_ready != '0 || wr_unit_line_ready != '0 ||
        m_axi_awvalid || m_axi_wvalid) begin
      fail("a port is open in the first cycle after reset");
    end
    memory.delete();
    expected.delete();
    allowed_low.delete();
    allowed_high.delete();
    settled_count = '{default: 0};
    register_job(0, big);
    open_stream(0, 0, job_base(0, 0), 64'h100_0000);
    queue_stream(0, job_base(0, 0), 64'd5000, 64'd5000, 1, 64);
    wait_streams_idle();
    settle(0);
    wait_settled(0, 1);
    check_settled(0, 1'b0, 1'b0, 64'd5000, 1'b1);
    check_memory(1'b1);
  endtask

  initial begin
    string mode;
    int unsigned seed;
    if (!$value$plusargs("mode=%s", mode)) mode = "streams";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($test$plusargs("backpressure")) begin
      aw_ready_percent = 60;
      w_ready_percent  = 70;
      stream_gap_percent = 20;
    end

    rst_n               = 1'b0;
    seq_wr_open_valid   = '0;
    seq_wr_open         = '0;
    unit_wr_bytes       = '0;
    unit_wr_poison      = '0;
    unit_wr_line        = '0;
    seq_wr_job_valid    = 1'b0;
    seq_wr_job_tag      = '0;
    seq_wr_job_buffers  = '0;
    seq_wr_settle_valid = 1'b0;
    seq_wr_settle_job   = '0;
    seq_wr_abort_valid  = 1'b0;
    ras_wr_inject       = '0;
    seq_wr_abort_job    = '0;
    m_axi_bid           = '0;
    m_axi_bresp         = '0;
    foreach (stream_pause[stream]) stream_pause[stream] = 1'b0;
    foreach (outstanding[job]) outstanding[job] = 0;
    foreach (first_bad_seen[job]) first_bad_seen[job] = 1'b0;
    settled_count = '{default: 0};
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);

    case (mode)
      "streams":  test_streams();
      "overflow": test_overflow();
      "zero_capacity": test_zero_capacity();
      "lines":    test_lines();
      "errors":   test_errors();
      "parity":   test_parity();
      "parity_jobs": test_parity_jobs();
      "parity_rings": test_parity_rings();
      "parity_drop": test_parity_drop();
      "parity_w_owner": test_parity_w_owner();
      "parity_stream_poison": test_parity_stream_poison();
      "parity_w_rings": test_parity_w_rings();
      "inject_status": test_inject_status();
      "corrected": test_corrected();
      "soft_hold": test_soft_hold();
      "abort":    test_abort();
      "double_settle": test_double_settle();
      "abort_lines": test_abort_lines();
      "abort_open": test_abort_open();
      "abort_register": test_abort_register();
      "abort_line": test_abort_line();
      "soft_hold_open": test_soft_hold_open();
      "soft_hold_lines": test_soft_hold_lines();
      "soft_late": test_soft_late();
      "parity_lost_owner": test_parity_lost_owner();
      "bypass":   test_status_bypass();
      "rate":     test_rate();
      "reset":    test_reset();
      default:    fail($sformatf("unknown mode %s", mode));
    endcase

    wait_cycles(50);
    if (ras_events != 0) fail($sformatf("%0d parity events", ras_events));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

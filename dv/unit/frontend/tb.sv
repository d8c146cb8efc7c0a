// Unit testbench of the job front end with host memory and stand-in units.
module tb;
  import rh_pkg::*;

  // ==========================================================================
  // CLOCK, RESET, WATCHDOG
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles = 200000;
  int     errors = 0;
  string  test_name = "ring_basic";

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles in %s", cycle, test_name);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  // One generator for every process, seeded from +seed, so each seed gives
  // its own run whatever the simulator seed.
  longint unsigned random_state = 64'd1;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[31:0];
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + (next_random() % (high - low + 1));
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================
  ring_cfg_t      [   NUM_RINGS-1:0] ring_cfg;
  global_cfg_t                       global_cfg;
  logic           [   NUM_RINGS-1:0] doorbell;
  logic           [   NUM_RINGS-1:0] doorbell_manual;
  logic           [   NUM_RINGS-1:0] doorbell_auto;
  logic           [   NUM_RINGS-1:0] abort_pulse;
  logic           [   NUM_RINGS-1:0] ring_reset_pulse;
  logic                              soft_reset_pulse;
  ring_status_t   [   NUM_RINGS-1:0] ring_status;
  global_status_t                    global_status;
  logic                              fe_rd_cmd_valid;
  logic                              rd_fe_cmd_ready;
  rd_cmd_t                           fe_rd_cmd;
  logic                              rd_fe_data_valid;
  rd_data_t                          rd_fe_data;
  logic                              rd_fe_data_corrected;
  logic                              fe_rd_ready;
  logic                              rd_fe_drained;
  logic                              fe_wr_line_valid;
  logic                              wr_fe_line_ready;
  wr_line_t                          fe_wr_line;
  logic                              wr_fe_ack_valid;
  wr_ack_t                           wr_fe_ack;
  logic                              wr_fe_ack_poisoned = 1'b0;
  logic           [   NUM_RINGS-1:0] wr_fe_ring_busy;
  logic           [NUM_JOB_TAGS-1:0] rd_fe_job_busy;
  logic           [NUM_JOB_TAGS-1:0] wr_fe_job_busy;
  logic                              fe_seq_job_valid;
  logic                              seq_fe_job_ready;
  job_dispatch_t                     fe_seq_job;
  logic                              seq_fe_done_valid;
  job_done_t                         seq_fe_done;
  logic                              fe_seq_abort_valid;
  logic                              fe_seq_abort_silent;
  logic                              fe_seq_table_held;
  ring_t                             fe_seq_table_owner;
  logic                              fe_seq_table_release_valid;
  logic                              fe_irq_event_valid;
  irq_event_t                        fe_irq_event;
  logic           [   NUM_RINGS-1:0] irq_fe_ring_busy;  // MSI lines held by the stand-in controller
  logic                              fe_soft_reset;
  ras_inject_t                       ras_fe_inject;
  logic                              fe_ras_inject_taken;

  rh_job_frontend u_dut (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .reg_fe_ring_cfg                 (ring_cfg),
      .reg_fe_global_cfg               (global_cfg),
      .reg_fe_doorbell                 (doorbell),
      .reg_fe_abort                    (abort_pulse),
      .reg_fe_ring_reset               (ring_reset_pulse),
      .reg_fe_soft_reset               (soft_reset_pulse),
      .fe_reg_ring_status              (ring_status),
      .fe_reg_global_status            (global_status),
      .fe_rd_cmd_valid                 (fe_rd_cmd_valid),
      .rd_fe_cmd_ready                 (rd_fe_cmd_ready),
      .fe_rd_cmd                       (fe_rd_cmd),
      .rd_fe_data_valid                (rd_fe_data_valid),
      .rd_fe_data                      (rd_fe_data),
      .rd_fe_data_corrected            (rd_fe_data_corrected),
      .fe_rd_ready                     (fe_rd_ready),
      .rd_fe_drained                   (rd_fe_drained),
      .fe_wr_line_valid                (fe_wr_line_valid),
      .wr_fe_line_ready                (wr_fe_line_ready),
      .fe_wr_line                      (fe_wr_line),
      .wr_fe_ack_valid                 (wr_fe_ack_valid),
      .wr_fe_ack                       (wr_fe_ack),
      .wr_fe_ack_poisoned              (wr_fe_ack_poisoned),
      .wr_fe_ring_busy                 (wr_fe_ring_busy),
      .rd_fe_job_busy                  (rd_fe_job_busy),
      .wr_fe_job_busy                  (wr_fe_job_busy),
      .fe_seq_job_valid                (fe_seq_job_valid),
      .seq_fe_job_ready                (seq_fe_job_ready),
      .fe_seq_job                      (fe_seq_job),
      .seq_fe_done_valid               (seq_fe_done_valid),
      .seq_fe_done                     (seq_fe_done),
      .fe_seq_abort_valid              (fe_seq_abort_valid),
      .fe_seq_abort_silent             (fe_seq_abort_silent),
      .fe_seq_table_held               (fe_seq_table_held),
      .fe_seq_table_owner              (fe_seq_table_owner),
      .fe_seq_table_release_valid      (fe_seq_table_release_valid),
      .seq_fe_table_invalid            (1'b0),
      .seq_fe_table_recovery           (1'b0),
      .fe_irq_event_valid              (fe_irq_event_valid),
      .fe_irq_event                    (fe_irq_event),
      .irq_fe_ring_busy                (irq_fe_ring_busy),
      .fe_soft_reset                   (fe_soft_reset),
      .ras_fe_inject                   (ras_fe_inject),
      .fe_ras_inject_taken             (fe_ras_inject_taken)
  );

  assign doorbell = doorbell_manual | doorbell_auto;

  // ==========================================================================
  // HOST MEMORY
  // ==========================================================================
  typedef logic [AXI_ADDR_W-LINE_OFFSET_W-1:0] line_index_t;

  line_t mem[line_index_t];

  function automatic line_t mem_read(addr_t address);
    line_index_t index = address[AXI_ADDR_W-1:LINE_OFFSET_W];
    return mem.exists(index) ? mem[index] : '0;
  endfunction

  function automatic void mem_write(addr_t address, line_t data, strb_t strobe);
    line_t old = mem_read(address);
    for (int byte_index = 0; byte_index < AXI_STRB_W; byte_index++) begin
      if (strobe[byte_index]) begin
        old[byte_index*8+:8] = data[byte_index*8+:8];
      end
    end
    mem[address[AXI_ADDR_W-1:LINE_OFFSET_W]] = old;
  endfunction

  // ==========================================================================
  // KNOBS
  // ==========================================================================
  int unsigned rd_latency_min = 8;
  int unsigned rd_latency_max = 40;
  int unsigned rd_ready_percent = 80;
  int unsigned wr_latency_min = 8;
  int unsigned wr_latency_max = 40;
  int unsigned wr_ready_percent = 80;
  int unsigned seq_time_min = 5;
  int unsigned seq_time_max = 60;
  int unsigned seq_drain_min = 5;
  int unsigned seq_drain_max = 80;
  int unsigned seq_ready_percent = 80;

  bit          rd_error_line  [line_index_t];  // SLVERR on a read of this line
  bit          rd_corrected_line[line_index_t];  // the next read of this line is corrected
  int unsigned rd_corrected_per_mille = 0;  // lines marked corrected at random
  addr_t       param_base = 48'h40_0000;  // parameter blocks, 512 bytes a job id
  bit          wr_error_line  [line_index_t];  // SLVERR on a write of this line
  bit          wr_soft_late = 1'b0;  // acks marked as taken after a soft reset's answer

  // ==========================================================================
  // BOOKKEEPING
  // ==========================================================================
  // Plan of every posted job, by job id (kept in the descriptor's user_tag)
  int          plan_ring      [int];
  addr_t       plan_address   [int];
  logic  [7:0] plan_code      [int];
  opcode_e     plan_opcode    [int];
  bit          plan_silent    [int];  // taken back by a ring or soft reset
  addr_t       plan_error     [int];  // error address expected in the status
  bit          plan_forgotten [int];  // software took the job back
  bit          plan_corrected [int];  // FLAGS bit 2 expected, set at dispatch
  descriptor_t status_written [int];  // status bytes of each job as written
  logic  [7:0] plan_front_fail[int];  // code of a job the front end fails, unseen by the stand-in
  longint      abort_request  [NUM_RINGS];

  // Ownership monitor, by descriptor address
  bit          read_owned     [addr_t];
  int          read_id        [addr_t];
  bit          read_corrected [addr_t];  // the last descriptor read came corrected
  bit          param_corrected[int];  // a parameter block line of the job came corrected
  int          in_flight      [addr_t];  // dispatched, status not issued
  int          status_due     [addr_t];  // done reported, status expected
  int          status_unacked [addr_t];  // status issued, no B yet
  bit          dispatched_id  [int];
  bit          completed_id   [int];
  int          dispatch_ring_log[$];
  int          completions    [NUM_RINGS];
  int          irq_events     [NUM_RINGS];
  int          irq_errors     [NUM_RINGS];

  // ==========================================================================
  // READ ENGINE STAND-IN (stream 0)
  // ==========================================================================
  typedef struct {
    longint due;
    addr_t  address;
    line_t  data;
    bit     last;
    bit     error;
    bit     descriptor;
    bit     corrected;
    int     param_id;  // job of a parameter block line, else -1
  } rd_beat_t;

  rd_beat_t rd_beats[$];
  longint   rd_last_due = 0;

  // The soft reset hold, followed only where a test sets rd_hold_mode. It starts with the
  // soft reset pulse, takes no command, gives up the lines of the newest command that are
  // still to come, and ends a cycle after SOFT_RESET_BUSY.
  bit       rd_hold_mode = 1'b0;
  logic     rd_hold_q = 1'b0;
  logic     rd_hold_now;
  logic     rd_ready_raw;
  logic     rd_empty_q = 1'b0;
  int       rd_given_up = 0;
  addr_t    rd_last_address;
  int       rd_last_lines = 0;

  assign rd_hold_now = rd_hold_mode && (soft_reset_pulse || rd_hold_q);
  assign rd_fe_cmd_ready = rd_ready_raw && !rd_hold_now;
  assign rd_fe_drained   = rd_empty_q && rd_hold_now;

  int       rd_outstanding[NUM_RINGS];  // descriptor reads by ring, from the address

  function automatic int ring_of_address(addr_t address);
    foreach (plan_address[id]) begin
      if (plan_address[id] == address) return plan_ring[id];
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    rd_ready_raw     <= (next_random() % 100) < rd_ready_percent;
    rd_hold_q        <= rd_hold_now && (soft_reset_pulse || global_status.soft_reset_busy);
    if (rd_hold_now && !rd_hold_q) begin
      automatic int cut = 0;
      for (int index = rd_beats.size() - 1; index >= 0; index--) begin
        if (rd_beats[index].address < rd_last_address
            || rd_beats[index].address >= rd_last_address + addr_t'(64 * rd_last_lines)) break;
        cut++;
      end
      if (cut != 0) cut = pick(1, cut);
      repeat (cut) void'(rd_beats.pop_back());
      rd_given_up += cut;
    end
    rd_fe_data_valid <= 1'b0;
    // The mark means nothing without a stream 0 line, so it is left set
    rd_fe_data_corrected <= 1'b1;

    if (rst_n && fe_rd_cmd_valid && rd_fe_cmd_ready) begin
      automatic longint due = cycle + pick(rd_latency_min, rd_latency_max);
      if (due <= rd_last_due) due = rd_last_due + 1;
      if (fe_rd_cmd.stream != STREAM_W'(STREAM_FRONTEND)) fail("read command on a stream other than 0");
      if (fe_rd_cmd.address[LINE_OFFSET_W-1:0] != '0) fail("unaligned stream 0 read");
      if (fe_rd_cmd.lines == 1) begin
        // Independent guard check: never read a descriptor that is in use.
        if (in_flight.exists(fe_rd_cmd.address) || status_due.exists(fe_rd_cmd.address)
            || status_unacked.exists(fe_rd_cmd.address)) begin
          fail($sformatf("descriptor %h read while running or waiting for its status B",
                         fe_rd_cmd.address));
        end
      end else if (fe_rd_cmd.lines != PARAM_LINES) begin
        fail($sformatf("stream 0 read of %0d lines", fe_rd_cmd.lines));
      end
      for (int line = 0; line < fe_rd_cmd.lines; line++) begin
        automatic rd_beat_t beat;
        automatic addr_t address = fe_rd_cmd.address + addr_t'(64 * line);
        beat.due        = due + line;
        beat.address    = address;
        beat.data       = mem_read(address);
        beat.last       = (line == fe_rd_cmd.lines - 1);
        beat.error      = rd_error_line.exists(address[AXI_ADDR_W-1:LINE_OFFSET_W]);
        beat.descriptor = fe_rd_cmd.lines == 1;
        beat.param_id   = beat.descriptor ? -1 : int'((fe_rd_cmd.address - param_base) / 512);
        beat.corrected  = rd_corrected_line.exists(address[AXI_ADDR_W-1:LINE_OFFSET_W]);
        rd_corrected_line.delete(address[AXI_ADDR_W-1:LINE_OFFSET_W]);
        if (rd_corrected_per_mille != 0 && (next_random() % 1000) < rd_corrected_per_mille) begin
          beat.corrected = 1'b1;
        end
        rd_beats.push_back(beat);
      end
      rd_last_due = due + fe_rd_cmd.lines - 1;
      rd_last_address = fe_rd_cmd.address;
      rd_last_lines = int'(fe_rd_cmd.lines);
    end

    if (rd_beats.size() != 0 && rd_beats[0].due <= cycle) begin
      automatic rd_beat_t beat = rd_beats.pop_front();
      automatic descriptor_t desc = beat.data;
      rd_fe_data_valid   <= 1'b1;
      rd_fe_data.stream  <= STREAM_W'(STREAM_FRONTEND);
      rd_fe_data.job     <= '0;
      rd_fe_data.data    <= beat.data;
      rd_fe_data.last    <= beat.last;
      rd_fe_data.error   <= beat.error;
      rd_fe_data.poison  <= 1'b0;
      rd_fe_data_corrected <= beat.corrected;
      if (beat.descriptor && !beat.error) begin
        read_owned[beat.address]     = desc.status.own;
        read_id[beat.address]        = int'(desc.user_tag);
        read_corrected[beat.address] = beat.corrected;
      end
      if (beat.corrected && beat.param_id >= 0) param_corrected[beat.param_id] = 1'b1;
    end else if ((next_random() % 8) == 0) begin
      // Lines of other streams share the bus and must be ignored.
      rd_fe_data_valid  <= 1'b1;
      rd_fe_data.stream <= STREAM_W'(STREAM_SIDE_A);
      rd_fe_data.data   <= {16{32'hDEAD_BEEF}};
      rd_fe_data.last   <= 1'b1;
      rd_fe_data.error  <= 1'b0;
      rd_fe_data.poison <= 1'b0;
    end
    rd_empty_q <= rd_hold_now && (rd_beats.size() == 0);
  end

  // ==========================================================================
  // WRITE ENGINE STAND-IN (status line port)
  // ==========================================================================
  typedef struct {
    longint due;
    ring_t  ring;
    addr_t  address;
    bit     error;
  } wr_ack_entry_t;

  wr_ack_entry_t wr_acks[$];
  longint        wr_last_due = 0;
  int            status_out[NUM_RINGS];
  int            status_good[NUM_RINGS];  // status responses without error, for JOBS_DONE
  int            data_busy [NUM_RINGS];  // data writes of the stand-in sequencer

  task automatic check_status_line(wr_line_t line);
    /*verilator no_inline_task*/
    automatic descriptor_t written = line.data;
    automatic int id;
    if (!status_due.exists(line.address)) begin
      fail($sformatf("status write to %h, which the engine did not read as owned and run",
                     line.address));
      return;
    end
    id = status_due[line.address];
    status_due.delete(line.address);
    status_written[id] = written;
    if (line.kind != WR_KIND_STATUS) fail("status line with the wrong kind");
    if (line.strobe != DESC_STATUS_STRB) fail("status line strobe covers more than bytes 0..31");
    if (int'(line.ring) != plan_ring[id]) fail("status line on the wrong ring");
    if (written.status.own) fail("status written with OWN set");
    if (written.status.code != (plan_front_fail.exists(id) ? plan_front_fail[id] : plan_code[id])) begin
      fail($sformatf("job %0d status code %h, expected %h", id, written.status.code,
                     plan_front_fail.exists(id) ? plan_front_fail[id] : plan_code[id]));
    end
    if (written.status.flags != (plan_corrected.exists(id) ? 8'(1 << FLAG_CORRECTED) : 8'h00)) begin
      fail($sformatf("job %0d status FLAGS %h", id, written.status.flags));
    end
    if (written.status.code == CC_SUCCESS) begin
      if (written.rows_in != 64'(id * 3) || written.rows_out != 64'(id * 2)) begin
        fail($sformatf("job %0d rows %0d/%0d", id, written.rows_in, written.rows_out));
      end
    end
    if (plan_error.exists(id) && written.error_address != 64'(plan_error[id])) begin
      fail($sformatf("job %0d error address %h, expected %h", id, written.error_address,
                     plan_error[id]));
    end
    status_unacked[line.address] = id;
  endtask

  always @(posedge clk) begin
    wr_fe_line_ready <= (next_random() % 100) < wr_ready_percent;
    wr_fe_ack_valid  <= 1'b0;
    wr_fe_ack.soft_late <= wr_soft_late;

    if (rst_n && fe_wr_line_valid && wr_fe_line_ready) begin
      automatic wr_ack_entry_t ack;
      check_status_line(fe_wr_line);
      // The stand-in commits the bytes when it takes the line.
      mem_write(fe_wr_line.address, fe_wr_line.data, fe_wr_line.strobe);
      ack.due = cycle + pick(wr_latency_min, wr_latency_max);
      if (ack.due <= wr_last_due) ack.due = wr_last_due + 1;
      ack.ring    = fe_wr_line.ring;
      ack.address = fe_wr_line.address;
      ack.error   = wr_error_line.exists(fe_wr_line.address[AXI_ADDR_W-1:LINE_OFFSET_W]);
      wr_last_due = ack.due;
      wr_acks.push_back(ack);
      status_out[fe_wr_line.ring]++;
    end

    if (wr_acks.size() != 0 && wr_acks[0].due <= cycle) begin
      automatic wr_ack_entry_t ack = wr_acks.pop_front();
      automatic int id = status_unacked[ack.address];
      wr_fe_ack_valid <= 1'b1;
      wr_fe_ack.kind  <= WR_KIND_STATUS;
      wr_fe_ack.ring  <= ack.ring;
      wr_fe_ack.error <= ack.error;
      status_unacked.delete(ack.address);
      status_out[ack.ring]--;
      if (!ack.error) status_good[ack.ring]++;
      if (!ack.error && !plan_silent.exists(id) && !plan_forgotten.exists(id)) begin
        completed_id[id] = 1'b1;
        completions[ack.ring]++;
        software_complete(int'(ack.ring), id);
      end
    end else if ((next_random() % 16) == 0) begin
      // MSI responses share the port and must be ignored.
      wr_fe_ack_valid <= 1'b1;
      wr_fe_ack.kind  <= WR_KIND_MSI;
      wr_fe_ack.ring  <= ring_t'(next_random());
      wr_fe_ack.error <= 1'b1;
    end

    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      wr_fe_ring_busy[ring] <= (status_out[ring] != 0) || (data_busy[ring] != 0);
    end
  end

  // ==========================================================================
  // SEQUENCER STAND-IN
  // ==========================================================================
  bit            seq_busy = 1'b0;
  job_dispatch_t seq_job;
  int            seq_id;
  longint        seq_finish;
  bit            seq_aborting;
  bit            seq_silent;
  bit            seq_hold = 1'b0;  // the test keeps the sequencer from taking jobs

  task automatic check_dispatch(job_dispatch_t job, output int id);
    /*verilator no_inline_task*/
    automatic addr_t address = job.desc_address;
    id = -1;
    if (!read_owned.exists(address) || !read_owned[address]) begin
      fail($sformatf("job at %h dispatched without an owned read", address));
      return;
    end
    if (in_flight.exists(address) || status_due.exists(address)) begin
      fail($sformatf("descriptor %h dispatched while its previous job is live", address));
    end
    id = read_id[address];
    if (dispatched_id.exists(id)) fail($sformatf("job %0d ran twice", id));
    if (!plan_ring.exists(id)) begin
      fail($sformatf("dispatched unknown job %0d", id));
      return;
    end
    // A corrected line of the descriptor read that gave the job, or of its
    // parameter block, marks it, and nothing else does.
    if (read_corrected[address] || param_corrected.exists(id)) plan_corrected[id] = 1'b1;
    if (job.desc.status.flags != (plan_corrected.exists(id) ? 8'(1 << FLAG_CORRECTED) : 8'h00)) begin
      fail($sformatf("job %0d dispatched with FLAGS %h, corrected lines %0b", id,
                     job.desc.status.flags, plan_corrected.exists(id)));
    end
    dispatched_id[id] = 1'b1;
    in_flight[address] = id;
    dispatch_ring_log.push_back(int'(job.ring));
    if (int'(job.ring) != plan_ring[id]) fail("job dispatched on the wrong ring");
    if (job.desc.control.opcode != plan_opcode[id]) fail("dispatched opcode differs");
    if (job.desc.status.code == CC_PENDING) begin
      // Every line of the parameter block must have arrived in place.
      if (job.params.hash_seed != 64'(id) || job.params.side_a_rowid_base != ~64'(id)
          || job.params.set_values[15] != 64'(id + 5)
          || job.params.side_b_columns[0].address != 64'(id + 7)) begin
        fail($sformatf("job %0d parameter block wrong", id));
      end
    end
    if ((job.desc.control.opcode == OP_BUILD) && job.desc.control.new_table
        && fe_seq_table_held
        && fe_seq_table_owner != job.ring) begin
      fail("BUILD with NEW dispatched while another ring holds the table");
    end
  endtask

  always @(posedge clk) begin
    seq_fe_done_valid <= 1'b0;
    if (!rst_n) begin
      seq_busy = 1'b0;
    end

    // An abort reaching an idle sequencer is ignored.
    if (rst_n && seq_busy && fe_seq_abort_valid && !seq_aborting) begin
      seq_aborting = 1'b1;
      seq_silent   = fe_seq_abort_silent;
      if (!fe_seq_abort_silent) begin
        if (cycle - abort_request[seq_job.ring] > 4) fail("abort of a job nobody aborted");
        plan_code[seq_id] = CC_ABORTED;
      end
      seq_finish   = cycle + pick(seq_drain_min, seq_drain_max);
    end else if (rst_n && seq_busy && fe_seq_abort_valid && fe_seq_abort_silent) begin
      seq_silent = 1'b1;
    end

    if (rst_n && seq_busy && cycle >= seq_finish) begin
      automatic job_done_t done = '0;
      done.ring  = seq_job.ring;
      done.job   = seq_job.job;
      done.flags = seq_job.desc.status.flags;
      if (seq_job.desc.status.code != CC_PENDING) begin
        done.code          = seq_job.desc.status.code;
        done.detail        = seq_job.desc.status.detail;
        done.error_address = seq_job.desc.error_address;
      end else if (seq_aborting) begin
        done.code     = CC_ABORTED;
        done.rows_in  = 64'(seq_id * 3);
        done.rows_out = 64'(seq_id * 2);
      end else begin
        done.code     = plan_code.exists(seq_id) ? plan_code[seq_id] : CC_SUCCESS;
        done.rows_in  = 64'(seq_id * 3);
        done.rows_out = 64'(seq_id * 2);
      end
      done.silent = seq_aborting && seq_silent;
      seq_fe_done_valid <= 1'b1;
      seq_fe_done       <= done;
      in_flight.delete(seq_job.desc_address);
      if (!done.silent) begin
        status_due[seq_job.desc_address] = seq_id;
        if (seq_aborting && plan_code[seq_id] != CC_ABORTED && seq_job.desc.status.code == CC_PENDING) begin
          fail($sformatf("job %0d aborted without a request", seq_id));
        end
      end else begin
        plan_silent[seq_id] = 1'b1;
      end
      rd_fe_job_busy[seq_job.job] <= 1'b0;
      wr_fe_job_busy[seq_job.job] <= 1'b0;
      data_busy[seq_job.ring]--;
      seq_busy = 1'b0;
    end

    if (rst_n && fe_seq_job_valid && seq_fe_job_ready) begin
      automatic int id;
      if (seq_busy) fail("job offered and taken while the stand-in is busy");
      if (rd_fe_job_busy[fe_seq_job.job] || wr_fe_job_busy[fe_seq_job.job]) begin
        fail("job tag reused while still busy");
      end
      check_dispatch(fe_seq_job, id);
      seq_busy     = 1'b1;
      seq_job      = fe_seq_job;
      seq_id       = id;
      seq_aborting = 1'b0;
      seq_silent   = 1'b0;
      seq_finish   = cycle + pick(seq_time_min, seq_time_max);
      rd_fe_job_busy[fe_seq_job.job] <= 1'b1;
      wr_fe_job_busy[fe_seq_job.job] <= 1'b1;
      data_busy[fe_seq_job.ring]++;
    end

    seq_fe_job_ready <= rst_n && !seq_busy && !seq_hold && ((next_random() % 100) < seq_ready_percent);
  end

  // ==========================================================================
  // INTERRUPT EVENTS
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && fe_irq_event_valid) begin
      irq_events[fe_irq_event.ring]++;
      if (fe_irq_event.error) irq_errors[fe_irq_event.ring]++;
    end
  end

  // Parity events that the front end sends to the RAS unit
  int          ras_events = 0;
  logic [23:0] ras_address;
  ras_event_t  ras_last;
  int          inject_taken = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.fe_ras_event.valid) begin
      ras_events++;
      ras_address = u_dut.fe_ras_event.address;
      ras_last    = u_dut.fe_ras_event;
    end
  end

  // An armed flip is held until the front end takes it, as in the RAS unit
  always @(posedge clk) begin
    if (rst_n && fe_ras_inject_taken) begin
      ras_fe_inject <= '0;
      inject_taken++;
    end
  end

  // ==========================================================================
  // SOFTWARE MODEL
  // ==========================================================================
  // Each ring has a list of descriptor positions: base + 64 i in ring mode,
  // or the links of a looped chain. Software posts into the next position
  // once its previous job has completed.
  addr_t position    [NUM_RINGS][$];
  int    post_index  [NUM_RINGS];
  int    to_post     [NUM_RINGS];
  int    expected    [NUM_RINGS][$];
  bit    slot_busy   [addr_t];
  bit    chain_mode  [NUM_RINGS];
  bit    auto_post   [NUM_RINGS];
  int    next_id = 1;

  opcode_e     next_opcode   [NUM_RINGS];
  bit          next_new      [NUM_RINGS];
  bit          next_release  [NUM_RINGS];
  bit          next_bad_chain[NUM_RINGS];

  function automatic void software_complete(int ring, int id);
    if (expected[ring].size() == 0) begin
      fail($sformatf("ring %0d completed job %0d with nothing posted", ring, id));
      return;
    end
    if (expected[ring][0] != id) begin
      fail($sformatf("ring %0d completed job %0d, expected %0d", ring, id, expected[ring][0]));
    end
    void'(expected[ring].pop_front());
    slot_busy.delete(plan_address[id]);
  endfunction

  function automatic int post_job(int ring, opcode_e opcode = OP_FILTER, bit new_table = 1'b0,
                                  bit release_table = 1'b0, bit bad_chain = 1'b0,
                                  logic [7:0] code = CC_SUCCESS);
    automatic int          id = next_id++;
    automatic int          index = post_index[ring];
    automatic addr_t       address = position[ring][index];
    automatic addr_t       params = param_base + addr_t'(512 * id);
    automatic descriptor_t desc = '0;
    automatic param_block_t block = '0;
    if (slot_busy.exists(address)) begin
      fail("software posted into a busy slot");
    end
    desc.status.own             = 1'b1;
    desc.status.code            = 8'h5A;  // software garbage, must be overwritten
    desc.control.opcode         = opcode;
    desc.control.new_table      = new_table;
    desc.control.release_table  = release_table;
    desc.control.ioc            = id[0];
    desc.control.chain          = chain_mode[ring] ^ bad_chain;
    desc.buffer1                = 64'(params);
    desc.buffer2                = chain_mode[ring]
                                ? 64'(position[ring][(index+1)%position[ring].size()])
                                : 64'h80_0000 + 64'(id * 64);
    desc.user_tag               = 64'(id);
    mem[address[AXI_ADDR_W-1:LINE_OFFSET_W]] = desc;
    block.hash_seed                  = 64'(id);
    block.side_a_rowid_base          = ~64'(id);
    block.set_values[15]             = 64'(id + 5);
    block.side_b_columns[0].address  = 64'(id + 7);
    for (int line = 0; line < PARAM_LINES; line++) begin
      mem[params[AXI_ADDR_W-1:LINE_OFFSET_W]+line_index_t'(line)] = block[line*512+:512];
    end
    plan_ring[id]    = ring;
    plan_address[id] = address;
    plan_opcode[id]  = opcode;
    plan_code[id]    = bad_chain ? CC_DESC_ERROR : code;
    slot_busy[address] = 1'b1;
    expected[ring].push_back(id);
    post_index[ring] = (index + 1) % position[ring].size();
    return id;
  endfunction

  // Register pulses and writes land on the clock edge.
  task automatic ring_doorbell(int ring);
    /*verilator no_inline_task*/
    @(negedge clk);
    if (ring_status[ring].reset_busy) begin
      @(posedge clk);
      return;
    end
    doorbell_manual[ring] = 1'b1;
    @(posedge clk);
    #1 doorbell_manual[ring] = 1'b0;
  endtask

  task automatic pulse_abort(int ring);
    /*verilator no_inline_task*/
    @(negedge clk);
    abort_request[ring] = cycle;
    abort_pulse[ring]   = 1'b1;
    @(posedge clk);
    #1 abort_pulse[ring] = 1'b0;
  endtask

  task automatic pulse_ring_reset(int ring);
    /*verilator no_inline_task*/
    @(negedge clk);
    ring_reset_pulse[ring] = 1'b1;
    ring_cfg[ring].enable  = 1'b0;  // the register block clears ENABLE with the reset
    @(posedge clk);
    #1 ring_reset_pulse[ring] = 1'b0;
  endtask

  task automatic pulse_soft_reset();
    /*verilator no_inline_task*/
    @(negedge clk);
    soft_reset_pulse = 1'b1;
    @(posedge clk);
    #1 soft_reset_pulse = 1'b0;
  endtask

  task automatic setup_ring(int ring, bit chain, int count, int weight = 1);
    /*verilator no_inline_task*/
    position[ring].delete();
    post_index[ring] = 0;
    chain_mode[ring] = chain;
    if (chain) begin
      // Scattered links, looped back to the first
      for (int link = 0; link < count; link++) begin
        position[ring].push_back(48'h10_0000 + addr_t'(ring * 48'h1_0000)
                                 + addr_t'(((link * 5) % 17) * 64 * 3));
      end
    end else begin
      for (int index = 0; index < count; index++) begin
        position[ring].push_back(48'h1000 + addr_t'(ring * 48'h1_0000) + addr_t'(index * 64));
      end
    end
    for (int index = 0; index < count; index++) begin
      mem[position[ring][index][AXI_ADDR_W-1:LINE_OFFSET_W]] = '0;
    end
    ring_cfg[ring].base   = position[ring][0];
    ring_cfg[ring].count  = RING_INDEX_W'(count);
    ring_cfg[ring].chain  = chain;
    ring_cfg[ring].weight = WEIGHT_W'(weight);
  endtask

  task automatic enable_ring(int ring);
    /*verilator no_inline_task*/
    @(negedge clk);
    ring_cfg[ring].enable = 1'b1;
  endtask

  // Keeps posting while jobs are left and the next position is free.
  always @(posedge clk) begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (rst_n && auto_post[ring] && to_post[ring] > 0 && position[ring].size() != 0
          && !slot_busy.exists(position[ring][post_index[ring]])
          && !ring_status[ring].reset_busy) begin
        void'(post_job(ring, next_opcode[ring], next_new[ring], next_release[ring]));
        to_post[ring]--;
        doorbell_auto[ring] <= 1'b1;
      end else begin
        doorbell_auto[ring] <= 1'b0;
      end
    end
  end

  task automatic wait_until_done(int ring, int timeout = 50000);
    /*verilator no_inline_task*/
    automatic longint limit = cycle + timeout;
    while ((to_post[ring] > 0 || expected[ring].size() != 0) && cycle < limit) @(posedge clk);
    if (cycle >= limit) begin
      fail($sformatf("ring %0d did not finish: %0d to post, %0d expected", ring, to_post[ring],
                     expected[ring].size()));
    end
  endtask

  task automatic wait_cycles(int count);
    /*verilator no_inline_task*/
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_jobs(int ring, int count, int timeout = 50000);
    /*verilator no_inline_task*/
    automatic longint limit = cycle + timeout;
    while (completions[ring] < count && cycle < limit) @(posedge clk);
    if (completions[ring] < count) begin
      fail($sformatf("ring %0d finished %0d jobs, expected %0d", ring, completions[ring], count));
    end
  endtask

  // ==========================================================================
  // RESET-BUSY MONITOR
  // ==========================================================================
  // While software-visible work of a ring is still out, reset_busy must stay
  // set from the ring reset on.
  bit reset_watch[NUM_RINGS];

  always @(posedge clk) begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (rst_n && reset_watch[ring] && !ring_status[ring].reset_busy) begin
        automatic bit busy = status_out[ring] != 0 || data_busy[ring] != 0
                           || irq_fe_ring_busy[ring];
        foreach (rd_beats[beat]) begin
          if (ring_of_address(rd_beats[beat].address) == ring) busy = 1'b1;
        end
        if (seq_busy && int'(seq_job.ring) == ring) busy = 1'b1;
        if (busy) fail($sformatf("ring %0d reset_busy clear with work outstanding", ring));
        reset_watch[ring] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // TESTS
  // ==========================================================================
  `include "tests.svh"

  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("corrected=%d", rd_corrected_per_mille));
    random_state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 1;

    ring_cfg         = '0;
    global_cfg       = '0;
    doorbell_manual  = '0;
    abort_pulse      = '0;
    ring_reset_pulse = '0;
    soft_reset_pulse = 1'b0;
    rd_fe_job_busy   = '0;
    wr_fe_job_busy   = '0;
    wr_fe_ring_busy  = '0;
    irq_fe_ring_busy = '0;
    ras_fe_inject    = '0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      to_post[ring]    = 0;
      auto_post[ring]  = 1'b0;
      next_opcode[ring] = OP_FILTER;
    end

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    global_cfg.enable = 1'b1;

    run_test(test_name);

    if (errors == 0) begin
      $display("TEST PASSED: %s, seed %0d, %0d cycles", test_name, seed, cycle);
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule

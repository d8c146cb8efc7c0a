// Unit testbench of the partitioner against an ordered model of its three outputs.
module tb;

  import rh_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam logic [63:0] OUTPUT0_BASE = 64'h0000_1000_0000;
  localparam logic [63:0] OUTPUT1_BASE = 64'h0000_2000_0000;
  localparam logic [63:0] OUTPUT2_BASE = 64'h0000_3000_0000;
  localparam int unsigned ABORT_IDLE_CYCLES = 16;
  localparam int unsigned PARTITION_COUNT = 256;

  typedef struct {
    logic [63:0] key0;
    logic [63:0] key1;
    logic [63:0] rowid;
    logic [63:0] hash;
    bit          null0;
    bit          null1;
  } row_s;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic                            clk = 1'b0;
  logic                            rst_n = 1'b1;
  logic                            job_valid = 1'b0;
  logic                            job_ready;
  unit_job_t                       job = '0;
  logic                            abort = 1'b0;
  logic                            done_valid;
  unit_done_t                      done;
  logic                            cmd_valid;
  logic                            cmd_ready = 1'b0;
  dec_cmd_t                        cmd;
  logic                            dec_done_valid = 1'b0;
  unit_done_t                      dec_done = '0;
  logic                            in_valid = 1'b0;
  logic                            in_ready;
  hashed_beat_t                    in_beat = '0;
  logic                            line_valid;
  logic                            line_ready = 1'b0;
  wr_line_t                        line;
  logic         [NUM_JOB_TAGS-1:0] job_busy = '0;
  ras_event_t                      ras_event;
  ras_inject_t                     inject = '0;
  logic                            inject_taken;

  always #1 clk = ~clk;

  rh_partitioner u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_part_job_valid   (job_valid),
      .part_seq_job_ready   (job_ready),
      .seq_part_job         (job),
      .seq_part_abort       (abort),
      .part_seq_done_valid  (done_valid),
      .part_seq_done        (done),
      .part_dec_cmd_valid   (cmd_valid),
      .dec_part_cmd_ready   (cmd_ready),
      .part_dec_cmd         (cmd),
      .dec_part_done_valid  (dec_done_valid),
      .dec_part_done        (dec_done),
      .hash_part_valid      (in_valid),
      .part_hash_ready      (in_ready),
      .hash_part_beat       (in_beat),
      .part_wr_line_valid   (line_valid),
      .wr_part_line_ready   (line_ready),
      .part_wr_line         (line),
      .wr_part_job_busy     (job_busy),
      .part_ras_event       (ras_event),
      .ras_part_inject      (inject),
      .part_ras_inject_taken(inject_taken),
      .ras_part_scrub       ('0),
      .part_ras_scrub_report()
  );

  // ==========================================================================
  // TEST STATE
  // ==========================================================================
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = WATCHDOG_CYCLES;

  // Job under test
  int unsigned fanout_log2;
  int unsigned radix_shift;
  bit key1;
  bit nulls;
  job_tag_t tag;
  logic [63:0] out0;
  logic [63:0] cap0;
  logic [63:0] out1;
  logic [63:0] cap1;
  logic [63:0] out2;
  logic [63:0] cap2;
  row_s rows[$];

  // Stimulus knobs
  int unsigned stall_percent = 0;  // write sink refuses a line
  int unsigned gap_percent = 0;  // row source holds a beat back
  int unsigned command_stall = 0;  // decoder refuses a command
  bit full_beats = 1'b0;  // four rows in every beat
  int poison_pass = -1;
  int unsigned poison_beat = 0;
  int error_pass = -1;  // page error beat, which ends the side
  int unsigned error_beat = 0;
  bit source_run = 1'b0;
  bit quiet = 1'b0;  // an abort was sent, nothing may come out

  // Observations
  logic [7:0] memory[longint unsigned];
  int unsigned written[longint unsigned];
  int unsigned lines_written = 0;
  int unsigned commands_seen = 0;
  int unsigned ras_correctable = 0;
  int unsigned ras_uncorrectable = 0;
  int unsigned ras_parity = 0;
  logic [23:0] ras_parity_address = '0;
  mem_e ras_parity_memory = MEM_REASSEMBLY;
  longint unsigned scatter_first_cycle = 0;
  longint unsigned scatter_last_cycle = 0;
  int unsigned scatter_beats = 0;

  function automatic void fail(input string text);
    if (errors < 30) begin
      $display("ERROR at cycle %0d: %s", cycle, text);
    end
    errors++;
  endfunction

  initial void'($value$plusargs("watchdog=%d", watchdog_cycles));

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $display("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
  end

  // ==========================================================================
  // DECODER COMMANDS
  // ==========================================================================
  // Every monitor samples at the falling edge, where the DUT's outputs and the
  // bench's drives of the last rising edge have settled.
  always @(posedge clk) begin
    cmd_ready <= ($urandom_range(99) >= command_stall);
  end

  always @(negedge clk) begin
    if (cmd_valid && cmd_ready) begin
      commands_seen++;
      if (cmd.side != 1'b0) fail("decoder command for side B");
      if (cmd.job != tag) fail("decoder command with the wrong job tag");
      if (cmd.opcode != OP_PARTITION) fail("decoder command with the wrong opcode");
      if (cmd.config_word != job.params.config_word) fail("decoder command configuration");
      if (cmd.columns != job.params.side_a_columns) fail("decoder command columns");
      if (cmd.rowid_base != job.params.side_a_rowid_base) fail("decoder command row base");
    end
  end

  // ==========================================================================
  // WRITE SINK
  // ==========================================================================
  function automatic bit inside_buffers(input logic [63:0] address);
    if ((address >= out0) && (address < out0 + cap0)) return 1'b1;
    if ((address >= out1) && (address < out1 + cap1)) return 1'b1;
    if (nulls && (address >= out2) && (address < out2 + cap2)) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    line_ready <= ($urandom_range(99) >= stall_percent);
  end

  always @(negedge clk) begin
    if (quiet && (line_valid || cmd_valid || done_valid || in_ready)) begin
      fail("partitioner active after the abort");
    end
    if (line_valid && line_ready) begin
      lines_written++;
      if (line.kind != WR_KIND_DATA) fail("line of a kind other than data");
      if (line.job != tag) fail($sformatf("line with job tag %0d", line.job));
      if (line.ring != '0) fail("line on a ring other than 0");
      if (line.address[5:0] != '0) fail("line address not aligned");
      if (line.strobe == '0) fail("line without strobes");
      for (int lane = 0; lane < 64; lane++) begin
        longint unsigned address;
        address = 64'(line.address) + 64'(lane);
        if (line.strobe[lane]) begin
          if (!inside_buffers(address)) begin
            fail($sformatf("line refused, byte %h outside the job's buffers", address));
          end else begin
            memory[address]  = line.data[lane*8+:8];
            written[address] = written.exists(address) ? written[address] + 1 : 1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // RAS
  // ==========================================================================
  always @(negedge clk) begin
    if (ras_event.valid) begin
      if (ras_event.unit != UNIT_PARTITION) fail("RAS event of another unit");
      if (ras_event.kind == RAS_CORRECTABLE) ras_correctable++;
      else ras_uncorrectable++;
      if (ras_event.kind == RAS_PARITY) begin
        if (ras_parity == 0) begin
          ras_parity_address = ras_event.address;
          ras_parity_memory  = ras_event.memory;
        end
        ras_parity++;
      end
      if ((ras_event.kind != RAS_PARITY) && (ras_event.memory != MEM_PARTITION)) begin
        fail("RAS event names another memory");
      end
    end
  end

  // ==========================================================================
  // ROW SOURCE
  // ==========================================================================
  function automatic hashed_row_t to_hashed(input row_s row);
    hashed_row_t hashed;
    hashed.hash = row.hash;
    hashed.key0 = row.key0;
    hashed.key1 = row.key1;
    hashed.rowid = row.rowid;
    hashed.key0_null = row.null0;
    hashed.key1_null = row.null1;
    return hashed;
  endfunction

  task automatic pulse_decoder_done();
    /*verilator no_inline_task*/
    dec_done_valid <= 1'b1;
    dec_done <= '0;
    dec_done.code <= CC_SUCCESS;
    dec_done.rows_out <= 64'(rows.size());
    @(posedge clk);
    dec_done_valid <= 1'b0;
  endtask

  // One side after each decoder command: the rows in order, then the
  // decoder's done, which may come before the hash unit lets the last beat go.
  task automatic play_pass(input int pass);
    /*verilator no_inline_task*/
    int unsigned next = 0;
    int unsigned beat_index = 0;
    bit          done_early;
    bit          empty_last;
    done_early = $urandom_range(1);
    empty_last = (rows.size() == 0) || ($urandom_range(3) == 0);
    while (source_run && ((next < rows.size()) || empty_last)) begin
      hashed_beat_t beat;
      int unsigned  count;
      count = (next < rows.size()) ? (full_beats ? 4 : $urandom_range(4, 1)) : 0;
      if (count > rows.size() - next) count = rows.size() - next;
      beat = '0;
      for (int lane = 0; lane < count; lane++) begin
        beat.lane_valid[lane] = 1'b1;
        beat.rows[lane] = to_hashed(rows[next+lane]);
      end
      for (int lane = count; lane < 4; lane++) begin
        beat.rows[lane] = to_hashed('{$urandom, $urandom, $urandom, {$urandom, $urandom}, 1, 1});
      end
      next += count;
      beat.last   = (next == rows.size()) && (!empty_last || (count == 0));
      beat.poison = (pass == poison_pass) && (beat_index == poison_beat);
      beat.error  = (pass == error_pass) && (beat_index == error_beat);
      beat.last   = beat.last || beat.error;
      if (count == 0) empty_last = 1'b0;
      if (!full_beats && ($urandom_range(99) < gap_percent)) begin
        in_valid <= 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
      end
      if (beat.last && done_early) begin
        in_valid <= 1'b0;
        pulse_decoder_done();
      end
      in_valid <= 1'b1;
      in_beat  <= beat;
      wait_handshake_in();
      if (source_run && (pass == 1)) begin
        if (scatter_beats == 0) scatter_first_cycle = cycle;
        scatter_last_cycle = cycle;
        scatter_beats++;
      end
      beat_index++;
      if (beat.poison || beat.error) begin
        in_valid <= 1'b0;
        return;
      end
      if (beat.last) break;
    end
    in_valid <= 1'b0;
    if (source_run && !done_early) begin
      repeat ($urandom_range(6)) @(posedge clk);
      pulse_decoder_done();
    end
  endtask

  // The beat presented at the last rising edge is taken at the next rising
  // edge whose falling edge before it saw ready.
  task automatic wait_handshake_in();
    /*verilator no_inline_task*/
    bit taken;
    do begin
      @(negedge clk);
      taken = in_ready;
      @(posedge clk);
    end while (!taken && source_run);
  endtask

  task automatic row_source();
    /*verilator no_inline_task*/
    for (int pass = 0; pass < 2; pass++) begin
      while (source_run && (commands_seen <= pass)) @(posedge clk);
      if (!source_run) return;
      play_pass(pass);
    end
  endtask

  // ==========================================================================
  // MODEL
  // ==========================================================================
  function automatic int unsigned partition_of(input row_s row);
    return int'((row.hash >> (32 + radix_shift)) & ((64'd1 << fanout_log2) - 1));
  endfunction

  function automatic int unsigned record_bytes();
    return key1 ? 24 : 16;
  endfunction

  function automatic void push_word(ref logic [7:0] bytes[$], input logic [63:0] word);
    for (int index = 0; index < 8; index++) bytes.push_back(word[index*8+:8]);
  endfunction

  // Records in partition order, stable within a partition, then the offset
  // table from the counts and the null array in record order.
  task automatic expected_outputs(output logic [7:0] data[$], output logic [7:0] offsets[$],
                                  output logic [7:0] null_bytes[$]);
    /*verilator no_inline_task*/
    int unsigned fanout;
    int unsigned counts[];
    longint unsigned start;
    fanout = 1 << fanout_log2;
    counts = new[fanout];
    data = {};
    offsets = {};
    null_bytes = {};
    foreach (rows[index]) counts[partition_of(rows[index])]++;
    for (int part = 0; part < fanout; part++) begin
      foreach (rows[index]) begin
        if (partition_of(rows[index]) == part) begin
          push_word(data, rows[index].key0);
          if (key1) push_word(data, rows[index].key1);
          push_word(data, rows[index].rowid);
          null_bytes.push_back({6'd0, key1 && rows[index].null1, rows[index].null0});
        end
      end
    end
    start = 0;
    for (int part = 0; part <= fanout; part++) begin
      push_word(offsets, start);
      if (part < fanout) start += longint'(counts[part]) * record_bytes();
    end
  endtask

  task automatic check_region(input string what, input logic [63:0] base,
                              input logic [7:0] bytes[$]);
    /*verilator no_inline_task*/
    int unsigned bad = 0;
    foreach (bytes[index]) begin
      longint unsigned address;
      address = base + 64'(index);
      if (!written.exists(address)) begin
        if (bad++ < 5) fail($sformatf("%s byte %0d never written", what, index));
      end else begin
        if (written[address] != 1) begin
          if (bad++ < 5)
            fail($sformatf("%s byte %0d written %0d times", what, index, written[address]));
        end
        if (memory[address] !== bytes[index]) begin
          if (bad++ < 5)
            fail($sformatf(
                 "%s byte %0d is %h, expected %h", what, index, memory[address], bytes[index]));
        end
      end
    end
    if (bad > 5) fail($sformatf("%s: %0d bad bytes in all", what, bad));
  endtask

  task automatic check_outputs();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    logic [7:0] offsets[$];
    logic [7:0] null_bytes[$];
    int unsigned expected_total;
    expected_outputs(data, offsets, null_bytes);
    check_region("output 0", out0, data);
    check_region("offset table", out1, offsets);
    expected_total = data.size() + offsets.size();
    if (nulls) begin
      check_region("null array", out2, null_bytes);
      expected_total += null_bytes.size();
    end
    if (written.size() != expected_total) begin
      fail($sformatf("%0d bytes written, expected %0d", written.size(), expected_total));
    end
  endtask

  // ==========================================================================
  // JOBS
  // ==========================================================================
  task automatic reset_dut();
    /*verilator no_inline_task*/
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Output buffers sized exactly, unless a test changes them afterwards
  task automatic setup_job(input int unsigned fanout, input int unsigned shift, input bit two_keys,
                           input bit with_nulls, input bit odd_base);
    /*verilator no_inline_task*/
    fanout_log2 = fanout;
    radix_shift = shift;
    key1 = two_keys;
    nulls = with_nulls;
    tag = job_tag_t'($urandom_range(NUM_JOB_TAGS - 1));
    out0 = OUTPUT0_BASE + (odd_base ? 64'd64 : 64'd0) + 64'($urandom_range(15)) * 128;
    out1 = OUTPUT1_BASE + 64'($urandom_range(15)) * 64;
    out2 = OUTPUT2_BASE + 64'($urandom_range(15)) * 64;
    cap0 = 64'(rows.size()) * record_bytes();
    cap1 = ((64'd1 << fanout) + 1) * 8;
    cap2 = with_nulls ? 64'(rows.size()) : 64'd0;
  endtask

  function automatic unit_job_t job_word();
    unit_job_t word;
    word = '0;
    word.job = tag;
    word.opcode = OP_PARTITION;
    word.output0.address = out0;
    word.output0.capacity = cap0;
    word.params.output1.address = out1;
    word.params.output1.capacity = cap1;
    word.params.output2.address = out2;
    word.params.output2.capacity = cap2;
    word.params.config_word.key1_enable = key1;
    word.params.config_word.side_a_records = 1'b1;
    word.params.config_word.output_nulls = nulls;
    word.params.config_word.fanout_log2 = 4'(fanout_log2);
    word.params.config_word.radix_shift = 6'(radix_shift);
    word.params.hash_seed = {$urandom, $urandom};
    word.params.side_a_rowid_base = {$urandom, $urandom};
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      word.params.side_a_columns[column].address = {$urandom, 6'd0};
      word.params.side_a_columns[column].length  = 64'($urandom);
    end
    return word;
  endfunction

  // Random rows, with the partition field drawn from a list when one is given
  function automatic row_s random_row(input int unsigned index, input int unsigned null_percent,
                                      input int unsigned choices[$]);
    row_s row;
    row.hash = {$urandom, $urandom};
    if (choices.size() != 0) begin
      logic [63:0] field;
      logic [63:0] mask;
      field = 64'(choices[$urandom_range(choices.size()-1)]);
      mask = ((64'd1 << fanout_log2) - 1) << (32 + radix_shift);
      row.hash = (row.hash & ~mask) | (field << (32 + radix_shift));
    end
    row.null0 = $urandom_range(99) < null_percent;
    row.null1 = $urandom_range(99) < null_percent;
    row.key0  = row.null0 ? '0 : {$urandom, $urandom};
    row.key1  = (row.null1 && key1) ? '0 : {$urandom, $urandom};
    row.rowid = 64'h5000_0000_0000 + 64'(index) * 7 + 64'($urandom_range(3));
    return row;
  endfunction

  task automatic make_rows(input int unsigned count, input int unsigned null_percent,
                           input int unsigned choices[$]);
    /*verilator no_inline_task*/
    rows = {};
    for (int index = 0; index < count; index++) begin
      rows.push_back(random_row(index, null_percent, choices));
    end
  endtask

  task automatic send_job();
    /*verilator no_inline_task*/
    bit taken;
    job_valid <= 1'b1;
    do begin
      @(negedge clk);
      taken = job_ready;
      @(posedge clk);
    end while (!taken);
    job_valid <= 1'b0;
  endtask

  // Runs one job to its done and checks the code; a successful job's outputs
  // are compared with the model, and a failed one may have written nothing
  // when no_writes is set.
  task automatic run_job(input ccode_e expect_code, input bit no_writes,
                         input bit expect_corrected);
    /*verilator no_inline_task*/
    unit_done_t result;
    longint unsigned start_cycle;
    memory.delete();
    written.delete();
    lines_written = 0;
    commands_seen = 0;
    scatter_beats = 0;
    job = job_word();
    send_job();
    start_cycle = cycle;
    source_run  = 1'b1;
    fork
      row_source();
    join_none
    do @(negedge clk); while (!done_valid);
    result = done;
    @(posedge clk);
    source_run = 1'b0;
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (4) @(posedge clk);
    $display(
        "job: fan-out %0d, shift %0d, %0d rows, two keys %0d, nulls %0d: code %0h in %0d cycles",
        1 << fanout_log2, radix_shift, rows.size(), key1, nulls, result.code, cycle - start_cycle);
    if (result.code != 8'(expect_code)) begin
      fail($sformatf("done code %0h, expected %0h", result.code, expect_code));
    end
    if (result.flags[FLAG_CORRECTED] != expect_corrected) begin
      fail($sformatf(
           "CORRECTED flag %0d, expected %0d", result.flags[FLAG_CORRECTED], expect_corrected));
    end
    if (expect_code == CC_SUCCESS) begin
      if (result.rows_in != 64'(rows.size())) fail($sformatf("rows in %0d", result.rows_in));
      if (result.rows_out != 64'(rows.size())) fail($sformatf("rows out %0d", result.rows_out));
      check_outputs();
    end
    if (no_writes && (lines_written != 0)) begin
      fail($sformatf("failed job wrote %0d lines", lines_written));
    end
  endtask

  // The sequencer aborts the units after a failed job.
  task automatic abort_pulse();
    /*verilator no_inline_task*/
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  int unsigned none[$];

  task automatic test_basic(input int unsigned count);
    /*verilator no_inline_task*/
    setup_job(4, 0, 1'b0, 1'b0, 1'b0);
    make_rows(count, 0, none);
    setup_job(4, 0, 1'b0, 1'b0, 1'b0);
    run_job(CC_SUCCESS, 1'b0, 1'b0);
  endtask

  task automatic test_fanouts(input int unsigned count);
    /*verilator no_inline_task*/
    for (int fanout = 4; fanout <= 8; fanout++) begin
      bit two_keys;
      int unsigned shift;
      two_keys = $urandom_range(1);
      shift = $urandom_range(32 - fanout);
      fanout_log2 = fanout;
      radix_shift = shift;
      key1 = two_keys;
      make_rows(count, 0, none);
      setup_job(fanout, shift, two_keys, 1'b0, $urandom_range(1));
      run_job(CC_SUCCESS, 1'b0, 1'b0);
    end
  endtask

  task automatic test_shifts();
    /*verilator no_inline_task*/
    int unsigned shifts[4] = '{0, 7, 13, 27};
    foreach (shifts[index]) begin
      fanout_log2 = 5;
      radix_shift = shifts[index];
      make_rows(700, 0, none);
      setup_job(5, shifts[index], 1'b0, 1'b0, 1'b0);
      run_job(CC_SUCCESS, 1'b0, 1'b0);
    end
  endtask

  task automatic test_empty_partitions(input bit two_keys);
    /*verilator no_inline_task*/
    int unsigned used[$] = '{3, 17, 18, 40, 63};
    fanout_log2 = 6;
    radix_shift = 9;
    key1 = two_keys;
    make_rows(900, 0, used);
    setup_job(6, 9, two_keys, 1'b0, 1'b1);
    run_job(CC_SUCCESS, 1'b0, 1'b0);
  endtask

  task automatic test_one_partition(input bit two_keys, input bit with_nulls);
    /*verilator no_inline_task*/
    for (int fanout = 4; fanout <= 8; fanout += 4) begin
      int unsigned only[$];
      only = '{$urandom_range((1 << fanout) - 1)};
      fanout_log2 = fanout;
      radix_shift = 32 - fanout;
      key1 = two_keys;
      make_rows(1000 + $urandom_range(7), with_nulls ? 30 : 0, only);
      setup_job(fanout, 32 - fanout, two_keys, with_nulls, $urandom_range(1));
      run_job(CC_SUCCESS, 1'b0, 1'b0);
    end
  endtask

  task automatic test_nulls(input bit two_keys, input int unsigned count);
    /*verilator no_inline_task*/
    fanout_log2 = 7;
    radix_shift = 3;
    key1 = two_keys;
    make_rows(count, 25, none);
    setup_job(7, 3, two_keys, 1'b1, $urandom_range(1));
    run_job(CC_SUCCESS, 1'b0, 1'b0);
  endtask

  // Each output exactly at capacity passes, and one byte short fails with
  // OVERFLOW before anything is written.
  task automatic test_capacity();
    /*verilator no_inline_task*/
    for (int output_index = 0; output_index < 3; output_index++) begin
      for (int short_by = 0; short_by < 2; short_by++) begin
        fanout_log2 = 5;
        radix_shift = 1;
        key1 = output_index == 1;
        make_rows(333, 20, none);
        setup_job(5, 1, output_index == 1, 1'b1, 1'b1);
        case (output_index)
          0: cap0 -= 64'(short_by);
          1: cap1 -= 64'(short_by);
          default: cap2 -= 64'(short_by);
        endcase
        run_job(short_by ? CC_OVERFLOW : CC_SUCCESS, short_by != 0, 1'b0);
        if (short_by != 0) abort_pulse();
      end
    end
    // A short null array passes when the job writes none
    fanout_log2 = 4;
    radix_shift = 0;
    key1 = 1'b0;
    make_rows(100, 0, none);
    setup_job(4, 0, 1'b0, 1'b0, 1'b0);
    cap2 = 0;
    run_job(CC_SUCCESS, 1'b0, 1'b0);
  endtask

  task automatic test_zero_rows();
    /*verilator no_inline_task*/
    for (int fanout = 4; fanout <= 8; fanout += 4) begin
      rows = {};
      setup_job(fanout, 0, fanout == 8, 1'b1, 1'b0);
      run_job(CC_SUCCESS, 1'b0, 1'b0);
    end
  endtask

  task automatic test_poison();
    /*verilator no_inline_task*/
    for (int pass = 0; pass < 2; pass++) begin
      fanout_log2 = 5;
      radix_shift = 0;
      key1 = 1'b0;
      make_rows(600, 0, none);
      setup_job(5, 0, 1'b0, 1'b0, 1'b0);
      poison_pass = pass;
      poison_beat = $urandom_range(100, 20);
      run_job(CC_ECC_ERROR, pass == 0, 1'b0);
      poison_pass = -1;
      abort_pulse();
    end
    test_basic(400);
  endtask

  task automatic test_ecc(input bit double_bit);
    /*verilator no_inline_task*/
    fanout_log2 = 6;
    radix_shift = 2;
    key1 = 1'b0;
    make_rows(1500, 0, none);
    setup_job(6, 2, 1'b0, 1'b0, 1'b0);
    fork
      begin
        inject.single_bit <= !double_bit;
        inject.double_bit <= double_bit;
        do @(negedge clk); while (!inject_taken);
        @(posedge clk);
        inject <= '0;
      end
    join_none
    run_job(double_bit ? CC_ECC_ERROR : CC_SUCCESS, 1'b0, !double_bit);
    if (double_bit) begin
      if (ras_uncorrectable == 0) fail("no uncorrectable RAS event");
      abort_pulse();
    end else if (ras_correctable == 0) begin
      fail("no correctable RAS event");
    end
    test_basic(300);
  endtask

  // Abort in the middle of the scatter pass, then a clean job
  task automatic test_abort();
    /*verilator no_inline_task*/
    unit_done_t unused;
    fanout_log2 = 8;
    radix_shift = 4;
    key1 = 1'b1;
    make_rows(3000, 10, none);
    setup_job(8, 4, 1'b1, 1'b1, 1'b0);
    memory.delete();
    written.delete();
    lines_written = 0;
    commands_seen = 0;
    job = job_word();
    send_job();
    source_run = 1'b1;
    fork
      row_source();
    join_none
    do @(negedge clk); while ((lines_written < 200 + $urandom_range(100)) && !done_valid);
    @(posedge clk);
    if (done_valid) fail("job ended before the abort");
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    source_run = 1'b0;
    in_valid <= 1'b0;
    quiet = 1'b1;
    for (int wait_cycles = 0; wait_cycles < ABORT_IDLE_CYCLES; wait_cycles++) begin
      @(posedge clk);
    end
    if (!job_ready) fail("not ready for a job 16 cycles after the abort");
    repeat (50) @(posedge clk);
    quiet = 1'b0;
    test_basic(500);
    test_nulls(1'b1, 400);
  endtask

  // Abort once the unit has reached a given phase, check that it goes quiet
  // and idle, then run a clean job. Phases are the partitioner's states, and
  // OFFSET_PHASE stands for the first offset table line being handed over.
  localparam int OFFSET_PHASE = 16;

  function automatic bit phase_reached(input int phase);
    if (phase == OFFSET_PHASE) begin
      return line_valid && line_ready && (line.address >= out1) && (line.address < out1 + cap1);
    end
    return int'(u_dut.state_q) == phase;
  endfunction

  task automatic abort_in_phase(input int phase, input string name);
    /*verilator no_inline_task*/
    bit reached;
    fanout_log2 = 8;
    radix_shift = 2;
    key1 = $urandom_range(1);
    make_rows(1500 + $urandom_range(500), 10, none);
    setup_job(8, 2, key1, 1'b1, $urandom_range(1));
    memory.delete();
    written.delete();
    lines_written = 0;
    commands_seen = 0;
    job = job_word();
    send_job();
    source_run = 1'b1;
    fork
      row_source();
    join_none
    reached = 1'b0;
    while (!reached) begin
      @(negedge clk);
      if (done_valid) break;
      reached = phase_reached(phase);
    end
    if (!reached) begin
      fail($sformatf("job ended before the %s phase", name));
      @(posedge clk);
    end else begin
      // Raised at the falling edge, so the unit sees it in the phase just observed
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
    end
    source_run = 1'b0;
    in_valid <= 1'b0;
    quiet = 1'b1;
    repeat (ABORT_IDLE_CYCLES) @(posedge clk);
    if (!job_ready) fail($sformatf("not ready for a job 16 cycles after an abort in %s", name));
    if (int'(u_dut.state_q) != 0) fail($sformatf("not idle after an abort in %s", name));
    repeat (50) @(posedge clk);
    quiet = 1'b0;
    $display("abort in %s: unit idle again at cycle %0d", name, cycle);
  endtask

  task automatic test_abort_phases();
    /*verilator no_inline_task*/
    stall_percent = 40;
    abort_in_phase(1, "decoder command");
    abort_in_phase(2, "histogram pass");
    abort_in_phase(3, "histogram settle");
    abort_in_phase(4, "size check");
    abort_in_phase(5, "prefix sum");
    abort_in_phase(OFFSET_PHASE, "offset table");
    abort_in_phase(6, "scatter pass");
    abort_in_phase(7, "flush of open lines");
    abort_in_phase(8, "drain");
    stall_percent = 0;
    test_nulls(1'b1, 900);
    test_basic(500);
  endtask

  // A page error ends the side. The unit waits for the sequencer's abort and
  // reports nothing itself.
  task automatic test_input_error();
    /*verilator no_inline_task*/
    for (int pass = 0; pass < 2; pass++) begin
      fanout_log2 = 6;
      radix_shift = 5;
      key1 = 1'b0;
      make_rows(800, 0, none);
      setup_job(6, 5, 1'b0, 1'b0, 1'b0);
      memory.delete();
      written.delete();
      lines_written = 0;
      commands_seen = 0;
      error_pass = pass;
      error_beat = $urandom_range(150, 10);
      job = job_word();
      send_job();
      source_run = 1'b1;
      fork
        row_source();
      join_none
      for (int wait_cycles = 0; wait_cycles < 1500; wait_cycles++) begin
        @(negedge clk);
        if (done_valid) fail("done after a page error");
      end
      @(posedge clk);
      if (commands_seen != pass + 1) fail($sformatf("%0d decoder commands", commands_seen));
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      source_run = 1'b0;
      error_pass = -1;
      quiet = 1'b1;
      repeat (ABORT_IDLE_CYCLES) @(posedge clk);
      if (!job_ready) fail("not ready for a job 16 cycles after the abort");
      quiet = 1'b0;
    end
    test_basic(300);
  endtask

  task automatic test_rate(input int unsigned fanout, input int unsigned count,
                           input real min_rate);
    /*verilator no_inline_task*/
    real rate;
    bit  with_nulls;
    with_nulls = $test$plusargs("nulls");
    full_beats = 1'b1;
    stall_percent = 0;
    command_stall = 0;
    fanout_log2 = fanout;
    radix_shift = 0;
    key1 = 1'b0;
    make_rows(count, with_nulls ? 20 : 0, none);
    setup_job(fanout, 0, 1'b0, with_nulls, 1'b0);
    run_job(CC_SUCCESS, 1'b0, 1'b0);
    rate = real'(rows.size()) / real'(scatter_last_cycle - scatter_first_cycle + 1);
    $display("scatter rate at fan-out %0d: %0.3f records per cycle (%0d rows in %0d cycles)",
             1 << fanout, rate, rows.size(), scatter_last_cycle - scatter_first_cycle + 1);
    if (rate < min_rate) fail($sformatf("scatter rate %0.3f below %0.3f", rate, min_rate));
  endtask

  task automatic test_random(input int unsigned jobs);
    /*verilator no_inline_task*/
    for (int index = 0; index < jobs; index++) begin
      int unsigned fanout;
      int unsigned shift;
      bit two_keys;
      bit with_nulls;
      fanout = $urandom_range(8, 4);
      shift = $urandom_range(32 - fanout);
      two_keys = $urandom_range(1);
      with_nulls = $urandom_range(1);
      fanout_log2 = fanout;
      radix_shift = shift;
      key1 = two_keys;
      make_rows($urandom_range(1500), with_nulls ? 20 : 0, none);
      setup_job(fanout, shift, two_keys, with_nulls, $urandom_range(1));
      run_job(CC_SUCCESS, 1'b0, 1'b0);
    end
  endtask

  // ==========================================================================
  // PARITY OF THE NULL STAGING AND THE OUTPUT REGISTERS
  // ==========================================================================
  // The value forced here is released at once, so it stays in the flops only
  // until the design writes them again, like a flipped bit.
  logic [PARTITION_COUNT-1:0][7:0][1:0] staging_flip;
  rh_partition_pkg::part_line_t line_flip;

  // Every byte that a failed job wrote holds what the model gives for it
  task automatic check_written_bytes();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    logic [7:0] offsets[$];
    logic [7:0] null_bytes[$];
    int unsigned bad = 0;
    expected_outputs(data, offsets, null_bytes);
    foreach (memory[address]) begin
      logic [7:0] want;
      bit known;
      known = 1'b0;
      if ((address >= out0) && (address < out0 + 64'(data.size()))) begin
        want  = data[address-out0];
        known = 1'b1;
      end else if ((address >= out1) && (address < out1 + 64'(offsets.size()))) begin
        want  = offsets[address-out1];
        known = 1'b1;
      end else if (nulls && (address >= out2) && (address < out2 + 64'(null_bytes.size()))) begin
        want  = null_bytes[address-out2];
        known = 1'b1;
      end
      if (!known || (memory[address] !== want)) begin
        if (bad++ < 5) fail($sformatf("failed job wrote %h at %h", memory[address], address));
      end
    end
  endtask

  task automatic expect_parity_event(input int unsigned fifo);
    /*verilator no_inline_task*/
    if (ras_parity == 0) begin
      fail("no parity RAS event");
    end else begin
      if (ras_parity_memory != MEM_FIFO) fail($sformatf("parity event MEMORY %0d", ras_parity_memory));
      if (ras_parity_address != 24'(fifo)) begin
        fail($sformatf("parity event FIFO %0d, expected %0d", ras_parity_address, fifo));
      end
    end
  endtask

  // Flips the null flag of the last row placed in an open word of the pass
  task automatic flip_staging();
    /*verilator no_inline_task*/
    bit done_flip = 1'b0;
    while (!done_flip) begin
      @(negedge clk);
      if ((u_dut.state_q == 4'd6) && (scatter_beats > 40)) begin
        for (int part = 0; part < (1 << fanout_log2); part++) begin
          int unsigned position;
          position = int'(u_dut.u_nulls.position_q[part]) % 8;
          if (!done_flip && (position != 0)) begin
            staging_flip = u_dut.u_nulls.staging_q;
            staging_flip[part][position-1][0] = ~staging_flip[part][position-1][0];
            force u_dut.u_nulls.staging_q = staging_flip;
            release u_dut.u_nulls.staging_q;
            if (u_dut.u_nulls.staging_q !== staging_flip) fail("staging flip did not land");
            $display("flipped the null staging of partition %0d, byte %0d", part, position - 1);
            done_flip = 1'b1;
          end
        end
      end
    end
  endtask

  // Flips bit 0 of the first written byte of the line held in the output
  // register while the write engine stalls, or in the skid register
  task automatic flip_output(input bit skid);
    /*verilator no_inline_task*/
    bit done_flip = 1'b0;
    while (!done_flip) begin
      @(negedge clk);
      if ((u_dut.state_q == 4'd6) && (scatter_beats > 40)) begin
        if (skid ? u_dut.u_output.skid_valid_q :
                   (u_dut.u_output.out_valid_q && !line_ready)) begin
          line_flip = skid ? u_dut.u_output.skid_line_q : u_dut.u_output.out_line_q;
          for (int lane = 0; lane < 64; lane++) begin
            if (!done_flip && line_flip.strobe[lane]) begin
              line_flip.data[lane*8] = ~line_flip.data[lane*8];
              done_flip = 1'b1;
            end
          end
          if (skid) begin
            force u_dut.u_output.skid_line_q = line_flip;
            release u_dut.u_output.skid_line_q;
            if (u_dut.u_output.skid_line_q !== line_flip) fail("skid flip did not land");
          end else begin
            force u_dut.u_output.out_line_q = line_flip;
            release u_dut.u_output.out_line_q;
            if (u_dut.u_output.out_line_q !== line_flip) fail("output flip did not land");
          end
          $display("flipped the %s line of %h", skid ? "skid" : "output",
                   {line_flip.line, 6'd0});
        end
      end
    end
  endtask

  // One flip in the middle of a PARTITION with nulls: the job fails with
  // ECC_ERROR, the log names the FIFO, no damaged byte is written, and the
  // next job is right.
  task automatic test_parity(input int unsigned place);
    /*verilator no_inline_task*/
    if (place != 0) stall_percent = 50;
    fanout_log2 = 4;
    radix_shift = 0;
    key1 = 1'b1;
    make_rows(1500, 30, none);
    setup_job(4, 0, 1'b1, 1'b1, 1'b0);
    ras_parity = 0;
    fork
      begin
        if (place == 0) flip_staging();
        else flip_output(place == 2);
      end
    join_none
    run_job(CC_ECC_ERROR, 1'b0, 1'b0);
    expect_parity_event((place == 0) ? 7 : 8);
    check_written_bytes();
    abort_pulse();
    stall_percent = 0;
    test_nulls(1'b1, 800);
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    string test;
    int unsigned seed;
    real min_rate;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("command_stall=%d", command_stall));
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 3.5;
    reset_dut();
    case (test)
      "basic": test_basic(600);
      "fanouts": test_fanouts(1500);
      "shifts": test_shifts();
      "empty_partitions": begin
        test_empty_partitions(1'b0);
        test_empty_partitions(1'b1);
      end
      "one_partition": begin
        test_one_partition(1'b0, 1'b0);
        test_one_partition(1'b1, 1'b1);
      end
      "nulls": begin
        test_nulls(1'b0, 1200);
        test_nulls(1'b1, 1200);
      end
      "capacity": test_capacity();
      "zero_rows": test_zero_rows();
      "poison": test_poison();
      "ecc_single": test_ecc(1'b0);
      "ecc_double": test_ecc(1'b1);
      "abort": test_abort();
      "abort_phases": test_abort_phases();
      "input_error": test_input_error();
      "rate_16": test_rate(4, 32768, min_rate);
      "rate_256": test_rate(8, 65536, min_rate);
      "random": test_random(12);
      "parity_staging": test_parity(0);
      "parity_output": test_parity(1);
      "parity_skid": test_parity(2);
      default: fail($sformatf("unknown test %s", test));
    endcase
    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule

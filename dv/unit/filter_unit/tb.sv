// Unit testbench of the filter unit against a model of FILTER written from the job's rules.
module tb;

  import rh_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam logic [63:0] OUTPUT0_BASE = 64'h0000_1000_0000;
  localparam logic [63:0] OUTPUT1_BASE = 64'h0000_2000_0000;
  localparam logic [63:0] OUTPUT2_BASE = 64'h0000_3000_0000;
  localparam logic [63:0] COLUMN_BASE = 64'h0000_4000_0000;
  localparam logic [63:0] ROWID_BASE = 64'h0000_0000_0300_0000;

  typedef struct {
    logic [63:0] key0;
    logic [63:0] key1;
    logic [63:0] filter;
    logic [63:0] rowid;
    bit          null0;
    bit          null1;
    bit          null_filter;
  } row_s;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic                                 job_valid = 1'b0;
  logic                                 job_ready;
  unit_job_t                            job = '0;
  logic                                 abort = 1'b0;
  logic                                 done_valid;
  unit_done_t                           done;
  logic                                 cmd_valid;
  logic                                 cmd_ready = 1'b0;
  dec_cmd_t                             cmd;
  logic                                 row_valid = 1'b0;
  logic                                 row_ready;
  row_beat_t                            row_beat = '0;
  logic      [NUM_WR_STREAMS-1:0]       open_valid;
  logic      [NUM_WR_STREAMS-1:0]       open_ready = '0;
  wr_open_t  [NUM_WR_STREAMS-1:0]       open_request;
  logic      [NUM_WR_STREAMS-1:0]       bytes_valid;
  logic      [NUM_WR_STREAMS-1:0]       bytes_ready = '0;
  wr_bytes_t [NUM_WR_STREAMS-1:0]       bytes_beat;
  logic                                 line_valid;
  logic                                 line_ready = 1'b0;
  wr_line_t                             line;
  ras_event_t [NUM_FILTER_FIFOS-1:0]    ras_event;

  always #1 clk = ~clk;

  rh_filter_unit u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_filter_job_valid (job_valid),
      .filter_seq_job_ready (job_ready),
      .seq_filter_job       (job),
      .seq_filter_abort     (abort),
      .filter_seq_done_valid(done_valid),
      .filter_seq_done      (done),
      .filter_dec_cmd_valid (cmd_valid),
      .dec_filter_cmd_ready (cmd_ready),
      .filter_dec_cmd       (cmd),
      .dec_filter_done_valid(1'b0),
      .dec_filter_done      ('0),
      .row_filter_valid     (row_valid),
      .filter_row_ready     (row_ready),
      .row_filter_beat      (row_beat),
      .filter_wr_open_valid (open_valid),
      .wr_filter_open_ready (open_ready),
      .filter_wr_open       (open_request),
      .filter_wr_valid      (bytes_valid),
      .wr_filter_ready      (bytes_ready),
      .filter_wr_bytes      (bytes_beat),
      .filter_wr_line_valid (line_valid),
      .wr_filter_line_ready (line_ready),
      .filter_wr_line       (line),
      .wr_filter_job_busy   ('0),
      .filter_ras_event     (ras_event)
  );

  // ==========================================================================
  // TEST STATE
  // ==========================================================================
  int unsigned     errors = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = WATCHDOG_CYCLES;

  // Job under test
  bit              two_keys;
  bit              nulls;
  bit              bitmap;
  bit              filter_column;
  job_tag_t        tag;
  row_s            rows[$];

  // Stimulus knobs
  int unsigned     stall_percent = 0;  // a write sink refuses a beat or line
  int unsigned     gap_percent = 0;  // the row source holds a beat back
  int unsigned     partial_percent = 10;  // a beat carries fewer than eight rows
  int unsigned     null_percent = 10;
  int unsigned     enable_percent = 67;  // a predicate is enabled
  bit              allow_empty_last = 1'b1;  // the last beat may carry no rows
  int              poison_beat = -1;
  int              error_beat = -1;
  bit              source_run = 1'b0;

  // Observations
  logic      [7:0] records_seen[$];
  logic      [7:0] nulls_seen[$];
  logic      [7:0] bitmap_seen[longint unsigned];
  int unsigned     bitmap_writes[longint unsigned];
  int unsigned     record_lasts = 0;
  int unsigned     null_lasts = 0;
  int unsigned     opens_seen[NUM_WR_STREAMS];
  int unsigned     commands_seen = 0;
  int unsigned     dones_seen = 0;
  unit_done_t      done_seen;
  longint unsigned first_take_cycle = 0;
  longint unsigned last_take_cycle = 0;
  longint unsigned beats_taken = 0;
  longint unsigned rows_taken = 0;
  longint unsigned held_cycles = 0;  // a beat offered and not taken
  int unsigned     jobs_checked = 0;
  int unsigned     parity_events[NUM_FILTER_FIFOS];
  longint unsigned rows_checked = 0;
  longint unsigned rows_selected = 0;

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
  // MONITORS
  // ==========================================================================
  // Every monitor samples at the falling edge, where the DUT's outputs and the
  // bench's drives of the last rising edge have settled.
  always @(posedge clk) begin
    cmd_ready   <= ($urandom_range(99) >= stall_percent);
    open_ready  <= {($urandom_range(99) >= stall_percent), ($urandom_range(99) >= stall_percent)};
    bytes_ready <= {($urandom_range(99) >= stall_percent), ($urandom_range(99) >= stall_percent)};
    line_ready  <= ($urandom_range(99) >= stall_percent);
  end

  always @(negedge clk) begin
    if (cmd_valid && cmd_ready) begin
      commands_seen++;
      if (cmd.side != 1'b0) fail("decoder command for side B");
      if (cmd.job != tag) fail("decoder command with the wrong job tag");
      if (cmd.opcode != OP_FILTER) fail("decoder command with the wrong opcode");
      if (cmd.config_word != job.params.config_word) fail("decoder command configuration");
      if (cmd.columns != job.params.side_a_columns) fail("decoder command columns");
      if (cmd.rowid_base != job.params.side_a_rowid_base) fail("decoder command row base");
    end

    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      if (open_valid[stream] && open_ready[stream]) begin
        logic [63:0] address;
        logic [63:0] capacity;
        opens_seen[stream]++;
        address  = (stream == 0) ? OUTPUT0_BASE : OUTPUT2_BASE;
        capacity = (stream == 0) ? job.output0.capacity : job.params.output2.capacity;
        if (open_request[stream].job != tag) fail($sformatf("stream %0d opened for another job",
                                                            stream));
        if (64'(open_request[stream].address) != address) begin
          fail($sformatf("stream %0d opened at %h", stream, open_request[stream].address));
        end
        if (open_request[stream].capacity != capacity) begin
          fail($sformatf("stream %0d opened with capacity %0d", stream,
                         open_request[stream].capacity));
        end
        if ((stream == 1) && !nulls) fail("null stream opened without OUTPUT_NULLS");
      end
    end

    if (bytes_valid[0] && bytes_ready[0]) begin
      if (record_lasts != 0) fail("record bytes after the last beat");
      if (64'(bytes_beat[0].count) > 64) fail("record beat of more than 64 bytes");
      for (int index = 0; index < int'(bytes_beat[0].count) && index < 64; index++) begin
        records_seen.push_back(bytes_beat[0].data[index*8+:8]);
      end
      if (bytes_beat[0].last) record_lasts++;
    end

    if (bytes_valid[1] && bytes_ready[1]) begin
      if (!nulls) fail("null bytes without OUTPUT_NULLS");
      if (null_lasts != 0) fail("null bytes after the last beat");
      if (64'(bytes_beat[1].count) > 64) fail("null beat of more than 64 bytes");
      for (int index = 0; index < int'(bytes_beat[1].count) && index < 64; index++) begin
        nulls_seen.push_back(bytes_beat[1].data[index*8+:8]);
      end
      if (bytes_beat[1].last) null_lasts++;
    end

    if (line_valid && line_ready) begin
      if (!bitmap) fail("bitmap line with output 1 empty");
      if (line.kind != WR_KIND_DATA) fail("bitmap line of a kind other than data");
      if (line.job != tag) fail("bitmap line with the wrong job tag");
      if (line.address[5:0] != '0) fail("bitmap line address not aligned");
      for (int lane = 0; lane < 64; lane++) begin
        if (line.strobe[lane]) begin
          longint unsigned address;
          address = 64'(line.address) + 64'(lane);
          bitmap_seen[address] = line.data[lane*8+:8];
          bitmap_writes[address] = bitmap_writes.exists(address) ? bitmap_writes[address] + 1 : 1;
        end
      end
    end

    if (done_valid) begin
      dones_seen++;
      done_seen = done;
    end

    if (row_valid && !row_ready && source_run) held_cycles++;
    for (int fifo = 0; fifo < NUM_FILTER_FIFOS; fifo++) begin
      if (rst_n && ras_event[fifo].valid) begin
        parity_events[fifo]++;
        if (ras_event[fifo].kind != RAS_PARITY || ras_event[fifo].unit != UNIT_FILTER ||
            ras_event[fifo].memory != MEM_FIFO || ras_event[fifo].address != 24'(fifo)) begin
          fail($sformatf("RAS event of FIFO %0d: kind %0d unit %0d memory %0d address %0d", fifo,
                         ras_event[fifo].kind, ras_event[fifo].unit, ras_event[fifo].memory,
                         ras_event[fifo].address));
        end
      end
    end
  end

  // ==========================================================================
  // ROW SOURCE
  // ==========================================================================
  function automatic row_t to_lane(input row_s row);
    row_t lane;
    lane.key0 = row.key0;
    lane.key1 = two_keys ? row.key1 : '0;
    lane.filter_value = row.filter;
    lane.rowid = row.rowid;
    lane.key0_null = row.null0;
    lane.key1_null = two_keys && row.null1;
    lane.filter_null = row.null_filter;
    return lane;
  endfunction

  // The beat presented at the last rising edge is taken at the next rising
  // edge whose falling edge before it saw ready.
  task automatic wait_handshake();
    /*verilator no_inline_task*/
    bit taken;
    do begin
      @(negedge clk);
      taken = row_ready;
      @(posedge clk);
    end while (!taken);
  endtask

  // The rows in beats of up to eight lanes packed from lane 0, the last beat
  // sometimes carrying no rows, as the decoder sends them.
  task automatic play_rows();
    /*verilator no_inline_task*/
    int unsigned next = 0;
    int unsigned beat_index = 0;
    bit          empty_last;
    empty_last = (rows.size() == 0) || (allow_empty_last && ($urandom_range(3) == 0));
    while (source_run && (commands_seen == 0)) @(posedge clk);
    while (source_run) begin
      row_beat_t   beat;
      int unsigned count;
      count = ($urandom_range(99) < partial_percent) ? $urandom_range(ROW_LANES - 1, 0) : ROW_LANES;
      if (count > rows.size() - next) count = rows.size() - next;
      beat = '0;
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        beat.rows[lane] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                           $urandom, 3'($urandom)};
      end
      for (int lane = 0; lane < count; lane++) begin
        beat.lane_valid[lane] = 1'b1;
        beat.rows[lane] = to_lane(rows[next+lane]);
      end
      next += count;
      beat.last   = (next == rows.size()) && (!empty_last || (count == 0));
      beat.poison = (int'(beat_index) == poison_beat);
      beat.error  = (int'(beat_index) == error_beat);
      if (beat.error) beat.last = 1'b1;
      if ($urandom_range(99) < gap_percent) begin
        row_valid <= 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
      end
      row_valid <= 1'b1;
      row_beat  <= beat;
      wait_handshake();
      if (beats_taken == 0) first_take_cycle = cycle;
      last_take_cycle = cycle;
      beats_taken++;
      rows_taken += count;
      beat_index++;
      if (beat.last) break;
    end
    row_valid <= 1'b0;
  endtask

  // ==========================================================================
  // MODEL
  // ==========================================================================
  function automatic logic [63:0] column_of(input row_s row, input logic [1:0] column);
    case (column)
      2'd0:    return row.key0;
      2'd1:    return row.key1;
      default: return row.filter;
    endcase
  endfunction

  function automatic bit null_of(input row_s row, input logic [1:0] column);
    case (column)
      2'd0:    return row.null0;
      2'd1:    return row.null1;
      default: return row.null_filter;
    endcase
  endfunction

  // A row is selected when every enabled predicate holds, and a predicate on
  // a null value never holds.
  function automatic bit selected(input row_s row);
    for (int index = 0; index < NUM_PREDICATES; index++) begin
      predicate_t  predicate;
      logic [63:0] value;
      bit          holds;
      predicate = job.params.predicates[index];
      if (!predicate.enable) continue;
      if (null_of(row, predicate.column)) return 1'b0;
      value = column_of(row, predicate.column);
      case (predicate.op)
        PRED_RANGE:   holds = (value >= predicate.lo) && (value <= predicate.hi);
        PRED_EQUAL:   holds = (value == predicate.lo);
        PRED_UNEQUAL: holds = (value != predicate.lo);
        default: begin
          holds = 1'b0;
          for (int set = 0; set < int'(predicate.hi[4:0]); set++) begin
            if (job.params.set_values[set] == value) holds = 1'b1;
          end
        end
      endcase
      if (!holds) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void push_word(ref logic [7:0] bytes[$], input logic [63:0] word);
    for (int index = 0; index < 8; index++) bytes.push_back(word[index*8+:8]);
  endfunction

  task automatic check_outputs(input bit expect_poison);
    /*verilator no_inline_task*/
    logic [7:0]  records_expected[$];
    logic [7:0]  nulls_expected[$];
    logic [7:0]  bitmap_expected[$];
    int unsigned chosen = 0;

    for (int index = 0; index < rows.size(); index++) begin
      if (index % 8 == 0) bitmap_expected.push_back(8'h00);
      if (selected(rows[index])) begin
        chosen++;
        bitmap_expected[index/8][index%8] = 1'b1;
        push_word(records_expected, rows[index].key0);
        if (two_keys) push_word(records_expected, rows[index].key1);
        push_word(records_expected, rows[index].rowid);
        nulls_expected.push_back({6'd0, two_keys && rows[index].null1, rows[index].null0});
      end
    end

    jobs_checked++;
    rows_checked += rows.size();
    rows_selected += chosen;
    if (dones_seen != 1) fail($sformatf("%0d completions for one job", dones_seen));
    if (expect_poison) begin
      if (done_seen.code != CC_ECC_ERROR) begin
        fail($sformatf("poisoned job ended with code %h, not ECC_ERROR", done_seen.code));
      end
      return;
    end
    if (done_seen.code != CC_SUCCESS) fail($sformatf("job ended with code %h", done_seen.code));
    if (done_seen.rows_in != 64'(rows.size())) begin
      fail($sformatf("ROWS_IN %0d, expected %0d", done_seen.rows_in, rows.size()));
    end
    if (done_seen.rows_out != 64'(chosen)) begin
      fail($sformatf("ROWS_OUT %0d, expected %0d", done_seen.rows_out, chosen));
    end

    // Output 0 in input order
    if (opens_seen[0] != 1) fail($sformatf("record stream opened %0d times", opens_seen[0]));
    if (record_lasts != 1) fail($sformatf("record stream closed %0d times", record_lasts));
    if (records_seen.size() != records_expected.size()) begin
      fail($sformatf("%0d record bytes, expected %0d", records_seen.size(),
                     records_expected.size()));
    end
    for (int index = 0; index < records_seen.size() && index < records_expected.size(); index++) begin
      if (records_seen[index] !== records_expected[index]) begin
        fail($sformatf("record byte %0d (record %0d) is %h, expected %h", index,
                       index / (two_keys ? 24 : 16), records_seen[index],
                       records_expected[index]));
        break;
      end
    end

    // Output 2
    if (nulls) begin
      if (opens_seen[1] != 1) fail($sformatf("null stream opened %0d times", opens_seen[1]));
      if (null_lasts != 1) fail($sformatf("null stream closed %0d times", null_lasts));
      if (nulls_seen.size() != nulls_expected.size()) begin
        fail($sformatf("%0d null bytes, expected %0d", nulls_seen.size(), nulls_expected.size()));
      end
      for (int index = 0; index < nulls_seen.size() && index < nulls_expected.size(); index++) begin
        if (nulls_seen[index] !== nulls_expected[index]) begin
          fail($sformatf("null byte %0d is %h, expected %h", index, nulls_seen[index],
                         nulls_expected[index]));
          break;
        end
      end
    end else if (opens_seen[1] != 0 || nulls_seen.size() != 0) begin
      fail("null stream used without OUTPUT_NULLS");
    end

    // Output 1, exactly ceil(rows / 8) bytes, each written once
    if (bitmap) begin
      if (bitmap_seen.size() != bitmap_expected.size()) begin
        fail($sformatf("%0d bitmap bytes written, expected %0d", bitmap_seen.size(),
                       bitmap_expected.size()));
      end
      for (int index = 0; index < bitmap_expected.size(); index++) begin
        longint unsigned address = OUTPUT1_BASE + 64'(index);
        if (!bitmap_seen.exists(address)) begin
          fail($sformatf("bitmap byte %0d not written", index));
          break;
        end else if (bitmap_seen[address] !== bitmap_expected[index]) begin
          fail($sformatf("bitmap byte %0d is %h, expected %h", index, bitmap_seen[address],
                         bitmap_expected[index]));
          break;
        end else if (bitmap_writes[address] != 1) begin
          fail($sformatf("bitmap byte %0d written %0d times", index, bitmap_writes[address]));
          break;
        end
      end
    end
  endtask

  // ==========================================================================
  // JOBS
  // ==========================================================================
  function automatic logic [63:0] small_value();
    return 64'($urandom_range(15)) | ($urandom_range(3) == 0 ? 64'hFFFF_FFFF_FFFF_FFF0 : 64'd0);
  endfunction

  // Values from a small domain near 0 and near all ones, so that every kind
  // of predicate both holds and fails often.
  task automatic make_rows(input int unsigned count, input bit wide_keys);
    /*verilator no_inline_task*/
    rows.delete();
    for (int index = 0; index < int'(count); index++) begin
      row_s row;
      row.key0 = wide_keys ? {$urandom, $urandom} : small_value();
      row.key1 = small_value();
      row.filter = small_value();
      row.rowid = ROWID_BASE + 64'(index);
      row.null0 = ($urandom_range(99) < null_percent);
      row.null1 = two_keys && ($urandom_range(99) < null_percent);
      row.null_filter = filter_column && ($urandom_range(99) < null_percent);
      if (row.null0) row.key0 = '0;
      if (row.null1 || !two_keys) row.key1 = '0;
      if (row.null_filter || !filter_column) row.filter = '0;
      rows.push_back(row);
    end
  endtask

  function automatic predicate_t random_predicate();
    predicate_t  predicate;
    logic [63:0] a;
    logic [63:0] b;
    predicate = '0;
    predicate.enable = ($urandom_range(99) < enable_percent);
    predicate.op = pred_op_e'($urandom_range(3));
    predicate.column = 2'($urandom_range(2));
    if ((predicate.column == 2'd1) && !two_keys) predicate.column = 2'd0;
    if ((predicate.column == 2'd2) && !filter_column) predicate.column = 2'd0;
    a = small_value();
    b = small_value();
    predicate.lo = (a < b) ? a : b;
    predicate.hi = (a < b) ? b : a;
    if (predicate.op == PRED_SET) predicate.hi = 64'($urandom_range(NUM_SET_VALUES));
    predicate.reserved_word = {$urandom, $urandom};
    return predicate;
  endfunction

  function automatic void make_job(input bit with_two_keys, input bit with_nulls,
                                   input bit with_bitmap);
    two_keys = with_two_keys;
    nulls = with_nulls;
    bitmap = with_bitmap;
    filter_column = $urandom_range(1);
    tag = job_tag_t'($urandom_range(NUM_JOB_TAGS - 1));
    job = '0;
    job.job = tag;
    job.opcode = OP_FILTER;
    job.output0.address = OUTPUT0_BASE;
    job.output0.capacity = 64'h100_0000;
    job.params.config_word.key1_enable = two_keys;
    job.params.config_word.output_nulls = nulls;
    job.params.side_a_rowid_base = ROWID_BASE;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      job.params.side_a_columns[column].address = COLUMN_BASE + 64'(column) * 64'h100_0000;
      job.params.side_a_columns[column].length = 64'h4_0000;
    end
    if (!filter_column) job.params.side_a_columns[COL_FILTER].length = '0;
    job.params.output1.address = OUTPUT1_BASE;
    job.params.output1.capacity = bitmap ? 64'h10_0000 : 64'd0;
    job.params.output2.address = OUTPUT2_BASE;
    job.params.output2.capacity = 64'h10_0000;
    for (int index = 0; index < NUM_PREDICATES; index++) begin
      job.params.predicates[index] = random_predicate();
    end
    for (int index = 0; index < NUM_SET_VALUES; index++) begin
      job.params.set_values[index] = small_value();
    end
  endfunction

  // The selection of every row is decided by one range predicate on key 0
  // drawn uniformly from 64 bits, so it is selected with the given percent.
  function automatic void make_rate_job(input bit with_two_keys, input int unsigned percent);
    make_job(with_two_keys, 1'b0, 1'b1);
    for (int index = 0; index < NUM_PREDICATES; index++) job.params.predicates[index] = '0;
    job.params.predicates[0].enable = 1'b1;
    job.params.predicates[0].op = PRED_RANGE;
    job.params.predicates[0].column = 2'd0;
    job.params.predicates[0].lo = '0;
    job.params.predicates[0].hi = (64'hFFFF_FFFF_FFFF_FFFF / 100) * 64'(percent);
  endfunction

  task automatic clear_observations();
    /*verilator no_inline_task*/
    records_seen.delete();
    nulls_seen.delete();
    bitmap_seen.delete();
    bitmap_writes.delete();
    record_lasts = 0;
    null_lasts = 0;
    opens_seen = '{0, 0};
    commands_seen = 0;
    dones_seen = 0;
    done_seen = '0;
    beats_taken = 0;
    rows_taken = 0;
    held_cycles = 0;
  endtask

  task automatic hand_over_job();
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

  task automatic wait_done(input longint unsigned limit);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while ((dones_seen == 0) && (cycle - start < limit)) @(posedge clk);
    if (dones_seen == 0) fail("the job did not complete");
    repeat (4) @(posedge clk);
  endtask

  task automatic run_job(input bit expect_poison = 1'b0);
    /*verilator no_inline_task*/
    clear_observations();
    hand_over_job();
    source_run = 1'b1;
    play_rows();
    wait_done(200_000);
    source_run = 1'b0;
    check_outputs(expect_poison);
  endtask

  task automatic test_random(input int unsigned jobs, input int unsigned max_rows);
    /*verilator no_inline_task*/
    for (int index = 0; index < int'(jobs); index++) begin
      make_job($urandom_range(1), $urandom_range(1), $urandom_range(3) != 0);
      make_rows($urandom_range(max_rows), 1'b0);
      run_job();
    end
  endtask

  // Rows in per cycle from the first beat taken to the last, with the write
  // sinks always ready.
  task automatic test_rate(input bit with_two_keys, input int unsigned percent,
                           input real min_rate);
    /*verilator no_inline_task*/
    real rate;
    make_rate_job(with_two_keys, percent);
    null_percent = 0;
    partial_percent = 0;
    allow_empty_last = 1'b0;
    make_rows(65_536, 1'b1);
    run_job();
    rate = real'(rows_taken) / real'(last_take_cycle - first_take_cycle + 1);
    $display("MEASURE filter_unit_rows_per_cycle %0.3f (%0d of %0d selected, %s, %0d cycles held)",
             rate, done_seen.rows_out, rows.size(), with_two_keys ? "two keys" : "one key",
             held_cycles);
    if (rate < min_rate) fail($sformatf("rate %0.3f rows per cycle, %0.3f required", rate,
                                        min_rate));
  endtask

  task automatic test_poison();
    /*verilator no_inline_task*/
    make_job(1'b0, 1'b1, 1'b1);
    make_rows(400, 1'b0);
    poison_beat = $urandom_range(30, 5);
    run_job(1'b1);
    poison_beat = -1;
  endtask

  // ==========================================================================
  // BUFFER PARITY
  // ==========================================================================
  // One bit of an item in the head row of the record buffer (FIFO 0) or the
  // null buffer (FIFO 1) is flipped while the row waits for its stream, a data
  // bit or the item's stored parity bit. The job must fail with ECC_ERROR and
  // one parity event of that FIFO, and the next job must run cleanly.
  localparam int unsigned RECORD_DEPTH = 64;
  localparam int unsigned NULL_DEPTH = 128;

  int   flip_fifo;
  int   flip_slot;
  int   flip_position;  // bit of the item, its parity bit on top
  event flip_now;

  // Each stored item is a flop of its own, reached by a constant index
  for (genvar slot = 0; slot < RECORD_DEPTH; slot++) begin : g_record_flip
    logic [64:0] value;
    always @(flip_now) begin
      if (flip_fifo == 0 && flip_slot == slot) begin
        value = u_dut.u_compact.u_record_gather.g_slot[slot].item_q;
        value[flip_position] = !value[flip_position];
        force u_dut.u_compact.u_record_gather.g_slot[slot].item_q = value;
        release u_dut.u_compact.u_record_gather.g_slot[slot].item_q;
      end
    end
  end

  for (genvar slot = 0; slot < NULL_DEPTH; slot++) begin : g_null_flip
    logic [8:0] value;
    always @(flip_now) begin
      if (flip_fifo == 1 && flip_slot == slot) begin
        value = u_dut.u_compact.u_null_gather.g_slot[slot].item_q;
        value[flip_position] = !value[flip_position];
        force u_dut.u_compact.u_null_gather.g_slot[slot].item_q = value;
        release u_dut.u_compact.u_null_gather.g_slot[slot].item_q;
      end
    end
  end

  task automatic flip_buffer(input int fifo, input bit parity_bit);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    repeat ($urandom_range(40, 10)) @(posedge clk);
    // A full head row that its stream does not take at the next edge
    do begin
      @(negedge clk);
      if (cycle - start > 50_000) begin
        fail("the buffer never held a full row");
        return;
      end
    end while (!((fifo == 0) ?
        (u_dut.u_compact.u_record_gather.fill_q >= 8 && !bytes_ready[0]) :
        (u_dut.u_compact.u_null_gather.fill_q >= 64 && !bytes_ready[1])));
    flip_fifo = fifo;
    if (fifo == 0) begin
      flip_slot = int'(u_dut.u_compact.u_record_gather.head_row_q) * 8 + $urandom_range(7);
      flip_position = parity_bit ? 64 : $urandom_range(63);
    end else begin
      flip_slot = int'(u_dut.u_compact.u_null_gather.head_row_q) * 64 + $urandom_range(63);
      flip_position = parity_bit ? 8 : $urandom_range(7);
    end
    ->flip_now;
  endtask

  task automatic test_buffer_parity(input int fifo);
    /*verilator no_inline_task*/
    bit parity_bit = $test$plusargs("parity_bit");
    stall_percent = 40;
    enable_percent = 0;  // every row selected, so both buffers fill
    make_job($urandom_range(1), 1'b1, 1'b1);
    make_rows(2000, 1'b0);
    clear_observations();
    parity_events = '{0, 0};
    hand_over_job();
    source_run = 1'b1;
    fork
      play_rows();
      flip_buffer(fifo, parity_bit);
    join
    wait_done(200_000);
    source_run = 1'b0;
    check_outputs(1'b1);
    if (parity_events[fifo] != 1 || parity_events[1-fifo] != 0) begin
      fail($sformatf("parity events %0d and %0d for one flip in FIFO %0d", parity_events[0],
                     parity_events[1], fifo));
    end
    // The next jobs are clean
    stall_percent  = 20;
    enable_percent = 67;
    for (int index = 0; index < 3; index++) begin
      make_job($urandom_range(1), 1'b1, 1'b1);
      make_rows($urandom_range(800, 100), 1'b0);
      run_job();
    end
    if (parity_events[0] + parity_events[1] != 1) fail("parity events in the clean jobs");
  endtask

  // A page error ends the side, and the unit must wait for the sequencer's
  // abort without completing. The next job must run cleanly.
  task automatic abort_job(input bit page_error);
    /*verilator no_inline_task*/
    make_job(1'b1, 1'b1, 1'b1);
    make_rows(2000, 1'b0);
    clear_observations();
    hand_over_job();
    source_run = 1'b1;
    if (page_error) begin
      error_beat = $urandom_range(40, 2);
      play_rows();
      repeat (200) @(posedge clk);
      if (dones_seen != 0) fail("the job completed after a page error");
    end else begin
      fork
        play_rows();
        repeat ($urandom_range(120, 20)) @(posedge clk);
      join_any
      disable fork;
    end
    source_run = 1'b0;
    row_valid <= 1'b0;
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    error_beat = -1;
    repeat (20) @(posedge clk);
    if (!job_ready) fail("the unit is not idle after the abort");
    if (dones_seen != 0) fail("the aborted job completed");
    if (open_valid != '0 || bytes_valid != '0 || line_valid || cmd_valid) begin
      fail("the unit is still writing after the abort");
    end
  endtask

  task automatic test_abort();
    /*verilator no_inline_task*/
    for (int index = 0; index < 6; index++) begin
      abort_job(index % 2 == 1);
      make_job($urandom_range(1), 1'b1, 1'b1);
      make_rows($urandom_range(600), 1'b0);
      run_job();
    end
  endtask

  initial begin
    string       test;
    int unsigned seed;
    real         min_rate;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("enable=%d", enable_percent));
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 8.0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (test)
      "basic": begin
        make_job(1'b0, 1'b0, 1'b1);
        make_rows(100, 1'b0);
        run_job();
      end
      "random": test_random(40, 700);
      "empty": test_random(6, 0);
      "poison": test_poison();
      "parity_records": test_buffer_parity(0);
      "parity_nulls": test_buffer_parity(1);
      "abort": test_abort();
      "rate_half": test_rate(1'b0, 50, min_rate);
      "rate_quarter": test_rate(1'b0, 25, min_rate);
      "rate_two_keys": test_rate(1'b1, 25, min_rate);
      default: fail($sformatf("unknown test %s", test));
    endcase
    $display("checked %0d jobs, %0d rows, %0d selected", jobs_checked, rows_checked,
             rows_selected);
    if (jobs_checked == 0) fail("no job was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule

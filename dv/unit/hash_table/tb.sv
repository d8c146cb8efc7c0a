// Unit testbench of the hash table against an ordered list of build rows.
module tb;

  import rh_pkg::*;

  localparam int unsigned BUCKETS_PER_HALF = 256;
  localparam int unsigned OVERFLOW_CHUNKS = 512;
  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS_PER_HALF);
  localparam int unsigned CAPACITY = BANKS * 2 * BUCKETS_PER_HALF * WAYS;
  localparam int unsigned BANKS = 16;
  localparam int unsigned WAYS = 8;
  localparam int unsigned CHUNK_ROWS = 4;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  typedef struct {
    logic [63:0] key0;
    logic [63:0] key1;
    bit          key0_null;
    bit          key1_null;
    logic [63:0] rowid;
  } row_s;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         cmd_valid = 1'b0;
  ht_cmd_t      cmd = '0;
  logic         abort = 1'b0;
  logic         in_valid = 1'b0;
  hashed_beat_t in_beat = '0;
  logic         out_ready = 1'b0;
  ras_inject_t  inject_table = '0;
  ras_inject_t  inject_overflow = '0;
  logic         scrub_tick = 1'b0;
  logic         cmd_ready;
  logic         in_ready;
  logic         out_valid;
  wr_bytes_t    out_bytes;
  logic         done_valid;
  unit_done_t   done;
  ras_report_t  ras_report;
  ras_event_t   ras_event;

  assign ras_event = ras_report.first;
  logic         taken_table;
  ras_inject_t  inject_retire = '0;
  logic         taken_retire;
  logic         taken_overflow;

  always #1 clk = ~clk;

  rh_hash_table #(
      .BUCKETS_PER_HALF(BUCKETS_PER_HALF),
      .OVERFLOW_CHUNKS (OVERFLOW_CHUNKS)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .seq_ht_cmd_valid            (cmd_valid),
      .ht_seq_cmd_ready            (cmd_ready),
      .seq_ht_cmd                  (cmd),
      .seq_ht_abort                (abort),
      .hash_ht_valid               (in_valid),
      .ht_hash_ready               (in_ready),
      .hash_ht_beat                (in_beat),
      .ht_wr_valid                 (out_valid),
      .wr_ht_ready                 (out_ready),
      .ht_wr_bytes                 (out_bytes),
      .ht_seq_done_valid           (done_valid),
      .ht_seq_done                 (done),
      .ht_ras_report               (ras_report),
      .ras_ht_inject_table         (inject_table),
      .ras_ht_inject_overflow      (inject_overflow),
      .ras_ht_scrub                ({1'b1, scrub_tick}),
      .ht_ras_inject_taken_table   (taken_table),
      .ht_ras_inject_taken_overflow(taken_overflow),
      .ras_ht_inject_retire        (inject_retire),
      .ht_ras_inject_taken_retire  (taken_retire)
  );

  // ==========================================================================
  // TEST STATE
  // ==========================================================================
  int unsigned            errors = 0;
  longint unsigned        cycle = 0;
  logic            [63:0] seed;
  int unsigned            stall_percent = 0;
  int unsigned            gap_percent = 0;
  bit                     full_beats = 1'b0;  // four rows in every beat
  logic            [ 7:0] out_bytes_q                                   [$];
  int unsigned            out_beats = 0;
  int unsigned            out_lasts = 0;
  int unsigned            done_count = 0;
  unit_done_t             last_done;
  longint unsigned        done_cycle;
  int unsigned            ras_uncorrectable = 0;
  int unsigned            ras_correctable = 0;
  int unsigned            ras_events = 0;  // every event and count the table reports
  ras_event_t             last_ras;
  longint unsigned        first_in_cycle;
  longint unsigned        last_in_cycle;

  function automatic void fail(input string text);
    $display("ERROR at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // Scrub ticks every scrub_interval + 1 cycles while scrub_on is set
  // or until scrub_budget ticks have been sent
  bit                     scrub_on = 1'b0;
  int unsigned            scrub_interval = 0;
  int unsigned            scrub_countdown = 0;
  int unsigned            scrub_budget = 0;
  int unsigned            ras_by_memory[ras_kind_e][mem_e];
  int unsigned            ras_shown = 4;  // events printed in this scrub pass

  always @(posedge clk) begin
    if ((scrub_on || scrub_budget != 0) && scrub_countdown == 0) begin
      scrub_tick <= 1'b1;
      scrub_countdown <= scrub_interval;
      if (scrub_budget != 0) scrub_budget <= scrub_budget - 1;
    end else begin
      scrub_tick <= 1'b0;
      if (scrub_countdown != 0) scrub_countdown <= scrub_countdown - 1;
    end
  end

  longint unsigned watchdog_cycles = WATCHDOG_CYCLES;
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
  // HASH
  // ==========================================================================
  function automatic logic [63:0] rotl(input logic [63:0] value, input int unsigned amount);
    return (value << amount) | (value >> (64 - amount));
  endfunction

  function automatic logic [63:0] mix(input logic [63:0] value);
    int unsigned rot_a[4] = '{11, 23, 37, 47};
    int unsigned rot_b[4] = '{29, 13, 41, 19};
    logic [63:0] constants[4] = '{
        64'h9E3779B97F4A7C15,
        64'hC2B2AE3D27D4EB4F,
        64'h165667B19E3779F9,
        64'hD6E8FEB86659FD93
    };
    for (int round = 0; round < 4; round++) begin
      value = value + (rotl(value, rot_a[round]) ^ constants[round]);
      value = value ^ rotl(value, rot_b[round]);
    end
    return value;
  endfunction

  function automatic logic [63:0] hash_of(input row_s row, input bit key1_enable);
    logic [63:0] value;
    value = mix(seed ^ row.key0);
    if (key1_enable) begin
      value = mix(value ^ row.key1);
    end
    return value;
  endfunction

  // ==========================================================================
  // OUTPUT AND MONITORS
  // ==========================================================================
  always @(posedge clk) begin
    if (out_valid && out_ready) begin
      out_beats++;
      if (out_bytes.count > 64) begin
        fail($sformatf("beat with %0d bytes", out_bytes.count));
      end
      for (int byte_index = 0; byte_index < int'(out_bytes.count); byte_index++) begin
        out_bytes_q.push_back(out_bytes.data[byte_index*8+:8]);
      end
      if (out_bytes.last) begin
        out_lasts++;
      end
    end
    out_ready <= ($urandom_range(99) >= stall_percent);
    if (done_valid) begin
      done_count++;
      last_done  = done;
      done_cycle = cycle;
    end
    // The report counts every event of a cycle and names the first one. A
    // count carried over from a busier cycle comes without a first event and
    // is charged to the memory of the last one.
    if (ras_event.valid || ras_report.corrected != 0 || ras_report.uncorrected != 0) begin
      ras_events++;
    end
    if (ras_event.valid) begin
      last_ras = ras_event;
      if (ras_shown < 4) begin
        $display("RAS event: %s in %s at %h", ras_event.kind.name(), ras_event.memory.name(),
                 ras_event.address);
        ras_shown++;
      end
    end
    if (ras_report.corrected != 0) begin
      ras_by_memory[RAS_CORRECTABLE][last_ras.memory] += ras_report.corrected;
    end
    if (ras_report.uncorrected != 0) begin
      ras_by_memory[last_ras.kind == RAS_CORRECTABLE ? RAS_UNCORRECTABLE : last_ras.kind]
          [last_ras.memory] += ras_report.uncorrected;
    end
    if (last_ras.kind == RAS_UNCORRECTABLE) begin
      ras_uncorrectable += ras_report.uncorrected;
    end
    ras_correctable += ras_report.corrected;
  end

  // ==========================================================================
  // BANK ERROR FLAGS
  // ==========================================================================
  // Reads that report an error in this cycle, per bank: both bucket halves of
  // a job read, and the chunk read
  logic [BANKS-1:0][1:0] bank_reads;
  bit                    force_bank_correctable = 1'b0;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_flags
    assign bank_reads[bank] = ((u_dut.g_bank[bank].u_bank.read_s2 &&
                                !u_dut.g_bank[bank].u_bank.scrub_s2) ? 2'd2 : 2'd0) +
        2'(u_dut.g_bank[bank].u_bank.u_chunk.read_q[1]);

    always @(force_bank_correctable) begin
      if (force_bank_correctable) begin
        force u_dut.g_bank[bank].u_bank.bucket_correctable = '1;
        force u_dut.g_bank[bank].u_bank.u_chunk.chunk_correctable = 1'b1;
      end else begin
        release u_dut.g_bank[bank].u_bank.bucket_correctable;
        release u_dut.g_bank[bank].u_bank.u_chunk.chunk_correctable;
      end
    end
  end

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  task automatic reset_dut();
    /*verilator no_inline_task*/
    rst_n     <= 1'b0;
    cmd_valid <= 1'b0;
    in_valid  <= 1'b0;
    abort     <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (cmd_ready) begin
      fail("command accepted in the first cycle after reset");
    end
  endtask

  task automatic send_command(input ht_op_e op, input join_e join_type, input bit key1_enable);
    /*verilator no_inline_task*/
    cmd_valid       <= 1'b1;
    cmd.op          <= op;
    cmd.join_type   <= join_type;
    cmd.key1_enable <= key1_enable;
    cmd.job         <= job_tag_t'($urandom);
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
  endtask

  task automatic drive_rows(input row_s rows[$], input bit key1_enable, input bit empty_last);
    /*verilator no_inline_task*/
    int unsigned index = 0;
    first_in_cycle = 0;
    while (index < rows.size() || empty_last) begin
      hashed_beat_t beat;
      int unsigned  lanes;
      beat  = '0;
      lanes = (index < rows.size()) ? $urandom_range(HASH_LANES, 1) : 0;
      if ((full_beats || $urandom_range(3) != 0) && index < rows.size()) begin
        lanes = HASH_LANES;
      end
      for (int lane = 0; lane < int'(lanes) && index < rows.size(); lane++) begin
        beat.lane_valid[lane]     = 1'b1;
        beat.rows[lane].key0      = rows[index].key0;
        beat.rows[lane].key1      = rows[index].key1;
        beat.rows[lane].key0_null = rows[index].key0_null;
        beat.rows[lane].key1_null = rows[index].key1_null;
        beat.rows[lane].rowid     = rows[index].rowid;
        beat.rows[lane].hash      = hash_of(rows[index], key1_enable);
        index++;
      end
      if (index >= rows.size()) begin
        beat.last = !empty_last || (lanes == 0);
        if (lanes == 0) begin
          empty_last = 1'b0;
        end
      end
      while ($urandom_range(
          99
      ) < gap_percent) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_beat  <= beat;
      @(posedge clk);
      while (!in_ready) @(posedge clk);
      if (first_in_cycle == 0) begin
        first_in_cycle = cycle;
      end
      last_in_cycle = cycle;
      if (beat.last) begin
        break;
      end
    end
    in_valid <= 1'b0;
  endtask

  task automatic wait_done(input int unsigned previous, input longint unsigned limit);
    /*verilator no_inline_task*/
    longint unsigned start;
    start = cycle;
    while (done_count == previous) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail("no done report");
        return;
      end
    end
    if (done_count != previous + 1) begin
      fail("more than one done report");
    end
  endtask

  // Runs one job and returns when its done report arrives.
  task automatic run_job(input ht_op_e op, input join_e join_type, input bit key1_enable,
                         input row_s rows[$]);
    /*verilator no_inline_task*/
    int unsigned previous;
    previous = done_count;
    out_bytes_q.delete();
    out_lasts = 0;
    send_command(op, join_type, key1_enable);
    if (op != HT_OP_CLEAR) begin
      drive_rows(rows, key1_enable, $urandom_range(3) == 0);
    end
    wait_done(previous, 200_000);
  endtask

  // ==========================================================================
  // MODEL
  // ==========================================================================
  row_s build_rows[$];

  function automatic bit is_null(input row_s row, input bit key1_enable);
    return row.key0_null || (key1_enable && row.key1_null);
  endfunction

  function automatic void expected_output(input row_s probe_rows[$], input join_e join_type,
                                          input bit key1_enable, ref logic [7:0] expected[$],
                                          ref longint unsigned records);
    logic [63:0] build_index[logic [127:0]][$];
    expected.delete();
    records = 0;
    foreach (build_rows[index]) begin
      logic [127:0] key;
      if (is_null(build_rows[index], key1_enable)) continue;
      key = {key1_enable ? build_rows[index].key1 : 64'd0, build_rows[index].key0};
      build_index[key].push_back(build_rows[index].rowid);
    end
    foreach (probe_rows[index]) begin
      logic [127:0] key;
      logic [ 63:0] found[$];
      found.delete();
      key = {key1_enable ? probe_rows[index].key1 : 64'd0, probe_rows[index].key0};
      if (!is_null(probe_rows[index], key1_enable) && build_index.exists(key)) begin
        found = build_index[key];
      end
      case (join_type)
        JOIN_INNER: begin
          foreach (found[hit_index]) begin
            for (int b = 0; b < 8; b++) expected.push_back(probe_rows[index].rowid[b*8+:8]);
            for (int b = 0; b < 8; b++) expected.push_back(found[hit_index][b*8+:8]);
            records++;
          end
        end
        JOIN_SEMI: begin
          if (found.size() != 0) begin
            for (int b = 0; b < 8; b++) expected.push_back(probe_rows[index].rowid[b*8+:8]);
            records++;
          end
        end
        default: begin
          if (found.size() == 0) begin
            for (int b = 0; b < 8; b++) expected.push_back(probe_rows[index].rowid[b*8+:8]);
            records++;
          end
        end
      endcase
    end
  endfunction

  function automatic int unsigned non_null_count(input row_s rows[$], input bit key1_enable);
    int unsigned count = 0;
    foreach (rows[index]) begin
      if (!is_null(rows[index], key1_enable)) count++;
    end
    return count;
  endfunction

  function automatic void check_done(input string what, input logic [7:0] code,
                                     input longint unsigned rows_in,
                                     input longint unsigned rows_out, input logic [7:0] flags);
    if (last_done.code != code) begin
      fail($sformatf("%s: code %0h, expected %0h", what, last_done.code, code));
    end
    if (last_done.rows_in != rows_in) begin
      fail($sformatf("%s: rows_in %0d, expected %0d", what, last_done.rows_in, rows_in));
    end
    if (last_done.rows_out != rows_out) begin
      fail($sformatf("%s: rows_out %0d, expected %0d", what, last_done.rows_out, rows_out));
    end
    if (last_done.flags != flags) begin
      fail($sformatf("%s: flags %0h, expected %0h", what, last_done.flags, flags));
    end
  endfunction

  task automatic check_output(input string what, input logic [7:0] expected[$]);
    /*verilator no_inline_task*/
    if (out_lasts != 1) begin
      fail($sformatf("%s: %0d closing beats", what, out_lasts));
    end
    if (out_bytes_q.size() != expected.size()) begin
      fail($sformatf("%s: %0d output bytes, expected %0d", what, out_bytes_q.size(), expected.size()
           ));
    end
    foreach (expected[index]) begin
      if (index >= out_bytes_q.size()) break;
      if (out_bytes_q[index] != expected[index]) begin
        fail($sformatf(
             "%s: output byte %0d is %0h, expected %0h (record %0d)",
             what,
             index,
             out_bytes_q[index],
             expected[index],
             index / 16
             ));
        break;
      end
    end
  endtask

  // Builds the model's rows into a cleared table.
  task automatic build(input bit key1_enable);
    /*verilator no_inline_task*/
    run_job(HT_OP_CLEAR, JOIN_INNER, 1'b0, build_rows);
    check_done("clear", CC_SUCCESS, 0, 0, 8'h00);
    run_job(HT_OP_BUILD, JOIN_INNER, key1_enable, build_rows);
    check_done("build", CC_SUCCESS, build_rows.size(), non_null_count(build_rows, key1_enable),
               8'h00);
  endtask

  task automatic probe_and_check(input string what, input row_s probe_rows[$],
                                 input join_e join_type, input bit key1_enable);
    /*verilator no_inline_task*/
    logic [7:0] expected[$];
    longint unsigned records;
    expected_output(probe_rows, join_type, key1_enable, expected, records);
    run_job(HT_OP_PROBE, join_type, key1_enable, probe_rows);
    check_done(what, CC_SUCCESS, probe_rows.size(), records, 8'h00);
    check_output(what, expected);
    $display("%s: %0d probes, %0d records checked", what, probe_rows.size(), records);
  endtask

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  longint unsigned next_rowid = 64'h1000;

  function automatic row_s make_row(input logic [63:0] key0, input logic [63:0] key1,
                                    input int unsigned null_percent);
    row_s row;
    row.key0 = key0;
    row.key1 = key1;
    row.key0_null = ($urandom_range(99) < null_percent);
    row.key1_null = ($urandom_range(99) < null_percent);
    row.rowid = next_rowid;
    next_rowid += 1 + $urandom_range(3);
    return row;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // Keys from a pool, so the pool size sets the duplicate rate
  function automatic void random_rows(ref row_s rows[$], input int unsigned count,
                                      input int unsigned pool, input logic [63:0] pool_base,
                                      input int unsigned null_percent);
    for (int index = 0; index < int'(count); index++) begin
      logic [63:0] pick;
      pick = pool_base + 64'($urandom_range(pool - 1));
      rows.push_back(make_row(mix(pick), mix(pick ^ 64'h5555), null_percent));
    end
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_clear();
    /*verilator no_inline_task*/
    longint unsigned start;
    row_s none[$];
    start = cycle;
    run_job(HT_OP_CLEAR, JOIN_INNER, 1'b0, none);
    check_done("clear", CC_SUCCESS, 0, 0, 8'h00);
    $display("clear took %0d cycles from command to done", done_cycle - start);
    if (done_cycle - start > 1024) begin
      fail("clear took more than 1,024 cycles");
    end
  endtask

  task automatic test_join(input join_e join_type, input bit key1_enable, input int unsigned rows,
                           input int unsigned pool, input int unsigned null_percent);
    /*verilator no_inline_task*/
    row_s probe_rows[$];
    build_rows.delete();
    random_rows(build_rows, rows, pool, 0, null_percent);
    build(key1_enable);
    random_rows(probe_rows, rows, 2 * pool, 0, null_percent);
    probe_and_check($sformatf("probe %s keys=%0d", join_type.name(), key1_enable + 1), probe_rows,
                    join_type, key1_enable);
  endtask

  // Equal keys next to each other in one beat and across beats, and keys
  // equal in key 0 only
  task automatic test_adjacent(input bit key1_enable);
    /*verilator no_inline_task*/
    row_s probe_rows[$];
    build_rows.delete();
    for (int group = 0; group < 40; group++) begin
      logic [63:0] key0;
      logic [63:0] key1;
      key0 = random_word();
      key1 = random_word();
      for (int copy = 0; copy < 1 + group % 9; copy++) begin
        build_rows.push_back(make_row(key0, (copy % 3 == 2) ? ~key1 : key1, 0));
      end
      probe_rows.push_back(make_row(key0, key1, 0));
      probe_rows.push_back(make_row(key0, ~key1, 0));
    end
    build(key1_enable);
    begin
      row_s first_pass[$];
      first_pass = probe_rows;
      foreach (first_pass[index]) probe_rows.push_back(first_pass[index]);
    end
    probe_and_check("adjacent inner", probe_rows, JOIN_INNER, key1_enable);
    probe_and_check("adjacent semi", probe_rows, JOIN_SEMI, key1_enable);
    probe_and_check("adjacent anti", probe_rows, JOIN_ANTI, key1_enable);
  endtask

  // Full-table capacity: every way of every bucket, then one more key
  task automatic test_capacity();
    /*verilator no_inline_task*/
    row_s by_bucket[int][$];
    row_s extra[$];
    row_s probe_rows[$];
    int unsigned needed;
    int unsigned groups_full;
    needed = 2 * WAYS;
    groups_full = 0;
    build_rows.delete();
    // Keys whose two candidates share an index fill both halves alternately.
    while (groups_full < BANKS * BUCKETS_PER_HALF) begin
      row_s row;
      logic [63:0] hash;
      int group;
      row  = make_row(random_word(), 0, 0);
      hash = hash_of(row, 1'b0);
      if (hash[4+:BUCKET_BITS] == hash[12+:BUCKET_BITS]) begin
        group = int'(hash[3:0]) * BUCKETS_PER_HALF + int'(hash[4+:BUCKET_BITS]);
        if (by_bucket[group].size() < int'(needed)) begin
          by_bucket[group].push_back(row);
          if (by_bucket[group].size() == int'(needed)) groups_full++;
        end
      end
    end
    foreach (by_bucket[group]) begin
      foreach (by_bucket[group][index]) build_rows.push_back(by_bucket[group][index]);
    end
    build_rows.shuffle();
    $display("capacity: %0d keys for %0d entries", build_rows.size(), CAPACITY);
    build(1'b0);
    probe_rows = build_rows;
    probe_rows.shuffle();
    probe_and_check("capacity probe", probe_rows, JOIN_INNER, 1'b0);

    // One more key overflows
    extra.push_back(make_row(random_word(), 0, 0));
    run_job(HT_OP_BUILD, JOIN_INNER, 1'b0, extra);
    check_done("overflow", CC_SUCCESS, 1, 0, 8'h01);
  endtask

  // Greedy two-choice placement of distinct keys in input order. Banks run
  // independently, so the table can stop with a few rows of other banks still
  // queued or already past their bank's issue point.
  function automatic void model_fill(input row_s rows[$]);
    int unsigned used[int];
    int unsigned landed;
    int unsigned slack;
    landed = 0;
    slack  = BANKS * 16;
    foreach (rows[index]) begin
      logic [63:0] hash;
      int left;
      int right;
      hash = hash_of(rows[index], 1'b0);
      left = int'(hash[3:0]) * 2 * BUCKETS_PER_HALF + int'(hash[4+:BUCKET_BITS]);
      right = int'(hash[3:0]) * 2 * BUCKETS_PER_HALF + BUCKETS_PER_HALF +
          int'(hash[12+:BUCKET_BITS]);
      if (!used.exists(left)) used[left] = 0;
      if (!used.exists(right)) used[right] = 0;
      if (used[left] <= used[right] && used[left] < WAYS) begin
        used[left]++;
      end else if (used[right] < used[left] && used[right] < WAYS) begin
        used[right]++;
      end else begin
        break;
      end
      landed++;
    end
    $display("model fill at first overflow: %0.3f (%0d rows before the first overflowing row)",
             real'(landed) / real'(rows.size()), landed);
    if (longint'(last_done.rows_out) + slack < landed ||
        longint'(last_done.rows_out) > landed + slack) begin
      fail($sformatf("rows landed %0d, model %0d", last_done.rows_out, landed));
    end
  endfunction

  // Uniform random keys until the first overflow
  task automatic test_fill(input int unsigned capacity);
    /*verilator no_inline_task*/
    int unsigned previous;
    row_s rows[$];
    real fill;
    for (int index = 0; index < int'(capacity); index++) begin
      rows.push_back(make_row(random_word(), 0, 0));
    end
    run_job(HT_OP_CLEAR, JOIN_INNER, 1'b0, rows);
    previous = done_count;
    send_command(HT_OP_BUILD, JOIN_INNER, 1'b0);
    drive_rows(rows, 1'b0, 1'b0);
    wait_done(previous, 400_000);
    if (!last_done.flags[FLAG_TABLE_OVERFLOW]) begin
      fail("no overflow with as many keys as entries");
    end
    if (last_done.rows_in != capacity) begin
      fail("overflowing build did not consume its whole input");
    end
    fill = real'(last_done.rows_out) / real'(capacity);
    $display("fill at first overflow: %0.3f (%0d of %0d entries, seed %0h)", fill,
             last_done.rows_out, capacity, seed);
    model_fill(rows);
  endtask

  // Double-bit error injected on one insert, then found by a probe
  task automatic test_ecc(input bit double_bit);
    row_s one[$];
    row_s probe_rows[$];
    logic [63:0] hash;
    int unsigned previous;
    build_rows.delete();
    random_rows(build_rows, 300, 200, 0, 0);
    build(1'b0);

    one.push_back(make_row(random_word(), 0, 0));
    inject_table.double_bit <= double_bit;
    inject_table.single_bit <= !double_bit;
    fork
      begin
        @(posedge clk);
        while (!taken_table) @(posedge clk);
        inject_table <= '0;
      end
    join_none
    run_job(HT_OP_BUILD, JOIN_INNER, 1'b0, one);
    check_done("build with injection", CC_SUCCESS, 1, 1, 8'h00);
    if (inject_table != '0) begin
      fail("injection not taken");
    end
    build_rows.push_back(one[0]);

    probe_rows = build_rows;
    probe_rows.shuffle();
    if (double_bit) begin
      previous = done_count;
      ras_uncorrectable = 0;
      send_command(HT_OP_PROBE, JOIN_INNER, 1'b0);
      fork
        drive_rows(probe_rows, 1'b0, 1'b0);
      join_none
      wait_done(previous, 100_000);
      hash = hash_of(one[0], 1'b0);
      if (last_done.code != CC_ECC_ERROR) begin
        fail($sformatf("probe over a double-bit error gave code %0h", last_done.code));
      end
      if (last_done.error_address[13:10] != hash[3:0] ||
          (last_done.error_address[8:0] != 9'(hash[4+:BUCKET_BITS]) &&
           last_done.error_address[8:0] != 9'(hash[12+:BUCKET_BITS]))) begin
        fail($sformatf(
             "error address %0h does not name bank %0d bucket %0h or %0h",
             last_done.error_address,
             hash[3:0],
             hash[4+:BUCKET_BITS],
             hash[12+:BUCKET_BITS]
             ));
      end
      repeat (20) @(posedge clk);
      if (ras_uncorrectable == 0) begin
        fail("no uncorrectable RAS event");
      end
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      disable fork;
      in_valid <= 1'b0;
      @(posedge clk);
      $display("double-bit error reported at address %0h", last_done.error_address);
      // The table is usable again after a clear
      test_join(JOIN_INNER, 1'b0, 400, 300, 5);
    end else begin
      logic [7:0] expected[$];
      longint unsigned records;
      ras_correctable = 0;
      expected_output(probe_rows, JOIN_INNER, 1'b0, expected, records);
      run_job(HT_OP_PROBE, JOIN_INNER, 1'b0, probe_rows);
      check_done("probe over a single-bit error", CC_SUCCESS, probe_rows.size(), records, 8'h04);
      check_output("probe over a single-bit error", expected);
      if (ras_correctable == 0) begin
        fail("no correctable RAS event");
      end
    end
  endtask

  // Double-bit error in an overflow chunk, found by the chain walk
  task automatic test_ecc_chunk();
    /*verilator no_inline_task*/
    row_s duplicate[$];
    row_s probe_rows[$];
    int unsigned previous;
    build_rows.delete();
    random_rows(build_rows, 200, 150, 0, 0);
    build(1'b0);

    duplicate.push_back(build_rows[0]);
    duplicate[0].rowid = 64'hD0D0;
    inject_overflow.double_bit <= 1'b1;
    fork
      begin
        @(posedge clk);
        while (!taken_overflow) @(posedge clk);
        inject_overflow <= '0;
      end
    join_none
    run_job(HT_OP_BUILD, JOIN_INNER, 1'b0, duplicate);
    check_done("duplicate with injection", CC_SUCCESS, 1, 1, 8'h00);
    if (inject_overflow != '0) begin
      fail("overflow injection not taken");
    end

    probe_rows.push_back(build_rows[0]);
    previous = done_count;
    send_command(HT_OP_PROBE, JOIN_INNER, 1'b0);
    drive_rows(probe_rows, 1'b0, 1'b0);
    wait_done(previous, 10_000);
    if (last_done.code != CC_ECC_ERROR || last_done.error_address[27:24] != MEM_OVERFLOW) begin
      fail($sformatf(
           "chain walk over a double-bit error gave code %0h address %0h",
           last_done.code,
           last_done.error_address
           ));
    end
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);
    test_join(JOIN_INNER, 1'b0, 400, 300, 0);
  endtask

  // Abort in mid-probe, then a clean job
  task automatic test_abort();
    row_s probe_rows[$];
    int unsigned previous;
    build_rows.delete();
    random_rows(build_rows, 1500, 500, 0, 0);
    build(1'b0);
    random_rows(probe_rows, 3000, 1000, 0, 0);
    previous = done_count;
    send_command(HT_OP_PROBE, JOIN_INNER, 1'b0);
    fork
      drive_rows(probe_rows, 1'b0, 1'b0);
    join_none
    repeat (200 + $urandom_range(200)) @(posedge clk);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    disable fork;
    in_valid <= 1'b0;
    @(posedge clk);
    if (!cmd_ready) begin
      fail("not idle in the cycle after the abort");
    end
    repeat (10) @(posedge clk);
    if (done_count != previous) begin
      fail("done reported for an aborted job");
    end
    if (out_valid) begin
      fail("output still valid after the abort");
    end
    probe_rows.delete();
    random_rows(probe_rows, 2000, 1000, 0, 0);
    probe_and_check("probe after abort", probe_rows, JOIN_INNER, 1'b0);
  endtask

  // Reset in mid-build or mid-probe, then a clean job
  task automatic test_reset(input bit in_probe);
    row_s rows[$];
    build_rows.delete();
    random_rows(build_rows, 3000, 1000, 0, 0);
    if (in_probe) begin
      build(1'b0);
      random_rows(rows, 3000, 1000, 0, 0);
      send_command(HT_OP_PROBE, JOIN_INNER, 1'b0);
    end else begin
      rows = build_rows;
      send_command(HT_OP_BUILD, JOIN_INNER, 1'b0);
    end
    fork
      drive_rows(rows, 1'b0, 1'b0);
    join_none
    repeat (100 + $urandom_range(300)) @(posedge clk);
    disable fork;
    reset_dut();
    if (out_valid) begin
      fail("output valid after reset");
    end
    test_join(JOIN_INNER, 1'b0, 1000, 700, 5);
  endtask

  // One key repeated past the overflow region of its bank
  task automatic test_chain_overflow();
    /*verilator no_inline_task*/
    row_s rows[$];
    logic [63:0] key;
    int unsigned landed;
    key = random_word();
    for (int index = 0; index < int'(CHUNK_ROWS * OVERFLOW_CHUNKS + 80); index++) begin
      rows.push_back(make_row(key, 0, 0));
    end
    run_job(HT_OP_CLEAR, JOIN_INNER, 1'b0, rows);
    run_job(HT_OP_BUILD, JOIN_INNER, 1'b0, rows);
    // The entry holds the first row and the region one duplicate per chunk row
    landed = CHUNK_ROWS * OVERFLOW_CHUNKS + 1;
    check_done("chain overflow", CC_SUCCESS, rows.size(), landed, 8'h01);
  endtask

  // Probes of a cleared table find nothing
  task automatic test_empty();
    /*verilator no_inline_task*/
    row_s probe_rows[$];
    build_rows.delete();
    random_rows(probe_rows, 300, 300, 0, 10);
    run_job(HT_OP_CLEAR, JOIN_INNER, 1'b0, build_rows);
    probe_and_check("empty inner", probe_rows, JOIN_INNER, 1'b0);
    probe_and_check("empty anti", probe_rows, JOIN_ANTI, 1'b0);
  endtask

  // A beat flagged as failed upstream stops the job without a done report
  // An error beat from the page decoder closes the input, and the table waits
  // for the abort because the decoder reports that job.
  task automatic test_input_error();
    /*verilator no_inline_task*/
    row_s rows[$];
    int unsigned previous;
    hashed_beat_t beat;
    build_rows.delete();
    random_rows(build_rows, 200, 200, 0, 0);
    build(1'b0);
    random_rows(rows, 200, 200, 0, 0);
    probe_and_check("probe before input error", rows, JOIN_INNER, 1'b0);
    previous = done_count;
    send_command(HT_OP_PROBE, JOIN_INNER, 1'b0);
    beat = '0;
    beat.lane_valid = 4'b0011;
    beat.rows[0].key0 = rows[0].key0;
    beat.rows[0].hash = hash_of(rows[0], 1'b0);
    beat.rows[1].key0 = rows[1].key0;
    beat.rows[1].hash = hash_of(rows[1], 1'b0);
    beat.last = 1'b1;
    beat.error = 1'b1;
    in_valid <= 1'b1;
    in_beat  <= beat;
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    in_valid <= 1'b0;
    repeat (200) @(posedge clk);
    if (done_count != previous) begin
      fail("done reported after an input error beat");
    end
    if (cmd_ready || in_ready) begin
      fail("table did not stop on an input error beat");
    end
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);
    rows.delete();
    random_rows(rows, 500, 250, 0, 0);
    probe_and_check("probe after input error", rows, JOIN_INNER, 1'b0);
  endtask

  task automatic drive_beat(input hashed_beat_t beat);
    /*verilator no_inline_task*/
    in_valid <= 1'b1;
    in_beat  <= beat;
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    in_valid <= 1'b0;
  endtask

  function automatic hashed_beat_t rows_beat(input row_s rows[$], input int unsigned first);
    hashed_beat_t beat;
    beat = '0;
    for (int lane = 0; lane < HASH_LANES; lane++) begin
      if (first + lane >= rows.size()) break;
      beat.lane_valid[lane]     = 1'b1;
      beat.rows[lane].key0      = rows[first+lane].key0;
      beat.rows[lane].key1      = rows[first+lane].key1;
      beat.rows[lane].rowid     = rows[first+lane].rowid;
      beat.rows[lane].hash      = hash_of(rows[first+lane], 1'b0);
    end
    return beat;
  endfunction

  // A beat that the hash unit poisons in mid-job fails the BUILD or PROBE
  // with ECC_ERROR. Its rows and every row behind it are kept out of the
  // table and the output, the table logs nothing of its own (the hash unit
  // logged the error), and it waits for the abort before the next job.
  task automatic test_input_poison(input bit in_build);
    /*verilator no_inline_task*/
    row_s leading[$];
    row_s poisoned[$];
    row_s trailing[$];
    row_s probe_rows[$];
    bit   kept_out[longint unsigned];
    int unsigned previous;
    hashed_beat_t beat;
    build_rows.delete();
    random_rows(build_rows, 300, 200, 0, 0);
    build(1'b0);
    random_rows(leading, 200, 200, 0, 0);
    random_rows(poisoned, HASH_LANES, 200, 0, 0);
    random_rows(trailing, 100, 200, 0, 0);
    foreach (poisoned[index]) kept_out[poisoned[index].rowid] = 1'b1;
    foreach (trailing[index]) kept_out[trailing[index].rowid] = 1'b1;

    previous = done_count;
    ras_events = 0;
    out_bytes_q.delete();
    out_lasts = 0;
    send_command(in_build ? HT_OP_BUILD : HT_OP_PROBE, JOIN_INNER, 1'b0);
    fork
      begin
        for (int unsigned first = 0; first < leading.size(); first += HASH_LANES) begin
          drive_beat(rows_beat(leading, first));
        end
        beat = rows_beat(poisoned, 0);
        beat.poison = 1'b1;
        drive_beat(beat);
        for (int unsigned first = 0; first < trailing.size(); first += HASH_LANES) begin
          beat = rows_beat(trailing, first);
          beat.last = (first + HASH_LANES >= trailing.size());
          drive_beat(beat);
        end
      end
    join_none
    wait_done(previous, 20_000);
    if (done_count == previous + 1) begin
      if (last_done.code != CC_ECC_ERROR) begin
        fail($sformatf("%s over a poisoned beat gave code %0h", in_build ? "build" : "probe",
                       last_done.code));
      end
      if (last_done.error_address != '0) begin
        fail($sformatf("error address %0h after a poisoned beat", last_done.error_address));
      end
    end
    repeat (200) @(posedge clk);
    if (done_count > previous + 1) begin
      fail("more than one done report after a poisoned beat");
    end
    if (in_ready || cmd_ready) begin
      fail("table took input or a command before the abort");
    end
    if (ras_events != 0) begin
      fail("table logged the hash unit's poison as an error of its own");
    end
    if (in_build && out_bytes_q.size() != 0) begin
      fail("build wrote output");
    end
    for (int index = 0; index + 16 <= out_bytes_q.size(); index += 16) begin
      longint unsigned rowid;
      rowid = 0;
      for (int b = 0; b < 8; b++) rowid[b*8+:8] = out_bytes_q[index+b];
      if (kept_out.exists(rowid)) begin
        fail($sformatf("probe row %0h at or behind the poisoned beat reached the output", rowid));
        break;
      end
    end
    $display("poisoned beat: done code %0h, %0d output bytes before the abort", last_done.code,
             out_bytes_q.size());
    disable fork;
    in_valid <= 1'b0;
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);

    if (in_build) begin
      build_rows.delete();
      random_rows(build_rows, 300, 200, 0, 0);
      build(1'b0);
    end
    random_rows(probe_rows, 500, 250, 0, 0);
    probe_and_check("probe after a poisoned beat", probe_rows, JOIN_INNER, 1'b0);
  endtask

  // A parity error on a bank queue or bank result queue entry fails the probe
  // with a FIFO parity event that names the FIFO. The stored parity bit of
  // the entry at the queue head is flipped while it waits.
  task automatic test_queue_parity(input bit result_queue);
    row_s rows[$];
    int unsigned previous;
    int unsigned fifo;
    int unsigned bank;
    build_rows.delete();
    random_rows(build_rows, 300, 300, 0, 0);
    build(1'b0);
    random_rows(rows, 2000, 300, 0, 0);
    previous = done_count;
    last_ras = '0;
    // Input FIFO 0, bank queues 1 to 16, bank result queues 17 to 32
    bank = result_queue ? 9 : 5;
    fifo = result_queue ? 1 + BANKS + bank : 1 + bank;
    send_command(HT_OP_PROBE, JOIN_INNER, 1'b0);
    fork
      drive_rows(rows, 1'b0, 1'b0);
      begin
        @(negedge clk);
        if (result_queue) begin
          while (u_dut.g_bank[9].u_bank.u_result_fifo.count_q == 0) @(negedge clk);
          u_dut.g_bank[9].u_bank.u_result_fifo.parity_q[
              u_dut.g_bank[9].u_bank.u_result_fifo.read_index_q] =
              !u_dut.g_bank[9].u_bank.u_result_fifo.parity_q[
              u_dut.g_bank[9].u_bank.u_result_fifo.read_index_q];
        end else begin
          while (u_dut.g_bank[5].u_queue.count_q == 0) @(negedge clk);
          u_dut.g_bank[5].u_queue.parity_q[u_dut.g_bank[5].u_queue.read_index_q] =
              !u_dut.g_bank[5].u_queue.parity_q[u_dut.g_bank[5].u_queue.read_index_q];
        end
      end
    join_none
    wait_done(previous, 100_000);
    if (last_done.code != CC_ECC_ERROR) begin
      fail($sformatf("probe over a queue parity error gave code %0h", last_done.code));
    end
    if (last_done.error_address != addr_t'({MEM_FIFO, 24'(fifo)})) begin
      fail($sformatf("error address %0h, expected FIFO %0d of memory %0d",
                     last_done.error_address, fifo, MEM_FIFO));
    end
    repeat (20) @(posedge clk);
    if (last_ras.kind != RAS_PARITY || last_ras.memory != MEM_FIFO) begin
      fail($sformatf("RAS event kind %0d memory %0d, expected a FIFO parity error", last_ras.kind,
                     last_ras.memory));
    end
    if (last_ras.address != 24'(fifo)) begin
      fail($sformatf("RAS event names FIFO %0d, expected %0d", last_ras.address, fifo));
    end
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    disable fork;
    in_valid <= 1'b0;
    @(posedge clk);
    test_join(JOIN_INNER, 1'b0, 400, 300, 0);
  endtask

  // Exactly the region's duplicates of one key, or one more
  task automatic test_duplicates(input bit one_more);
    /*verilator no_inline_task*/
    row_s probe_rows[$];
    row_s extra[$];
    logic [63:0] key;
    int unsigned stored;
    key = random_word();
    stored = 1 + CHUNK_ROWS * OVERFLOW_CHUNKS;
    build_rows.delete();
    for (int index = 0; index < int'(stored); index++) begin
      build_rows.push_back(make_row(key, 0, 0));
    end
    if (one_more) begin
      extra = build_rows;
      extra.push_back(make_row(key, 0, 0));
      run_job(HT_OP_CLEAR, JOIN_INNER, 1'b0, extra);
      run_job(HT_OP_BUILD, JOIN_INNER, 1'b0, extra);
      check_done("one duplicate past the region", CC_SUCCESS, extra.size(), stored, 8'h01);
    end else begin
      build(1'b0);
      $display("%0d duplicates of one key stored without overflow", stored - 1);
    end
    probe_rows.push_back(make_row(key, 0, 0));
    probe_rows.push_back(make_row(key ^ 64'h1, 0, 0));
    probe_rows.push_back(make_row(key, 0, 0));
    probe_and_check("probe of the duplicated key", probe_rows, JOIN_INNER, 1'b0);
  endtask

  // Sends one scrub pass: a tick for every scrub address of a bank, so each
  // bucket half and chunk is read once, then lets the last events arrive.
  task automatic scrub_pass();
    ras_by_memory.delete();
    ras_shown = 0;
    scrub_budget = 2 * BUCKETS_PER_HALF;
    @(posedge clk);
    while (scrub_budget != 0) @(posedge clk);
    repeat (64) @(posedge clk);
  endtask

  function automatic int unsigned ras_count(input ras_kind_e kind, input mem_e memory);
    if (!ras_by_memory.exists(kind)) return 0;
    if (!ras_by_memory[kind].exists(memory)) return 0;
    return ras_by_memory[kind][memory];
  endfunction

  // A flip on the first retirement buffer write of a probe is corrected when
  // the result retires, and the scrubber repairs the stored word once. The
  // wrapper's inject port is forced, as the table has no injection into this
  // buffer.
  task automatic test_scrub_retire();
    row_s probe_rows[$];
    logic [7:0] expected[$];
    longint unsigned records;
    scrub_interval = 3;
    build_rows.delete();
    random_rows(build_rows, 300, 200, 0, 0);
    build(1'b0);
    for (int index = 0; index < 40; index++) probe_rows.push_back(build_rows[index]);
    expected_output(probe_rows, JOIN_INNER, 1'b0, expected, records);
    fork
      begin
        force u_dut.u_retire.g_sub[0].u_ram.inject = '{single_bit: 1'b1, double_bit: 1'b0};
        do @(negedge clk); while (!u_dut.u_retire.g_sub[0].u_ram.inject_taken);
        // Hold the flip through the clock edge that stores the write
        @(negedge clk);
        release u_dut.u_retire.g_sub[0].u_ram.inject;
      end
    join_none
    run_job(HT_OP_PROBE, JOIN_INNER, 1'b0, probe_rows);
    check_done("probe with a flipped retirement word", CC_SUCCESS, probe_rows.size(), records,
               8'h04);
    check_output("probe with a flipped retirement word", expected);
    for (int pass = 0; pass < 2; pass++) begin
      scrub_pass();
      if (ras_count(RAS_CORRECTABLE, MEM_RETIRE) != ((pass == 0) ? 1 : 0) ||
          ras_count(RAS_UNCORRECTABLE, MEM_RETIRE) != 0) begin
        fail($sformatf("scrub pass %0d: %0d corrected retirement words", pass + 1,
                       ras_count(RAS_CORRECTABLE, MEM_RETIRE)));
      end
      if (pass == 0 && last_ras.address[2:0] != 3'd0) begin
        fail($sformatf("scrub logged retirement index %0h, not in subarray 0", last_ras.address));
      end
    end
    probe_and_check("probe after the scrub", probe_rows, JOIN_INNER, 1'b0);
  endtask

  // Eight flips armed one after the other through the injection port while
  // the output is held, so the flipped words wait in the buffer. Once the
  // output is let go, the results retire four a cycle, so several flipped
  // words are read in one cycle, and each of them must be counted.
  localparam int unsigned RETIRE_FLIPS = 8;

  task automatic test_retire_count();
    row_s probe_rows[$];
    logic [7:0] expected[$];
    longint unsigned records;
    build_rows.delete();
    random_rows(build_rows, 300, 200, 0, 0);
    build(1'b0);
    probe_rows = build_rows;
    expected_output(probe_rows, JOIN_INNER, 1'b0, expected, records);
    stall_percent = 100;
    fork
      begin
        int unsigned waited = 0;
        while (u_dut.u_retire.skid_count != 3'(4) && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        if (waited == 2000) fail("the retirement skid never filled behind the held output");
        fork
          begin
            repeat (400) @(posedge clk);
            stall_percent = 0;
          end
        join_none
        for (int flip = 0; flip < RETIRE_FLIPS; flip++) begin
          inject_retire <= '{single_bit: 1'b1, double_bit: 1'b0};
          @(posedge clk);
          while (!taken_retire) @(posedge clk);
          inject_retire <= '0;
          @(posedge clk);
        end
      end
    join_none
    run_job(HT_OP_PROBE, JOIN_INNER, 1'b0, probe_rows);
    check_done("probe with eight flipped retirement words", CC_SUCCESS, probe_rows.size(),
               records, 8'h04);
    check_output("probe with eight flipped retirement words", expected);
    if (inject_retire != '0) fail("a retirement flip was never taken");
    repeat (20) @(posedge clk);
    if (ras_count(RAS_CORRECTABLE, MEM_RETIRE) != RETIRE_FLIPS ||
        ras_count(RAS_UNCORRECTABLE, MEM_RETIRE) != 0) begin
      fail($sformatf("%0d corrected and %0d uncorrectable retirement words counted, expected %0d",
                     ras_count(RAS_CORRECTABLE, MEM_RETIRE),
                     ras_count(RAS_UNCORRECTABLE, MEM_RETIRE), RETIRE_FLIPS));
    end
  endtask

  // The corrected flags of every subarray are forced for one cycle in which
  // several subarrays are read, so that several corrected reads come in one
  // cycle. Each of them must be counted, and the probe reports FLAGS bit 2.
  task automatic test_retire_count_cycle();
    row_s probe_rows[$];
    logic [7:0] expected[$];
    longint unsigned records;
    int unsigned reads = 0;
    build_rows.delete();
    random_rows(build_rows, 300, 200, 0, 0);
    build(1'b0);
    probe_rows = build_rows;
    expected_output(probe_rows, JOIN_INNER, 1'b0, expected, records);
    fork
      begin
        do @(negedge clk); while ($countones(u_dut.u_retire.read_valid) < 2);
        reads = $countones(u_dut.u_retire.read_valid);
        force u_dut.u_retire.read_correctable = '1;
        @(negedge clk);
        release u_dut.u_retire.read_correctable;
      end
    join_none
    run_job(HT_OP_PROBE, JOIN_INNER, 1'b0, probe_rows);
    check_done("probe with corrected reads forced in one cycle", CC_SUCCESS, probe_rows.size(),
               records, 8'h04);
    check_output("probe with corrected reads forced in one cycle", expected);
    repeat (20) @(posedge clk);
    if (reads < 2 || ras_count(RAS_CORRECTABLE, MEM_RETIRE) != reads) begin
      fail($sformatf("%0d corrected retirement reads counted, expected %0d of one cycle",
                     ras_count(RAS_CORRECTABLE, MEM_RETIRE), reads));
    end
  endtask

  // The corrected flags of every bucket half and chunk RAM are forced for one
  // cycle in which a bank reads both halves of a bucket and a chunk of a chain
  // walk, so that one bank finds three corrected words at once. Every read of
  // that cycle must be counted, the log must take the lowest bank's first
  // event (left half, right half, then the chunk), and the probe reports FLAGS
  // bit 2.
  task automatic test_bank_count_cycle();
    /*verilator no_inline_task*/
    row_s probe_rows[$];
    logic [7:0] expected[$];
    longint unsigned records;
    int unsigned reads = 0;
    int unsigned most = 0;
    int first_bank = -1;
    bit first_chunk = 1'b0;
    build_rows.delete();
    random_rows(build_rows, 600, 40, 0, 0);
    build(1'b0);
    probe_rows = build_rows;
    probe_rows.shuffle();
    expected_output(probe_rows, JOIN_INNER, 1'b0, expected, records);
    ras_correctable = 0;
    ras_uncorrectable = 0;
    fork
      begin
        bit found = 1'b0;
        while (!found) begin
          @(negedge clk);
          for (int bank = 0; bank < BANKS; bank++) begin
            if (bank_reads[bank] == 2'd3) found = 1'b1;
          end
        end
        for (int bank = BANKS - 1; bank >= 0; bank--) begin
          reads += bank_reads[bank];
          if (bank_reads[bank] > most) most = bank_reads[bank];
          if (bank_reads[bank] != 0) begin
            first_bank = bank;
            first_chunk = (bank_reads[bank] == 2'd1);
          end
        end
        force_bank_correctable = 1'b1;
        @(negedge clk);
        force_bank_correctable = 1'b0;
      end
    join_none
    run_job(HT_OP_PROBE, JOIN_INNER, 1'b0, probe_rows);
    check_done("probe with corrected bank reads forced in one cycle", CC_SUCCESS,
               probe_rows.size(), records, 8'h04);
    check_output("probe with corrected bank reads forced in one cycle", expected);
    repeat (20) @(posedge clk);
    $display("%0d bucket half and chunk reads forced in one cycle, at most %0d in one bank", reads,
             most);
    if (most != 3) begin
      fail("no cycle read both bucket halves and a chunk of one bank");
    end
    if (ras_correctable != reads || ras_uncorrectable != 0) begin
      fail($sformatf("%0d corrected and %0d uncorrectable bank reads counted, expected %0d",
                     ras_correctable, ras_uncorrectable, reads));
    end
    if (!last_ras.valid || last_ras.kind != RAS_CORRECTABLE ||
        last_ras.memory != (first_chunk ? MEM_OVERFLOW : MEM_TABLE) ||
        last_ras.address[13:10] != 4'(first_bank) || last_ras.address[9] != 1'b0) begin
      fail($sformatf("logged %s in %s at %h, expected the first read of bank %0d",
                     last_ras.kind.name(), last_ras.memory.name(), last_ras.address, first_bank));
    end
  endtask

  // An error injected on one write is found by the scrubber. A corrected word
  // is written back, so the next pass and the probe find nothing; an
  // uncorrectable one is left and fails the probe that reads it.
  task automatic test_scrub(input mem_e memory, input bit double_bit);
    row_s one[$];
    row_s probe_rows[$];
    int unsigned previous;
    int unsigned pass_count[2];
    ras_kind_e kind;
    kind = double_bit ? RAS_UNCORRECTABLE : RAS_CORRECTABLE;
    scrub_interval = 3;
    build_rows.delete();
    random_rows(build_rows, 300, 200, 0, 0);
    build(1'b0);

    if (memory == MEM_TABLE) begin
      one.push_back(make_row(random_word(), 0, 0));
      inject_table.single_bit <= !double_bit;
      inject_table.double_bit <= double_bit;
    end else begin
      one.push_back(build_rows[0]);
      one[0].rowid = 64'hD0D0;
      inject_overflow.single_bit <= !double_bit;
      inject_overflow.double_bit <= double_bit;
    end
    fork
      begin
        @(posedge clk);
        while (!(taken_table || taken_overflow)) @(posedge clk);
        inject_table <= '0;
        inject_overflow <= '0;
      end
    join_none
    run_job(HT_OP_BUILD, JOIN_INNER, 1'b0, one);
    check_done("build with injection", CC_SUCCESS, 1, 1, 8'h00);
    if (inject_table != '0 || inject_overflow != '0) begin
      fail("injection not taken");
    end
    build_rows.push_back(one[0]);

    previous = done_count;
    for (int pass = 0; pass < 2; pass++) begin
      scrub_pass();
      pass_count[pass] = ras_count(kind, memory);
      $display("scrub pass %0d: %0d %s events in %s, %0d in all", pass + 1, pass_count[pass],
               kind.name(), memory.name(), ras_count(RAS_CORRECTABLE, MEM_TABLE) +
               ras_count(RAS_CORRECTABLE, MEM_OVERFLOW) +
               ras_count(RAS_UNCORRECTABLE, MEM_TABLE) +
               ras_count(RAS_UNCORRECTABLE, MEM_OVERFLOW));
      if (pass_count[pass] != (pass == 0 || double_bit ? 1 : 0)) begin
        fail($sformatf("scrub pass %0d found the injected word %0d times", pass + 1,
                       pass_count[pass]));
      end
      if (ras_count(RAS_UNCORRECTABLE, MEM_TABLE) + ras_count(RAS_UNCORRECTABLE, MEM_OVERFLOW) +
          ras_count(RAS_CORRECTABLE, MEM_TABLE) + ras_count(RAS_CORRECTABLE, MEM_OVERFLOW) !=
          pass_count[pass]) begin
        fail($sformatf("scrub pass %0d reported other words", pass + 1));
      end
      if (last_ras.valid && pass_count[pass] != 0 && last_ras.unit != UNIT_TABLE) begin
        fail("scrub event does not name the hash table");
      end
    end
    if (done_count != previous) begin
      fail("the scrubber ended a job");
    end

    probe_rows = build_rows;
    probe_rows.shuffle();
    if (double_bit) begin
      previous = done_count;
      send_command(HT_OP_PROBE, JOIN_INNER, 1'b0);
      fork
        drive_rows(probe_rows, 1'b0, 1'b0);
      join_none
      wait_done(previous, 100_000);
      if (last_done.code != CC_ECC_ERROR || last_done.error_address[27:24] != memory) begin
        fail($sformatf("probe over a word the scrubber left gave code %0h address %0h",
                       last_done.code, last_done.error_address));
      end
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      disable fork;
      in_valid <= 1'b0;
      @(posedge clk);
    end else begin
      logic [7:0] expected[$];
      longint unsigned records;
      expected_output(probe_rows, JOIN_INNER, 1'b0, expected, records);
      run_job(HT_OP_PROBE, JOIN_INNER, 1'b0, probe_rows);
      check_done("probe after the scrub", CC_SUCCESS, probe_rows.size(), records, 8'h00);
      check_output("probe after the scrub", expected);
    end
  endtask

  // Probe rate at half fill with uniform random keys
  task automatic test_rate(input int unsigned capacity, input int unsigned probes);
    /*verilator no_inline_task*/
    row_s probe_rows[$];
    longint unsigned start;
    real rate;
    int unsigned previous;
    build_rows.delete();
    full_beats = 1'b1;
    for (int index = 0; index < int'(capacity / 2); index++) begin
      build_rows.push_back(make_row(random_word(), 0, 0));
    end
    run_job(HT_OP_CLEAR, JOIN_INNER, 1'b0, build_rows);
    start = cycle;
    run_job(HT_OP_BUILD, JOIN_INNER, 1'b0, build_rows);
    check_done("rate build", CC_SUCCESS, build_rows.size(), build_rows.size(), 8'h00);
    $display("build rate: %0.2f inserts per cycle (%0d rows in %0d cycles, empty to half fill)",
             real'(build_rows.size()) / real'(done_cycle - start), build_rows.size(),
             done_cycle - start);
    for (int index = 0; index < int'(probes); index++) begin
      probe_rows.push_back(build_rows[$urandom_range(build_rows.size()-1)]);
      probe_rows[$].rowid = 64'(index);
    end
    previous = done_count;
    out_bytes_q.delete();
    out_lasts = 0;
    send_command(HT_OP_PROBE, JOIN_INNER, 1'b0);
    start = cycle;
    drive_rows(probe_rows, 1'b0, 1'b0);
    wait_done(previous, 200_000);
    rate = real'(probes) / real'(done_cycle - start);
    $display("probe rate: %0.2f probes per cycle (%0d probes in %0d cycles, half fill)", rate,
             probes, done_cycle - start);
    begin
      logic [7:0] expected[$];
      longint unsigned records;
      expected_output(probe_rows, JOIN_INNER, 1'b0, expected, records);
      check_output("rate probe", expected);
    end
    if (rate < 3.2) begin
      fail("probe rate below 3.2 per cycle");
    end
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    string test;
    int unsigned seed_arg;
    int unsigned rows;
    if (!$value$plusargs("test=%s", test)) test = "join";
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("rows=%d", rows)) rows = 1000;
    if ($value$plusargs("scrub=%d", scrub_interval)) scrub_on = 1'b1;
    process::self().srandom(seed_arg);
    seed = {$urandom, $urandom};
    reset_dut();

    case (test)
      "clear": test_clear();
      "join": begin
        int unsigned pool;
        int unsigned nulls;
        bit key1;
        if (!$value$plusargs("pool=%d", pool)) pool = rows;
        if (!$value$plusargs("nulls=%d", nulls)) nulls = 0;
        key1 = $test$plusargs("key1");
        test_join(JOIN_INNER, key1, rows, pool, nulls);
        test_join(JOIN_SEMI, key1, rows, pool, nulls);
        test_join(JOIN_ANTI, key1, rows, pool, nulls);
      end
      "adjacent": test_adjacent($test$plusargs("key1"));
      "capacity": test_capacity();
      "fill": test_fill(CAPACITY);
      "ecc": test_ecc(!$test$plusargs("single"));
      "ecc_chunk": test_ecc_chunk();
      "abort": test_abort();
      "reset": test_reset($test$plusargs("probe"));
      "rate": test_rate(CAPACITY, rows);
      "chain_overflow": test_chain_overflow();
      "empty": test_empty();
      "input_error": test_input_error();
      "input_poison": test_input_poison($test$plusargs("build"));
      "queue_parity": test_queue_parity($test$plusargs("result"));
      "duplicates": test_duplicates($test$plusargs("one_more"));
      "scrub": test_scrub($test$plusargs("chunk") ? MEM_OVERFLOW : MEM_TABLE,
                          $test$plusargs("double"));
      "scrub_retire": test_scrub_retire();
      "retire_count": test_retire_count();
      "retire_count_cycle": test_retire_count_cycle();
      "bank_count_cycle": test_bank_count_cycle();
      default: fail($sformatf("unknown test %s", test));
    endcase

    repeat (20) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

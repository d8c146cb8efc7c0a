// Unit testbench of the merge-join stage against nested loops over both sorted sides.
module tb;

  import rh_pkg::*;

  localparam int unsigned BUFFER_DEPTH = 2048;
  localparam int unsigned FLUSH_LIMIT = 16;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;

  typedef struct {
    bit          key0_present;
    logic [63:0] key0;
    bit          key1_present;
    logic [63:0] key1;
    logic [63:0] rowid;
    bit          poison;
  } record_s;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       flush = 1'b0;
  logic                       start = 1'b0;
  join_e                      join_type = JOIN_INNER;
  logic                       key1_enable = 1'b0;
  logic                       a_valid = 1'b0;
  logic                       a_ready;
  sort_rec_t [SORT_LANES-1:0] a_records = '0;
  logic      [SORT_LANES-1:0] a_lane_valid = '0;
  logic                       a_end = 1'b0;
  logic                       b_valid = 1'b0;
  logic                       b_ready;
  sort_rec_t [SORT_LANES-1:0] b_records = '0;
  logic      [SORT_LANES-1:0] b_lane_valid = '0;
  logic                       b_end = 1'b0;
  logic                       b_rewind_valid;
  logic                       b_rewind_ready = 1'b0;
  logic                       b_again;
  logic      [          39:0] b_rewind_index;
  logic                       out_valid;
  logic                       out_ready = 1'b0;
  wr_bytes_t                  out_bytes;
  logic                       done_valid;
  logic      [          63:0] done_rows_out;
  logic                       done_poison;
  logic                       order_error;
  bit                         order_expected = 1'b0;  // a side is damaged on purpose
  logic                       order_error_q = 1'b0;
  ras_event_t                 join_ras_event;
  ras_scrub_t                 ras_join_scrub = '0;
  ras_event_t                 join_ras_scrub_event;
  int unsigned                read_corrected;
  logic                       corrected;
  int unsigned                flagged_corrected;  // corrections reported for FLAGS
  int unsigned                scrub_corrected;
  int unsigned                scrub_other;
  ras_event_t                 parity_events[$];  // queue parity errors, kept apart

  // Group buffer errors found by replays and by the scrubber
  always @(posedge clk) begin
    if (rst_n && corrected) flagged_corrected++;
    if (rst_n && join_ras_event.valid && join_ras_event.kind == RAS_PARITY) begin
      parity_events.push_back(join_ras_event);
    end else if (rst_n && join_ras_event.valid) begin
      if (join_ras_event.memory != MEM_MERGE_GROUP || join_ras_event.unit != UNIT_SORT ||
          join_ras_event.kind != RAS_CORRECTABLE) begin
        $display("unexpected group buffer event %p", join_ras_event);
        scrub_other++;
      end else begin
        read_corrected++;
      end
    end
    if (rst_n && join_ras_scrub_event.valid) begin
      if (join_ras_scrub_event.memory != MEM_MERGE_GROUP || join_ras_scrub_event.unit != UNIT_SORT
          || join_ras_scrub_event.kind != RAS_CORRECTABLE || join_ras_scrub_event.address != 0)
      begin
        $display("unexpected scrub event %p", join_ras_scrub_event);
        scrub_other++;
      end else begin
        scrub_corrected++;
      end
    end
  end

  always #1 clk = ~clk;

  rh_sort_join u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (start),
      .join_type     (join_type),
      .key1_enable   (key1_enable),
      .a_valid       (a_valid),
      .a_ready       (a_ready),
      .a_records     (a_records),
      .a_lane_valid  (a_lane_valid),
      .a_end         (a_end),
      .b_valid       (b_valid),
      .b_ready       (b_ready),
      .b_records     (b_records),
      .b_lane_valid  (b_lane_valid),
      .b_end         (b_end),
      .b_rewind_valid(b_rewind_valid),
      .b_rewind_ready(b_rewind_ready),
      .b_rewind_index(b_rewind_index),
      .b_rewind_end  (),
      .b_release     (),
      .b_again       (b_again),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_bytes     (out_bytes),
      .done_valid    (done_valid),
      .done_rows_out (done_rows_out),
      .done_poison   (done_poison),
      .order_error   (order_error),
      .corrected     (corrected),
      .join_ras_event(join_ras_event),
      .ras_join_scrub(ras_join_scrub),
      .join_ras_scrub_event(join_ras_scrub_event),
      .ras_join_inject('0),
      .join_ras_inject_taken()
  );

  // ==========================================================================
  // TEST STATE
  // ==========================================================================
  int unsigned            errors = 0;
  longint unsigned        cycle = 0;
  int unsigned            gap_percent = 0;
  int unsigned            stall_percent = 0;
  int unsigned            rewind_stall_percent = 0;
  bit                     full_beats = 1'b0;  // four records in every beat
  bit                     providers_on = 1'b0;
  record_s                side_a                                           [$];
  record_s                side_b                                           [$];
  logic            [ 7:0] out_bytes_q                                      [$];
  int unsigned            out_lasts = 0;
  int unsigned            out_beats = 0;
  int unsigned            done_count = 0;
  longint unsigned        done_cycle;
  logic            [63:0] last_rows_out;
  logic                   last_poison;
  int unsigned            rewinds = 0;
  longint unsigned        next_rowid = 64'h10;
  longint unsigned        watchdog_cycles = WATCHDOG_CYCLES;
  logic            [ 7:0] fail_code_seen = '0;
  longint unsigned        fail_cycle = 0;

  function automatic void fail(input string text);
    $display("ERROR at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  initial void'($value$plusargs("watchdog=%d", watchdog_cycles));

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $display("watchdog expired");
      $display("join state %0d, side heads %0d %0d, rewind %0d, output %0d", u_dut.u_core.state_q,
               u_dut.a_join_head_valid, u_dut.b_join_head_valid, b_rewind_valid, out_valid);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ==========================================================================
  // KEYS
  // ==========================================================================
  // Sort order and match rule written from the specification: nulls first,
  // key 1 only with key1_enable, row identifier last.
  function automatic logic [193:0] order_of(input record_s record, input bit use_key1);
    if (use_key1) begin
      return {record.key0_present, record.key0, record.key1_present, record.key1, record.rowid};
    end
    return {record.key0_present, record.key0, 1'b0, 64'd0, record.rowid};
  endfunction

  function automatic bit keys_match(input record_s probe, input record_s build, input bit use_key1);
    if (!probe.key0_present || !build.key0_present || probe.key0 != build.key0) return 1'b0;
    if (use_key1) begin
      if (!probe.key1_present || !build.key1_present || probe.key1 != build.key1) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void sort_side(ref record_s side[$], input bit use_key1);
    side.sort() with (order_of(item, use_key1));
  endfunction

  // ==========================================================================
  // SIDE A PROVIDER
  // ==========================================================================
  int unsigned a_pointer;
  int unsigned a_lanes;
  bit          a_offer;
  bit          a_sent_end;
  bit          a_extra_end;  // the end travels on a beat with no record

  function automatic sort_rec_t to_sort_rec(input record_s record, input bit side);
    sort_rec_t value;
    value.key.key0_present = record.key0_present;
    value.key.key0 = record.key0;
    value.key.key1_present = record.key1_present;
    value.key.key1 = record.key1;
    value.key.rowid = record.rowid;
    value.side = side;
    value.run_last = 1'b0;
    value.poison = record.poison;
    return value;
  endfunction

  always @(posedge clk) begin
    if (!providers_on) begin
      a_offer    = 1'b0;
      a_pointer  = 0;
      a_sent_end = 1'b0;
      a_valid <= 1'b0;
    end else begin
      if (a_offer && a_ready) begin
        a_offer = 1'b0;
        a_pointer += a_lanes;
        if (a_end) a_sent_end = 1'b1;
      end
      if (!a_offer && !a_sent_end && $urandom_range(99) >= gap_percent) begin
        int unsigned left;
        sort_rec_t [SORT_LANES-1:0] records;
        logic [SORT_LANES-1:0] lane_valid;
        left = side_a.size() - a_pointer;
        a_lanes = full_beats ? SORT_LANES : $urandom_range(SORT_LANES, 1);
        if (a_lanes > left) a_lanes = left;
        records = '0;
        lane_valid = '0;
        for (int lane = 0; lane < int'(a_lanes); lane++) begin
          records[lane] = to_sort_rec(side_a[a_pointer+lane], 1'b0);
          lane_valid[lane] = 1'b1;
        end
        a_offer = 1'b1;
        a_records <= records;
        a_lane_valid <= lane_valid;
        a_end <= (left == a_lanes) && (!a_extra_end || left == 0);
      end
      a_valid <= a_offer;
    end
  end

  // ==========================================================================
  // SIDE B PROVIDER
  // ==========================================================================
  // A rewind drops the beat on offer and restarts at the requested record.
  int unsigned        b_pointer;
  int unsigned        b_lanes;
  bit                 b_offer;
  bit                 b_sent_end;
  bit                 b_extra_end;
  logic        [39:0] rewind_indexes[$];

  always @(posedge clk) begin
    if (!providers_on) begin
      b_offer    = 1'b0;
      b_pointer  = 0;
      b_sent_end = 1'b0;
      b_valid        <= 1'b0;
      b_rewind_ready <= 1'b0;
    end else begin
      if (b_rewind_valid && b_rewind_ready) begin
        if (b_offer && b_ready) begin
          fail("side B beat taken in the cycle of a rewind");
        end
        rewinds++;
        rewind_indexes.push_back(b_rewind_index);
        if (b_rewind_index >= 40'(side_b.size())) begin
          fail($sformatf("rewind to record %0d of %0d", b_rewind_index, side_b.size()));
        end
        b_offer    = 1'b0;
        b_pointer  = int'(b_rewind_index);
        b_sent_end = 1'b0;
      end else if (b_offer && b_ready) begin
        b_offer = 1'b0;
        b_pointer += b_lanes;
        if (b_end) b_sent_end = 1'b1;
      end
      if (!b_offer && !b_sent_end && $urandom_range(99) >= gap_percent) begin
        int unsigned left;
        sort_rec_t [SORT_LANES-1:0] records;
        logic [SORT_LANES-1:0] lane_valid;
        left = side_b.size() - b_pointer;
        b_lanes = full_beats ? SORT_LANES : $urandom_range(SORT_LANES, 1);
        if (b_lanes > left) b_lanes = left;
        records = '0;
        lane_valid = '0;
        for (int lane = 0; lane < int'(b_lanes); lane++) begin
          records[lane] = to_sort_rec(side_b[b_pointer+lane], 1'b1);
          lane_valid[lane] = 1'b1;
        end
        b_offer = 1'b1;
        b_records <= records;
        b_lane_valid <= lane_valid;
        b_end <= (left == b_lanes) && (!b_extra_end || left == 0);
      end
      b_valid <= b_offer;
      b_rewind_ready <= ($urandom_range(99) >= rewind_stall_percent);
    end
  end

  // ==========================================================================
  // REWIND NOTICE
  // ==========================================================================
  // Once the join says that the group will be asked for again, a rewind must
  // come before the next release.
  bit          again_pending = 1'b0;
  int unsigned again_notices = 0;

  always @(posedge clk) begin
    if (!providers_on) begin
      again_pending = 1'b0;
    end else begin
      if (b_rewind_valid && b_rewind_ready) begin
        if (again_pending) again_notices++;
        again_pending = 1'b0;
      end else if (b_again) begin
        again_pending = 1'b1;
      end
      if (again_pending && u_dut.b_release) fail("a rewind was announced and the group released");
    end
  end

  // ==========================================================================
  // OUTPUT AND DONE MONITORS
  // ==========================================================================
  always @(posedge clk) begin
    if (out_valid && out_ready) begin
      out_beats++;
      if (out_lasts != 0) begin
        fail("output beat after the closing beat");
      end
      if (out_bytes.count > 64) begin
        fail($sformatf("beat with %0d bytes", out_bytes.count));
      end
      for (int index = 0; index < int'(out_bytes.count) && index < 64; index++) begin
        out_bytes_q.push_back(out_bytes.data[index*8+:8]);
      end
      if (out_bytes.last) out_lasts++;
    end
    out_ready <= ($urandom_range(99) >= stall_percent);
    if (rst_n && order_error && !order_error_q && !order_expected) begin
      fail("order error on sorted sides");
    end
    // The sort unit takes its completion code from the first cycle of the error
    if (rst_n && order_error && !order_error_q) begin
      fail_code_seen = (done_poison ? CC_ECC_ERROR : CC_SORT_ORDER);
      fail_cycle = cycle;
    end
    order_error_q <= order_error;
    if (done_valid) begin
      done_count++;
      done_cycle = cycle;
      last_rows_out = done_rows_out;
      last_poison = done_poison;
    end
  end

  // ==========================================================================
  // REFERENCE
  // ==========================================================================
  function automatic void push_rowid(ref logic [7:0] bytes[$], input logic [63:0] rowid);
    for (int index = 0; index < 8; index++) bytes.push_back(rowid[index*8+:8]);
  endfunction

  // Nested loops over the sorted sides
  function automatic void expected_output(input join_e kind, input bit use_key1,
                                          ref logic [7:0] bytes[$], ref longint unsigned records);
    bytes.delete();
    records = 0;
    foreach (side_a[probe]) begin
      int unsigned found = 0;
      foreach (side_b[build]) begin
        if (keys_match(side_a[probe], side_b[build], use_key1)) begin
          found++;
          if (kind == JOIN_INNER) begin
            push_rowid(bytes, side_a[probe].rowid);
            push_rowid(bytes, side_b[build].rowid);
            records++;
          end
        end
      end
      if ((kind == JOIN_SEMI && found != 0) || (kind == JOIN_ANTI && found == 0)) begin
        push_rowid(bytes, side_a[probe].rowid);
        records++;
      end
    end
  endfunction

  // Inner joins read a build group again for every probe row after the
  // first when the group does not fit the buffer.
  function automatic int unsigned expected_rewinds(input join_e kind, input bit use_key1);
    int unsigned total = 0;
    int unsigned first = 0;
    if (kind != JOIN_INNER) return 0;
    while (first < side_b.size()) begin
      int unsigned last = first;
      while (last + 1 < side_b.size() && keys_match(
          side_b[first], side_b[last+1], use_key1
      )) begin
        last++;
      end
      if (last - first + 1 > BUFFER_DEPTH) begin
        int unsigned probes = 0;
        foreach (side_a[probe]) begin
          if (keys_match(side_a[probe], side_b[first], use_key1)) probes++;
        end
        if (probes > 1) total += probes - 1;
      end
      first = last + 1;
    end
    return total;
  endfunction

  function automatic bit any_poison();
    foreach (side_a[index]) if (side_a[index].poison) return 1'b1;
    foreach (side_b[index]) if (side_b[index].poison) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // PASSES
  // ==========================================================================
  task automatic begin_pass(input join_e kind, input bit use_key1);
    /*verilator no_inline_task*/
    out_bytes_q.delete();
    rewind_indexes.delete();
    out_lasts   = 0;
    out_beats   = 0;
    rewinds     = 0;
    again_notices = 0;
    a_extra_end = ($urandom_range(3) == 0);
    b_extra_end = ($urandom_range(3) == 0);
    @(posedge clk);
    join_type    <= kind;
    key1_enable  <= use_key1;
    start        <= 1'b1;
    providers_on <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  // Runs one pass to its done and checks everything it produced. A bound of
  // 0 leaves the cycle count unchecked.
  task automatic run_pass(input string what, input join_e kind, input bit use_key1,
                          input longint unsigned cycle_bound);
    /*verilator no_inline_task*/
    logic [7:0] expected[$];
    longint unsigned records;
    longint unsigned started;
    int unsigned previous;
    int unsigned want_rewinds;
    expected_output(kind, use_key1, expected, records);
    want_rewinds = expected_rewinds(kind, use_key1);
    previous = done_count;
    begin_pass(kind, use_key1);
    started = cycle;
    while (done_count == previous) @(posedge clk);
    @(posedge clk);
    providers_on <= 1'b0;
    if (done_count != previous + 1)
      fail($sformatf("%s: %0d done pulses", what, done_count - previous));
    if (!a_sent_end || !b_sent_end) fail($sformatf("%s: done before both sides were taken", what));
    if (out_lasts != 1) fail($sformatf("%s: %0d closing beats", what, out_lasts));
    if (last_rows_out != records) begin
      fail($sformatf("%s: done_rows_out %0d, expected %0d", what, last_rows_out, records));
    end
    if (last_poison != any_poison()) begin
      fail($sformatf("%s: done_poison %0d, expected %0d", what, last_poison, any_poison()));
    end
    if (rewinds != want_rewinds) begin
      fail($sformatf("%s: %0d rewinds, expected %0d", what, rewinds, want_rewinds));
    end
    foreach (rewind_indexes[index]) begin
      int unsigned at;
      at = int'(rewind_indexes[index]);
      if (at < side_b.size() && at > 0 && keys_match(side_b[at-1], side_b[at], use_key1)) begin
        fail($sformatf("%s: rewind to record %0d, inside its key group", what, at));
      end
    end
    if (out_bytes_q.size() != expected.size()) begin
      fail($sformatf("%s: %0d output bytes, expected %0d", what, out_bytes_q.size(), expected.size()
           ));
    end
    foreach (expected[index]) begin
      if (index >= out_bytes_q.size()) break;
      if (out_bytes_q[index] != expected[index]) begin
        fail($sformatf(
             "%s: output byte %0d is %0h, expected %0h",
             what,
             index,
             out_bytes_q[index],
             expected[index]
             ));
        break;
      end
    end
    if (cycle_bound != 0 && done_cycle - started > cycle_bound) begin
      fail($sformatf("%s: %0d cycles, bound %0d", what, done_cycle - started, cycle_bound));
    end
    $display("%s: %s, %0d probe rows, %0d build rows, %0d records, %0d rewinds (%0d announced), %0d cycles",
             what, kind.name(), side_a.size(), side_b.size(), records, rewinds, again_notices,
             done_cycle - started);
  endtask

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // Pool keys include the extreme values, so nothing relies on a sentinel
  function automatic logic [63:0] pool_key(input int unsigned pick, input logic [63:0] salt);
    if (pick == 0) return 64'd0;
    if (pick == 1) return '1;
    return {salt[63:32] ^ 32'(pick * 32'h9E37_79B9), 32'(pick)};
  endfunction

  function automatic record_s make_record(input int unsigned pick0, input int unsigned pick1,
                                          input bit use_key1, input int unsigned null_percent);
    record_s record;
    record.key0_present = ($urandom_range(99) >= null_percent);
    record.key0 = record.key0_present ? pool_key(pick0, 64'h0123_4567_89AB_CDEF) : 64'd0;
    if (use_key1) begin
      record.key1_present = ($urandom_range(99) >= null_percent);
      record.key1 = record.key1_present ? pool_key(pick1, 64'hFEDC_BA98_7654_3210) : 64'd0;
    end else begin
      // Ignored without key1_enable, so anything may travel there
      record.key1_present = $urandom_range(1);
      record.key1 = random_word();
    end
    record.rowid = {$urandom, 32'(next_rowid)};
    next_rowid++;
    record.poison = 1'b0;
    return record;
  endfunction

  function automatic void random_side(ref record_s side[$], input int unsigned rows,
                                      input int unsigned pool0, input int unsigned pool1,
                                      input int unsigned offset, input int unsigned stride,
                                      input bit use_key1, input int unsigned null_percent);
    side.delete();
    for (int index = 0; index < int'(rows); index++) begin
      int unsigned pick0;
      pick0 = offset + stride * $urandom_range(pool0 - 1);
      side.push_back(make_record(pick0, $urandom_range(pool1 - 1), use_key1, null_percent));
    end
    sort_side(side, use_key1);
  endfunction

  function automatic join_e parse_join(input string name);
    if (name == "semi") return JOIN_SEMI;
    if (name == "anti") return JOIN_ANTI;
    return JOIN_INNER;
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_random(input join_e kind, input int unsigned rows, input int unsigned pool,
                             input bit use_key1, input int unsigned null_percent,
                             input int unsigned passes);
    /*verilator no_inline_task*/
    for (int pass = 0; pass < int'(passes); pass++) begin
      random_side(side_a, $urandom_range(rows, rows / 2), pool, use_key1 ? 4 : 1, 0, 1, use_key1,
                  null_percent);
      random_side(side_b, $urandom_range(rows, rows / 2), pool, use_key1 ? 4 : 1, 0, 1, use_key1,
                  null_percent);
      run_pass($sformatf("random pass %0d", pass), kind, use_key1, 0);
    end
  endtask

  // Random join types, sizes and duplicate rates back to back
  task automatic test_mixed(input int unsigned passes);
    /*verilator no_inline_task*/
    for (int pass = 0; pass < int'(passes); pass++) begin
      join_e kind;
      bit use_key1;
      int unsigned pool;
      kind = join_e'($urandom_range(2));
      use_key1 = $urandom_range(1);
      pool = 1 + $urandom_range(300);
      random_side(side_a, $urandom_range(400), pool, use_key1 ? 3 : 1, 0, 1, use_key1,
                  $urandom_range(3) == 0 ? 10 : 0);
      random_side(side_b, $urandom_range(400), pool, use_key1 ? 3 : 1, 0, 1, use_key1,
                  $urandom_range(3) == 0 ? 10 : 0);
      run_pass($sformatf("mixed pass %0d", pass), kind, use_key1, 0);
    end
  endtask

  task automatic test_empty();
    /*verilator no_inline_task*/
    for (int kind = 0; kind < 3; kind++) begin
      side_a.delete();
      side_b.delete();
      run_pass("both sides empty", join_e'(kind), 1'b0, 200);
      random_side(side_a, 40, 10, 1, 0, 1, 1'b0, 10);
      run_pass("side B empty", join_e'(kind), 1'b0, 0);
      side_a.delete();
      random_side(side_b, 40, 10, 1, 0, 1, 1'b0, 10);
      run_pass("side A empty", join_e'(kind), 1'b0, 0);
    end
  endtask

  // Keys of the two sides never meet. Alternating keys must go at one probe
  // row per cycle, and a random mix at one record of either side per cycle.
  task automatic test_no_match(input int unsigned rows);
    /*verilator no_inline_task*/
    full_beats = 1'b1;
    for (int kind = 0; kind < 3; kind++) begin
      side_a.delete();
      side_b.delete();
      for (int index = 0; index < int'(rows); index++) begin
        side_a.push_back(make_record(0, 0, 1'b0, 0));
        side_a[index].key0 = 64'(4 * index + 2);
        side_b.push_back(make_record(0, 0, 1'b0, 0));
        side_b[index].key0 = 64'(4 * index + 4);
      end
      run_pass("alternating keys", join_e'(kind), 1'b0, rows + 100);
      random_side(side_a, rows, rows, 1, 2, 2, 1'b0, 0);
      random_side(side_b, rows, rows, 1, 3, 2, 1'b0, 0);
      run_pass("no matches", join_e'(kind), 1'b0, 2 * rows + 100);
      side_b.delete();
      run_pass("no build side", join_e'(kind), 1'b0, rows + 100);
    end
  endtask

  // Every key equal on both sides: semi and anti must see the build group
  // once, so the pass takes about one cycle per row of the longer side.
  task automatic test_all_equal(input join_e kind, input int unsigned rows);
    /*verilator no_inline_task*/
    full_beats = 1'b1;
    random_side(side_a, rows, 1, 1, 7, 1, 1'b0, 0);
    random_side(side_b, rows, 1, 1, 7, 1, 1'b0, 0);
    run_pass("all keys equal", kind, 1'b0, rows + rows / 4 + 100);
  endtask

  // Buffered groups replayed for many probe rows at one result per cycle
  task automatic test_replay_rate();
    /*verilator no_inline_task*/
    full_beats = 1'b1;
    random_side(side_a, 64, 1, 1, 9, 1, 1'b0, 0);
    random_side(side_b, 512, 1, 1, 9, 1, 1'b0, 0);
    run_pass("replay rate", JOIN_INNER, 1'b0, 64 * 512 + 64 * 512 / 20 + 200);
    random_side(side_a, 1000, 500, 1, 0, 1, 1'b0, 0);
    side_b = side_a;
    foreach (side_b[index]) side_b[index].rowid = random_word();
    sort_side(side_b, 1'b0);
    run_pass("one to one", JOIN_INNER, 1'b0, 0);
  endtask

  // A build group past the buffer with several probe rows of its key, and
  // smaller groups around it
  task automatic test_big_group(input bit use_key1);
    /*verilator no_inline_task*/
    record_s extra[$];
    int unsigned big;
    big = BUFFER_DEPTH + 1 + $urandom_range(400);
    random_side(side_b, 600, 40, 2, 0, 1, use_key1, 5);
    for (int index = 0; index < int'(big); index++) begin
      side_b.push_back(make_record(17, 1, use_key1, 0));
    end
    sort_side(side_b, use_key1);
    random_side(side_a, 120, 40, 2, 0, 1, use_key1, 5);
    for (int index = 0; index < 4; index++) side_a.push_back(make_record(17, 1, use_key1, 0));
    sort_side(side_a, use_key1);
    run_pass("big group", JOIN_INNER, use_key1, 0);
    run_pass("big group", JOIN_SEMI, use_key1, 0);
    run_pass("big group", JOIN_ANTI, use_key1, 0);
    // Exactly the buffer size stays on chip
    side_b.delete();
    for (int index = 0; index < int'(BUFFER_DEPTH); index++) begin
      side_b.push_back(make_record(23, 1, use_key1, 0));
    end
    side_b.push_back(make_record(24, 1, use_key1, 0));
    side_a.delete();
    for (int index = 0; index < 3; index++) side_a.push_back(make_record(23, 1, use_key1, 0));
    side_a.push_back(make_record(24, 1, use_key1, 0));
    side_a.push_back(make_record(24, 1, use_key1, 0));
    sort_side(side_a, use_key1);
    sort_side(side_b, use_key1);
    run_pass("group of buffer size", JOIN_INNER, use_key1, 0);
  endtask

  task automatic test_nulls(input bit use_key1);
    /*verilator no_inline_task*/
    for (int kind = 0; kind < 3; kind++) begin
      random_side(side_a, 300, 20, use_key1 ? 3 : 1, 0, 1, use_key1, 30);
      random_side(side_b, 300, 20, use_key1 ? 3 : 1, 0, 1, use_key1, 30);
      run_pass("nulls on both sides", join_e'(kind), use_key1, 0);
      random_side(side_a, 200, 20, use_key1 ? 3 : 1, 0, 1, use_key1, 100);
      random_side(side_b, 200, 20, use_key1 ? 3 : 1, 0, 1, use_key1, 0);
      run_pass("null probe side", join_e'(kind), use_key1, 0);
      random_side(side_a, 200, 20, use_key1 ? 3 : 1, 0, 1, use_key1, 0);
      random_side(side_b, 200, 20, use_key1 ? 3 : 1, 0, 1, use_key1, 100);
      run_pass("null build side", join_e'(kind), use_key1, 0);
    end
  endtask

  task automatic test_poison();
    /*verilator no_inline_task*/
    for (int kind = 0; kind < 3; kind++) begin
      random_side(side_a, 100, 30, 1, 0, 1, 1'b0, 0);
      random_side(side_b, 100, 30, 1, 0, 1, 1'b0, 0);
      run_pass("no poison", join_e'(kind), 1'b0, 0);
      side_a[$urandom_range(side_a.size()-1)].poison = 1'b1;
      run_pass("poison on side A", join_e'(kind), 1'b0, 0);
      random_side(side_b, 100, 30, 1, 0, 1, 1'b0, 0);
      random_side(side_a, 100, 30, 1, 0, 1, 1'b0, 0);
      side_b[side_b.size()-1].poison = 1'b1;
      run_pass("poison on the last build row", join_e'(kind), 1'b0, 0);
    end
  endtask

  // A flip injected on the first group buffer write is corrected by each
  // replay read, then repaired once by the scrubber, which walks the written
  // words with a request every cycle. The inject port is forced, because the
  // unit has no injection of its own into this buffer.
  task automatic test_scrub();
    /*verilator no_inline_task*/
    side_b.delete();
    side_a.delete();
    for (int index = 0; index < 5; index++) side_b.push_back(make_record(31, 1, 1'b0, 0));
    for (int index = 0; index < 3; index++) side_a.push_back(make_record(31, 1, 1'b0, 0));
    sort_side(side_a, 1'b0);
    sort_side(side_b, 1'b0);
    fork
      begin
        force u_dut.u_core.u_group_buffer.inject = '{single_bit: 1'b1, double_bit: 1'b0};
        do @(negedge clk); while (!u_dut.u_core.u_group_buffer.inject_taken);
        // Hold the flip through the clock edge that stores the write
        @(negedge clk);
        release u_dut.u_core.u_group_buffer.inject;
      end
    join_none
    run_pass("group with a flipped word", JOIN_INNER, 1'b0, 0);
    if (read_corrected != 2) fail($sformatf("%0d corrected replay reads, expected 2",
                                            read_corrected));
    if (flagged_corrected != 2) fail($sformatf("%0d corrected replay reads reported for FLAGS",
                                               flagged_corrected));
    for (int pass = 0; pass < 2; pass++) begin
      @(negedge clk);
      ras_join_scrub = '{enable: 1'b1, request: 1'b1};
      repeat (4 * BUFFER_DEPTH + 16) @(negedge clk);
      ras_join_scrub = '0;
      repeat (4) @(negedge clk);
      if (scrub_corrected != 1) begin
        fail($sformatf("after scrub period %0d: %0d corrected scrub events, expected 1", pass,
                       scrub_corrected));
      end
    end
    if (scrub_other != 0) fail("group buffer events of another kind or address");
    run_pass("group after the scrub", JOIN_INNER, 1'b0, 0);
    if (read_corrected != 2) fail("a replay read after the scrub found an error");
    if (flagged_corrected != 2) fail("a scrub correction was reported for FLAGS");
  endtask

  // Flush at a random point of a pass, then a clean pass. Inner passes over
  // a group past the buffer are flushed with a rewind pending or while a
  // rewound group streams.
  task automatic test_flush(input int unsigned rounds);
    /*verilator no_inline_task*/
    for (int round = 0; round < int'(rounds); round++) begin
      join_e kind;
      int unsigned mode;
      int unsigned previous;
      int unsigned wait_cycles;
      mode = round % 3;
      kind = (mode == 2) ? join_e'((round / 3) % 3) : JOIN_INNER;
      if (mode == 2) begin
        random_side(side_a, 400, 30, 1, 0, 1, 1'b0, 5);
        random_side(side_b, 400, 30, 1, 0, 1, 1'b0, 5);
      end else begin
        test_big_group_sides();
      end
      previous = done_count;
      begin_pass(kind, 1'b0);
      wait_cycles = 0;
      while (done_count == previous && wait_cycles < 20_000) begin
        @(posedge clk);
        wait_cycles++;
        if (mode == 0 && b_rewind_valid) break;
        if (mode == 1 && rewinds != 0 && $urandom_range(300) == 0) break;
        if (mode == 2 && $urandom_range(200) == 0) break;
      end
      if (done_count != previous || wait_cycles == 20_000) begin
        fail($sformatf("flush round %0d: the pass ended before the flush", round));
      end
      previous = done_count;
      flush        <= 1'b1;
      providers_on <= 1'b0;
      @(posedge clk);
      flush <= 1'b0;
      $display("flush round %0d: %s pass flushed after %0d cycles, %0d output beats, %0d rewinds",
               round, kind.name(), wait_cycles, out_beats, rewinds);
      repeat (FLUSH_LIMIT) @(posedge clk);
      if (out_valid || a_ready || b_ready || b_rewind_valid) begin
        fail($sformatf("flush round %0d: still busy %0d cycles after flush", round, FLUSH_LIMIT));
      end
      repeat (200) @(posedge clk);
      if (done_count != previous) fail($sformatf("flush round %0d: done after flush", round));
      random_side(side_a, 200, 40, 1, 0, 1, 1'b0, 5);
      random_side(side_b, 200, 40, 1, 0, 1, 1'b0, 5);
      run_pass($sformatf("clean pass after flush %0d", round), join_e'(round % 3), 1'b0, 0);
    end
  endtask

  // One side is put out of order, as a scratch line written between passes
  // would leave it. The join must raise its order error, and a flush must
  // bring it back for a clean pass.
  task automatic test_disorder(input int unsigned rounds);
    /*verilator no_inline_task*/
    for (int round = 0; round < int'(rounds); round++) begin
      join_e kind;
      int unsigned previous;
      int unsigned wait_cycles;
      int unsigned place;
      kind = join_e'(round % 3);
      if (round % 4 == 3) begin
        test_big_group_sides();
      end else begin
        random_side(side_a, 300, 30, 1, 0, 1, 1'b0, 5);
        random_side(side_b, 300, 30, 1, 0, 1, 1'b0, 5);
      end
      if (round % 2 == 0) begin
        place = 1 + $urandom_range(side_a.size() - 2);
        side_a[place].key0_present = side_a[place-1].key0_present;
        side_a[place].key0 = side_a[place-1].key0;
        side_a[place].rowid = side_a[place-1].rowid - 1;
      end else begin
        place = 1 + $urandom_range(side_b.size() - 2);
        side_b[place] = side_b[place-1];
        if (side_b[place].key0_present && side_b[place].key0 != 64'd0) begin
          side_b[place].key0 = side_b[place].key0 - 1;
        end else begin
          side_b[place].rowid = side_b[place].rowid - 1;
        end
      end
      order_expected = 1'b1;
      previous = done_count;
      begin_pass(kind, 1'b0);
      wait_cycles = 0;
      while (!order_error && wait_cycles < 20_000) begin
        @(posedge clk);
        wait_cycles++;
      end
      if (!order_error && done_count != previous) begin
        fail($sformatf("disorder round %0d: no order error, and the pass ended", round));
      end else if (!order_error) begin
        fail($sformatf("disorder round %0d: no order error, and the pass hung", round));
      end
      flush        <= 1'b1;
      providers_on <= 1'b0;
      @(posedge clk);
      flush <= 1'b0;
      @(posedge clk);
      order_expected = 1'b0;
      $display("disorder round %0d: %s, side %s record %0d, order error after %0d cycles", round,
               kind.name(), (round % 2 == 0) ? "A" : "B", place, wait_cycles);
      repeat (FLUSH_LIMIT) @(posedge clk);
      if (out_valid || a_ready || b_ready || b_rewind_valid) begin
        fail($sformatf("disorder round %0d: still busy after flush", round));
      end
      random_side(side_a, 200, 40, 1, 0, 1, 1'b0, 5);
      random_side(side_b, 200, 40, 1, 0, 1, 1'b0, 5);
      run_pass($sformatf("clean pass after disorder %0d", round), join_e'(round % 3), 1'b0, 0);
    end
  endtask

  // A single flip is forced on the read-out of one stored entry of a join
  // queue in the middle of a pass, held until that entry leaves or the pass
  // has stopped. The pass must fail as a parity error of that queue, nothing
  // damaged may leave, and a clean pass must follow the flush.
  logic [1023:0] flip_value;

  function automatic bit parity_queue_ready(input string queue);
    case (queue)
      "a_beats": return u_dut.u_side_a.beat_count_q != 0 && u_dut.u_side_a.lane_q == 0 &&
          u_dut.u_side_a.beat_head.lane_valid[0];
      "b_beats": return u_dut.u_side_b.beat_count_q != 0 && u_dut.u_side_b.lane_q == 0 &&
          u_dut.u_side_b.beat_head.lane_valid[0];
      "a_window": return u_dut.a_join_head_valid && !u_dut.a_join_head.stream_end;
      "b_window": return u_dut.b_join_head_valid && !u_dut.b_join_head.stream_end;
      default: return u_dut.u_pack.count_q != 0;
    endcase
  endfunction

  function automatic bit parity_entry_left(input string queue);
    case (queue)
      "a_beats": return u_dut.u_side_a.beat_pop;
      "b_beats": return u_dut.u_side_b.beat_pop;
      "a_window": return u_dut.join_a_pop;
      "b_window": return u_dut.join_b_pop;
      default: return u_dut.u_pack.take;
    endcase
  endfunction

  task automatic test_parity(input string queue, input int unsigned rounds);
    /*verilator no_inline_task*/
    int unsigned fifo;
    case (queue)
      "a_beats": fifo = 32;
      "b_beats": fifo = 33;
      "a_window": fifo = 34;
      "b_window": fifo = 35;
      "results": fifo = 36;
      default: begin
        fail($sformatf("unknown queue %s", queue));
        return;
      end
    endcase
    for (int round = 0; round < int'(rounds); round++) begin
      join_e kind;
      logic [7:0] expected[$];
      longint unsigned records;
      int unsigned previous;
      int unsigned wait_cycles;
      int unsigned width;
      int unsigned flip_bit;
      longint unsigned flipped_at;
      kind = join_e'(round % 3);
      // Side B holds the even keys only, so every join type has output
      random_side(side_a, 300, 60, 1, 0, 1, 1'b0, 5);
      random_side(side_b, 300, 30, 1, 0, 2, 1'b0, 5);
      expected_output(kind, 1'b0, expected, records);
      parity_events.delete();
      fail_code_seen = '0;
      previous = done_count;
      begin_pass(kind, 1'b0);

      // Middle of the pass, then an entry in the queue
      wait_cycles = 0;
      do begin
        @(negedge clk);
        wait_cycles++;
      end while ((a_pointer < side_a.size() / 3 || !parity_queue_ready(queue)) &&
                 wait_cycles < 20_000 && done_count == previous);
      if (wait_cycles == 20_000 || done_count != previous) begin
        fail($sformatf("parity round %0d: no %s entry in the middle of the pass", round, queue));
        break;
      end

      // Round 0 damages a row identifier, the others any bit of the entry
      order_expected = 1'b1;
      flipped_at = cycle;
      case (queue)
        "a_beats", "b_beats": begin
          width = (queue == "a_beats") ? $bits(u_dut.u_side_a.beat_head) :
              $bits(u_dut.u_side_b.beat_head);
          flip_bit = (round == 0) ? 1 + SORT_LANES + $urandom_range(31) : $urandom_range(width - 1);
          if (queue == "a_beats") begin
            flip_value = 1024'(u_dut.u_side_a.beat_head) ^ (1024'(1) << flip_bit);
            force u_dut.u_side_a.beat_head = flip_value[$bits(u_dut.u_side_a.beat_head)-1:0];
          end else begin
            flip_value = 1024'(u_dut.u_side_b.beat_head) ^ (1024'(1) << flip_bit);
            force u_dut.u_side_b.beat_head = flip_value[$bits(u_dut.u_side_b.beat_head)-1:0];
          end
        end
        "a_window": begin
          width = $bits(u_dut.u_side_a.side_join_head);
          flip_bit = (round == 0) ? $urandom_range(31) : $urandom_range(width - 1);
          flip_value = 1024'(u_dut.u_side_a.side_join_head) ^ (1024'(1) << flip_bit);
          force u_dut.u_side_a.side_join_head = flip_value[$bits(u_dut.u_side_a.side_join_head)-1:0];
        end
        "b_window": begin
          width = $bits(u_dut.u_side_b.side_join_head);
          flip_bit = (round == 0) ? $urandom_range(31) : $urandom_range(width - 1);
          flip_value = 1024'(u_dut.u_side_b.side_join_head) ^ (1024'(1) << flip_bit);
          force u_dut.u_side_b.side_join_head = flip_value[$bits(u_dut.u_side_b.side_join_head)-1:0];
        end
        default: begin
          width = $bits(u_dut.u_pack.queue_head);
          flip_bit = (round == 0) ? $urandom_range(31) : $urandom_range(width - 1);
          flip_value = 1024'(u_dut.u_pack.queue_head) ^ (1024'(1) << flip_bit);
          force u_dut.u_pack.queue_head = flip_value[$bits(u_dut.u_pack.queue_head)-1:0];
        end
      endcase
      #0;
      wait_cycles = 0;
      while (!parity_entry_left(queue) && wait_cycles < 200) begin
        @(negedge clk);
        wait_cycles++;
      end
      @(negedge clk);
      case (queue)
        "a_beats": release u_dut.u_side_a.beat_head;
        "b_beats": release u_dut.u_side_b.beat_head;
        "a_window": release u_dut.u_side_a.side_join_head;
        "b_window": release u_dut.u_side_b.side_join_head;
        default: release u_dut.u_pack.queue_head;
      endcase

      // The pass stops: let whatever can still leave go
      wait_cycles = 0;
      while (!order_error && wait_cycles < 200) begin
        @(posedge clk);
        wait_cycles++;
      end
      repeat (300) @(posedge clk);
      $display("parity round %0d: %s, %s bit %0d of %0d flipped at cycle %0d, %0d of %0d output bytes, %s",
               round, kind.name(), queue, flip_bit, width, flipped_at, out_bytes_q.size(),
               expected.size(), order_error ? $sformatf("failed after %0d cycles",
               fail_cycle - flipped_at) : "not failed");
      if (!order_error) begin
        fail($sformatf("parity round %0d: %s flip did not fail the pass", round, queue));
      end else if (fail_code_seen != CC_ECC_ERROR) begin
        fail($sformatf("parity round %0d: the pass failed without poison, code %0h", round,
                       fail_code_seen));
      end
      if (done_count != previous) begin
        fail($sformatf("parity round %0d: done after the flip", round));
      end
      if (parity_events.size() != 1) begin
        fail($sformatf("parity round %0d: %0d parity events, expected 1", round,
                       parity_events.size()));
      end
      foreach (parity_events[index]) begin
        if (parity_events[index].unit != UNIT_SORT || parity_events[index].memory != MEM_FIFO
            || parity_events[index].address != 24'(fifo)) begin
          fail($sformatf("parity round %0d: event %p, expected unit 7, memory 5, FIFO %0d", round,
                         parity_events[index], fifo));
        end
      end
      if (out_bytes_q.size() >= expected.size()) begin
        fail($sformatf("parity round %0d: the whole output left, %0d bytes", round,
                       out_bytes_q.size()));
      end
      foreach (out_bytes_q[index]) begin
        if (index >= expected.size() || out_bytes_q[index] != expected[index]) begin
          fail($sformatf("parity round %0d: output byte %0d is %0h, expected %0h", round, index,
                         out_bytes_q[index], index < expected.size() ? expected[index] : 8'h0));
          break;
        end
      end

      flush        <= 1'b1;
      providers_on <= 1'b0;
      @(posedge clk);
      flush <= 1'b0;
      @(posedge clk);
      order_expected = 1'b0;
      repeat (FLUSH_LIMIT) @(posedge clk);
      if (out_valid || a_ready || b_ready || b_rewind_valid || order_error) begin
        fail($sformatf("parity round %0d: still busy or failing after flush", round));
      end
      parity_events.delete();
      random_side(side_a, 200, 40, 1, 0, 1, 1'b0, 5);
      random_side(side_b, 200, 40, 1, 0, 1, 1'b0, 5);
      run_pass($sformatf("clean pass after parity round %0d", round), kind, 1'b0, 0);
      if (parity_events.size() != 0) begin
        fail($sformatf("parity round %0d: parity event in the clean pass", round));
      end
    end
  endtask

  task automatic test_big_group_sides();
    /*verilator no_inline_task*/
    random_side(side_b, 100, 20, 1, 0, 1, 1'b0, 0);
    for (int index = 0; index < int'(BUFFER_DEPTH) + 100; index++) begin
      side_b.push_back(make_record(5, 0, 1'b0, 0));
    end
    sort_side(side_b, 1'b0);
    random_side(side_a, 60, 20, 1, 0, 1, 1'b0, 0);
    for (int index = 0; index < 3; index++) side_a.push_back(make_record(5, 0, 1'b0, 0));
    sort_side(side_a, 1'b0);
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    string test;
    string join_name;
    int unsigned seed_arg;
    int unsigned rows;
    int unsigned pool;
    int unsigned nulls;
    int unsigned passes;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    if (!$value$plusargs("join=%s", join_name)) join_name = "inner";
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("rewind_stall=%d", rewind_stall_percent)) rewind_stall_percent = 0;
    if (!$value$plusargs("rows=%d", rows)) rows = 500;
    if (!$value$plusargs("pool=%d", pool)) pool = rows;
    if (!$value$plusargs("nulls=%d", nulls)) nulls = 0;
    if (!$value$plusargs("passes=%d", passes)) passes = 3;
    process::self().srandom(seed_arg);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "random":
      test_random(parse_join(join_name), rows, pool, $test$plusargs("key1"), nulls, passes);
      "mixed": test_mixed(passes);
      "empty": test_empty();
      "no_match": test_no_match(rows);
      "all_equal": test_all_equal(parse_join(join_name), rows);
      "replay_rate": test_replay_rate();
      "big_group": test_big_group($test$plusargs("key1"));
      "nulls": test_nulls($test$plusargs("key1"));
      "poison": test_poison();
      "flush": test_flush(passes);
      "scrub": test_scrub();
      "disorder": test_disorder(passes);
      "parity": begin
        string queue;
        if (!$value$plusargs("queue=%s", queue)) queue = "";
        test_parity(queue, passes);
      end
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

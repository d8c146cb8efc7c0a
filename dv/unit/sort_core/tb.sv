// Unit testbench of the bitonic network and the merge tree against queue sorts of the same records.
module tb;

  import rh_pkg::*;

  localparam int unsigned LANES = SORT_LANES;
  localparam int unsigned LEAVES = NUM_LEAVES;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam real MIN_RATE = 3.9;

  typedef struct packed {
    sort_rec_t [LANES-1:0] records;
    logic [LANES-1:0]      lane_valid;
    logic                  last;        // group end or run end
  } beat_t;

  typedef enum int {
    KEYS_RANDOM,
    KEYS_POOL,
    KEYS_EQUAL,
    KEYS_EXTREMES
  } keys_e;

  // ==========================================================================
  // CLOCK, RESET AND DEVICES
  // ==========================================================================
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic                              flush = 1'b0;

  logic                              bitonic_in_valid = 1'b0;
  logic                              bitonic_in_ready;
  beat_t                             bitonic_in_beat = '0;
  logic                              bitonic_out_valid;
  logic                              bitonic_out_ready = 1'b0;
  sort_rec_t [ LANES-1:0]            bitonic_out_records;
  logic      [ LANES-1:0]            bitonic_out_lane_valid;
  logic                              bitonic_out_group_end;

  logic      [LEAVES-1:0]            leaf_valid = '0;
  logic      [LEAVES-1:0]            leaf_ready;
  sort_rec_t [LEAVES-1:0][LANES-1:0] leaf_records = '0;
  logic      [LEAVES-1:0][LANES-1:0] leaf_lane_valid = '0;
  logic      [LEAVES-1:0]            leaf_run_end = '0;
  logic                              tree_out_valid;
  logic                              tree_out_ready = 1'b0;
  sort_rec_t [ LANES-1:0]            tree_out_records;
  logic      [ LANES-1:0]            tree_out_lane_valid;
  logic                              tree_out_run_end;
  logic                              tree_order_error;
  logic                              tree_order_poison;
  logic                              tree_parity_error;
  logic                              bitonic_group_error;
  logic                              bitonic_out_error;
  logic                              bitonic_hold_error;
  logic                              bitonic_upper_error;
  ras_inject_t                       tree_inject = '0;
  logic                              tree_inject_taken;
  ras_event_t [LEAVES-2:0]           tree_ras_events;

  always #1 clk = ~clk;

  rh_sort_bitonic u_bitonic (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .in_valid      (bitonic_in_valid),
      .in_ready      (bitonic_in_ready),
      .in_records    (bitonic_in_beat.records),
      .in_lane_valid (bitonic_in_beat.lane_valid),
      .in_group_end  (bitonic_in_beat.last),
      .out_valid     (bitonic_out_valid),
      .out_ready     (bitonic_out_ready),
      .out_records   (bitonic_out_records),
      .out_lane_valid(bitonic_out_lane_valid),
      .out_group_end (bitonic_out_group_end),
      .group_error   (bitonic_group_error),
      .out_error     (bitonic_out_error),
      .hold_error    (bitonic_hold_error),
      .upper_error   (bitonic_upper_error)
  );

  rh_sort_merge_tree u_tree (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .leaf_valid     (leaf_valid),
      .leaf_ready     (leaf_ready),
      .leaf_records   (leaf_records),
      .leaf_lane_valid(leaf_lane_valid),
      .leaf_run_end   (leaf_run_end),
      .out_valid      (tree_out_valid),
      .out_ready      (tree_out_ready),
      .out_records    (tree_out_records),
      .out_lane_valid (tree_out_lane_valid),
      .out_run_end    (tree_out_run_end),
      .order_error    (tree_order_error),
      .order_poison   (tree_order_poison),
      .parity_error   (tree_parity_error),
      .inject         (tree_inject),
      .inject_taken   (tree_inject_taken),
      .ras_events     (tree_ras_events)
  );

  // ==========================================================================
  // TEST STATE
  // ==========================================================================
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  int unsigned stall_percent = 0;
  int unsigned gap_percent = 0;
  bit flush_request = 1'b0;
  bit flush_done = 1'b0;

  beat_t bitonic_beats_q[$];
  sort_rec_t bitonic_expected_q[$];  // records of the groups in input order
  int unsigned bitonic_sizes_q[$];
  sort_rec_t bitonic_group_q[$];  // output of the open group
  int unsigned bitonic_records_in = 0;
  int unsigned bitonic_records_out = 0;
  int unsigned bitonic_groups_out = 0;
  longint unsigned bitonic_first_cycle = 0;
  longint unsigned bitonic_last_cycle = 0;

  beat_t leaf_beats_q[LEAVES][$];
  sort_rec_t merge_runs_q[LEAVES][$];  // runs of the merge being built
  sort_rec_t tree_expected_q[$];  // records of the merges in merge order
  int unsigned tree_sizes_q[$];
  sort_rec_t tree_run_q[$];  // output of the open run
  int unsigned tree_records_in = 0;
  int unsigned tree_records_out = 0;
  int unsigned tree_merges_out = 0;
  longint unsigned tree_first_cycle = 0;
  longint unsigned tree_last_cycle = 0;

  sort_key_t pool[$];
  bit drained = 1'b0;  // nothing queued, driven or expected
  bit tree_checked = 1'b1;  // tree output is checked, and no tree error may rise
  int unsigned parity_events = 0;
  int unsigned parity_node = 0;

  function automatic void fail(input string text);
    $display("ERROR at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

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
  // RECORDS
  // ==========================================================================
  function automatic sort_key_t null_key();
    return '0;
  endfunction

  function automatic sort_key_t ones_key();
    return '1;
  endfunction

  function automatic sort_key_t random_key();
    sort_key_t key;
    key.key0_present = ($urandom_range(9) != 0);
    key.key0 = key.key0_present ? {$urandom, $urandom} : '0;
    key.key1_present = ($urandom_range(9) != 0);
    key.key1 = key.key1_present ? {$urandom, $urandom} : '0;
    key.rowid = {$urandom, $urandom};
    return key;
  endfunction

  function automatic sort_key_t pick_key(input keys_e keys);
    case (keys)
      KEYS_POOL: return pool[$urandom_range(pool.size()-1)];
      KEYS_EQUAL: return pool[0];
      KEYS_EXTREMES: return ($urandom_range(1) == 0) ? null_key() : ones_key();
      default: return random_key();
    endcase
  endfunction

  function automatic void make_pool(input int unsigned size);
    pool.delete();
    for (int index = 0; index < size; index++) begin
      pool.push_back(random_key());
    end
  endfunction

  // Side, poison and run_last are random and must not disturb the order
  function automatic sort_rec_t make_record(input sort_key_t key);
    sort_rec_t record;
    record.key = key;
    record.side = 1'($urandom);
    record.poison = 1'($urandom);
    record.run_last = 1'($urandom);
    return record;
  endfunction

  // Every expected record leaves exactly once, in key order
  function automatic string run_error(input sort_rec_t got[$], input sort_rec_t expected[$]);
    /*verilator no_inline_task*/
    sort_rec_t got_sorted[$];
    sort_rec_t expected_sorted[$];
    if (got.size() != expected.size()) begin
      return $sformatf("%0d records out, %0d expected", got.size(), expected.size());
    end
    for (int index = 1; index < got.size(); index++) begin
      if (got[index].key < got[index-1].key) begin
        return $sformatf("record %0d out of order", index);
      end
    end
    for (int index = 0; index < got.size(); index++) begin
      if (got[index].run_last != (index == got.size() - 1)) begin
        return $sformatf("run_last wrong on record %0d", index);
      end
    end
    got_sorted = got;
    expected_sorted = expected;
    got_sorted.sort() with ({item.key, item.side, item.poison});
    expected_sorted.sort() with ({item.key, item.side, item.poison});
    for (int index = 0; index < got_sorted.size(); index++) begin
      if ({got_sorted[index].key, got_sorted[index].side, got_sorted[index].poison}
          != {expected_sorted[index].key, expected_sorted[index].side,
              expected_sorted[index].poison}) begin
        return "record set differs from the input";
      end
    end
    return "";
  endfunction

  // Beats of a group or run, lanes packed from lane 0. A group closes after
  // four beats or on a beat with the end flag, and a run on a beat with the end
  // flag. The end may come on an empty beat behind full ones.
  function automatic void make_beats(input sort_rec_t records[$], input bit group,
                                     output beat_t beats[$]);
    /*verilator no_inline_task*/
    int unsigned count;
    beat_t       beat;
    count = records.size();
    beats.delete();
    for (int first = 0; first < count || (first == 0); first += LANES) begin
      beat = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (first + lane < count) begin
          beat.records[lane] = records[first+lane];
          beat.lane_valid[lane] = 1'b1;
        end
      end
      if (first + LANES >= count) begin
        if (group && (count == SORT_GROUP)) begin
          beat.last = 1'($urandom);
        end else if ((count % LANES == 0) && (count != 0) && ($urandom_range(3) == 0)) begin
          beats.push_back(beat);
          beat = '0;
          beat.last = 1'b1;
        end else begin
          beat.last = 1'b1;
        end
      end
      beats.push_back(beat);
    end
  endfunction

  // ==========================================================================
  // STIMULUS BUILDERS
  // ==========================================================================
  function automatic void add_group(input sort_rec_t records[$]);
    beat_t beats[$];
    make_beats(records, 1'b1, beats);
    bitonic_beats_q = {bitonic_beats_q, beats};
    bitonic_expected_q = {bitonic_expected_q, records};
    bitonic_sizes_q.push_back(records.size());
    bitonic_records_in += records.size();
  endfunction

  function automatic void add_random_group(input int unsigned count, input keys_e keys);
    sort_rec_t records[$];
    for (int index = 0; index < count; index++) begin
      records.push_back(make_record(pick_key(keys)));
    end
    add_group(records);
  endfunction

  function automatic void commit_merge();
    int unsigned count = 0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      sort_rec_t records[$];
      beat_t     beats  [$];
      records = merge_runs_q[leaf];
      records.sort() with (item.key);
      make_beats(records, 1'b0, beats);
      leaf_beats_q[leaf] = {leaf_beats_q[leaf], beats};
      tree_expected_q = {tree_expected_q, records};
      count += records.size();
      merge_runs_q[leaf].delete();
    end
    tree_sizes_q.push_back(count);
    tree_records_in += count;
  endfunction

  function automatic void fill_run(input int unsigned leaf, input int unsigned count,
                                   input keys_e keys);
    for (int index = 0; index < count; index++) begin
      merge_runs_q[leaf].push_back(make_record(pick_key(keys)));
    end
  endfunction

  // ==========================================================================
  // DRIVERS AND MONITORS
  // ==========================================================================
  // One process drives and watches both devices, so that a flush clears the
  // inputs, the queues and the open groups and runs on the same edge
  always @(posedge clk) begin
    if (!rst_n) begin
      bitonic_in_valid <= 1'b0;
      leaf_valid <= '0;
    end else if (flush) begin
      flush <= 1'b0;
      bitonic_expected_q.delete();
      bitonic_sizes_q.delete();
      bitonic_group_q.delete();
      tree_expected_q.delete();
      tree_sizes_q.delete();
      tree_run_q.delete();
      flush_done = 1'b1;
    end else if (flush_request) begin
      flush_request = 1'b0;
      flush <= 1'b1;
      bitonic_in_valid <= 1'b0;
      leaf_valid <= '0;
      bitonic_beats_q.delete();
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        leaf_beats_q[leaf].delete();
      end
    end else begin
      // BITONIC INPUT
      if (bitonic_in_valid && bitonic_in_ready) begin
        void'(bitonic_beats_q.pop_front());
      end
      if (!bitonic_in_valid || bitonic_in_ready) begin
        if ((bitonic_beats_q.size() != 0) && ($urandom_range(99) >= gap_percent)) begin
          bitonic_in_valid <= 1'b1;
          bitonic_in_beat  <= bitonic_beats_q[0];
        end else begin
          bitonic_in_valid <= 1'b0;
        end
      end

      // LEAF INPUTS
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        if (leaf_valid[leaf] && leaf_ready[leaf]) begin
          void'(leaf_beats_q[leaf].pop_front());
        end
        if (!leaf_valid[leaf] || leaf_ready[leaf]) begin
          if ((leaf_beats_q[leaf].size() != 0) && ($urandom_range(99) >= gap_percent)) begin
            leaf_valid[leaf]      <= 1'b1;
            leaf_records[leaf]    <= leaf_beats_q[leaf][0].records;
            leaf_lane_valid[leaf] <= leaf_beats_q[leaf][0].lane_valid;
            leaf_run_end[leaf]    <= leaf_beats_q[leaf][0].last;
          end else begin
            leaf_valid[leaf] <= 1'b0;
          end
        end
      end

      // BITONIC OUTPUT
      if (bitonic_out_valid && bitonic_out_ready) begin
        if (bitonic_records_out == 0 && bitonic_groups_out == 0) begin
          bitonic_first_cycle = cycle;
        end
        bitonic_last_cycle = cycle;
        for (int lane = 0; lane < LANES; lane++) begin
          if (bitonic_out_lane_valid[lane]) begin
            bitonic_group_q.push_back(bitonic_out_records[lane]);
          end
        end
        bitonic_records_out += $countones(bitonic_out_lane_valid);
        if (bitonic_out_group_end) begin
          if (bitonic_sizes_q.size() == 0) begin
            fail("bitonic group out with none expected");
          end else begin
            sort_rec_t expected[$];
            string     problem;
            expected.delete();
            for (int index = 0; index < bitonic_sizes_q[0]; index++) begin
              expected.push_back(bitonic_expected_q.pop_front());
            end
            void'(bitonic_sizes_q.pop_front());
            problem = run_error(bitonic_group_q, expected);
            if (problem != "") fail($sformatf("group %0d: %s", bitonic_groups_out, problem));
          end
          bitonic_group_q.delete();
          bitonic_groups_out++;
        end
      end
      bitonic_out_ready <= ($urandom_range(99) >= stall_percent);

      // TREE OUTPUT
      if (tree_out_valid && tree_out_ready) begin
        if (tree_records_out == 0 && tree_merges_out == 0) begin
          tree_first_cycle = cycle;
        end
        tree_last_cycle = cycle;
        for (int lane = 0; lane < LANES; lane++) begin
          if (tree_out_lane_valid[lane]) begin
            tree_run_q.push_back(tree_out_records[lane]);
          end
        end
        tree_records_out += $countones(tree_out_lane_valid);
        if (tree_out_run_end) begin
          if (tree_sizes_q.size() == 0) begin
            fail("merged run out with none expected");
          end else begin
            sort_rec_t expected[$];
            string     problem;
            expected.delete();
            for (int index = 0; index < tree_sizes_q[0]; index++) begin
              expected.push_back(tree_expected_q.pop_front());
            end
            void'(tree_sizes_q.pop_front());
            problem = run_error(tree_run_q, expected);
            if (problem != "" && tree_checked) begin
              fail($sformatf("merge %0d: %s", tree_merges_out, problem));
            end
          end
          tree_run_q.delete();
          tree_merges_out++;
        end
      end
      tree_out_ready <= ($urandom_range(99) >= stall_percent);
    end

    // No queue of the network is damaged in this bench
    if (rst_n && (bitonic_group_error || bitonic_out_error || bitonic_hold_error ||
        bitonic_upper_error)) begin
      fail($sformatf("bitonic parity error: groups %0b output %0b pair holds %0b upper beats %0b",
                     bitonic_group_error, bitonic_out_error, bitonic_hold_error,
                     bitonic_upper_error));
    end

    // TREE ERRORS
    if (rst_n && tree_checked && (tree_order_error || tree_parity_error)) begin
      fail($sformatf("tree error on ordered input: order %0b parity %0b", tree_order_error,
                     tree_parity_error));
    end
    for (int node = 0; node < LEAVES - 1; node++) begin
      if (rst_n && tree_ras_events[node].valid) begin
        if (parity_events == 0) parity_node = node;
        parity_events++;
        if ((tree_ras_events[node].kind != RAS_PARITY) || (tree_ras_events[node].unit != UNIT_SORT)
            || (tree_ras_events[node].memory != MEM_MERGE_TREE)
            || (tree_ras_events[node].address != 24'(node))) begin
          fail($sformatf("node %0d: wrong RAS event %p", node, tree_ras_events[node]));
        end
      end
    end

    drained = (bitonic_beats_q.size() == 0) && !bitonic_in_valid && (bitonic_sizes_q.size() == 0)
        && (tree_sizes_q.size() == 0) && (leaf_valid == '0);
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      drained &= (leaf_beats_q[leaf].size() == 0);
    end
  end

  // ==========================================================================
  // SEQUENCING
  // ==========================================================================
  task automatic reset_dut();
    /*verilator no_inline_task*/
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Every group and merge queued so far has come out, and nothing else follows
  task automatic drain(input string what);
    /*verilator no_inline_task*/
    longint unsigned limit = cycle + 200_000;
    @(posedge clk);
    while (!drained && (cycle < limit)) @(posedge clk);
    if (!drained) fail($sformatf("%s: output missing", what));
    repeat (100) begin
      @(posedge clk);
      if (bitonic_out_valid || tree_out_valid) fail($sformatf("%s: output beyond the input", what));
    end
  endtask

  task automatic do_flush();
    /*verilator no_inline_task*/
    flush_done = 1'b0;
    flush_request = 1'b1;
    while (!flush_done) @(posedge clk);
  endtask

  function automatic void report_rate(input string what, input int unsigned records,
                                      input longint unsigned first, input longint unsigned last);
    real rate;
    rate = real'(records) / real'(last - first + 1);
    $display("%s rate: %0d records in %0d cycles, %0.3f records per cycle", what, records,
             last - first + 1, rate);
    if (rate < MIN_RATE) begin
      fail($sformatf("%s rate %0.3f below %0.1f", what, rate, MIN_RATE));
    end
  endfunction

  function automatic void report_counts();
    $display("bitonic: %0d records in, %0d out, %0d groups", bitonic_records_in,
             bitonic_records_out, bitonic_groups_out);
    $display("tree: %0d records in, %0d out, %0d merges", tree_records_in, tree_records_out,
             tree_merges_out);
  endfunction

  // ==========================================================================
  // BITONIC TESTS
  // ==========================================================================
  task automatic test_bitonic_random(input int unsigned groups);
    /*verilator no_inline_task*/
    make_pool(24);
    for (int group = 0; group < groups; group++) begin
      add_random_group(SORT_GROUP, ($urandom_range(3) == 0) ? KEYS_POOL : KEYS_RANDOM);
    end
    drain("bitonic random");
  endtask

  task automatic test_bitonic_partial(input int unsigned groups);
    /*verilator no_inline_task*/
    int unsigned sizes[7] = '{0, 1, 3, 4, 8, 15, 16};
    make_pool(8);
    for (int group = 0; group < groups; group++) begin
      if ($urandom_range(4) == 0) begin
        // seventeen records: a full group and a group of one
        add_random_group(SORT_GROUP, KEYS_POOL);
        add_random_group(1, KEYS_POOL);
      end else begin
        add_random_group(sizes[$urandom_range(6)], KEYS_RANDOM);
      end
    end
    drain("bitonic partial");
  endtask

  task automatic test_bitonic_patterns(input int unsigned rounds);
    /*verilator no_inline_task*/
    sort_rec_t records[$];
    make_pool(1);
    for (int round = 0; round < rounds; round++) begin
      int unsigned count = (round % 3 == 0) ? SORT_GROUP : $urandom_range(SORT_GROUP);
      // presorted
      records.delete();
      for (int index = 0; index < count; index++) records.push_back(make_record(random_key()));
      records.sort() with (item.key);
      add_group(records);
      // reverse sorted
      records.rsort() with (item.key);
      add_group(records);
      // all equal
      records.delete();
      for (int index = 0; index < count; index++) records.push_back(make_record(pool[0]));
      add_group(records);
      // nulls and all-ones keys
      records.delete();
      for (int index = 0; index < count; index++) begin
        records.push_back(make_record(pick_key(KEYS_EXTREMES)));
      end
      add_group(records);
    end
    drain("bitonic patterns");
  endtask

  task automatic test_bitonic_flush(input int unsigned rounds);
    /*verilator no_inline_task*/
    for (int round = 0; round < rounds; round++) begin
      int unsigned target = bitonic_records_out + 20 + $urandom_range(60);
      for (int group = 0; group < 40; group++) begin
        add_random_group((group % 2 == 0) ? SORT_GROUP : $urandom_range(SORT_GROUP), KEYS_RANDOM);
      end
      while (bitonic_records_out < target) @(posedge clk);
      do_flush();
      drain("bitonic flush");
      for (int group = 0; group < 8; group++) begin
        add_random_group($urandom_range(SORT_GROUP), KEYS_RANDOM);
      end
      drain("bitonic after flush");
    end
  endtask

  task automatic test_bitonic_rate(input int unsigned groups);
    /*verilator no_inline_task*/
    for (int group = 0; group < groups; group++) begin
      add_random_group(SORT_GROUP, KEYS_RANDOM);
    end
    drain("bitonic rate");
    report_rate("bitonic", bitonic_records_out, bitonic_first_cycle, bitonic_last_cycle);
  endtask

  // ==========================================================================
  // TREE TESTS
  // ==========================================================================
  task automatic test_tree_random(input int unsigned merges, input int unsigned longest);
    /*verilator no_inline_task*/
    make_pool(40);
    for (int merge = 0; merge < merges; merge++) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        fill_run(leaf, $urandom_range(longest), ($urandom_range(2) == 0) ? KEYS_POOL : KEYS_RANDOM);
      end
      commit_merge();
    end
    drain("tree random");
  endtask

  // Leaf blocks of consecutive keys, in leaf order or reversed
  task automatic test_tree_ordered(input int unsigned merges, input int unsigned length,
                                   input bit reverse);
    /*verilator no_inline_task*/
    sort_rec_t records[$];
    for (int merge = 0; merge < merges; merge++) begin
      records.delete();
      for (int index = 0; index < LEAVES * length; index++) begin
        records.push_back(make_record(random_key()));
      end
      records.sort() with (item.key);
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        int unsigned block = reverse ? (LEAVES - 1 - leaf) : leaf;
        for (int index = 0; index < length; index++) begin
          merge_runs_q[leaf].push_back(records[block*length+index]);
        end
      end
      commit_merge();
    end
    drain(reverse ? "tree reverse" : "tree presorted");
  endtask

  task automatic test_tree_equal(input int unsigned merges, input int unsigned longest);
    /*verilator no_inline_task*/
    make_pool(1);
    for (int merge = 0; merge < merges; merge++) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        fill_run(leaf, $urandom_range(longest), KEYS_EQUAL);
      end
      commit_merge();
    end
    drain("tree equal");
  endtask

  // Null keys open the runs and all-ones keys close them
  task automatic test_tree_extremes(input int unsigned merges);
    /*verilator no_inline_task*/
    for (int merge = 0; merge < merges; merge++) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        int unsigned nulls = $urandom_range(5);
        int unsigned ones = $urandom_range(5);
        int unsigned middle = ($urandom_range(3) == 0) ? 0 : $urandom_range(12);
        for (int index = 0; index < nulls; index++) begin
          merge_runs_q[leaf].push_back(make_record(null_key()));
        end
        fill_run(leaf, middle, KEYS_RANDOM);
        for (int index = 0; index < ones; index++) begin
          merge_runs_q[leaf].push_back(make_record(ones_key()));
        end
      end
      commit_merge();
    end
    drain("tree extremes");
  endtask

  task automatic test_tree_one_leaf(input int unsigned merges, input int unsigned longest);
    /*verilator no_inline_task*/
    make_pool(16);
    for (int merge = 0; merge < merges; merge++) begin
      int unsigned holder = $urandom_range(LEAVES - 1);
      fill_run(holder, 1 + $urandom_range(longest - 1), ($urandom_range(1
               ) == 0) ? KEYS_POOL : KEYS_RANDOM);
      commit_merge();
    end
    drain("tree one leaf");
  endtask

  task automatic test_tree_empty(input int unsigned merges);
    /*verilator no_inline_task*/
    for (int merge = 0; merge < merges; merge++) begin
      int unsigned busy = (merge % 3 == 0) ? 0 : $urandom_range(3);
      for (int index = 0; index < busy; index++) begin
        fill_run($urandom_range(LEAVES - 1), $urandom_range(1, 9), KEYS_RANDOM);
      end
      commit_merge();
    end
    drain("tree empty");
  endtask

  task automatic test_tree_partial(input int unsigned merges);
    /*verilator no_inline_task*/
    int unsigned sizes[5] = '{1, 3, 15, 16, 17};
    for (int merge = 0; merge < merges; merge++) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        fill_run(leaf, sizes[$urandom_range(4)], KEYS_RANDOM);
      end
      commit_merge();
    end
    drain("tree partial");
  endtask

  task automatic test_tree_flush(input int unsigned rounds);
    /*verilator no_inline_task*/
    for (int round = 0; round < rounds; round++) begin
      int unsigned target = tree_records_out + 100 + $urandom_range(800);
      for (int merge = 0; merge < 2; merge++) begin
        for (int leaf = 0; leaf < LEAVES; leaf++) begin
          fill_run(leaf, $urandom_range(120), KEYS_RANDOM);
        end
        commit_merge();
      end
      while (tree_records_out < target) @(posedge clk);
      do_flush();
      drain("tree flush");
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        fill_run(leaf, $urandom_range(40), KEYS_RANDOM);
      end
      commit_merge();
      drain("tree after flush");
    end
  endtask

  // Rates are taken from the first to the last output beat with no stalls
  task automatic test_tree_rate(input string shape, input int unsigned merges,
                                input int unsigned length);
    /*verilator no_inline_task*/
    make_pool(1);
    for (int merge = 0; merge < merges; merge++) begin
      case (shape)
        "one_leaf": begin
          merge_runs_q[merge%LEAVES].delete();
          fill_run(merge % LEAVES, length, KEYS_RANDOM);
          merge_runs_q[merge%LEAVES].sort() with (item.key);
        end
        "equal": begin
          for (int leaf = 0; leaf < LEAVES; leaf++) fill_run(leaf, length, KEYS_EQUAL);
        end
        default: begin
          for (int leaf = 0; leaf < LEAVES; leaf++) fill_run(leaf, length, KEYS_RANDOM);
        end
      endcase
      commit_merge();
    end
    drain($sformatf("tree rate %s", shape));
    report_rate($sformatf("tree %s", shape), tree_records_out, tree_first_cycle, tree_last_cycle);
  endtask

  // One leaf's run is damaged as a scratch line written between passes would
  // be: reversed, or one record lowered below its predecessor. The tree must
  // flag it, and after a flush merge correctly again.
  task automatic test_tree_disorder(input int unsigned rounds, input int unsigned longest);
    /*verilator no_inline_task*/
    for (int round = 0; round < rounds; round++) begin
      int unsigned victim = $urandom_range(LEAVES - 1);
      longint unsigned limit;
      sort_rec_t records[$];
      beat_t beats[$];
      tree_checked = 1'b0;
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        if (leaf != victim) fill_run(leaf, $urandom_range(longest), KEYS_RANDOM);
      end
      commit_merge();
      fill_run(victim, 2 + $urandom_range(longest), KEYS_RANDOM);
      records = merge_runs_q[victim];
      merge_runs_q[victim].delete();
      records.sort() with (item.key);
      if (round % 2 == 0) begin
        records.reverse();
      end else begin
        int unsigned place = 1 + $urandom_range(records.size() - 2);
        records[place].key = records[place-1].key;
        records[place].key.rowid = records[place-1].key.rowid - 1;
        if (records[place].key.rowid > records[place-1].key.rowid) begin
          records[place].key.key0 = records[place-1].key.key0 - 1;
        end
      end
      // The victim's run goes in place of its empty run of the merge above
      make_beats(records, 1'b0, beats);
      leaf_beats_q[victim].delete();
      leaf_beats_q[victim] = beats;
      limit = cycle + 5_000;
      while (!tree_order_error && (cycle < limit)) @(posedge clk);
      if (!tree_order_error && drained) begin
        fail($sformatf("round %0d: no order error, and the merge came out", round));
      end else if (!tree_order_error) begin
        fail($sformatf("round %0d: no order error, and the tree hung", round));
      end
      do_flush();
      tree_checked = 1'b1;
      if (tree_order_error) fail("order error held through the flush");
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        fill_run(leaf, $urandom_range(longest), KEYS_RANDOM);
      end
      commit_merge();
      drain("tree after disorder");
    end
  endtask

  // An armed flip lands in a bank, is found at its head and reported once by
  // the node that took it. A double flip keeps the parity good.
  task automatic test_tree_inject(input int unsigned rounds);
    /*verilator no_inline_task*/
    for (int round = 0; round < rounds; round++) begin
      bit double = (round % 3 == 2);
      longint unsigned limit;
      tree_checked = 1'b0;
      parity_events = 0;
      tree_inject = '{single_bit: !double, double_bit: double};
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        fill_run(leaf, 1 + $urandom_range(30), KEYS_RANDOM);
      end
      commit_merge();
      limit = cycle + 5_000;
      while (!tree_inject_taken && (cycle < limit)) @(posedge clk);
      if (!tree_inject_taken) fail("flip not taken");
      @(posedge clk);
      tree_inject = '0;
      limit = cycle + 5_000;
      while (!drained && !(double ? 1'b0 : tree_parity_error) && (cycle < limit)) @(posedge clk);
      repeat (20) @(posedge clk);
      if (double) begin
        if (tree_parity_error || (parity_events != 0)) fail("double flip found by parity");
      end else begin
        if (!tree_parity_error) fail("single flip not found");
        if (parity_events != 1) begin
          fail($sformatf("single flip reported %0d times", parity_events));
        end
        $display("round %0d: flip found by node %0d", round, parity_node);
      end
      do_flush();
      tree_checked = 1'b1;
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        fill_run(leaf, $urandom_range(40), KEYS_RANDOM);
      end
      commit_merge();
      drain("tree after flip");
    end
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    string       test;
    int unsigned seed_arg;
    int unsigned count;
    int unsigned merges;
    int unsigned length;
    if (!$value$plusargs("test=%s", test)) test = "tree_random";
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("count=%d", count)) count = 200;
    if (!$value$plusargs("merges=%d", merges)) merges = 4;
    if (!$value$plusargs("length=%d", length)) length = 64;
    process::self().srandom(seed_arg);
    reset_dut();

    case (test)
      "bitonic_random": test_bitonic_random(count);
      "bitonic_partial": test_bitonic_partial(count);
      "bitonic_patterns": test_bitonic_patterns(count);
      "bitonic_flush": test_bitonic_flush(count);
      "bitonic_rate": test_bitonic_rate(count);
      "tree_random": test_tree_random(merges, length);
      "tree_presorted": test_tree_ordered(merges, length, 1'b0);
      "tree_reverse": test_tree_ordered(merges, length, 1'b1);
      "tree_equal": test_tree_equal(merges, length);
      "tree_extremes": test_tree_extremes(merges);
      "tree_one_leaf": test_tree_one_leaf(merges, length);
      "tree_empty": test_tree_empty(merges);
      "tree_partial": test_tree_partial(merges);
      "tree_flush": test_tree_flush(count);
      "tree_disorder": test_tree_disorder(count, length);
      "tree_inject": test_tree_inject(count);
      "tree_rate_one_leaf": test_tree_rate("one_leaf", merges, length);
      "tree_rate_random": test_tree_rate("random", merges, length);
      "tree_rate_equal": test_tree_rate("equal", merges, length);
      default: fail($sformatf("unknown test %s", test));
    endcase

    report_counts();
    if ((test.substr(
            0, 6
        ) == "bitonic") && (test != "bitonic_flush") &&
            (bitonic_records_out != bitonic_records_in)) begin
      fail("bitonic records in and out differ");
    end
    if ((test.substr(
            0, 3
        ) == "tree") && (test != "tree_flush") && (test != "tree_disorder")
            && (test != "tree_inject") && (tree_records_out != tree_records_in)) begin
      fail("tree records in and out differ");
    end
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

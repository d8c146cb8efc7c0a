module tb;
  import rh_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned CHI_KEYS = 262_144;

  logic         clk = 1'b0;
  logic         rst_n;
  key_t         seq_hash_seed;
  logic         seq_hash_key1_enable;
  logic         seq_hash_abort;
  logic         row_hash_valid;
  logic         hash_row_ready;
  row_beat_t    row_hash_beat;
  logic         hash_ht_valid;
  logic         ht_hash_ready;
  hashed_beat_t hash_ht_beat;
  ras_event_t   hash_ras_event;

  always #1 clk = !clk;

  rh_hash_unit u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_hash_seed       (seq_hash_seed),
      .seq_hash_key1_enable(seq_hash_key1_enable),
      .seq_hash_abort      (seq_hash_abort),
      .row_hash_valid      (row_hash_valid),
      .hash_row_ready      (hash_row_ready),
      .row_hash_beat       (row_hash_beat),
      .hash_ht_valid       (hash_ht_valid),
      .ht_hash_ready       (ht_hash_ready),
      .hash_ht_beat        (hash_ht_beat),
      .hash_ras_event      (hash_ras_event)
  );

  // ==========================================================================
  // REFERENCE HASH
  // ==========================================================================
  function automatic logic [63:0] rotl(input logic [63:0] v, input int n);
    return (v << n) | (v >> (64 - n));
  endfunction

  function automatic logic [63:0] mix(input logic [63:0] value);
    int rot_a[4] = '{11, 23, 37, 47};
    int rot_b[4] = '{29, 13, 41, 19};
    logic [63:0] mult[4] = '{
        64'h9E3779B97F4A7C15,
        64'hC2B2AE3D27D4EB4F,
        64'h165667B19E3779F9,
        64'hD6E8FEB86659FD93
    };
    logic [63:0] v = value;
    for (int i = 0; i < 4; i++) begin
      v = v + (rotl(v, rot_a[i]) ^ mult[i]);
      v = v ^ rotl(v, rot_b[i]);
    end
    return v;
  endfunction

  function automatic logic [63:0] reference_hash(input logic [63:0] seed, input logic [63:0] key0,
                                                 input logic [63:0] key1, input bit two_keys);
    logic [63:0] h = mix(seed ^ key0);
    if (two_keys) h = mix(h ^ key1);
    return h;
  endfunction

  // ==========================================================================
  // STIMULUS AND SCOREBOARD STATE
  // ==========================================================================
  typedef struct {
    logic [63:0] hash;
    row_t        row;
    bit          poison;
  } expect_t;

  row_beat_t        drive_queue            [$];
  expect_t          expect_queue           [$];
  int               ready_percent = 100;
  int               valid_percent = 100;
  int               errors = 0;
  int               rows_seen = 0;
  bit               end_seen = 0;
  bit               end_error_expected = 0;
  bit               collect_hashes = 0;
  logic      [63:0] collected              [$];
  longint           cycle = 0;
  longint           first_take_cycle = -1;
  longint           last_take_cycle = 0;
  int               flip_countdown = 0;  // beats out until the damaged skid entry
  int               damaged_beats = 0;
  int               parity_events = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors < 20) $display("ERROR: %s", text);
  endfunction

  // Driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_hash_valid <= 1'b0;
      row_hash_beat  <= '0;
    end else begin
      automatic bit taken = row_hash_valid && hash_row_ready;
      if (taken) begin
        void'(drive_queue.pop_front());
        if (first_take_cycle < 0) first_take_cycle = cycle;
      end
      if (seq_hash_abort) begin
        row_hash_valid <= 1'b0;
      end else if (!row_hash_valid || taken) begin
        if (drive_queue.size() != 0 && ($urandom_range(99) < valid_percent)) begin
          row_hash_valid <= 1'b1;
          row_hash_beat  <= drive_queue[0];
        end else begin
          row_hash_valid <= 1'b0;
        end
      end
    end
  end

  // Monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
    ht_hash_ready <= ($urandom_range(99) < ready_percent);
    if (rst_n && hash_ht_valid && ht_hash_ready && !seq_hash_abort) begin
      automatic int lanes = 0;
      automatic bit damaged = (flip_countdown == 1);
      last_take_cycle = cycle;
      for (int lane = 0; lane < HASH_LANES; lane++) begin
        if (hash_ht_beat.lane_valid[lane]) begin
          automatic expect_t e;
          lanes = lane + 1;
          if (end_seen) fail("row after the end of the stream");
          if (expect_queue.size() == 0) begin
            fail("unexpected row");
            continue;
          end
          e = expect_queue.pop_front();
          rows_seen++;
          if (collect_hashes) collected.push_back(hash_ht_beat.rows[lane].hash);
          // The damaged beat must leave poisoned, and its rows may differ
          if (damaged) begin
            if (!hash_ht_beat.poison) fail($sformatf("row %0d of the damaged entry not poisoned",
                                                     rows_seen));
            continue;
          end
          if (hash_ht_beat.rows[lane].hash !== e.hash)
            fail($sformatf(
                 "row %0d hash %h expected %h", rows_seen, hash_ht_beat.rows[lane].hash, e.hash));
          if (hash_ht_beat.rows[lane].key0 !== e.row.key0 ||
              hash_ht_beat.rows[lane].key1 !== e.row.key1 ||
              hash_ht_beat.rows[lane].rowid !== e.row.rowid ||
              hash_ht_beat.rows[lane].key0_null !== e.row.key0_null ||
              hash_ht_beat.rows[lane].key1_null !== e.row.key1_null)
            fail($sformatf("row %0d payload differs", rows_seen));
          if (hash_ht_beat.poison !== e.poison) fail($sformatf("row %0d poison flag", rows_seen));
        end else if (lane < HASH_LANES - 1 && hash_ht_beat.lane_valid[lane+1]) begin
          fail("lanes not packed");
        end
      end
      if (hash_ht_beat.last) begin
        if (expect_queue.size() != 0) fail("last before the final row");
        if (hash_ht_beat.error !== end_error_expected) fail("error flag at the end of the stream");
        end_seen = 1;
      end else if (hash_ht_beat.error) begin
        fail("error without last");
      end
      if (lanes == 0 && !hash_ht_beat.last) fail("empty beat without last");
      if (damaged) damaged_beats++;
      if (flip_countdown > 0) flip_countdown--;
    end
    if (rst_n && hash_ras_event.valid) begin
      parity_events++;
      if (hash_ras_event.kind != RAS_PARITY || hash_ras_event.unit != UNIT_HASH ||
          hash_ras_event.memory != MEM_FIFO || hash_ras_event.address != 24'd0)
        fail($sformatf("RAS event kind %0d unit %0d memory %0d address %0d", hash_ras_event.kind,
                       hash_ras_event.unit, hash_ras_event.memory, hash_ras_event.address));
    end
  end

  // ==========================================================================
  // JOBS
  // ==========================================================================
  task automatic queue_job(input int rows, input bit two_keys, input int key_mode,
                           input bit end_empty, input bit end_error, input int poison_percent);
    /*verilator no_inline_task*/
    int made = 0;
    int base = $urandom();
    end_error_expected = end_error;
    while (made < rows || rows == 0) begin
      automatic row_beat_t beat = '0;
      automatic int count = $urandom_range(ROW_LANES);
      if (key_mode != 0) count = ROW_LANES;
      if (count > rows - made) count = rows - made;
      beat.poison = ($urandom_range(99) < poison_percent);
      for (int lane = 0; lane < count; lane++) begin
        automatic row_t r;
        automatic expect_t e;
        r.key0 = (key_mode == 1) ? 64'(made + lane) : {$urandom(), $urandom()};
        // Mode 0 mixes in the extreme keys, which would spoil a uniformity count.
        if (key_mode == 0 && $urandom_range(7) == 0) r.key0 = '1;
        if (key_mode == 0 && $urandom_range(7) == 1) r.key0 = '0;
        r.key1 = {$urandom(), $urandom()};
        r.rowid = 64'(base) + 64'(made + lane);
        r.filter_value = {$urandom(), $urandom()};
        r.key0_null = $urandom_range(1);
        r.key1_null = $urandom_range(1);
        r.filter_null = $urandom_range(1);
        beat.rows[lane] = r;
        beat.lane_valid[lane] = 1'b1;
        e.row = r;
        e.poison = beat.poison;
        e.hash = reference_hash(seq_hash_seed, r.key0, r.key1, two_keys);
        expect_queue.push_back(e);
      end
      made += count;
      if (made == rows && !end_empty) begin
        beat.last  = 1'b1;
        beat.error = end_error;
      end
      // Junk in the lanes past the valid ones must never come out.
      for (int lane = count; lane < ROW_LANES; lane++) beat.rows[lane] = {$urandom(), $urandom()};
      drive_queue.push_back(beat);
      if (made == rows) break;
    end
    if (end_empty || rows == 0 && drive_queue.size() == 0) begin
      automatic row_beat_t beat = '0;
      beat.last  = 1'b1;
      beat.error = end_error;
      drive_queue.push_back(beat);
    end
  endtask

  task automatic run_job(input int rows, input bit two_keys, input int key_mode,
                         input bit end_empty, input bit end_error, input int poison_percent);
    /*verilator no_inline_task*/
    longint start = cycle;
    seq_hash_key1_enable = two_keys;
    seq_hash_seed = {$urandom(), $urandom()};
    end_seen = 0;
    rows_seen = 0;
    queue_job(rows, two_keys, key_mode, end_empty, end_error, poison_percent);
    while (!end_seen) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        fail("job did not finish");
        break;
      end
    end
    @(posedge clk);
    if (expect_queue.size() != 0) fail($sformatf("%0d rows never came out", expect_queue.size()));
    expect_queue.delete();
  endtask

  // Abort in mid-stream, then check the pipeline is empty and a new job runs.
  task automatic abort_job(input int rows);
    /*verilator no_inline_task*/
    seq_hash_key1_enable = 1'b1;
    seq_hash_seed = {$urandom(), $urandom()};
    end_seen = 0;
    queue_job(rows, 1'b1, 0, 1'b0, 1'b0, 0);
    repeat ($urandom_range(40, 5)) @(posedge clk);
    seq_hash_abort <= 1'b1;
    @(posedge clk);
    seq_hash_abort <= 1'b0;
    drive_queue.delete();
    expect_queue.delete();
    #0;
    @(negedge clk);
    if (hash_ht_valid) fail("output valid in the cycle after abort");
    repeat (60) begin
      @(negedge clk);
      if (hash_ht_valid) fail("beat of an aborted job came out");
    end
  endtask

  // Reset in mid-stream, then check ready is low while reset is held.
  task automatic reset_job(input int rows);
    /*verilator no_inline_task*/
    seq_hash_key1_enable = 1'b0;
    seq_hash_seed = {$urandom(), $urandom()};
    end_seen = 0;
    queue_job(rows, 1'b0, 0, 1'b0, 1'b0, 0);
    repeat ($urandom_range(40, 5)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    drive_queue.delete();
    expect_queue.delete();
    repeat (3) begin
      @(negedge clk);
      if (hash_row_ready) fail("ready while in reset");
      if (hash_ht_valid) fail("output valid while in reset");
    end
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // SKID PARITY
  // ==========================================================================
  // One bit of the skid entry behind the head is flipped while it waits, a
  // row's field or the stored parity bit, and the entry must leave poisoned
  // with one parity event. The job goes on, and the next job must be clean.
  localparam int unsigned ENTRY_W = $bits(hashed_beat_t) + 1;  // parity in bit 0

  int   flip_position;
  event flip_now;

  // Forces are made outside the test tasks, which Verilator compiles as functions
  for (genvar entry = 0; entry < 2; entry++) begin : g_skid_flip
    logic [ENTRY_W-1:0] value;
    always @(flip_now) begin
      if (u_dut.skid_read_q != 1'(entry)) begin
        value = u_dut.g_skid[entry].entry_q;
        value[flip_position] = !value[flip_position];
        force u_dut.g_skid[entry].entry_q = value;
        release u_dut.g_skid[entry].entry_q;
      end
    end
  end

  task automatic parity_job(input bit flip_parity_bit);
    /*verilator no_inline_task*/
    int position;
    longint start = cycle;
    ready_percent = 30;
    valid_percent = 100;
    seq_hash_key1_enable = 1'b1;
    seq_hash_seed = {$urandom(), $urandom()};
    end_seen = 0;
    rows_seen = 0;
    queue_job(600, 1'b1, 1, 1'b0, 1'b0, 0);
    // Wait for a full skid in the middle of the job, with full beats in it
    repeat ($urandom_range(60, 30)) @(posedge clk);
    do begin
      @(negedge clk);
      if (cycle - start > 100_000) begin
        fail("the skid never filled");
        return;
      end
    end while (!(u_dut.skid_count_q == 2 && !ht_hash_ready && hash_ht_beat.lane_valid == '1
                 && !hash_ht_beat.last));
    // A row field of lane 0 to 3, above the poison, error and last flags, or the parity bit
    position = flip_parity_bit ? 0 : 4 + $urandom_range(HASH_LANES * $bits(hashed_row_t) - 1);
    flip_position = position;
    ->flip_now;
    flip_countdown = 2;
    #0;
    while (!end_seen) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        fail("job did not finish");
        break;
      end
    end
    @(posedge clk);
    if (expect_queue.size() != 0) fail($sformatf("%0d rows never came out", expect_queue.size()));
    expect_queue.delete();
    repeat (4) @(posedge clk);
  endtask

  task automatic test_parity();
    /*verilator no_inline_task*/
    bit flip_parity_bit = $test$plusargs("parity_bit");
    parity_job(flip_parity_bit);
    if (damaged_beats != 1) fail($sformatf("%0d damaged beats left", damaged_beats));
    if (parity_events != 1) fail($sformatf("%0d parity events for one flip", parity_events));
    ready_percent = $urandom_range(100, 20);
    run_job(500, 1'b0, 0, 1'b0, 1'b0, 0);
    run_job(300, 1'b1, 0, 1'b1, 1'b0, 10);
    if (parity_events != 1) fail($sformatf("%0d parity events after clean jobs", parity_events));
  endtask

  function automatic real chi_square(input int field_lsb, input int field_w, input int part);
    int bin_count = 1 << field_w;
    int count[] = new[bin_count];
    int total = 0;
    real expected;
    real sum = 0.0;
    foreach (collected[i]) begin
      if (collected[i][35:32] == 4'(part)) begin
        count[(collected[i]>>field_lsb)&((1<<field_w)-1)]++;
        total++;
      end
    end
    expected = real'(total) / real'(bin_count);
    for (int b = 0; b < bin_count; b++) sum += (real'(count[b]) - expected) ** 2 / expected;
    return sum / real'(bin_count - 1);
  endfunction

  task automatic uniformity(input int key_mode, input string name);
    /*verilator no_inline_task*/
    real bank, left, right;
    real rate;
    int  part = $urandom_range(15);
    ready_percent = 100;
    valid_percent = 100;
    collected.delete();
    collect_hashes   = 1;
    first_take_cycle = -1;
    run_job(CHI_KEYS, 1'b0, key_mode, 1'b0, 1'b0, 0);
    collect_hashes = 0;
    rate = real'(CHI_KEYS) / real'(last_take_cycle - first_take_cycle + 1);
    bank = chi_square(HASH_BANK_LSB, HASH_BANK_W, part);
    left = chi_square(HASH_LEFT_LSB, HASH_BUCKET_W, part);
    right = chi_square(HASH_RIGHT_LSB, HASH_BUCKET_W, part);
    $display(
        "%s keys, partition %0d: chi-square per degree of freedom bank %.3f left %.3f right %.3f",
        name, part, bank, left, right);
    $display("%s keys: %.3f rows per cycle", name, rate);
    // Bounds sit more than four standard deviations above 1.0 for 15 and 255
    // degrees of freedom.
    if (bank > 2.6) fail("bank field not uniform");
    if (left > 1.4) fail("left bucket field not uniform");
    if (right > 1.4) fail("right bucket field not uniform");
    if (rate < 3.9) fail("hash unit below four rows per cycle");
  endtask

  initial begin
    int    seed = 1;
    string mode = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mode=%s", mode));
    void'($urandom(seed));
    rst_n = 1'b0;
    seq_hash_abort = 1'b0;
    seq_hash_seed = '0;
    seq_hash_key1_enable = 1'b0;
    ht_hash_ready = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    case (mode)
      "random": begin
        for (int job = 0; job < 40; job++) begin
          ready_percent = $urandom_range(100, 20);
          valid_percent = $urandom_range(100, 20);
          run_job($urandom_range(300), $urandom_range(1), 0, $urandom_range(1), ($urandom_range(3
                  ) == 0), 20);
        end
        // An abort and a reset in mid-stream, each followed by a clean job
        abort_job($urandom_range(400, 100));
        run_job($urandom_range(200, 1), 1, 0, 0, 0, 0);
        reset_job($urandom_range(400, 100));
        run_job($urandom_range(200, 1), 0, 0, 1, 0, 0);
      end
      "abort": begin
        for (int job = 0; job < 10; job++) begin
          ready_percent = $urandom_range(100, 10);
          valid_percent = 100;
          abort_job($urandom_range(400, 100));
          run_job($urandom_range(200), $urandom_range(1), 0, 0, 0, 0);
        end
      end
      "reset": begin
        for (int job = 0; job < 10; job++) begin
          ready_percent = $urandom_range(100, 10);
          valid_percent = 100;
          reset_job($urandom_range(400, 100));
          run_job($urandom_range(200), $urandom_range(1), 0, 0, 0, 0);
        end
      end
      "parity": test_parity();
      "uniform": begin
        uniformity(1, "sequential");
        uniformity(2, "random");
      end
      default: fail({"unknown mode ", mode});
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

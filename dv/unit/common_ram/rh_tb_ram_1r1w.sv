// Random traffic and a reference array for one rh_ram_1r1w instance.
module rh_tb_ram_1r1w #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned STREAM = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    input  int   cycles,
    output bit   done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LATENCY = 3;

  typedef enum int {
    CLEAN,
    SINGLE,
    DOUBLE
  } damage_e;

  typedef struct {
    bit                valid;
    bit                known;
    logic [ADDR_W-1:0] address;
    logic [DATA_W-1:0] data;
    damage_e           damage;
  } expect_t;

  logic                             write_enable;
  logic                [ADDR_W-1:0] write_address;
  logic                [DATA_W-1:0] write_data;
  rh_pkg::ras_inject_t              inject;
  logic                             inject_taken;
  logic                             read_enable;
  logic                [ADDR_W-1:0] read_address;
  logic                             read_valid;
  logic                [DATA_W-1:0] read_data;
  logic                             read_correctable;
  logic                             read_uncorrectable;
  rh_pkg::ras_scrub_t               scrub;
  rh_pkg::ras_event_t               scrub_event;

  rh_ram_1r1w #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH),
      .MEMORY(rh_pkg::MEM_NONE)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_enable      (write_enable),
      .write_address     (write_address),
      .write_data        (write_data),
      .inject            (inject),
      .inject_taken      (inject_taken),
      .scrub             (scrub),
      .scrub_event       (scrub_event),
      .read_enable       (read_enable),
      .read_address      (read_address),
      .read_valid        (read_valid),
      .read_data         (read_data),
      .read_correctable  (read_correctable),
      .read_uncorrectable(read_uncorrectable)
  );

  logic    [DATA_W-1:0] model              [  DEPTH];
  bit                   known              [  DEPTH];
  damage_e              damage             [  DEPTH];
  expect_t              pipe               [LATENCY];
  bit                   expect_taken;
  bit                   after_reset;
  bit                   read_back;
  int                   reads_checked;
  int                   collisions;
  int                   corrected_seen;
  int                   uncorrectable_seen;

  // ==========================================================================
  // SCRUB
  // ==========================================================================
  // Requests come at random while scrub_on is set. The monitor samples at the
  // falling edge, when the model already holds every write issued up to this
  // cycle and no later one.
  bit                   scrub_on;
  int                   scrub_percent;
  int                   scrub_reads;
  int                   scrub_writebacks;
  int                   scrub_events;
  bit                   scrub_expect_valid [2];
  logic    [ADDR_W-1:0] scrub_expect_address [2];
  damage_e              scrub_expect_damage [2];
  bit                   scrub_expect_skip [2];
  bit                   writeback_seen [DEPTH];
  bit                   corrected_seen_at [DEPTH];

  always @(posedge clk) begin
    scrub.enable  <= scrub_on;
    scrub.request <= scrub_on && ($urandom_range(99, 0) < scrub_percent);
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      scrub_expect_valid[0] = 1'b0;
      scrub_expect_valid[1] = 1'b0;
    end else begin
      // Event of the read issued two cycles ago
      if (scrub_event.valid) begin
        scrub_events++;
        if (scrub_event.kind == rh_pkg::RAS_CORRECTABLE) begin
          corrected_seen_at[ADDR_W'(scrub_event.address)] = 1'b1;
        end
      end
      if (scrub_expect_valid[1] && !scrub_expect_skip[1]) begin
        if (scrub_event.valid !== (scrub_expect_damage[1] != CLEAN)) begin
          fail($sformatf("scrub of address %0d: event %b, damage %s", scrub_expect_address[1],
                         scrub_event.valid, scrub_expect_damage[1].name()));
        end else if (scrub_event.valid && ((scrub_event.address != 24'(scrub_expect_address[1]))
                     || (scrub_event.kind != ((scrub_expect_damage[1] == SINGLE) ?
                     rh_pkg::RAS_CORRECTABLE : rh_pkg::RAS_UNCORRECTABLE))
                     || (scrub_event.memory != rh_pkg::MEM_NONE))) begin
          fail($sformatf("scrub event %p, expected address %0d damage %s", scrub_event,
                         scrub_expect_address[1], scrub_expect_damage[1].name()));
        end
      end else if (!scrub_expect_valid[1] && scrub_event.valid) begin
        fail("scrub event without a scrub read");
      end
      scrub_expect_valid[1] = scrub_expect_valid[0];
      scrub_expect_address[1] = scrub_expect_address[0];
      scrub_expect_damage[1] = scrub_expect_damage[0];
      scrub_expect_skip[1] = scrub_expect_skip[0];

      // Reads only of words written since reset, and only while enabled
      scrub_expect_valid[0] = u_dut.g_scrub.u_scrub.scrub_read;
      if (u_dut.g_scrub.u_scrub.scrub_read) begin
        scrub_reads++;
        scrub_expect_address[0] = u_dut.g_scrub.u_scrub.scrub_address;
        scrub_expect_damage[0] = damage[u_dut.g_scrub.u_scrub.scrub_address];
        scrub_expect_skip[0] = write_enable && (write_address == u_dut.g_scrub.u_scrub.scrub_address);
        if (!known[u_dut.g_scrub.u_scrub.scrub_address]) begin
          fail($sformatf("scrub read of address %0d, never written",
                         u_dut.g_scrub.u_scrub.scrub_address));
        end
        if (!scrub.enable) fail("scrub read while disabled");
      end

      // A write-back must carry the newest data, so a racing write wins
      if (u_dut.g_scrub.u_scrub.writeback) begin
        scrub_writebacks++;
        writeback_seen[u_dut.g_scrub.u_scrub.writeback_address] = 1'b1;
        if (u_dut.g_scrub.u_scrub.writeback_data !== model[u_dut.g_scrub.u_scrub.writeback_address])
        begin
          fail($sformatf("scrub wrote back %h to address %0d, which holds %h",
                         u_dut.g_scrub.u_scrub.writeback_data,
                         u_dut.g_scrub.u_scrub.writeback_address,
                         model[u_dut.g_scrub.u_scrub.writeback_address]));
        end
        if (damage[u_dut.g_scrub.u_scrub.writeback_address] != SINGLE) begin
          fail($sformatf("scrub wrote back address %0d, damage %s",
                         u_dut.g_scrub.u_scrub.writeback_address,
                         damage[u_dut.g_scrub.u_scrub.writeback_address].name()));
        end
        damage[u_dut.g_scrub.u_scrub.writeback_address] = CLEAN;
        if (!scrub.enable) fail("scrub write-back while disabled");
      end
    end
  end

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int unsigned part = 0; part < DATA_W; part += 32) begin
      value[part+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(1, 0) == 0) return ADDR_W'($urandom_range(3, 0));
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  task automatic fail(string message);
    errors++;
    $display("[%0t] ram_1r1w %0d: %s", $time, STREAM, message);
  endtask

  // Issues one read or write in the next cycle and leaves both ports idle after it
  task automatic access(input bit do_write, input logic [ADDR_W-1:0] target,
                        input logic [DATA_W-1:0] data, input damage_e flip);
    @(posedge clk);
    write_enable <= do_write;
    write_address <= target;
    write_data <= data;
    inject <= '{single_bit: flip == SINGLE, double_bit: flip == DOUBLE};
    read_enable <= !do_write;
    read_address <= target;
    if (do_write) begin
      model[target] = data;
      known[target] = 1'b1;
      damage[target] = flip;
    end
    @(posedge clk);
    write_enable <= 1'b0;
    read_enable <= 1'b0;
    inject <= '0;
  endtask

  // Reads a word back and checks its data and flags against the model
  task automatic read_check(input logic [ADDR_W-1:0] target, input string what);
    damage_e expected;
    expected = damage[target];
    access(1'b0, target, '0, CLEAN);
    repeat (2) @(negedge clk);
    if (!read_valid) fail($sformatf("%s: no read_valid", what));
    if (read_data !== model[target] || read_correctable !== (expected == SINGLE) ||
        read_uncorrectable !== (expected == DOUBLE)) begin
      fail($sformatf("%s: address %0d read %h flags %b%b, expected %h %s", what, target,
                     read_data, read_correctable, read_uncorrectable, model[target],
                     expected.name()));
    end
  endtask

  // Waits, with requests every cycle, until the scrubber reads the word
  task automatic wait_scrub_read(input logic [ADDR_W-1:0] target, input string what);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(u_dut.g_scrub.u_scrub.scrub_read &&
                 u_dut.g_scrub.u_scrub.scrub_address == target) && waited < 4 * DEPTH + 16);
    if (waited >= 4 * DEPTH + 16) fail($sformatf("%s: the scrubber never read address %0d", what,
                                                 target));
  endtask

  // A corrected word is written back and reads clean. A write that meets the
  // scrub of its word wins over the write-back.
  task automatic scrub_directed();
    logic [ADDR_W-1:0] target;
    logic [DATA_W-1:0] newer;
    target = ADDR_W'((STREAM * 5 + 3) % DEPTH);

    scrub_on = 1'b0;
    access(1'b1, target, random_data(), SINGLE);
    writeback_seen[target] = 1'b0;
    corrected_seen_at[target] = 1'b0;
    scrub_percent = 100;
    scrub_on = 1'b1;
    wait_scrub_read(target, "repair");
    repeat (4) @(negedge clk);
    if (!writeback_seen[target] || damage[target] != CLEAN) begin
      fail($sformatf("repair: address %0d was not written back", target));
    end
    if (!corrected_seen_at[target]) begin
      fail($sformatf("repair: no corrected event for address %0d", target));
    end
    scrub_on = 1'b0;
    repeat (2) @(posedge clk);
    read_check(target, "repair");

    target = ADDR_W'((STREAM * 7 + 5) % DEPTH);
    access(1'b1, target, random_data(), SINGLE);
    writeback_seen[target] = 1'b0;
    corrected_seen_at[target] = 1'b0;
    scrub_on = 1'b1;
    wait_scrub_read(target, "race");
    newer = random_data();
    access(1'b1, target, newer, CLEAN);
    repeat (4) @(negedge clk);
    if (writeback_seen[target]) fail("race: the stale word was written back");
    if (!corrected_seen_at[target]) begin
      fail($sformatf("race: no corrected event for address %0d", target));
    end
    scrub_on = 1'b0;
    repeat (2) @(posedge clk);
    read_check(target, "race");

    // The write lands in the check stage, then while the write-back waits
    for (int delay = 1; delay <= 2; delay++) begin
      target = ADDR_W'((STREAM * 11 + 2 * delay + 1) % DEPTH);
      access(1'b1, target, random_data(), SINGLE);
      writeback_seen[target] = 1'b0;
      corrected_seen_at[target] = 1'b0;
      scrub_on = 1'b1;
      wait_scrub_read(target, "late race");
      repeat (delay) @(posedge clk);
      newer = random_data();
      fork
        access(1'b1, target, newer, CLEAN);
        begin
          @(posedge clk);
          @(negedge clk);
          if ((delay == 1) ? !u_dut.g_scrub.u_scrub.check_s2 :
              !u_dut.g_scrub.u_scrub.writeback_pending_q) begin
            fail($sformatf("late race %0d: the write missed its scrub stage", delay));
          end
        end
      join
      repeat (4) @(negedge clk);
      if (writeback_seen[target]) begin
        fail($sformatf("late race %0d: the stale word was written back", delay));
      end
      scrub_on = 1'b0;
      repeat (2) @(posedge clk);
      read_check(target, "late race");
    end
  endtask

  task automatic check_output();
    expect_t observed;
    observed = pipe[LATENCY-1];
    if (read_valid !== observed.valid) begin
      fail($sformatf("read_valid %b, expected %b", read_valid, observed.valid));
      return;
    end
    if (!observed.valid || !observed.known) return;
    reads_checked++;
    case (observed.damage)
      CLEAN: begin
        if (read_data !== observed.data || read_correctable || read_uncorrectable) begin
          fail($sformatf(
               "address %0d read %h flags %b%b, expected %h clean",
               observed.address,
               read_data,
               read_correctable,
               read_uncorrectable,
               observed.data
               ));
        end
      end
      SINGLE: begin
        corrected_seen++;
        if (read_data !== observed.data || !read_correctable || read_uncorrectable) begin
          fail($sformatf(
               "address %0d single-bit read %h flags %b%b, expected %h corrected",
               observed.address,
               read_data,
               read_correctable,
               read_uncorrectable,
               observed.data
               ));
        end
      end
      DOUBLE: begin
        uncorrectable_seen++;
        if (!read_uncorrectable || read_correctable) begin
          fail($sformatf(
               "address %0d double-bit read flags %b%b, expected uncorrectable",
               observed.address,
               read_correctable,
               read_uncorrectable
               ));
        end
      end
      default: ;
    endcase
  endtask

  initial begin
    int iteration;
    expect_t issued;
    #1;
    process::self().srandom(seed * 131 + STREAM);
    write_enable = 1'b0;
    read_enable = 1'b0;
    write_address = '0;
    read_address = '0;
    write_data = '0;
    inject = '0;
    done = 1'b0;
    errors = 0;
    expect_taken = 1'b0;
    after_reset = 1'b0;
    read_back = 1'b0;
    foreach (known[index]) known[index] = 1'b0;
    foreach (pipe[index]) pipe[index].valid = 1'b0;
    scrub_on = 1'b1;
    scrub_percent = 30;

    iteration = 0;
    while (iteration < cycles) begin
      @(posedge clk);

      // CHECK
      if (!rst_n) begin
        if (read_valid) fail("read_valid during reset");
        foreach (pipe[index]) pipe[index].valid = 1'b0;
        expect_taken = 1'b0;
        after_reset  = 1'b1;
        write_enable <= 1'b0;
        read_enable <= 1'b0;
        inject <= '0;
        continue;
      end
      check_output();
      if (inject_taken !== expect_taken) begin
        fail($sformatf("inject_taken %b, expected %b", inject_taken, expect_taken));
      end

      // STIMULUS
      for (int stage = LATENCY - 1; stage > 0; stage--) pipe[stage] = pipe[stage-1];
      issued = '{valid: 1'b0, known: 1'b0, address: '0, data: '0, damage: CLEAN};
      expect_taken = 1'b0;
      iteration++;

      begin
        bit do_read;
        bit do_write;
        logic [ADDR_W-1:0] next_read_address;
        logic [ADDR_W-1:0] next_write_address;
        logic [DATA_W-1:0] next_data;
        rh_pkg::ras_inject_t next_inject;

        // First cycle after reset: read and write one word together, then read it back
        do_read = $urandom_range(1, 0) == 1;
        do_write = $urandom_range(1, 0) == 1;
        next_read_address = random_address();
        next_write_address = random_address();
        if (after_reset || read_back) begin
          do_read = 1'b1;
          do_write = after_reset;
          next_read_address = ADDR_W'(STREAM % DEPTH);
          next_write_address = next_read_address;
        end
        read_back   = after_reset;
        next_data   = random_data();
        next_inject = '0;
        if (!after_reset) begin
          case ($urandom_range(
              19, 0
          ))
            0: next_inject.single_bit = 1'b1;
            1: next_inject.double_bit = 1'b1;
            default: ;
          endcase
        end
        after_reset = 1'b0;

        // The read sees the array before this cycle's write
        read_enable  <= do_read;
        read_address <= next_read_address;
        if (do_read) begin
          issued = '{
              valid: 1'b1,
              known: known[next_read_address],
              address: next_read_address,
              data: model[next_read_address],
              damage: damage[next_read_address]
          };
          if (do_write && next_read_address == next_write_address) collisions++;
        end

        write_enable <= do_write;
        write_address <= next_write_address;
        write_data <= next_data;
        inject <= next_inject;
        if (do_write) begin
          model[next_write_address] = next_data;
          known[next_write_address] = 1'b1;
          damage[next_write_address] = next_inject.double_bit ? DOUBLE :
              (next_inject.single_bit ? SINGLE : CLEAN);
          expect_taken = next_inject.single_bit || next_inject.double_bit;
        end
      end
      pipe[0] = issued;
    end

    // DRAIN
    repeat (LATENCY) begin
      @(posedge clk);
      check_output();
      write_enable <= 1'b0;
      read_enable <= 1'b0;
      inject <= '0;
      for (int stage = LATENCY - 1; stage > 0; stage--) pipe[stage] = pipe[stage-1];
      pipe[0].valid = 1'b0;
    end
    scrub_directed();
    if (reads_checked == 0) fail("no read was checked");
    if (collisions == 0) fail("no same-address read and write");
    if (scrub_reads == 0 || scrub_writebacks == 0 || scrub_events == 0) begin
      fail("the scrubber read, wrote back or reported nothing");
    end
    if (corrected_seen == 0) fail("no corrected read was seen");
    if (uncorrectable_seen == 0) fail("no uncorrectable read was seen");
    $display("ram_1r1w %0d (%0dx%0d): %0d reads checked, %0d same-cycle collisions,", STREAM,
             DEPTH, DATA_W, reads_checked, collisions, " %0d corrected, %0d uncorrectable",
             corrected_seen, uncorrectable_seen);
    $display("ram_1r1w %0d: %0d scrub reads, %0d write-backs, %0d scrub events", STREAM,
             scrub_reads, scrub_writebacks, scrub_events);
    done = 1'b1;
  end

endmodule

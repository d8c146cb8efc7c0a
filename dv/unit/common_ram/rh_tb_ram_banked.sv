// Random and directed traffic with a reference array for one rh_ram_banked instance.
module rh_tb_ram_banked #(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned BANKS = 4,
    parameter int unsigned SKID_DEPTH = 2,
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

  logic                             read_enable;
  logic                [ADDR_W-1:0] read_address;
  logic                             write_enable;
  logic                             write_ready;
  logic                [ADDR_W-1:0] write_address;
  logic                [DATA_W-1:0] write_data;
  rh_pkg::ras_inject_t              inject;
  logic                             inject_taken;
  logic                             read_valid;
  logic                [DATA_W-1:0] read_data;
  logic                             read_correctable;
  logic                             read_uncorrectable;
  rh_pkg::ras_scrub_t               scrub;
  rh_pkg::ras_event_t               scrub_event;

  rh_ram_banked #(
      .DATA_W    (DATA_W),
      .DEPTH     (DEPTH),
      .BANKS     (BANKS),
      .SKID_DEPTH(SKID_DEPTH),
      .MEMORY    (rh_pkg::MEM_NONE)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_enable       (read_enable),
      .read_address      (read_address),
      .write_enable      (write_enable),
      .write_ready       (write_ready),
      .write_address     (write_address),
      .write_data        (write_data),
      .inject            (inject),
      .inject_taken      (inject_taken),
      .scrub             (scrub),
      .scrub_event       (scrub_event),
      .read_valid        (read_valid),
      .read_data         (read_data),
      .read_correctable  (read_correctable),
      .read_uncorrectable(read_uncorrectable)
  );

  logic    [DATA_W-1:0] model              [  DEPTH];
  bit                   known              [  DEPTH];
  damage_e              damage             [  DEPTH];
  expect_t              pipe               [LATENCY];
  bit                   after_reset;
  bit                   read_back;
  int                   reads_checked;
  int                   forwarded;
  int                   stalls;
  int                   same_bank;
  int                   corrected_seen;
  int                   uncorrectable_seen;

  // ==========================================================================
  // SCRUB
  // ==========================================================================
  // Requests come at random while scrub_on is set. The monitor samples at the
  // falling edge, when the model holds every write accepted before this cycle.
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
        scrub_expect_skip[0] = 1'b0;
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

  // Hot words sit in the first two banks, so reads and writes meet there often
  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(2, 0) != 0) return ADDR_W'($urandom_range(2 * BANKS - 1, 0) & ~BANKS);
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  function automatic logic [ADDR_W-1:0] same_bank_address(logic [ADDR_W-1:0] address,
                                                          int unsigned row);
    return ADDR_W'(row * BANKS) | (address & ADDR_W'(BANKS - 1));
  endfunction

  task automatic fail(string message);
    errors++;
    $display("[%0t] ram_banked %0d: %s", $time, STREAM, message);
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

  // One clock: check what came out, retire the write offered last cycle, then
  // offer this cycle's read and write. A stalled write is offered again unchanged.
  task automatic step(input bit do_read, input logic [ADDR_W-1:0] next_read_address,
                      input bit do_write, input logic [ADDR_W-1:0] next_write_address,
                      input rh_pkg::ras_inject_t next_inject, input damage_e read_damage,
                      output bit accepted);
    expect_t issued;
    bit expect_taken;
    @(posedge clk);
    accepted = 1'b0;
    if (!rst_n) begin
      if (read_valid) fail("read_valid during reset");
      foreach (pipe[index]) pipe[index].valid = 1'b0;
      // Writes still in a skid are lost in reset
      foreach (known[index]) known[index] = 1'b0;
      after_reset = 1'b1;
      read_enable <= 1'b0;
      write_enable <= 1'b0;
      inject <= '0;
      return;
    end

    // CHECK
    check_output();
    expect_taken = write_enable && (inject.single_bit || inject.double_bit) && write_ready;
    if (inject_taken !== expect_taken) begin
      fail($sformatf("inject_taken %b, expected %b", inject_taken, expect_taken));
    end
    if (read_valid && u_dut.forward_hit_s2) forwarded++;

    // RETIRE
    if (write_enable && write_ready) begin
      model[write_address] = write_data;
      known[write_address] = 1'b1;
      damage[write_address] = inject.double_bit ? DOUBLE : (inject.single_bit ? SINGLE : CLEAN);
      accepted = 1'b1;
    end else if (write_enable) begin
      stalls++;
    end

    // OFFER
    for (int stage = LATENCY - 1; stage > 0; stage--) pipe[stage] = pipe[stage-1];
    issued = '{
        valid: do_read,
        known: known[next_read_address],
        address: next_read_address,
        data: model[next_read_address],
        damage: read_damage
    };
    pipe[0] = issued;
    read_enable  <= do_read;
    read_address <= next_read_address;
    if (!(write_enable && !write_ready)) begin
      write_enable <= do_write;
      write_address <= next_write_address;
      write_data <= random_data();
      inject <= do_write ? next_inject : '0;
    end
    if (do_read && do_write && (next_read_address[$clog2(
            BANKS
        )-1:0] == next_write_address[$clog2(
            BANKS
        )-1:0])) begin
      same_bank++;
    end
  endtask

  task automatic idle(int count);
    bit accepted;
    repeat (count) step(1'b0, '0, 1'b0, '0, '0, CLEAN, accepted);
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
    bit accepted;
    rh_pkg::ras_inject_t flip;
    flip = '{single_bit: 1'b1, double_bit: 1'b0};
    target = ADDR_W'((STREAM * 5 + 3) % DEPTH);

    scrub_on = 1'b0;
    step(1'b0, '0, 1'b1, target, flip, CLEAN, accepted);
    idle(SKID_DEPTH + 2);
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
    idle(SKID_DEPTH + 2);
    step(1'b1, target, 1'b0, '0, '0, CLEAN, accepted);
    idle(LATENCY);

    target = ADDR_W'((STREAM * 7 + 5) % DEPTH);
    step(1'b0, '0, 1'b1, target, flip, CLEAN, accepted);
    idle(SKID_DEPTH + 2);
    writeback_seen[target] = 1'b0;
    corrected_seen_at[target] = 1'b0;
    scrub_on = 1'b1;
    wait_scrub_read(target, "race");
    step(1'b0, '0, 1'b1, target, '0, CLEAN, accepted);
    idle(SKID_DEPTH + 4);
    if (writeback_seen[target]) fail("race: the stale word was written back");
    if (!corrected_seen_at[target]) begin
      fail($sformatf("race: no corrected event for address %0d", target));
    end
    scrub_on = 1'b0;
    idle(SKID_DEPTH + 2);
    step(1'b1, target, 1'b0, '0, '0, CLEAN, accepted);
    idle(LATENCY);
  endtask

  initial begin
    int iteration;
    bit accepted;
    logic [ADDR_W-1:0] target;
    logic [ADDR_W-1:0] neighbour;
    rh_pkg::ras_inject_t flip;
    #1;
    process::self().srandom(seed * 131 + STREAM);
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_address = '0;
    write_address = '0;
    write_data = '0;
    inject = '0;
    done = 1'b0;
    errors = 0;
    after_reset = 1'b0;
    read_back = 1'b0;
    foreach (known[index]) known[index] = 1'b0;
    foreach (pipe[index]) pipe[index].valid = 1'b0;
    scrub_on = 1'b1;
    scrub_percent = 30;

    // RANDOM TRAFFIC
    iteration = 0;
    while (iteration < cycles) begin
      bit do_read;
      bit do_write;
      logic [ADDR_W-1:0] next_read_address;
      logic [ADDR_W-1:0] next_write_address;
      do_read = $urandom_range(99, 0) < 60;
      do_write = $urandom_range(99, 0) < 60;
      next_read_address = random_address();
      next_write_address = random_address();
      // First cycle after reset: write a word and read it back at once
      if (after_reset) begin
        do_write = 1'b1;
        do_read = 1'b0;
        next_write_address = ADDR_W'(STREAM % DEPTH);
        after_reset = 1'b0;
        read_back = 1'b1;
      end else if (read_back) begin
        do_read = 1'b1;
        next_read_address = ADDR_W'(STREAM % DEPTH);
        read_back = 1'b0;
      end
      step(do_read, next_read_address, do_write, next_write_address, '0, CLEAN, accepted);
      if (rst_n) iteration++;
    end
    scrub_on = 1'b0;
    idle(SKID_DEPTH + LATENCY + 2);

    // INJECTION THROUGH THE SKID
    // The write meets a read on its bank and waits in the skid. The next read
    // of that word is forwarded clean. Once drained, the array copy is damaged.
    for (int kind = 0; kind < 2; kind++) begin
      target = ADDR_W'($urandom_range(DEPTH - 1, 0));
      neighbour = same_bank_address(target, (target / BANKS + 1) % (DEPTH / BANKS));
      flip = '0;
      if (kind == 0) flip.single_bit = 1'b1;
      else flip.double_bit = 1'b1;
      step(1'b1, neighbour, 1'b1, target, flip, CLEAN, accepted);
      step(1'b1, target, 1'b0, '0, '0, CLEAN, accepted);
      if (!accepted) fail("directed write was not accepted");
      idle(SKID_DEPTH + 2);
      step(1'b1, target, 1'b0, '0, '0, (kind == 0) ? SINGLE : DOUBLE, accepted);
      idle(LATENCY);
      step(1'b0, '0, 1'b1, target, '0, CLEAN, accepted);
      idle(SKID_DEPTH + 2);
    end

    // YOUNGEST SKID ENTRY WINS
    target = ADDR_W'($urandom_range(DEPTH - 1, 0));
    neighbour = same_bank_address(target, (target / BANKS + 1) % (DEPTH / BANKS));
    for (int repeat_index = 0; repeat_index < SKID_DEPTH; repeat_index++) begin
      step(1'b1, neighbour, 1'b1, target, '0, CLEAN, accepted);
    end
    step(1'b1, target, 1'b0, '0, '0, CLEAN, accepted);
    step(1'b1, target, 1'b0, '0, '0, CLEAN, accepted);
    idle(SKID_DEPTH + LATENCY + 2);

    // SCRUB
    scrub_directed();
    if (scrub_reads == 0 || scrub_writebacks == 0 || scrub_events == 0) begin
      fail("the scrubber read, wrote back or reported nothing");
    end

    if (reads_checked == 0) fail("no read was checked");
    if (forwarded == 0) fail("no read was forwarded from a skid");
    if (stalls == 0) fail("write_ready was never low");
    if (corrected_seen == 0) fail("no corrected read was seen");
    if (uncorrectable_seen == 0) fail("no uncorrectable read was seen");
    $display("ram_banked %0d (%0dx%0d, %0d banks, skid %0d): %0d reads checked,", STREAM, DEPTH,
             DATA_W, BANKS, SKID_DEPTH, reads_checked, " %0d forwarded, %0d write stalls,",
             forwarded, stalls, " %0d same-bank pairs", same_bank);
    $display("ram_banked %0d: %0d scrub reads, %0d write-backs, %0d scrub events", STREAM,
             scrub_reads, scrub_writebacks, scrub_events);
    done = 1'b1;
  end

endmodule

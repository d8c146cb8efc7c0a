// Unit bench for the RAM wrappers.
module tb;

  localparam int unsigned AGENTS = 9;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk;
  logic rst_n;
  int seed;
  int cycles;
  int reset_at;
  bit [AGENTS-1:0] done;
  int errors[AGENTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // INSTANCES UNDER TEST
  // ==========================================================================
  // Flops, 256x32 macros in two rows, 128x64 macros nine wide, 2048x39 macros
  rh_tb_ram_1rw #(
      .DATA_W(64),
      .DEPTH (32),
      .STREAM(0)
  ) u_flop_1rw (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .cycles(cycles),
      .done(done[0]),
      .errors(errors[0])
  );
  rh_tb_ram_1rw #(
      .DATA_W(128),
      .DEPTH (512),
      .STREAM(1)
  ) u_rows_1rw (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .cycles(cycles),
      .done(done[1]),
      .errors(errors[1])
  );
  rh_tb_ram_1rw #(
      .DATA_W(512),
      .DEPTH (128),
      .STREAM(2)
  ) u_wide_1rw (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .cycles(cycles),
      .done(done[2]),
      .errors(errors[2])
  );
  rh_tb_ram_1rw #(
      .DATA_W(64),
      .DEPTH (2048),
      .STREAM(3)
  ) u_deep_1rw (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .cycles(cycles),
      .done(done[3]),
      .errors(errors[3])
  );

  // Flops, 128x64 register files three wide, two rows of them
  rh_tb_ram_1r1w #(
      .DATA_W(64),
      .DEPTH (32),
      .STREAM(4)
  ) u_flop_1r1w (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .cycles(cycles),
      .done(done[4]),
      .errors(errors[4])
  );
  rh_tb_ram_1r1w #(
      .DATA_W(128),
      .DEPTH (128),
      .STREAM(5)
  ) u_wide_1r1w (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .cycles(cycles),
      .done(done[5]),
      .errors(errors[5])
  );
  rh_tb_ram_1r1w #(
      .DATA_W(64),
      .DEPTH (256),
      .STREAM(6)
  ) u_rows_1r1w (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .cycles(cycles),
      .done(done[6]),
      .errors(errors[6])
  );

  // Banked on macros with a two-entry skid, and on flops with a one-entry skid
  rh_tb_ram_banked #(
      .DATA_W(128),
      .DEPTH(1024),
      .BANKS(4),
      .SKID_DEPTH(2),
      .STREAM(7)
  ) u_banked (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .cycles(cycles),
      .done(done[7]),
      .errors(errors[7])
  );
  rh_tb_ram_banked #(
      .DATA_W(64),
      .DEPTH(64),
      .BANKS(2),
      .SKID_DEPTH(1),
      .STREAM(8)
  ) u_banked_flop (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .cycles(cycles),
      .done(done[8]),
      .errors(errors[8])
  );

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20_000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    $display("common_ram: seed %0d, %0d cycles, reset at %0d", seed, cycles, reset_at);

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;

    // Reset in mid-traffic, asserted and released between clock edges
    if (reset_at > 0) begin
      repeat (reset_at) @(posedge clk);
      #3 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      #2 rst_n = 1'b1;
    end

    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule

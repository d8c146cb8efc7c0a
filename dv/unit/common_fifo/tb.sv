// Unit bench for the FIFO.
module tb;

  localparam int unsigned AGENTS = 3;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic              clk;
  logic              rst_n;
  int                seed;
  int                cycles;
  int                reset_at;
  bit   [AGENTS-1:0] done;
  int                errors   [AGENTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // INSTANCES UNDER TEST
  // ==========================================================================
  rh_tb_fifo #(
      .WIDTH (37),
      .DEPTH (5),
      .STREAM(0)
  ) u_odd (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .cycles(cycles),
      .done  (done[0]),
      .errors(errors[0])
  );

  rh_tb_fifo #(
      .WIDTH (64),
      .DEPTH (8),
      .STREAM(1)
  ) u_even (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .cycles(cycles),
      .done  (done[1]),
      .errors(errors[1])
  );

  rh_tb_fifo #(
      .WIDTH (9),
      .DEPTH (1),
      .STREAM(2)
  ) u_single (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .cycles(cycles),
      .done  (done[2]),
      .errors(errors[2])
  );

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20_000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    $display("common_fifo: seed %0d, %0d cycles, reset at %0d", seed, cycles, reset_at);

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

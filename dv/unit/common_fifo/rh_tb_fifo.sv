// Random push and pop with backpressure, parity damage and injected flips for one rh_fifo.
module rh_tb_fifo #(
    parameter int unsigned WIDTH  = 37,
    parameter int unsigned DEPTH  = 5,
    parameter int unsigned STREAM = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    input  int   cycles,
    output bit   done,
    output int   errors
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct {
    logic [WIDTH-1:0] data;
    bit               damaged;
    bit               double_flip;
  } entry_t;

  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               inject_single;
  logic               inject_double;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               parity_error;

  rh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_ready  (push_ready),
      .push_data   (push_data),
      .inject_single(inject_single),
      .inject_double(inject_double),
      .pop_valid   (pop_valid),
      .pop_ready   (pop_ready),
      .pop_data    (pop_data),
      .count       (count),
      .parity_error(parity_error)
  );

  entry_t           model        [$];
  int               pushes;
  int               pops;
  int               full_cycles;
  int               parity_seen;
  int               doubles_popped;
  int               damage_slot;
  logic   [WIDTH:0] damage_mask;
  event             damage_event;

  task automatic fail(string message);
    errors++;
    $display("[%0t] fifo %0d: %s", $time, STREAM, message);
  endtask

  // ==========================================================================
  // DAMAGE
  // ==========================================================================
  // Flip stored bits of one slot with force and release, so the flop keeps the
  // damaged value until it is written again.
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_damage
    logic [WIDTH:0] damaged;
    initial begin
      forever begin
        @(damage_event);
        if (damage_slot == slot) begin
          damaged = u_dut.g_slot[slot].entry_q ^ damage_mask;
          force u_dut.g_slot[slot].entry_q = damaged;
          #1 release u_dut.g_slot[slot].entry_q;
        end
      end
    end
  end

  // ==========================================================================
  // TRAFFIC
  // ==========================================================================
  initial begin
    int iteration;
    int push_percent;
    int pop_percent;
    bit after_reset;
    #1;
    process::self().srandom(seed * 977 + STREAM);
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    inject_single = 1'b0;
    inject_double = 1'b0;
    done = 1'b0;
    errors = 0;
    after_reset = 1'b0;
    push_percent = 50;
    pop_percent = 50;

    iteration = 0;
    while (iteration < cycles) begin
      @(posedge clk);
      if (!rst_n) begin
        model.delete();
        after_reset = 1'b1;
        push_valid <= 1'b0;
        pop_ready  <= 1'b0;
        inject_single <= 1'b0;
        inject_double <= 1'b0;
        continue;
      end

      // CHECK
      if (count !== COUNT_W'(model.size())) begin
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      end
      if (push_ready !== (model.size() < DEPTH)) fail($sformatf("push_ready %b", push_ready));
      if (pop_valid !== (model.size() > 0)) fail($sformatf("pop_valid %b", pop_valid));
      if (model.size() > 0 && pop_valid) begin
        if (pop_data !== model[0].data) begin
          fail($sformatf("pop_data %h, expected %h", pop_data, model[0].data));
        end
        if (parity_error !== (pop_ready && model[0].damaged)) begin
          fail($sformatf(
               "parity_error %b with pop_ready %b, damaged %b",
               parity_error,
               pop_ready,
               model[0].damaged
               ));
        end
        if (parity_error) parity_seen++;
        if (pop_ready && model[0].double_flip) doubles_popped++;
      end else if (parity_error) begin
        fail("parity_error without a pop");
      end
      if (model.size() == DEPTH) full_cycles++;

      // RETIRE
      if (pop_valid && pop_ready) begin
        void'(model.pop_front());
        pops++;
      end
      // An armed flip lands on bit 0, and on bit 1 too for a double, which a
      // one-bit entry does not have. An even count of flips leaves the parity good.
      if (push_valid && push_ready) begin
        logic [WIDTH-1:0] flip;
        flip = WIDTH'({inject_double, inject_single || inject_double});
        model.push_back('{data: push_data ^ flip, damaged: ^flip, double_flip: inject_double});
        pushes++;
      end

      // OFFER
      // Rates change every 500 cycles so the FIFO runs full, empty and in between
      iteration++;
      if (iteration % 500 == 0) begin
        push_percent = $urandom_range(90, 10);
        pop_percent  = $urandom_range(90, 10);
      end
      if (after_reset) begin
        push_valid <= 1'b1;
        after_reset = 1'b0;
      end else begin
        push_valid <= $urandom_range(99, 0) < push_percent;
      end
      push_data <= WIDTH'({$urandom, $urandom});
      pop_ready <= $urandom_range(99, 0) < pop_percent;
      inject_single <= 1'b0;
      inject_double <= 1'b0;
      if ($urandom_range(99, 0) < 2) begin
        if ($urandom_range(1, 0) == 0) inject_single <= 1'b1;
        else inject_double <= 1'b1;
      end

      // Damage the head entry now and then, after this edge has settled. A
      // stalled head is left alone, since the pop side must hold it stable.
      if (model.size() > 0 && !model[0].damaged && !(pop_valid && !pop_ready) && $urandom_range(
              99, 0
          ) < 3) begin
        bit flip_data;
        int unsigned flip_bit;
        @(negedge clk);
        if (rst_n) begin
          flip_bit = $urandom_range(WIDTH, 0);
          damage_mask = (WIDTH + 1)'(1) << flip_bit;
          damage_slot = int'(u_dut.read_pointer_q);
          ->damage_event;
          flip_data = flip_bit < WIDTH;
          if (flip_data) model[0].data[flip_bit] = ~model[0].data[flip_bit];
          model[0].damaged = 1'b1;
        end
      end
    end

    if (pushes == 0 || pops == 0) fail("no traffic");
    if (full_cycles == 0) fail("never full");
    if (parity_seen == 0) fail("no parity error was seen");
    if (doubles_popped == 0) fail("no entry with a double flip was popped");
    $display("fifo %0d (%0d x %0d): %0d pushes, %0d pops, %0d full cycles, %0d parity errors, %0d %s",
             STREAM, DEPTH, WIDTH, pushes, pops, full_cycles, parity_seen, doubles_popped,
             "double flips popped");
    done = 1'b1;
  end

endmodule

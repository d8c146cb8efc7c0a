// FIFO occupancy assertions, bound to every rh_fifo.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_fifo_checker #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               inject_single,
    input logic               inject_double,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count,
    input logic               parity_error
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count <= COUNT_W'(DEPTH))
  else $error("fifo: count %0d above depth %0d", count, DEPTH);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push |-> count < COUNT_W'(DEPTH))
  else $error("fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> count != '0)
  else $error("fifo: pop while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("fifo: count does not follow pushes and pops");

  a_flags_match_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pop_valid == (count != '0)) && (push_ready == (count != COUNT_W'(DEPTH))))
  else $error("fifo: ready or valid disagrees with count");

  // ORDER AGAINST A REFERENCE QUEUE
  // The queue holds each entry as the armed flip leaves it, on bit 0 for a
  // single flip and bits 0 and 1 for a double, so a double flip that keeps
  // the parity good must leave with exactly those two bits changed.
  logic [  DEPTH-1:0][WIDTH-1:0] model_entry_q;
  logic [  DEPTH-1:0]            model_odd_q;  // a flip that parity finds
  logic [  WIDTH-1:0]            inject_mask;
  logic [INDEX_W-1:0]            model_head_q;
  logic [INDEX_W-1:0]            model_tail_q;
  logic [COUNT_W-1:0]            model_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q  <= '0;
      model_tail_q  <= '0;
      model_count_q <= '0;
    end else begin
      if (push) begin
        model_tail_q <= (model_tail_q == INDEX_W'(DEPTH - 1)) ? '0 : model_tail_q + 1'b1;
      end
      if (pop) begin
        model_head_q <= (model_head_q == INDEX_W'(DEPTH - 1)) ? '0 : model_head_q + 1'b1;
      end
      model_count_q <= model_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // A one-bit FIFO has no bit 1, so a double flip changes bit 0 alone
  assign inject_mask = WIDTH'({inject_double, inject_single || inject_double});

  always_ff @(posedge clk) begin
    if (push) begin
      model_entry_q[model_tail_q] <= push_data ^ inject_mask;
      model_odd_q[model_tail_q]   <= ^inject_mask;
    end
  end

  // An entry damaged in place must leave flagged, and every other one as pushed and flipped
  // The entry is compared only on a pop, and the assertion samples one bit
  logic pop_differs;

  always_comb begin
    pop_differs = 1'b0;
    if (pop) begin
      pop_differs = (pop_data != model_entry_q[model_head_q]);
    end
  end

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pop |-> parity_error || !pop_differs)
  else $error("fifo: popped entry is not the oldest one pushed");

  a_single_flip_found :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pop && model_odd_q[model_head_q] |-> parity_error)
  else $error("fifo: an entry with an injected single flip left without a parity error");

  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count == model_count_q)
  else $error("fifo: count %0d differs from %0d entries held", count, model_count_q);

  // POP SIDE
  rh_handshake_checker #(
      .WIDTH(WIDTH)
  ) u_pop_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pop_valid),
      .ready  (pop_ready),
      .payload(pop_data)
  );

endmodule

bind rh_fifo rh_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (push_valid),
    .push_ready   (push_ready),
    .push_data    (push_data),
    .inject_single(inject_single),
    .inject_double(inject_double),
    .pop_valid    (pop_valid),
    .pop_ready    (pop_ready),
    .pop_data     (pop_data),
    .count        (count),
    .parity_error (parity_error)
);

/* verilator coverage_on */

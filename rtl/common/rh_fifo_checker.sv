// FIFO occupancy assertions, bound to every rh_fifo.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
module rh_fifo_checker #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("fifo: count %0d above depth %0d", count, DEPTH);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH))
  else $error("fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("fifo: pop while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("fifo: count does not follow pushes and pops");

  a_flags_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pop_valid == (count != '0)) && (push_ready == (count != COUNT_W'(DEPTH))))
  else $error("fifo: ready or valid disagrees with count");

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
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);

// Occupancy checks of the table's own FIFO and bank queue.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_table_queue_checker #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned PUSH_W  = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic [COUNT_W-1:0] count_q,
    input logic [ PUSH_W-1:0] pushed,
    input logic               popped
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  property p_count_bound;
    @(posedge clk) disable iff (!rst_n || !reset_seen) count_q <= COUNT_W'(DEPTH);
  endproperty
  a_count_bound :
  assert property (p_count_bound)
  else $error("queue holds more entries than its depth");

  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    (int'(count_q) + int'(pushed) - int'(popped)) <= int'(DEPTH);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow)
  else $error("queue pushed past its depth");

  property p_no_underflow;
    @(posedge clk) disable iff (!rst_n || !reset_seen) popped |-> (count_q != '0);
  endproperty
  a_no_underflow :
  assert property (p_no_underflow)
  else $error("queue popped while empty");

  property p_flush_empties;
    @(posedge clk) disable iff (!rst_n || !reset_seen) flush |=> (count_q == '0);
  endproperty
  a_flush_empties :
  assert property (p_flush_empties)
  else $error("queue not empty after a flush");

endmodule

bind rh_table_fifo rh_table_queue_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PUSH_W (1)
) u_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .count_q(count_q),
    .pushed (push),
    .popped (pop)
);

bind rh_table_bank_queue rh_table_queue_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(FREE_W),
    .PUSH_W ($clog2(LANES + 1))
) u_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .count_q(count_q),
    .pushed (push_count),
    .popped (pop)
);

/* verilator coverage_on */

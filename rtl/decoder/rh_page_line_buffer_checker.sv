// Occupancy checks bound into rh_page_line_buffer.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_page_line_buffer_checker
  import rh_pkg::*;
#(
    parameter  int unsigned COLUMN_LINES = 16,
    localparam int unsigned COLUMN_W     = $clog2(NUM_COLUMNS),
    localparam int unsigned COUNT_W      = $clog2(COLUMN_LINES + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                push,
    input logic [   COLUMN_W-1:0]              push_column,
    input logic [NUM_COLUMNS-1:0][COUNT_W-1:0] stored_q,
    input logic [NUM_COLUMNS-1:0][COUNT_W-1:0] count,
    input logic [NUM_COLUMNS-1:0]              pop_valid,
    input logic [NUM_COLUMNS-1:0]              pop_ready,
    input logic [NUM_COLUMNS-1:0][        1:0] held,
    input logic [NUM_COLUMNS-1:0][        1:0] inflight
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  a_region_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push |-> (stored_q[push_column] < COUNT_W'(COLUMN_LINES)))
  else $error("line written over an unread line of column %0d", push_column);

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : g_column
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count[column] <= COUNT_W'(COLUMN_LINES))
    else $error("column %0d holds more lines than its share", column);

    a_prefetch_room :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (3'(held[column]) + 3'(inflight[column])) <= 3'd2)
    else $error("column %0d prefetch overrun", column);

    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop_ready[column] |-> pop_valid[column])
    else $error("column %0d popped with no line", column);
  end

endmodule

bind rh_page_line_buffer rh_page_line_buffer_checker #(.COLUMN_LINES(COLUMN_LINES)) u_checker (.*);

/* verilator coverage_on */

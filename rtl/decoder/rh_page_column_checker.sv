// Buffer invariants bound into rh_page_column and rh_page_parser.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_page_column_checker #(
    parameter int unsigned QUEUE_DEPTH = 32
) (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        start,
    input logic        started_q,
    input logic        bitmap_write,
    input logic        bitmap_read,
    input logic [ 3:0] out_count,
    input logic        out_valid,
    input logic [ 3:0] pop_count,
    input logic [ 5:0] count,
    input logic        parser_error_valid,
    input logic        parser_error_untaken,
    input logic        lines_done,
    input logic        info_valid,
    input logic [63:0] info_rows,
    input logic        info_empty
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // The end flag leaves out the parser errors that need a line taken
  a_end_error_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      parser_error_valid && !parser_error_untaken |-> !lines_done)
  else $error("parser error without a line taken left out of the end flag");

  a_start_flushed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) start |-> !started_q)
  else $error("column started before the flush of its last job");

  a_bitmap_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(bitmap_write && bitmap_read))
  else $error("bitmap buffer read and written in one cycle");

  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 6'(pop_count) <= count)
  else $error("value queue popped past its count");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      out_valid |-> (7'(count) + 7'(out_count) <= 7'(QUEUE_DEPTH)))
  else $error("value queue pushed past its depth");

  a_info_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      info_valid |-> (info_empty == (info_rows == '0)))
  else $error("page description's empty flag differs from its row count");

  a_pop_size :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop_count <= 4'd8)
  else $error("value queue pop larger than a beat");

endmodule

bind rh_page_column rh_page_column_checker #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_checker (.*);

/* verilator coverage_on */

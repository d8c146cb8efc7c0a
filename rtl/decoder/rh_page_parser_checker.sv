// Line buffer checks bound into rh_page_parser.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_page_parser_checker #(
    parameter  int unsigned LINE_CAPACITY = 16,
    localparam int unsigned LINE_COUNT_W  = $clog2(LINE_CAPACITY + 1),
    localparam int unsigned BITMAP_FULL_W = 23
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     arrival_push,
    input logic [ LINE_COUNT_W-1:0] buffer_count,
    input logic [             63:0] lines_left_q,
    input logic                     lines_remain_q,
    input logic [             31:0] page_left_q,
    input logic                     page_trailer_q,
    input logic [BITMAP_FULL_W-1:0] bitmap_full_q,
    input logic                     bitmap_part_q,
    input logic                     bitmap_left_q
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // The decoder never stalls the read engine's data bus.
  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arrival_push |-> (buffer_count < LINE_COUNT_W'(LINE_CAPACITY)))
  else $error("line arrived at a full column buffer");

  // Walk flags kept beside the counts they test
  a_lines_remain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lines_remain_q == (lines_left_q != '0))
  else $error("lines remaining flag differs from the line count");

  a_page_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      page_trailer_q == (page_left_q == 32'd2))
  else $error("trailer flag differs from the page line count");

  a_bitmap_left :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bitmap_left_q == ((bitmap_full_q != '0) || bitmap_part_q))
  else $error("bitmap lines flag differs from the bitmap line counts");

endmodule

bind rh_page_parser rh_page_parser_checker #(.LINE_CAPACITY(LINE_CAPACITY)) u_checker (.*);

/* verilator coverage_on */

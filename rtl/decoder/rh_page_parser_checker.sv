// Line buffer checks bound into rh_page_parser.
/* verilator lint_off SYNCASYNCNET */
module rh_page_parser_checker (
    input logic clk,
    input logic rst_n,
    input logic arrival_push,
    input logic fifo_push_ready,
    input logic take,
    input logic stale_head
);

  // The decoder never stalls the read engine's data bus.
  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_push |-> fifo_push_ready)
  else $error("line arrived at a full column buffer");

  a_no_stale_use :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !stale_head)
  else $error("line left over from a flushed job was used");

endmodule

bind rh_page_parser rh_page_parser_checker u_checker (.*);

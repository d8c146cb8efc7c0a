// Line buffer checks bound into rh_page_parser.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_page_parser_checker #(
    parameter  int unsigned LINE_CAPACITY = 16,
    localparam int unsigned LINE_COUNT_W  = $clog2(LINE_CAPACITY + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    arrival_push,
    input logic [LINE_COUNT_W-1:0] buffer_count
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

endmodule

bind rh_page_parser rh_page_parser_checker #(.LINE_CAPACITY(LINE_CAPACITY)) u_checker (.*);

/* verilator coverage_on */

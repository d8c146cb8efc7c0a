// Run-end assertions of one merge node, bound to rh_sort_merge_node.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_sort_merge_node_checker
  import rh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic left_valid,
    input logic left_ready,
    input logic left_run_end,
    input logic right_valid,
    input logic right_ready,
    input logic right_run_end,
    input logic out_valid,
    input logic out_ready,
    input logic out_run_end,
    input logic node_empty      // no record, marker or beat held
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned ENDS_W = 32;

  logic [ENDS_W-1:0] left_ends_q;
  logic [ENDS_W-1:0] right_ends_q;
  logic [ENDS_W-1:0] out_ends_q;
  logic [ENDS_W-1:0] both_ends;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_ends_q  <= '0;
      right_ends_q <= '0;
      out_ends_q   <= '0;
    end else if (flush) begin
      left_ends_q  <= '0;
      right_ends_q <= '0;
      out_ends_q   <= '0;
    end else begin
      left_ends_q  <= left_ends_q + ENDS_W'(left_valid && left_ready && left_run_end);
      right_ends_q <= right_ends_q + ENDS_W'(right_valid && right_ready && right_run_end);
      out_ends_q   <= out_ends_q + ENDS_W'(out_valid && out_ready && out_run_end);
    end
  end

  assign both_ends = (left_ends_q < right_ends_q) ? left_ends_q : right_ends_q;

  // RUN ENDS
  a_out_run_end_paired :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      out_valid && out_ready && out_run_end |-> out_ends_q < both_ends)
  else $error("merge node: output run end before both inputs ended the run");

  a_out_run_end_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush) node_empty |-> out_ends_q == both_ends)
  else
    $error(
        "merge node: empty with %0d runs ended on both sides and %0d out", both_ends, out_ends_q
    );

endmodule

bind rh_sort_merge_node rh_sort_merge_node_checker u_node_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .left_valid(left_valid),
    .left_ready(left_ready),
    .left_run_end(left_run_end),
    .right_valid(right_valid),
    .right_ready(right_ready),
    .right_run_end(right_run_end),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_run_end(out_run_end),
    .node_empty   (!stage_valid[0] && !stage_valid[1]
        && (g_side[0].g_bank[0].level_q == '0) && (g_side[0].g_bank[1].level_q == '0)
        && (g_side[0].g_bank[2].level_q == '0) && (g_side[0].g_bank[3].level_q == '0)
        && (g_side[1].g_bank[0].level_q == '0) && (g_side[1].g_bank[1].level_q == '0)
        && (g_side[1].g_bank[2].level_q == '0) && (g_side[1].g_bank[3].level_q == '0))
);

/* verilator coverage_on */

// Row counter of 64 bits in two halves, the upper one taking the carry a cycle later.
module rh_partition_counter #(
    parameter int unsigned STEP_W = 3
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic [STEP_W-1:0] step,
    output logic [      63:0] value,
    output logic              settled  // no carry on its way to the upper half
);

  localparam int unsigned HALF_W = 32;

  logic [HALF_W-1:0] low_q;
  logic [HALF_W-1:0] high_q;
  logic              carry_q;
  logic [  HALF_W:0] low_sum;

  assign low_sum = {1'b0, low_q} + (HALF_W + 1)'(step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else if (clear) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else begin
      low_q   <= low_sum[HALF_W-1:0];
      carry_q <= low_sum[HALF_W];
      high_q  <= high_q + HALF_W'(carry_q);
    end
  end

  assign value   = {high_q, low_q};
  assign settled = !carry_q;

endmodule

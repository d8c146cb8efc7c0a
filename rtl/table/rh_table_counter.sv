// 64-bit event counter split into two 32-bit halves with a registered carry.
module rh_table_counter #(
    parameter int unsigned STEP_W = 5
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic [STEP_W-1:0] step,
    output logic [      63:0] value
);

  localparam int unsigned HALF_W = 32;

  logic [STEP_W-1:0] step_q;
  logic [HALF_W-1:0] low_q;
  logic [HALF_W-1:0] high_q;
  logic              carry_q;
  logic [  HALF_W:0] low_sum;

  assign low_sum = {1'b0, low_q} + (HALF_W + 1)'(step_q);

  // The step is registered because it comes late from the input handshake,
  // and the high half takes the carry one cycle after the low half, so the
  // value is exact two cycles after the last step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q  <= '0;
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else if (clear) begin
      step_q  <= '0;
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else begin
      step_q  <= step;
      low_q   <= low_sum[HALF_W-1:0];
      carry_q <= low_sum[HALF_W];
      high_q  <= high_q + HALF_W'(carry_q);
    end
  end

  assign value = {high_q, low_q};

endmodule

// Row counter added in two halves, with the step and the carry each a stage behind.
module rh_filter_counter #(
    parameter int unsigned WIDTH  = 48,
    parameter int unsigned STEP_W = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              step_valid,
    input  logic [STEP_W-1:0] step,
    output logic [ WIDTH-1:0] value,
    output logic              settled     // no step or carry is on its way in
);

  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic              step_valid_q;
  logic [STEP_W-1:0] step_q;
  logic [ LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic              carry_q;
  logic [   LOW_W:0] low_sum;

  assign low_sum = {1'b0, low_q} + (LOW_W + 1)'(step_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
      low_q        <= '0;
      high_q       <= '0;
      carry_q      <= 1'b0;
    end else if (clear) begin
      step_valid_q <= 1'b0;
      low_q        <= '0;
      high_q       <= '0;
      carry_q      <= 1'b0;
    end else begin
      step_valid_q <= step_valid;
      if (step_valid_q) begin
        low_q <= low_sum[LOW_W-1:0];
      end
      carry_q <= step_valid_q && low_sum[LOW_W];
      if (carry_q) begin
        high_q <= high_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      step_q <= step;
    end
  end

  assign value   = {high_q, low_q};
  assign settled = !step_valid_q && !carry_q;

endmodule

// Register stage for a control signal that one unit sends to another.
module rh_stage_register #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] source,
    output logic [WIDTH-1:0] destination
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      destination <= '0;
    end else begin
      destination <= source;
    end
  end

endmodule

// Clocked models of the platform's flip-flops, for the Verilator gate-level runs.
`timescale 1ns / 10ps

// Reset wins over set, as in the platform's model
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) QN <= 1'b1;
    else if (!SETN) QN <= 1'b0;
    else QN <= !D;
  end
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule

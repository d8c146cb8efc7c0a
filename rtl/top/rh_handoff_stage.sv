// One-entry register stage for a valid-ready handshake between units.
module rh_handoff_stage #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // The stage carries one transfer at a time. Every use is a command that
  // comes at most once per job, so the half rate costs nothing.
  logic             full_q;
  logic [WIDTH-1:0] data_q;

  assign in_ready  = !full_q;
  assign out_valid = full_q;
  assign out_data  = data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else if (flush) begin
      full_q <= 1'b0;
    end else if (!full_q) begin
      full_q <= in_valid;
    end else if (out_ready) begin
      full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !full_q) begin
      data_q <= in_data;
    end
  end

endmodule

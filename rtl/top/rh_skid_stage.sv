// Two-entry register stage for a valid-ready stream, at full rate, with parity per entry.
module rh_skid_stage #(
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
    output logic [WIDTH-1:0] out_data,
    output logic             out_poison  // out_data failed its parity
);

  // Both ready and valid leave from flops. The second entry takes the beat
  // that arrives in the cycle the output stalls.
  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             main_parity_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             skid_parity_q;
  logic             in_parity;
  logic             take_in;
  logic             main_free;

  assign in_ready = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data = main_data_q;
  assign take_in = in_valid && !skid_valid_q;
  assign main_free = !main_valid_q || out_ready;

  // The parity moves with its entry from the skid to the main register, so
  // the check at the output covers both.
  assign in_parity = ^in_data;
  assign out_poison = main_parity_q ^ (^main_data_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (flush) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_free) begin
      main_valid_q <= skid_valid_q || take_in;
      skid_valid_q <= 1'b0;
    end else if (take_in) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (main_free) begin
      main_data_q   <= skid_valid_q ? skid_data_q : in_data;
      main_parity_q <= skid_valid_q ? skid_parity_q : in_parity;
    end
    if (!main_free && take_in) begin
      skid_data_q   <= in_data;
      skid_parity_q <= in_parity;
    end
  end

endmodule

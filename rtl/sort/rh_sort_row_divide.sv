// Rows of a record side from its byte length: length / 16, or length / 8 / 3 four bits a cycle.
module rh_sort_row_divide (
    input logic clk,

    input  logic        load,      // takes the length while step is low
    input  logic        step,
    input  logic        wide,      // 24-byte records
    input  logic [63:0] length,
    output logic        done,      // held until the next load
    output logic [63:0] quotient
);

  logic [63:0] divide_q;
  logic [63:0] quotient_q;
  logic [1:0]  remainder_q;
  logic [4:0]  divide_count_q;  // 16 steps of four bits
  logic [63:0] quotient_next;
  logic [1:0]  remainder_next;

  assign done = divide_count_q[4];
  assign quotient = quotient_q;

  always_comb begin
    logic [2:0] partial;
    quotient_next = quotient_q;
    remainder_next = remainder_q;
    for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
      partial = {remainder_next, divide_q[63-bit_index]};
      quotient_next = {quotient_next[62:0], partial >= 3'd3};
      remainder_next = (partial >= 3'd3) ? 2'(partial - 3'd3) : 2'(partial);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      divide_q       <= wide ? length >> 3 : '0;
      quotient_q     <= '0;
      remainder_q    <= '0;
      divide_count_q <= '0;
      if (!wide) begin
        divide_count_q <= 5'd16;
        quotient_q     <= length >> 4;
      end
    end else if (step && !divide_count_q[4]) begin
      divide_q       <= divide_q << 4;
      quotient_q     <= quotient_next;
      remainder_q    <= remainder_next;
      divide_count_q <= divide_count_q + 1'b1;
    end
  end

endmodule

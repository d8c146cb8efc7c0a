// First-word fall-through flop FIFO with flush and even parity per entry.
module rh_table_fifo #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count,
    output logic               parity_error
);

  logic [  DEPTH-1:0][WIDTH-1:0] entries_q;
  logic [  DEPTH-1:0]            parity_q;
  logic [INDEX_W-1:0]            write_index_q;
  logic [INDEX_W-1:0]            read_index_q;
  logic [COUNT_W-1:0]            count_q;
  logic                          push;
  logic                          pop;

  assign push_ready = (count_q != COUNT_W'(DEPTH));
  assign pop_valid = (count_q != '0);
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign count = count_q;
  assign pop_data = entries_q[read_index_q];
  assign parity_error = pop && (^{parity_q[read_index_q], entries_q[read_index_q]});

  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index);
    next_index = (index == INDEX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
    end else if (flush) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
    end else begin
      if (push) begin
        write_index_q <= next_index(write_index_q);
      end
      if (pop) begin
        read_index_q <= next_index(read_index_q);
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      entries_q[write_index_q] <= push_data;
      parity_q[write_index_q]  <= ^push_data;
    end
  end

endmodule

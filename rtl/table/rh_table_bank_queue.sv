// Per-bank operation queue taking up to four lanes a cycle in lane order.
module rh_table_bank_queue
  import rh_table_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned FREE_W  = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic [ LANES-1:0] steer_queue_push,
    input  op_t  [ LANES-1:0] steer_queue_op,
    output logic [FREE_W-1:0] queue_steer_free,
    output logic              queue_bank_valid,
    input  logic              bank_queue_ready,
    output op_t               queue_bank_op,
    output logic              queue_ht_parity_error
);

  localparam int unsigned RANK_W = $clog2(LANES + 1);

  logic [  DEPTH-1:0][$bits(op_t)-1:0] entries_q;
  logic [  DEPTH-1:0]                  parity_q;
  logic [INDEX_W-1:0]                  write_index_q;
  logic [INDEX_W-1:0]                  read_index_q;
  logic [ FREE_W-1:0]                  count_q;
  logic [  LANES-1:0][     RANK_W-1:0] lane_rank;
  logic [ RANK_W-1:0]                  push_count;
  logic                                pop;

  // LANE RANKS
  always_comb begin
    push_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_rank[lane] = push_count;
      push_count = push_count + RANK_W'(steer_queue_push[lane]);
    end
  end

  assign pop = queue_bank_valid && bank_queue_ready;
  assign queue_bank_valid = (count_q != '0);
  assign queue_bank_op = op_t'(entries_q[read_index_q]);
  assign queue_steer_free = FREE_W'(DEPTH) - count_q;
  assign queue_ht_parity_error = pop && (^{parity_q[read_index_q], entries_q[read_index_q]});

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
      write_index_q <= write_index_q + INDEX_W'(push_count);
      read_index_q  <= read_index_q + INDEX_W'(pop);
      count_q       <= count_q + FREE_W'(push_count) - FREE_W'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (steer_queue_push[lane]) begin
        entries_q[write_index_q+INDEX_W'(lane_rank[lane])] <= steer_queue_op[lane];
        parity_q[write_index_q+INDEX_W'(lane_rank[lane])]  <= ^steer_queue_op[lane];
      end
    end
  end

endmodule

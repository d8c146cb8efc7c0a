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
    input  logic [ LANES-1:0] steer_queue_push,      // lanes for this bank, if the beat is taken
    input  logic              steer_queue_take,
    input  op_t  [ LANES-1:0] steer_queue_op,
    input  logic [ LANES-1:0] steer_queue_parity,    // even parity of each lane's op
    output logic [FREE_W-1:0] queue_steer_free,
    output logic              queue_bank_valid,
    input  logic              bank_queue_ready,
    output op_t               queue_bank_op,
    output logic              queue_ht_parity_error
);

  localparam int unsigned RANK_W = $clog2(LANES + 1);
  localparam int unsigned COLUMN_W = $clog2(LANES);
  localparam int unsigned OP_W = $bits(op_t);

  if ((DEPTH % LANES) != 0 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("rh_table_bank_queue: DEPTH must be a power of two and a multiple of the lanes");
  end

  logic [  DEPTH-1:0][  OP_W-1:0] entries_q;
  logic [  DEPTH-1:0]             parity_q;
  logic [INDEX_W-1:0]             write_index_q;
  logic [INDEX_W-1:0]             read_index_q;
  logic [ FREE_W-1:0]             count_q;
  logic [  LANES-1:0][RANK_W-1:0] lane_rank;
  logic [ RANK_W-1:0]             offer_count;
  logic [ RANK_W-1:0]             push_count;
  logic                           pop;

  // LANE RANKS
  // Everything up to the entry enables is worked out from the offered lanes,
  // because the take decision arrives late in the cycle.
  always_comb begin
    offer_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_rank[lane] = offer_count;
      offer_count = offer_count + RANK_W'(steer_queue_push[lane]);
    end
  end

  assign push_count = steer_queue_take ? offer_count : '0;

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

  // COLUMN STEERING
  // Entry e sits in column e mod LANES. The pushed lanes land on consecutive
  // entries, so every column takes at most one lane a cycle and the lane mux
  // is built once per column instead of once per entry.
  logic [LANES-1:0]              column_offer;
  logic [LANES-1:0][INDEX_W-1:0] column_index;
  logic [LANES-1:0][   OP_W-1:0] column_op;
  logic [LANES-1:0]              column_parity;

  always_comb begin
    for (int column = 0; column < LANES; column++) begin
      logic [COLUMN_W-1:0] offset;
      offset = COLUMN_W'(column) - write_index_q[COLUMN_W-1:0];
      column_offer[column] = 1'b0;
      column_index[column] = write_index_q + INDEX_W'(offset);
      column_op[column] = '0;
      column_parity[column] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (steer_queue_push[lane] && (lane_rank[lane] == RANK_W'(offset))) begin
          column_offer[column] = 1'b1;
          column_op[column] = column_op[column] | steer_queue_op[lane];
          column_parity[column] = column_parity[column] | steer_queue_parity[lane];
        end
      end
    end
  end

  // STORAGE
  // Offered lanes are written into free entries whether or not the beat is
  // taken, and only the pointers wait for the take. This keeps the late take
  // decision off the enables of every entry bit. An entry written for a beat
  // that is not taken stays free.
  logic [LANES-1:0] column_room;

  always_comb begin
    for (int column = 0; column < LANES; column++) begin
      logic [COLUMN_W-1:0] offset;
      offset = COLUMN_W'(column) - write_index_q[COLUMN_W-1:0];
      column_room[column] = (FREE_W'(offset) < queue_steer_free);
    end
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    localparam int unsigned COLUMN = entry % LANES;

    always_ff @(posedge clk) begin
      if (column_offer[COLUMN] && column_room[COLUMN] &&
          (column_index[COLUMN] == INDEX_W'(entry))) begin
        entries_q[entry] <= column_op[COLUMN];
        parity_q[entry]  <= column_parity[COLUMN];
      end
    end
  end

endmodule

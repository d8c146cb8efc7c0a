// Ranks the leaves for the next read by output group, first request, last received key and number.
module rh_sort_read_rank
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic            [NUM_LEAVES-1:0] candidate,  // run lines left and a chunk free
    input group_distance_t [NUM_LEAVES-1:0] distance,   // output groups past the present one
    input logic            [NUM_LEAVES-1:0] first,      // nothing of the run requested yet
    input logic            [NUM_LEAVES-1:0] key_valid,  // records of the run received
    input word_t           [NUM_LEAVES-1:0] key,        // key 0 of the last record received

    output logic  winner_valid,
    output leaf_t winner
);

  localparam int unsigned LEVELS = LEAF_W;
  localparam int unsigned RANK_W = 1 + GROUP_DISTANCE_W + 1 + 1 + $bits(word_t);
  localparam int unsigned LOW_W = RANK_W / 2;

  // Smaller ranks first. Bit fields from the top: not a candidate, group
  // distance, not first, no key yet, key.
  typedef struct packed {
    logic [RANK_W-1:0] rank;
    leaf_t             leaf;
  } entry_t;

  // ==========================================================================
  // RANK KEYS
  // ==========================================================================
  entry_t [NUM_LEAVES-1:0] entry_q;
  logic valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= !clear;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned leaf = 0; leaf < NUM_LEAVES; leaf++) begin
      entry_q[leaf].leaf <= leaf_t'(leaf);
      entry_q[leaf].rank <= {
        !candidate[leaf],
        distance[leaf],
        !first[leaf],
        !first[leaf] && !key_valid[leaf],
        (first[leaf] || !key_valid[leaf]) ? word_t'(0) : key[leaf]
      };
    end
  end

  // ==========================================================================
  // MINIMUM TREE
  // ==========================================================================
  // Each level compares the two halves of the rank in one stage and picks in
  // the next, so no stage holds a compare wider than 36 bits. On equal ranks
  // the lower leaf wins.
  entry_t [LEVELS:0][NUM_LEAVES-1:0] level_entry;
  logic [LEVELS:0] level_valid;

  assign level_entry[0] = entry_q;
  assign level_valid[0] = valid_q;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned PAIRS = NUM_LEAVES >> (level + 1);

    entry_t [2*PAIRS-1:0] pair_q;
    logic [PAIRS-1:0] high_less_q;
    logic [PAIRS-1:0] high_equal_q;
    logic [PAIRS-1:0] low_not_greater_q;
    logic compare_valid_q;
    entry_t [PAIRS-1:0] pick_q;
    logic pick_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        compare_valid_q <= 1'b0;
        pick_valid_q    <= 1'b0;
      end else begin
        compare_valid_q <= level_valid[level] && !clear;
        pick_valid_q    <= compare_valid_q && !clear;
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        entry_t left;
        entry_t right;
        left = level_entry[level][2*pair];
        right = level_entry[level][2*pair+1];
        pair_q[2*pair] <= left;
        pair_q[2*pair+1] <= right;
        high_less_q[pair] <= left.rank[RANK_W-1:LOW_W] < right.rank[RANK_W-1:LOW_W];
        high_equal_q[pair] <= left.rank[RANK_W-1:LOW_W] == right.rank[RANK_W-1:LOW_W];
        low_not_greater_q[pair] <= left.rank[LOW_W-1:0] <= right.rank[LOW_W-1:0];
      end
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        pick_q[pair] <= (high_less_q[pair] || (high_equal_q[pair] && low_not_greater_q[pair])) ?
            pair_q[2*pair] : pair_q[2*pair+1];
      end
    end

    assign level_entry[level+1] = ($bits(entry_t) * NUM_LEAVES)'(pick_q);
    assign level_valid[level+1] = pick_valid_q;
  end

  // The top bit of the rank marks a leaf that is not a candidate
  assign winner_valid = level_valid[LEVELS] && !level_entry[LEVELS][0].rank[RANK_W-1];
  assign winner = level_entry[LEVELS][0].leaf;

endmodule

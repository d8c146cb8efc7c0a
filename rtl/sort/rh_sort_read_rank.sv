// Ranks the leaves for the next read by output group, first request, last received key and number.
module rh_sort_read_rank
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [NUM_LEAVES-1:0] candidate,  // run lines left and a chunk free
    input group_distance_t [NUM_LEAVES-1:0] distance,  // output groups past the present one
    input logic [NUM_LEAVES-1:0] first,  // nothing of the run requested yet
    input logic [NUM_LEAVES-1:0] in_share,  // drained lately, bursts in flight under its share
    input logic [NUM_LEAVES-1:0] key_valid,  // records of the run received
    input last_key_t [NUM_LEAVES-1:0] key,  // last record received

    output logic  winner_valid,
    output leaf_t winner
);

  localparam int unsigned LEVELS = LEAF_W;
  localparam int unsigned RANK_W = 1 + GROUP_DISTANCE_W + 1 + 1 + 1 + $bits(last_key_t);

  // Smaller ranks first. Bit fields from the top: not a candidate, group
  // distance, not first, not in its share, no key yet, key.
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
        !first[leaf] && !in_share[leaf],
        !first[leaf] && !key_valid[leaf],
        (first[leaf] || !key_valid[leaf]) ? last_key_t'(0) : key[leaf]
      };
    end
  end

  // ==========================================================================
  // MINIMUM TREE
  // ==========================================================================
  // Each level compares the rank in parts of at most 36 bits in one stage
  // and combines the parts and picks in the next. On equal ranks the lower
  // leaf wins.
  localparam int unsigned PART_W = 36;
  localparam int unsigned PARTS = (RANK_W + PART_W - 1) / PART_W;
  localparam int unsigned PADDED_W = PARTS * PART_W;

  entry_t [LEVELS:0][NUM_LEAVES-1:0] level_entry;
  logic [LEVELS:0] level_valid;

  assign level_entry[0] = entry_q;
  assign level_valid[0] = valid_q;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned PAIRS = NUM_LEAVES >> (level + 1);

    entry_t [2*PAIRS-1:0] pair_q;
    logic [PAIRS-1:0][PARTS-1:0] part_less_q;
    logic [PAIRS-1:0][PARTS-1:0] part_equal_q;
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
        logic [PADDED_W-1:0] left;
        logic [PADDED_W-1:0] right;
        left  = PADDED_W'(level_entry[level][2*pair].rank);
        right = PADDED_W'(level_entry[level][2*pair+1].rank);
        pair_q[2*pair]   <= level_entry[level][2*pair];
        pair_q[2*pair+1] <= level_entry[level][2*pair+1];
        for (int unsigned part = 0; part < PARTS; part++) begin
          part_less_q[pair][part]  <= left[part*PART_W+:PART_W] < right[part*PART_W+:PART_W];
          part_equal_q[pair][part] <= left[part*PART_W+:PART_W] == right[part*PART_W+:PART_W];
        end
      end
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        logic left_wins;
        left_wins = 1'b1;  // equal
        for (int unsigned part = 0; part < PARTS; part++) begin
          if (!part_equal_q[pair][part]) begin
            left_wins = part_less_q[pair][part];
          end
        end
        pick_q[pair] <= left_wins ? pair_q[2*pair] : pair_q[2*pair+1];
      end
    end

    assign level_entry[level+1] = ($bits(entry_t) * NUM_LEAVES)'(pick_q);
    assign level_valid[level+1] = pick_valid_q;
  end

  // The top bit of the rank marks a leaf that is not a candidate
  assign winner_valid = level_valid[LEVELS] && !level_entry[LEVELS][0].rank[RANK_W-1];
  assign winner = level_entry[LEVELS][0].leaf;

endmodule

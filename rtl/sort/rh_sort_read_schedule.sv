// Grants one leaf a chunk and a read each cycle, from the asks of the leaf fills.
module rh_sort_read_schedule
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic            [NUM_LEAVES-1:0] read_candidate,
    input logic            [NUM_LEAVES-1:0] read_ask,
    input group_distance_t [NUM_LEAVES-1:0] leaf_distance,
    input logic            [NUM_LEAVES-1:0] fill_first,
    input logic            [NUM_LEAVES-1:0] drain_taken,
    input held_t           [NUM_LEAVES-1:0] leaf_flight,
    input last_key_t       [NUM_LEAVES-1:0] leaf_key,
    input logic            [NUM_LEAVES-1:0] leaf_key_valid,

    output logic                   grant_valid,
    output leaf_t                  grant_leaf,
    output logic  [NUM_LEAVES-1:0] fill_grant
);

  // ==========================================================================
  // SHARES
  // ==========================================================================
  // A leaf that the tree has taken from in the last window ranks ahead
  // while its bursts in flight are fewer than its share, which grows with
  // the beats taken. The leaf drained alone so covers the latency, and on
  // random keys the leaf whose last key is smallest, and stays so until its
  // bursts return, cannot take every grant. Leaves not drained lately rank
  // by key alone.
  localparam int unsigned SHARE_WINDOW = 64;
  localparam int unsigned SHARE_BASE = 2;

  logic [$clog2(SHARE_WINDOW)-1:0] window_q;
  logic [NUM_LEAVES-1:0] in_share;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else begin
      window_q <= window_q + 1'b1;
    end
  end

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_share
    logic [$clog2(SHARE_WINDOW+1)-1:0] count_q;
    logic [$clog2(SHARE_WINDOW+1)-1:0] rate_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
        rate_q  <= '0;
      end else if (clear) begin
        count_q <= '0;
        rate_q  <= '0;
      end else if (window_q == '1) begin
        count_q <= ($bits(count_q))'(drain_taken[leaf]);
        rate_q  <= count_q;
      end else if (drain_taken[leaf]) begin
        count_q <= count_q + 1'b1;
      end
    end

    assign in_share[leaf] = (rate_q != '0) &&
        (leaf_flight[leaf] < held_t'(SHARE_BASE) + (held_t'(rate_q) >> 2));
  end

  // ==========================================================================
  // GRANT
  // ==========================================================================
  // One leaf is granted a chunk and a read a cycle. The ranked leaf is
  // granted when it asks, and waited for while it still has lines and room,
  // since its command port frees within a cycle or two. Otherwise the lowest
  // asking leaf is taken, so the command port is not left idle while the
  // rank, some ten cycles behind, moves on.
  logic  rank_valid;
  leaf_t rank_leaf;
  logic  rank_candidate;
  logic  lowest_found;
  leaf_t lowest_leaf;

  rh_sort_read_rank u_rank (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .candidate   (read_candidate),
      .distance    (leaf_distance),
      .first       (fill_first),
      .in_share    (in_share),
      .key_valid   (leaf_key_valid),
      .key         (leaf_key),
      .winner_valid(rank_valid),
      .winner      (rank_leaf)
  );

  always_comb begin
    lowest_found = 1'b0;
    lowest_leaf  = '0;
    for (int leaf = NUM_LEAVES - 1; leaf >= 0; leaf--) begin
      if (read_ask[leaf]) begin
        lowest_found = 1'b1;
        lowest_leaf  = leaf_t'(leaf);
      end
    end
  end

  assign rank_candidate = rank_valid && read_candidate[rank_leaf];
  assign grant_valid = rank_candidate ? read_ask[rank_leaf] : lowest_found;
  assign grant_leaf = rank_candidate ? rank_leaf : lowest_leaf;

  always_comb begin
    fill_grant = '0;
    fill_grant[grant_leaf] = grant_valid;
  end

endmodule

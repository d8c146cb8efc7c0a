// Sort order check of the records that the merge leaves hand to the tree.
module rh_sort_order_check
  import rh_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       flush,
    input  logic      [NUM_LEAVES-1:0]                 leaf_valid,
    input  logic      [NUM_LEAVES-1:0]                 leaf_ready,
    input  sort_rec_t [NUM_LEAVES-1:0][SORT_LANES-1:0] leaf_records,
    input  logic      [NUM_LEAVES-1:0][SORT_LANES-1:0] leaf_lane_valid,
    input  logic      [NUM_LEAVES-1:0]                 leaf_run_end,
    output logic                                       order_error,      // held until flush
    output logic                                       poison_seen       // held until flush
);

  localparam int unsigned LANES = SORT_LANES;
  localparam int unsigned KEY_W = $bits(sort_key_t);

  logic [NUM_LEAVES-1:0] leaf_wrong;
  logic [NUM_LEAVES-1:0] leaf_poison;

  // ==========================================================================
  // LEAVES
  // ==========================================================================
  // Lanes are packed from lane 0, so lane p follows lane p-1 of its beat and
  // lane 0 follows the last record of the beat before. The first record of a
  // run follows nothing. Each pair is compared as current below previous, in
  // two stages: registered slice compares, then their combine.
  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_leaf
    logic                  take;
    sort_key_t             previous_q;  // last record taken in the open run
    logic                  run_open_q;  // previous_q belongs to the open run
    logic      [LANES-1:0] pair_check;
    logic      [LANES-1:0] pair_check_q;
    logic      [LANES-1:0] pair_below;
    sort_key_t             last_key;
    logic                  any_lane;
    logic                  poison_taken;

    assign take = leaf_valid[leaf] && leaf_ready[leaf];

    always_comb begin
      last_key = previous_q;
      any_lane = 1'b0;
      poison_taken = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (leaf_lane_valid[leaf][lane]) begin
          last_key = leaf_records[leaf][lane].key;
          any_lane = 1'b1;
          poison_taken = poison_taken || leaf_records[leaf][lane].poison;
        end
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_pair
      sort_key_t earlier;

      if (lane == 0) begin : g_carry
        assign earlier = previous_q;
        assign pair_check[lane] = take && leaf_lane_valid[leaf][lane] && run_open_q;
      end else begin : g_beat
        assign earlier = leaf_records[leaf][lane-1].key;
        assign pair_check[lane] = take && leaf_lane_valid[leaf][lane]
            && leaf_lane_valid[leaf][lane-1];
      end

      /* verilator lint_off PINCONNECTEMPTY */
      rh_sort_compare #(
          .WIDTH(KEY_W)
      ) u_compare (
          .clk   (clk),
          .enable(take),
          .left  (leaf_records[leaf][lane].key),
          .right (earlier),
          .less  (pair_below[lane]),
          .equal ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end

    always_ff @(posedge clk) begin
      if (take && any_lane) begin
        previous_q <= last_key;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_open_q   <= 1'b0;
        pair_check_q <= '0;
      end else if (flush) begin
        run_open_q   <= 1'b0;
        pair_check_q <= '0;
      end else begin
        pair_check_q <= pair_check;
        if (take) begin
          run_open_q <= !leaf_run_end[leaf] && (run_open_q || any_lane);
        end
      end
    end

    assign leaf_wrong[leaf]  = |(pair_check_q & pair_below);
    assign leaf_poison[leaf] = take && poison_taken;
  end

  // ==========================================================================
  // STICKY FLAGS
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_error <= 1'b0;
      poison_seen <= 1'b0;
    end else if (flush) begin
      order_error <= 1'b0;
      poison_seen <= 1'b0;
    end else begin
      order_error <= order_error || (|leaf_wrong);
      poison_seen <= poison_seen || (|leaf_poison);
    end
  end

endmodule

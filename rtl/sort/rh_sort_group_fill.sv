// Writes each sorted group of run formation into its leaf region, group g of a run into leaf g.
module rh_sort_group_fill
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,        // one-cycle pulse: a run formation pass begins
    input logic wide,         // 24-byte records

    // Bitonic network
    input  logic                       in_valid,
    output logic                       in_ready,
    input  sort_rec_t [SORT_LANES-1:0] in_records,
    input  logic      [SORT_LANES-1:0] in_lane_valid,
    input  logic                       in_group_end,

    // Input totals
    input logic    input_ended,
    input blocks_t input_groups,

    // Leaf chunks
    input  logic       [NUM_LEAVES-1:0] leaf_room,
    input  logic       [NUM_LEAVES-1:0] leaf_run_space,
    output logic                        alloc_valid,
    output leaf_t                       alloc_leaf,
    output logic                        write_valid,
    output leaf_t                       write_leaf,
    output line_t                       write_data,
    output logic                        write_end,
    output logic        [NUM_LEAVES-1:0] run_push,
    output drain_run_t                   run,

    output logic done,         // every group and empty run has been handed to the leaves
    output logic packer_error  // a held word that left last cycle failed its parity
);

  localparam int unsigned GROUP_BEATS = SORT_GROUP / SORT_LANES;
  localparam int unsigned IN_COUNT_W = $clog2(BEAT_WORDS + 1);

  logic active_q;
  leaf_t fill_leaf_q;  // leaf of the group being accepted
  logic group_open_q;
  logic [$clog2(GROUP_BEATS)-1:0] group_beat_q;
  logic [SORT_GROUP-1:0][GROUP_FLAG_W-1:0] flags_q;
  logic [$clog2(SORT_GROUP+1)-1:0] records_q;

  // ==========================================================================
  // ACCEPT
  // ==========================================================================
  logic packer_ready;
  logic room;
  logic accept;
  logic [2:0] in_count;

  // A group starts only where its leaf can take a chunk and its run, and it
  // takes the chunk as it starts.
  assign room = group_open_q || (leaf_room[fill_leaf_q] && leaf_run_space[fill_leaf_q]);
  assign in_ready = active_q && packer_ready && room;
  assign accept = in_valid && in_ready;
  assign alloc_valid = accept && !group_open_q;
  assign alloc_leaf = fill_leaf_q;

  always_comb begin
    in_count = '0;
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      in_count = in_count + 3'(in_lane_valid[lane]);
    end
  end

  // Words in memory order, null keys as 0
  word_t [BEAT_WORDS-1:0] in_words;
  logic [IN_COUNT_W-1:0] in_word_count;

  always_comb begin
    in_words = '0;
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      if (wide) begin
        in_words[3*lane]   = in_records[lane].key.key0;
        in_words[3*lane+1] = in_records[lane].key.key1;
        in_words[3*lane+2] = in_records[lane].key.rowid;
      end else begin
        in_words[2*lane]   = in_records[lane].key.key0;
        in_words[2*lane+1] = in_records[lane].key.rowid;
      end
    end
    in_word_count = wide ? IN_COUNT_W'(3 * in_count) : IN_COUNT_W'(2 * in_count);
  end

  logic [SORT_LANES-1:0][GROUP_FLAG_W-1:0] in_flags;

  always_comb begin
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      in_flags[lane] = {
        in_records[lane].poison, !in_records[lane].key.key1_present,
        !in_records[lane].key.key0_present
      };
      if (!in_lane_valid[lane]) begin
        in_flags[lane] = '0;
      end
    end
  end

  // ==========================================================================
  // GROUP STATE
  // ==========================================================================
  logic [SORT_GROUP-1:0][GROUP_FLAG_W-1:0] flags_next;
  logic finished_valid_q;
  logic [SORT_GROUP-1:0][GROUP_FLAG_W-1:0] finished_flags_q;
  logic [$clog2(SORT_GROUP+1)-1:0] finished_records_q;

  always_comb begin
    flags_next = flags_q;
    for (int unsigned quad = 0; quad < GROUP_BEATS; quad++) begin
      if (group_beat_q == $bits(group_beat_q)'(quad)) begin
        flags_next[quad*SORT_LANES+:SORT_LANES] = in_flags;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      fill_leaf_q  <= '0;
      group_open_q <= 1'b0;
      group_beat_q <= '0;
      records_q    <= '0;
    end else if (clear || start) begin
      active_q     <= start;
      fill_leaf_q  <= '0;
      group_open_q <= 1'b0;
      group_beat_q <= '0;
      records_q    <= '0;
    end else if (accept) begin
      group_open_q <= !in_group_end;
      group_beat_q <= in_group_end ? '0 : group_beat_q + 1'b1;
      records_q    <= in_group_end ? '0 : records_q + $bits(records_q)'(in_count);
      if (in_group_end) begin
        fill_leaf_q <= fill_leaf_q + 1'b1;
      end
    end else if (done) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      flags_q <= in_group_end ? '0 : flags_next;
    end else if (start) begin
      flags_q <= '0;
    end
    if (accept && in_group_end) begin
      finished_flags_q   <= flags_next;
      finished_records_q <= records_q + $bits(records_q)'(in_count);
    end
  end

  // ==========================================================================
  // LINES
  // ==========================================================================
  logic packer_valid;
  word_t [LINE_WORDS-1:0] packer_words;
  logic [$clog2(LINE_WORDS+1)-1:0] packer_count;
  logic packer_end;

  rh_sort_word_packer u_packer (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear || start),
      .in_valid  (in_valid && room && active_q),
      .in_ready  (packer_ready),
      .in_words  (in_words),
      .in_count  (in_word_count),
      .in_end    (in_group_end),
      .out_valid (packer_valid),
      .out_ready (1'b1),
      .out_words (packer_words),
      .out_count (packer_count),
      .out_end   (packer_end),
      .hold_error(packer_error)
  );

  logic unused_packer_count;
  assign unused_packer_count = ^packer_count;

  leaf_t write_leaf_q;  // leaf of the lines leaving the packer

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_leaf_q     <= '0;
      finished_valid_q <= 1'b0;
    end else if (clear || start) begin
      write_leaf_q     <= '0;
      finished_valid_q <= 1'b0;
    end else begin
      if (packer_valid && packer_end) begin
        write_leaf_q <= write_leaf_q + 1'b1;
      end
      if (accept && in_group_end) begin
        finished_valid_q <= 1'b1;
      end else if (packer_valid && packer_end) begin
        finished_valid_q <= 1'b0;
      end
    end
  end

  assign write_valid = packer_valid;
  assign write_leaf = write_leaf_q;
  assign write_data = packer_words;
  assign write_end = packer_valid && packer_end;

  // ==========================================================================
  // RUNS
  // ==========================================================================
  // A group's run is handed over with its last line, so the drain never
  // reads ahead of the writes. Leaves past the last group of the last run
  // get an empty run each.
  blocks_t pushed_q;
  logic tail_q;
  leaf_t tail_leaf_q;
  logic group_push;
  logic tail_push;
  logic all_pushed;

  assign group_push = packer_valid && packer_end;
  assign all_pushed = input_ended && (pushed_q == input_groups) && !finished_valid_q;
  assign tail_push = tail_q && leaf_run_space[tail_leaf_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q    <= '0;
      tail_q      <= 1'b0;
      tail_leaf_q <= '0;
      done        <= 1'b0;
    end else if (clear || start) begin
      pushed_q    <= '0;
      tail_q      <= 1'b0;
      tail_leaf_q <= '0;
      done        <= 1'b0;
    end else begin
      if (group_push) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (active_q && !done && !tail_q && all_pushed && !group_push) begin
        if (write_leaf_q == '0) begin
          done <= 1'b1;
        end else begin
          tail_q      <= 1'b1;
          tail_leaf_q <= write_leaf_q;
        end
      end
      if (tail_push) begin
        tail_leaf_q <= tail_leaf_q + 1'b1;
        if (tail_leaf_q == leaf_t'(NUM_LEAVES - 1)) begin
          tail_q <= 1'b0;
          done   <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    run_push = '0;
    run = '0;
    if (group_push) begin
      run_push[write_leaf_q] = 1'b1;
      run.group = 1'b1;
      run.blocks = blocks_t'(1);
      run.last_records = block_slot_t'(finished_records_q);
      run.group_flags = finished_flags_q;
    end else if (tail_push) begin
      run_push[tail_leaf_q] = 1'b1;
      run.empty = 1'b1;
      run.group = 1'b1;
    end
  end

endmodule

// Reads one leaf region in order and unpacks its lines into records for the merge tree or the join.
module rh_sort_leaf_drain
  import rh_pkg::*;
  import rh_sort_pkg::*;
#(
    parameter int unsigned RUN_DEPTH = 8,
    parameter int unsigned PREFETCH  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic wide,   // 24-byte records
    input logic side,   // join side B: side bit of every record, short beats allowed

    // Runs
    input  logic       run_push,
    input  drain_run_t run_in,
    output logic       run_space,

    // Region
    input  leaf_count_t                region_lines,
    output logic                       read_want,
    input  logic                       read_grant,
    input  logic                       read_valid,
    input  logic        [BUFFER_W-1:0] read_data,
    input  logic                       read_poison,

    // Records
    output logic                       out_valid,
    input  logic                       out_ready,
    output sort_rec_t [SORT_LANES-1:0] out_records,
    output logic      [SORT_LANES-1:0] out_lane_valid,
    output logic                       out_run_end,

    output logic idle,
    output logic parity_error,  // a line copy failed its parity, which poisons the line
    output logic run_error,     // a run popped last cycle failed its parity
    output logic hold_error     // a held record that left last cycle failed its parity
);

  localparam int unsigned RUN_PTR_W = $clog2(RUN_DEPTH);
  localparam int unsigned RUN_COUNT_W = $clog2(RUN_DEPTH + 1);
  localparam int unsigned LINE_PTR_W = $clog2(PREFETCH);
  localparam int unsigned LINE_COUNT_W = $clog2(PREFETCH + 1);
  localparam int unsigned FLAG_LINE_W = BLOCK_RECORDS * NULL_FLAG_W;

  // ==========================================================================
  // RUN QUEUE
  // ==========================================================================
  drain_run_t [RUN_DEPTH-1:0] runs_q;
  logic [RUN_DEPTH-1:0] run_parity_q;
  logic [RUN_PTR_W-1:0] run_write_q;
  logic [RUN_PTR_W-1:0] run_read_q;
  logic [RUN_COUNT_W-1:0] run_count_q;
  logic run_pop;
  logic [$bits(drain_run_t):0] run_entry;  // parity, run
  drain_run_t run_head;
  logic run_head_error;

  assign run_space = (run_count_q < RUN_COUNT_W'(RUN_DEPTH));
  assign run_entry = {run_parity_q[run_read_q], runs_q[run_read_q]};
  assign run_head = run_entry[$bits(drain_run_t)-1:0];
  assign run_head_error = ^run_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_write_q <= '0;
      run_read_q  <= '0;
      run_count_q <= '0;
    end else if (clear) begin
      run_write_q <= '0;
      run_read_q  <= '0;
      run_count_q <= '0;
    end else begin
      if (run_push) begin
        run_write_q <= run_write_q + 1'b1;
      end
      if (run_pop) begin
        run_read_q <= run_read_q + 1'b1;
      end
      run_count_q <= run_count_q + RUN_COUNT_W'(run_push) - RUN_COUNT_W'(run_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (run_push) begin
      runs_q[run_write_q] <= run_in;
      run_parity_q[run_write_q] <= ^run_in;
    end
  end

  // ==========================================================================
  // PREFETCH
  // ==========================================================================
  // Reads return two cycles after their grant. A clear forgets the reads in
  // flight, so their data is never queued.
  logic expect_s1_q;
  logic expect_s2_q;
  logic [PREFETCH-1:0][BUFFER_W+1:0] lines_q;  // parity, poison, line
  logic [LINE_PTR_W-1:0] line_write_q;
  logic [LINE_PTR_W-1:0] line_read_q;
  logic [LINE_COUNT_W-1:0] line_count_q;
  logic line_push;
  logic line_pop;
  logic [BUFFER_W+1:0] line_head;
  logic line_head_valid;
  logic line_head_parity_error;

  assign read_want = !clear && (region_lines != '0) &&
      ((line_count_q + LINE_COUNT_W'(expect_s1_q) + LINE_COUNT_W'(expect_s2_q)) <
       LINE_COUNT_W'(PREFETCH));
  assign line_push = expect_s2_q && read_valid && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_s1_q  <= 1'b0;
      expect_s2_q  <= 1'b0;
      line_write_q <= '0;
      line_read_q  <= '0;
      line_count_q <= '0;
    end else if (clear) begin
      expect_s1_q  <= 1'b0;
      expect_s2_q  <= 1'b0;
      line_write_q <= '0;
      line_read_q  <= '0;
      line_count_q <= '0;
    end else begin
      expect_s1_q <= read_grant;
      expect_s2_q <= expect_s1_q;
      if (line_push) begin
        line_write_q <= line_write_q + 1'b1;
      end
      if (line_pop) begin
        line_read_q <= line_read_q + 1'b1;
      end
      line_count_q <= line_count_q + LINE_COUNT_W'(line_push) - LINE_COUNT_W'(line_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (line_push) begin
      lines_q[line_write_q] <= {^{read_poison, read_data}, read_poison, read_data};
    end
  end

  assign line_head = lines_q[line_read_q];
  assign line_head_valid = (line_count_q != '0);
  assign line_head_parity_error = line_head_valid && (^line_head);
  assign parity_error = line_pop && line_head_parity_error;

  line_t head_data;
  logic  head_poison;

  assign head_data   = line_head[AXI_DATA_W-1:0];
  assign head_poison = line_head[BUFFER_W] || line_head_parity_error;

  logic [SIDE_W-1:0] unused_side;
  assign unused_side = line_head[AXI_DATA_W+:SIDE_W];

  // ==========================================================================
  // UNPACK STATE
  // ==========================================================================
  typedef enum logic [1:0] {
    DRAIN_RUN     = 2'd0,
    DRAIN_FLAG    = 2'd1,
    DRAIN_RECORDS = 2'd2
  } drain_state_e;

  drain_state_e state_q;
  blocks_t blocks_left_q;
  block_slot_t last_records_q;
  block_slot_t block_left_q;
  logic [BLOCK_W-1:0] skip_q;
  logic [1:0] phase_q;
  word_t [1:0] carry_q;  // words 6 and 7 of the previous line
  logic [1:0] carry_parity_q;
  logic carry_poison_q;
  logic run_poison_q;  // the run came from a damaged entry
  logic [FLAG_LINE_W-1:0] flags_q;
  logic block_poison_q;
  logic [SORT_GROUP-1:0] group_poison_q;
  logic [BLOCK_W-4:0] start_groups_q;  // groups of eight records left out of the first block

  // ==========================================================================
  // CANDIDATES
  // ==========================================================================
  word_t [LINE_WORDS-1:0] words;
  logic [LINE_WORDS-1:0] word_parity;
  word_t [SORT_LANES-1:0][2:0] candidate_words;  // key 0, key 1, row identifier
  logic [SORT_LANES-1:0][2:0] candidate_word_parity;
  logic [2:0] candidates;
  logic straddle;  // candidate 0 began in the previous line

  assign words = head_data;

  // Word parities come from the queued line, ahead of its own parity check
  always_comb begin
    for (int unsigned word = 0; word < LINE_WORDS; word++) begin
      word_parity[word] = ^words[word];
    end
  end

  always_comb begin
    candidate_words = '0;
    candidate_word_parity = '0;
    candidates = 3'd4;
    straddle = 1'b0;
    if (!wide) begin
      for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
        candidate_words[lane][0] = words[2*lane];
        candidate_words[lane][2] = words[2*lane+1];
        candidate_word_parity[lane][0] = word_parity[2*lane];
        candidate_word_parity[lane][2] = word_parity[2*lane+1];
      end
    end else begin
      unique case (phase_q)
        2'd1: begin
          candidates = 3'd3;
          straddle = 1'b1;
          candidate_words[0] = {words[0], carry_q[1], carry_q[0]};
          candidate_words[1] = {words[3], words[2], words[1]};
          candidate_words[2] = {words[6], words[5], words[4]};
          candidate_word_parity[0] = {word_parity[0], carry_parity_q[1], carry_parity_q[0]};
          candidate_word_parity[1] = word_parity[3:1];
          candidate_word_parity[2] = word_parity[6:4];
        end
        2'd2: begin
          candidates = 3'd3;
          straddle = 1'b1;
          candidate_words[0] = {words[1], words[0], carry_q[1]};
          candidate_words[1] = {words[4], words[3], words[2]};
          candidate_words[2] = {words[7], words[6], words[5]};
          candidate_word_parity[0] = {word_parity[1:0], carry_parity_q[1]};
          candidate_word_parity[1] = word_parity[4:2];
          candidate_word_parity[2] = word_parity[7:5];
        end
        default: begin
          candidates = 3'd2;
          candidate_words[0] = {words[2], words[1], words[0]};
          candidate_words[1] = {words[5], words[4], words[3]};
          candidate_word_parity[0] = word_parity[2:0];
          candidate_word_parity[1] = word_parity[5:3];
        end
      endcase
    end
  end

  // ==========================================================================
  // LINE STEP
  // ==========================================================================
  logic [2:0] taken;  // candidates inside the block, skipped ones included
  logic [2:0] first;  // first candidate past the skip
  logic block_end;
  logic run_end;
  sort_rec_t [SORT_LANES-1:0] candidate_records;
  logic [SORT_LANES-1:0] candidate_parity;
  logic [NULL_FLAG_W-1:0] candidate_nulls;

  always_comb begin
    taken = (block_left_q < block_slot_t'(candidates)) ? 3'(block_left_q) : candidates;
    first = ({1'b0, skip_q} < 9'(taken)) ? 3'(skip_q) : taken;
    block_end = (block_left_q == block_slot_t'(taken));
    run_end = block_end && (blocks_left_q == blocks_t'(1));
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      candidate_records[lane] = record_from_words(
        candidate_words[lane][0],
        candidate_words[lane][1],
        candidate_words[lane][2],
        flags_q[NULL_FLAG_W*lane+:NULL_FLAG_W],
        wide,
        head_poison || block_poison_q || group_poison_q[lane] || run_poison_q ||
          ((lane == 0) && straddle && carry_poison_q),
        side
      );
      // Record parity from the word parities, with the poison bit last
      candidate_nulls = flags_q[NULL_FLAG_W*lane+:NULL_FLAG_W];
      candidate_parity[lane] = candidate_word_parity[lane][0] ^
          (wide && candidate_word_parity[lane][1]) ^ candidate_word_parity[lane][2] ^
          !candidate_nulls[0] ^ (wide && !candidate_nulls[1]) ^ side ^
          candidate_records[lane].poison;
    end
  end

  // Packed output lanes
  sort_rec_t [SORT_LANES-1:0] packed_records;
  logic [SORT_LANES-1:0] packed_parity;
  logic [SORT_LANES-1:0] packed_valid;

  always_comb begin
    packed_records = '0;
    packed_parity  = '0;
    packed_valid   = '0;
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      for (int unsigned source = 0; source < SORT_LANES; source++) begin
        if (3'(source) == first + 3'(lane)) begin
          packed_records[lane] = candidate_records[source];
          packed_parity[lane]  = candidate_parity[source];
        end
      end
      packed_valid[lane] = (first + 3'(lane)) < taken;
    end
    if (run_end) begin
      for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
        if ((first + 3'(lane) + 3'd1) == taken) begin
          packed_records[lane].run_last = 1'b1;
          packed_parity[lane] = !packed_parity[lane];
        end
      end
    end
  end

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  logic run_take;
  logic flag_take;
  logic line_take;
  logic step;
  logic step_empty;
  logic pack_ready;

  assign run_take = !clear && pack_ready && (state_q == DRAIN_RUN) && (run_count_q != '0);
  assign step_empty = run_take && run_head.empty;
  assign flag_take = !clear && (state_q == DRAIN_FLAG) && line_head_valid;
  assign line_take = !clear && pack_ready && (state_q == DRAIN_RECORDS) && line_head_valid;
  assign run_pop = run_take;
  assign line_pop = flag_take || line_take;
  assign step = step_empty || (line_take && ((taken != first) || run_end));

  // The check is registered to keep its tree off the run step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_error <= 1'b0;
    end else begin
      run_error <= run_take && run_head_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DRAIN_RUN;
    end else if (clear) begin
      state_q <= DRAIN_RUN;
    end else begin
      if (run_take && !run_head.empty) begin
        state_q <= run_head.group ? DRAIN_RECORDS : DRAIN_FLAG;
      end
      if (flag_take) begin
        state_q <= DRAIN_RECORDS;
      end
      if (line_take && block_end) begin
        state_q <= run_end ? DRAIN_RUN : DRAIN_FLAG;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run_take) begin
      blocks_left_q  <= run_head.blocks;
      last_records_q <= run_head.last_records;
      block_left_q   <= run_head.last_records;
      skip_q         <= BLOCK_W'(run_head.skip[2:0]);
      start_groups_q <= run_head.skip[BLOCK_W-1:3];
      phase_q        <= '0;
      block_poison_q <= 1'b0;
      run_poison_q   <= run_head_error;
      for (int unsigned record = 0; record < SORT_GROUP; record++) begin
        flags_q[NULL_FLAG_W*record+:NULL_FLAG_W] <= run_head.group_flags[record][NULL_FLAG_W-1:0];
        group_poison_q[record] <= run_head.group_flags[record][NULL_FLAG_W];
      end
      flags_q[FLAG_LINE_W-1:NULL_FLAG_W*SORT_GROUP] <= '0;
    end
    // The fill leaves out the lines of the first block that hold only
    // skipped records, so their flags and counts go here.
    if (flag_take) begin
      flags_q <= head_data >> (16 * start_groups_q);
      block_poison_q <= head_poison;
      group_poison_q <= '0;
      phase_q <= '0;
      start_groups_q <= '0;
      block_left_q   <= ((blocks_left_q == blocks_t'(1)) ? last_records_q :
          block_slot_t'(BLOCK_RECORDS)) - {start_groups_q, 3'b000};
    end
    if (line_take) begin
      block_left_q   <= block_left_q - block_slot_t'(taken);
      skip_q         <= skip_q - BLOCK_W'(first);
      flags_q        <= flags_q >> (NULL_FLAG_W * taken);
      group_poison_q <= group_poison_q >> taken;
      carry_q        <= {words[7], words[6]};
      carry_parity_q <= word_parity[7:6];
      carry_poison_q <= head_poison;
      phase_q        <= (phase_q == 2'd2) ? 2'd0 : phase_q + 1'b1;
      if (block_end) begin
        blocks_left_q <= blocks_left_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // FULL BEATS
  // ==========================================================================
  // The merge tree takes four records a beat until a run ends, so the
  // records of short lines (block ends, skips, 24-byte records) are held
  // until four are there. Side B of a join sends held records on in the
  // next cycle, because a re-read of a build group stops after the line of
  // the record that closes the group, and a held closing record would never
  // leave. The held count alone decides this, to keep it off the path from
  // the line step.
  localparam int unsigned HOLD = SORT_LANES - 1;

  sort_rec_t [HOLD-1:0] hold_q;
  logic [HOLD-1:0] hold_parity_q;
  logic [1:0] hold_count_q;
  logic end_pending_q;  // held records close their run
  logic out_free;
  logic [2:0] step_count;
  sort_rec_t [HOLD+SORT_LANES-1:0] merged;
  logic [HOLD+SORT_LANES-1:0] merged_parity;
  logic [2:0] merged_count;
  logic emit;
  logic emit_full;
  logic emit_end;
  logic step_run_end;

  assign out_free = !out_valid || out_ready;
  assign pack_ready = out_free && !end_pending_q;
  assign step_run_end = step_empty || run_end;

  always_comb begin
    step_count = '0;
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      step_count = step_count + 3'(packed_valid[lane] && !step_empty);
    end
    merged = '0;
    merged_parity = '0;
    for (int unsigned slot = 0; slot < HOLD; slot++) begin
      merged[slot] = hold_q[slot];
      merged_parity[slot] = hold_parity_q[slot];
    end
    merged_count = 3'(hold_count_q);
    if (step) begin
      for (int unsigned offset = 0; offset < SORT_LANES; offset++) begin
        if (hold_count_q == 2'(offset)) begin
          for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
            merged[offset+lane] = packed_records[lane];
            merged_parity[offset+lane] = packed_parity[lane];
          end
        end
      end
      merged_count = 3'(hold_count_q) + step_count;
    end
    emit_full = merged_count >= 3'(SORT_LANES);
    emit_end = end_pending_q || (step && step_run_end && (merged_count <= 3'(SORT_LANES)));
    emit = out_free && (emit_full || emit_end || (side && (hold_count_q != '0)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid     <= 1'b0;
      hold_count_q  <= '0;
      end_pending_q <= 1'b0;
    end else if (clear) begin
      out_valid     <= 1'b0;
      hold_count_q  <= '0;
      end_pending_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid <= emit;
      end
      if (emit) begin
        hold_count_q  <= emit_full ? 2'(merged_count - 3'(SORT_LANES)) : '0;
        end_pending_q <= step && step_run_end && !emit_end;
      end else if (step) begin
        hold_count_q <= 2'(merged_count);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
        out_records[lane] <= merged[lane];
        out_lane_valid[lane] <= emit_full || (3'(lane) < merged_count);
      end
      out_run_end <= emit_end;
    end
    if (emit || step) begin
      for (int unsigned slot = 0; slot < HOLD; slot++) begin
        hold_q[slot] <= (emit && emit_full) ? merged[slot+SORT_LANES] : merged[slot];
        hold_parity_q[slot] <= (emit && emit_full) ? merged_parity[slot+SORT_LANES] :
            merged_parity[slot];
      end
    end
  end

  // HOLD PARITY
  // Every held record leaves with the next beat. The check is registered.
  logic hold_found;
  logic unused_lane_parity;

  // The last lane of a full beat never stays in the hold
  assign unused_lane_parity = merged_parity[SORT_LANES-1];

  always_comb begin
    hold_found = 1'b0;
    for (int unsigned slot = 0; slot < HOLD; slot++) begin
      hold_found = hold_found ||
          ((^{hold_parity_q[slot], hold_q[slot]}) && (2'(slot) < hold_count_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_error <= 1'b0;
    end else if (clear) begin
      hold_error <= 1'b0;
    end else begin
      hold_error <= emit && hold_found;
    end
  end

  assign idle = (state_q == DRAIN_RUN) && (run_count_q == '0) && !out_valid && (hold_count_q == '0);

endmodule

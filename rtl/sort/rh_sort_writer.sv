// Writes the merged records of a pass, or the join output, into the write engine's two streams.
module rh_sort_writer
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Pass
    input logic     start,         // one-cycle pulse
    input job_tag_t job,
    input store_t   dest,
    input logic     wide,
    input logic     output_nulls,  // final layout: null array on stream 1
    input logic     runs_known,    // the run count below is valid
    input logic     runs_zero,
    input blocks_t  last_run,      // index of the final output run

    // Merge tree
    input  logic                       in_valid,
    output logic                       in_ready,
    input  sort_rec_t [SORT_LANES-1:0] in_records,
    input  logic      [SORT_LANES-1:0] in_lane_valid,
    input  logic                       in_run_end,

    // Join stage
    input  logic      join_valid,
    output logic      join_ready,
    input  wr_bytes_t join_bytes,

    // Write engine
    output logic      [NUM_WR_STREAMS-1:0] open_valid,
    input  logic      [NUM_WR_STREAMS-1:0] open_ready,
    output wr_open_t  [NUM_WR_STREAMS-1:0] open_request,
    output logic      [NUM_WR_STREAMS-1:0] bytes_valid,
    input  logic      [NUM_WR_STREAMS-1:0] bytes_ready,
    output wr_bytes_t [NUM_WR_STREAMS-1:0] bytes,

    output logic done,         // every stream of the pass is closed
    output logic poison_seen,  // a poisoned record was written
    output logic active,
    output logic hold_error,    // a held record that left last cycle failed its parity
    output logic beat_error,    // a beat record that left last cycle failed its parity
    output logic packer_error   // a held word that left last cycle failed its parity
);

  localparam int unsigned HOLD = SORT_LANES - 1;
  localparam int unsigned IN_COUNT_W = $clog2(BEAT_WORDS + 1);

  logic active_q;
  store_t dest_q;
  layout_e layout_q;
  logic [NUM_WR_STREAMS-1:0] use_q;     // streams of this pass
  logic [NUM_WR_STREAMS-1:0] opened_q;
  logic [NUM_WR_STREAMS-1:0] closed_q;

  assign active = active_q;
  assign layout_q = dest_q.layout;

  // ==========================================================================
  // OPEN
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      dest_q   <= '0;
      use_q    <= '0;
      opened_q <= '0;
      closed_q <= '0;
      done     <= 1'b0;
    end else if (abort) begin
      active_q <= 1'b0;
      use_q    <= '0;
      opened_q <= '0;
      closed_q <= '0;
      done     <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      dest_q   <= dest;
      use_q[0] <= 1'b1;
      use_q[1] <= (dest.layout == LAYOUT_SPLIT) || ((dest.layout == LAYOUT_FINAL) && output_nulls);
      opened_q <= '0;
      closed_q <= '0;
      done     <= 1'b0;
    end else if (active_q) begin
      for (int unsigned stream = 0; stream < NUM_WR_STREAMS; stream++) begin
        if (open_valid[stream] && open_ready[stream]) begin
          opened_q[stream] <= 1'b1;
        end
        if (bytes_valid[stream] && bytes_ready[stream] && bytes[stream].last) begin
          closed_q[stream] <= 1'b1;
        end
      end
      if ((closed_q | ~use_q) == '1) begin
        active_q <= 1'b0;
        done     <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      open_valid[stream] = active_q && use_q[stream] && !opened_q[stream];
      open_request[stream].job = job;
    end
    open_request[0].address = {dest_q.record_line, {LINE_OFFSET_W{1'b0}}};
    open_request[0].capacity = dest_q.record_capacity;
    open_request[1].address = {dest_q.flag_line, {LINE_OFFSET_W{1'b0}}};
    open_request[1].capacity = dest_q.flag_capacity;
  end

  // ==========================================================================
  // RUN COUNT
  // ==========================================================================
  blocks_t runs_seen_q;
  logic in_take;
  logic in_final;
  logic records_mode;

  assign records_mode = active_q && (layout_q != LAYOUT_JOIN);
  assign in_final = in_run_end && runs_known && (runs_seen_q == last_run);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_seen_q <= '0;
      poison_seen <= 1'b0;
    end else if (abort || start) begin
      runs_seen_q <= '0;
      poison_seen <= 1'b0;
    end else if (in_take) begin
      if (in_run_end) begin
        runs_seen_q <= runs_seen_q + 1'b1;
      end
      for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
        if (in_lane_valid[lane] && in_records[lane].poison) begin
          poison_seen <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // REPACK INTO FULL BEATS
  // ==========================================================================
  // Blocks are 256 records, so full beats never cross a block edge.
  sort_rec_t [HOLD-1:0] hold_q;
  logic [HOLD-1:0] hold_parity_q;
  logic [1:0] hold_count_q;
  logic final_pending_q;  // the final run end has been taken
  logic ended_q;          // the final beat has left the repacker
  logic beat_valid_q;
  sort_rec_t [SORT_LANES-1:0] beat_records_q;
  logic [SORT_LANES-1:0] beat_parity_q;
  logic [2:0] beat_count_q;
  logic beat_final_q;
  logic beat_take;
  logic beat_free;
  logic [2:0] in_count;
  logic empty_end;

  assign beat_free = !beat_valid_q || beat_take;
  assign in_ready = records_mode && beat_free && !final_pending_q && !ended_q;
  assign in_take = in_valid && in_ready;
  // A pass with no run ends without a record
  assign empty_end = records_mode && runs_known && runs_zero && !ended_q && !final_pending_q;

  always_comb begin
    in_count = '0;
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      in_count = in_count + 3'(in_lane_valid[lane]);
    end
  end

  sort_rec_t [HOLD+SORT_LANES-1:0] merged;
  logic [HOLD+SORT_LANES-1:0] merged_parity;
  logic [SORT_LANES-1:0] in_parity;
  logic [2:0] merged_count;
  logic final_seen;
  logic emit;
  logic emit_full;
  logic emit_final;

  always_comb begin
    merged = '0;
    merged_parity = '0;
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      in_parity[lane] = ^in_records[lane];
    end
    for (int unsigned slot = 0; slot < HOLD; slot++) begin
      merged[slot] = hold_q[slot];
      merged_parity[slot] = hold_parity_q[slot];
    end
    merged_count = 3'(hold_count_q);
    if (in_take) begin
      for (int unsigned offset = 0; offset < SORT_LANES; offset++) begin
        if (hold_count_q == 2'(offset)) begin
          for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
            merged[offset+lane] = in_records[lane];
            merged_parity[offset+lane] = in_parity[lane];
          end
        end
      end
      merged_count = 3'(hold_count_q) + in_count;
    end
    final_seen = final_pending_q || (in_take && in_final) || empty_end;
    emit_full = merged_count >= 3'(SORT_LANES);
    emit_final = final_seen && (merged_count <= 3'(SORT_LANES));
    emit = beat_free && (emit_full || final_seen);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q    <= '0;
      final_pending_q <= 1'b0;
      ended_q         <= 1'b0;
      beat_valid_q    <= 1'b0;
    end else if (abort || start) begin
      hold_count_q    <= '0;
      final_pending_q <= 1'b0;
      ended_q         <= 1'b0;
      beat_valid_q    <= 1'b0;
    end else begin
      if (beat_free) begin
        beat_valid_q <= emit;
      end
      if (emit) begin
        hold_count_q    <= emit_full ? 2'(merged_count - 3'(SORT_LANES)) : '0;
        final_pending_q <= final_seen && !emit_final;
        ended_q         <= ended_q || emit_final;
      end else if (in_take) begin
        hold_count_q    <= 2'(merged_count);
        final_pending_q <= final_seen;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
        beat_records_q[lane] <= merged[lane];
        beat_parity_q[lane]  <= merged_parity[lane];
      end
      beat_count_q <= emit_full ? 3'(SORT_LANES) : merged_count;
      beat_final_q <= emit_final;
    end
    if (emit || in_take) begin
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
    end else if (abort) begin
      hold_error <= 1'b0;
    end else begin
      hold_error <= emit && hold_found;
    end
  end

  // BEAT PARITY
  // The records of a beat are checked as the beat is taken, and the check is registered.
  logic beat_found;

  always_comb begin
    beat_found = 1'b0;
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      beat_found = beat_found ||
          ((^{beat_parity_q[lane], beat_records_q[lane]}) && (3'(lane) < beat_count_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_error <= 1'b0;
    end else if (abort) begin
      beat_error <= 1'b0;
    end else begin
      beat_error <= beat_take && beat_found;
    end
  end

  // ==========================================================================
  // BLOCK STEP
  // ==========================================================================
  typedef enum logic [1:0] {
    STEP_RECORDS = 2'd0,
    STEP_PAD     = 2'd1,
    STEP_FLAGS   = 2'd2,
    STEP_IDLE    = 2'd3
  } step_e;

  step_e step_q;
  logic [BLOCK_W-1:0] block_index_q;  // records written in the current block
  logic [AXI_DATA_W-1:0] flag_line_q;
  logic [2:0] word_phase_q;  // words written to stream 0, modulo a line
  logic flags_final_q;       // the pending flag line closes its stream
  logic [2:0] pad_words_q;
  logic [LINE_OFFSET_W-1:0] null_position_q;
  logic [AXI_DATA_W-1:0] null_line_q;

  // Stream 0 packer input
  logic packer_in_valid;
  logic packer_in_ready;
  word_t [BEAT_WORDS-1:0] packer_in_words;
  logic [IN_COUNT_W-1:0] packer_in_count;
  logic packer_in_end;

  // Stream 1 register
  logic side_valid_q;
  wr_bytes_t side_q;
  logic side_free;

  assign side_free = !side_valid_q || (bytes_ready[1] && opened_q[1]);

  // Beat words and flags
  word_t [BEAT_WORDS-1:0] beat_words;
  logic [IN_COUNT_W-1:0] beat_word_count;
  logic [SORT_LANES-1:0][NULL_FLAG_W-1:0] beat_nulls;
  logic [BLOCK_SLOT_W-1:0] block_fill;
  logic block_done;
  logic partial_final;
  logic [2:0] pad_words;

  always_comb begin
    beat_words = '0;
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      if (wide) begin
        beat_words[3*lane]   = beat_records_q[lane].key.key0;
        beat_words[3*lane+1] = beat_records_q[lane].key.key1;
        beat_words[3*lane+2] = beat_records_q[lane].key.rowid;
      end else begin
        beat_words[2*lane]   = beat_records_q[lane].key.key0;
        beat_words[2*lane+1] = beat_records_q[lane].key.rowid;
      end
      beat_nulls[lane] = (3'(lane) < beat_count_q) ?
          {wide && !beat_records_q[lane].key.key1_present, !beat_records_q[lane].key.key0_present} :
          '0;
    end
    beat_word_count = wide ? IN_COUNT_W'(3 * beat_count_q) : IN_COUNT_W'(2 * beat_count_q);
    block_fill = {1'b0, block_index_q} + BLOCK_SLOT_W'(beat_count_q);
    block_done = block_fill == BLOCK_SLOT_W'(BLOCK_RECORDS);
    partial_final = beat_final_q && (block_fill != '0) && !block_done;
    pad_words = 3'(0) - (word_phase_q + 3'(beat_word_count));
  end

  // What the beat needs after its records
  logic needs_flags;
  logic needs_pad;
  logic null_line_full;
  logic side_now;  // the beat itself writes stream 1

  assign needs_flags = ((layout_q == LAYOUT_BLOCKS) || (layout_q == LAYOUT_SPLIT)) &&
      (block_done || partial_final);
  assign needs_pad = (layout_q == LAYOUT_BLOCKS) && partial_final && (pad_words != '0);
  assign null_line_full = (null_position_q == LINE_OFFSET_W'(LINE_BYTES - SORT_LANES)) &&
      (beat_count_q == 3'(SORT_LANES));
  assign side_now = use_q[1] && (((layout_q == LAYOUT_FINAL) && (null_line_full || beat_final_q)) ||
      ((layout_q == LAYOUT_SPLIT) && beat_final_q && !needs_flags));

  // Final beat in a layout that carries the stream end on the records
  logic records_end;
  assign records_end = beat_final_q && !((layout_q == LAYOUT_BLOCKS) && needs_flags);

  assign beat_take = beat_valid_q && (step_q == STEP_RECORDS) && packer_in_ready &&
      (!side_now || side_free);

  always_comb begin
    packer_in_valid = 1'b0;
    packer_in_words = '0;
    packer_in_count = '0;
    packer_in_end = 1'b0;
    unique case (step_q)
      STEP_RECORDS: begin
        packer_in_valid = beat_valid_q && (!side_now || side_free);
        packer_in_words = beat_words;
        packer_in_count = beat_word_count;
        packer_in_end = records_end;
      end
      STEP_PAD: begin
        packer_in_valid = 1'b1;
        packer_in_count = IN_COUNT_W'(pad_words_q);
      end
      STEP_FLAGS: begin
        packer_in_valid = (layout_q == LAYOUT_BLOCKS);
        packer_in_words[LINE_WORDS-1:0] = flag_line_q;
        packer_in_count = IN_COUNT_W'(LINE_WORDS);
        packer_in_end = flags_final_q;
      end
      default: ;
    endcase
  end

  logic flags_take;
  logic split_flags_now;

  assign split_flags_now = (step_q == STEP_FLAGS) && (layout_q == LAYOUT_SPLIT) && side_free;
  assign flags_take = ((step_q == STEP_FLAGS) && (layout_q == LAYOUT_BLOCKS) && packer_in_ready) ||
      split_flags_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q          <= STEP_IDLE;
      block_index_q   <= '0;
      word_phase_q    <= '0;
      null_position_q <= '0;
      flags_final_q   <= 1'b0;
    end else if (abort) begin
      step_q <= STEP_IDLE;
    end else if (start) begin
      step_q          <= (dest.layout == LAYOUT_JOIN) ? STEP_IDLE : STEP_RECORDS;
      block_index_q   <= '0;
      word_phase_q    <= '0;
      null_position_q <= '0;
      flags_final_q   <= 1'b0;
    end else begin
      unique case (step_q)
        STEP_RECORDS: begin
          if (beat_take) begin
            block_index_q <= BLOCK_W'(block_fill);
            word_phase_q <= word_phase_q + 3'(beat_word_count);
            null_position_q <= null_position_q + LINE_OFFSET_W'(beat_count_q);
            flags_final_q <= beat_final_q;
            if (needs_pad) begin
              step_q <= STEP_PAD;
            end else if (needs_flags) begin
              step_q <= STEP_FLAGS;
            end else if (beat_final_q) begin
              step_q <= STEP_IDLE;
            end
          end
        end
        STEP_PAD: begin
          if (packer_in_ready) begin
            word_phase_q <= '0;
            step_q <= STEP_FLAGS;
          end
        end
        STEP_FLAGS: begin
          if (flags_take) begin
            step_q <= flags_final_q ? STEP_IDLE : STEP_RECORDS;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      flag_line_q <= '0;
      null_line_q <= '0;
    end else begin
      if (beat_take) begin
        pad_words_q <= pad_words;
        for (int unsigned quad = 0; quad < BLOCK_RECORDS / SORT_LANES; quad++) begin
          if (block_index_q[BLOCK_W-1:2] == 6'(quad)) begin
            flag_line_q[quad*SORT_LANES*NULL_FLAG_W+:SORT_LANES*NULL_FLAG_W] <= beat_nulls;
          end
        end
        for (int unsigned group = 0; group < LINE_BYTES / SORT_LANES; group++) begin
          if (null_position_q[LINE_OFFSET_W-1:2] == 4'(group)) begin
            for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
              null_line_q[(group*SORT_LANES+lane)*8+:8] <= 8'(beat_nulls[lane]);
            end
          end
        end
      end
      if (flags_take) begin
        flag_line_q <= '0;
      end
      if (beat_take && side_now) begin
        null_line_q <= '0;
      end
    end
  end

  // Stream 1: null array lines of the final layout, flag lines of the split layout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= 1'b0;
    end else if (abort || start) begin
      side_valid_q <= 1'b0;
    end else if ((beat_take && side_now) || split_flags_now) begin
      side_valid_q <= 1'b1;
    end else if (bytes_ready[1] && opened_q[1]) begin
      side_valid_q <= 1'b0;
    end
  end

  logic [AXI_DATA_W-1:0] null_line_next;

  always_comb begin
    null_line_next = null_line_q;
    for (int unsigned group = 0; group < LINE_BYTES / SORT_LANES; group++) begin
      if (null_position_q[LINE_OFFSET_W-1:2] == 4'(group)) begin
        for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
          null_line_next[(group*SORT_LANES+lane)*8+:8] = 8'(beat_nulls[lane]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && side_now) begin
      side_q.data  <= (layout_q == LAYOUT_FINAL) ? null_line_next : '0;
      side_q.count <= (layout_q == LAYOUT_FINAL) ?
          WR_COUNT_W'({1'b0, null_position_q} + (LINE_OFFSET_W + 1)'(beat_count_q)) : '0;
      side_q.last  <= beat_final_q;
    end else if (split_flags_now) begin
      side_q.data  <= flag_line_q;
      side_q.count <= WR_COUNT_W'(LINE_BYTES);
      side_q.last  <= flags_final_q;
    end
  end

  // ==========================================================================
  // STREAM 0
  // ==========================================================================
  logic packer_out_valid;
  word_t [LINE_WORDS-1:0] packer_out_words;
  logic [$clog2(LINE_WORDS+1)-1:0] packer_out_count;
  logic packer_out_end;
  logic packer_out_ready;

  rh_sort_word_packer u_packer (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (abort || start),
      .in_valid  (packer_in_valid),
      .in_ready  (packer_in_ready),
      .in_words  (packer_in_words),
      .in_count  (packer_in_count),
      .in_end    (packer_in_end),
      .out_valid (packer_out_valid),
      .out_ready (packer_out_ready),
      .out_words (packer_out_words),
      .out_count (packer_out_count),
      .out_end   (packer_out_end),
      .hold_error(packer_error)
  );

  logic join_mode;
  assign join_mode = active_q && (layout_q == LAYOUT_JOIN);
  assign packer_out_ready = opened_q[0] && bytes_ready[0] && !join_mode;
  assign join_ready = join_mode && opened_q[0] && bytes_ready[0];

  always_comb begin
    bytes_valid[0] = opened_q[0] && (join_mode ? join_valid : packer_out_valid);
    bytes[0].data = join_mode ? join_bytes.data : packer_out_words;
    bytes[0].count = join_mode ? join_bytes.count : WR_COUNT_W'(packer_out_count) << 3;
    bytes[0].last = join_mode ? join_bytes.last : packer_out_end;
    bytes_valid[1] = opened_q[1] && side_valid_q;
    bytes[1] = side_q;
  end

endmodule

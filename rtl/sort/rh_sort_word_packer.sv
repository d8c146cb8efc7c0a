// Packs 8-byte words into 64-byte lines, closing a line early at a segment end.
module rh_sort_word_packer
  import rh_pkg::*;
  import rh_sort_pkg::*;
#(
    localparam int unsigned IN_COUNT_W = $clog2(BEAT_WORDS + 1),
    localparam int unsigned OUT_COUNT_W = $clog2(LINE_WORDS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic                             in_valid,
    output logic                             in_ready,
    input  word_t       [BEAT_WORDS-1:0]     in_words,
    input  logic        [IN_COUNT_W-1:0]     in_count,
    input  logic                             in_end,    // a segment ends after these words

    output logic                             out_valid,
    input  logic                             out_ready,
    output word_t       [LINE_WORDS-1:0]     out_words,
    output logic        [OUT_COUNT_W-1:0]    out_count,
    output logic                             out_end,

    output logic hold_error  // a held word that left last cycle failed its parity
);

  localparam int unsigned HOLD_WORDS = LINE_WORDS - 1 + BEAT_WORDS;  // 19
  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD_WORDS + 1);

  logic [HOLD_COUNT_W-1:0] hold_count_q;
  word_t [HOLD_WORDS-1:0] hold_q;
  logic [HOLD_WORDS-1:0] hold_parity_q;
  logic end_pending_q;
  logic out_free;
  logic accept;

  assign out_free = !out_valid || out_ready;
  assign in_ready = out_free && !end_pending_q && (hold_count_q < HOLD_COUNT_W'(LINE_WORDS));
  assign accept = in_valid && in_ready;

  // ==========================================================================
  // MERGE HELD AND NEW WORDS
  // ==========================================================================
  word_t [HOLD_WORDS-1:0] merged;
  logic [HOLD_WORDS-1:0] merged_parity;
  logic [BEAT_WORDS-1:0] in_parity;
  logic [HOLD_COUNT_W-1:0] merged_count;
  logic segment_end;

  always_comb begin
    for (int unsigned word = 0; word < BEAT_WORDS; word++) begin
      in_parity[word] = ^in_words[word];
    end
    merged = hold_q;
    merged_parity = hold_parity_q;
    merged_count = hold_count_q;
    if (accept) begin
      for (int unsigned offset = 0; offset < LINE_WORDS; offset++) begin
        if (hold_count_q == HOLD_COUNT_W'(offset)) begin
          for (int unsigned word = 0; word < BEAT_WORDS; word++) begin
            merged[offset+word] = in_words[word];
            merged_parity[offset+word] = in_parity[word];
          end
        end
      end
      merged_count = hold_count_q + HOLD_COUNT_W'(in_count);
    end
    segment_end = end_pending_q || (accept && in_end);
  end

  // ==========================================================================
  // EMIT
  // ==========================================================================
  logic emit_full;
  logic emit_end;
  logic emit;

  assign emit_full = merged_count >= HOLD_COUNT_W'(LINE_WORDS);
  assign emit_end = segment_end && (merged_count <= HOLD_COUNT_W'(LINE_WORDS));
  assign emit = out_free && (emit_full || segment_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid     <= 1'b0;
      hold_count_q  <= '0;
      end_pending_q <= 1'b0;
      out_count     <= '0;
      out_end       <= 1'b0;
    end else if (clear) begin
      out_valid     <= 1'b0;
      hold_count_q  <= '0;
      end_pending_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid <= emit;
      end
      if (emit) begin
        out_end <= emit_end;
        out_count <= emit_full ? OUT_COUNT_W'(LINE_WORDS) : OUT_COUNT_W'(merged_count);
        hold_count_q <= emit_full ? merged_count - HOLD_COUNT_W'(LINE_WORDS) : '0;
        end_pending_q <= segment_end && !emit_end;
      end else if (accept) begin
        hold_count_q <= merged_count;
        end_pending_q <= segment_end;
      end
    end
  end

  // Unused words of a short line are zero
  always_ff @(posedge clk) begin
    if (emit) begin
      for (int unsigned word = 0; word < LINE_WORDS; word++) begin
        out_words[word] <= (emit_full || (HOLD_COUNT_W'(word) < merged_count)) ? merged[word] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit || accept) begin
      for (int unsigned word = 0; word < HOLD_WORDS; word++) begin
        if (!emit || !emit_full) begin
          hold_q[word] <= merged[word];
          hold_parity_q[word] <= merged_parity[word];
        end else if (word + LINE_WORDS < HOLD_WORDS) begin
          hold_q[word] <= merged[word+LINE_WORDS];
          hold_parity_q[word] <= merged_parity[word+LINE_WORDS];
        end
      end
    end
  end

  // ==========================================================================
  // HOLD PARITY
  // ==========================================================================
  // Held words are checked as they leave in a line. Words past the first line
  // stay and are checked when they leave. The check is registered.
  logic hold_found;

  always_comb begin
    hold_found = 1'b0;
    for (int unsigned word = 0; word < LINE_WORDS; word++) begin
      hold_found = hold_found ||
          ((^{hold_parity_q[word], hold_q[word]}) && (HOLD_COUNT_W'(word) < hold_count_q));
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

endmodule

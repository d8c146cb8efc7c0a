// Filter unit: predicates over eight lanes, compacted records, null array and selection bitmap.
module rh_filter_unit
  import rh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic       seq_filter_job_valid,
    output logic       filter_seq_job_ready,
    input  unit_job_t  seq_filter_job,
    input  logic       seq_filter_abort,
    output logic       filter_seq_done_valid,
    output unit_done_t filter_seq_done,

    // Page decoder
    output logic       filter_dec_cmd_valid,
    input  logic       dec_filter_cmd_ready,
    output dec_cmd_t   filter_dec_cmd,
    // verilator lint_off UNUSEDSIGNAL
    // Rows are counted here as they arrive, and decoder errors go to the sequencer.
    input  logic       dec_filter_done_valid,
    input  unit_done_t dec_filter_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       row_filter_valid,
    output logic       filter_row_ready,
    input  row_beat_t  row_filter_beat,

    // Write streams: 0 records, 1 null array
    output logic      [NUM_WR_STREAMS-1:0] filter_wr_open_valid,
    input  logic      [NUM_WR_STREAMS-1:0] wr_filter_open_ready,
    output wr_open_t  [NUM_WR_STREAMS-1:0] filter_wr_open,
    output logic      [NUM_WR_STREAMS-1:0] filter_wr_valid,
    input  logic      [NUM_WR_STREAMS-1:0] wr_filter_ready,
    output wr_bytes_t [NUM_WR_STREAMS-1:0] filter_wr_bytes,

    // Bitmap lines
    output logic     filter_wr_line_valid,
    input  logic     wr_filter_line_ready,
    output wr_line_t filter_wr_line,
    // verilator lint_off UNUSEDSIGNAL
    // The sequencer settles the job's writes, so no pass waits on them here.
    input  logic     [NUM_JOB_TAGS-1:0] wr_filter_job_busy
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned STREAM_RECORDS = 0;
  localparam int unsigned STREAM_NULLS = 1;
  localparam int unsigned COUNT_W = $clog2(ROW_LANES + 1);
  localparam int unsigned ROWS_W = 48;
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned ONE_KEY_WORDS = RECORD1_BYTES / 8;
  localparam int unsigned TWO_KEY_WORDS = RECORD2_BYTES / 8;
  localparam int unsigned ONE_KEY_CHUNK = LINE_BYTES / RECORD1_BYTES;  // 4 records per beat
  localparam int unsigned TWO_KEY_CHUNK = LINE_BYTES / RECORD2_BYTES;  // 2 records per beat

  typedef enum logic [2:0] {
    FILTER_IDLE   = 3'd0,
    FILTER_OPEN   = 3'd1,
    FILTER_DECODE = 3'd2,
    FILTER_RUN    = 3'd3,
    FILTER_CLOSE  = 3'd4,
    FILTER_DONE   = 3'd5
  } filter_state_e;

  // ==========================================================================
  // JOB
  // ==========================================================================
  filter_state_e state_q;
  // verilator lint_off UNUSEDSIGNAL
  // The join type and the other opcodes' parameters do not apply to FILTER.
  unit_job_t     job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic          two_keys;
  logic          with_nulls;
  logic          with_bitmap;
  logic          accept;
  logic          bitmap_start_q;

  assign filter_seq_job_ready = state_q == FILTER_IDLE;
  assign accept               = seq_filter_job_valid && filter_seq_job_ready;
  assign two_keys             = job_q.params.config_word.key1_enable;
  assign with_nulls           = job_q.params.config_word.output_nulls;
  assign with_bitmap          = job_q.params.output1.capacity != '0;

  always_ff @(posedge clk) begin
    if (accept) begin
      job_q <= seq_filter_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitmap_start_q <= 1'b0;
    end else begin
      bitmap_start_q <= accept;
    end
  end

  // ==========================================================================
  // STREAM OPENS AND DECODER COMMAND
  // ==========================================================================
  logic [NUM_WR_STREAMS-1:0] opened_q;
  logic [NUM_WR_STREAMS-1:0] open_needed;

  assign open_needed = {with_nulls, 1'b1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q <= '0;
    end else if (accept || seq_filter_abort) begin
      opened_q <= '0;
    end else if (state_q == FILTER_OPEN) begin
      opened_q <= opened_q | (filter_wr_open_valid & wr_filter_open_ready);
    end
  end

  always_comb begin
    filter_wr_open_valid = '0;
    filter_wr_open       = '0;
    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      filter_wr_open_valid[stream] = (state_q == FILTER_OPEN) && open_needed[stream]
                                   && !opened_q[stream];
      filter_wr_open[stream].job = job_q.job;
    end
    filter_wr_open[STREAM_RECORDS].address  = job_q.output0.address[AXI_ADDR_W-1:0];
    filter_wr_open[STREAM_RECORDS].capacity = job_q.output0.capacity;
    filter_wr_open[STREAM_NULLS].address    = job_q.params.output2.address[AXI_ADDR_W-1:0];
    filter_wr_open[STREAM_NULLS].capacity   = job_q.params.output2.capacity;
  end

  assign filter_dec_cmd_valid = state_q == FILTER_DECODE;

  always_comb begin
    filter_dec_cmd             = '0;
    filter_dec_cmd.side        = 1'b0;
    filter_dec_cmd.job         = job_q.job;
    filter_dec_cmd.opcode      = job_q.opcode;
    filter_dec_cmd.config_word = job_q.params.config_word;
    filter_dec_cmd.columns     = job_q.params.side_a_columns;
    filter_dec_cmd.rowid_base  = job_q.params.side_a_rowid_base;
  end

  // ==========================================================================
  // PREDICATES
  // ==========================================================================
  logic                 eval_valid;
  logic                 eval_ready;
  row_beat_t            eval_beat;
  logic [ROW_LANES-1:0] eval_select;
  logic                 rows_open;

  assign rows_open = (state_q == FILTER_DECODE) || (state_q == FILTER_RUN);

  rh_filter_eval u_eval (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (seq_filter_abort),
      .predicates (job_q.params.predicates),
      .set_values (job_q.params.set_values),
      .in_valid   (row_filter_valid && rows_open),
      .in_ready   (filter_row_ready),
      .in_beat    (row_filter_beat),
      .out_valid  (eval_valid),
      .out_ready  (eval_ready),
      .out_beat   (eval_beat),
      .out_select (eval_select)
  );

  // ==========================================================================
  // RECORD CHUNKS
  // ==========================================================================
  // Each cycle the first selected lanes still left in the beat leave as one
  // stream beat of up to 64 bytes, with their null bytes on stream 1.
  logic [ROW_LANES-1:0] remaining_q;
  logic                 beat_started_q;
  logic [ROW_LANES-1:0] remaining;
  logic [ROW_LANES-1:0] chunk_lanes;
  logic [  COUNT_W-1:0] chunk_count;
  logic [ROW_LANES-1:0][COUNT_W-1:0] lane_rank;
  logic                 chunk_valid;
  logic                 chunk_take;
  logic                 beat_done;
  logic                 bitmap_take_ready;
  logic                 bitmap_taken_q;
  logic                 bitmap_ok;
  logic [NUM_WR_STREAMS-1:0] stream_taken_q;
  logic [NUM_WR_STREAMS-1:0] stream_needs;
  logic                 poison_q;
  logic [ROWS_W-1:0]    rows_in_q;
  logic [ROWS_W-1:0]    rows_out_q;
  logic [  COUNT_W-1:0] chunk_limit;
  line_t                record_data;
  line_t                null_data;

  assign remaining   = beat_started_q ? remaining_q : eval_select;
  assign chunk_limit = two_keys ? COUNT_W'(TWO_KEY_CHUNK) : COUNT_W'(ONE_KEY_CHUNK);

  always_comb begin
    chunk_lanes = '0;
    chunk_count = '0;
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      lane_rank[lane] = '0;
      for (int lower = 0; lower < lane; lower++) begin
        lane_rank[lane] = lane_rank[lane] + COUNT_W'(remaining[lower]);
      end
      if (remaining[lane] && (lane_rank[lane] < chunk_limit)) begin
        chunk_lanes[lane] = 1'b1;
        chunk_count = chunk_count + 1'b1;
      end
    end
  end

  // Record bytes: key 0, key 1 when present, row identifier
  always_comb begin
    record_data = '0;
    null_data   = '0;
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      for (int slot = 0; slot < ONE_KEY_CHUNK; slot++) begin
        if (chunk_lanes[lane] && (lane_rank[lane] == COUNT_W'(slot))) begin
          if (two_keys) begin
            if (slot < TWO_KEY_CHUNK) begin
              record_data[slot*TWO_KEY_WORDS*WORD_BITS+:WORD_BITS] = eval_beat.rows[lane].key0;
              record_data[(slot*TWO_KEY_WORDS+1)*WORD_BITS+:WORD_BITS] =
                  eval_beat.rows[lane].key1;
              record_data[(slot*TWO_KEY_WORDS+2)*WORD_BITS+:WORD_BITS] =
                  eval_beat.rows[lane].rowid;
            end
          end else begin
            record_data[slot*ONE_KEY_WORDS*WORD_BITS+:WORD_BITS] = eval_beat.rows[lane].key0;
            record_data[(slot*ONE_KEY_WORDS+1)*WORD_BITS+:WORD_BITS] =
                eval_beat.rows[lane].rowid;
          end
          null_data[slot*8+:8] = {6'd0, eval_beat.rows[lane].key1_null && two_keys,
                                  eval_beat.rows[lane].key0_null};
        end
      end
    end
  end

  // A beat first hands its selections to the bitmap, then leaves in chunks.
  assign bitmap_ok    = bitmap_taken_q || bitmap_take_ready;
  assign stream_needs = {with_nulls, 1'b1};
  assign chunk_valid  = eval_valid && (state_q == FILTER_RUN || state_q == FILTER_DECODE)
                      && (chunk_lanes != '0);
  assign chunk_take   = chunk_valid
                      && (&(stream_taken_q | (filter_wr_valid & wr_filter_ready) | ~stream_needs));
  assign beat_done    = eval_valid && bitmap_ok
                      && ((chunk_lanes == '0) || (chunk_take && (remaining == chunk_lanes)));
  assign eval_ready   = beat_done;

  always_comb begin
    filter_wr_valid = '0;
    filter_wr_bytes = '0;
    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      filter_wr_valid[stream] = stream_needs[stream]
                              && ((chunk_valid && bitmap_ok && !stream_taken_q[stream])
                                  || (state_q == FILTER_CLOSE && !stream_taken_q[stream]));
    end
    if (state_q == FILTER_CLOSE) begin
      filter_wr_bytes[STREAM_RECORDS].last = 1'b1;
      filter_wr_bytes[STREAM_NULLS].last   = 1'b1;
    end else begin
      filter_wr_bytes[STREAM_RECORDS].data  = record_data;
      filter_wr_bytes[STREAM_RECORDS].count =
          two_keys ? WR_COUNT_W'(chunk_count * RECORD2_BYTES)
                   : WR_COUNT_W'(chunk_count * RECORD1_BYTES);
      filter_wr_bytes[STREAM_NULLS].data    = null_data;
      filter_wr_bytes[STREAM_NULLS].count   = WR_COUNT_W'(chunk_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_taken_q <= '0;
      remaining_q    <= '0;
      beat_started_q <= 1'b0;
      bitmap_taken_q <= 1'b0;
    end else if (accept || seq_filter_abort) begin
      stream_taken_q <= '0;
      remaining_q    <= '0;
      beat_started_q <= 1'b0;
      bitmap_taken_q <= 1'b0;
    end else if (state_q == FILTER_CLOSE) begin
      stream_taken_q <= stream_taken_q | (filter_wr_valid & wr_filter_ready);
    end else begin
      if (chunk_take || (chunk_lanes == '0)) begin
        stream_taken_q <= '0;
      end else if (chunk_valid && bitmap_ok) begin
        stream_taken_q <= stream_taken_q | (filter_wr_valid & wr_filter_ready);
      end

      if (beat_done) begin
        beat_started_q <= 1'b0;
        bitmap_taken_q <= 1'b0;
      end else if (eval_valid) begin
        bitmap_taken_q <= bitmap_ok;
        if (chunk_take) begin
          beat_started_q <= 1'b1;
          remaining_q    <= remaining & ~chunk_lanes;
        end
      end
    end
  end

  // ==========================================================================
  // BITMAP
  // ==========================================================================
  logic bitmap_finished;

  rh_filter_bitmap u_bitmap (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (seq_filter_abort),
      .start       (bitmap_start_q),
      .enable      (with_bitmap),
      .job         (job_q.job),
      .base        (job_q.params.output1.address[AXI_ADDR_W-1:0]),
      .take_valid  (eval_valid && !bitmap_taken_q && rows_open),
      .take_ready  (bitmap_take_ready),
      .take_select (eval_select),
      .take_count  (COUNT_W'($countones(eval_beat.lane_valid))),
      .finish      (state_q == FILTER_CLOSE),
      .finished    (bitmap_finished),
      .line_valid  (filter_wr_line_valid),
      .line_ready  (wr_filter_line_ready),
      .line        (filter_wr_line)
  );

  // ==========================================================================
  // COUNTS
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_in_q  <= '0;
      rows_out_q <= '0;
      poison_q   <= 1'b0;
    end else if (accept) begin
      rows_in_q  <= '0;
      rows_out_q <= '0;
      poison_q   <= 1'b0;
    end else if (beat_done) begin
      rows_in_q  <= rows_in_q + ROWS_W'($countones(eval_beat.lane_valid));
      rows_out_q <= rows_out_q + ROWS_W'($countones(eval_select));
      poison_q   <= poison_q || eval_beat.poison;
    end
  end

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  logic streams_closed;

  assign streams_closed = &(stream_taken_q | (filter_wr_valid & wr_filter_ready) | ~stream_needs);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FILTER_IDLE;
    end else if (seq_filter_abort) begin
      state_q <= FILTER_IDLE;
    end else begin
      unique case (state_q)
        FILTER_IDLE: begin
          if (accept) begin
            state_q <= FILTER_OPEN;
          end
        end
        FILTER_OPEN: begin
          if (&(opened_q | (filter_wr_open_valid & wr_filter_open_ready) | ~open_needed)) begin
            state_q <= FILTER_DECODE;
          end
        end
        FILTER_DECODE: begin
          if (dec_filter_cmd_ready) begin
            state_q <= FILTER_RUN;
          end
        end
        // A page error ends the side with an error beat, and the sequencer
        // aborts the job, so the unit waits here for the abort.
        FILTER_RUN: begin
          if (beat_done && eval_beat.last && !eval_beat.error) begin
            state_q <= FILTER_CLOSE;
          end
        end
        FILTER_CLOSE: begin
          if (streams_closed && bitmap_finished) begin
            state_q <= FILTER_DONE;
          end
        end
        FILTER_DONE: begin
          state_q <= FILTER_IDLE;
        end
        default: begin
          state_q <= FILTER_IDLE;
        end
      endcase
    end
  end

  assign filter_seq_done_valid = state_q == FILTER_DONE;

  always_comb begin
    filter_seq_done          = '0;
    filter_seq_done.code     = poison_q ? CC_ECC_ERROR : CC_SUCCESS;
    filter_seq_done.rows_in  = 64'(rows_in_q);
    filter_seq_done.rows_out = 64'(rows_out_q);
  end

endmodule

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
    input  logic     [NUM_JOB_TAGS-1:0] wr_filter_job_busy,
    // verilator lint_on UNUSEDSIGNAL

    // Parity errors of the record and null buffers, FIFO numbers 0 and 1
    output ras_event_t [NUM_FILTER_FIFOS-1:0] filter_ras_event
);

  localparam int unsigned STREAM_RECORDS = 0;
  localparam int unsigned STREAM_NULLS = 1;
  localparam int unsigned COUNT_W = $clog2(ROW_LANES + 1);
  localparam int unsigned HALF_ROWS_W = 24;  // row counts are 48 bits
  localparam int unsigned FIFO_RECORDS = 0;
  localparam int unsigned FIFO_NULLS = 1;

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

  // Row input skid. The decoder's ready comes straight from a flop, which
  // keeps the ready chain from the write engine through the predicates and
  // the bitmap off the decoder. A beat that arrives while the predicates
  // stall waits here and goes in first.
  logic      skid_valid_q;
  row_beat_t skid_beat_q;
  logic      row_arrive;
  logic      row_valid;
  row_beat_t row_beat;
  logic      row_ready;

  assign filter_row_ready = !skid_valid_q;
  assign row_arrive       = row_filter_valid && rows_open && !skid_valid_q;
  assign row_valid        = skid_valid_q || row_arrive;
  assign row_beat         = skid_valid_q ? skid_beat_q : row_filter_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (seq_filter_abort) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= !row_ready;
    end else begin
      skid_valid_q <= row_arrive && !row_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (row_arrive && !row_ready) begin
      skid_beat_q <= row_filter_beat;
    end
  end

  rh_filter_eval u_eval (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (seq_filter_abort),
      .predicates (job_q.params.predicates),
      .set_values (job_q.params.set_values),
      .in_valid   (row_valid),
      .in_ready   (row_ready),
      .in_beat    (row_beat),
      .out_valid  (eval_valid),
      .out_ready  (eval_ready),
      .out_beat   (eval_beat),
      .out_select (eval_select)
  );

  // ==========================================================================
  // COMPACTION
  // ==========================================================================
  logic                      compact_ready;
  logic                      compact_empty;
  logic                      bitmap_take_ready;
  logic                      eval_take;
  logic                      rows_done;
  logic                      drain;
  logic [NUM_WR_STREAMS-1:0] stream_needs;
  logic [NUM_WR_STREAMS-1:0] stream_taken_q;
  logic [NUM_WR_STREAMS-1:0] data_valid;
  logic [NUM_WR_STREAMS-1:0] close_valid;
  wr_bytes_t [NUM_WR_STREAMS-1:0] data_bytes;
  logic [NUM_FILTER_FIFOS-1:0] buffer_parity_error;

  // The bitmap and the compaction take each beat in the same cycle.
  assign eval_ready = rows_open && compact_ready && bitmap_take_ready;
  assign eval_take  = eval_valid && eval_ready;
  assign rows_done  = state_q == FILTER_CLOSE;
  assign drain      = rows_done;

  rh_filter_compact u_compact (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (accept || seq_filter_abort),
      .two_keys           (two_keys),
      .with_nulls         (with_nulls),
      .in_valid           (eval_valid && rows_open && bitmap_take_ready),
      .in_ready           (compact_ready),
      .in_beat            (eval_beat),
      .in_select          (eval_select),
      .drain              (drain),
      .empty              (compact_empty),
      .record_valid       (data_valid[STREAM_RECORDS]),
      .record_ready       (wr_filter_ready[STREAM_RECORDS]),
      .record_bytes       (data_bytes[STREAM_RECORDS]),
      .null_valid         (data_valid[STREAM_NULLS]),
      .null_ready         (wr_filter_ready[STREAM_NULLS]),
      .null_bytes         (data_bytes[STREAM_NULLS]),
      .record_parity_error(buffer_parity_error[FIFO_RECORDS]),
      .null_parity_error  (buffer_parity_error[FIFO_NULLS])
  );

  // BUFFER PARITY
  // A damaged buffer entry fails the job when it ends, as a poisoned row does.
  always_comb begin
    for (int fifo = 0; fifo < NUM_FILTER_FIFOS; fifo++) begin
      filter_ras_event[fifo]         = '0;
      filter_ras_event[fifo].valid   = buffer_parity_error[fifo];
      filter_ras_event[fifo].kind    = RAS_PARITY;
      filter_ras_event[fifo].unit    = UNIT_FILTER;
      filter_ras_event[fifo].memory  = MEM_FIFO;
      filter_ras_event[fifo].address = 24'(fifo);
    end
  end

  // ==========================================================================
  // STREAM BEATS
  // ==========================================================================
  // Once the buffers are empty, each stream ends with a beat of no bytes and
  // the last flag.
  assign stream_needs = {with_nulls, 1'b1};

  always_comb begin
    filter_wr_valid = '0;
    filter_wr_bytes = '0;
    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
      close_valid[stream] = rows_done && compact_empty && stream_needs[stream]
                          && !stream_taken_q[stream];
      filter_wr_valid[stream] = data_valid[stream] || close_valid[stream];
      if (data_valid[stream]) begin
        filter_wr_bytes[stream] = data_bytes[stream];
      end else begin
        filter_wr_bytes[stream].last = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_taken_q <= '0;
    end else if (accept || seq_filter_abort) begin
      stream_taken_q <= '0;
    end else begin
      stream_taken_q <= stream_taken_q | (close_valid & wr_filter_ready);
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
      .take_valid  (eval_valid && rows_open && compact_ready),
      .take_ready  (bitmap_take_ready),
      .take_select (eval_select),
      .take_count  (COUNT_W'($countones(eval_beat.lane_valid))),
      .finish      (rows_done),
      .finished    (bitmap_finished),
      .line_valid  (filter_wr_line_valid),
      .line_ready  (wr_filter_line_ready),
      .line        (filter_wr_line)
  );

  // ==========================================================================
  // COUNTS
  // ==========================================================================
  // The 48-bit counts add in two halves, the carry of the low half reaching
  // the high half a cycle later, to keep the add inside one cycle.
  logic                 count_valid_q;
  logic [  COUNT_W-1:0] beat_in_q;
  logic [  COUNT_W-1:0] beat_out_q;
  logic [HALF_ROWS_W-1:0] rows_in_low_q;
  logic [HALF_ROWS_W-1:0] rows_in_high_q;
  logic [HALF_ROWS_W-1:0] rows_out_low_q;
  logic [HALF_ROWS_W-1:0] rows_out_high_q;
  logic                 carry_in_q;
  logic                 carry_out_q;
  logic                 poison_q;
  logic                 counts_settled;
  logic [HALF_ROWS_W:0] rows_in_low_sum;
  logic [HALF_ROWS_W:0] rows_out_low_sum;

  assign rows_in_low_sum  = {1'b0, rows_in_low_q} + (HALF_ROWS_W + 1)'(beat_in_q);
  assign rows_out_low_sum = {1'b0, rows_out_low_q} + (HALF_ROWS_W + 1)'(beat_out_q);
  assign counts_settled   = !count_valid_q && !carry_in_q && !carry_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q   <= 1'b0;
      beat_in_q       <= '0;
      beat_out_q      <= '0;
      rows_in_low_q   <= '0;
      rows_in_high_q  <= '0;
      rows_out_low_q  <= '0;
      rows_out_high_q <= '0;
      carry_in_q      <= 1'b0;
      carry_out_q     <= 1'b0;
      poison_q        <= 1'b0;
    end else if (accept) begin
      count_valid_q   <= 1'b0;
      beat_in_q       <= '0;
      beat_out_q      <= '0;
      rows_in_low_q   <= '0;
      rows_in_high_q  <= '0;
      rows_out_low_q  <= '0;
      rows_out_high_q <= '0;
      carry_in_q      <= 1'b0;
      carry_out_q     <= 1'b0;
      poison_q        <= 1'b0;
    end else begin
      count_valid_q <= eval_take;
      if (eval_take) begin
        beat_in_q  <= COUNT_W'($countones(eval_beat.lane_valid));
        beat_out_q <= COUNT_W'($countones(eval_select));
        poison_q   <= poison_q || eval_beat.poison;
      end
      if (|buffer_parity_error) begin
        poison_q <= 1'b1;
      end

      if (count_valid_q) begin
        rows_in_low_q  <= rows_in_low_sum[HALF_ROWS_W-1:0];
        rows_out_low_q <= rows_out_low_sum[HALF_ROWS_W-1:0];
      end
      carry_in_q  <= count_valid_q && rows_in_low_sum[HALF_ROWS_W];
      carry_out_q <= count_valid_q && rows_out_low_sum[HALF_ROWS_W];

      if (carry_in_q) begin
        rows_in_high_q <= rows_in_high_q + 1'b1;
      end
      if (carry_out_q) begin
        rows_out_high_q <= rows_out_high_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  logic streams_closed;

  assign streams_closed = &(stream_taken_q | ~stream_needs);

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
          if (eval_take && eval_beat.last && !eval_beat.error) begin
            state_q <= FILTER_CLOSE;
          end
        end
        FILTER_CLOSE: begin
          if (streams_closed && bitmap_finished && counts_settled) begin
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
    filter_seq_done.rows_in  = 64'({rows_in_high_q, rows_in_low_q});
    filter_seq_done.rows_out = 64'({rows_out_high_q, rows_out_low_q});
  end

endmodule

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
  localparam int unsigned BUFFER_DEPTH = 32;
  localparam int unsigned BUFFER_INDEX_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_ROWS = BUFFER_DEPTH / BANKS;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);

  typedef enum logic [2:0] {
    FILTER_IDLE   = 3'd0,
    FILTER_OPEN   = 3'd1,
    FILTER_DECODE = 3'd2,
    FILTER_RUN    = 3'd3,
    FILTER_DRAIN  = 3'd4,
    FILTER_CLOSE  = 3'd5,
    FILTER_DONE   = 3'd6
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
  // COMPACTION BUFFER
  // ==========================================================================
  // Selected rows of every beat are appended to a circular buffer, and full
  // stream beats of four (or two) records leave from its head. Rows of one
  // beat therefore share a stream beat with rows of the next.
  typedef struct packed {
    logic   key1_null;
    logic   key0_null;
    rowid_t rowid;
    key_t   key1;
    key_t   key0;
  } record_entry_t;

  logic                                  beat_take;
  logic                                  last_taken_q;  // the side's last beat is in the buffer
  logic                                  poison_q;
  logic                                  bitmap_take_ready;
  logic                                  bitmap_taken_q;
  logic                                  bitmap_ok;
  logic          [ROW_LANES-1:0][COUNT_W-1:0] lane_rank;
  logic          [COUNT_W-1:0]           push_count;
  record_entry_t [BANKS-1:0][BANK_ROWS-1:0] entry_q;
  record_entry_t [BANKS-1:0]            bank_head;
  logic          [BUFFER_INDEX_W-1:0]    write_index_q;
  logic          [BUFFER_INDEX_W-1:0]    read_index_q;
  logic          [BUFFER_COUNT_W-1:0]    count_q;
  logic          [BUFFER_COUNT_W-1:0]    count_next;
  logic                                  room_q;
  logic          [BUFFER_COUNT_W-1:0]    chunk_limit;
  logic          [BUFFER_COUNT_W-1:0]    pop_count;
  logic                                  pop;
  logic                                  out_free;

  assign bitmap_ok   = bitmap_taken_q || bitmap_take_ready;
  assign beat_take   = eval_valid && rows_open && room_q && bitmap_ok;
  assign eval_ready  = beat_take;
  assign chunk_limit = two_keys ? BUFFER_COUNT_W'(TWO_KEY_CHUNK) : BUFFER_COUNT_W'(ONE_KEY_CHUNK);

  always_comb begin
    push_count = '0;
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      lane_rank[lane] = push_count;
      push_count = push_count + COUNT_W'(eval_select[lane]);
    end
  end

  // A partial stream beat goes out only once the side has ended.
  always_comb begin
    pop_count = '0;
    if (count_q >= chunk_limit) begin
      pop_count = chunk_limit;
    end else if (last_taken_q) begin
      pop_count = count_q;
    end
  end

  assign pop = (state_q == FILTER_DRAIN || state_q == FILTER_RUN) && out_free && (pop_count != '0);
  assign count_next = count_q + BUFFER_COUNT_W'(beat_take ? push_count : '0) -
      (pop ? pop_count : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q  <= '0;
      read_index_q   <= '0;
      count_q        <= '0;
      room_q         <= 1'b1;
      last_taken_q   <= 1'b0;
      poison_q       <= 1'b0;
      bitmap_taken_q <= 1'b0;
    end else if (accept || seq_filter_abort) begin
      write_index_q  <= '0;
      read_index_q   <= '0;
      count_q        <= '0;
      room_q         <= 1'b1;
      last_taken_q   <= 1'b0;
      poison_q       <= 1'b0;
      bitmap_taken_q <= 1'b0;
    end else begin
      count_q <= count_next;
      room_q  <= count_next <= BUFFER_COUNT_W'(BUFFER_DEPTH - ROW_LANES);
      if (beat_take) begin
        write_index_q <= write_index_q + BUFFER_INDEX_W'(push_count);
        last_taken_q  <= eval_beat.last && !eval_beat.error;
        poison_q      <= poison_q || eval_beat.poison;
      end
      if (pop) begin
        read_index_q <= read_index_q + BUFFER_INDEX_W'(pop_count);
      end
      if (beat_take) begin
        bitmap_taken_q <= 1'b0;
      end else if (eval_valid && rows_open) begin
        bitmap_taken_q <= bitmap_ok;
      end
    end
  end

  // The selected rows are first packed to the front, then rotated onto the
  // four banks. Eight consecutive entries hold exactly two of every bank, so
  // each bank writes at most two rows a cycle.
  record_entry_t [ ROW_LANES-1:0] packed_record;
  logic          [BANK_ROW_W-1:0] write_row;
  logic          [           1:0] write_offset;

  always_comb begin
    packed_record = '0;
    for (int slot = 0; slot < ROW_LANES; slot++) begin
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        if (eval_select[lane] && (lane_rank[lane] == COUNT_W'(slot))) begin
          packed_record[slot].key0      = eval_beat.rows[lane].key0;
          packed_record[slot].key1      = eval_beat.rows[lane].key1;
          packed_record[slot].rowid     = eval_beat.rows[lane].rowid;
          packed_record[slot].key0_null = eval_beat.rows[lane].key0_null;
          packed_record[slot].key1_null = eval_beat.rows[lane].key1_null && two_keys;
        end
      end
    end
  end

  assign write_offset = write_index_q[1:0];
  assign write_row    = write_index_q[BUFFER_INDEX_W-1:2];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [           1:0] first;  // packed slot of the bank's first write
    logic                  first_wraps;
    logic [BANK_ROW_W-1:0] first_row;
    logic                  write_first;
    logic                  write_second;

    assign first = 2'(bank) - write_offset;
    assign first_wraps = ({1'b0, write_offset} + {1'b0, first}) >= 3'd4;
    assign first_row = write_row + BANK_ROW_W'(first_wraps);
    assign write_first = beat_take && (COUNT_W'(first) < push_count);
    assign write_second = beat_take && (COUNT_W'(first) + COUNT_W'(BANKS) < push_count);

    always_ff @(posedge clk) begin
      for (int row = 0; row < BANK_ROWS; row++) begin
        if (write_first && (first_row == BANK_ROW_W'(row))) begin
          entry_q[bank][row] <= packed_record[first];
        end else if (write_second && (first_row + 1'b1 == BANK_ROW_W'(row))) begin
          entry_q[bank][row] <= packed_record[{1'b1, first}];
        end
      end
    end

    // Head row of the bank
    logic                  lead_wraps;
    logic [BANK_ROW_W-1:0] lead_row;

    assign lead_wraps = ({1'b0, read_index_q[1:0]} + {1'b0, 2'(bank) - read_index_q[1:0]}) >= 3'd4;
    assign lead_row = read_index_q[BUFFER_INDEX_W-1:2] + BANK_ROW_W'(lead_wraps);
    assign bank_head[bank] = entry_q[bank][lead_row];
  end

  // ==========================================================================
  // STREAM BEATS
  // ==========================================================================
  // Record bytes: key 0, key 1 when present, row identifier
  line_t                  record_data;
  line_t                  null_data;
  logic                   close_load;
  logic                   close_sent_q;
  logic [NUM_WR_STREAMS-1:0] stream_needs;
  logic [NUM_WR_STREAMS-1:0] out_valid_q;
  wr_bytes_t [NUM_WR_STREAMS-1:0] out_bytes_q;

  assign stream_needs = {with_nulls, 1'b1};
  assign out_free = &(~out_valid_q | wr_filter_ready);
  assign close_load = (state_q == FILTER_CLOSE) && !close_sent_q && out_free;

  always_comb begin
    record_data = '0;
    null_data   = '0;
    for (int slot = 0; slot < ONE_KEY_CHUNK; slot++) begin
      record_entry_t head;
      head = bank_head[2'(slot)+read_index_q[1:0]];
      if (BUFFER_COUNT_W'(slot) < pop_count) begin
        if (two_keys) begin
          if (slot < TWO_KEY_CHUNK) begin
            record_data[slot*TWO_KEY_WORDS*WORD_BITS+:WORD_BITS]     = head.key0;
            record_data[(slot*TWO_KEY_WORDS+1)*WORD_BITS+:WORD_BITS] = head.key1;
            record_data[(slot*TWO_KEY_WORDS+2)*WORD_BITS+:WORD_BITS] = head.rowid;
          end
        end else begin
          record_data[slot*ONE_KEY_WORDS*WORD_BITS+:WORD_BITS]     = head.key0;
          record_data[(slot*ONE_KEY_WORDS+1)*WORD_BITS+:WORD_BITS] = head.rowid;
        end
        null_data[slot*8+:8] = {6'd0, head.key1_null, head.key0_null};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= '0;
      close_sent_q <= 1'b0;
    end else if (accept || seq_filter_abort) begin
      out_valid_q  <= '0;
      close_sent_q <= 1'b0;
    end else begin
      if (pop || close_load) begin
        out_valid_q <= stream_needs;
      end else begin
        out_valid_q <= out_valid_q & ~wr_filter_ready;
      end
      if (close_load) begin
        close_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      out_bytes_q[STREAM_RECORDS].data  <= record_data;
      out_bytes_q[STREAM_RECORDS].count <= two_keys ? WR_COUNT_W'(pop_count * RECORD2_BYTES) :
          WR_COUNT_W'(pop_count * RECORD1_BYTES);
      out_bytes_q[STREAM_RECORDS].last  <= 1'b0;
      out_bytes_q[STREAM_NULLS].data    <= null_data;
      out_bytes_q[STREAM_NULLS].count   <= WR_COUNT_W'(pop_count);
      out_bytes_q[STREAM_NULLS].last    <= 1'b0;
    end else if (close_load) begin
      out_bytes_q <= '0;
      out_bytes_q[STREAM_RECORDS].last <= 1'b1;
      out_bytes_q[STREAM_NULLS].last   <= 1'b1;
    end
  end

  assign filter_wr_valid = out_valid_q;
  assign filter_wr_bytes = out_bytes_q;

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
  logic [ROWS_W-1:0] rows_in;
  logic [ROWS_W-1:0] rows_out;
  logic              rows_in_settled;
  logic              rows_out_settled;

  rh_filter_counter #(
      .WIDTH (ROWS_W),
      .STEP_W(COUNT_W)
  ) u_rows_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (accept),
      .step_valid(beat_take),
      .step      (COUNT_W'($countones(eval_beat.lane_valid))),
      .value     (rows_in),
      .settled   (rows_in_settled)
  );

  rh_filter_counter #(
      .WIDTH (ROWS_W),
      .STEP_W(COUNT_W)
  ) u_rows_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (accept),
      .step_valid(beat_take),
      .step      (push_count),
      .value     (rows_out),
      .settled   (rows_out_settled)
  );

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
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
          if (beat_take && eval_beat.last && !eval_beat.error) begin
            state_q <= FILTER_DRAIN;
          end
        end
        FILTER_DRAIN: begin
          if ((count_q == '0) && !pop) begin
            state_q <= FILTER_CLOSE;
          end
        end
        FILTER_CLOSE: begin
          if (close_sent_q && (out_valid_q == '0) && bitmap_finished && rows_in_settled &&
              rows_out_settled) begin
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
    filter_seq_done.rows_in  = 64'(rows_in);
    filter_seq_done.rows_out = 64'(rows_out);
  end

endmodule

// Zips the value queues of one side's columns into row beats of eight rows.
module rh_page_zipper
  import rh_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 32,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 flush,
    // Job setup
    input  logic                                                 start,
    input  logic                                                 start_records,
    input  logic                                                 start_two_keys,
    input  logic      [NUM_COLUMNS-1:0]                          start_present,
    input  logic      [           63:0]                          start_rowid_base,
    // Column queues
    input  logic      [NUM_COLUMNS-1:0][QUEUE_COUNT_W-1:0]       column_count,
    input  logic      [NUM_COLUMNS-1:0][    ROW_LANES-1:0][63:0] column_values,
    input  logic      [NUM_COLUMNS-1:0][    ROW_LANES-1:0]       column_nulls,
    input  logic      [NUM_COLUMNS-1:0]                          column_ended,
    output logic      [NUM_COLUMNS-1:0][              3:0]       column_pop,
    // Error end of the stream
    input  logic                                                 error_end,
    // Rows out
    output logic                                                 dec_row_valid,
    input  logic                                                 row_dec_ready,
    output row_beat_t                                            dec_row_beat,
    // Status
    output logic                                                 mismatch,
    output logic                                                 parity_error,  // saved key words read last cycle failed parity
    output logic      [NUM_COLUMNS-1:0]                          mismatch_short,
    output logic                                                 finished,
    output logic                                                 final_loaded,
    output logic                                                 idle,
    output logic      [           63:0]                          rows
);

  localparam int unsigned LANE_W = 3;
  localparam int unsigned GROUPS = 3;
  localparam int unsigned GATHER_WORDS = GROUPS * ROW_LANES;
  localparam int unsigned WORD_INDEX_W = 5;

  typedef enum logic [1:0] {
    ZIP_IDLE,
    ZIP_RUN,
    ZIP_FINAL,
    ZIP_ERROR
  } zip_e;

  zip_e                              state_q;
  logic                              records_q;
  logic                              two_keys_q;
  logic      [NUM_COLUMNS-1:0]       present_q;
  logic      [    63-LANE_W:0]       rowid_high_q;
  logic      [    63-LANE_W:0]       rowid_carry_q;  // rowid_high_q plus one
  logic      [    63-LANE_W:0]       rowid_skip_q;  // rowid_high_q plus two
  logic      [     LANE_W-1:0]       rowid_low_q;
  logic      [  ROW_LANES-1:0][63:0] lane_rowid;
  logic      [    63-LANE_W:0]       full_beats_q;
  logic                              full_step_q;
  logic      [     LANE_W-1:0]       tail_rows_q;

  logic                              spare_free;
  logic                              spare_valid_q;
  row_beat_t                         spare_beat_q;
  logic                              load_beat;
  row_beat_t                         next_beat;
  logic                              next_full;
  logic      [     LANE_W-1:0]       next_tail;
  logic                              next_last;

  // The zipper sees only the spare's registered state, so row_dec_ready
  // reaches no further than the output register's enable.
  assign spare_free = !spare_valid_q;

  // ==========================================================================
  // PAGE MODE
  // ==========================================================================
  logic                   all_have_beat;
  logic                   all_ended;
  logic                   page_short;
  logic [NUM_COLUMNS-1:0] page_short_column;

  always_comb begin
    all_have_beat = 1'b1;
    all_ended = 1'b1;
    page_short_column = '0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      if (present_q[column]) begin
        if (column_count[column] < QUEUE_COUNT_W'(ROW_LANES)) begin
          all_have_beat = 1'b0;
        end
        if (!column_ended[column]) begin
          all_ended = 1'b0;
        end
        // An ended column holding fewer values than another can never catch up.
        for (int other = 0; other < NUM_COLUMNS; other++) begin
          if (present_q[other] && column_ended[column]
              && (column_count[other] > column_count[column])) begin
            page_short_column[column] = 1'b1;
          end
        end
      end
    end
    page_short = |page_short_column;
  end

  // ==========================================================================
  // RECORD MODE
  // ==========================================================================
  // Record words gather over two or three pops of eight, so eight records
  // leave together in one beat. The records complete in the gathered words
  // come from a table of thirds, because a popcount of per-lane compares was
  // too slow ahead of the pop.
  function automatic logic [(1<<WORD_INDEX_W)-1:0][3:0] record_thirds();
    for (int words = 0; words < (1 << WORD_INDEX_W); words++) begin
      record_thirds[words] = 4'(words / 3);
    end
  endfunction

  localparam logic [(1<<WORD_INDEX_W)-1:0][3:0] RECORD_THIRDS = record_thirds();

  logic [             1:0]                      group_q;
  logic [   ROW_LANES-1:0][         63:0]       saved_q        [GROUPS-1];
  logic [   ROW_LANES-1:0]                      saved_parity_q [GROUPS-1];  // even parity of each word
  logic [             1:0]                      last_group;
  logic [GATHER_WORDS-1:0][         63:0]       gathered;
  logic [WORD_INDEX_W-1:0]                      gathered_count;
  logic [   ROW_LANES-1:0]                      record_valid;
  logic [             3:0]                      record_rows;
  logic                                         word_take;
  logic                                         word_store;
  logic                                         record_complete;
  logic                                         record_final;
  logic                                         record_nulls_ready;
  logic                                         record_short;
  logic                                         words_have_group;
  logic [             3:0]                      words_taken;

  assign last_group = two_keys_q ? 2'd2 : 2'd1;
  assign words_have_group = (column_count[COL_KEY0] >= QUEUE_COUNT_W'(ROW_LANES));
  assign words_taken = words_have_group ? 4'd8 : 4'(column_count[COL_KEY0]);

  always_comb begin
    for (int word = 0; word < GATHER_WORDS; word++) begin
      if ((word / ROW_LANES) < 32'(group_q)) begin
        gathered[word] = saved_q[word/ROW_LANES][word%ROW_LANES];
      end else if ((word / ROW_LANES) == 32'(group_q)) begin
        gathered[word] = column_values[COL_KEY0][word%ROW_LANES];
      end else begin
        gathered[word] = '0;
      end
    end
    gathered_count = WORD_INDEX_W'({group_q, 3'b000}) + WORD_INDEX_W'(words_taken);
    record_rows = two_keys_q ? RECORD_THIRDS[gathered_count] : 4'(gathered_count[WORD_INDEX_W-1:1]);
    for (int record = 0; record < ROW_LANES; record++) begin
      record_valid[record] = (4'(record) < record_rows);
    end
  end

  // Complete: the last group is full, or the column ended part way
  assign record_complete = (words_have_group && (group_q == last_group))
      || (!words_have_group && column_ended[COL_KEY0]
          && ((group_q != '0) || (column_count[COL_KEY0] != '0)));
  assign record_final = !words_have_group && column_ended[COL_KEY0] && (group_q == '0)
                        && (column_count[COL_KEY0] == '0);
  assign word_store = words_have_group && (group_q != last_group);

  always_comb begin
    record_nulls_ready = 1'b1;
    record_short = 1'b0;
    if (present_q[COL_KEY1]) begin
      if (record_final) begin
        record_nulls_ready = column_ended[COL_KEY1];
        record_short = column_ended[COL_KEY1] && (column_count[COL_KEY1] != '0);
      end else if (record_complete) begin
        record_nulls_ready = (column_count[COL_KEY1] >= QUEUE_COUNT_W'(record_rows));
        record_short = !record_nulls_ready && column_ended[COL_KEY1];
      end
    end
  end

  // ==========================================================================
  // KEY WORD PARITY
  // ==========================================================================
  // A record beat that would read a saved word failing parity is not loaded.
  // The check comes from flops and only gates the load. The error is
  // registered and holds the beat selection for the cycle until the decoder
  // ends the stream with its error beat, so that no final beat slips out.
  logic [GROUPS-2:0] saved_group_bad;
  logic              saved_bad;
  logic              saved_read_bad;
  logic              parity_error_q;

  always_comb begin
    for (int group = 0; group < GROUPS - 1; group++) begin
      saved_group_bad[group] = 1'b0;
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        saved_group_bad[group] |= ^{saved_parity_q[group][lane], saved_q[group][lane]};
      end
    end
    saved_bad = ((group_q != '0) && saved_group_bad[0]) || ((group_q == 2'd2) && saved_group_bad[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error_q <= 1'b0;
    end else if (flush) begin
      parity_error_q <= 1'b0;
    end else begin
      parity_error_q <= saved_read_bad;
    end
  end

  assign parity_error = parity_error_q;

  // ==========================================================================
  // BEAT SELECTION
  // ==========================================================================
  always_comb begin
    load_beat = 1'b0;
    word_take = 1'b0;
    next_full = 1'b0;
    next_tail = '0;
    next_last = 1'b0;
    column_pop = '0;
    next_beat = '0;
    mismatch = 1'b0;
    mismatch_short = '0;
    saved_read_bad = 1'b0;

    if ((state_q == ZIP_RUN) && !parity_error_q) begin
      if (!records_q) begin
        if (page_short) begin
          mismatch = 1'b1;
          mismatch_short = page_short_column;
        end else if (spare_free && all_have_beat) begin
          load_beat = 1'b1;
          next_full = 1'b1;
          for (int column = 0; column < NUM_COLUMNS; column++) begin
            column_pop[column] = present_q[column] ? 4'd8 : 4'd0;
          end
        end else if (spare_free && all_ended) begin
          load_beat = 1'b1;
          next_last = 1'b1;
          next_tail = LANE_W'(column_count[COL_KEY0]);
          for (int column = 0; column < NUM_COLUMNS; column++) begin
            column_pop[column] = present_q[column] ? 4'(column_count[COL_KEY0]) : 4'd0;
          end
        end
      end else begin
        if (record_short) begin
          mismatch = 1'b1;
          mismatch_short[COL_KEY1] = 1'b1;
        end else if (word_store) begin
          word_take = 1'b1;
          column_pop[COL_KEY0] = 4'd8;
        end else if (record_complete && spare_free && record_nulls_ready && saved_bad) begin
          saved_read_bad = 1'b1;
        end else if (record_complete && spare_free && record_nulls_ready) begin
          load_beat = 1'b1;
          word_take = 1'b1;
          next_full = (record_rows == 4'd8);
          next_tail = LANE_W'(record_rows);
          column_pop[COL_KEY0] = words_taken;
          column_pop[COL_KEY1] = present_q[COL_KEY1] ? record_rows : 4'd0;
        end else if (record_final && spare_free && record_nulls_ready) begin
          load_beat = 1'b1;
          next_last = 1'b1;
        end
      end
    end else if ((state_q == ZIP_ERROR) && spare_free) begin
      load_beat = 1'b1;
    end

    // Row fields
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      if (records_q) begin
        next_beat.lane_valid[lane] = record_valid[lane] && !next_last;
        if (two_keys_q) begin
          next_beat.rows[lane].key0  = gathered[3*lane];
          next_beat.rows[lane].key1  = gathered[3*lane+1];
          next_beat.rows[lane].rowid = gathered[3*lane+2];
        end else begin
          next_beat.rows[lane].key0  = gathered[2*lane];
          next_beat.rows[lane].rowid = gathered[2*lane+1];
        end
        if (present_q[COL_KEY1]) begin
          next_beat.rows[lane].key0_null = column_values[COL_KEY1][lane][0];
          next_beat.rows[lane].key1_null = column_values[COL_KEY1][lane][1] && two_keys_q;
        end
      end else begin
        next_beat.lane_valid[lane] = next_full || (LANE_W'(lane) < next_tail);
        next_beat.rows[lane].key0 = column_values[COL_KEY0][lane];
        next_beat.rows[lane].key0_null = column_nulls[COL_KEY0][lane];
        if (present_q[COL_KEY1]) begin
          next_beat.rows[lane].key1 = column_values[COL_KEY1][lane];
          next_beat.rows[lane].key1_null = column_nulls[COL_KEY1][lane];
        end
        next_beat.rows[lane].rowid = present_q[COL_ROWID] ? column_values[COL_ROWID][lane]
                                                          : lane_rowid[lane];
        if (present_q[COL_FILTER]) begin
          next_beat.rows[lane].filter_value = column_values[COL_FILTER][lane];
          next_beat.rows[lane].filter_null  = column_nulls[COL_FILTER][lane];
        end
      end

      // A null value travels as 0, so hashing, sorting and record output never see its bits
      if (next_beat.rows[lane].key0_null) begin
        next_beat.rows[lane].key0 = '0;
      end
      if (next_beat.rows[lane].key1_null) begin
        next_beat.rows[lane].key1 = '0;
      end
      if (next_beat.rows[lane].filter_null) begin
        next_beat.rows[lane].filter_value = '0;
      end
    end
    next_beat.last = next_last;
    if (state_q == ZIP_ERROR) begin
      next_beat = '0;
      next_beat.last = 1'b1;
      next_beat.error = 1'b1;
    end
  end

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic beat_taken;
  logic output_free;

  assign beat_taken = dec_row_valid && row_dec_ready;
  assign output_free = !dec_row_valid || row_dec_ready;
  assign finished = (state_q == ZIP_FINAL) && beat_taken && dec_row_beat.last;
  assign final_loaded = (state_q == ZIP_FINAL);
  assign idle = (state_q == ZIP_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ZIP_IDLE;
      dec_row_valid <= 1'b0;
      spare_valid_q <= 1'b0;
      group_q       <= '0;
    end else if (flush) begin
      state_q       <= ZIP_IDLE;
      dec_row_valid <= 1'b0;
      spare_valid_q <= 1'b0;
      group_q       <= '0;
    end else begin
      // Output and spare registers
      if (output_free) begin
        dec_row_valid <= spare_valid_q || load_beat;
        spare_valid_q <= 1'b0;
      end else if (load_beat) begin
        spare_valid_q <= 1'b1;
      end

      if (word_take) begin
        group_q <= (load_beat || (group_q == last_group)) ? 2'd0 : group_q + 1'b1;
      end

      case (state_q)
        ZIP_IDLE: begin
          if (start) begin
            state_q <= error_end ? ZIP_ERROR : ZIP_RUN;
            group_q <= '0;
          end
        end
        ZIP_RUN: begin
          if (error_end) begin
            state_q <= ZIP_ERROR;
          end else if (load_beat && next_last) begin
            state_q <= ZIP_FINAL;
          end
        end
        ZIP_FINAL: begin
          if (finished) begin
            state_q <= ZIP_IDLE;
          end
        end
        ZIP_ERROR: begin
          if (load_beat) begin
            state_q <= ZIP_IDLE;
          end
        end
        default: state_q <= ZIP_IDLE;
      endcase
    end
  end

  // Both beat registers load whenever they are free, with or without a new
  // beat, to keep load_beat off the enables of their 2,000 flops each.
  always_ff @(posedge clk) begin
    if (output_free) begin
      dec_row_beat <= spare_valid_q ? spare_beat_q : next_beat;
    end
    if (!spare_valid_q) begin
      spare_beat_q <= next_beat;
    end
    if (word_take && !load_beat && (group_q != last_group)) begin
      saved_q[group_q[0]] <= column_values[COL_KEY0];
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        saved_parity_q[group_q[0]][lane] <= ^column_values[COL_KEY0][lane];
      end
    end
  end

  // ==========================================================================
  // JOB SETUP, ROW IDENTIFIERS AND COUNTS
  // ==========================================================================
  // A full beat is counted a cycle after its load, from full_step_q, which
  // keeps the late load_beat off the wide counters. The row count and the
  // row identifiers add the pending step back in, so they stay exact.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q    <= 1'b0;
      two_keys_q   <= 1'b0;
      present_q    <= '0;
      full_beats_q <= '0;
      full_step_q  <= 1'b0;
      tail_rows_q  <= '0;
    end else if (flush) begin
      full_step_q <= 1'b0;
    end else if (start && (state_q == ZIP_IDLE)) begin
      records_q    <= start_records;
      two_keys_q   <= start_two_keys;
      present_q    <= start_present;
      full_beats_q <= '0;
      full_step_q  <= 1'b0;
      tail_rows_q  <= '0;
    end else begin
      full_step_q <= load_beat && next_full && (state_q == ZIP_RUN);
      if (full_step_q) begin
        full_beats_q <= full_beats_q + 1'b1;
      end
      if (load_beat && (state_q == ZIP_RUN) && !next_full && (next_tail != '0)) begin
        tail_rows_q <= next_tail;
      end
    end
  end

  // Implicit row identifiers only ever step by eight. Lanes whose offset from
  // the base carries past a multiple of eight take the upper bits plus one.
  logic               rowid_step;
  logic [63-LANE_W:0] rowid_high;
  logic [63-LANE_W:0] rowid_carry;

  assign rowid_step = full_step_q && !records_q;

  always_ff @(posedge clk) begin
    if (start && (state_q == ZIP_IDLE)) begin
      rowid_high_q  <= start_rowid_base[63:LANE_W];
      rowid_carry_q <= start_rowid_base[63:LANE_W] + 1'b1;
      rowid_skip_q  <= start_rowid_base[63:LANE_W] + (64 - LANE_W)'(2);
      rowid_low_q   <= start_rowid_base[LANE_W-1:0];
    end else if (rowid_step) begin
      rowid_high_q  <= rowid_high_q + 1'b1;
      rowid_carry_q <= rowid_carry_q + 1'b1;
      rowid_skip_q  <= rowid_skip_q + 1'b1;
    end
  end

  assign rowid_high  = rowid_step ? rowid_carry_q : rowid_high_q;
  assign rowid_carry = rowid_step ? rowid_skip_q : rowid_carry_q;

  always_comb begin
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      logic [LANE_W:0] low;
      low = {1'b0, rowid_low_q} + (LANE_W + 1)'(lane);
      lane_rowid[lane] = {low[LANE_W] ? rowid_carry : rowid_high, low[LANE_W-1:0]};
    end
  end

  assign rows = {full_beats_q + (64 - LANE_W)'(full_step_q), tail_rows_q};

endmodule

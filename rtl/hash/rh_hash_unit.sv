// Seeded multi-column key hash at four rows per cycle.
module rh_hash_unit
  import rh_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  key_t         seq_hash_seed,
    input  logic         seq_hash_key1_enable,
    input  logic         seq_hash_abort,
    input  logic         row_hash_valid,
    output logic         hash_row_ready,
    input  row_beat_t    row_hash_beat,
    output logic         hash_ht_valid,
    input  logic         ht_hash_ready,
    output hashed_beat_t hash_ht_beat,
    output ras_event_t   hash_ras_event
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned MIXES = 2;
  localparam int unsigned ROUNDS = MIXES * HASH_ROUNDS;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(SKID_DEPTH + 1);

  typedef logic [HASH_LANES-1:0][WORD_W-1:0] lane_words_t;

  typedef struct packed {
    logic   key1_null;
    logic   key0_null;
    rowid_t rowid;
    key_t   key1;
    key_t   key0;
  } lane_row_t;

  typedef struct packed {
    logic                       key1_enable;  // captured per beat
    logic [HASH_LANES-1:0]      lane_valid;
    lane_row_t [HASH_LANES-1:0] rows;
    logic                       last;
    logic                       error;
    logic                       poison;
  } lane_beat_t;

  typedef struct packed {
    logic [HALF_W-1:0] state_high;
    logic [HALF_W-1:0] addend_high;
    logic [HALF_W-1:0] sum_low;
    logic              carry;
  } partial_sum_t;

  typedef partial_sum_t [HASH_LANES-1:0] lane_partial_t;

  function automatic logic [WORD_W-1:0] rotate_left(input logic [WORD_W-1:0] value,
                                                    input int unsigned amount);
    rotate_left = (value << amount) | (value >> (WORD_W - amount));
  endfunction

  // ==========================================================================
  // PIPELINE ENABLE
  // ==========================================================================
  // Every stage advances together. The enable comes from the skid count
  // register, so ht_hash_ready never fans out to the pipeline flops.
  logic [COUNT_W-1:0] skid_count_q;
  logic               pipe_advance;

  assign pipe_advance = (skid_count_q != COUNT_W'(SKID_DEPTH));

  // ==========================================================================
  // BEAT SPLIT
  // ==========================================================================
  logic       upper_pending_q;
  lane_beat_t upper_beat_q;
  lane_beat_t lower_beat;
  lane_beat_t upper_beat;
  logic       input_take;
  logic       upper_present;

  // Nothing is taken until the first cycle after reset ends.
  logic       running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign hash_row_ready = running_q && pipe_advance && !upper_pending_q;
  assign input_take = row_hash_valid && hash_row_ready;
  assign upper_present = |row_hash_beat.lane_valid[ROW_LANES-1:HASH_LANES];

  always_comb begin
    lower_beat = '0;
    upper_beat = '0;
    lower_beat.key1_enable = seq_hash_key1_enable;
    upper_beat.key1_enable = seq_hash_key1_enable;
    for (int lane = 0; lane < HASH_LANES; lane++) begin
      lower_beat.lane_valid[lane] = row_hash_beat.lane_valid[lane];
      lower_beat.rows[lane].key0 = row_hash_beat.rows[lane].key0;
      lower_beat.rows[lane].key1 = row_hash_beat.rows[lane].key1;
      lower_beat.rows[lane].rowid = row_hash_beat.rows[lane].rowid;
      lower_beat.rows[lane].key0_null = row_hash_beat.rows[lane].key0_null;
      lower_beat.rows[lane].key1_null = row_hash_beat.rows[lane].key1_null;
      upper_beat.lane_valid[lane] = row_hash_beat.lane_valid[HASH_LANES+lane];
      upper_beat.rows[lane].key0 = row_hash_beat.rows[HASH_LANES+lane].key0;
      upper_beat.rows[lane].key1 = row_hash_beat.rows[HASH_LANES+lane].key1;
      upper_beat.rows[lane].rowid = row_hash_beat.rows[HASH_LANES+lane].rowid;
      upper_beat.rows[lane].key0_null = row_hash_beat.rows[HASH_LANES+lane].key0_null;
      upper_beat.rows[lane].key1_null = row_hash_beat.rows[HASH_LANES+lane].key1_null;
    end

    // The end of the stream rides on the half that carries the final rows.
    lower_beat.poison = row_hash_beat.poison;
    upper_beat.poison = row_hash_beat.poison;
    upper_beat.last   = row_hash_beat.last;
    upper_beat.error  = row_hash_beat.error;
    if (!upper_present) begin
      lower_beat.last  = row_hash_beat.last;
      lower_beat.error = row_hash_beat.error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_pending_q <= 1'b0;
    end else if (seq_hash_abort) begin
      upper_pending_q <= 1'b0;
    end else if (pipe_advance) begin
      upper_pending_q <= input_take && upper_present;
    end
  end

  always_ff @(posedge clk) begin
    if (input_take && upper_present) begin
      upper_beat_q <= upper_beat;
    end
  end

  // ==========================================================================
  // ENTRY STAGE
  // ==========================================================================
  logic        entry_valid_q;
  lane_beat_t  entry_beat_q;
  lane_words_t entry_state_q;
  logic        entry_load;
  lane_beat_t  entry_beat;
  lane_words_t entry_state;

  always_comb begin
    entry_beat = upper_pending_q ? upper_beat_q : lower_beat;
    for (int lane = 0; lane < HASH_LANES; lane++) begin
      entry_state[lane] = seq_hash_seed ^ entry_beat.rows[lane].key0;
    end
  end

  // Empty beats that end nothing are dropped here.
  assign entry_load = (upper_pending_q || input_take)
                      && ((|entry_beat.lane_valid) || entry_beat.last || entry_beat.error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else if (seq_hash_abort) begin
      entry_valid_q <= 1'b0;
    end else if (pipe_advance) begin
      entry_valid_q <= entry_load;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance && entry_load) begin
      entry_beat_q  <= entry_beat;
      entry_state_q <= entry_state;
    end
  end

  // ==========================================================================
  // MIXING ROUNDS
  // ==========================================================================
  // Round r of mix m sits at index m * HASH_ROUNDS + r. Each round splits its
  // 64-bit add over two stages: low half with carry out, then high half.
  logic        [ROUNDS:0] round_valid;
  lane_beat_t  [ROUNDS:0] round_beat;
  lane_words_t [ROUNDS:0] round_state;

  assign round_valid[0] = entry_valid_q;
  assign round_beat[0]  = entry_beat_q;
  assign round_state[0] = entry_state_q;

  for (genvar round = 0; round < ROUNDS; round++) begin : g_round
    localparam int unsigned Step = round % HASH_ROUNDS;
    localparam logic SecondMix = (round >= HASH_ROUNDS);

    logic          skip;
    lane_words_t   state_in;
    lane_words_t   addend;
    lane_partial_t partial;
    lane_words_t   sum;
    lane_words_t   state_out;

    logic          low_valid_q;
    lane_beat_t    low_beat_q;
    lane_partial_t low_partial_q;
    logic          high_valid_q;
    lane_beat_t    high_beat_q;
    lane_words_t   high_state_q;

    // The second mix folds key 1 in, or passes the first hash unchanged.
    assign skip = SecondMix && !round_beat[round].key1_enable;

    always_comb begin
      for (int lane = 0; lane < HASH_LANES; lane++) begin
        state_in[lane] = round_state[round][lane];
        if (SecondMix && (Step == 0) && round_beat[round].key1_enable) begin
          state_in[lane] = round_state[round][lane] ^ round_beat[round].rows[lane].key1;
        end
        addend[lane] = skip ?
            '0 : (rotate_left(state_in[lane], HASH_ROT_A[Step]) ^ HASH_CONST[Step]);
        {partial[lane].carry, partial[lane].sum_low} =
            {1'b0, state_in[lane][HALF_W-1:0]} + {1'b0, addend[lane][HALF_W-1:0]};
        partial[lane].state_high = state_in[lane][WORD_W-1:HALF_W];
        partial[lane].addend_high = addend[lane][WORD_W-1:HALF_W];
      end
    end

    // Low half
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_valid_q <= 1'b0;
      end else if (seq_hash_abort) begin
        low_valid_q <= 1'b0;
      end else if (pipe_advance) begin
        low_valid_q <= round_valid[round];
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_advance && round_valid[round]) begin
        low_beat_q    <= round_beat[round];
        low_partial_q <= partial;
      end
    end

    // High half and the xor-rotate
    always_comb begin
      for (int lane = 0; lane < HASH_LANES; lane++) begin
        sum[lane][WORD_W-1:HALF_W] = low_partial_q[lane].state_high
                                     + low_partial_q[lane].addend_high
                                     + HALF_W'(low_partial_q[lane].carry);
        sum[lane][HALF_W-1:0] = low_partial_q[lane].sum_low;
        state_out[lane] = (SecondMix && !low_beat_q.key1_enable) ? sum[lane]
                          : (sum[lane] ^ rotate_left(sum[lane], HASH_ROT_B[Step]));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_valid_q <= 1'b0;
      end else if (seq_hash_abort) begin
        high_valid_q <= 1'b0;
      end else if (pipe_advance) begin
        high_valid_q <= low_valid_q;
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_advance && low_valid_q) begin
        high_beat_q  <= low_beat_q;
        high_state_q <= state_out;
      end
    end

    assign round_valid[round+1] = high_valid_q;
    assign round_beat[round+1]  = high_beat_q;
    assign round_state[round+1] = high_state_q;
  end

  // ==========================================================================
  // OUTPUT SKID
  // ==========================================================================
  localparam int unsigned SKID_FIFO = 0;

  typedef struct packed {
    hashed_beat_t beat;
    logic         parity;
  } skid_entry_t;

  skid_entry_t  [SKID_DEPTH-1:0] skid_entry;
  logic         [SKID_DEPTH-1:0] skid_bad;
  logic                          skid_write_q;
  logic                          skid_read_q;
  hashed_beat_t                  result_beat;
  logic                          skid_push;
  logic                          skid_pop;
  logic                          head_bad;

  always_comb begin
    result_beat = '0;
    result_beat.lane_valid = round_beat[ROUNDS].lane_valid;
    result_beat.last = round_beat[ROUNDS].last;
    result_beat.error = round_beat[ROUNDS].error;
    result_beat.poison = round_beat[ROUNDS].poison;
    for (int lane = 0; lane < HASH_LANES; lane++) begin
      result_beat.rows[lane].hash = round_state[ROUNDS][lane];
      result_beat.rows[lane].key0 = round_beat[ROUNDS].rows[lane].key0;
      result_beat.rows[lane].key1 = round_beat[ROUNDS].rows[lane].key1;
      result_beat.rows[lane].rowid = round_beat[ROUNDS].rows[lane].rowid;
      result_beat.rows[lane].key0_null = round_beat[ROUNDS].rows[lane].key0_null;
      result_beat.rows[lane].key1_null = round_beat[ROUNDS].rows[lane].key1_null;
    end
  end

  assign skid_push = pipe_advance && round_valid[ROUNDS];
  assign skid_pop  = hash_ht_valid && ht_hash_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q <= '0;
      skid_write_q <= 1'b0;
      skid_read_q  <= 1'b0;
    end else if (seq_hash_abort) begin
      skid_count_q <= '0;
      skid_write_q <= 1'b0;
      skid_read_q  <= 1'b0;
    end else begin
      skid_count_q <= skid_count_q + COUNT_W'(skid_push) - COUNT_W'(skid_pop);
      if (skid_push) begin
        skid_write_q <= !skid_write_q;
      end
      if (skid_pop) begin
        skid_read_q <= !skid_read_q;
      end
    end
  end

  // The parity is taken from the last round's registers. Each entry is
  // checked from its own flops, and the read index picks the result.
  for (genvar entry = 0; entry < SKID_DEPTH; entry++) begin : g_skid
    skid_entry_t entry_q;

    always_ff @(posedge clk) begin
      if (skid_push && (skid_write_q == 1'(entry))) begin
        entry_q <= {result_beat, ^result_beat};
      end
    end

    assign skid_entry[entry] = entry_q;
    assign skid_bad[entry]   = ^entry_q;
  end

  // A damaged entry leaves poisoned, and the unit that takes it fails the job
  assign head_bad = skid_bad[skid_read_q];

  always_comb begin
    hash_ht_beat        = skid_entry[skid_read_q].beat;
    hash_ht_beat.poison = skid_entry[skid_read_q].beat.poison || head_bad;
  end

  assign hash_ht_valid = (skid_count_q != '0);

  // ==========================================================================
  // RAS EVENT
  // ==========================================================================
  logic parity_found_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_found_q <= 1'b0;
    end else begin
      parity_found_q <= skid_pop && head_bad;
    end
  end

  always_comb begin
    hash_ras_event         = '0;
    hash_ras_event.valid   = parity_found_q;
    hash_ras_event.kind    = RAS_PARITY;
    hash_ras_event.unit    = UNIT_HASH;
    hash_ras_event.memory  = MEM_FIFO;
    hash_ras_event.address = 24'(SKID_FIFO);
  end

endmodule

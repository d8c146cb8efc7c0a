// Banked two-choice hash table for join build and probe.
module rh_hash_table
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter int unsigned BANKS            = 16,
    parameter int unsigned BUCKETS_PER_HALF = 256,
    parameter int unsigned WAYS             = 8,
    parameter int unsigned OVERFLOW_CHUNKS  = 512,
    parameter int unsigned RETIRE_DEPTH     = 128,
    parameter int unsigned QUEUE_DEPTH      = 8,
    parameter int unsigned RESULT_DEPTH     = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         seq_ht_cmd_valid,
    output logic         ht_seq_cmd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The job tag is not needed inside the table.
    input  ht_cmd_t      seq_ht_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         seq_ht_abort,
    input  logic         hash_ht_valid,
    output logic         ht_hash_ready,
    input  hashed_beat_t hash_ht_beat,
    output logic         ht_wr_valid,
    input  logic         wr_ht_ready,
    output wr_bytes_t    ht_wr_bytes,
    output logic         ht_seq_done_valid,
    output unit_done_t   ht_seq_done,
    output ras_report_t  ht_ras_report,
    input  ras_inject_t  ras_ht_inject_table,
    input  ras_inject_t  ras_ht_inject_overflow,
    input  ras_inject_t  ras_ht_inject_retire,
    input  ras_scrub_t   ras_ht_scrub,
    output logic         ht_ras_inject_taken_table,
    output logic         ht_ras_inject_taken_overflow,
    output logic         ht_ras_inject_taken_retire
);

  localparam int unsigned BANK_SELECT_W = $clog2(BANKS);
  localparam int unsigned BUCKET_ADDR_W = $clog2(BUCKETS_PER_HALF);
  localparam int unsigned INDEX_W = $clog2(RETIRE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned STEP_W = $clog2(BANKS + 1);
  localparam int unsigned SOURCES = BANKS * BANK_EVENTS + SUBARRAYS + 1;
  localparam int unsigned FIFOS = 2 * BANKS + 3;  // input, bank and result queues, skid, output
  localparam int unsigned SETTLE_CYCLES = 3;  // counters take two cycles after their last step
  localparam int unsigned CHUNK_ADDR_W = $clog2(OVERFLOW_CHUNKS);
  localparam int unsigned CLEAR_W = (BUCKET_ADDR_W > CHUNK_ADDR_W) ? BUCKET_ADDR_W : CHUNK_ADDR_W;
  localparam int unsigned CLEAR_ROWS = (BUCKETS_PER_HALF > OVERFLOW_CHUNKS) ?
      BUCKETS_PER_HALF : OVERFLOW_CHUNKS;
  localparam int unsigned CLEAR_WAIT = 8;  // last scrub write-back lands before the clear

  if (BANKS > (1 << BANK_W)) begin : g_bad_banks
    $error("rh_hash_table: at most 16 banks");
  end
  if (BUCKETS_PER_HALF > (1 << BUCKET_W)) begin : g_bad_buckets
    $error("rh_hash_table: at most 256 buckets per half");
  end
  if (OVERFLOW_CHUNKS > (1 << CHUNK_W)) begin : g_bad_chunks
    $error("rh_hash_table: at most 512 overflow chunks");
  end
  if ((RETIRE_DEPTH > 128) || (RETIRE_DEPTH < 2 * SUBARRAYS)) begin : g_bad_retire
    $error("rh_hash_table: RETIRE_DEPTH must be 16 to 128");
  end
  if ((WAYS & (WAYS - 1)) != 0) begin : g_bad_ways
    $error("rh_hash_table: WAYS must be a power of two");
  end

  typedef enum logic [2:0] {
    HT_IDLE   = 3'd0,
    HT_CLEAR  = 3'd1,
    HT_RUN    = 3'd2,
    HT_FINISH = 3'd3,  // push the closing beat
    HT_DRAIN  = 3'd4,  // wait for the write engine to take it
    HT_SETTLE = 3'd5,  // counters settle
    HT_REPORT = 3'd6,
    HT_HALT   = 3'd7   // wait for the abort
  } state_e;

  // ==========================================================================
  // JOB STATE
  // ==========================================================================
  state_e               state_q;
  ht_op_e               op_q;
  join_e                join_q;
  logic                 key1_enable_q;
  logic                 running_q;
  logic                 flush;
  logic                 command_take;
  logic                 build_mode;
  logic                 probe_mode;
  logic                 job_active;
  logic                 job_held;  // from the command to the abort or the next idle
  logic                 input_closed_q;
  logic                 overflow_q;
  logic                 corrected_q;
  logic                 failed_q;
  logic                 fail_now;
  logic                 halt_beat;
  logic                 poison_beat;
  logic                 drained;
  logic   [        7:0] code_q;
  addr_t                error_address_q;
  logic   [CLEAR_W-1:0] clear_row_q;
  logic   [        3:0] clear_wait_q;
  logic                 clearing;
  logic                 cleared_q;  // every word holds a valid codeword
  logic   [        1:0] settle_q;

  assign flush = seq_ht_abort;
  assign ht_seq_cmd_ready = running_q && (state_q == HT_IDLE);
  assign command_take = seq_ht_cmd_valid && ht_seq_cmd_ready && !flush;
  assign job_active = (state_q == HT_RUN) || (state_q == HT_FINISH) || (state_q == HT_DRAIN);
  assign job_held = (state_q != HT_IDLE) && (state_q != HT_CLEAR);
  assign build_mode = job_held && (op_q == HT_OP_BUILD);
  assign clearing = (state_q == HT_CLEAR) && (clear_wait_q == '0);
  assign probe_mode = job_held && (op_q == HT_OP_PROBE);

  // ==========================================================================
  // INPUT QUEUE
  // ==========================================================================
  logic               accepting;
  logic               in_push_ready;
  logic               in_valid;
  logic               in_take;
  // verilator lint_off UNUSEDSIGNAL
  // The closing beat is noted as it is pushed, so the popped last flag is unused.
  hashed_beat_t       in_beat;
  // verilator lint_on UNUSEDSIGNAL
  logic               in_parity_error;
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is seen through push_ready and pop_valid.
  logic         [1:0] in_count;
  // verilator lint_on UNUSEDSIGNAL

  assign accepting = running_q && (state_q == HT_RUN) && !input_closed_q;
  assign ht_hash_ready = accepting && in_push_ready;

  rh_table_fifo #(
      .WIDTH($bits(hashed_beat_t)),
      .DEPTH(2)
  ) u_in_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .push_valid  (hash_ht_valid && accepting),
      .push_ready  (in_push_ready),
      .push_data   (hash_ht_beat),
      .pop_valid   (in_valid),
      .pop_ready   (in_take),
      .pop_data    (in_beat),
      .count       (in_count),
      .parity_error(in_parity_error)
  );

  // ==========================================================================
  // LANE STEERING
  // ==========================================================================
  logic [       LANES-1:0]                    lane_null;
  logic [       LANES-1:0]                    lane_push;
  logic [       LANES-1:0][BANK_SELECT_W-1:0] lane_bank;
  op_t  [       LANES-1:0]                    lane_op;
  logic [       LANES-1:0]                    lane_parity;
  logic [LANE_COUNT_W-1:0]                    lane_count;
  logic [       BANKS-1:0][        LANES-1:0] bank_push;
  logic [       BANKS-1:0][QUEUE_COUNT_W-1:0] queue_free;
  logic                                       banks_fit;
  logic                                       retire_fit;
  logic [       INDEX_W:0]                    allocate_q;
  logic [       INDEX_W:0]                    retire_head;
  logic [       INDEX_W:0]                    retire_used;
  logic                                       dropping;

  assign dropping = overflow_q;

  always_comb begin
    lane_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      hashed_row_t row;
      row = in_beat.rows[lane];
      lane_null[lane] = row.key0_null || (key1_enable_q && row.key1_null);
      lane_bank[lane] = row.hash[HASH_BANK_LSB+:BANK_SELECT_W];
      lane_push[lane] = in_beat.lane_valid[lane] && !dropping && (probe_mode || !lane_null[lane]);
      lane_op[lane].seq = SEQ_W'(allocate_q + (INDEX_W + 1)'(lane_count));
      lane_op[lane].null_key = lane_null[lane];
      lane_op[lane].left = row.hash[HASH_LEFT_LSB+:BUCKET_W];
      lane_op[lane].right = row.hash[HASH_RIGHT_LSB+:BUCKET_W];
      lane_op[lane].rowid = row.rowid;
      lane_op[lane].key0 = row.key0;
      lane_op[lane].key1 = key1_enable_q ? row.key1 : '0;
      lane_count = lane_count + LANE_COUNT_W'(in_beat.lane_valid[lane]);
      lane_parity[lane] = ^lane_op[lane];
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        bank_push[bank][lane] = lane_push[lane] && (lane_bank[lane] == BANK_SELECT_W'(bank));
      end
    end
  end

  assign retire_used = allocate_q - retire_head;

  // ==========================================================================
  // TAKE DECISION
  // ==========================================================================
  // Each input FIFO entry's bank needs and halt flag are worked out as it is
  // pushed and kept beside the FIFO. Both entries are checked at once and the
  // head picks one at the end, so the FIFO's wide read mux stays off the take
  // decision. The head is one-hot so that it is not merged with the FIFO's
  // own read index.
  typedef struct packed {
    logic                               halt;
    logic                               poison;  // the job fails on it
    logic [BANKS-1:0][LANE_COUNT_W-1:0] need;
  } in_control_t;

  in_control_t       push_control;
  in_control_t [1:0] control_q;
  logic              control_tail_q;
  logic        [1:0] control_head_q;
  logic        [1:0] control_fits;
  logic              in_push;

  assign in_push = hash_ht_valid && accepting && in_push_ready;

  always_comb begin
    push_control = '0;
    push_control.halt = hash_ht_beat.error || hash_ht_beat.poison;
    push_control.poison = hash_ht_beat.poison && !hash_ht_beat.error;
    for (int lane = 0; lane < LANES; lane++) begin
      logic                     push_null;
      logic                     push_lane;
      logic [BANK_SELECT_W-1:0] push_bank;
      push_null = hash_ht_beat.rows[lane].key0_null
                  || (key1_enable_q && hash_ht_beat.rows[lane].key1_null);
      push_lane = hash_ht_beat.lane_valid[lane] && (probe_mode || !push_null);
      push_bank = hash_ht_beat.rows[lane].hash[HASH_BANK_LSB+:BANK_SELECT_W];
      for (int bank = 0; bank < BANKS; bank++) begin
        push_control.need[bank] = push_control.need[bank]
            + LANE_COUNT_W'(push_lane && (push_bank == BANK_SELECT_W'(bank)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_tail_q <= 1'b0;
      control_head_q <= 2'b01;
    end else if (flush) begin
      control_tail_q <= 1'b0;
      control_head_q <= 2'b01;
    end else begin
      if (in_push) begin
        control_tail_q <= !control_tail_q;
      end
      if (in_take) begin
        control_head_q <= {control_head_q[0], control_head_q[1]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_push) begin
      control_q[control_tail_q] <= push_control;
    end
  end

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      control_fits[entry] = 1'b1;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (QUEUE_COUNT_W'(control_q[entry].need[bank]) > queue_free[bank]) begin
          control_fits[entry] = 1'b0;
        end
      end
    end
  end

  assign banks_fit = |(control_head_q & control_fits);
  assign halt_beat = (control_head_q[0] && control_q[0].halt)
                     || (control_head_q[1] && control_q[1].halt);
  assign poison_beat = (control_head_q[0] && control_q[0].poison)
                       || (control_head_q[1] && control_q[1].poison);

  // A beat takes at most LANES entries, so room for two beats a cycle ahead
  // leaves room for this one whatever was taken in between.
  logic retire_room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_room_q <= 1'b0;
    end else begin
      retire_room_q <= ((retire_used + (INDEX_W + 1)'(2 * LANES)) <= (INDEX_W + 1)'(RETIRE_DEPTH));
    end
  end

  assign retire_fit = !probe_mode || retire_room_q;

  assign in_take = in_valid && (state_q == HT_RUN) && !failed_q &&
      (halt_beat || dropping || (banks_fit && retire_fit));

  logic queue_take;

  assign queue_take = in_take && !halt_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocate_q <= '0;
    end else if (flush || command_take) begin
      allocate_q <= '0;
    end else if (in_take && !halt_beat && probe_mode) begin
      allocate_q <= allocate_q + (INDEX_W + 1)'(lane_count);
    end
  end

  // ==========================================================================
  // BANKS
  // ==========================================================================
  logic         [  BANKS-1:0] queue_valid;
  logic         [  BANKS-1:0] queue_ready;
  op_t          [  BANKS-1:0] queue_op;
  logic         [  BANKS-1:0] queue_parity_error;
  logic         [  BANKS-1:0] bank_result_valid;
  logic         [  BANKS-1:0] bank_result_ready;
  result_t      [  BANKS-1:0] bank_result;
  logic         [  BANKS-1:0] bank_next_valid;
  subarray_t    [  BANKS-1:0] bank_next_subarray;
  logic         [  BANKS-1:0] walk_read;
  logic         [  BANKS-1:0] walk_valid;
  chunk_t       [  BANKS-1:0] walk_chunk;
  logic         [  BANKS-1:0] table_writing;
  logic         [  BANKS-1:0] overflow_writing;
  ras_inject_t  [  BANKS-1:0] inject_table;
  ras_inject_t  [  BANKS-1:0] inject_overflow;
  logic         [  BANKS-1:0] inject_taken_table;
  logic         [  BANKS-1:0] inject_taken_overflow;
  logic         [  BANKS-1:0] bank_inserted;
  logic         [  BANKS-1:0] bank_overflow;
  logic         [  BANKS-1:0] bank_busy;
  // verilator lint_off UNUSEDSIGNAL
  // Scrub occupancy is for the checker; the clear waits a fixed time instead.
  logic         [  BANKS-1:0] bank_scrub_busy;
  // verilator lint_on UNUSEDSIGNAL
  bank_events_t [  BANKS-1:0] bank_events;
  logic         [  BANKS-1:0] bank_parity_error;
  logic                       bank_stop;
  logic                       emit_walk_read;
  logic         [ BANK_W-1:0] emit_walk_bank;
  logic         [CHUNK_W-1:0] emit_walk_address;
  logic         [ BANK_W-1:0] walk_bank_q;

  assign bank_stop = overflow_q || failed_q || (state_q == HT_HALT);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    rh_table_bank_queue #(
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk                  (clk),
        .rst_n                (rst_n),
        .flush                (flush),
        .steer_queue_push     (bank_push[bank]),
        .steer_queue_take     (queue_take),
        .steer_queue_op       (lane_op),
        .steer_queue_parity   (lane_parity),
        .queue_steer_free     (queue_free[bank]),
        .queue_bank_valid     (queue_valid[bank]),
        .bank_queue_ready     (queue_ready[bank]),
        .queue_bank_op        (queue_op[bank]),
        .queue_ht_parity_error(queue_parity_error[bank])
    );

    rh_table_bank #(
        .BUCKETS_PER_HALF(BUCKETS_PER_HALF),
        .WAYS            (WAYS),
        .OVERFLOW_CHUNKS (OVERFLOW_CHUNKS),
        .RESULT_DEPTH    (RESULT_DEPTH)
    ) u_bank (
        .clk                          (clk),
        .rst_n                        (rst_n),
        .ht_bank_index                (BANK_W'(bank)),
        .ht_bank_flush                (flush),
        .ht_bank_build                (build_mode),
        .ht_bank_probe                (probe_mode),
        .ht_bank_key1_enable          (key1_enable_q),
        .ht_bank_inner                (join_q == JOIN_INNER),
        .ht_bank_stop                 (bank_stop),
        .ht_bank_allocator_reset      (command_take && (seq_ht_cmd.op == HT_OP_CLEAR)),
        .ht_bank_clear_valid          (clearing),
        .ht_bank_clear_row            (clear_row_q),
        .ht_bank_scrub_tick           (ras_ht_scrub.request),
        .ht_bank_scrub_hold           (!cleared_q || (state_q == HT_CLEAR) || !ras_ht_scrub.enable),
        .queue_bank_valid             (queue_valid[bank]),
        .bank_queue_ready             (queue_ready[bank]),
        .queue_bank_op                (queue_op[bank]),
        .bank_retire_valid            (bank_result_valid[bank]),
        .retire_bank_ready            (bank_result_ready[bank]),
        .bank_retire_result           (bank_result[bank]),
        .bank_retire_next_valid       (bank_next_valid[bank]),
        .bank_retire_next_subarray    (bank_next_subarray[bank]),
        .walk_bank_read               (walk_read[bank]),
        .walk_bank_address            (emit_walk_address),
        .bank_walk_valid              (walk_valid[bank]),
        .bank_walk_chunk              (walk_chunk[bank]),
        .bank_ht_table_writing        (table_writing[bank]),
        .ht_bank_inject_table         (inject_table[bank]),
        .bank_ht_inject_taken_table   (inject_taken_table[bank]),
        .bank_ht_overflow_writing     (overflow_writing[bank]),
        .ht_bank_inject_overflow      (inject_overflow[bank]),
        .bank_ht_inject_taken_overflow(inject_taken_overflow[bank]),
        .bank_ht_inserted             (bank_inserted[bank]),
        .bank_ht_overflow             (bank_overflow[bank]),
        .bank_ht_busy                 (bank_busy[bank]),
        .bank_ht_scrub_busy           (bank_scrub_busy[bank]),
        .bank_ht_events               (bank_events[bank]),
        .bank_ht_parity_error         (bank_parity_error[bank])
    );

    assign walk_read[bank] = emit_walk_read && (emit_walk_bank == BANK_W'(bank));
  end

  // ==========================================================================
  // ERROR INJECTION
  // ==========================================================================
  // An injection goes to the lowest bank that writes in its cycle.
  always_comb begin
    logic table_given;
    logic overflow_given;
    table_given = 1'b0;
    overflow_given = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      inject_table[bank] = '0;
      inject_overflow[bank] = '0;
      if (table_writing[bank] && !table_given) begin
        inject_table[bank] = ras_ht_inject_table;
        table_given = 1'b1;
      end
      if (overflow_writing[bank] && !overflow_given) begin
        inject_overflow[bank] = ras_ht_inject_overflow;
        overflow_given = 1'b1;
      end
    end
  end

  assign ht_ras_inject_taken_table = |inject_taken_table;
  assign ht_ras_inject_taken_overflow = |inject_taken_overflow;

  // ==========================================================================
  // RETIREMENT AND OUTPUT
  // ==========================================================================
  logic                          retire_busy;
  logic                          group_valid;
  logic                          group_ready;
  retire_group_t                 group;
  table_event_t  [SUBARRAYS-1:0] retire_event;
  ras_event_t    [SUBARRAYS-1:0] retire_scrub_event;
  logic                          retire_parity_error;
  logic                          emit_idle;
  logic                          emit_empty;
  logic                          emit_last_pushed;
  logic          [          2:0] emit_records;
  logic                          emit_parity_error;

  rh_table_retire #(
      .BANKS       (BANKS),
      .RETIRE_DEPTH(RETIRE_DEPTH)
  ) u_retire (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ht_retire_flush       (flush || command_take),
      .ht_retire_inner       (join_q == JOIN_INNER),
      .bank_retire_valid     (bank_result_valid),
      .retire_bank_ready     (bank_result_ready),
      .bank_retire_result    (bank_result),
      .bank_retire_next_valid(bank_next_valid),
      .bank_retire_next_subarray(bank_next_subarray),
      .retire_ht_head        (retire_head),
      .retire_ht_busy        (retire_busy),
      .retire_emit_valid     (group_valid),
      .emit_retire_ready     (group_ready),
      .retire_emit_group     (group),
      .retire_ht_event       (retire_event),
      .ras_retire_scrub      (ras_ht_scrub),
      .retire_ras_scrub_event(retire_scrub_event),
      .ras_retire_inject     (ras_ht_inject_retire),
      .retire_ras_inject_taken(ht_ras_inject_taken_retire),
      .retire_ht_parity_error(retire_parity_error)
  );

  always_ff @(posedge clk) begin
    if (emit_walk_read) begin
      walk_bank_q <= emit_walk_bank;
    end
  end

  rh_table_emit u_emit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ht_emit_flush       (flush),
      .ht_emit_join        (join_q),
      .retire_emit_valid   (group_valid),
      .emit_retire_ready   (group_ready),
      .retire_emit_group   (group),
      .emit_walk_read      (emit_walk_read),
      .emit_walk_bank      (emit_walk_bank),
      .emit_walk_address   (emit_walk_address),
      .walk_emit_valid     (walk_valid[walk_bank_q]),
      .walk_emit_chunk     (walk_chunk[walk_bank_q]),
      .ht_emit_finish      (state_q == HT_FINISH),
      .emit_ht_idle        (emit_idle),
      .emit_ht_empty       (emit_empty),
      .emit_ht_last_pushed (emit_last_pushed),
      .emit_ht_records     (emit_records),
      .emit_ht_parity_error(emit_parity_error),
      .ht_wr_valid         (ht_wr_valid),
      .wr_ht_ready         (wr_ht_ready),
      .ht_wr_bytes         (ht_wr_bytes)
  );

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  logic [      63:0] rows_in;
  logic [      63:0] rows_out;
  logic [STEP_W-1:0] inserted_count;
  logic [STEP_W-1:0] rows_out_step;

  always_comb begin
    inserted_count = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      inserted_count = inserted_count + STEP_W'(bank_inserted[bank]);
    end
  end

  assign rows_out_step = build_mode ? inserted_count : STEP_W'(emit_records);

  rh_table_counter #(
      .STEP_W(LANE_COUNT_W)
  ) u_rows_in (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(command_take),
      .step ((in_take && !halt_beat) ? lane_count : '0),
      .value(rows_in)
  );

  rh_table_counter #(
      .STEP_W(STEP_W)
  ) u_rows_out (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(command_take),
      .step (rows_out_step),
      .value(rows_out)
  );

  // ==========================================================================
  // ERRORS
  // ==========================================================================
  table_event_t [SOURCES-1:0] ras_source;
  // verilator lint_off UNUSEDSIGNAL
  // Only the memory and address of the failing event are reported.
  table_event_t               fail_event;
  // verilator lint_on UNUSEDSIGNAL
  logic         [  FIFOS-1:0] parity_flags_q;  // one flag per FIFO number
  logic                       parity_error;
  logic         [CHUNK_W-1:0] parity_fifo;
  logic                       corrected_now;

  // The parity flags follow the pops, which sit at the end of the retire and
  // steering arbitration, so each one is registered before they are combined
  // for the error capture.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_flags_q <= '0;
    end else if (flush) begin
      parity_flags_q <= '0;
    end else begin
      parity_flags_q <= {
        emit_parity_error,
        retire_parity_error,
        bank_parity_error,
        queue_parity_error,
        in_parity_error
      };
    end
  end

  // Lowest FIFO number with a parity error
  always_comb begin
    parity_fifo = '0;
    for (int fifo = FIFOS - 1; fifo >= 0; fifo--) begin
      if (parity_flags_q[fifo]) begin
        parity_fifo = CHUNK_W'(fifo);
      end
    end
  end

  assign parity_error = |parity_flags_q;

  // Sources in log order: each bank's events, the retirement subarrays, parity
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = 0; port < BANK_EVENTS; port++) begin
        ras_source[bank*BANK_EVENTS+port] = bank_events[bank][port];
      end
    end
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      ras_source[BANKS*BANK_EVENTS+sub] = retire_event[sub];
    end
    ras_source[SOURCES-1] = '0;
    ras_source[SOURCES-1].valid = parity_error;
    ras_source[SOURCES-1].kind = RAS_PARITY;
    ras_source[SOURCES-1].memory = MEM_FIFO;
    ras_source[SOURCES-1].address.index = parity_fifo;
  end

  rh_table_ras #(
      .BANKS        (BANKS),
      .SOURCES      (SOURCES),
      .SCRUB_SOURCES(SUBARRAYS)
  ) u_ras (
      .clk                 (clk),
      .rst_n               (rst_n),
      .source_ras_event    (ras_source),
      .scrub_ras_event     (retire_scrub_event),
      .ht_ras_report       (ht_ras_report),
      .errors_ht_fail_event(fail_event),
      .errors_ht_corrected (corrected_now)
  );

  assign fail_now = job_active && fail_event.valid && !failed_q;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  assign drained = input_closed_q && !in_valid && !(|queue_valid) && !(|bank_busy) &&
      (retire_used == '0) && !retire_busy && emit_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= HT_IDLE;
      op_q            <= HT_OP_CLEAR;
      join_q          <= JOIN_INNER;
      key1_enable_q   <= 1'b0;
      input_closed_q  <= 1'b0;
      overflow_q      <= 1'b0;
      corrected_q     <= 1'b0;
      failed_q        <= 1'b0;
      code_q          <= CC_SUCCESS;
      error_address_q <= '0;
      clear_row_q     <= '0;
      clear_wait_q    <= '0;
      cleared_q       <= 1'b0;
      settle_q        <= '0;
    end else if (flush) begin
      state_q        <= HT_IDLE;
      input_closed_q <= 1'b0;
      overflow_q     <= 1'b0;
      failed_q       <= 1'b0;
    end else begin
      // Sticky job status
      if (job_active && corrected_now) begin
        corrected_q <= 1'b1;
      end
      if (build_mode && (|bank_overflow)) begin
        overflow_q <= 1'b1;
      end
      if (hash_ht_valid && ht_hash_ready &&
          (hash_ht_beat.last || hash_ht_beat.error || hash_ht_beat.poison)) begin
        input_closed_q <= 1'b1;
      end

      case (state_q)
        HT_IDLE: begin
          if (command_take) begin
            op_q            <= seq_ht_cmd.op;
            join_q          <= seq_ht_cmd.join_type;
            key1_enable_q   <= seq_ht_cmd.key1_enable;
            input_closed_q  <= 1'b0;
            overflow_q      <= 1'b0;
            corrected_q     <= 1'b0;
            failed_q        <= 1'b0;
            code_q          <= CC_SUCCESS;
            error_address_q <= '0;
            clear_row_q     <= '0;
            clear_wait_q    <= 4'(CLEAR_WAIT);
            case (seq_ht_cmd.op)
              HT_OP_CLEAR: state_q <= HT_CLEAR;
              HT_OP_BUILD, HT_OP_PROBE: state_q <= HT_RUN;
              default: begin
                code_q   <= CC_UNSUPPORTED;
                settle_q <= '0;
                state_q  <= HT_SETTLE;
              end
            endcase
          end
        end
        HT_CLEAR: begin
          if (!clearing) begin
            clear_wait_q <= clear_wait_q - 1'b1;
          end else begin
            clear_row_q <= clear_row_q + 1'b1;
          end
          if (clearing && (clear_row_q == CLEAR_W'(CLEAR_ROWS - 1))) begin
            cleared_q <= 1'b1;
            settle_q  <= '0;
            state_q   <= HT_SETTLE;
          end
        end
        HT_RUN, HT_FINISH, HT_DRAIN: begin
          if (fail_now) begin
            failed_q        <= 1'b1;
            code_q          <= CC_ECC_ERROR;
            error_address_q <= addr_t'({fail_event.memory, fail_event.address});
            settle_q        <= '0;
            state_q         <= HT_SETTLE;
          // A poisoned beat has no other report, so the job fails here. An
          // error beat waits for the abort, because the decoder reports it.
          end else if ((state_q == HT_RUN) && in_take && halt_beat && poison_beat) begin
            failed_q        <= 1'b1;
            code_q          <= CC_ECC_ERROR;
            error_address_q <= '0;
            settle_q        <= '0;
            state_q         <= HT_SETTLE;
          end else if ((state_q == HT_RUN) && in_take && halt_beat) begin
            state_q <= HT_HALT;
          end else if ((state_q == HT_RUN) && drained && (op_q == HT_OP_BUILD)) begin
            settle_q <= '0;
            state_q  <= HT_SETTLE;
          end else if ((state_q == HT_RUN) && drained) begin
            state_q <= HT_FINISH;
          end else if ((state_q == HT_FINISH) && emit_last_pushed) begin
            state_q <= HT_DRAIN;
          end else if ((state_q == HT_DRAIN) && emit_empty) begin
            settle_q <= '0;
            state_q  <= HT_SETTLE;
          end
        end
        HT_SETTLE: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == 2'(SETTLE_CYCLES - 1)) begin
            state_q <= HT_REPORT;
          end
        end
        HT_REPORT: begin
          state_q <= failed_q ? HT_HALT : HT_IDLE;
        end
        HT_HALT: begin
          state_q <= HT_HALT;
        end
        default: state_q <= HT_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // DONE REPORT
  // ==========================================================================
  always_comb begin
    ht_seq_done_valid = (state_q == HT_REPORT);
    ht_seq_done = '0;
    ht_seq_done.code = code_q;
    ht_seq_done.flags[FLAG_TABLE_OVERFLOW] = overflow_q;
    ht_seq_done.flags[FLAG_CORRECTED] = corrected_q;
    ht_seq_done.rows_in = rows_in;
    ht_seq_done.rows_out = rows_out;
    ht_seq_done.error_address = error_address_q;
  end

endmodule

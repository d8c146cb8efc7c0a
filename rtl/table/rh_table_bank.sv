// One hash table bank: two bucket halves, an overflow region and the insert and probe pipeline.
module rh_table_bank
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter  int unsigned BUCKETS_PER_HALF = 256,
    parameter  int unsigned WAYS             = 8,
    parameter  int unsigned OVERFLOW_CHUNKS  = 512,
    parameter  int unsigned RESULT_DEPTH     = 8,
    localparam int unsigned BUCKET_ADDR_W    = $clog2(BUCKETS_PER_HALF),
    localparam int unsigned CLEAR_W          = (BUCKET_ADDR_W > $clog2(OVERFLOW_CHUNKS)) ?
        BUCKET_ADDR_W : $clog2(OVERFLOW_CHUNKS)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic         [       BANK_W-1:0] ht_bank_index,
    input  logic                             ht_bank_flush,
    input  logic                             ht_bank_build,
    input  logic                             ht_bank_probe,
    input  logic                             ht_bank_key1_enable,
    input  logic                             ht_bank_inner,
    input  logic                             ht_bank_stop,
    input  logic                             ht_bank_allocator_reset,
    input  logic                             ht_bank_clear_valid,
    input  logic         [      CLEAR_W-1:0] ht_bank_clear_row,
    input  logic                             ht_bank_scrub_tick,
    input  logic                             ht_bank_scrub_hold,
    input  logic                             queue_bank_valid,
    output logic                             bank_queue_ready,
    input  op_t                              queue_bank_op,
    output logic                             bank_retire_valid,
    input  logic                             retire_bank_ready,
    output result_t                          bank_retire_result,
    output logic                             bank_retire_next_valid,
    output subarray_t                        bank_retire_next_subarray,
    input  logic                             walk_bank_read,
    input  logic         [      CHUNK_W-1:0] walk_bank_address,
    output logic                             bank_walk_valid,
    output chunk_t                           bank_walk_chunk,
    output logic                             bank_ht_table_writing,
    input  ras_inject_t                      ht_bank_inject_table,
    output logic                             bank_ht_inject_taken_table,
    output logic                             bank_ht_overflow_writing,
    input  ras_inject_t                      ht_bank_inject_overflow,
    output logic                             bank_ht_inject_taken_overflow,
    output logic                             bank_ht_inserted,
    output logic                             bank_ht_overflow,
    output logic                             bank_ht_busy,
    output logic                             bank_ht_scrub_busy,
    output bank_events_t                     bank_ht_events,
    output logic                             bank_ht_parity_error
);

  localparam int unsigned HALF_W = ENTRY_W * WAYS;
  localparam int unsigned CANDIDATES = 2 * WAYS;
  localparam int unsigned WAY_W = $clog2(CANDIDATES);
  localparam int unsigned USED_W = $clog2(WAYS + 1);
  localparam int unsigned CHUNK_ADDR_W = $clog2(OVERFLOW_CHUNKS);
  localparam int unsigned CREDIT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned KEY_HALF_W = 32;
  localparam int unsigned EQ_W = 4;  // key 0 low, key 0 high, key 1 low, key 1 high
  localparam int unsigned HALF_LEFT = 0;
  localparam int unsigned HALF_RIGHT = 1;
  localparam int unsigned SCRUB_W = (BUCKET_ADDR_W + 1 > CHUNK_ADDR_W) ?
      BUCKET_ADDR_W + 1 : CHUNK_ADDR_W;

  typedef entry_t [WAYS-1:0] bucket_t;

  // ==========================================================================
  // BUCKET RAMS
  // ==========================================================================
  logic        [1:0]                    bucket_req;
  logic        [1:0]                    bucket_write;
  logic        [1:0][BUCKET_ADDR_W-1:0] bucket_address;
  logic        [       HALF_W-1:0]      bucket_write_data;
  ras_inject_t [1:0]                    bucket_inject;
  logic        [1:0]                    bucket_inject_taken;
  logic        [1:0][       HALF_W-1:0] bucket_read_data;
  logic        [1:0]                    bucket_correctable;
  logic        [1:0]                    bucket_uncorrectable;

  rh_table_bucket_ram #(
      .BUCKETS_PER_HALF (BUCKETS_PER_HALF),
      .HALF_W           (HALF_W)
  ) u_buckets (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bucket_req           (bucket_req),
      .bucket_write         (bucket_write),
      .bucket_address       (bucket_address),
      .bucket_write_data    (bucket_write_data),
      .bucket_inject        (bucket_inject),
      .bucket_inject_taken  (bucket_inject_taken),
      .bucket_read_data     (bucket_read_data),
      .bucket_correctable   (bucket_correctable),
      .bucket_uncorrectable (bucket_uncorrectable)
  );

  // ==========================================================================
  // PIPELINE REGISTERS
  // ==========================================================================
  logic                                  valid_s1;
  logic                                  valid_s2;
  logic                                  valid_s3;
  logic                                  valid_s4;
  logic                                  read_s1;
  logic                                  read_s2;
  logic                                  read_s3;
  logic                                  scrub_s1;
  logic                                  scrub_s2;
  logic                                  scrub_s3;
  logic                                  scrub_s4;
  logic    [      SCRUB_W-1:0]           scrub_address_s1;
  logic    [      SCRUB_W-1:0]           scrub_address_s2;
  logic    [      SCRUB_W-1:0]           scrub_address_s3;
  logic    [      SCRUB_W-1:0]           scrub_address_s4;
  op_t                                   op_s1;
  op_t                                   op_s2;
  // verilator lint_off UNUSEDSIGNAL
  // A null probe is tracked by read_s3 from stage 3 on.
  op_t                                   op_s3;
  // verilator lint_on UNUSEDSIGNAL
  bucket_t                               half_s3;  // the half that stage 3 uses
  logic    [   CANDIDATES-1:0]           stored_s3;
  logic    [   CANDIDATES-1:0][EQ_W-1:0] equal_s3;
  logic                                  scrub_fix_s3;
  logic                                  key1_enable_q;
  logic                                  write_s4;
  logic                                  scrub_write_s4;
  logic                                  write_right_s4;
  logic    [BUCKET_ADDR_W-1:0]           write_address_s4;
  bucket_t                               write_bucket_s4;
  logic                                  result_valid_s4;
  result_t                               result_s4;
  logic                                  overflow_s4;
  append_t                               append_s4;

  // ==========================================================================
  // SCRUB REQUESTS
  // ==========================================================================
  // One scrub address covers one bucket half of a row and one overflow chunk.
  logic                     scrub_pending_q;
  logic [      SCRUB_W-1:0] scrub_address_q;
  logic                     scrub_issue;
  logic [BUCKET_ADDR_W-1:0] scrub_row;
  logic                     scrub_half;

  function automatic logic scrub_bucket_in_range(input logic [SCRUB_W-1:0] address);
    scrub_bucket_in_range = ({1'b0, address} < (SCRUB_W + 1)'(2 * BUCKETS_PER_HALF));
  endfunction

  function automatic logic scrub_chunk_in_range(input logic [SCRUB_W-1:0] address);
    scrub_chunk_in_range = ({1'b0, address} < (SCRUB_W + 1)'(OVERFLOW_CHUNKS));
  endfunction

  assign scrub_row  = scrub_address_q[BUCKET_ADDR_W-1:0];
  assign scrub_half = scrub_address_q[BUCKET_ADDR_W];

  // A tick that finds the previous request still waiting is merged with it.
  // A hold drops the request, so none is left over when scrubbing is enabled again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pending_q <= 1'b0;
      scrub_address_q <= '0;
    end else begin
      scrub_pending_q <= ht_bank_scrub_tick ||
          (scrub_pending_q && !scrub_issue && !ht_bank_scrub_hold);
      if (scrub_issue) begin
        scrub_address_q <= scrub_address_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // ISSUE
  // ==========================================================================
  logic                                  issue;
  logic                                  issue_read;
  logic                                  hazard;
  logic                                  scrub_hazard;
  logic                                  port_busy;
  logic                                  credit_ok;
  logic                                  discard;
  logic    [     CREDIT_W-1:0]           outstanding_q;
  logic                                  result_pop;
  op_t                                   issue_op;

  function automatic logic same_bucket(input logic [BUCKET_W-1:0] left,
                                       input logic [BUCKET_W-1:0] right);
    same_bucket = (queue_bank_op.left[BUCKET_ADDR_W-1:0] == left[BUCKET_ADDR_W-1:0]) ||
        (queue_bank_op.right[BUCKET_ADDR_W-1:0] == right[BUCKET_ADDR_W-1:0]);
  endfunction

  function automatic logic scrub_same_bucket(input logic [BUCKET_W-1:0] left,
                                             input logic [BUCKET_W-1:0] right);
    scrub_same_bucket = scrub_half ? (scrub_row == right[BUCKET_ADDR_W-1:0]) :
        (scrub_row == left[BUCKET_ADDR_W-1:0]);
  endfunction

  // A build operation may not read a bucket that an older one will still
  // write. The op issued four cycles ago owns both RAM ports this cycle:
  // its bucket write and its chunk write land four cycles after the read
  // and the chunk read of the same slot.
  assign hazard = ht_bank_build && ((valid_s1 && same_bucket(
      op_s1.left, op_s1.right
  )) || (valid_s2 && same_bucket(
      op_s2.left, op_s2.right
  )) || (valid_s3 && same_bucket(
      op_s3.left, op_s3.right
  )));

  // The scrub write-back must not overtake a build write to the same half
  assign scrub_hazard = ht_bank_build && ((valid_s1 && scrub_same_bucket(
      op_s1.left, op_s1.right
  )) || (valid_s2 && scrub_same_bucket(
      op_s2.left, op_s2.right
  )) || (valid_s3 && scrub_same_bucket(
      op_s3.left, op_s3.right
  )));

  assign port_busy = (ht_bank_build && valid_s4) || scrub_write_s4;
  assign credit_ok = !ht_bank_probe || (outstanding_q != CREDIT_W'(RESULT_DEPTH));
  assign discard = queue_bank_valid && ht_bank_stop;

  assign issue = queue_bank_valid && !ht_bank_stop && (ht_bank_build || ht_bank_probe) &&
      !hazard && !port_busy && credit_ok && !ht_bank_clear_valid;
  assign issue_read = issue && !queue_bank_op.null_key;
  assign bank_queue_ready = issue || discard;

  // Scrub reads take only cycles that the queue leaves empty
  assign scrub_issue = scrub_pending_q && !queue_bank_valid && !ht_bank_scrub_hold &&
      !ht_bank_clear_valid && !scrub_hazard && !port_busy;

  // Selected by the queue level rather than by issue, to keep the hazard
  // compare off the RAM address
  always_comb begin
    issue_op = queue_bank_op;
    if (!queue_bank_valid) begin
      issue_op       = '0;
      issue_op.left  = BUCKET_W'(scrub_row);
      issue_op.right = BUCKET_W'(scrub_row);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ht_bank_flush) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CREDIT_W'(issue && ht_bank_probe) - CREDIT_W'(result_pop);
    end
  end

  // ==========================================================================
  // BUCKET PORTS
  // ==========================================================================
  // The clear walks the longer of the bucket and chunk arrays
  logic bucket_clear;

  assign bucket_clear = ht_bank_clear_valid &&
      ({1'b0, ht_bank_clear_row} < (CLEAR_W + 1)'(BUCKETS_PER_HALF));

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      bucket_req[half]        = bucket_clear || issue_read || scrub_issue;
      bucket_write[half]      = bucket_clear;
      bucket_address[half]    = BUCKET_ADDR_W'(ht_bank_clear_row);
      bucket_inject[half]     = '0;
    end
    bucket_write_data = '0;

    if (!bucket_clear) begin
      bucket_address[HALF_LEFT]  = issue_op.left[BUCKET_ADDR_W-1:0];
      bucket_address[HALF_RIGHT] = issue_op.right[BUCKET_ADDR_W-1:0];
    end

    // Bucket write of the op issued four cycles ago
    if (write_s4 || scrub_write_s4) begin
      bucket_req[write_right_s4]        = 1'b1;
      bucket_write[write_right_s4]      = 1'b1;
      bucket_address[write_right_s4]    = write_address_s4;
      bucket_write_data                 = write_bucket_s4;
      bucket_inject[write_right_s4]     = ht_bank_inject_table;
    end else begin
      bucket_inject[HALF_LEFT] = ht_bank_inject_table;
    end
  end

  assign bank_ht_table_writing = write_s4 || bucket_clear;
  assign bank_ht_inject_taken_table = |bucket_inject_taken;

  // ==========================================================================
  // STAGES 1 AND 2
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      read_s1  <= 1'b0;
      read_s2  <= 1'b0;
      read_s3  <= 1'b0;
      scrub_s1 <= 1'b0;
      scrub_s2 <= 1'b0;
      scrub_s3 <= 1'b0;
    end else if (ht_bank_flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      read_s1  <= 1'b0;
      read_s2  <= 1'b0;
      read_s3  <= 1'b0;
      scrub_s1 <= 1'b0;
      scrub_s2 <= 1'b0;
      scrub_s3 <= 1'b0;
    end else begin
      valid_s1 <= issue || scrub_issue;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      read_s1  <= issue_read || scrub_issue;
      read_s2  <= read_s1;
      read_s3  <= read_s2;
      scrub_s1 <= scrub_issue;
      scrub_s2 <= scrub_s1;
      scrub_s3 <= scrub_s2;
    end
  end

  // The enable is held for a whole job, so a registered copy is early enough
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key1_enable_q <= 1'b0;
    end else begin
      key1_enable_q <= ht_bank_key1_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (issue || scrub_issue) begin
      op_s1 <= issue_op;
    end
    if (scrub_issue) begin
      scrub_address_s1 <= scrub_address_q;
    end
    if (valid_s1) begin
      op_s2 <= op_s1;
      scrub_address_s2 <= scrub_address_s1;
    end
    if (valid_s2) begin
      op_s3 <= op_s2;
      scrub_address_s3 <= scrub_address_s2;
    end
    if (valid_s3) begin
      scrub_address_s4 <= scrub_address_s3;
    end
  end

  // ==========================================================================
  // STAGE 2 HALF-WORD COMPARE
  // ==========================================================================
  bucket_t [           1:0]           bucket_s2;
  logic    [CANDIDATES-1:0][EQ_W-1:0] equal_s2;
  logic    [CANDIDATES-1:0]           stored_s2;
  logic    [CANDIDATES-1:0]           match_s2;
  logic    [    USED_W-1:0]           used_left_s2;
  logic    [    USED_W-1:0]           used_right_s2;
  logic                               right_s2;
  logic                               scrub_half_s2;
  logic                               scrub_fix_s2;

  assign bucket_s2[HALF_LEFT]  = bucket_t'(bucket_read_data[HALF_LEFT]);
  assign bucket_s2[HALF_RIGHT] = bucket_t'(bucket_read_data[HALF_RIGHT]);

  always_comb begin
    for (int way = 0; way < CANDIDATES; way++) begin
      key_t candidate0;
      key_t candidate1;
      candidate0 = bucket_s2[way/WAYS][way%WAYS].key0;
      candidate1 = bucket_s2[way/WAYS][way%WAYS].key1;
      equal_s2[way][0] = candidate0[KEY_HALF_W-1:0] == op_s2.key0[KEY_HALF_W-1:0];
      equal_s2[way][1] = candidate0[63:KEY_HALF_W] == op_s2.key0[63:KEY_HALF_W];
      equal_s2[way][2] = candidate1[KEY_HALF_W-1:0] == op_s2.key1[KEY_HALF_W-1:0];
      equal_s2[way][3] = candidate1[63:KEY_HALF_W] == op_s2.key1[63:KEY_HALF_W];
    end
  end

  // Only one half goes on to stage 3: the scrubbed half, else the half of the
  // first matching way, else the half that an insert would choose. Stage 3
  // repeats the same choice from the registered compare results.
  always_comb begin
    used_left_s2  = '0;
    used_right_s2 = '0;
    for (int way = 0; way < CANDIDATES; way++) begin
      stored_s2[way] = bucket_s2[way/WAYS][way%WAYS].meta.valid;
      match_s2[way] = stored_s2[way] && (&equal_s2[way][1:0]) &&
          ((&equal_s2[way][3:2]) || !key1_enable_q);
    end
    for (int way = 0; way < WAYS; way++) begin
      used_left_s2  = used_left_s2 + USED_W'(stored_s2[way]);
      used_right_s2 = used_right_s2 + USED_W'(stored_s2[WAYS+way]);
    end
    if (scrub_s2) begin
      right_s2 = scrub_half_s2;
    end else if (|match_s2) begin
      right_s2 = !(|match_s2[WAYS-1:0]);
    end else begin
      right_s2 = used_right_s2 < used_left_s2;
    end
  end

  // A scrubbed half is written back only when its one-bit error was corrected
  assign scrub_half_s2 = scrub_address_s2[BUCKET_ADDR_W];
  assign scrub_fix_s2 = scrub_s2 && scrub_bucket_in_range(scrub_address_s2) &&
      bucket_correctable[scrub_half_s2] && !bucket_uncorrectable[scrub_half_s2];

  always_ff @(posedge clk) begin
    if (read_s2) begin
      half_s3   <= bucket_s2[right_s2];
      stored_s3 <= stored_s2;
      for (int way = 0; way < CANDIDATES; way++) begin
        equal_s3[way][1:0] <= equal_s2[way][1:0];
        equal_s3[way][3:2] <= equal_s2[way][3:2] | {2{!key1_enable_q}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_fix_s3 <= 1'b0;
    end else if (ht_bank_flush) begin
      scrub_fix_s3 <= 1'b0;
    end else begin
      scrub_fix_s3 <= scrub_fix_s2;
    end
  end

  // ==========================================================================
  // STAGE 3 DECISION
  // ==========================================================================
  logic                 any_match;
  logic [    WAY_W-1:0] match_way;
  // verilator lint_off UNUSEDSIGNAL
  // Only the count and head of the matching way are reported.
  meta_t                match_meta;
  // verilator lint_on UNUSEDSIGNAL
  rowid_t               match_rowid;
  logic                 choose_right;
  logic                 overflow_s3;
  logic                 insert_s3;
  logic                 append_s3;
  append_t              append_next;
  bucket_t              write_bucket;
  logic                     build_s3;
  logic                     scrub_half_s3;

  assign build_s3 = valid_s3 && !scrub_s3 && ht_bank_build;
  assign scrub_half_s3 = scrub_address_s3[BUCKET_ADDR_W];

  rh_table_bank_decide #(
      .WAYS            (WAYS),
      .OVERFLOW_CHUNKS (OVERFLOW_CHUNKS)
  ) u_decide (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ht_bank_allocator_reset (ht_bank_allocator_reset),
      .read_s3                 (read_s3),
      .build_s3                (build_s3),
      .stored_s3               (stored_s3),
      .equal_s3                (equal_s3),
      .half_s3                 (half_s3),
      .op_s3                   (op_s3),
      .any_match               (any_match),
      .match_way               (match_way),
      .match_meta              (match_meta),
      .match_rowid             (match_rowid),
      .choose_right            (choose_right),
      .overflow_s3             (overflow_s3),
      .insert_s3               (insert_s3),
      .append_s3               (append_s3),
      .append_next             (append_next),
      .write_bucket            (write_bucket)
  );

  // ==========================================================================
  // STAGE 4 WRITE AND RESULT
  // ==========================================================================
  result_t result_next;

  always_comb begin
    result_next                   = '0;
    result_next.seq               = op_s3.seq;
    result_next.entry.hit         = any_match;
    result_next.entry.count       = match_meta.count;
    result_next.entry.head        = match_meta.head;
    // The retirement buffer fills in the bank from its grant
    result_next.entry.bank        = '0;
    result_next.entry.build_rowid = match_rowid;
    result_next.entry.probe_rowid = op_s3.rowid;
    if (!ht_bank_inner) begin
      result_next.entry.count = COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4        <= 1'b0;
      scrub_s4        <= 1'b0;
      write_s4        <= 1'b0;
      scrub_write_s4  <= 1'b0;
      result_valid_s4 <= 1'b0;
      overflow_s4     <= 1'b0;
      append_s4       <= '0;
    end else if (ht_bank_flush) begin
      valid_s4        <= 1'b0;
      scrub_s4        <= 1'b0;
      write_s4        <= 1'b0;
      scrub_write_s4  <= 1'b0;
      result_valid_s4 <= 1'b0;
      overflow_s4     <= 1'b0;
      append_s4       <= '0;
    end else begin
      valid_s4        <= valid_s3;
      scrub_s4        <= scrub_s3;
      write_s4        <= insert_s3 || append_s3;
      scrub_write_s4  <= scrub_fix_s3;
      result_valid_s4 <= valid_s3 && !scrub_s3 && ht_bank_probe;
      overflow_s4     <= overflow_s3;
      append_s4       <= append_next;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      if (scrub_s3) begin
        write_right_s4   <= scrub_half_s3;
        write_address_s4 <= scrub_address_s3[BUCKET_ADDR_W-1:0];
        write_bucket_s4  <= half_s3;
      end else begin
        write_right_s4 <= any_match ? match_way[WAY_W-1] : choose_right;
        write_address_s4 <= (any_match ? match_way[WAY_W-1] : choose_right) ?
            op_s3.right[BUCKET_ADDR_W-1:0] : op_s3.left[BUCKET_ADDR_W-1:0];
        write_bucket_s4 <= write_bucket;
      end
      result_s4 <= result_next;
    end
  end

  assign bank_ht_inserted = write_s4;
  assign bank_ht_overflow = overflow_s4;

  // ==========================================================================
  // RESULT QUEUE
  // ==========================================================================
  logic                              result_parity_error;
  logic                              result_push_ready;
  logic [$clog2(RESULT_DEPTH+1)-1:0] result_count;
  logic                              result_push;

  rh_table_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_result_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (ht_bank_flush),
      .push_valid  (result_valid_s4),
      .push_ready  (result_push_ready),
      .push_data   (result_s4),
      .pop_valid   (bank_retire_valid),
      .pop_ready   (retire_bank_ready),
      .pop_data    (bank_retire_result),
      .count       (result_count),
      .parity_error(result_parity_error)
  );

  assign result_pop = bank_retire_valid && retire_bank_ready;

  assign result_push = result_valid_s4 && result_push_ready;

  // ==========================================================================
  // NEXT HEAD
  // ==========================================================================
  rh_table_bank_next_head #(
      .RESULT_DEPTH (RESULT_DEPTH)
  ) u_next_head (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ht_bank_flush             (ht_bank_flush),
      .result_push               (result_push),
      .result_pop                (result_pop),
      .result_count              (result_count),
      .push_subarray             (result_s4.seq[SUBARRAY_W-1:0]),
      .bank_retire_next_valid    (bank_retire_next_valid),
      .bank_retire_next_subarray (bank_retire_next_subarray)
  );

  // ==========================================================================
  // OVERFLOW CHUNKS
  // ==========================================================================
  table_event_t chunk_event;
  logic         chunk_busy;
  logic         chunk_scrub_busy;

  rh_table_bank_chunk #(
      .OVERFLOW_CHUNKS(OVERFLOW_CHUNKS),
      .SCRUB_W        (SCRUB_W),
      .CLEAR_W        (CLEAR_W)
  ) u_chunk (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ht_bank_index              (ht_bank_index),
      .ht_bank_flush              (ht_bank_flush),
      .ht_bank_probe              (ht_bank_probe),
      .ht_bank_clear_valid        (ht_bank_clear_valid),
      .ht_bank_clear_row          (ht_bank_clear_row),
      .bank_chunk_append_s4       (append_s4),
      .bank_chunk_scrub_s4        (scrub_s4),
      .bank_chunk_scrub_address_s4(scrub_address_s4),
      .walk_bank_read             (walk_bank_read),
      .walk_bank_address          (walk_bank_address),
      .bank_walk_valid            (bank_walk_valid),
      .bank_walk_chunk            (bank_walk_chunk),
      .chunk_ht_writing           (bank_ht_overflow_writing),
      .ht_chunk_inject            (ht_bank_inject_overflow),
      .chunk_ht_inject_taken      (bank_ht_inject_taken_overflow),
      .chunk_bank_event           (chunk_event),
      .chunk_bank_busy            (chunk_busy),
      .chunk_bank_scrub_busy      (chunk_scrub_busy)
  );

  // ==========================================================================
  // ERRORS
  // ==========================================================================
  logic         [1:0] report_half;
  logic               scrub_bucket_s2;
  bank_events_t       event_next;

  // A scrub read reports only the half it scrubs
  assign scrub_bucket_s2 = scrub_bucket_in_range(scrub_address_s2);
  assign report_half[HALF_LEFT] = read_s2 && (!scrub_s2 || (scrub_bucket_s2 && !scrub_half_s2));
  assign report_half[HALF_RIGHT] = read_s2 && (!scrub_s2 || (scrub_bucket_s2 && scrub_half_s2));

  // One event per bucket half and one for the chunk RAM, so that errors
  // found together are all counted
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      event_next[half]               = '0;
      event_next[half].valid         = report_half[half] &&
          (bucket_correctable[half] || bucket_uncorrectable[half]);
      event_next[half].background    = scrub_s2;
      event_next[half].kind          = bucket_uncorrectable[half] ? RAS_UNCORRECTABLE :
          RAS_CORRECTABLE;
      event_next[half].memory        = MEM_TABLE;
      event_next[half].address.bank  = ht_bank_index;
      event_next[half].address.right = (half == HALF_RIGHT);
    end
    event_next[HALF_LEFT].address.index  = CHUNK_W'(op_s2.left[BUCKET_ADDR_W-1:0]);
    event_next[HALF_RIGHT].address.index = CHUNK_W'(op_s2.right[BUCKET_ADDR_W-1:0]);
    event_next[BANK_EVENT_CHUNK]         = chunk_event;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_ht_events <= '0;
    end else if (ht_bank_flush) begin
      bank_ht_events <= '0;
    end else begin
      bank_ht_events <= event_next;
    end
  end

  assign bank_ht_parity_error = result_parity_error;
  assign bank_ht_busy = (valid_s1 && !scrub_s1) || (valid_s2 && !scrub_s2) ||
      (valid_s3 && !scrub_s3) || (valid_s4 && !scrub_s4) || chunk_busy || bank_retire_valid ||
      (outstanding_q != '0);
  assign bank_ht_scrub_busy = scrub_s1 || scrub_s2 || scrub_s3 || scrub_s4 || chunk_scrub_busy;

endmodule

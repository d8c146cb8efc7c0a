// One hash table bank: two bucket halves, an overflow region and the insert and probe pipeline.
module rh_table_bank
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter  int unsigned BUCKETS_PER_HALF = 256,
    parameter  int unsigned WAYS             = 8,
    parameter  int unsigned OVERFLOW_CHUNKS  = 512,
    parameter  int unsigned RESULT_DEPTH     = 8,
    localparam int unsigned BUCKET_ADDR_W    = $clog2(BUCKETS_PER_HALF)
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
    input  logic         [BUCKET_ADDR_W-1:0] ht_bank_clear_row,
    input  logic                             queue_bank_valid,
    output logic                             bank_queue_ready,
    input  op_t                              queue_bank_op,
    output logic                             bank_retire_valid,
    input  logic                             retire_bank_ready,
    output result_t                          bank_retire_result,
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
    output table_event_t                     bank_ht_event,
    output logic                             bank_ht_parity_error
);

  localparam int unsigned HALF_W = ENTRY_W * WAYS;
  localparam int unsigned CANDIDATES = 2 * WAYS;
  localparam int unsigned WAY_W = $clog2(CANDIDATES);
  localparam int unsigned USED_W = $clog2(WAYS + 1);
  localparam int unsigned CHUNK_ADDR_W = $clog2(OVERFLOW_CHUNKS);
  localparam int unsigned ALLOC_W = CHUNK_ADDR_W + 1;
  localparam int unsigned CREDIT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned KEY_HALF_W = 32;
  localparam int unsigned EQ_W = 4;  // key 0 low, key 0 high, key 1 low, key 1 high
  localparam int unsigned HALF_LEFT = 0;
  localparam int unsigned HALF_RIGHT = 1;

  typedef entry_t [WAYS-1:0] bucket_t;

  typedef enum logic [1:0] {
    APPEND_NONE  = 2'd0,
    APPEND_FRESH = 2'd1,  // first row of a chunk, written without a read
    APPEND_MERGE = 2'd2   // read the tail chunk and add one row
  } append_e;

  typedef struct packed {
    append_e            kind;
    logic [FILL_W-1:0]  slot;
    logic               link;     // the chunk fills up, write the next index
    logic [CHUNK_W-1:0] address;
    logic [CHUNK_W-1:0] next;
    rowid_t             rowid;
  } append_t;

  // ==========================================================================
  // BUCKET RAMS
  // ==========================================================================
  logic        [1:0]                    bucket_req;
  logic        [1:0]                    bucket_write;
  logic        [1:0][BUCKET_ADDR_W-1:0] bucket_address;
  logic        [1:0][       HALF_W-1:0] bucket_write_data;
  ras_inject_t [1:0]                    bucket_inject;
  logic        [1:0]                    bucket_inject_taken;
  logic        [1:0]                    bucket_read_valid;
  logic        [1:0][       HALF_W-1:0] bucket_read_data;
  logic        [1:0]                    bucket_correctable;
  logic        [1:0]                    bucket_uncorrectable;

  for (genvar half = 0; half < 2; half++) begin : g_half
    rh_ram_1rw #(
        .DATA_W(HALF_W),
        .DEPTH (BUCKETS_PER_HALF),
        .MEMORY(MEM_TABLE)
    ) u_bucket_ram (
        .clk               (clk),
        .rst_n             (rst_n),
        .req               (bucket_req[half]),
        .write             (bucket_write[half]),
        .address           (bucket_address[half]),
        .write_data        (bucket_write_data[half]),
        .inject            (bucket_inject[half]),
        .inject_taken      (bucket_inject_taken[half]),
        .read_valid        (bucket_read_valid[half]),
        .read_data         (bucket_read_data[half]),
        .read_correctable  (bucket_correctable[half]),
        .read_uncorrectable(bucket_uncorrectable[half])
    );
  end

  // ==========================================================================
  // OVERFLOW RAM
  // ==========================================================================
  logic                      chunk_req;
  logic                      chunk_write;
  logic   [CHUNK_ADDR_W-1:0] chunk_address;
  chunk_t                    chunk_write_data;
  logic                      chunk_read_valid;
  chunk_t                    chunk_read_data;
  logic                      chunk_correctable;
  logic                      chunk_uncorrectable;

  rh_ram_1rw #(
      .DATA_W(CHUNK_DATA_W),
      .DEPTH (OVERFLOW_CHUNKS),
      .MEMORY(MEM_OVERFLOW)
  ) u_chunk_ram (
      .clk               (clk),
      .rst_n             (rst_n),
      .req               (chunk_req),
      .write             (chunk_write),
      .address           (chunk_address),
      .write_data        (chunk_write_data),
      .inject            (ht_bank_inject_overflow),
      .inject_taken      (bank_ht_inject_taken_overflow),
      .read_valid        (chunk_read_valid),
      .read_data         (chunk_read_data),
      .read_correctable  (chunk_correctable),
      .read_uncorrectable(chunk_uncorrectable)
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
  op_t                                   op_s1;
  op_t                                   op_s2;
  // verilator lint_off UNUSEDSIGNAL
  // A null probe is tracked by read_s3 from stage 3 on.
  op_t                                   op_s3;
  // verilator lint_on UNUSEDSIGNAL
  bucket_t [              1:0]           bucket_s3;
  logic    [   CANDIDATES-1:0][EQ_W-1:0] equal_s3;
  logic                                  write_s4;
  logic                                  write_right_s4;
  logic    [BUCKET_ADDR_W-1:0]           write_address_s4;
  bucket_t                               write_bucket_s4;
  logic                                  result_valid_s4;
  result_t                               result_s4;
  logic                                  overflow_s4;
  append_t                               append_s4;
  append_t                               append_s5;
  logic                                  chunk_write_s6;
  logic                                  chunk_write_s7;
  logic    [      CHUNK_W-1:0]           chunk_address_s6;
  logic    [      CHUNK_W-1:0]           chunk_address_s7;
  chunk_t                                chunk_s6;
  chunk_t                                chunk_s7;

  // ==========================================================================
  // ISSUE
  // ==========================================================================
  logic                                  issue;
  logic                                  issue_read;
  logic                                  hazard;
  logic                                  port_busy;
  logic                                  credit_ok;
  logic                                  discard;
  logic    [     CREDIT_W-1:0]           outstanding_q;
  logic                                  result_pop;

  function automatic logic same_bucket(input logic [BUCKET_W-1:0] left,
                                       input logic [BUCKET_W-1:0] right);
    same_bucket = (queue_bank_op.left[BUCKET_ADDR_W-1:0] == left[BUCKET_ADDR_W-1:0]) ||
        (queue_bank_op.right[BUCKET_ADDR_W-1:0] == right[BUCKET_ADDR_W-1:0]);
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
  assign port_busy = ht_bank_build && valid_s4;
  assign credit_ok = !ht_bank_probe || (outstanding_q != CREDIT_W'(RESULT_DEPTH));
  assign discard = queue_bank_valid && ht_bank_stop;

  assign issue = queue_bank_valid && !ht_bank_stop && (ht_bank_build || ht_bank_probe) &&
      !hazard && !port_busy && credit_ok && !ht_bank_clear_valid;
  assign issue_read = issue && !queue_bank_op.null_key;
  assign bank_queue_ready = issue || discard;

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
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      bucket_req[half]        = ht_bank_clear_valid || issue_read;
      bucket_write[half]      = ht_bank_clear_valid;
      bucket_address[half]    = ht_bank_clear_row;
      bucket_write_data[half] = '0;
      bucket_inject[half]     = '0;
    end

    if (!ht_bank_clear_valid) begin
      bucket_address[HALF_LEFT]  = queue_bank_op.left[BUCKET_ADDR_W-1:0];
      bucket_address[HALF_RIGHT] = queue_bank_op.right[BUCKET_ADDR_W-1:0];
    end

    // Bucket write of the op issued four cycles ago
    if (write_s4) begin
      bucket_req[write_right_s4]        = 1'b1;
      bucket_write[write_right_s4]      = 1'b1;
      bucket_address[write_right_s4]    = write_address_s4;
      bucket_write_data[write_right_s4] = write_bucket_s4;
      bucket_inject[write_right_s4]     = ht_bank_inject_table;
    end else begin
      bucket_inject[HALF_LEFT] = ht_bank_inject_table;
    end
  end

  assign bank_ht_table_writing = write_s4 || ht_bank_clear_valid;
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
    end else if (ht_bank_flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      read_s1  <= 1'b0;
      read_s2  <= 1'b0;
      read_s3  <= 1'b0;
    end else begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      read_s1  <= issue_read;
      read_s2  <= read_s1;
      read_s3  <= read_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op_s1 <= queue_bank_op;
    end
    if (valid_s1) begin
      op_s2 <= op_s1;
    end
    if (valid_s2) begin
      op_s3 <= op_s2;
    end
  end

  // ==========================================================================
  // STAGE 2 HALF-WORD COMPARE
  // ==========================================================================
  bucket_t [           1:0]           bucket_s2;
  logic    [CANDIDATES-1:0][EQ_W-1:0] equal_s2;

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

  always_ff @(posedge clk) begin
    if (read_s2) begin
      bucket_s3 <= bucket_s2;
      equal_s3  <= equal_s2;
    end
  end

  // ==========================================================================
  // STAGE 3 DECISION
  // ==========================================================================
  logic    [CANDIDATES-1:0] way_valid;
  logic    [CANDIDATES-1:0] way_match;
  logic                     any_match;
  logic    [     WAY_W-1:0] match_way;
  // verilator lint_off UNUSEDSIGNAL
  // The valid bit and reserved field of the matching way are not needed.
  meta_t                    match_meta;
  // verilator lint_on UNUSEDSIGNAL
  rowid_t                   match_rowid;
  logic    [    USED_W-1:0] used_left;
  logic    [    USED_W-1:0] used_right;
  logic                     choose_right;
  logic    [     WAY_W-2:0] free_way;
  logic                     bucket_full;
  logic                     has_chain;
  logic                     need_alloc;
  logic                     alloc_fail;
  logic    [   ALLOC_W-1:0] allocated_q;
  logic                     build_s3;
  logic                     overflow_s3;
  logic                     insert_s3;
  logic                     append_s3;
  append_t                  append_next;
  entry_t                   new_entry;
  bucket_t                  write_bucket;

  assign build_s3 = valid_s3 && ht_bank_build;

  always_comb begin
    any_match  = 1'b0;
    match_way  = '0;
    used_left  = '0;
    used_right = '0;
    for (int way = CANDIDATES - 1; way >= 0; way--) begin
      way_valid[way] = read_s3 && bucket_s3[way/WAYS][way%WAYS].meta.valid;
      way_match[way] = way_valid[way] && (&equal_s3[way][1:0]) &&
          (!ht_bank_key1_enable || (&equal_s3[way][3:2]));
      if (way_match[way]) begin
        any_match = 1'b1;
        match_way = WAY_W'(way);
      end
    end
    for (int way = 0; way < WAYS; way++) begin
      used_left  = used_left + USED_W'(way_valid[way]);
      used_right = used_right + USED_W'(way_valid[WAYS+way]);
    end
  end

  assign match_meta   = bucket_s3[match_way[WAY_W-1]][match_way[WAY_W-2:0]].meta;
  assign match_rowid  = bucket_s3[match_way[WAY_W-1]][match_way[WAY_W-2:0]].rowid;
  assign choose_right = (used_right < used_left);
  assign bucket_full  = choose_right ? (used_right == USED_W'(WAYS)) : (used_left == USED_W'(WAYS));

  // First free way of the chosen half
  always_comb begin
    free_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (!way_valid[choose_right?(WAYS+way) : way]) begin
        free_way = (WAY_W - 1)'(way);
      end
    end
  end

  // A chain is linked one chunk ahead: the row that fills a chunk also takes
  // the next one, so the tail always has room and an append never needs two
  // chunk writes.
  assign has_chain   = (match_meta.count != COUNT_W'(1));
  assign need_alloc  = !has_chain || (match_meta.fill == FILL_W'(CHUNK_ROWS - 1));
  assign alloc_fail  = need_alloc && (allocated_q == ALLOC_W'(OVERFLOW_CHUNKS));
  assign overflow_s3 = build_s3 && (any_match ? alloc_fail : bucket_full);
  assign append_s3   = build_s3 && any_match && !alloc_fail;
  assign insert_s3   = build_s3 && !any_match && !bucket_full;

  always_comb begin
    append_next         = '0;
    append_next.rowid   = op_s3.rowid;
    append_next.slot    = match_meta.fill;
    append_next.address = match_meta.tail;
    append_next.next    = CHUNK_W'(allocated_q);
    if (append_s3) begin
      if (!has_chain) begin
        append_next.kind    = APPEND_FRESH;
        append_next.address = CHUNK_W'(allocated_q);
      end else if (match_meta.fill == '0) begin
        append_next.kind = APPEND_FRESH;
      end else begin
        append_next.kind = APPEND_MERGE;
        append_next.link = (match_meta.fill == FILL_W'(CHUNK_ROWS - 1));
      end
    end
  end

  always_comb begin
    new_entry            = '0;
    new_entry.key0       = op_s3.key0;
    new_entry.key1       = op_s3.key1;
    new_entry.rowid      = op_s3.rowid;
    new_entry.meta.valid = 1'b1;
    new_entry.meta.count = COUNT_W'(1);
  end

  // Updated half
  always_comb begin
    write_bucket = any_match ? bucket_s3[match_way[WAY_W-1]] : bucket_s3[choose_right];
    for (int way = 0; way < WAYS; way++) begin
      if (any_match && (match_way[WAY_W-2:0] == (WAY_W - 1)'(way))) begin
        write_bucket[way].meta.count = match_meta.count + 1'b1;
        if (!has_chain) begin
          write_bucket[way].meta.head = CHUNK_W'(allocated_q);
          write_bucket[way].meta.tail = CHUNK_W'(allocated_q);
          write_bucket[way].meta.fill = FILL_W'(1);
        end else if (match_meta.fill == FILL_W'(CHUNK_ROWS - 1)) begin
          write_bucket[way].meta.tail = CHUNK_W'(allocated_q);
          write_bucket[way].meta.fill = '0;
        end else begin
          write_bucket[way].meta.fill = match_meta.fill + 1'b1;
        end
      end else if (!any_match && (free_way == (WAY_W - 1)'(way))) begin
        write_bucket[way] = new_entry;
      end
    end
  end

  // Chunk allocator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else if (ht_bank_allocator_reset) begin
      allocated_q <= '0;
    end else if (append_s3 && need_alloc) begin
      allocated_q <= allocated_q + 1'b1;
    end
  end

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
    result_next.entry.bank        = ht_bank_index;
    result_next.entry.build_rowid = match_rowid;
    result_next.entry.probe_rowid = op_s3.rowid;
    if (!ht_bank_inner) begin
      result_next.entry.count = COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4        <= 1'b0;
      write_s4        <= 1'b0;
      result_valid_s4 <= 1'b0;
      overflow_s4     <= 1'b0;
      append_s4       <= '0;
      append_s5       <= '0;
      chunk_write_s6  <= 1'b0;
      chunk_write_s7  <= 1'b0;
    end else if (ht_bank_flush) begin
      valid_s4        <= 1'b0;
      write_s4        <= 1'b0;
      result_valid_s4 <= 1'b0;
      overflow_s4     <= 1'b0;
      append_s4       <= '0;
      append_s5       <= '0;
      chunk_write_s6  <= 1'b0;
      chunk_write_s7  <= 1'b0;
    end else begin
      valid_s4        <= valid_s3;
      write_s4        <= insert_s3 || append_s3;
      result_valid_s4 <= valid_s3 && ht_bank_probe;
      overflow_s4     <= overflow_s3;
      append_s4       <= append_next;
      append_s5       <= append_s4;
      chunk_write_s6  <= (append_s5.kind != APPEND_NONE);
      chunk_write_s7  <= chunk_write_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      write_right_s4 <= any_match ? match_way[WAY_W-1] : choose_right;
      write_address_s4 <= (any_match ? match_way[WAY_W-1] : choose_right) ?
          op_s3.right[BUCKET_ADDR_W-1:0] : op_s3.left[BUCKET_ADDR_W-1:0];
      write_bucket_s4 <= write_bucket;
      result_s4 <= result_next;
    end
  end

  assign bank_ht_inserted = write_s4;
  assign bank_ht_overflow = overflow_s4;

  // ==========================================================================
  // RESULT QUEUE
  // ==========================================================================
  logic                              result_parity_error;
  // verilator lint_off UNUSEDSIGNAL
  // Issue credits keep the queue from filling, so its ready and count are
  // left to the checker.
  logic                              result_push_ready;
  logic [$clog2(RESULT_DEPTH+1)-1:0] result_count;
  // verilator lint_on UNUSEDSIGNAL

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

  // ==========================================================================
  // CHUNK APPEND
  // ==========================================================================
  // The merge read is issued from stage 3 and its write from stage 7, the
  // same four-cycle spacing as the bucket read and write.
  logic chunk_merge_read;

  assign chunk_merge_read = (append_next.kind == APPEND_MERGE);

  chunk_t chunk_merged;

  // The tail chunk read returns in stage 5, so the row is merged there.
  always_comb begin
    chunk_merged = chunk_read_data;
    if (append_s5.kind == APPEND_FRESH) begin
      chunk_merged = '0;
    end
    chunk_merged.rowids[append_s5.slot] = append_s5.rowid;
    if (append_s5.link) begin
      chunk_merged.next = append_s5.next;
    end
  end

  always_ff @(posedge clk) begin
    if (append_s5.kind != APPEND_NONE) begin
      chunk_s6         <= chunk_merged;
      chunk_address_s6 <= append_s5.address;
    end
    if (chunk_write_s6) begin
      chunk_s7         <= chunk_s6;
      chunk_address_s7 <= chunk_address_s6;
    end
  end

  always_comb begin
    chunk_req        = 1'b0;
    chunk_write      = 1'b0;
    chunk_address    = CHUNK_ADDR_W'(append_next.address);
    chunk_write_data = chunk_s7;
    if (chunk_write_s7) begin
      chunk_req     = 1'b1;
      chunk_write   = 1'b1;
      chunk_address = CHUNK_ADDR_W'(chunk_address_s7);
    end else if (chunk_merge_read) begin
      chunk_req = 1'b1;
    end else if (ht_bank_probe && walk_bank_read) begin
      chunk_req     = 1'b1;
      chunk_address = CHUNK_ADDR_W'(walk_bank_address);
    end
  end

  assign bank_ht_overflow_writing = chunk_write_s7;
  assign bank_walk_valid = chunk_read_valid && ht_bank_probe;
  assign bank_walk_chunk = chunk_read_data;

  // ==========================================================================
  // ERRORS
  // ==========================================================================
  logic         [1:0][CHUNK_W-1:0] chunk_read_address_q;
  logic         [1:0]              chunk_read_q;
  logic                            chunk_error;
  logic         [1:0]              bucket_error;
  table_event_t                    event_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_read_q <= '0;
    end else if (ht_bank_flush) begin
      chunk_read_q <= '0;
    end else begin
      chunk_read_q <= {chunk_read_q[0], chunk_req && !chunk_write};
    end
  end

  always_ff @(posedge clk) begin
    chunk_read_address_q <= {chunk_read_address_q[0], CHUNK_W'(chunk_address)};
  end

  assign bucket_error[HALF_LEFT] = read_s2 && (bucket_correctable[HALF_LEFT] ||
      bucket_uncorrectable[HALF_LEFT]);
  assign bucket_error[HALF_RIGHT] = read_s2 && (bucket_correctable[HALF_RIGHT] ||
      bucket_uncorrectable[HALF_RIGHT]);
  assign chunk_error = chunk_read_q[1] && (chunk_correctable || chunk_uncorrectable);

  // One event a cycle, uncorrectable first
  always_comb begin
    event_next              = '0;
    event_next.address.bank = ht_bank_index;
    if (read_s2 && bucket_uncorrectable[HALF_LEFT]) begin
      event_next.valid         = 1'b1;
      event_next.kind          = RAS_UNCORRECTABLE;
      event_next.memory        = MEM_TABLE;
      event_next.address.index = CHUNK_W'(op_s2.left[BUCKET_ADDR_W-1:0]);
    end else if (read_s2 && bucket_uncorrectable[HALF_RIGHT]) begin
      event_next.valid         = 1'b1;
      event_next.kind          = RAS_UNCORRECTABLE;
      event_next.memory        = MEM_TABLE;
      event_next.address.right = 1'b1;
      event_next.address.index = CHUNK_W'(op_s2.right[BUCKET_ADDR_W-1:0]);
    end else if (chunk_read_q[1] && chunk_uncorrectable) begin
      event_next.valid         = 1'b1;
      event_next.kind          = RAS_UNCORRECTABLE;
      event_next.memory        = MEM_OVERFLOW;
      event_next.address.index = chunk_read_address_q[1];
    end else if (bucket_error[HALF_LEFT]) begin
      event_next.valid         = 1'b1;
      event_next.kind          = RAS_CORRECTABLE;
      event_next.memory        = MEM_TABLE;
      event_next.address.index = CHUNK_W'(op_s2.left[BUCKET_ADDR_W-1:0]);
    end else if (bucket_error[HALF_RIGHT]) begin
      event_next.valid         = 1'b1;
      event_next.kind          = RAS_CORRECTABLE;
      event_next.memory        = MEM_TABLE;
      event_next.address.right = 1'b1;
      event_next.address.index = CHUNK_W'(op_s2.right[BUCKET_ADDR_W-1:0]);
    end else if (chunk_error) begin
      event_next.valid         = 1'b1;
      event_next.kind          = RAS_CORRECTABLE;
      event_next.memory        = MEM_OVERFLOW;
      event_next.address.index = chunk_read_address_q[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_ht_event <= '0;
    end else if (ht_bank_flush) begin
      bank_ht_event <= '0;
    end else begin
      bank_ht_event <= event_next;
    end
  end

  assign bank_ht_parity_error = result_parity_error;
  assign bank_ht_busy = valid_s1 || valid_s2 || valid_s3 || valid_s4 ||
      (append_s5.kind != APPEND_NONE) || chunk_write_s6 || chunk_write_s7 || bank_retire_valid || (outstanding_q != '0);

  // Bucket data of stage 2 is captured only on a read; the rest is unused.
  logic unused_bucket;
  assign unused_bucket = ^bucket_read_valid;

endmodule

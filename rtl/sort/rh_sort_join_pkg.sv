// Record format and split key compare of the merge-join stage.
package rh_sort_join_pkg;

  import rh_pkg::*;

  // ==========================================================================
  // KEYS
  // ==========================================================================
  // Present bits and values of both key columns, key 1 zeroed without
  // key1_enable, so an unsigned compare follows the sort order.
  localparam int unsigned JOIN_KEY_W = 2 * ($bits(key_t) + 1);
  localparam int unsigned KEY_CHUNK_W = 26;
  localparam int unsigned KEY_CHUNKS = JOIN_KEY_W / KEY_CHUNK_W;

  localparam int unsigned ROWID_CHUNK_W = 32;
  localparam int unsigned ROWID_CHUNKS = $bits(rowid_t) / ROWID_CHUNK_W;

  typedef logic [JOIN_KEY_W-1:0] join_key_t;

  // One record of a side as the join core sees it
  typedef struct packed {
    logic      stream_end;  // no record, the side is finished
    logic      null_key;    // never matches
    logic      continues;   // same key group as the record before it
    join_key_t key;
    rowid_t    rowid;
  } join_rec_t;

  // First compare stage: per-chunk results
  typedef struct packed {
    logic                  valid;
    logic [KEY_CHUNKS-1:0] less;
    logic [KEY_CHUNKS-1:0] equal;
  } key_partial_t;

  // One inner result, or the probe row identifier alone
  typedef struct packed {
    rowid_t build_rowid;
    rowid_t probe_rowid;
  } join_result_t;

  // ==========================================================================
  // QUEUE PARITY
  // ==========================================================================
  // Sort unit FIFO numbers of the join's queues, logged with MEMORY 5
  localparam int unsigned JOIN_FIFO_BASE = 32;

  typedef enum logic [2:0] {
    JOIN_FIFO_A_BEATS  = 3'd0,
    JOIN_FIFO_B_BEATS  = 3'd1,
    JOIN_FIFO_A_WINDOW = 3'd2,
    JOIN_FIFO_B_WINDOW = 3'd3,
    JOIN_FIFO_RESULTS  = 3'd4
  } join_fifo_e;

  localparam int unsigned JOIN_FIFOS = 5;

  // ==========================================================================
  // FUNCTIONS
  // ==========================================================================
  function automatic join_key_t join_key(input logic key0_present, input key_t key0,
                                         input logic key1_present, input key_t key1,
                                         input logic key1_enable);
    return {key0_present, key0, key1_present && key1_enable, key1 & {$bits(key_t) {key1_enable}}};
  endfunction

  function automatic logic join_null(input logic key0_present, input logic key1_present,
                                     input logic key1_enable);
    return !key0_present || (key1_enable && !key1_present);
  endfunction

  function automatic logic [KEY_CHUNKS-1:0] equal_chunks(input join_key_t left,
                                                         input join_key_t right);
    logic [KEY_CHUNKS-1:0] equal;
    for (int unsigned chunk = 0; chunk < KEY_CHUNKS; chunk++) begin
      equal[chunk] = left[chunk*KEY_CHUNK_W+:KEY_CHUNK_W] == right[chunk*KEY_CHUNK_W+:KEY_CHUNK_W];
    end
    return equal;
  endfunction

  function automatic key_partial_t compare_chunks(input join_key_t left, input join_key_t right,
                                                  input logic valid);
    key_partial_t partial;
    partial.valid = valid;
    partial.equal = equal_chunks(left, right);
    for (int unsigned chunk = 0; chunk < KEY_CHUNKS; chunk++) begin
      partial.less[chunk] = left[chunk*KEY_CHUNK_W+:KEY_CHUNK_W] <
          right[chunk*KEY_CHUNK_W+:KEY_CHUNK_W];
    end
    return partial;
  endfunction

  // Second compare stage: the most significant unequal chunk decides
  function automatic logic partial_less(input logic [KEY_CHUNKS-1:0] chunk_less,
                                        input logic [KEY_CHUNKS-1:0] chunk_equal);
    logic less;
    less = 1'b0;
    for (int unsigned chunk = 0; chunk < KEY_CHUNKS; chunk++) begin
      less = chunk_less[chunk] || (chunk_equal[chunk] && less);
    end
    return less;
  endfunction

endpackage

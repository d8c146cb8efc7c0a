// Entry, chunk and pipeline formats of the hash table.
package rh_table_pkg;

  import rh_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned LANES = HASH_LANES;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned BANK_W = HASH_BANK_W;
  localparam int unsigned BUCKET_W = HASH_BUCKET_W;  // up to 256 buckets per half
  localparam int unsigned CHUNK_W = 9;  // up to 512 chunks per bank
  localparam int unsigned COUNT_W = 12;  // entry plus up to 2,048 chained rows
  localparam int unsigned FILL_W = 2;
  localparam int unsigned SEQ_W = 8;  // retirement index plus wrap bit, up to 128 entries
  localparam int unsigned CHUNK_ROWS = 4;
  localparam int unsigned SUBARRAYS = 8;  // retirement buffer interleave
  localparam int unsigned SUBARRAY_W = 3;
  localparam int unsigned RAS_ADDRESS_W = 24;

  // ==========================================================================
  // BUCKET ENTRY (32 bytes, key 0 in word 0)
  // ==========================================================================
  typedef struct packed {
    logic [WORD_W-3-COUNT_W-2*CHUNK_W-FILL_W:0] reserved;
    logic                                       closed;    // tail chunk full, region used up
    logic [FILL_W-1:0]                          fill;      // rows in the tail chunk
    logic [CHUNK_W-1:0]                         tail;
    logic [CHUNK_W-1:0]                         head;
    logic [COUNT_W-1:0]                         count;     // rows with this key
    logic                                       valid;
  } meta_t;

  typedef struct packed {
    meta_t  meta;
    rowid_t rowid;
    key_t   key1;
    key_t   key0;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // ==========================================================================
  // OVERFLOW CHUNK (four row identifiers, then the next index)
  // ==========================================================================
  typedef struct packed {
    logic [WORD_W-CHUNK_W-1:0] reserved;
    logic [CHUNK_W-1:0]        next;
    rowid_t [CHUNK_ROWS-1:0]   rowids;
  } chunk_t;

  localparam int unsigned CHUNK_DATA_W = $bits(chunk_t);

  // ==========================================================================
  // CHUNK APPEND
  // ==========================================================================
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
  // BANK OPERATION AND RESULT
  // ==========================================================================
  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic                null_key;  // probe row that can never match
    logic [BUCKET_W-1:0] right;
    logic [BUCKET_W-1:0] left;
    rowid_t              rowid;
    key_t                key1;
    key_t                key0;
  } op_t;

  typedef struct packed {
    logic               hit;
    logic [COUNT_W-1:0] count;
    logic [CHUNK_W-1:0] head;
    logic [BANK_W-1:0]  bank;
    rowid_t             build_rowid;
    rowid_t             probe_rowid;
  } retire_entry_t;

  localparam int unsigned RETIRE_ENTRY_W = $bits(retire_entry_t);
  localparam int unsigned RETIRE_WORD_W = ((RETIRE_ENTRY_W + WORD_W - 1) / WORD_W) * WORD_W;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    retire_entry_t    entry;
  } result_t;

  typedef logic [SUBARRAY_W-1:0] subarray_t;  // retirement subarray, the low bits of seq

  typedef struct packed {
    logic [LANES-1:0]          lane_valid;
    retire_entry_t [LANES-1:0] lanes;
  } retire_group_t;

  // ==========================================================================
  // ERROR ADDRESS
  // ==========================================================================
  // Error addresses name the bank, the half (0 for chunks and the retirement
  // buffer) and the bucket, chunk or retirement index.
  typedef struct packed {
    logic [RAS_ADDRESS_W-BANK_W-CHUNK_W-2:0] reserved;
    logic [BANK_W-1:0]                       bank;
    logic                                    right;
    logic [CHUNK_W-1:0]                      index;
  } ras_address_t;

  typedef struct packed {
    logic         valid;
    logic         background;  // found by the scrubber, not by a job
    ras_kind_e    kind;
    mem_e         memory;
    ras_address_t address;
  } table_event_t;

  // Events of one bank: left bucket half, right bucket half, overflow chunk
  localparam int unsigned BANK_EVENTS = 3;
  localparam int unsigned BANK_EVENT_CHUNK = 2;

  typedef table_event_t [BANK_EVENTS-1:0] bank_events_t;

endpackage

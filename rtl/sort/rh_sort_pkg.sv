// Run buffer, layout and pass types of the sort unit.
package rh_sort_pkg;

  import rh_pkg::*;

  // ==========================================================================
  // RUN BUFFER
  // ==========================================================================
  localparam int unsigned CHUNKS = 256;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned CHUNKS_W = $clog2(CHUNKS + 1);  // a count of chunks
  localparam int unsigned CHUNK_LINES = 32;  // 2 KB, one burst
  localparam int unsigned CHUNK_LINE_W = $clog2(CHUNK_LINES);
  localparam int unsigned CHUNK_COUNT_W = CHUNK_LINE_W + 1;
  localparam int unsigned OWN_CHUNKS = 2;  // per leaf, never lent
  localparam int unsigned HELD_W = CHUNKS_W;
  localparam int unsigned FLIGHT_LIMIT = 32;  // leaf commands granted and not yet returned
  localparam int unsigned SLICES = 16;
  localparam int unsigned SLICE_W = $clog2(SLICES);
  localparam int unsigned SLICE_LINES = CHUNKS / SLICES * CHUNK_LINES;
  localparam int unsigned SLICE_ADDR_W = $clog2(SLICE_LINES);
  localparam int unsigned LEAF_LINES = CHUNKS * CHUNK_LINES;
  localparam int unsigned LEAF_COUNT_W = $clog2(LEAF_LINES) + 1;
  localparam int unsigned LEAF_W = $clog2(NUM_LEAVES);
  localparam int unsigned GROUP_DISTANCE_W = 4;  // output groups a leaf reads ahead, modulo 16
  localparam int unsigned SIDE_W = 64;  // side word beside every buffer line
  localparam int unsigned BUFFER_W = AXI_DATA_W + SIDE_W;
  localparam int unsigned SIDE_POISON = 0;  // side word bit: the line is poisoned

  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [CHUNK_COUNT_W-1:0] chunk_count_t;
  typedef logic [HELD_W-1:0] held_t;
  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [SLICE_ADDR_W-1:0] slice_addr_t;
  typedef logic [LEAF_COUNT_W-1:0] leaf_count_t;
  typedef logic [LEAF_W-1:0] leaf_t;
  typedef logic [GROUP_DISTANCE_W-1:0] group_distance_t;

  // Sort fields of the last whole record that a leaf has received
  typedef struct packed {
    logic [63:0] key0;
    logic [63:0] key1;   // 0 for 16-byte records
    logic [63:0] rowid;
  } last_key_t;

  // A chunk request of a leaf, kept beside the chunk while a list holds it
  typedef struct packed {
    chunk_count_t lines;      // lines of its burst; a run formation group is sized by its writes
    logic         flag;       // holds a flag line
    logic         run_first;  // first command of a run
    logic         key_first;  // first record lines of a run
  } chunk_request_t;

  // FIFO numbers of the record queues, logged with MEMORY 5
  localparam int unsigned SORT_QUEUES = 32;
  localparam int unsigned QUEUE_DRAIN_RUNS = 0;  // one per leaf
  localparam int unsigned QUEUE_BITONIC_GROUPS = 16;
  localparam int unsigned QUEUE_BITONIC_OUT = 17;
  localparam int unsigned QUEUE_RECORD_IN = 18;
  localparam int unsigned QUEUE_WRITER = 19;
  localparam int unsigned QUEUE_DRAIN_HOLDS = 20;  // every leaf
  localparam int unsigned QUEUE_BITONIC_HOLDS = 21;
  localparam int unsigned QUEUE_BITONIC_UPPER = 22;
  localparam int unsigned QUEUE_WRITER_BEAT = 23;
  localparam int unsigned QUEUE_WRITER_PACKER = 24;
  localparam int unsigned QUEUE_FILL_PACKER = 25;

  // ==========================================================================
  // RECORDS IN MEMORY
  // ==========================================================================
  localparam int unsigned WORD_W = 64;
  localparam int unsigned LINE_WORDS = AXI_DATA_W / WORD_W;
  localparam int unsigned BEAT_WORDS = SORT_LANES * 3;  // four 24-byte records
  localparam int unsigned BLOCK_RECORDS = SORT_BLOCK;
  localparam int unsigned BLOCK_W = $clog2(BLOCK_RECORDS);
  localparam int unsigned BLOCK_SLOT_W = BLOCK_W + 1;  // 0 to 256
  localparam int unsigned NULL_FLAG_W = 2;  // key 0 null, key 1 null
  localparam int unsigned GROUP_FLAG_W = 3;  // key 0 null, key 1 null, poison
  localparam int unsigned LINES_16 = BLOCK_RECORDS * RECORD1_BYTES / LINE_BYTES;  // 64
  localparam int unsigned LINES_24 = BLOCK_RECORDS * RECORD2_BYTES / LINE_BYTES;  // 96
  localparam int unsigned BLOCK_LINE_W = 7;
  localparam int unsigned CMD_MAX_LINES = MAX_BURST_BEATS;
  localparam int unsigned CMD_LINE_W = $clog2(CMD_MAX_LINES + 1);

  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned COUNT_W = 48;  // records of one side
  localparam int unsigned BLOCKS_W = COUNT_W - BLOCK_W;
  localparam int unsigned RUN_LOG_W = 6;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BLOCKS_W-1:0] blocks_t;
  typedef logic [BLOCK_SLOT_W-1:0] block_slot_t;
  typedef logic [BLOCK_LINE_W-1:0] block_line_t;
  typedef logic [63:0] word_t;

  // Where a pass reads or writes. Blocks of 256 records are each followed by
  // a flag line of 2 bits per record (key 0 null, key 1 null); the split
  // layout keeps the flag lines in a separate area so that output 0 can hold
  // an intermediate pass with nothing but records.
  typedef enum logic [1:0] {
    LAYOUT_BLOCKS = 2'd0,
    LAYOUT_SPLIT  = 2'd1,
    LAYOUT_FINAL  = 2'd2,  // output 0 records, null array in output 2
    LAYOUT_JOIN   = 2'd3   // join output bytes in output 0
  } layout_e;

  typedef struct packed {
    layout_e     layout;
    line_addr_t  record_line;
    line_addr_t  flag_line;        // split flag lines or the null array
    logic [63:0] record_capacity;  // bytes
    logic [63:0] flag_capacity;    // bytes, 0 when stream 1 is not used
  } store_t;

  // ==========================================================================
  // LEAF RUNS
  // ==========================================================================
  // A run as a leaf reads it from memory
  typedef struct packed {
    logic               empty;
    line_addr_t         block_line;    // first line of the first block
    line_addr_t         flag_line;     // split layout: flag line of the first block
    blocks_t            blocks;        // at least 1 unless empty
    block_slot_t        last_records;  // records in the last block, 1 to 256
    logic [BLOCK_W-1:0] skip;          // records dropped at the start of the first block
    logic               limited;       // stop reading ahead at the stop line
    blocks_t            stop_blocks;   // blocks left, the stop block included, when it is reached
    block_line_t        stop_lines;    // record lines of the stop block to read
  } leaf_run_t;

  // A run as a leaf drain unpacks it
  typedef struct packed {
    logic empty;
    logic group;  // run formation group with its flags inline
    blocks_t blocks;
    block_slot_t last_records;
    logic [BLOCK_W-1:0] skip;
    logic [SORT_GROUP-1:0][GROUP_FLAG_W-1:0] group_flags;
  } drain_run_t;

  // Pass constants shared by the leaves
  typedef struct packed {
    logic        wide;          // 24-byte records
    logic        split;         // source flag lines in a separate area
    block_line_t block_stride;  // lines from one block to the next
  } leaf_config_t;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  // Record lines of a block holding this many records
  function automatic block_line_t record_lines(input logic wide, input block_slot_t records);
    logic [BLOCK_SLOT_W+2:0] scaled;
    if (wide) begin
      scaled = ({2'b00, records} << 1) + {2'b00, records} + (BLOCK_SLOT_W + 3)'(7);
      return block_line_t'(scaled >> 3);
    end
    scaled = {2'b00, records} + (BLOCK_SLOT_W + 3)'(3);
    return block_line_t'(scaled >> 2);
  endfunction

  // Lines of a first block that hold only skipped records, in whole groups of
  // eight records so that a wide record never begins in a line left out
  function automatic block_line_t skip_lines(input logic wide, input logic [BLOCK_W-1:0] skip);
    block_line_t groups;
    groups = block_line_t'(skip >> 3);
    return wide ? (groups << 1) + groups : groups << 1;
  endfunction

  function automatic sort_rec_t record_from_words(
      input word_t key0, input word_t key1, input word_t rowid, input logic [NULL_FLAG_W-1:0] nulls,
      input logic wide, input logic poison, input logic side);
    sort_rec_t record;
    record.key.key0_present = !nulls[0];
    record.key.key0 = key0;
    record.key.key1_present = wide && !nulls[1];
    record.key.key1 = wide ? key1 : '0;
    record.key.rowid = rowid;
    record.side = side;
    record.run_last = 1'b0;
    record.poison = poison;
    return record;
  endfunction

endpackage

// Sizes and internal formats of the partitioner.
package rh_partition_pkg;

  import rh_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned LANES = HASH_LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned RANK_W = $clog2(LANES);
  localparam int unsigned PART_W = 8;  // partition index, up to fan-out 256
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned LINE_WORDS = LINE_BYTES / WORD_BYTES;
  localparam int unsigned BUFFER_WORDS = 2 * LINE_WORDS;  // 128-byte buffer per partition
  localparam int unsigned SLOT_W = $clog2(BUFFER_WORDS);
  localparam int unsigned WORD_INDEX_W = $clog2(LINE_WORDS);
  localparam int unsigned RECORD_WORDS = 3;  // at most, two keys and a row identifier
  localparam int unsigned BANKS = 2 * BUFFER_WORDS;  // word slot and partition bit 0
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned COUNT_W = 44;  // rows; more can never fit a 48-bit address space
  localparam int unsigned OFFSET_W = 50;  // bytes of output 0
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned NULL_W = 2;  // null flags of one record
  localparam int unsigned RAS_ADDRESS_W = 24;

  typedef logic [PART_W-1:0] part_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [WORD_W-1:0] word_t;

  // ==========================================================================
  // PREFIX RESULT FOR ONE PARTITION
  // ==========================================================================
  typedef struct packed {
    logic [PART_W:0]     index;        // 0 to fan-out, the last one holds the totals
    logic                last;
    logic [COUNT_W-1:0]  start_rows;
    logic [OFFSET_W-1:0] start_bytes;
    line_addr_t          data_line;    // output 0 line of the first record
    line_addr_t          null_line;    // output 2 line of the first null byte
    logic [SLOT_W-1:0]   data_slot;    // buffer word of the first record
  } part_init_t;

  // ==========================================================================
  // WRITE-COMBINING BUFFER
  // ==========================================================================
  // A buffer line to write out: words first to last of one half of a
  // partition's buffer.
  typedef struct packed {
    part_t                   partition;
    logic                    half;
    logic [WORD_INDEX_W-1:0] first;
    logic [WORD_INDEX_W-1:0] last;
    logic                    advance;    // the line is complete, move to the next one
  } flush_req_t;

  // One record on its way into the buffer
  typedef struct packed {
    part_t                               partition;
    logic [SLOT_W-1:0]                   slot;       // buffer word of its first word
    logic [RECORD_WORDS-1:0][WORD_W-1:0] words;      // key 0, then key 1 or the row identifier
  } record_t;

  // ==========================================================================
  // NULL ARRAY
  // ==========================================================================
  typedef struct packed {
    part_t                             partition;
    logic [WORD_INDEX_W-1:0]           word;       // word of the partition's null line
    logic [WORD_BYTES-1:0][NULL_W-1:0] flags;      // one entry per record
    logic                              write;      // store the word
    logic                              flush;      // then write the line out
    logic [LINE_OFFSET_W-1:0]          last;       // last byte of the line
    logic                              advance;
  } null_op_t;

  // One output line with byte strobes
  typedef struct packed {
    line_addr_t line;
    line_t      data;
    strb_t      strobe;
  } part_line_t;

  // ==========================================================================
  // ERRORS
  // ==========================================================================
  typedef struct packed {
    logic                     valid;
    ras_kind_e                kind;
    logic [RAS_ADDRESS_W-1:0] address;
  } part_event_t;

  // Byte strobes of words first to last of a line
  function automatic strb_t word_strobe(input logic [WORD_INDEX_W-1:0] first,
                                        input logic [WORD_INDEX_W-1:0] last);
    strb_t strobe;
    for (int word = 0; word < LINE_WORDS; word++) begin
      strobe[word*WORD_BYTES+:WORD_BYTES] = ((WORD_INDEX_W'(word) >= first) &&
                                             (WORD_INDEX_W'(word) <= last)) ? '1 : '0;
    end
    return strobe;
  endfunction

  // Byte strobes of bytes first to last of a line
  function automatic strb_t byte_strobe(input logic [LINE_OFFSET_W-1:0] first,
                                        input logic [LINE_OFFSET_W-1:0] last);
    strb_t strobe;
    for (int lane = 0; lane < LINE_BYTES; lane++) begin
      strobe[lane] = (LINE_OFFSET_W'(lane) >= first) && (LINE_OFFSET_W'(lane) <= last);
    end
    return strobe;
  endfunction

endpackage

// Shared widths, formats and unit interfaces of Railhead-QAE.
package rh_pkg;

  // ==========================================================================
  // HOST INTERFACE WIDTHS
  // ==========================================================================
  localparam int unsigned NUM_RINGS = 8;
  localparam int unsigned RING_W = 3;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned MAX_BURST_BEATS = 32;
  localparam int unsigned PAGE_4K_LINES = 64;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] line_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [RING_W-1:0] ring_t;
  typedef logic [63:0] key_t;
  typedef logic [63:0] rowid_t;
  typedef logic [63:0] hash_t;

  // AXI response codes
  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // ==========================================================================
  // JOB TAGS
  // ==========================================================================
  // A tag names one job from dispatch until its last write is acknowledged.
  // Four tags cover the running job, the previous job still settling its
  // status write, and jobs drained after an abort.
  localparam int unsigned JOB_TAG_W = 2;
  localparam int unsigned NUM_JOB_TAGS = 1 << JOB_TAG_W;
  typedef logic [JOB_TAG_W-1:0] job_tag_t;

  // ==========================================================================
  // OPCODES AND COMPLETION CODES
  // ==========================================================================
  typedef enum logic [3:0] {
    OP_NONE      = 4'h0,
    OP_FILTER    = 4'h1,
    OP_PARTITION = 4'h2,
    OP_SORT      = 4'h3,
    OP_BUILD     = 4'h4,
    OP_PROBE     = 4'h5,
    OP_SMJ       = 4'h6
  } opcode_e;

  typedef enum logic [1:0] {
    JOIN_INNER = 2'd0,
    JOIN_SEMI  = 2'd1,
    JOIN_ANTI  = 2'd2
  } join_e;

  typedef enum logic [7:0] {
    CC_PENDING     = 8'h00,
    CC_SUCCESS     = 8'h01,
    CC_BUS_ERROR   = 8'h02,
    CC_PAGE_ERROR  = 8'h03,
    CC_DESC_ERROR  = 8'h04,
    CC_ECC_ERROR   = 8'h05,
    CC_TABLE_ERROR = 8'h06,
    CC_OVERFLOW    = 8'h07,
    CC_ABORTED     = 8'h08,
    CC_SCRATCH     = 8'h09,
    CC_UNSUPPORTED = 8'h0A,
    CC_SORT_ORDER  = 8'h0B
  } ccode_e;

  // Status flags
  localparam int unsigned FLAG_TABLE_OVERFLOW = 0;  // BUILD stopped, table marked for recovery
  localparam int unsigned FLAG_RECOVERED = 1;  // PROBE ran through recovery
  localparam int unsigned FLAG_CORRECTED = 2;  // a correctable ECC error was corrected
  localparam int unsigned FLAG_SMJ_FALLBACK = 3;  // a sub-partition was joined by sort-merge

  // Error detail: the unit that failed the job
  typedef enum logic [3:0] {
    UNIT_FRONTEND  = 4'd0,
    UNIT_READ      = 4'd1,
    UNIT_DECODER   = 4'd2,
    UNIT_FILTER    = 4'd3,
    UNIT_HASH      = 4'd4,
    UNIT_TABLE     = 4'd5,
    UNIT_PARTITION = 4'd6,
    UNIT_SORT      = 4'd7,
    UNIT_WRITE     = 4'd8,
    UNIT_RECOVERY  = 4'd9,
    UNIT_SEQUENCER = 4'd10
  } unit_e;

  // ==========================================================================
  // DESCRIPTOR (64 bytes, byte 0 in bits 7:0)
  // ==========================================================================
  typedef struct packed {
    logic        own;        // 1: engine owns the descriptor
    logic [6:0]  reserved;
    logic [7:0]  detail;     // unit_e in 3:0, subcode in 7:4
    logic [7:0]  flags;
    logic [7:0]  code;       // ccode_e
  } status_word_t;

  typedef struct packed {
    logic [51:0] reserved_hi;
    logic        release_table;
    logic        new_table;
    logic        chain;
    logic        ioc;
    logic [1:0]  reserved_lo;
    join_e       join_type;
    opcode_e     opcode;
  } desc_control_t;

  typedef struct packed {
    logic [63:0]   user_tag;       // bytes 56..63, never written
    logic [63:0]   buffer2;        // bytes 48..55, output 0 or next descriptor
    logic [63:0]   buffer1;        // bytes 40..47, parameter block
    desc_control_t control;        // bytes 32..39
    logic [63:0]   error_address;  // bytes 24..31
    logic [63:0]   rows_out;       // bytes 16..23
    logic [63:0]   rows_in;        // bytes 8..15
    logic [31:0]   reserved;       // bytes 4..7
    status_word_t  status;         // bytes 0..3
  } descriptor_t;

  localparam int unsigned DESC_STATUS_BYTES = 32;
  localparam strb_t DESC_STATUS_STRB = {{(AXI_STRB_W - DESC_STATUS_BYTES) {1'b0}},
                                        {DESC_STATUS_BYTES{1'b1}}};

  // ==========================================================================
  // PARAMETER BLOCK (512 bytes, 64 words of 64 bits, word 0 in bits 63:0)
  // ==========================================================================
  localparam int unsigned PARAM_LINES = 8;
  localparam int unsigned NUM_COLUMNS = 4;
  localparam int unsigned NUM_PREDICATES = 4;
  localparam int unsigned NUM_SET_VALUES = 16;

  // Column slots of one input side
  localparam int unsigned COL_KEY0 = 0;  // record stream in record format
  localparam int unsigned COL_KEY1 = 1;  // null array in record format
  localparam int unsigned COL_ROWID = 2;
  localparam int unsigned COL_FILTER = 3;

  typedef struct packed {
    logic [31:0] reserved_hi;
    logic [7:0]  sort_options;
    logic [1:0]  reserved_mid;
    logic [5:0]  radix_shift;      // partition field starts at hash bit 32 + shift
    logic [3:0]  fanout_log2;      // 4 to 8
    logic        reserved_b11;
    logic        output_nulls;     // write a null array beside record output
    logic        side_b_nulls;     // record input carries a null array
    logic        side_a_nulls;
    logic        side_b_rowid_col; // row identifier column present on side B
    logic        side_a_rowid_col;
    logic        side_b_records;   // side B is a record stream
    logic        side_a_records;
    logic        filter_signed;
    logic        key1_signed;
    logic        key0_signed;
    logic        key1_enable;      // two key columns
  } job_config_t;

  typedef struct packed {
    logic [63:0] length;   // bytes; a whole number of lines for pages
    logic [63:0] address;  // 64-byte aligned
  } column_t;

  typedef struct packed {
    logic [63:0] capacity;  // bytes
    logic [63:0] address;
  } buffer_t;

  typedef enum logic [1:0] {
    PRED_RANGE   = 2'd0,  // lo <= v <= hi
    PRED_EQUAL   = 2'd1,  // v == lo
    PRED_UNEQUAL = 2'd2,  // v != lo
    PRED_SET     = 2'd3   // v in the first hi[4:0] set values
  } pred_op_e;

  typedef struct packed {
    logic [63:0] reserved_word;
    logic [63:0] hi;
    logic [63:0] lo;
    logic [58:0] reserved;
    pred_op_e    op;
    logic [1:0]  column;    // 0 key 0, 1 key 1, 2 filter column
    logic        enable;
  } predicate_t;

  // Word order from the top: words 63..0
  typedef struct packed {
    logic [NUM_SET_VALUES-1:0][63:0] set_values;       // words 48..63
    predicate_t [NUM_PREDICATES-1:0] predicates;       // words 32..47
    logic [3:0][63:0]                reserved_28;      // words 28..31
    buffer_t                         scratch;          // words 26..27
    buffer_t                         output2;          // words 24..25, null arrays
    buffer_t                         output1;          // words 22..23, bitmap or offsets
    buffer_t                         output0;          // words 20..21
    column_t [NUM_COLUMNS-1:0]       side_b_columns;   // words 12..19
    column_t [NUM_COLUMNS-1:0]       side_a_columns;   // words 4..11
    logic [63:0]                     side_b_rowid_base;// word 3
    logic [63:0]                     side_a_rowid_base;// word 2
    logic [63:0]                     hash_seed;        // word 1
    job_config_t                     config_word;      // word 0
  } param_block_t;

  // ==========================================================================
  // PAGES AND RECORDS
  // ==========================================================================
  localparam logic [31:0] PAGE_MAGIC = 32'h4750_4852;  // "RHPG" in byte order

  typedef struct packed {
    logic [383:0] reserved;
    logic [31:0]  length_lines;  // header to trailer inclusive
    logic [31:0]  row_count;
    logic [15:0]  reserved_6;
    logic [7:0]   page_flags;    // bit 0: null bitmap present
    logic [7:0]   bit_width;     // 1 to 64
    logic [31:0]  magic;
  } page_header_t;

  localparam int unsigned RECORD1_BYTES = 16;
  localparam int unsigned RECORD2_BYTES = 24;
  localparam int unsigned MAX_RECORD_BYTES = 24;

  // ==========================================================================
  // ROW BUS (decoder to execution units)
  // ==========================================================================
  localparam int unsigned ROW_LANES = 8;
  localparam int unsigned HASH_LANES = 4;

  typedef struct packed {
    logic   filter_null;
    logic   key1_null;
    logic   key0_null;
    key_t   filter_value;   // normalized
    rowid_t rowid;
    key_t   key1;           // normalized
    key_t   key0;           // normalized
  } row_t;

  typedef struct packed {
    logic [ROW_LANES-1:0] lane_valid;  // valid lanes are packed from lane 0
    row_t [ROW_LANES-1:0] rows;
    logic                 last;        // final beat of the side
    logic                 error;       // page error, ends the side
    logic                 poison;
  } row_beat_t;

  typedef struct packed {
    hash_t  hash;
    logic   key1_null;
    logic   key0_null;
    rowid_t rowid;
    key_t   key1;
    key_t   key0;
  } hashed_row_t;

  typedef struct packed {
    logic [HASH_LANES-1:0]        lane_valid;
    hashed_row_t [HASH_LANES-1:0] rows;
    logic                         last;
    logic                         error;
    logic                         poison;
  } hashed_beat_t;

  // Hash fields
  localparam int unsigned HASH_BANK_LSB = 0;
  localparam int unsigned HASH_BANK_W = 4;
  localparam int unsigned HASH_LEFT_LSB = 4;
  localparam int unsigned HASH_RIGHT_LSB = 12;
  localparam int unsigned HASH_BUCKET_W = 8;
  localparam int unsigned HASH_PART_LSB = 32;

  // Mixing rounds: v = v + (rotl(v, A) ^ C); v = v ^ rotl(v, B)
  localparam int unsigned HASH_ROUNDS = 4;
  localparam int unsigned HASH_ROT_A[HASH_ROUNDS] = '{11, 23, 37, 47};
  localparam int unsigned HASH_ROT_B[HASH_ROUNDS] = '{29, 13, 41, 19};
  localparam logic [63:0] HASH_CONST[HASH_ROUNDS] = '{
      64'h9E37_79B9_7F4A_7C15,
      64'hC2B2_AE3D_27D4_EB4F,
      64'h1656_67B1_9E37_79F9,
      64'hD6E8_FEB8_6659_FD93
  };

  // ==========================================================================
  // READ ENGINE STREAMS
  // ==========================================================================
  localparam int unsigned NUM_LEAVES = 16;
  localparam int unsigned STREAM_FRONTEND = 0;
  localparam int unsigned STREAM_SIDE_A = 1;  // 1..4 side A columns
  localparam int unsigned STREAM_SIDE_B = 5;  // 5..8 side B columns
  localparam int unsigned STREAM_LEAF = 9;  // 9..24 sort leaves
  localparam int unsigned NUM_STREAMS = STREAM_LEAF + NUM_LEAVES;
  localparam int unsigned STREAM_W = 5;
  localparam int unsigned RD_DRAIN_SKID = 5;  // lines a ready consumer must still take
  typedef logic [STREAM_W-1:0] stream_t;

  // A leaf burst lands in one run-buffer chunk, from its line 0
  localparam int unsigned RUN_CHUNK_W = 8;  // 256 chunks of 2 KB
  localparam int unsigned RUN_CHUNK_LINE_W = 5;  // 32 lines a chunk
  typedef logic [RUN_CHUNK_W-1:0] run_chunk_t;
  typedef logic [RUN_CHUNK_LINE_W-1:0] run_chunk_line_t;

  typedef struct packed {
    stream_t     stream;
    job_tag_t    job;
    addr_t       address;  // 64-byte aligned
    logic [31:0] lines;    // at least 1; at most 32 for a leaf
    run_chunk_t  chunk;    // leaf streams only
  } rd_cmd_t;

  // A leaf beat as it arrives, with no backpressure
  typedef struct packed {
    logic [$clog2(NUM_LEAVES)-1:0] leaf;
    job_tag_t                      job;
    run_chunk_t                    chunk;
    run_chunk_line_t               line;
    line_t                         data;
    logic                          last;   // final beat of its burst
    logic                          error;  // SLVERR or DECERR on this beat
  } rd_leaf_beat_t;

  typedef struct packed {
    stream_t  stream;
    job_tag_t job;
    line_t    data;
    logic     last;    // final line of its command
    logic     error;   // SLVERR or DECERR on this beat
    logic     poison;  // uncorrectable error in the reassembly buffer
  } rd_data_t;

  typedef struct packed {
    job_tag_t job;
    addr_t    address;
  } rd_fault_t;

  // ==========================================================================
  // WRITE ENGINE REQUESTS
  // ==========================================================================
  localparam int unsigned NUM_WR_STREAMS = 2;
  localparam int unsigned WR_COUNT_W = 7;  // 0 to 64 bytes

  typedef enum logic [1:0] {
    WR_KIND_DATA   = 2'd0,
    WR_KIND_STATUS = 2'd1,
    WR_KIND_MSI    = 2'd2
  } wr_kind_e;

  // Open a linear output stream on a buffer
  typedef struct packed {
    job_tag_t job;
    addr_t    address;   // 64-byte aligned
    logic [63:0] capacity;  // bytes
  } wr_open_t;

  // Bytes of a linear stream, packed from byte 0
  typedef struct packed {
    line_t                 data;
    logic [WR_COUNT_W-1:0] count;
    logic                  last;
  } wr_bytes_t;

  // One line with byte strobes
  typedef struct packed {
    wr_kind_e kind;
    job_tag_t job;
    ring_t    ring;
    addr_t    address;  // 64-byte aligned
    line_t    data;
    strb_t    strobe;
  } wr_line_t;

  typedef struct packed {
    job_tag_t    job;
    logic        error;         // bad B response, overflow or poisoned data
    logic        overflow;
    logic        poisoned;      // a write engine FIFO found a parity error
    logic        corrected;     // a line buffer read of the job was corrected
    addr_t       error_address;
    logic [63:0] bytes_written;
  } wr_settled_t;

  typedef struct packed {
    wr_kind_e kind;       // status or MSI
    ring_t    ring;
    logic     error;
    logic     soft_late;  // after a soft reset's answer, or never issued in its hold
  } wr_ack_t;

  // ==========================================================================
  // JOB DISPATCH AND COMPLETION
  // ==========================================================================
  typedef struct packed {
    ring_t        ring;
    job_tag_t     job;
    addr_t        desc_address;
    descriptor_t  desc;
    param_block_t params;
  } job_dispatch_t;

  typedef struct packed {
    ring_t       ring;
    job_tag_t    job;
    logic [7:0]  code;
    logic [7:0]  flags;
    logic [7:0]  detail;
    logic [63:0] rows_in;
    logic [63:0] rows_out;
    logic [63:0] error_address;
    logic        silent;  // aborted by ring or soft reset, write nothing
  } job_done_t;

  // ==========================================================================
  // RAS
  // ==========================================================================
  typedef enum logic [3:0] {
    MEM_REASSEMBLY  = 4'd0,
    MEM_TABLE       = 4'd1,
    MEM_OVERFLOW    = 4'd2,
    MEM_RUN_BUFFER  = 4'd3,
    MEM_PARTITION   = 4'd4,
    MEM_FIFO        = 4'd5,   // other datapath FIFOs
    MEM_RETIRE      = 4'd6,
    MEM_BITMAP      = 4'd7,   // decoder null bitmap buffers
    MEM_VALUE_QUEUE = 4'd8,
    MEM_FRONTEND    = 4'd9,   // descriptor and status FIFOs
    MEM_BUILD_LIST  = 4'd10,  // saved BUILD inputs for recovery
    MEM_MERGE_GROUP = 4'd11,  // merge-join build group buffer
    MEM_MERGE_TREE  = 4'd12,  // merge node record banks and queues
    MEM_NONE        = 4'd15
  } mem_e;

  // FIFOs of the filter unit that log parity errors: record and null buffers
  localparam int unsigned NUM_FILTER_FIFOS = 2;

  typedef enum logic [1:0] {
    RAS_NONE          = 2'd0,
    RAS_CORRECTABLE   = 2'd1,
    RAS_UNCORRECTABLE = 2'd2,
    RAS_PARITY        = 2'd3
  } ras_kind_e;

  typedef struct packed {
    logic        valid;
    ras_kind_e   kind;
    unit_e       unit;
    mem_e        memory;
    logic [23:0] address;
  } ras_event_t;

  typedef struct packed {
    logic single_bit;  // flip one data bit on the next write
    logic double_bit;  // flip two data bits on the next write
  } ras_inject_t;

  typedef struct packed {
    logic enable;   // SCRUB_CONTROL.ENABLE
    logic request;  // one scrub read may be issued
  } ras_scrub_t;

  localparam int unsigned RAS_TALLY_W = 6;

  // Events of several sources in one cycle: one is offered to the log, all are counted
  typedef struct packed {
    ras_event_t             first;
    logic [RAS_TALLY_W-1:0] corrected;
    logic [RAS_TALLY_W-1:0] uncorrected;
  } ras_report_t;

  // ==========================================================================
  // REGISTER FIELDS
  // ==========================================================================
  localparam int unsigned RING_INDEX_W = 16;
  localparam int unsigned WEIGHT_W = 5;
  localparam int unsigned NUM_WR_LINE_PORTS = 3;
  localparam int unsigned WR_PORT_STATUS = 0;
  localparam int unsigned WR_PORT_MSI = 1;
  localparam int unsigned WR_PORT_DATA = 2;

  typedef struct packed {
    addr_t                   base;            // 64-byte aligned
    logic [RING_INDEX_W-1:0] count;           // descriptors in ring mode, 0 reads as 1
    logic                    chain;
    logic [WEIGHT_W-1:0]     weight;          // 1 to 16, 0 reads as 1
    logic                    enable;
    logic [1:0]              irq_mask;        // bit 0 completion, bit 1 error
    logic [7:0]              coalesce_count;  // 0 and 1 flag every completion
    logic [31:0]             watchdog;        // cycles, 0 disables
    logic                    msi_enable;
    addr_t                   msi_address;     // 4-byte aligned
    logic [31:0]             msi_data;
  } ring_cfg_t;

  typedef struct packed {
    logic                    reset_busy;      // of a ring reset, not a soft reset
    logic                    fetch_stalled;
    logic                    stopped;         // bus error on a descriptor read or status write
    logic                    running;
    logic                    holds_table;
    logic [RING_INDEX_W-1:0] head;            // next descriptor index in ring mode
    addr_t                   next_address;    // next descriptor to fetch
    addr_t                   error_address;   // of the descriptor read or status write
    logic [31:0]             jobs_done;
  } ring_status_t;

  typedef struct packed {
    logic enable;
    logic quiesce;
  } global_cfg_t;

  // Per-ring interrupt flags
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_FLAGS = 2;

  typedef struct packed {
    ring_t ring;
    logic  ioc;     // descriptor asked for an interrupt on completion
    logic  error;   // job failed, or the ring stopped
  } irq_event_t;

  typedef struct packed {
    logic       soft_reset_busy;
    logic       quiesced;
    logic       idle;
    logic       table_held;
    ring_t      table_owner;
    logic       table_invalid;
    logic       table_recovery;
  } global_status_t;

  typedef struct packed {
    logic        scrub_enable;
    logic [15:0] scrub_interval;  // idle cycles between scrub reads
    mem_e        inject_memory;
    logic [3:0]  reserved;
  } ras_cfg_t;

  typedef struct packed {
    logic        log_valid;
    logic        log_overrun;       // a later error found the log full
    ras_kind_e   log_kind;
    unit_e       log_unit;
    mem_e        log_memory;
    logic [23:0] log_address;
    logic [31:0] corrected_count;   // saturating
    logic [31:0] uncorrected_count; // saturating
    logic [1:0]  irq_status;        // bit 0 corrected, bit 1 uncorrected
  } ras_status_t;

  // ==========================================================================
  // UNIT COMMANDS AND COMPLETIONS
  // ==========================================================================
  localparam int unsigned NUM_DEC_PORTS = 8;  // side A columns 0..3, side B columns 0..3

  typedef struct packed {
    logic                      side;        // 0 side A, 1 side B
    job_tag_t                  job;
    opcode_e                   opcode;
    job_config_t               config_word;
    column_t [NUM_COLUMNS-1:0] columns;
    logic [63:0]               rowid_base;
  } dec_cmd_t;

  typedef enum logic [1:0] {
    HT_OP_CLEAR = 2'd0,
    HT_OP_BUILD = 2'd1,
    HT_OP_PROBE = 2'd2
  } ht_op_e;

  typedef struct packed {
    ht_op_e   op;
    join_e    join_type;
    logic     key1_enable;
    job_tag_t job;
  } ht_cmd_t;

  typedef struct packed {
    logic [7:0]  code;      // ccode_e
    logic [7:0]  flags;
    logic [63:0] rows_in;
    logic [63:0] rows_out;
    addr_t       error_address;
  } unit_done_t;

  // ==========================================================================
  // EXECUTION UNITS (filter, partitioner, sort)
  // ==========================================================================
  // A job as the sequencer hands it to the unit that runs its passes. Output 0
  // is resolved from BUFFER2 or word 20.
  typedef struct packed {
    job_tag_t     job;
    opcode_e      opcode;
    join_e        join_type;
    buffer_t      output0;
    param_block_t params;
  } unit_job_t;

  // Which unit takes the decoder rows, the hash unit output and write stream 0
  typedef enum logic [1:0] {
    EXEC_TABLE     = 2'd0,  // BUILD and PROBE
    EXEC_FILTER    = 2'd1,
    EXEC_PARTITION = 2'd2,
    EXEC_SORT      = 2'd3   // SORT and SMJ
  } exec_e;

  // Sort records as the bitonic network and merge tree carry them. A null
  // key travels as 0 with its present bit clear, so an unsigned compare of
  // the whole key puts nulls first.
  typedef struct packed {
    logic   key0_present;
    key_t   key0;
    logic   key1_present;
    key_t   key1;
    rowid_t rowid;
  } sort_key_t;

  typedef struct packed {
    sort_key_t key;
    logic      side;        // SMJ: 0 side A (probe), 1 side B (build)
    logic      run_last;    // final record of its run
    logic      poison;
  } sort_rec_t;

  localparam int unsigned SORT_LANES = 4;
  localparam int unsigned SORT_GROUP = 16;  // records per bitonic group
  localparam int unsigned SORT_RUN = 256;  // records per formed run
  localparam int unsigned SORT_BLOCK = 256;  // records per scratch block
  localparam int unsigned SORT_SCRATCH_SLACK = 128;  // bytes beyond rows x (record + 1)

endpackage

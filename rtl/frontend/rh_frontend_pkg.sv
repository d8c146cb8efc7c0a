// Types shared by the job front end and its per-ring fetch units.
package rh_frontend_pkg;

  import rh_pkg::*;

  localparam int unsigned SLOTS_PER_RING = 2;
  localparam int unsigned SLOT_COUNT_W = 2;
  localparam int unsigned TAG_GUARDS = NUM_JOB_TAGS + 1;  // tag table and the parameter buffer
  localparam int unsigned STATUS_QUEUE_DEPTH = NUM_JOB_TAGS;
  localparam int unsigned READ_QUEUE_DEPTH = 16;
  localparam int unsigned PARAM_LINE_W = $clog2(PARAM_LINES);
  localparam int unsigned SOFT_PULSE_CYCLES = 2;
  localparam int unsigned SOFT_SETTLE_CYCLES = 4;

  // A prefetched job as the ring holds it until selection
  typedef struct packed {
    addr_t      address;
    opcode_e    opcode;
    join_e      join_type;
    logic       ioc;
    logic       chain;
    logic       new_table;
    logic       release_table;
    addr_t      buffer1;
    addr_t      buffer2;
    logic [7:0] fail_code;      // CC_PENDING unless the front end failed the job
    logic       stop_after;     // chain ends here, the ring stops once it is dispatched
    logic       corrected;      // a descriptor or parameter block line was corrected
  } fe_job_t;

  // Stream 0 commands in flight, in issue order
  typedef enum logic {
    READ_DESC  = 1'b0,
    READ_PARAM = 1'b1
  } read_kind_e;

  typedef struct packed {
    read_kind_e kind;
    ring_t      ring;
  } read_entry_t;

  // Queue entries keep a second copy of their tag, and the tag in the entry
  // and the copy each have a parity bit, so one flipped bit leaves a good copy.
  // The copy sits in the low bits, where an injected flip lands, because two
  // flipped bits of the entry itself keep its parity and would misroute it.
  typedef struct packed {
    logic        head_check;
    read_entry_t entry;
    logic        copy_check;
    read_entry_t copy;
  } read_slot_t;

  typedef struct packed {
    logic     head_check;
    job_tag_t job;
    logic     copy_check;
    job_tag_t copy;
  } status_slot_t;

  typedef enum logic [1:0] {
    PB_EMPTY   = 2'd0,
    PB_REQUEST = 2'd1,
    PB_LOADING = 2'd2,
    PB_FULL    = 2'd3
  } param_state_e;

  typedef enum logic [1:0] {
    TAG_RUNNING = 2'd0,
    TAG_DONE    = 2'd1,  // waiting in the status queue
    TAG_WRITING = 2'd2   // status line issued, waiting for its B
  } tag_state_e;

  typedef struct packed {
    logic       valid;
    tag_state_e state;
    logic       quiet;      // ring or soft reset came, write and raise nothing
    logic       own_quiet;  // the ring's own reset came
    ring_t      ring;
  } tag_control_t;

  typedef struct packed {
    addr_t       address;
    logic        ioc;
    logic        release_table;  // PROBE with release_table
    logic [7:0]  code;
    logic [7:0]  flags;
    logic [7:0]  detail;
    logic [63:0] rows_in;
    logic [63:0] rows_out;
    logic [63:0] error_address;
  } tag_data_t;

  typedef enum logic [2:0] {
    SOFT_IDLE   = 3'd0,
    SOFT_DRAIN  = 3'd1,
    SOFT_PULSE  = 3'd2,
    SOFT_SETTLE = 3'd3,
    SOFT_CLEAR  = 3'd4
  } soft_state_e;

  // Parameters of one BUILD kept for the recovery controller
  localparam int unsigned MAX_BUILDS = 8;
  localparam int unsigned BUILD_INDEX_W = $clog2(MAX_BUILDS);
  localparam int unsigned BUILD_COUNT_W = BUILD_INDEX_W + 1;

  typedef struct packed {
    logic [63:0]               reserved;
    logic [63:0]               rowid_base;
    logic [63:0]               hash_seed;
    job_config_t               config_word;
    column_t [NUM_COLUMNS-1:0] columns;
  } build_record_t;

  localparam int unsigned BUILD_RECORD_W = $bits(build_record_t);

  typedef enum logic [1:0] {
    TABLE_EMPTY    = 2'd0,
    TABLE_VALID    = 2'd1,
    TABLE_RECOVERY = 2'd2,
    TABLE_INVALID  = 2'd3
  } table_state_e;

  typedef enum logic [3:0] {
    SEQ_IDLE        = 4'd0,
    SEQ_CHECK       = 4'd1,
    SEQ_START       = 4'd2,
    SEQ_CLEAR       = 4'd3,
    SEQ_CLEAR_WAIT  = 4'd4,
    SEQ_OPEN        = 4'd5,
    SEQ_RUN         = 4'd6,
    SEQ_SETTLE      = 4'd7,
    SEQ_SETTLE_WAIT = 4'd8,
    SEQ_ABORT       = 4'd9,
    SEQ_DRAIN       = 4'd10,
    SEQ_REPORT      = 4'd11,
    SEQ_DISPATCH    = 4'd12
  } seq_state_e;

endpackage

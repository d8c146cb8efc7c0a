// Work registers, arithmetic steps and job kinds of the recovery controller.
package rh_recovery_pkg;

  import rh_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned RCV_FANOUT = 16;
  localparam int unsigned RCV_FANOUT_LOG2 = 4;
  localparam int unsigned RCV_ENTRIES = RCV_FANOUT + 1;  // offsets per side and level
  localparam int unsigned RCV_LEVELS = 3;
  localparam int unsigned RCV_LEVEL_W = 2;  // 0 is the whole copied stream
  localparam int unsigned RCV_INDEX_W = RCV_FANOUT_LOG2;
  localparam int unsigned RCV_ENTRY_W = RCV_FANOUT_LOG2 + 1;
  localparam int unsigned RCV_ROWS_W = 44;  // rows; more never fit a 48-bit address space
  localparam int unsigned RCV_HALF_W = 32;
  localparam int unsigned RCV_TABLE_BYTES = 192;  // 17 offsets of 8 bytes, rounded to lines
  localparam int unsigned RCV_TABLES_BYTES = 2 * RCV_TABLE_BYTES;
  localparam int unsigned RCV_SLACK_BYTES = 16384;

  // ==========================================================================
  // WORK REGISTERS
  // ==========================================================================
  // Constants, inputs and level bases are read-only. Every other entry is a
  // 64-bit register written only by the arithmetic unit.
  typedef enum logic [5:0] {
    R_ZERO     = 6'd0,
    R_IMM63    = 6'd1,
    R_IMM192   = 6'd2,
    R_IMM384   = 6'd3,
    R_IMM16K   = 6'd4,
    R_SBASE    = 6'd5,   // scratch address
    R_SCAP     = 6'd6,   // scratch capacity
    R_O0BASE   = 6'd7,   // output 0 address
    R_O0CAP    = 6'd8,   // output 0 capacity
    R_RIN      = 6'd9,   // rows reported by the last internal job
    R_START    = 6'd10,  // first row of the sub-partition
    R_END      = 6'd11,  // row after its last
    R_BASE_D   = 6'd12,  // region of the current level
    R_BASE_N   = 6'd13,  // region of the level below
    R_BCNT     = 6'd14,  // B, build rows
    R_PCNT     = 6'd15,  // P, probe rows
    R_T        = 6'd16,  // B + P
    R_TS       = 6'd17,  // (B + P) x (record size + 1)
    R_NEED     = 6'd18,
    R_SLACK    = 6'd19,
    R_BR       = 6'd20,  // build records, rounded to lines
    R_BN       = 6'd21,  // build null array, rounded to lines
    R_PR       = 6'd22,
    R_PN       = 6'd23,
    R_X1       = 6'd24,  // region offset of the build null array
    R_X2       = 6'd25,  // region offset of the probe records
    R_X3       = 6'd26,  // region offset of the probe null array
    R_U        = 6'd27,  // region size
    R_BASE1    = 6'd28,
    R_BASE2    = 6'd29,
    R_BASE3    = 6'd30,
    R_SMJB     = 6'd31,
    R_SMJC     = 6'd32,
    R_A        = 6'd33,  // first row read, rounded down to a null array line
    R_CNT      = 6'd34,
    R_ROFF     = 6'd35,
    R_LB       = 6'd36,
    R_BRADDR   = 6'd37,
    R_BRLEN    = 6'd38,
    R_BNADDR   = 6'd39,
    R_BNLEN    = 6'd40,
    R_PRADDR   = 6'd41,
    R_PRLEN    = 6'd42,
    R_PNADDR   = 6'd43,
    R_PNLEN    = 6'd44,
    R_OUTB     = 6'd45,  // output 0 bytes written so far
    R_OUTR     = 6'd46,  // records written so far
    R_OA       = 6'd47,
    R_OADDR    = 6'd48,
    R_OCAP     = 6'd49,
    R_BOFFR    = 6'd50,  // build copy bytes so far
    R_BOFFN    = 6'd51,  // build copy rows so far
    R_CRCAP    = 6'd52,
    R_CNCAP    = 6'd53,
    R_SB0      = 6'd54,  // split outputs 0, 1 and 2
    R_SB1      = 6'd55,
    R_SB2      = 6'd56
  } rcv_reg_e;

  localparam int unsigned RCV_REGS = 57;
  localparam int unsigned RCV_FIRST_STORED = int'(R_BCNT);

  // ==========================================================================
  // ARITHMETIC STEPS
  // ==========================================================================
  typedef enum logic [2:0] {
    SH_0    = 3'd0,
    SH_2    = 3'd1,
    SH_3    = 3'd2,
    SH_4    = 3'd3,
    SH_JOIN = 3'd4   // 4 for inner join records, 3 for semi and anti
  } rcv_shift_e;

  typedef struct packed {
    rcv_reg_e   dst;
    rcv_reg_e   a;
    rcv_reg_e   b;
    rcv_shift_e shift;       // applied to b
    logic       key1_only;   // b counts only with two key columns (24-byte records)
    logic       subtract;
    logic       align;       // clear the low six bits of the result
    logic       last;
  } rcv_step_t;

  typedef enum logic [3:0] {
    PROG_COUNT_BUILD = 4'd0,
    PROG_COUNT_PROBE = 4'd1,
    PROG_SETUP       = 4'd2,
    PROG_COPY_PREP   = 4'd3,
    PROG_COPY_ACC    = 4'd4,
    PROG_PCOPY_PREP  = 4'd5,
    PROG_SIDE_BUILD  = 4'd6,
    PROG_SIDE_PROBE  = 4'd7,
    PROG_SPLIT_BUILD = 4'd8,
    PROG_SPLIT_PROBE = 4'd9,
    PROG_OUT_PREP    = 4'd10,
    PROG_OUT_ACC     = 4'd11,
    PROG_GATHER_BUILD = 4'd12,
    PROG_GATHER_PROBE = 4'd13
  } rcv_prog_e;

  localparam int unsigned RCV_STEP_W = 5;

  // ==========================================================================
  // INTERNAL JOBS
  // ==========================================================================
  typedef enum logic [3:0] {
    JOB_COUNT_BUILD = 4'd0,
    JOB_COUNT_PROBE = 4'd1,
    JOB_COPY_BUILD  = 4'd2,
    JOB_COPY_PROBE  = 4'd3,
    JOB_SPLIT_BUILD = 4'd4,
    JOB_SPLIT_PROBE = 4'd5,
    JOB_BUILD       = 4'd6,
    JOB_PROBE       = 4'd7,
    JOB_SMJ         = 4'd8
  } rcv_job_e;

  // Hash field that rows read for a sub-partition must carry
  typedef struct packed {
    logic                   enable;
    logic [5:0]             shift;   // the field is h[32 + shift +: 4]
    logic [RCV_INDEX_W-1:0] index;
  } rcv_field_t;

endpackage

#ifndef RH_MODEL_H
#define RH_MODEL_H

#include <stddef.h>
#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Verilator declares longint unsigned as unsigned long long in its generated
// DPI header. uint64_t is unsigned long on LP64 hosts, so a C++ file that
// includes both headers would see conflicting declarations. Every 64-bit
// argument of the DPI-callable API is therefore rh_u64.
typedef unsigned long long rh_u64;

// ============================================================================
// CONSTANTS
// ============================================================================
enum {
  RH_LINE_BYTES = 64,
  RH_DESC_BYTES = 64,
  RH_PARAM_BYTES = 512,
  RH_PAGE_MAGIC = 0x47504852
};

// Opcode bitmaps of CAPABILITIES[15:8]
enum {
  RH_OPCODES_RELEASE = 0x7E,  // every opcode
  RH_OPCODES_ALL = 0x7E       // with SORT and SMJ
};

// Opcodes and join kinds
enum {
  RH_OP_FILTER = 1,
  RH_OP_PARTITION = 2,
  RH_OP_SORT = 3,
  RH_OP_BUILD = 4,
  RH_OP_PROBE = 5,
  RH_OP_SMJ = 6
};
enum { RH_JOIN_INNER = 0, RH_JOIN_SEMI = 1, RH_JOIN_ANTI = 2 };

// Completion codes
enum {
  RH_CODE_SUCCESS = 0x01,
  RH_CODE_BUS_ERROR = 0x02,
  RH_CODE_PAGE_ERROR = 0x03,
  RH_CODE_DESC_ERROR = 0x04,
  RH_CODE_ECC_ERROR = 0x05,
  RH_CODE_TABLE_ERROR = 0x06,
  RH_CODE_OVERFLOW = 0x07,
  RH_CODE_ABORTED = 0x08,
  RH_CODE_SCRATCH = 0x09,
  RH_CODE_UNSUPPORTED = 0x0A,
  RH_CODE_SORT_ORDER = 0x0B
};

// Completion flags
enum {
  RH_FLAG_TABLE_OVERFLOW = 0x01,
  RH_FLAG_RECOVERED = 0x02,
  RH_FLAG_CORRECTED = 0x04,
  RH_FLAG_SMJ_FALLBACK = 0x08
};

// Job configuration word bits (parameter word 0)
#define RH_CFG_KEY1_ENABLE (1ull << 0)
#define RH_CFG_KEY0_SIGNED (1ull << 1)
#define RH_CFG_KEY1_SIGNED (1ull << 2)
#define RH_CFG_FILTER_SIGNED (1ull << 3)
#define RH_CFG_SIDE_A_RECORDS (1ull << 4)
#define RH_CFG_SIDE_B_RECORDS (1ull << 5)
#define RH_CFG_SIDE_A_ROWID_COL (1ull << 6)
#define RH_CFG_SIDE_B_ROWID_COL (1ull << 7)
#define RH_CFG_SIDE_A_NULLS (1ull << 8)
#define RH_CFG_SIDE_B_NULLS (1ull << 9)
#define RH_CFG_OUTPUT_NULLS (1ull << 10)
#define RH_CFG_FANOUT_LOG2_SHIFT 12
#define RH_CFG_RADIX_SHIFT_SHIFT 16

// Parameter block word indices
enum {
  RH_PW_CONFIG = 0,
  RH_PW_SEED = 1,
  RH_PW_ROWID_BASE_A = 2,
  RH_PW_ROWID_BASE_B = 3,
  RH_PW_SIDE_A = 4,
  RH_PW_SIDE_B = 12,
  RH_PW_OUTPUT = 20,
  RH_PW_PREDICATE = 32,
  RH_PW_SET_VALUE = 48
};

// Output indices for rh_param_set_output
enum { RH_OUT_0 = 0, RH_OUT_1 = 1, RH_OUT_2 = 2, RH_OUT_SCRATCH = 3 };

// Page corruption kinds for rh_page_corrupt
enum {
  RH_CORRUPT_CRC = 1,         // flip a trailer bit
  RH_CORRUPT_DATA = 2,        // flip a value bit, CRC left stale
  RH_CORRUPT_MAGIC = 3,       // wrong magic, CRC resealed
  RH_CORRUPT_WIDTH_ZERO = 4,  // width 0, CRC resealed
  RH_CORRUPT_WIDTH_WIDE = 5,  // width 65, CRC resealed
  RH_CORRUPT_LENGTH = 6       // length field plus one, CRC resealed
};

// Table states
enum {
  RH_TABLE_FREE = 0,      // no ring holds the table
  RH_TABLE_VALID = 1,
  RH_TABLE_RECOVERY = 2,  // marked for recovery after TABLE_OVERFLOW
  RH_TABLE_INVALID = 3
};

// Bucket choice for a new key (see rh_model_set_choice)
enum {
  RH_CHOICE_LESS_FULL = 0,  // less full bucket, left on a tie
  RH_CHOICE_LEFT_FIRST = 1  // left unless full
};

// AXI responses
enum { RH_RESP_OKAY = 0, RH_RESP_SLVERR = 2, RH_RESP_DECERR = 3 };

// ============================================================================
// HOST MEMORY
// ============================================================================
// Sparse image of 64-byte lines, zero where never written.
void rh_mem_reset(void);  // clear every line and every injected response
void rh_mem_read_line(rh_u64 address, svBitVecVal *data);  // 512 bits, address rounded down to a line
void rh_mem_write_line(rh_u64 address, const svBitVecVal *data,
                       const svBitVecVal *strobe);  // 64 strobe bits, bit i for byte i
void rh_mem_write_bytes(rh_u64 address, const void *data, size_t length);  // C only
void rh_mem_read_bytes(rh_u64 address, void *data, size_t length);         // C only
void rh_mem_write_u8(rh_u64 address, int value);
int rh_mem_read_u8(rh_u64 address);
void rh_mem_write_u32(rh_u64 address, unsigned int value);
unsigned int rh_mem_read_u32(rh_u64 address);
void rh_mem_write_u64(rh_u64 address, rh_u64 value);
rh_u64 rh_mem_read_u64(rh_u64 address);
void rh_mem_fill(rh_u64 address, rh_u64 length, int pattern);  // every byte set to pattern
rh_u64 rh_mem_count_unlike(rh_u64 address, rh_u64 length, int pattern);  // bytes that differ, for guard checks
rh_u64 rh_mem_lines_used(void);  // lines held by the image

// Injected bus responses, one per line and direction. The AXI memory model
// asks rh_mem_response for every beat, and the executor predicts BUS_ERROR
// from the same map.
void rh_mem_set_response(rh_u64 address, int is_write, int response);  // RH_RESP_*
int rh_mem_response(rh_u64 address, int is_write);
void rh_mem_clear_responses(void);

// ============================================================================
// KEY SETS
// ============================================================================
// A key set is a list of raw values with null flags, named by a small integer.
// Raw values are stored as given; page writers keep the low width bits.
int rh_keys_new(void);  // returns the set id
void rh_keys_clear(int set);
int rh_keys_count(int set);
void rh_keys_push(int set, rh_u64 value, int is_null);
rh_u64 rh_keys_value(int set, int index);
int rh_keys_is_null(int set, int index);
void rh_keys_set(int set, int index, rh_u64 value, int is_null);
void rh_keys_append(int set, int source);  // copy every entry of source to the end of set
void rh_keys_gen_uniform(int set, int count, rh_u64 seed);  // uniform 64-bit
void rh_keys_gen_sequential(int set, int count, rh_u64 start, rh_u64 step);
void rh_keys_gen_equal(int set, int count, rh_u64 value);  // all equal (zero, all-ones, any value)
void rh_keys_gen_duplicates(int set, int count, int factor, rh_u64 seed);  // count / factor distinct keys, each factor times, shuffled
void rh_keys_gen_corners(int set, int count, int width, int is_signed, rh_u64 seed);  // 0, 1, all-ones, min and max of the width
int rh_keys_gen_targeted(int set, int count, rh_u64 hash_seed, int width, int is_signed, int bank,
                         int left, int right, rh_u64 search_seed);  // distinct keys of one key column whose hash hits bank and buckets, -1 is any; returns keys added
void rh_keys_set_nulls(int set, int rate_permille, rh_u64 seed);  // mark entries null at a rate
void rh_keys_shuffle(int set, rh_u64 seed);
void rh_keys_mask(int set, int width);  // keep the low width bits of every value

// ============================================================================
// DATA BUILDERS
// ============================================================================
// Page columns hold raw values, records hold normalized keys. Every builder
// returns the bytes it wrote.
rh_u64 rh_page_bytes(int rows, int width, int with_nulls);
rh_u64 rh_page_write(rh_u64 address, int set, int first_row, int rows, int width,
                     int with_nulls);  // one page of rows first_row onwards
rh_u64 rh_column_bytes(int rows, int width, int with_nulls, int rows_per_page);
rh_u64 rh_column_write(rh_u64 address, int set, int width, int with_nulls,
                       int rows_per_page);  // every row of the set, a final page of 0 rows only for an empty set
rh_u64 rh_column_page_address(rh_u64 column, int page);  // walks the page headers
void rh_page_corrupt(rh_u64 page, int kind);  // RH_CORRUPT_*
void rh_page_reseal(rh_u64 page);  // recompute the trailer CRC from the header length
rh_u64 rh_records_write(rh_u64 address, int key0_set, int key1_set, int rowid_set,
                        rh_u64 rowid_base, int width, int is_signed);  // key1_set or rowid_set -1 when absent
rh_u64 rh_null_array_write(rh_u64 address, int key0_set, int key1_set);  // key1_set -1 when absent

// ============================================================================
// PARAMETER BLOCKS
// ============================================================================
void rh_param_clear(rh_u64 block);
void rh_param_set_word(rh_u64 block, int word, rh_u64 value);
rh_u64 rh_param_word(rh_u64 block, int word);
rh_u64 rh_config_field(const char *name, rh_u64 value);  // value placed in a named config field, e.g. "FANOUT_LOG2"
void rh_param_set_config(rh_u64 block, rh_u64 config);
void rh_param_set_seed(rh_u64 block, rh_u64 seed);
void rh_param_set_rowid_base(rh_u64 block, int side, rh_u64 base);  // side 0 is A, 1 is B
void rh_param_set_column(rh_u64 block, int side, int slot, rh_u64 address, rh_u64 length);
void rh_param_set_output(rh_u64 block, int index, rh_u64 address, rh_u64 capacity);  // RH_OUT_*
void rh_param_set_predicate(rh_u64 block, int index, rh_u64 config, rh_u64 lo, rh_u64 hi);
void rh_param_set_set_value(rh_u64 block, int index, rh_u64 value);

// ============================================================================
// DESCRIPTORS
// ============================================================================
rh_u64 rh_desc_control(int opcode, int join, int ioc, int chain, int new_table, int release);
void rh_desc_write(rh_u64 address, rh_u64 control, rh_u64 buffer1, rh_u64 buffer2,
                   rh_u64 user_tag);  // status area cleared, OWN clear
rh_u64 rh_ring_desc_address(rh_u64 base, int index);  // base + 64 * index
void rh_desc_set_next(rh_u64 address, rh_u64 next);  // BUFFER2, the chain link
void rh_desc_post(rh_u64 address);  // status word 0x80000000, bytes 4 to 31 zero
void rh_desc_post_dirty(rh_u64 address, int pattern);  // bytes 0 to 31 set to pattern, then OWN set
void rh_desc_unpost(rh_u64 address);  // clear OWN only
int rh_desc_owned(rh_u64 address);
unsigned int rh_desc_status_word(rh_u64 address);

// ============================================================================
// HASH, CRC AND KEYS
// ============================================================================
rh_u64 rh_hash_mix(rh_u64 value);
rh_u64 rh_hash(rh_u64 seed, rh_u64 key0, rh_u64 key1, int two_keys);  // on normalized keys
int rh_hash_bank(rh_u64 hash);
int rh_hash_left(rh_u64 hash);
int rh_hash_right(rh_u64 hash);
rh_u64 rh_normalize(rh_u64 raw, int width, int is_signed);  // low width bits of raw
unsigned int rh_crc32c(const void *data, size_t length);  // C only
unsigned int rh_crc32c_mem(rh_u64 address, rh_u64 length);

// ============================================================================
// MODEL STATE
// ============================================================================
// The model keeps the hash table across jobs. These calls mirror events the
// model cannot see in memory.
void rh_model_reset(void);  // table free, jobs dropped, memory kept
void rh_model_soft_reset(void);  // global soft reset: table free
void rh_model_ring_reset(int ring);  // releases the table if the ring holds it
void rh_model_ring_stopped(int ring);  // invalidates and releases the table if the ring holds it
void rh_model_table_invalidate(void);  // e.g. after an uncorrectable error in the table
void rh_model_inject_buckets(void);  // a double flip armed on the buckets, as INJECT does
int rh_model_poisoned_bucket(void);  // its log address, -1 for none, -2 when the model lost it
int rh_model_table_owner(void);  // ring, or -1
int rh_model_table_state(void);  // RH_TABLE_*
int rh_model_table_rows(void);  // build rows stored since NEW
int rh_model_table_builds(void);  // BUILDs since NEW
unsigned int rh_model_global_status_table(void);  // expected STATUS bits 8:3, in place
void rh_model_set_choice(int policy);  // RH_CHOICE_*, default RH_CHOICE_LESS_FULL
void rh_model_set_strict(int strict);  // also check fields whose rule the model had to guess
void rh_model_set_opcodes(unsigned int bitmap);  // opcodes built, as CAPABILITIES[15:8]; default RH_OPCODES_RELEASE
unsigned int rh_model_opcodes(void);
void rh_model_set_recovery(int built);  // 1 when PROBE recovers a marked table (default), 0 for UNSUPPORTED
int rh_model_recovery_depth(void);  // deepest split of the last recovered PROBE predicted, 0 for none
int rh_model_recovery_fallback(void);  // 1 when it fell back to sort-merge
void rh_model_set_verbose(int level);
void rh_model_set_max_prints(int count);  // mismatches printed per check, default 16

// ============================================================================
// EXECUTOR AND CHECKERS
// ============================================================================
// Predict one job from the descriptor and memory, in completion order, and
// update the table. Returns a job id. chain_mode is the ring's MODE.CHAIN.
int rh_job_predict(int ring, rh_u64 descriptor, int chain_mode);
// Predict a job that failed for a reason the model cannot see (ABORTED,
// ECC_ERROR). A failed BUILD leaves its table invalid and RELEASE frees it.
// After an uncorrectable error in the table during a PROBE, also call
// rh_model_table_invalidate.
int rh_job_predict_forced(int ring, rh_u64 descriptor, int chain_mode, int code);
void rh_job_expect_corrected(int job, int corrected);  // 1 or 0, -1 for either; default 0
void rh_job_expect_error_address(int job, rh_u64 address);  // a forced failure's ERROR_ADDRESS
// ECC_ERROR found in memory (INJECT.MEMORY numbering) by unit, at a line, page or log address
// where: DETAIL and ERROR_ADDRESS as the poison rules give them
void rh_job_expect_poison(int job, int memory, int unit, rh_u64 where);
// A parity error in a tagged entry of a write engine or front end queue, charged to the job
// that the entry names. where is the parameter block's last line for RH_QUEUE_FRONT_READ.
enum {
  RH_QUEUE_WRITE_DATA = 0,      // stream burst queue, data line queue, write response tracking
  RH_QUEUE_WRITE_UNTAGGED = 1,  // W queues and line buffer words, for each job with writes
  RH_QUEUE_WRITE_STATUS = 2,
  RH_QUEUE_FRONT_READ = 3,
  RH_QUEUE_FRONT_STATUS = 4
};
void rh_job_expect_queue_poison(int job, int entry, rh_u64 where);
// SORT_ORDER from a run read back out of order (scratch damaged between passes)
void rh_job_expect_sort_order(int job);
void rh_job_skip_output(int job);  // the test compares the outputs itself
int rh_job_code(int job);
int rh_job_flags(int job);
int rh_job_detail(int job);
unsigned int rh_job_status_word(int job);
rh_u64 rh_job_rows_in(int job);
rh_u64 rh_job_rows_out(int job);
rh_u64 rh_job_error_address(int job);
rh_u64 rh_job_output_address(int job);  // output 0
rh_u64 rh_job_output_length(int job);  // expected bytes in output 0
int rh_job_output_byte(int job, rh_u64 offset);  // -1 past the end
rh_u64 rh_job_buffer_address(int job, int index);  // output index RH_OUT_0 to RH_OUT_2
rh_u64 rh_job_buffer_length(int job, int index);  // expected bytes written
int rh_job_buffer_byte(int job, int index, rh_u64 offset);  // -1 past the end
int rh_job_check_status(int job);  // status area only; returns mismatches
int rh_job_check(int job);  // status area and the bytes of outputs 0 to 2; returns mismatches
void rh_job_free(int job);
int rh_model_mismatches(void);  // total over every check so far

// ============================================================================
// REFERENCE FUNCTIONS
// ============================================================================
typedef struct {
  uint64_t key0;
  uint64_t key1;
  uint64_t rowid;
  unsigned char null0;
  unsigned char null1;
  uint64_t filter;  // FILTER's filter column, when read
  unsigned char null_filter;
} rh_row_t;

// Side A or B rows of a parameter block; returns a completion code and fills
// rows (malloc'd, caller frees) and count.
int rh_ref_read_side(rh_u64 block, int side, rh_row_t **rows, size_t *count,
                     rh_u64 *error_address);
void rh_ref_sort(rh_row_t *rows, size_t count);  // stable, key0 then key1 then rowid
void rh_ref_partition(const rh_row_t *rows, size_t count, rh_u64 seed, int two_keys,
                      int radix_shift, int fanout_log2, rh_row_t *out,
                      uint64_t *offsets);  // offsets holds fanout + 1 byte offsets
int rh_model_selftest(void);  // 0 when every check passes
int rh_model_selftest_core(void);  // hash, CRC and normalization checks, 0 when they pass

#ifdef __cplusplus
}
#endif

#endif

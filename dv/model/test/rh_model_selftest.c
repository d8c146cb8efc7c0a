#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../rh_model.h"

static int failures = 0;

#define EXPECT(condition, ...)                 \
  do {                                         \
    if (!(condition)) {                        \
      printf("selftest: FAILED line %d: ", __LINE__); \
      printf(__VA_ARGS__);                     \
      printf("\n");                            \
      failures++;                              \
    }                                          \
  } while (0)

// ============================================================================
// LAYOUT
// ============================================================================
static const rh_u64 RING_BASE = 0x10000;
static const rh_u64 PARAM_BASE = 0x20000;
static const rh_u64 DATA_BASE = 0x100000;
static const rh_u64 OUTPUT_BASE = 0x800000;

static rh_u64 next_random(rh_u64 *state) {
  rh_u64 z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static rh_u64 param_block(int index) { return PARAM_BASE + 0x200 * (rh_u64)index; }

// Stands in for the engine: writes a status area the way the engine would.
static void engine_status(rh_u64 descriptor, int code, int flags, rh_u64 rows_in, rh_u64 rows_out,
                          rh_u64 error_address) {
  rh_mem_fill(descriptor, 32, 0);
  rh_mem_write_u8(descriptor, code);
  rh_mem_write_u8(descriptor + 1, flags);
  rh_mem_write_u64(descriptor + 8, rows_in);
  rh_mem_write_u64(descriptor + 16, rows_out);
  rh_mem_write_u64(descriptor + 24, error_address);
}

// Checks that are meant to fail print nothing.
static int quiet_check(int job) {
  int mismatches;
  rh_model_set_max_prints(0);
  mismatches = rh_job_check(job);
  rh_model_set_max_prints(16);
  return mismatches;
}

// ============================================================================
// HASH, CRC AND NORMALIZATION
// ============================================================================
int rh_model_selftest_core(void) {
  static const struct {
    rh_u64 seed;
    rh_u64 key0;
    rh_u64 key1;
    int two_keys;
    rh_u64 hash;
  } vector[] = {
      {0, 0, 0, 0, 0x76095B8BB5E0E358ull},
      {0, 1, 0, 0, 0x4BC5AF83B42E7773ull},
      {0x0123456789ABCDEFull, 0xFEDCBA9876543210ull, 0, 0, 0x53C06063C0550768ull},
      {0x5EED, 0x8000000000000005ull, 0x42, 1, 0x28BAD2D3B664B0B0ull},
      {~0ull, ~0ull, ~0ull, 1, 0x8ACA516FD88CB906ull}};
  unsigned char bytes[32];
  rh_u64 state = 99;
  size_t i;
  int start = failures;

  // HASH
  for (i = 0; i < sizeof vector / sizeof vector[0]; i++) {
    rh_u64 hash = rh_hash(vector[i].seed, vector[i].key0, vector[i].key1, vector[i].two_keys);
    EXPECT(hash == vector[i].hash, "hash vector %d gave 0x%llx", (int)i, hash);
  }
  EXPECT(rh_hash_bank(0x28BAD2D3B664B0B0ull) == 0, "bank field");
  EXPECT(rh_hash_left(0x28BAD2D3B664B0B0ull) == 11, "left bucket field");
  EXPECT(rh_hash_right(0x28BAD2D3B664B0B0ull) == 75, "right bucket field");

  // CRC32C
  EXPECT(rh_crc32c("123456789", 9) == 0xE3069283u, "CRC32C check value");
  memset(bytes, 0, sizeof bytes);
  EXPECT(rh_crc32c(bytes, 32) == 0x8A9136AAu, "CRC32C of 32 zero bytes");
  memset(bytes, 0xFF, sizeof bytes);
  EXPECT(rh_crc32c(bytes, 32) == 0x62A8AB43u, "CRC32C of 32 0xFF bytes");
  for (i = 0; i < 32; i++) bytes[i] = (unsigned char)i;
  EXPECT(rh_crc32c(bytes, 32) == 0x46DD794Eu, "CRC32C of 0 to 31");
  rh_mem_reset();
  rh_mem_write_bytes(0x1230, "123456789", 9);
  EXPECT(rh_crc32c_mem(0x1230, 9) == 0xE3069283u, "CRC32C over memory");

  // NORMALIZATION
  EXPECT(rh_normalize(0xFF, 8, 1) == 0x7FFFFFFFFFFFFFFFull, "signed -1 of width 8");
  EXPECT(rh_normalize(0x80, 8, 1) == 0x7FFFFFFFFFFFFF80ull, "signed -128 of width 8");
  EXPECT(rh_normalize(0x7F, 8, 1) == 0x800000000000007Full, "signed 127 of width 8");
  EXPECT(rh_normalize(0x1FF, 8, 0) == 0xFF, "unsigned width 8 keeps the low bits");
  EXPECT(rh_normalize(0, 64, 1) == 0x8000000000000000ull, "signed 0 of width 64");
  EXPECT(rh_normalize(1, 1, 1) == 0x7FFFFFFFFFFFFFFFull, "signed -1 of width 1");
  for (i = 0; i < 10000; i++) {
    int width = 1 + (int)(next_random(&state) % 64);
    rh_u64 a = next_random(&state);
    rh_u64 b = next_random(&state);
    int shift = 64 - width;
    long long signed_a = (long long)(a << shift) >> shift;
    long long signed_b = (long long)(b << shift) >> shift;
    rh_u64 mask = width == 64 ? ~0ull : (1ull << width) - 1;
    EXPECT((signed_a < signed_b) == (rh_normalize(a, width, 1) < rh_normalize(b, width, 1)),
           "signed order at width %d", width);
    EXPECT(((a & mask) < (b & mask)) == (rh_normalize(a, width, 0) < rh_normalize(b, width, 0)),
           "unsigned order at width %d", width);
  }
  return failures - start;
}

// ============================================================================
// MEMORY AND PAGES
// ============================================================================
static void memory_test(void) {
  svBitVecVal data[16];
  svBitVecVal strobe[2];
  int i;
  rh_mem_reset();
  for (i = 0; i < 16; i++) data[i] = 0x01010101u * (unsigned)(i + 1);
  strobe[0] = 0x0000000Fu;
  strobe[1] = 0x80000000u;
  rh_mem_write_line(0x4000, data, strobe);
  EXPECT(rh_mem_read_u32(0x4000) == 0x01010101u, "strobed bytes 0 to 3");
  EXPECT(rh_mem_read_u32(0x4004) == 0, "bytes without strobe stay zero");
  EXPECT(rh_mem_read_u8(0x403F) == 0x10, "byte 63 under strobe bit 63");
  rh_mem_read_line(0x4020, data);
  EXPECT(data[0] == 0x01010101u && data[1] == 0 && data[15] == 0x10000000u, "line read back");
  rh_mem_read_line(0x999000, data);
  EXPECT(data[0] == 0 && data[15] == 0, "never written line reads zero");
  rh_mem_write_u64(0x503C, 0x0123456789ABCDEFull);
  EXPECT(rh_mem_read_u64(0x503C) == 0x0123456789ABCDEFull, "word across a line boundary");
  rh_mem_set_response(0x6010, 0, RH_RESP_SLVERR);
  EXPECT(rh_mem_response(0x6000, 0) == RH_RESP_SLVERR, "read response per line");
  EXPECT(rh_mem_response(0x6000, 1) == RH_RESP_OKAY, "write response separate");
  rh_mem_clear_responses();
  EXPECT(rh_mem_response(0x6000, 0) == RH_RESP_OKAY, "responses cleared");
}

static void page_test(void) {
  int set = rh_keys_new();
  int big = rh_keys_new();
  rh_u64 block = param_block(0);
  rh_u64 column = DATA_BASE;
  rh_u64 bytes;
  rh_u64 error_address;
  rh_row_t *rows;
  size_t count;
  size_t i;
  int code;
  rh_mem_reset();

  // PAGE LAYOUT BY HAND
  rh_keys_push(set, 1, 0);
  rh_keys_push(set, 2, 1);
  rh_keys_push(set, 3, 0);
  bytes = rh_page_write(column, set, 0, 3, 4, 0);
  EXPECT(bytes == 192, "3 rows of width 4 take 3 lines, got %llu bytes", bytes);
  EXPECT(rh_mem_read_u32(column) == 0x47504852u, "magic");
  EXPECT(rh_mem_read_u8(column + 4) == 4 && rh_mem_read_u8(column + 5) == 0, "width and flags");
  EXPECT(rh_mem_read_u32(column + 8) == 3 && rh_mem_read_u32(column + 12) == 3, "rows and lines");
  EXPECT(rh_mem_read_u8(column + 64) == 0x21 && rh_mem_read_u8(column + 65) == 0x03, "packed values");
  EXPECT(rh_mem_read_u32(column + 128) == 0x4DF0644Fu, "trailer CRC 0x%x", rh_mem_read_u32(column + 128));
  bytes = rh_page_write(column, set, 0, 3, 4, 1);
  EXPECT(bytes == 256, "with a null bitmap the page takes 4 lines");
  EXPECT(rh_mem_read_u8(column + 64) == 0x02, "null bitmap bit 1");
  EXPECT(rh_mem_read_u32(column + 192) == 0xAD3260A1u, "trailer CRC with nulls 0x%x", rh_mem_read_u32(column + 192));
  EXPECT(rh_page_bytes(0, 17, 1) == 128, "a page of 0 rows is two lines");

  // ROUND TRIP, SIGNED WIDTH 13 WITH NULLS
  rh_keys_gen_uniform(big, 1000, 5);
  rh_keys_set_nulls(big, 100, 6);
  bytes = rh_column_write(column, big, 13, 1, 300);
  EXPECT(bytes == rh_column_bytes(1000, 13, 1, 300), "column length");
  rh_param_clear(block);
  rh_param_set_config(block, RH_CFG_KEY0_SIGNED);
  rh_param_set_rowid_base(block, 0, 5000);
  rh_param_set_column(block, 0, 0, column, bytes);
  code = rh_ref_read_side(block, 0, &rows, &count, &error_address);
  EXPECT(code == RH_CODE_SUCCESS && count == 1000, "decode code %d rows %d", code, (int)count);
  for (i = 0; i < count && i < 1000; i++) {
    rh_u64 raw = rh_keys_value(big, (int)i) & 0x1FFF;
    rh_u64 expected = (raw & 0x1000) ? (raw | ~0x1FFFull) ^ (1ull << 63) : raw ^ (1ull << 63);
    if (rows[i].key0 != expected || rows[i].null0 != rh_keys_is_null(big, (int)i) ||
        rows[i].rowid != 5000 + i) {
      EXPECT(0, "row %d decoded as 0x%llx null %d rowid %llu", (int)i, (rh_u64)rows[i].key0,
             rows[i].null0, (rh_u64)rows[i].rowid);
      break;
    }
  }
  free(rows);

  // CORRUPTIONS
  {
    static const int kinds[] = {RH_CORRUPT_CRC, RH_CORRUPT_DATA, RH_CORRUPT_MAGIC, RH_CORRUPT_WIDTH_ZERO,
                                RH_CORRUPT_WIDTH_WIDE, RH_CORRUPT_LENGTH};
    size_t k;
    for (k = 0; k < sizeof kinds / sizeof kinds[0]; k++) {
      rh_u64 page = rh_column_page_address(column, 2);
      rh_column_write(column, big, 13, 1, 300);
      rh_page_corrupt(page, kinds[k]);
      code = rh_ref_read_side(block, 0, &rows, &count, &error_address);
      EXPECT(code == RH_CODE_PAGE_ERROR && error_address == page, "corruption %d gave code %d at 0x%llx",
             kinds[k], code, error_address);
      free(rows);
    }
    rh_column_write(column, big, 13, 1, 300);
    rh_param_set_column(block, 0, 0, column, bytes - 64);
    code = rh_ref_read_side(block, 0, &rows, &count, &error_address);
    EXPECT(code == RH_CODE_PAGE_ERROR && error_address == rh_column_page_address(column, 3),
           "last page past the end of the column");
    free(rows);
    rh_param_set_column(block, 0, 0, column, bytes);
    rh_mem_set_response(rh_column_page_address(column, 1) + 128, 0, RH_RESP_DECERR);
    code = rh_ref_read_side(block, 0, &rows, &count, &error_address);
    EXPECT(code == RH_CODE_BUS_ERROR && error_address == rh_column_page_address(column, 1) + 128,
           "read error on a value line");
    free(rows);
    rh_mem_clear_responses();
  }
}

// ============================================================================
// BUILD AND PROBE BY HAND
// ============================================================================
// Build keys 5, 7, 5, null, 9 with row identifiers 100 to 104, then probe
// keys 5, 6, 9, null, 7 with row identifiers 200 to 204.
static int post_job(int index, int opcode, int join, int new_table, int release, rh_u64 block,
                    rh_u64 output) {
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, index);
  rh_desc_write(descriptor, rh_desc_control(opcode, join, 0, 0, new_table, release), block, output, 0);
  rh_desc_post_dirty(descriptor, 0xA5);
  return 0;
}

static void page_job(rh_u64 block, rh_u64 column, int set, rh_u64 base) {
  rh_u64 bytes = rh_column_write(column, set, 16, 1, 2);
  rh_param_clear(block);
  rh_param_set_config(block, 0);
  rh_param_set_seed(block, 0x5EED);
  rh_param_set_rowid_base(block, 0, base);
  rh_param_set_column(block, 0, 0, column, bytes);
  rh_param_set_output(block, RH_OUT_0, 0, 4096);
}

static void join_test(void) {
  static const rh_u64 inner[8] = {200, 100, 200, 102, 202, 104, 204, 101};
  static const rh_u64 semi[3] = {200, 202, 204};
  static const rh_u64 anti[2] = {201, 203};
  int build_keys = rh_keys_new();
  int probe_keys = rh_keys_new();
  rh_u64 descriptor;
  rh_u64 output;
  int job;
  int i;
  rh_mem_reset();
  rh_model_reset();
  rh_keys_push(build_keys, 5, 0);
  rh_keys_push(build_keys, 7, 0);
  rh_keys_push(build_keys, 5, 0);
  rh_keys_push(build_keys, 0, 1);
  rh_keys_push(build_keys, 9, 0);
  rh_keys_push(probe_keys, 5, 0);
  rh_keys_push(probe_keys, 6, 0);
  rh_keys_push(probe_keys, 9, 0);
  rh_keys_push(probe_keys, 0, 1);
  rh_keys_push(probe_keys, 7, 0);
  page_job(param_block(0), DATA_BASE, build_keys, 100);
  page_job(param_block(1), DATA_BASE + 0x10000, probe_keys, 200);

  // BUILD
  descriptor = rh_ring_desc_address(RING_BASE, 0);
  post_job(0, RH_OP_BUILD, 0, 1, 0, param_block(0), 0);
  job = rh_job_predict(2, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_flags(job) == 0, "BUILD succeeds");
  EXPECT(rh_job_rows_in(job) == 5 && rh_job_rows_out(job) == 4, "BUILD rows %llu %llu",
         rh_job_rows_in(job), rh_job_rows_out(job));
  EXPECT(rh_model_table_owner() == 2 && rh_model_table_state() == RH_TABLE_VALID, "ring 2 holds a valid table");
  EXPECT(rh_model_global_status_table() == ((1u << 3) | (2u << 4)), "global status table bits");
  engine_status(descriptor, RH_CODE_SUCCESS, 0, 5, 4, 0);
  EXPECT(rh_job_check(job) == 0, "matching BUILD status passes");
  rh_mem_write_u64(descriptor + 16, 5);
  EXPECT(quiet_check(job) == 1, "wrong ROWS_OUT is caught");
  rh_mem_write_u64(descriptor + 16, 4);
  rh_mem_write_u8(descriptor + 3, 0x80);
  EXPECT(quiet_check(job) == 1, "OWN left set is caught");

  // PROBE INNER, SEMI AND ANTI
  for (i = 0; i < 3; i++) {
    static const int joins[3] = {RH_JOIN_INNER, RH_JOIN_SEMI, RH_JOIN_ANTI};
    static const rh_u64 *expected[3] = {inner, semi, anti};
    static const int records[3] = {4, 3, 2};
    static const int record_bytes[3] = {16, 8, 8};
    rh_u64 length = (rh_u64)(records[i] * record_bytes[i]);
    int word;
    output = OUTPUT_BASE + 0x1000 * (rh_u64)i;
    descriptor = rh_ring_desc_address(RING_BASE, 1 + i);
    post_job(1 + i, RH_OP_PROBE, joins[i], 0, 0, param_block(1), output);
    job = rh_job_predict(2, descriptor, 0);
    EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "PROBE join %d code 0x%x", joins[i], rh_job_code(job));
    EXPECT(rh_job_rows_in(job) == 5 && rh_job_rows_out(job) == (rh_u64)records[i], "PROBE join %d rows out %llu",
           joins[i], rh_job_rows_out(job));
    EXPECT(rh_job_output_length(job) == length, "PROBE join %d output length", joins[i]);
    for (word = 0; word < (int)(length / 8); word++) rh_mem_write_u64(output + 8 * (rh_u64)word, expected[i][word]);
    engine_status(descriptor, RH_CODE_SUCCESS, 0, 5, (rh_u64)records[i], 0);
    EXPECT(rh_job_check(job) == 0, "PROBE join %d matches the hand result", joins[i]);
    rh_mem_write_u8(output + length - 1, 0x77);
    EXPECT(quiet_check(job) == 1, "PROBE join %d wrong output byte is caught", joins[i]);
  }

  // TABLE RULES
  descriptor = rh_ring_desc_address(RING_BASE, 4);
  post_job(4, RH_OP_PROBE, RH_JOIN_INNER, 0, 0, param_block(1), OUTPUT_BASE);
  job = rh_job_predict(3, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_TABLE_ERROR && rh_job_rows_in(job) == 0, "PROBE from a ring without the table");
  post_job(4, RH_OP_BUILD, 0, 0, 0, param_block(0), 0);
  job = rh_job_predict(3, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_TABLE_ERROR, "BUILD without NEW from a ring without the table");
  EXPECT(rh_model_table_state() == RH_TABLE_VALID, "another ring's reject leaves the table valid");
  for (i = 0; i < 7; i++) {
    post_job(4, RH_OP_BUILD, 0, 0, 0, param_block(0), 0);
    job = rh_job_predict(2, descriptor, 0);
    EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "BUILD %d of 8 succeeds", i + 2);
  }
  EXPECT(rh_model_table_rows() == 32, "eight BUILDs of 4 rows, got %d", rh_model_table_rows());
  post_job(4, RH_OP_BUILD, 0, 0, 0, param_block(0), 0);
  job = rh_job_predict(2, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_TABLE_ERROR, "ninth BUILD");
  EXPECT(rh_model_table_state() == RH_TABLE_INVALID, "ninth BUILD invalidates");
  post_job(4, RH_OP_PROBE, RH_JOIN_INNER, 0, 1, param_block(1), OUTPUT_BASE);
  job = rh_job_predict(2, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_TABLE_ERROR, "PROBE on an invalid table");
  EXPECT(rh_model_table_owner() == -1, "RELEASE frees the table whatever the outcome");

  // DESCRIPTOR RULES
  post_job(4, RH_OP_SORT, 0, 0, 0, param_block(1), OUTPUT_BASE);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_UNSUPPORTED && rh_job_rows_out(job) == 0, "SORT is unsupported");
  post_job(4, 9, 0, 0, 0, param_block(1), OUTPUT_BASE);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "opcode 9");
  post_job(4, RH_OP_BUILD, 0, 1, 0, param_block(1) + 8, 0);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "misaligned parameter block");
  rh_desc_write(descriptor, rh_desc_control(RH_OP_BUILD, 0, 0, 1, 1, 0), param_block(0), 0, 0);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "CHAIN set in ring mode");
  rh_desc_write(descriptor, rh_desc_control(RH_OP_BUILD, 0, 0, 0, 1, 0), param_block(0), 0, 0);
  job = rh_job_predict(0, descriptor, 1);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "CHAIN clear in chain mode");
  rh_model_reset();
}

// ============================================================================
// RECORD INPUT
// ============================================================================
static void record_test(void) {
  int keys = rh_keys_new();
  rh_u64 block = param_block(2);
  rh_u64 stream = DATA_BASE + 0x40000;
  rh_u64 nulls = DATA_BASE + 0x50000;
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 5);
  rh_u64 length;
  int job;
  rh_mem_reset();
  rh_model_reset();
  rh_keys_gen_sequential(keys, 10, 1, 1);
  rh_keys_set(keys, 4, 5, 1);
  length = rh_records_write(stream, keys, -1, -1, 700, 64, 0);
  EXPECT(length == 160, "ten one-key records");
  EXPECT(rh_null_array_write(nulls, keys, -1) == 10, "null array length");
  rh_param_clear(block);
  rh_param_set_config(block, RH_CFG_SIDE_A_RECORDS | RH_CFG_SIDE_A_NULLS);
  rh_param_set_column(block, 0, 0, stream, length);
  rh_param_set_column(block, 0, 1, nulls, 10);
  post_job(5, RH_OP_BUILD, 0, 1, 0, block, 0);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_rows_in(job) == 10 && rh_job_rows_out(job) == 9,
         "record BUILD skips the null row");
  rh_param_set_column(block, 0, 1, nulls, 9);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "null array length differs from the record count");
  rh_param_set_column(block, 0, 1, nulls, 10);
  rh_param_set_column(block, 0, 0, stream, length - 8);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "record length not a multiple of 16");
  rh_model_reset();
}

// ============================================================================
// CAPACITY
// ============================================================================
static void capacity_test(void) {
  int keys = rh_keys_new();
  int same = rh_keys_new();
  rh_u64 block = param_block(3);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 6);
  int added;
  int job;
  rh_mem_reset();
  rh_model_reset();

  // 17 distinct keys for one pair of buckets: 16 ways, then overflow
  added = rh_keys_gen_targeted(keys, 17, 0x5EED, 64, 0, 3, 10, 20, 1);
  EXPECT(added == 17, "targeted keys found %d", added);
  rh_keys_push(keys, 0x1234, 0);
  page_job(block, DATA_BASE, keys, 0);
  rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, keys, 64, 1, 5));
  post_job(6, RH_OP_BUILD, 0, 1, 0, block, 0);
  job = rh_job_predict(4, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_flags(job) == RH_FLAG_TABLE_OVERFLOW,
         "seventeenth key overflows, code 0x%x flags 0x%x", rh_job_code(job), rh_job_flags(job));
  EXPECT(rh_job_rows_in(job) == 18 && rh_job_rows_out(job) == 16, "rows %llu %llu", rh_job_rows_in(job),
         rh_job_rows_out(job));
  EXPECT(rh_model_table_state() == RH_TABLE_RECOVERY, "table marked for recovery");
  post_job(6, RH_OP_PROBE, RH_JOIN_INNER, 0, 0, block, OUTPUT_BASE);
  job = rh_job_predict(4, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_UNSUPPORTED, "PROBE on a table marked for recovery");

  // one key 2,050 times: one way and 2,048 duplicates fit
  rh_model_reset();
  rh_keys_gen_equal(same, 2050, 42);
  page_job(block, DATA_BASE, same, 0);
  rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, same, 8, 0, 1000));
  post_job(6, RH_OP_BUILD, 0, 1, 0, block, 0);
  job = rh_job_predict(4, descriptor, 0);
  EXPECT(rh_job_flags(job) == RH_FLAG_TABLE_OVERFLOW && rh_job_rows_out(job) == 2049,
         "duplicate region overflow after %llu rows", rh_job_rows_out(job));

  // 70,000 uniform keys overflow before the 65,536 ways are full
  rh_model_reset();
  rh_keys_clear(keys);
  rh_keys_gen_uniform(keys, 70000, 11);
  page_job(block, DATA_BASE, keys, 0);
  rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, keys, 64, 0, 4096));
  job = rh_job_predict(4, descriptor, 0);
  EXPECT(rh_job_flags(job) == RH_FLAG_TABLE_OVERFLOW && rh_job_rows_out(job) > 32768 &&
             rh_job_rows_out(job) < 65536,
         "uniform keys overflow at %llu rows", rh_job_rows_out(job));
  printf("selftest: uniform 64-bit keys overflowed after %llu of 65536 ways\n", rh_job_rows_out(job));
  rh_model_reset();
}

// ============================================================================
// SORT AND PARTITION
// ============================================================================
static void reference_test(void) {
  rh_row_t rows[6] = {{3, 0, 10, 0, 0}, {1, 0, 11, 0, 0}, {3, 0, 9, 0, 0},
                      {1, 0, 11, 0, 0}, {2, 5, 1, 0, 0},  {2, 4, 2, 0, 0}};
  static const rh_u64 sorted_rowid[6] = {11, 11, 2, 1, 9, 10};
  rh_row_t out[6];
  uint64_t offsets[17];
  int i;
  rh_ref_sort(rows, 6);
  for (i = 0; i < 6; i++) EXPECT(rows[i].rowid == sorted_rowid[i], "sorted row %d", i);
  rh_ref_partition(rows, 6, 7, 0, 0, 4, out, offsets);
  EXPECT(offsets[0] == 0 && offsets[16] == 6 * 16, "partition offsets span the output");
  for (i = 0; i < 6; i++) {
    rh_u64 field = (rh_hash(7, out[i].key0, 0, 0) >> 32) & 15;
    EXPECT(offsets[field] <= 16 * (uint64_t)i && 16 * (uint64_t)i < offsets[field + 1], "row %d in its partition", i);
  }
}

// ============================================================================
// RANDOM JOIN AGAINST A NESTED LOOP
// ============================================================================
// Two key columns of widths 6 (unsigned) and 3 (signed) give many equal keys.
static rh_u64 masked(int set, int index, int width) {
  return rh_keys_value(set, index) & ((1ull << width) - 1);
}

static void random_join_test(rh_u64 seed) {
  const int build_rows = 600;
  const int probe_rows = 500;
  int build0 = rh_keys_new();
  int build1 = rh_keys_new();
  int probe0 = rh_keys_new();
  int probe1 = rh_keys_new();
  rh_u64 build_block = param_block(4);
  rh_u64 probe_block = param_block(5);
  rh_u64 column = DATA_BASE;
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 7);
  rh_u64 *expected = (rh_u64 *)malloc(sizeof(rh_u64) * 2 * (size_t)build_rows * (size_t)probe_rows);
  int join;
  int job;
  rh_mem_reset();
  rh_model_reset();
  rh_keys_gen_uniform(build0, build_rows, seed);
  rh_keys_gen_uniform(build1, build_rows, seed + 1);
  rh_keys_gen_uniform(probe0, probe_rows, seed + 2);
  rh_keys_gen_uniform(probe1, probe_rows, seed + 3);
  rh_keys_set_nulls(build0, 30, seed + 4);
  rh_keys_set_nulls(build1, 30, seed + 5);
  rh_keys_set_nulls(probe0, 30, seed + 6);
  rh_keys_set_nulls(probe1, 30, seed + 7);

  // BUILD FROM PAGES OF MIXED SIZES
  rh_param_clear(build_block);
  rh_param_set_config(build_block, RH_CFG_KEY1_ENABLE | RH_CFG_KEY1_SIGNED);
  rh_param_set_seed(build_block, seed);
  rh_param_set_rowid_base(build_block, 0, 1000);
  rh_param_set_column(build_block, 0, 0, column, rh_column_write(column, build0, 6, 1, 77));
  column += 0x10000;
  rh_param_set_column(build_block, 0, 1, column, rh_column_write(column, build1, 3, 1, 200));
  column += 0x10000;
  rh_desc_write(descriptor, rh_desc_control(RH_OP_BUILD, 0, 0, 1, 1, 0), build_block, 0, 0);
  job = rh_job_predict(6, descriptor, 1);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_flags(job) == 0, "random BUILD");

  // PROBE FROM RECORDS, OUTPUT 0 AT WORD 20 IN CHAIN MODE
  rh_param_clear(probe_block);
  rh_param_set_config(probe_block, RH_CFG_KEY1_ENABLE | RH_CFG_KEY1_SIGNED | RH_CFG_SIDE_A_RECORDS |
                                       RH_CFG_SIDE_A_NULLS);
  rh_param_set_seed(probe_block, seed);
  rh_keys_mask(probe0, 6);
  rh_keys_mask(probe1, 3);
  {
    int rowids = rh_keys_new();
    int i;
    for (i = 0; i < probe_rows; i++) rh_keys_push(rowids, 90000 + 3 * (rh_u64)i, 0);
    rh_u64 stream = column;
    rh_u64 length = 0;
    for (i = 0; i < probe_rows; i++) {
      rh_mem_write_u64(stream + length, rh_keys_value(probe0, i));
      rh_mem_write_u64(stream + length + 8, rh_normalize(rh_keys_value(probe1, i), 3, 1));
      rh_mem_write_u64(stream + length + 16, rh_keys_value(rowids, i));
      length += 24;
    }
    EXPECT(length == (rh_u64)probe_rows * 24, "record stream length");
    rh_param_set_column(probe_block, 0, 0, stream, length);
    rh_param_set_column(probe_block, 0, 1, column + 0x10000, rh_null_array_write(column + 0x10000, probe0, probe1));
  }
  rh_param_set_output(probe_block, RH_OUT_0, OUTPUT_BASE, 1ull << 24);

  for (join = RH_JOIN_INNER; join <= RH_JOIN_ANTI; join++) {
    rh_u64 words = 0;
    rh_u64 i;
    int p;
    int b;
    int same = 1;
    for (p = 0; p < probe_rows; p++) {
      int found = 0;
      rh_u64 probe_rowid = 90000 + 3 * (rh_u64)p;
      int probe_null = rh_keys_is_null(probe0, p) || rh_keys_is_null(probe1, p);
      for (b = 0; b < build_rows && !probe_null; b++) {
        if (rh_keys_is_null(build0, b) || rh_keys_is_null(build1, b)) continue;
        if (masked(build0, b, 6) != masked(probe0, p, 6) || masked(build1, b, 3) != masked(probe1, p, 3)) continue;
        found++;
        if (join == RH_JOIN_INNER) {
          expected[words++] = probe_rowid;
          expected[words++] = 1000 + (rh_u64)b;
        }
      }
      if ((join == RH_JOIN_SEMI && found) || (join == RH_JOIN_ANTI && !found)) expected[words++] = probe_rowid;
    }
    rh_desc_write(descriptor, rh_desc_control(RH_OP_PROBE, join, 0, 1, 0, join == RH_JOIN_ANTI), probe_block,
                  0, 0);
    job = rh_job_predict(6, descriptor, 1);
    EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_output_address(job) == OUTPUT_BASE, "random PROBE %d", join);
    EXPECT(rh_job_output_length(job) == 8 * words, "random PROBE %d gave %llu bytes, nested loop %llu", join,
           rh_job_output_length(job), 8 * words);
    for (i = 0; i < 8 * words && same; i++) {
      same = rh_job_output_byte(job, i) == (int)((expected[i / 8] >> (8 * (i % 8))) & 0xFF);
    }
    EXPECT(same, "random PROBE %d output differs from the nested loop at byte %llu", join, i - 1);
    EXPECT(words > 0, "random PROBE %d produced rows", join);
  }
  EXPECT(rh_model_table_owner() == -1, "anti PROBE with RELEASE freed the table");
  free(expected);
  rh_model_reset();
}

// ============================================================================
// OUTPUT ERRORS
// ============================================================================
static void output_error_test(void) {
  int keys = rh_keys_new();
  rh_u64 block = param_block(6);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 8);
  int job;
  rh_mem_reset();
  rh_model_reset();
  rh_keys_gen_sequential(keys, 20, 0, 1);
  page_job(block, DATA_BASE, keys, 0);
  rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, keys, 16, 1, 2));
  post_job(8, RH_OP_BUILD, 0, 1, 0, block, 0);
  rh_job_predict(0, descriptor, 0);

  // 20 inner results need 320 bytes
  rh_param_set_output(block, RH_OUT_0, 0, 319);
  post_job(8, RH_OP_PROBE, RH_JOIN_INNER, 0, 0, block, OUTPUT_BASE);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "output one byte short");
  rh_param_set_output(block, RH_OUT_0, 0, 320);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "output exactly large enough");
  rh_mem_set_response(OUTPUT_BASE + 256, 1, RH_RESP_SLVERR);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_BUS_ERROR && rh_job_error_address(job) == OUTPUT_BASE + 256,
         "write error on the last output line");
  rh_mem_clear_responses();
  rh_mem_set_response(block + 128, 0, RH_RESP_DECERR);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_BUS_ERROR && rh_job_error_address(job) == block + 128,
         "read error on the parameter block");
  rh_mem_clear_responses();
  post_job(8, RH_OP_PROBE, RH_JOIN_INNER, 0, 0, block, OUTPUT_BASE + 32);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "misaligned output 0");
  post_job(8, RH_OP_PROBE, 3, 0, 0, block, OUTPUT_BASE);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "join kind 3");
  rh_model_reset();
}

// ============================================================================
// KEY GENERATORS
// ============================================================================
static void generator_test(void) {
  int keys = rh_keys_new();
  int i;
  int j;
  int nulls = 0;
  int bad = 0;
  rh_keys_gen_duplicates(keys, 400, 4, 3);
  for (i = 0; i < 400; i++) {
    int copies = 0;
    for (j = 0; j < 400; j++) copies += rh_keys_value(keys, i) == rh_keys_value(keys, j);
    if (copies != 4) bad++;
  }
  EXPECT(bad == 0, "every key appears 4 times, %d do not", bad);
  rh_keys_set_nulls(keys, 250, 4);
  for (i = 0; i < 400; i++) nulls += rh_keys_is_null(keys, i);
  EXPECT(nulls > 60 && nulls < 140, "a quarter null, got %d of 400", nulls);

  rh_keys_clear(keys);
  rh_keys_gen_corners(keys, 200, 12, 1, 5);
  for (i = 0; i < 200; i++) {
    rh_u64 value = rh_keys_value(keys, i);
    if (value != 0 && value != 1 && value != 0xFFF && value != 0x800 && value != 0x7FF) bad++;
  }
  EXPECT(bad == 0, "corner keys of width 12");

  rh_keys_clear(keys);
  EXPECT(rh_keys_gen_targeted(keys, 20, 77, 20, 1, 9, -1, 200, 8) == 20, "targeted keys");
  for (i = 0; i < 20; i++) {
    rh_u64 hash = rh_hash(77, rh_normalize(rh_keys_value(keys, i), 20, 1), 0, 0);
    if (rh_hash_bank(hash) != 9 || rh_hash_right(hash) != 200 || (rh_keys_value(keys, i) >> 20)) bad++;
    for (j = 0; j < i; j++) bad += rh_keys_value(keys, i) == rh_keys_value(keys, j);
  }
  EXPECT(bad == 0, "targeted keys hit bank 9, right bucket 200, and are distinct");
  EXPECT(rh_keys_gen_targeted(keys, 10, 77, 2, 0, -1, -1, -1, 8) == 0, "a 2-bit column has no key left to add");
}

int rh_model_selftest(void) {
  failures = 0;
  rh_model_selftest_core();
  memory_test();
  generator_test();
  page_test();
  join_test();
  record_test();
  capacity_test();
  reference_test();
  random_join_test(1);
  random_join_test(2);
  output_error_test();
  printf("selftest: %d failures\n", failures);
  return failures;
}

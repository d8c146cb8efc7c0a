#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../rh_model.h"
#include "../rh_model_table.h"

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
    if (rh_keys_is_null(big, (int)i)) expected = 0;  // a null key reads as 0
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
  rh_mem_write_u8(descriptor + 3, 0);

  // A corrected error named by the test puts FLAGS bit 2 into the prediction
  rh_job_expect_corrected(job, 1);
  EXPECT(rh_job_flags(job) == RH_FLAG_CORRECTED && rh_job_status_word(job) == 0x0401,
         "corrected BUILD predicts FLAGS 0x%x, status 0x%x", rh_job_flags(job), rh_job_status_word(job));
  EXPECT(quiet_check(job) == 1, "FLAGS bit 2 missing is caught");
  rh_mem_write_u8(descriptor + 1, RH_FLAG_CORRECTED);
  EXPECT(rh_job_check(job) == 0, "FLAGS bit 2 set passes");
  rh_job_expect_corrected(job, 0);
  EXPECT(rh_job_flags(job) == 0 && quiet_check(job) == 1, "FLAGS bit 2 not expected is caught");
  rh_mem_write_u8(descriptor + 1, 0);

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
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "SORT of pages without scratch");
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
  EXPECT(rh_job_code(job) == RH_CODE_SCRATCH, "PROBE on a marked table without scratch, code 0x%x", rh_job_code(job));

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
// OVERFLOW CHUNKS SHARED BY SEVERAL KEYS
// ============================================================================
static const rh_u64 CHUNK_SEED = 0x5EED;

// Keys of one bank, which share its 512 overflow chunks
static void same_bank_keys(rh_u64 *keys, int count) {
  rh_u64 candidate = 1000;
  int bank = rh_hash_bank(rh_hash(CHUNK_SEED, candidate, 0, 0));
  int found = 0;
  for (; found < count; candidate++) {
    if (rh_hash_bank(rh_hash(CHUNK_SEED, candidate, 0, 0)) == bank) keys[found++] = candidate;
  }
}

// Rows of keys[i] repeated copies[i] times, key by key, with row identifiers from base
static rh_u64 chunk_block(int index, const rh_u64 *keys, const int *copies, int count, rh_u64 base) {
  int set = rh_keys_new();
  rh_u64 block = param_block(index);
  rh_u64 column = DATA_BASE + 0x100000 * (rh_u64)index;
  int i;
  int j;
  for (i = 0; i < count; i++) {
    for (j = 0; j < copies[i]; j++) rh_keys_push(set, keys[i], 0);
  }
  rh_param_clear(block);
  rh_param_set_config(block, 0);
  rh_param_set_seed(block, CHUNK_SEED);
  rh_param_set_rowid_base(block, 0, base);
  rh_param_set_column(block, 0, 0, column, rh_column_write(column, set, 64, 0, 512));
  return block;
}

static int chunk_build(int index, int new_table, const rh_u64 *keys, const int *copies, int count,
                       rh_u64 base) {
  rh_u64 block = chunk_block(index, keys, copies, count, base);
  post_job(index, RH_OP_BUILD, 0, new_table, 0, block, 0);
  return rh_job_predict(5, rh_ring_desc_address(RING_BASE, index), 0);
}

// Worked by hand from the rules of the overflow region. K1 with 4 duplicates holds two
// chunks (the 4th fills the first and takes the second), K2 with 1 holds one, and K3 with
// 2,036 holds the other 509, so every chunk is taken although the bank holds 2,041
// duplicates. K1 and K2 can then fill their open chunks, and the duplicate that fills each
// closes its chain. A first duplicate of K4 finds no chunk.
static void chunk_rule_test(void) {
  rh_u64 keys[5];
  static const int first_copies[3] = {5, 2, 2037};
  static const int second_copies[3] = {3, 2, 1};
  static const int third_copies[2] = {1, 1};
  static const int probe_copies[5] = {1, 1, 1, 1, 1};
  static const rh_u64 k1_rowids[9] = {0x1000, 0x1001, 0x1002, 0x1003, 0x1004, 0x2000, 0x2001, 0x2002, 0x3000};
  int over_copies[3] = {5, 2, 2038};
  rh_u64 block;
  int job;
  int i;
  rh_mem_reset();
  rh_model_reset();
  same_bank_keys(keys, 5);

  // TAKING EVERY CHUNK
  job = chunk_build(0, 1, keys, first_copies, 3, 0x1000);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_flags(job) == 0 && rh_job_rows_out(job) == 2044,
         "512 chunks for three keys, code 0x%x flags 0x%x rows %llu", rh_job_code(job), rh_job_flags(job),
         rh_job_rows_out(job));
  job = chunk_build(1, 0, keys + 0, second_copies, 2, 0x2000);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_flags(job) == 0, "open chunks of K1 and K2 take rows, flags 0x%x",
         rh_job_flags(job));
  {
    rh_u64 k4[1];
    int one[1] = {1};
    k4[0] = keys[3];
    job = chunk_build(2, 0, k4, one, 1, 0x2100);
    EXPECT(rh_job_flags(job) == 0, "a new key takes a way with every chunk taken, flags 0x%x", rh_job_flags(job));
  }
  job = chunk_build(3, 0, keys, third_copies, 2, 0x3000);
  EXPECT(rh_job_flags(job) == 0 && rh_job_rows_out(job) == 2, "the duplicates that fill the last chunks fit, flags 0x%x",
         rh_job_flags(job));

  // PROBE OF EVERY KEY AND A MISS
  block = chunk_block(4, keys, probe_copies, 5, 0x9000);
  rh_param_set_output(block, RH_OUT_0, 0, 0x10000);
  post_job(4, RH_OP_PROBE, RH_JOIN_INNER, 0, 0, block, OUTPUT_BASE);
  job = rh_job_predict(5, rh_ring_desc_address(RING_BASE, 4), 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_rows_out(job) == 9 + 5 + 2037 + 1,
         "PROBE after the chains closed, code 0x%x rows %llu", rh_job_code(job), rh_job_rows_out(job));
  for (i = 0; i < 9; i++) {
    rh_u64 build_rowid = 0;
    int b;
    for (b = 7; b >= 0; b--) build_rowid = (build_rowid << 8) | (rh_u64)rh_job_output_byte(job, 16 * (rh_u64)i + 8 + (rh_u64)b);
    EXPECT(build_rowid == k1_rowids[i], "K1 match %d is build row 0x%llx", i, build_rowid);
  }

  // CLOSED CHAINS AND NO FREE CHUNK
  job = chunk_build(5, 0, keys, third_copies, 1, 0x4000);
  EXPECT(rh_job_flags(job) == RH_FLAG_TABLE_OVERFLOW, "a duplicate of K1 after its chain closed overflows, flags 0x%x",
         rh_job_flags(job));
  rh_model_reset();
  job = chunk_build(0, 1, keys, first_copies, 3, 0x1000);
  {
    rh_u64 k4[1];
    int two[1] = {2};
    k4[0] = keys[3];
    job = chunk_build(1, 0, k4, two, 1, 0x5000);
    EXPECT(rh_job_flags(job) == RH_FLAG_TABLE_OVERFLOW && rh_job_rows_out(job) == 1,
           "the first duplicate of K4 finds no chunk, flags 0x%x rows %llu", rh_job_flags(job), rh_job_rows_out(job));
  }
  rh_model_reset();
  job = chunk_build(0, 1, keys, over_copies, 3, 0x1000);
  EXPECT(rh_job_flags(job) == RH_FLAG_TABLE_OVERFLOW && rh_job_rows_out(job) == 2044,
         "the 2,037th duplicate of K3 overflows, flags 0x%x rows %llu", rh_job_flags(job), rh_job_rows_out(job));

  // A key with 5 duplicates holds two chunks, so one with 2,041 gets 510 and stores 2,040
  {
    int pair_copies[2] = {6, 2042};
    rh_model_reset();
    job = chunk_build(0, 1, keys, pair_copies, 2, 0x1000);
    EXPECT(rh_job_flags(job) == RH_FLAG_TABLE_OVERFLOW && rh_job_rows_out(job) == 6 + 2041,
           "2,041st duplicate beside a key of 5, flags 0x%x rows %llu", rh_job_flags(job), rh_job_rows_out(job));
    pair_copies[1] = 2041;
    rh_model_reset();
    job = chunk_build(0, 1, keys, pair_copies, 2, 0x1000);
    EXPECT(rh_job_flags(job) == 0, "2,040 duplicates beside a key of 5 fit, flags 0x%x", rh_job_flags(job));
  }

  // 513 keys of one bank with one duplicate each: the 513th finds no chunk
  {
    static rh_u64 many[513];
    static int twice[513];
    int k;
    same_bank_keys(many, 513);
    for (k = 0; k < 513; k++) twice[k] = 2;
    rh_model_reset();
    job = chunk_build(0, 1, many, twice, 513, 0x1000);
    EXPECT(rh_job_flags(job) == RH_FLAG_TABLE_OVERFLOW && rh_job_rows_out(job) == 1025,
           "513 keys with one duplicate each, flags 0x%x rows %llu", rh_job_flags(job), rh_job_rows_out(job));
    job = chunk_build(1, 1, many, twice, 512, 0x1000);
    EXPECT(rh_job_flags(job) == 0, "512 keys with one duplicate each fit, flags 0x%x", rh_job_flags(job));
  }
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

// ============================================================================
// PARTITION
// ============================================================================
// Expected bytes are built here by scanning the rows once per partition, which
// is independent of the counting pass of the model.
typedef struct {
  int rows;
  int two_keys;
  int records;
  int input_nulls;
  int output_nulls;
  int fanout_log2;
  int radix_shift;
  int width;
  int is_signed;
  int domain;  // keys drawn from 0 to domain - 1, 0 for uniform 64-bit keys
  rh_u64 seed;
} part_case_t;

typedef struct {
  rh_u64 key0;
  rh_u64 key1;
  rh_u64 rowid;
  int flags;
} part_row_t;

static const rh_u64 OUT1_BASE = 0xC00000;
static const rh_u64 OUT2_BASE = 0xE00000;

static void put_bytes(unsigned char *bytes, rh_u64 value) {
  int i;
  for (i = 0; i < 8; i++) bytes[i] = (unsigned char)(value >> (8 * i));
}

static int buffer_same(int job, int index, const unsigned char *expected, rh_u64 length) {
  rh_u64 i;
  if (rh_job_buffer_length(job, index) != length) return 0;
  for (i = 0; i < length; i++) {
    if (rh_job_buffer_byte(job, index, i) != expected[i]) return 0;
  }
  return 1;
}

// Writes the case's side A and parameter block; fills rows with the values the engine sees.
static void part_setup(const part_case_t *c, rh_u64 block, part_row_t *rows, int key_sets[2]) {
  rh_u64 config = 0;
  rh_u64 state = c->seed;
  int k;
  int i;
  for (k = 0; k < 2; k++) {
    key_sets[k] = rh_keys_new();
    for (i = 0; i < c->rows; i++) {
      rh_u64 value = next_random(&state);
      if (c->domain) value %= (rh_u64)c->domain;
      rh_keys_push(key_sets[k], value, c->input_nulls && next_random(&state) % 8 == 0);
    }
    if (c->width < 64) rh_keys_mask(key_sets[k], c->width);
  }
  rh_param_clear(block);
  rh_param_set_seed(block, c->seed * 7 + 1);
  rh_param_set_rowid_base(block, 0, 0x100000000ull + c->seed);
  if (c->two_keys) config |= RH_CFG_KEY1_ENABLE;
  if (c->output_nulls) config |= RH_CFG_OUTPUT_NULLS;
  config |= rh_config_field("FANOUT_LOG2", (rh_u64)c->fanout_log2);
  config |= rh_config_field("RADIX_SHIFT", (rh_u64)c->radix_shift);
  if (c->records) {
    rh_u64 length = rh_records_write(DATA_BASE, key_sets[0], c->two_keys ? key_sets[1] : -1, -1,
                                     0x100000000ull + c->seed, c->width, c->is_signed);
    config |= RH_CFG_SIDE_A_RECORDS;
    rh_param_set_column(block, 0, 0, DATA_BASE, length);
    if (c->input_nulls) {
      config |= RH_CFG_SIDE_A_NULLS;
      rh_param_set_column(block, 0, 1, DATA_BASE + 0x80000,
                          rh_null_array_write(DATA_BASE + 0x80000, key_sets[0], c->two_keys ? key_sets[1] : -1));
    }
  } else {
    if (c->is_signed) config |= RH_CFG_KEY0_SIGNED | RH_CFG_KEY1_SIGNED;
    rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, key_sets[0], c->width, c->input_nulls, 97));
    if (c->two_keys) {
      rh_param_set_column(block, 0, 1, DATA_BASE + 0x80000,
                          rh_column_write(DATA_BASE + 0x80000, key_sets[1], c->width, c->input_nulls, 97));
    }
  }
  rh_param_set_config(block, config);
  for (i = 0; i < c->rows; i++) {
    int null0 = rh_keys_is_null(key_sets[0], i);
    int null1 = c->two_keys && rh_keys_is_null(key_sets[1], i);
    rows[i].key0 = null0 ? 0 : rh_normalize(rh_keys_value(key_sets[0], i), c->width, c->is_signed);
    rows[i].key1 = !c->two_keys || null1 ? 0 : rh_normalize(rh_keys_value(key_sets[1], i), c->width, c->is_signed);
    rows[i].rowid = 0x100000000ull + c->seed + (rh_u64)i;
    rows[i].flags = null0 | (null1 << 1);
  }
}

static void part_case(const part_case_t *c) {
  rh_u64 block = param_block(7);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 9);
  rh_u64 size = c->two_keys ? 24 : 16;
  int fanout = 1 << c->fanout_log2;
  part_row_t *rows = (part_row_t *)calloc((size_t)c->rows + 1, sizeof(part_row_t));
  unsigned char *out0 = (unsigned char *)calloc((size_t)((rh_u64)c->rows * size) + 1, 1);
  unsigned char *out1 = (unsigned char *)calloc((size_t)(fanout + 1) * 8, 1);
  unsigned char *out2 = (unsigned char *)calloc((size_t)c->rows + 1, 1);
  int key_sets[2];
  rh_u64 written = 0;
  int nonempty = 0;
  int job;
  int p;
  int i;
  rh_mem_reset();
  rh_model_reset();
  part_setup(c, block, rows, key_sets);
  rh_param_set_output(block, RH_OUT_0, 0, (rh_u64)c->rows * size);
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE, (rh_u64)(fanout + 1) * 8);
  rh_param_set_output(block, RH_OUT_2, OUT2_BASE, c->output_nulls ? (rh_u64)c->rows : 0);

  // EXPECTED, ONE SCAN PER PARTITION
  for (p = 0; p < fanout; p++) {
    int count = 0;
    put_bytes(out1 + 8 * p, written * size);
    for (i = 0; i < c->rows; i++) {
      rh_u64 hash = rh_hash(c->seed * 7 + 1, rows[i].key0, rows[i].key1, c->two_keys);
      if ((int)((hash >> (32 + c->radix_shift)) & (rh_u64)(fanout - 1)) != p) continue;
      put_bytes(out0 + written * size, rows[i].key0);
      if (c->two_keys) put_bytes(out0 + written * size + 8, rows[i].key1);
      put_bytes(out0 + written * size + size - 8, rows[i].rowid);
      out2[written] = (unsigned char)rows[i].flags;
      written++;
      count++;
    }
    nonempty += count > 0;
  }
  put_bytes(out1 + 8 * fanout, written * size);

  post_job(9, RH_OP_PARTITION, 0, 0, 0, block, OUTPUT_BASE);
  job = rh_job_predict(3, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "PARTITION case seed %llu code 0x%x", c->seed, rh_job_code(job));
  EXPECT(rh_job_rows_in(job) == (rh_u64)c->rows && rh_job_rows_out(job) == (rh_u64)c->rows,
         "PARTITION case seed %llu rows %llu %llu", c->seed, rh_job_rows_in(job), rh_job_rows_out(job));
  EXPECT(buffer_same(job, 0, out0, (rh_u64)c->rows * size), "PARTITION case seed %llu output 0", c->seed);
  EXPECT(buffer_same(job, 1, out1, (rh_u64)(fanout + 1) * 8), "PARTITION case seed %llu offset table", c->seed);
  EXPECT(buffer_same(job, 2, out2, c->output_nulls ? (rh_u64)c->rows : 0), "PARTITION case seed %llu null array",
         c->seed);
  if (c->rows > 2 * fanout && !c->domain) {
    EXPECT(nonempty > fanout / 2, "PARTITION case seed %llu fills only %d of %d partitions", c->seed, nonempty, fanout);
  }

  // THE CHECKER ON OUTPUTS 0 TO 2
  rh_mem_write_bytes(OUTPUT_BASE, out0, (size_t)((rh_u64)c->rows * size));
  rh_mem_write_bytes(OUT1_BASE, out1, (size_t)(fanout + 1) * 8);
  rh_mem_write_bytes(OUT2_BASE, out2, (size_t)c->rows);
  engine_status(descriptor, RH_CODE_SUCCESS, 0, (rh_u64)c->rows, (rh_u64)c->rows, 0);
  EXPECT(rh_job_check(job) == 0, "PARTITION case seed %llu checks clean", c->seed);
  rh_mem_write_u8(OUT1_BASE + 8 * (rh_u64)fanout, rh_mem_read_u8(OUT1_BASE + 8 * (rh_u64)fanout) ^ 1);
  EXPECT(quiet_check(job) == 1, "PARTITION case seed %llu wrong total offset is caught", c->seed);
  rh_mem_write_bytes(OUT1_BASE, out1, (size_t)(fanout + 1) * 8);
  if (c->output_nulls && c->rows) {
    rh_mem_write_u8(OUT2_BASE + (rh_u64)c->rows - 1, out2[c->rows - 1] ^ 4);
    EXPECT(quiet_check(job) == 1, "PARTITION case seed %llu wrong null byte is caught", c->seed);
  }
  free(rows);
  free(out0);
  free(out1);
  free(out2);
  rh_model_reset();
}

// Partition of 64-bit key 0 under seed 0x5EED at fan-out 16, radix shift 0, worked from the
// hash vectors: keys 0, 1, 2 and 3 with row identifiers 40 to 43.
static void partition_hand_test(void) {
  rh_u64 block = param_block(7);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 9);
  int keys = rh_keys_new();
  int field[4];
  int job;
  int i;
  rh_mem_reset();
  rh_model_reset();
  rh_keys_gen_sequential(keys, 4, 0, 1);
  rh_param_clear(block);
  rh_param_set_seed(block, 0x5EED);
  rh_param_set_rowid_base(block, 0, 40);
  rh_param_set_config(block, rh_config_field("FANOUT_LOG2", 4));
  rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, keys, 64, 0, 0));
  rh_param_set_output(block, RH_OUT_0, 0, 64);
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE, 17 * 8);
  post_job(9, RH_OP_PARTITION, 0, 0, 0, block, OUTPUT_BASE);
  for (i = 0; i < 4; i++) field[i] = (int)((rh_hash(0x5EED, (rh_u64)i, 0, 0) >> 32) & 15);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_output_length(job) == 64, "hand PARTITION");
  for (i = 0; i <= 16; i++) {
    int before = 0;
    int k;
    rh_u64 entry = 0;
    int byte;
    for (k = 0; k < 4; k++) before += field[k] < i;
    for (byte = 7; byte >= 0; byte--) entry = (entry << 8) | (rh_u64)rh_job_buffer_byte(job, 1, 8 * (rh_u64)i + byte);
    EXPECT(entry == 16 * (rh_u64)before, "hand PARTITION offset %d is %llu", i, entry);
  }
  rh_model_reset();
}

static void partition_rules_test(void) {
  static const struct {
    int fanout_log2;
    int radix_shift;
    int code;
  } rule[] = {{3, 0, RH_CODE_DESC_ERROR}, {9, 0, RH_CODE_DESC_ERROR},  {0, 0, RH_CODE_DESC_ERROR},
              {4, 28, RH_CODE_SUCCESS},   {4, 29, RH_CODE_DESC_ERROR}, {8, 24, RH_CODE_SUCCESS},
              {8, 25, RH_CODE_DESC_ERROR}, {6, 63, RH_CODE_DESC_ERROR}, {5, 27, RH_CODE_SUCCESS}};
  rh_u64 block = param_block(7);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 9);
  int keys = rh_keys_new();
  rh_u64 bytes;
  size_t r;
  int job;
  rh_mem_reset();
  rh_model_reset();
  rh_keys_gen_sequential(keys, 50, 7, 3);
  rh_keys_set_nulls(keys, 100, 2);
  bytes = rh_column_write(DATA_BASE, keys, 20, 1, 16);
  for (r = 0; r < sizeof rule / sizeof rule[0]; r++) {
    rh_param_clear(block);
    rh_param_set_config(block, rh_config_field("FANOUT_LOG2", (rh_u64)rule[r].fanout_log2) |
                                   rh_config_field("RADIX_SHIFT", (rh_u64)rule[r].radix_shift));
    rh_param_set_column(block, 0, 0, DATA_BASE, bytes);
    rh_param_set_output(block, RH_OUT_0, 0, 800);
    rh_param_set_output(block, RH_OUT_1, OUT1_BASE, 257 * 8);
    post_job(9, RH_OP_PARTITION, 0, 0, 0, block, OUTPUT_BASE);
    job = rh_job_predict(1, descriptor, 0);
    EXPECT(rh_job_code(job) == rule[r].code, "FANOUT_LOG2 %d RADIX_SHIFT %d gave 0x%x", rule[r].fanout_log2,
           rule[r].radix_shift, rh_job_code(job));
    if (rule[r].code == RH_CODE_DESC_ERROR) {
      EXPECT(rh_job_rows_in(job) == 0 && rh_job_rows_out(job) == 0, "rejected PARTITION counts no rows");
    }
  }

  // SIZES AT CAPACITY AND ONE BYTE SHORT: 50 rows of 16 bytes, 17 entries, 50 null bytes
  rh_param_set_config(block, rh_config_field("FANOUT_LOG2", 4) | RH_CFG_OUTPUT_NULLS);
  rh_param_set_output(block, RH_OUT_0, 0, 800);
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE, 136);
  rh_param_set_output(block, RH_OUT_2, OUT2_BASE, 50);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_buffer_length(job, 2) == 50, "every output at capacity");
  rh_param_set_output(block, RH_OUT_0, 0, 799);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "output 0 one byte short");
  rh_param_set_output(block, RH_OUT_0, 0, 800);
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE, 135);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "offset table one byte short");
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE, 136);
  rh_param_set_output(block, RH_OUT_2, OUT2_BASE, 49);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "null array one byte short");
  rh_param_set_config(block, rh_config_field("FANOUT_LOG2", 4));
  rh_param_set_output(block, RH_OUT_2, OUT2_BASE + 8, 0);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_buffer_length(job, 2) == 0,
         "output 2 is not used without OUTPUT_NULLS");
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE + 32, 136);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "misaligned offset table");
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE, 136);

  // WRITE AND READ ERRORS
  rh_mem_set_response(OUT1_BASE + 64, 1, RH_RESP_SLVERR);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_BUS_ERROR && rh_job_error_address(job) == OUT1_BASE + 64,
         "write error on the offset table");
  rh_mem_clear_responses();
  rh_mem_set_response(rh_column_page_address(DATA_BASE, 2) + 64, 0, RH_RESP_SLVERR);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_BUS_ERROR &&
             rh_job_error_address(job) == rh_column_page_address(DATA_BASE, 2) + 64,
         "read error in the first pass");
  rh_mem_clear_responses();

  // NO ROWS
  rh_keys_clear(keys);
  rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, keys, 20, 1, 16));
  rh_param_set_output(block, RH_OUT_0, 0, 0);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_output_length(job) == 0 &&
             rh_job_buffer_length(job, 1) == 136 && rh_job_buffer_byte(job, 1, 128) == 0,
         "empty PARTITION writes an offset table of zeros");
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE, 0);
  job = rh_job_predict(1, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "empty PARTITION still needs its offset table");
  rh_model_reset();
}

static void partition_test(void) {
  static const part_case_t cases[] = {
      // rows two_keys records in_nulls out_nulls log2 shift width signed domain seed
      {700, 0, 0, 0, 0, 4, 0, 64, 0, 0, 1},      {700, 0, 0, 1, 1, 8, 24, 64, 0, 0, 2},
      {500, 1, 0, 1, 1, 6, 13, 17, 1, 0, 3},     {500, 1, 1, 1, 1, 5, 27, 64, 0, 0, 4},
      {300, 0, 1, 0, 1, 7, 5, 64, 0, 0, 5},      {200, 0, 0, 1, 0, 4, 28, 8, 1, 3, 6},
      {600, 1, 1, 0, 0, 8, 0, 64, 0, 40, 7},     {1, 0, 0, 0, 1, 4, 0, 64, 0, 0, 8},
      {900, 0, 0, 0, 0, 8, 16, 32, 0, 0, 9},     {64, 0, 1, 1, 1, 4, 2, 64, 0, 1, 10}};
  size_t i;
  partition_hand_test();
  partition_rules_test();
  for (i = 0; i < sizeof cases / sizeof cases[0]; i++) part_case(&cases[i]);
}

// ============================================================================
// FILTER BY HAND
// ============================================================================
// Eight rows: key 0 signed width 8, key 1 unsigned width 32, filter column
// unsigned width 16, row identifiers 500 to 507.
//   row      0    1    2    3    4    5    6    7
//   key 0   -3    5    0  127 -128 null   2    5
//   key 1  100  200  300 null  200  300  100  200
//   filter  10   20 null   40   50   60   70   80
static const rh_u64 hand_key0[8] = {0xFD, 5, 0, 127, 0x80, 9, 2, 5};
static const rh_u64 hand_key1[8] = {100, 200, 300, 7, 200, 300, 100, 200};
static const rh_u64 hand_filter[8] = {10, 20, 33, 40, 50, 60, 70, 80};

static rh_u64 s8(rh_u64 raw) { return rh_normalize(raw, 8, 1); }

static void filter_setup(rh_u64 block, int records) {
  int key0 = rh_keys_new();
  int key1 = rh_keys_new();
  int filter = rh_keys_new();
  rh_u64 config = RH_CFG_KEY1_ENABLE | RH_CFG_KEY0_SIGNED | RH_CFG_OUTPUT_NULLS;
  int i;
  for (i = 0; i < 8; i++) {
    rh_keys_push(key0, hand_key0[i], i == 5);
    rh_keys_push(key1, hand_key1[i], i == 3);
    rh_keys_push(filter, hand_filter[i], i == 2);
  }
  rh_param_clear(block);
  rh_param_set_rowid_base(block, 0, 500);
  if (records) {
    // key 1 is written already normalized, so the record writer sees width 8 signed for key 0 only
    rh_u64 offset = 0;
    for (i = 0; i < 8; i++, offset += 24) {
      rh_mem_write_u64(DATA_BASE + offset, s8(hand_key0[i]));
      rh_mem_write_u64(DATA_BASE + offset + 8, hand_key1[i]);
      rh_mem_write_u64(DATA_BASE + offset + 16, 500 + (rh_u64)i);
    }
    rh_param_set_column(block, 0, 0, DATA_BASE, offset);
    rh_param_set_column(block, 0, 1, DATA_BASE + 0x10000, rh_null_array_write(DATA_BASE + 0x10000, key0, key1));
    config |= RH_CFG_SIDE_A_RECORDS | RH_CFG_SIDE_A_NULLS;
  } else {
    rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, key0, 8, 1, 3));
    rh_param_set_column(block, 0, 1, DATA_BASE + 0x10000, rh_column_write(DATA_BASE + 0x10000, key1, 32, 1, 5));
    rh_param_set_column(block, 0, 3, DATA_BASE + 0x20000, rh_column_write(DATA_BASE + 0x20000, filter, 16, 1, 0));
  }
  rh_param_set_config(block, config);
  rh_param_set_output(block, RH_OUT_0, 0, 8 * 24);
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE, 1);
  rh_param_set_output(block, RH_OUT_2, OUT2_BASE, 8);
}

static rh_u64 predicate_config(int column, int op) { return 1 | ((rh_u64)column << 1) | ((rh_u64)op << 3); }

// Runs the job and compares it with the rows in the selection mask.
static void filter_expect(rh_u64 block, int mask, const char *name) {
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 10);
  unsigned char records[8 * 24];
  unsigned char nulls[8];
  rh_u64 selected = 0;
  int job;
  int i;
  for (i = 0; i < 8; i++) {
    if (!((mask >> i) & 1)) continue;
    put_bytes(records + 24 * selected, i == 5 ? 0 : s8(hand_key0[i]));
    put_bytes(records + 24 * selected + 8, i == 3 ? 0 : hand_key1[i]);
    put_bytes(records + 24 * selected + 16, 500 + (rh_u64)i);
    nulls[selected] = (unsigned char)((i == 5) | ((i == 3) << 1));
    selected++;
  }
  post_job(10, RH_OP_FILTER, 0, 0, 0, block, OUTPUT_BASE);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "FILTER %s code 0x%x", name, rh_job_code(job));
  EXPECT(rh_job_rows_in(job) == 8 && rh_job_rows_out(job) == selected, "FILTER %s rows %llu %llu", name,
         rh_job_rows_in(job), rh_job_rows_out(job));
  EXPECT(buffer_same(job, 0, records, 24 * selected), "FILTER %s records", name);
  EXPECT(rh_job_buffer_length(job, 1) == 1 && rh_job_buffer_byte(job, 1, 0) == mask, "FILTER %s bitmap 0x%x", name,
         rh_job_buffer_byte(job, 1, 0));
  EXPECT(buffer_same(job, 2, nulls, selected), "FILTER %s null array", name);
}

static void filter_hand_test(int records) {
  rh_u64 block = param_block(8);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 10);
  int job;
  int i;
  rh_mem_reset();
  rh_model_reset();
  filter_setup(block, records);

  filter_expect(block, 0xFF, "without predicates");
  rh_param_set_predicate(block, 2, predicate_config(0, 0), s8(0xFD), s8(5));
  filter_expect(block, 0xC7, "key 0 from -3 to 5");
  rh_param_set_predicate(block, 2, predicate_config(0, 2), s8(5), 0);
  filter_expect(block, 0x5D, "key 0 unequal to 5, a null never holds");
  rh_param_set_predicate(block, 2, predicate_config(0, 1), s8(0x80), 0);
  filter_expect(block, 0x10, "key 0 equal to -128");
  rh_param_set_predicate(block, 2, predicate_config(1, 3), 0, 0);
  rh_param_set_set_value(block, 0, 100);
  filter_expect(block, 0x00, "an empty set");
  rh_param_set_set_value(block, 1, 300);
  rh_param_set_predicate(block, 2, predicate_config(1, 3), 0, 2);
  filter_expect(block, 0x65, "key 1 in {100, 300}");
  for (i = 0; i < 15; i++) rh_param_set_set_value(block, i, 1000 + (rh_u64)i);
  rh_param_set_set_value(block, 15, 200);
  rh_param_set_predicate(block, 2, predicate_config(1, 3), 0, 0xFFE0 | 16);
  filter_expect(block, 0x92, "key 1 matching the sixteenth set value");
  rh_param_set_predicate(block, 2, predicate_config(1, 3), 0, 15);
  filter_expect(block, 0x00, "the sixteenth value outside a set of 15");
  rh_param_set_predicate(block, 2, 0, 0, 0);
  if (!records) {
    rh_param_set_predicate(block, 0, predicate_config(2, 1), 50, 0);
    filter_expect(block, 0x10, "filter column equal to 50");
    rh_param_set_predicate(block, 0, predicate_config(2, 2), 20, 0);
    filter_expect(block, 0xF9, "filter column unequal to 20, a null never holds");

    // FOUR PREDICATES
    rh_param_set_predicate(block, 0, predicate_config(1, 0), 0, ~0ull);
    rh_param_set_predicate(block, 1, predicate_config(1, 2), 200, 0);
    rh_param_set_predicate(block, 2, predicate_config(2, 0), 20, 70);
    rh_param_set_predicate(block, 3, predicate_config(0, 2), s8(0x80), 0);
    filter_expect(block, 0x40, "four predicates");
    rh_param_set_predicate(block, 3, predicate_config(0, 2) & ~1ull, s8(0x80), 0);
    filter_expect(block, 0x60, "a disabled predicate");
  }

  // OUTPUT SIZES
  filter_setup(block, records);
  rh_param_set_output(block, RH_OUT_0, 0, 8 * 24 - 1);
  post_job(10, RH_OP_FILTER, 0, 0, 0, block, OUTPUT_BASE);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "FILTER output 0 one byte short");
  rh_param_set_output(block, RH_OUT_0, 0, 8 * 24);
  rh_param_set_output(block, RH_OUT_2, OUT2_BASE, 7);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "FILTER output 2 one byte short");
  rh_param_set_output(block, RH_OUT_2, OUT2_BASE, 8);
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE + 8, 0);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_buffer_length(job, 1) == 0,
         "FILTER without a bitmap ignores the output 1 address");

  // THE CHECKER ON THE BITMAP
  rh_param_set_output(block, RH_OUT_1, OUT1_BASE, 1);
  job = rh_job_predict(5, descriptor, 0);
  for (i = 0; i < 8 * 24; i++) rh_mem_write_u8(OUTPUT_BASE + (rh_u64)i, rh_job_output_byte(job, (rh_u64)i));
  for (i = 0; i < 8; i++) rh_mem_write_u8(OUT2_BASE + (rh_u64)i, rh_job_buffer_byte(job, 2, (rh_u64)i));
  rh_mem_write_u8(OUT1_BASE, 0xFF);
  engine_status(descriptor, RH_CODE_SUCCESS, 0, 8, 8, 0);
  EXPECT(rh_job_check(job) == 0, "FILTER checks clean");
  rh_mem_write_u8(OUT1_BASE, 0x7F);
  EXPECT(quiet_check(job) == 1, "FILTER wrong bitmap is caught");
  rh_model_reset();
}

static void filter_rules_test(void) {
  rh_u64 block = param_block(8);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 10);
  int job;
  rh_mem_reset();
  rh_model_reset();
  filter_setup(block, 0);
  post_job(10, RH_OP_FILTER, 0, 0, 0, block, OUTPUT_BASE);
  rh_param_set_predicate(block, 1, predicate_config(3, 0), 0, 0);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR && rh_job_rows_in(job) == 0, "FILTER predicate on column 3");
  rh_param_set_predicate(block, 1, predicate_config(3, 0) & ~1ull, 0, 0);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "a disabled predicate on column 3 is ignored");
  rh_param_set_predicate(block, 1, predicate_config(0, 3), 0, 17);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "FILTER set of 17 values");
  rh_param_set_predicate(block, 1, predicate_config(0, 0), 0, 17);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "a range HI of 17 is no set count");
  rh_param_set_predicate(block, 1, predicate_config(2, 1), 0, 0);
  rh_param_set_column(block, 0, 3, DATA_BASE + 0x20000, 0);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "FILTER predicate on an absent filter column");
  rh_param_set_predicate(block, 1, predicate_config(1, 1), 0, 0);
  rh_param_set_config(block, RH_CFG_KEY0_SIGNED);
  rh_param_set_column(block, 0, 1, 0, 0);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "FILTER predicate on key 1 without KEY1_ENABLE");
  rh_param_set_predicate(block, 1, predicate_config(0, 1), 0, 0);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_output_length(job) == 0, "FILTER of one key");
  rh_model_reset();
}

static void filter_test(void) {
  filter_hand_test(0);
  filter_hand_test(1);
  filter_rules_test();
}

// ============================================================================
// SORT AND SMJ
// ============================================================================
// Expected orders here come from a merge sort on explicit tuples, and join
// results from a nested loop, both written apart from the model's executor.
static const rh_u64 SORT_OUT2 = 0xA00000;
static const rh_u64 SORT_SCRATCH = 0x1000000;

typedef struct {
  rh_u64 tuple[5];  // key 0 not null, key 0, key 1 not null, key 1, row identifier
  int flags;
} sort_entry_t;

static void store_u64(unsigned char *bytes, rh_u64 value) {
  int i;
  for (i = 0; i < 8; i++) bytes[i] = (unsigned char)(value >> (8 * i));
}

static int same_bytes(int job, int index, const unsigned char *expected, rh_u64 length) {
  rh_u64 i;
  if (rh_job_buffer_length(job, index) != length) return 0;
  for (i = 0; i < length; i++) {
    if (rh_job_buffer_byte(job, index, i) != expected[i]) return 0;
  }
  return 1;
}

static int tuple_before(const sort_entry_t *a, const sort_entry_t *b) {
  int i;
  for (i = 0; i < 5; i++) {
    if (a->tuple[i] != b->tuple[i]) return a->tuple[i] < b->tuple[i];
  }
  return 0;
}

static void tuple_sort(sort_entry_t *entries, int count) {
  sort_entry_t *buffer = (sort_entry_t *)malloc(sizeof(sort_entry_t) * (size_t)(count + 1));
  int width;
  for (width = 1; width < count; width *= 2) {
    int low;
    for (low = 0; low < count; low += 2 * width) {
      int middle = low + width < count ? low + width : count;
      int high = low + 2 * width < count ? low + 2 * width : count;
      int left = low;
      int right = middle;
      int out = low;
      while (left < middle && right < high) {
        buffer[out++] = tuple_before(&entries[right], &entries[left]) ? entries[right++] : entries[left++];
      }
      while (left < middle) buffer[out++] = entries[left++];
      while (right < high) buffer[out++] = entries[right++];
    }
    memcpy(entries, buffer, sizeof(sort_entry_t) * (size_t)count);
  }
  free(buffer);
}

static sort_entry_t sort_entry(rh_u64 key0, int null0, rh_u64 key1, int null1, rh_u64 rowid) {
  sort_entry_t entry;
  entry.tuple[0] = !null0;
  entry.tuple[1] = null0 ? 0 : key0;
  entry.tuple[2] = !null1;
  entry.tuple[3] = null1 ? 0 : key1;
  entry.tuple[4] = rowid;
  entry.flags = null0 | (null1 << 1);
  return entry;
}

static void sort_param(rh_u64 block, rh_u64 config, rh_u64 output_capacity, rh_u64 nulls_capacity,
                       rh_u64 scratch_capacity) {
  rh_param_clear(block);
  rh_param_set_config(block, config);
  rh_param_set_output(block, RH_OUT_0, 0, output_capacity);
  rh_param_set_output(block, RH_OUT_2, SORT_OUT2, nulls_capacity);
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH, scratch_capacity);
}

static int sort_predict(int opcode, int join, rh_u64 block) {
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 9);
  rh_desc_write(descriptor, rh_desc_control(opcode, join, 0, 0, 0, 0), block, OUTPUT_BASE, 0);
  rh_desc_post(descriptor);
  return rh_job_predict(3, descriptor, 0);
}

// Signed 8-bit keys with nulls from pages, then two keys from records whose null
// array marks keys that hold other values in the stream.
static void sort_hand_test(void) {
  static const rh_u64 raw[7] = {5, 0xFD, 7, 127, 0x80, 0, 5};
  static const int nulls[7] = {0, 0, 1, 0, 0, 1, 0};
  static const rh_u64 sorted_key[7] = {0, 0, 0x7FFFFFFFFFFFFF80ull, 0x7FFFFFFFFFFFFFFDull, 0x8000000000000005ull,
                                       0x8000000000000005ull, 0x800000000000007Full};
  static const rh_u64 sorted_rowid[7] = {102, 105, 104, 101, 100, 106, 103};
  static const rh_u64 stream[6][3] = {{~0ull, 1, 7}, {5, 9, 3}, {5, 0, 3}, {0x1234, 2, 1}, {~0ull, 1, ~0ull}, {5, 4, 2}};
  static const int stream_nulls[6] = {0, 2, 0, 1, 0, 0};
  static const rh_u64 stream_sorted[6][3] = {{0, 2, 1}, {5, 0, 3}, {5, 0, 3}, {5, 4, 2}, {~0ull, 1, 7}, {~0ull, 1, ~0ull}};
  static const unsigned char stream_sorted_nulls[6] = {1, 2, 0, 0, 0, 0};
  unsigned char expected[7 * 24];
  unsigned char expected_nulls[7];
  rh_u64 block = param_block(10);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 9);
  int keys = rh_keys_new();
  int job;
  int i;
  rh_mem_reset();
  rh_model_reset();

  // PAGES, ONE SIGNED KEY
  for (i = 0; i < 7; i++) rh_keys_push(keys, raw[i], nulls[i]);
  sort_param(block, RH_CFG_KEY0_SIGNED | RH_CFG_OUTPUT_NULLS, 112, 7, 7 * 17 + 128);
  rh_param_set_rowid_base(block, 0, 100);
  rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, keys, 8, 1, 3));
  for (i = 0; i < 7; i++) {
    store_u64(expected + 16 * i, sorted_key[i]);
    store_u64(expected + 16 * i + 8, sorted_rowid[i]);
    expected_nulls[i] = (unsigned char)(i < 2);
  }
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_rows_in(job) == 7 && rh_job_rows_out(job) == 7,
         "hand SORT code 0x%x rows %llu %llu", rh_job_code(job), rh_job_rows_in(job), rh_job_rows_out(job));
  EXPECT(same_bytes(job, 0, expected, 112), "hand SORT output 0");
  EXPECT(rh_job_buffer_address(job, 2) == SORT_OUT2 && same_bytes(job, 2, expected_nulls, 7), "hand SORT output 2");
  engine_status(descriptor, RH_CODE_SUCCESS, 0, 7, 7, 0);
  rh_mem_write_bytes(OUTPUT_BASE, expected, 112);
  rh_mem_write_bytes(SORT_OUT2, expected_nulls, 7);
  EXPECT(rh_job_check(job) == 0, "hand SORT engine result passes");
  rh_mem_write_u8(SORT_OUT2 + 1, 0);
  EXPECT(quiet_check(job) == 1, "a wrong null array byte is caught");
  rh_mem_write_u8(SORT_OUT2 + 1, 1);
  rh_mem_write_u64(OUTPUT_BASE + 16 * 4 + 8, 106);
  EXPECT(quiet_check(job) > 0, "two equal keys out of row identifier order are caught");

  // RECORDS, TWO KEYS, NO SCRATCH AT 256 ROWS OR FEWER
  for (i = 0; i < 6; i++) {
    rh_mem_write_u64(DATA_BASE + 0x1000 + 24 * (rh_u64)i, stream[i][0]);
    rh_mem_write_u64(DATA_BASE + 0x1000 + 24 * (rh_u64)i + 8, stream[i][1]);
    rh_mem_write_u64(DATA_BASE + 0x1000 + 24 * (rh_u64)i + 16, stream[i][2]);
    rh_mem_write_u8(DATA_BASE + 0x2000 + (rh_u64)i, stream_nulls[i]);
    store_u64(expected + 24 * i, stream_sorted[i][0]);
    store_u64(expected + 24 * i + 8, stream_sorted[i][1]);
    store_u64(expected + 24 * i + 16, stream_sorted[i][2]);
  }
  sort_param(block, RH_CFG_KEY1_ENABLE | RH_CFG_SIDE_A_RECORDS | RH_CFG_SIDE_A_NULLS | RH_CFG_OUTPUT_NULLS, 144,
             6, 0);
  rh_param_set_column(block, 0, 0, DATA_BASE + 0x1000, 144);
  rh_param_set_column(block, 0, 1, DATA_BASE + 0x2000, 6);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "record SORT without scratch, code 0x%x", rh_job_code(job));
  EXPECT(same_bytes(job, 0, expected, 144), "record SORT output 0, nulls first and all-ones last");
  EXPECT(same_bytes(job, 2, stream_sorted_nulls, 6), "record SORT output 2");
  rh_model_reset();
}

// Each size exactly met and one byte short, and the DESC_ERROR and fault rules.
static void sort_rules_test(void) {
  rh_u64 block = param_block(11);
  rh_u64 stream = DATA_BASE;
  rh_u64 nulls = DATA_BASE + 0x10000;
  rh_u64 state = 5;
  int keys = rh_keys_new();
  int job;
  int i;
  rh_mem_reset();
  rh_model_reset();
  for (i = 0; i < 300; i++) {
    rh_mem_write_u64(stream + 16 * (rh_u64)i, next_random(&state) % 50);
    rh_mem_write_u64(stream + 16 * (rh_u64)i + 8, (rh_u64)i);
    rh_mem_write_u8(nulls + (rh_u64)i, i % 7 == 0);
  }

  // RECORD INPUT SIZES
  sort_param(block, RH_CFG_SIDE_A_RECORDS, 256 * 16, 0, 0);
  rh_param_set_column(block, 0, 0, stream, 256 * 16);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "256 records need no scratch");
  rh_param_set_output(block, RH_OUT_0, 0, 256 * 16 - 1);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "output 0 one byte short");
  sort_param(block, RH_CFG_SIDE_A_RECORDS | RH_CFG_SIDE_A_NULLS | RH_CFG_OUTPUT_NULLS, 257 * 16, 257,
             257 * 17 + 128);
  rh_param_set_column(block, 0, 0, stream, 257 * 16);
  rh_param_set_column(block, 0, 1, nulls, 257);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_buffer_length(job, 2) == 257,
         "257 records with exact output 2 and scratch, code 0x%x", rh_job_code(job));
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH, 257 * 17 + 127);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "scratch one byte short");
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH, 257 * 17 + 128);
  rh_param_set_output(block, RH_OUT_2, SORT_OUT2, 256);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "output 2 one byte short");
  rh_param_set_output(block, RH_OUT_2, SORT_OUT2, 257);

  // DESCRIPTOR RULES
  rh_param_set_column(block, 0, 1, nulls, 256);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "null array shorter than the records");
  rh_param_set_column(block, 0, 1, nulls, 257);
  rh_param_set_column(block, 0, 0, stream, 257 * 16 - 8);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "record length not a multiple of 16");
  rh_param_set_column(block, 0, 0, stream, 257 * 16);
  rh_param_set_output(block, RH_OUT_2, SORT_OUT2 + 8, 257);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "misaligned output 2");
  rh_param_set_output(block, RH_OUT_2, SORT_OUT2, 257);
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH + 32, 257 * 17 + 128);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "misaligned scratch in use");
  sort_param(block, RH_CFG_SIDE_A_RECORDS, 4096, 0, 0);
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH + 32, 0);
  rh_param_set_column(block, 0, 0, stream, 100 * 16);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "misaligned scratch not in use");

  // FAULTS
  sort_param(block, RH_CFG_SIDE_A_RECORDS, 300 * 16, 0, 300 * 17 + 128);
  rh_param_set_column(block, 0, 0, stream, 300 * 16);
  rh_mem_set_response(stream + 64 * 30, 0, RH_RESP_DECERR);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_BUS_ERROR && rh_job_error_address(job) == stream + 64 * 30,
         "read error on the record stream");
  rh_mem_clear_responses();
  rh_mem_set_response(OUTPUT_BASE + 64 * 40, 1, RH_RESP_SLVERR);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_BUS_ERROR, "write error on output 0");
  rh_mem_clear_responses();
  rh_mem_set_response(SORT_SCRATCH + 64 * 50, 1, RH_RESP_SLVERR);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_BUS_ERROR && rh_job_error_address(job) == SORT_SCRATCH + 64 * 50,
         "write error on scratch");
  rh_mem_clear_responses();
  rh_mem_set_response(SORT_SCRATCH + ((300 * 17 + 128 + 63) & ~63ull), 0, RH_RESP_SLVERR);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "a fault past the scratch a job needs is not met");
  rh_mem_clear_responses();

  // PAGE INPUT ALWAYS USES SCRATCH
  sort_param(block, 0, 0, 0, 128);
  rh_param_set_column(block, 0, 0, DATA_BASE + 0x20000, 0);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_rows_in(job) == 0, "page SORT of no rows");
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH, 127);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "page SORT of no rows with 127 bytes of scratch");
  rh_keys_gen_sequential(keys, 40, 9, 3);
  sort_param(block, 0, 40 * 16, 0, 40 * 17 + 128);
  rh_param_set_column(block, 0, 0, DATA_BASE + 0x20000, rh_column_write(DATA_BASE + 0x20000, keys, 20, 0, 16));
  rh_page_corrupt(rh_column_page_address(DATA_BASE + 0x20000, 1), RH_CORRUPT_CRC);
  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_PAGE_ERROR &&
             rh_job_error_address(job) == rh_column_page_address(DATA_BASE + 0x20000, 1),
         "page error in a SORT");
  rh_model_reset();
}

// Random rows in both input forms against the tuple merge sort.
static void sort_random_test(int records, rh_u64 seed) {
  const int rows = records ? 5000 : 3000;
  int two_keys = !records;
  rh_u64 size = two_keys ? 24 : 16;
  rh_u64 block = param_block(12);
  rh_u64 state = seed;
  sort_entry_t *entries = (sort_entry_t *)malloc(sizeof(sort_entry_t) * (size_t)rows);
  unsigned char *expected = (unsigned char *)malloc((size_t)(rows * size));
  unsigned char *expected_nulls = (unsigned char *)malloc((size_t)rows);
  int key0 = rh_keys_new();
  int key1 = rh_keys_new();
  int rowid = rh_keys_new();
  rh_u64 config = RH_CFG_OUTPUT_NULLS;
  int job;
  int i;
  rh_mem_reset();
  rh_model_reset();

  // INPUT
  for (i = 0; i < rows; i++) {
    rh_u64 value = records ? next_random(&state) : next_random(&state) % 40;
    if (i % 97 == 0) value = ~0ull;
    if (i % 89 == 0) value = 0;
    rh_keys_push(key0, value, next_random(&state) % 20 == 0);
    rh_keys_push(key1, next_random(&state) % 4, next_random(&state) % 20 == 0);
    rh_keys_push(rowid, next_random(&state) % (rh_u64)(rows / 2), 0);
  }
  if (records) {
    rh_u64 length = rh_records_write(DATA_BASE, key0, -1, rowid, 0, 64, 0);
    rh_u64 nulls = DATA_BASE + 0x100000;
    config |= RH_CFG_SIDE_A_RECORDS | RH_CFG_SIDE_A_NULLS;
    sort_param(block, config, (rh_u64)rows * size, (rh_u64)rows, (rh_u64)rows * (size + 1) + 128);
    rh_param_set_column(block, 0, 0, DATA_BASE, length);
    rh_param_set_column(block, 0, 1, nulls, rh_null_array_write(nulls, key0, -1));
  } else {
    rh_keys_mask(key0, 12);
    config |= RH_CFG_KEY1_ENABLE | RH_CFG_KEY0_SIGNED | RH_CFG_SIDE_A_ROWID_COL;
    sort_param(block, config, (rh_u64)rows * size, (rh_u64)rows, (rh_u64)rows * (size + 1) + 128);
    rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, key0, 12, 1, 700));
    rh_param_set_column(block, 0, 1, DATA_BASE + 0x40000, rh_column_write(DATA_BASE + 0x40000, key1, 5, 1, 1000));
    rh_param_set_column(block, 0, 2, DATA_BASE + 0x80000, rh_column_write(DATA_BASE + 0x80000, rowid, 64, 0, 512));
  }

  // EXPECTED ORDER
  for (i = 0; i < rows; i++) {
    rh_u64 value0 = records ? rh_keys_value(key0, i) : rh_normalize(rh_keys_value(key0, i), 12, 1);
    entries[i] = sort_entry(value0, rh_keys_is_null(key0, i), two_keys ? rh_keys_value(key1, i) : 0,
                            two_keys && rh_keys_is_null(key1, i), rh_keys_value(rowid, i));
  }
  tuple_sort(entries, rows);
  for (i = 0; i < rows; i++) {
    unsigned char *record = expected + (rh_u64)i * size;
    store_u64(record, entries[i].tuple[1]);
    if (two_keys) store_u64(record + 8, entries[i].tuple[3]);
    store_u64(record + size - 8, entries[i].tuple[4]);
    expected_nulls[i] = (unsigned char)entries[i].flags;
  }

  job = sort_predict(RH_OP_SORT, 0, block);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_rows_out(job) == (rh_u64)rows, "random SORT %d code 0x%x",
         records, rh_job_code(job));
  EXPECT(same_bytes(job, 0, expected, (rh_u64)rows * size), "random SORT %d output 0", records);
  EXPECT(same_bytes(job, 2, expected_nulls, (rh_u64)rows), "random SORT %d output 2", records);
  free(entries);
  free(expected);
  free(expected_nulls);
  rh_model_reset();
}

// Probe keys 7, null, 3, 7, 9, 3 (pages) against build keys 7, 3, 7 and a null
// that holds 9 in its record.
static void smj_hand_test(void) {
  static const rh_u64 probe_keys[6] = {7, 0, 3, 7, 9, 3};
  static const rh_u64 build_keys[4] = {7, 3, 7, 9};
  static const rh_u64 build_rowids[4] = {50, 40, 60, 70};
  static const rh_u64 inner[12] = {202, 40, 205, 40, 200, 50, 200, 60, 203, 50, 203, 60};
  static const rh_u64 semi[4] = {202, 205, 200, 203};
  static const rh_u64 anti[2] = {201, 204};
  static const rh_u64 *expected[3] = {inner, semi, anti};
  static const int words[3] = {12, 4, 2};
  rh_u64 block = param_block(13);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 9);
  int probe = rh_keys_new();
  int build = rh_keys_new();
  int rowids = rh_keys_new();
  int join;
  int job;
  int i;
  rh_mem_reset();
  rh_model_reset();
  for (i = 0; i < 6; i++) rh_keys_push(probe, probe_keys[i], i == 1);
  for (i = 0; i < 4; i++) {
    rh_keys_push(build, build_keys[i], i == 3);
    rh_keys_push(rowids, build_rowids[i], 0);
  }
  rh_param_clear(block);
  rh_param_set_config(block, RH_CFG_SIDE_B_RECORDS | RH_CFG_SIDE_B_NULLS);
  rh_param_set_rowid_base(block, 0, 200);
  rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, probe, 16, 1, 4));
  rh_param_set_column(block, 1, 0, DATA_BASE + 0x1000, rh_records_write(DATA_BASE + 0x1000, build, -1, rowids, 0, 16, 0));
  rh_param_set_column(block, 1, 1, DATA_BASE + 0x2000, rh_null_array_write(DATA_BASE + 0x2000, build, -1));
  rh_param_set_output(block, RH_OUT_0, 0, 96);
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH, 1024);

  for (join = RH_JOIN_INNER; join <= RH_JOIN_ANTI; join++) {
    unsigned char bytes[96];
    for (i = 0; i < words[join]; i++) store_u64(bytes + 8 * i, expected[join][i]);
    job = sort_predict(RH_OP_SMJ, join, block);
    EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_rows_in(job) == 10 &&
               rh_job_rows_out(job) == (rh_u64)(join == RH_JOIN_INNER ? 6 : words[join]),
           "hand SMJ %d code 0x%x rows %llu %llu", join, rh_job_code(job), rh_job_rows_in(job), rh_job_rows_out(job));
    EXPECT(same_bytes(job, 0, bytes, 8 * (rh_u64)words[join]), "hand SMJ %d output in key order", join);
    EXPECT(rh_job_buffer_length(job, 2) == 0, "SMJ writes no null array");
  }
  engine_status(descriptor, RH_CODE_SUCCESS, 0, 10, 2, 0);
  rh_mem_write_u64(OUTPUT_BASE, 201);
  rh_mem_write_u64(OUTPUT_BASE + 8, 204);
  EXPECT(rh_job_check(job) == 0, "hand SMJ anti engine result passes");
  rh_mem_write_u64(OUTPUT_BASE, 204);
  rh_mem_write_u64(OUTPUT_BASE + 8, 201);
  EXPECT(quiet_check(job) > 0, "anti rows in probe order instead of key order are caught");

  // SIZES: parts of 256 bytes hold 6 x 17 + 128
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH, 1023);
  job = sort_predict(RH_OP_SMJ, RH_JOIN_INNER, block);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "SMJ scratch one byte short");
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH, 1024);
  rh_param_set_output(block, RH_OUT_0, 0, 95);
  job = sort_predict(RH_OP_SMJ, RH_JOIN_INNER, block);
  EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "SMJ output 0 one byte short");
  rh_param_set_output(block, RH_OUT_0, 0, 96);
  rh_param_set_column(block, 1, 1, DATA_BASE + 0x2000, 3);
  job = sort_predict(RH_OP_SMJ, RH_JOIN_INNER, block);
  EXPECT(rh_job_code(job) == RH_CODE_DESC_ERROR, "side B null array length");
  rh_param_set_column(block, 1, 1, DATA_BASE + 0x2000, 4);
  rh_mem_set_response(SORT_SCRATCH + 512 + 64, 1, RH_RESP_DECERR);
  job = sort_predict(RH_OP_SMJ, RH_JOIN_INNER, block);
  EXPECT(rh_job_code(job) == RH_CODE_BUS_ERROR, "write error in scratch part 2");
  rh_mem_clear_responses();
  rh_model_reset();
}

typedef struct {
  sort_entry_t probe;
  sort_entry_t build;
} join_pair_t;

static int pair_compare(const void *a, const void *b) {
  const join_pair_t *x = (const join_pair_t *)a;
  const join_pair_t *y = (const join_pair_t *)b;
  if (tuple_before(&x->probe, &y->probe)) return -1;
  if (tuple_before(&y->probe, &x->probe)) return 1;
  if (tuple_before(&x->build, &y->build)) return -1;
  if (tuple_before(&y->build, &x->build)) return 1;
  return 0;
}

// Two narrow keys with nulls on both sides, probe pages against build records.
static void smj_random_test(rh_u64 seed) {
  const int probe_rows = 400;
  const int build_rows = 500;
  rh_u64 block = param_block(14);
  rh_u64 state = seed;
  int probe0 = rh_keys_new();
  int probe1 = rh_keys_new();
  int build0 = rh_keys_new();
  int build1 = rh_keys_new();
  int build_rowid = rh_keys_new();
  sort_entry_t *probe = (sort_entry_t *)malloc(sizeof(sort_entry_t) * probe_rows);
  sort_entry_t *build = (sort_entry_t *)malloc(sizeof(sort_entry_t) * build_rows);
  join_pair_t *pairs = (join_pair_t *)malloc(sizeof(join_pair_t) * probe_rows * build_rows);
  unsigned char *expected = (unsigned char *)malloc(16 * (size_t)probe_rows * build_rows);
  rh_u64 part;
  int join;
  int p;
  int b;
  rh_mem_reset();
  rh_model_reset();
  for (p = 0; p < probe_rows; p++) {
    rh_keys_push(probe0, next_random(&state) % 16, next_random(&state) % 25 == 0);
    rh_keys_push(probe1, next_random(&state) % 4, next_random(&state) % 25 == 0);
  }
  for (b = 0; b < build_rows; b++) {
    rh_keys_push(build0, next_random(&state) % 16, next_random(&state) % 25 == 0);
    rh_keys_push(build1, next_random(&state) % 4, next_random(&state) % 25 == 0);
    rh_keys_push(build_rowid, next_random(&state) % 300, 0);
  }
  part = ((rh_u64)build_rows * 25 + 128 + 63) & ~63ull;
  rh_param_clear(block);
  rh_param_set_config(block, RH_CFG_KEY1_ENABLE | RH_CFG_SIDE_B_RECORDS | RH_CFG_SIDE_B_NULLS);
  rh_param_set_rowid_base(block, 0, 1000);
  rh_param_set_column(block, 0, 0, DATA_BASE, rh_column_write(DATA_BASE, probe0, 4, 1, 150));
  rh_param_set_column(block, 0, 1, DATA_BASE + 0x10000, rh_column_write(DATA_BASE + 0x10000, probe1, 2, 1, 64));
  rh_param_set_column(block, 1, 0, DATA_BASE + 0x20000,
                      rh_records_write(DATA_BASE + 0x20000, build0, build1, build_rowid, 0, 64, 0));
  rh_param_set_column(block, 1, 1, DATA_BASE + 0x40000, rh_null_array_write(DATA_BASE + 0x40000, build0, build1));
  rh_param_set_output(block, RH_OUT_0, 0, 16ull * probe_rows * build_rows);
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH, 4 * part);
  for (p = 0; p < probe_rows; p++) {
    probe[p] = sort_entry(rh_keys_value(probe0, p), rh_keys_is_null(probe0, p), rh_keys_value(probe1, p),
                          rh_keys_is_null(probe1, p), 1000 + (rh_u64)p);
  }
  for (b = 0; b < build_rows; b++) {
    build[b] = sort_entry(rh_keys_value(build0, b), rh_keys_is_null(build0, b), rh_keys_value(build1, b),
                          rh_keys_is_null(build1, b), rh_keys_value(build_rowid, b));
  }

  for (join = RH_JOIN_INNER; join <= RH_JOIN_ANTI; join++) {
    size_t count = 0;
    size_t length = 0;
    size_t i;
    int job;

    // NESTED LOOP
    for (p = 0; p < probe_rows; p++) {
      int found = 0;
      for (b = 0; b < build_rows; b++) {
        if (probe[p].flags || build[b].flags) continue;
        if (probe[p].tuple[1] != build[b].tuple[1] || probe[p].tuple[3] != build[b].tuple[3]) continue;
        found++;
        if (join == RH_JOIN_INNER) {
          pairs[count].probe = probe[p];
          pairs[count++].build = build[b];
        }
      }
      if ((join == RH_JOIN_SEMI && found) || (join == RH_JOIN_ANTI && !found)) {
        pairs[count].probe = probe[p];
        pairs[count++].build = probe[p];
      }
    }
    qsort(pairs, count, sizeof(join_pair_t), pair_compare);
    for (i = 0; i < count; i++) {
      store_u64(expected + length, pairs[i].probe.tuple[4]);
      length += 8;
      if (join == RH_JOIN_INNER) {
        store_u64(expected + length, pairs[i].build.tuple[4]);
        length += 8;
      }
    }

    job = sort_predict(RH_OP_SMJ, join, block);
    EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_rows_out(job) == (rh_u64)count,
           "random SMJ %d code 0x%x rows out %llu, nested loop %d", join, rh_job_code(job), rh_job_rows_out(job),
           (int)count);
    EXPECT(same_bytes(job, 0, expected, (rh_u64)length), "random SMJ %d output", join);
    EXPECT(count > 0, "random SMJ %d has output", join);
  }
  rh_param_set_output(block, RH_OUT_SCRATCH, SORT_SCRATCH, 4 * part - 1);
  EXPECT(rh_job_code(sort_predict(RH_OP_SMJ, RH_JOIN_SEMI, block)) == RH_CODE_OVERFLOW,
         "random SMJ scratch one byte short");
  free(probe);
  free(build);
  free(pairs);
  free(expected);
  rh_model_reset();
}

// ============================================================================
// RECOVERY
// ============================================================================
// Expected results come from a nested loop over the hand-made rows, put in
// order by each probe row's sub-partition path, which the case names: the path
// of one key goes down to deep_depth, and below that every sub-partition is
// joined through the table. With fallback, the sub-partition of that key at
// depth 3 is in SMJ order instead.
static const rh_u64 RECOVERY_SCRATCH = 0x2000000;
static const rh_u64 RECOVERY_SEED = 0x5EED;

typedef struct {
  rh_u64 key;
  int null;
  rh_u64 rowid;
} hand_row_t;

typedef struct {
  hand_row_t build[2200];
  int builds[3];  // rows of each BUILD, in order
  int build_count;
  hand_row_t probe[64];
  int probe_count;
  rh_u64 deep_key;
  int deep_depth;  // 1 when no sub-partition overflows
  int fallback;
} recovery_case_t;

typedef struct {
  int order[3];  // sub-partition path, 0 below the key's depth
  int smj;
  int index;
} probe_place_t;

static int split_of(rh_u64 key, int depth) {
  return (int)((rh_hash(RECOVERY_SEED, key, 0, 0) >> (32 + 4 * (depth - 1))) & 15);
}

static void place_probe(const recovery_case_t *c, const hand_row_t *row, int index, probe_place_t *place) {
  rh_u64 key = row->null ? 0 : row->key;
  int depth;
  int along = 1;
  memset(place, 0, sizeof *place);
  place->index = index;
  for (depth = 1; depth <= 3; depth++) {
    if (depth == 1 || (along && depth <= c->deep_depth)) place->order[depth - 1] = split_of(key, depth);
    along = along && split_of(key, depth) == split_of(c->deep_key, depth);
  }
  place->smj = c->fallback && along;
}

static int place_before(const probe_place_t *a, const probe_place_t *b, const recovery_case_t *c) {
  int i;
  for (i = 0; i < 3; i++) {
    if (a->order[i] != b->order[i]) return a->order[i] < b->order[i];
  }
  if (a->smj && b->smj) {
    const hand_row_t *x = &c->probe[a->index];
    const hand_row_t *y = &c->probe[b->index];
    if (x->null != y->null) return x->null;
    if (!x->null && x->key != y->key) return x->key < y->key;
    return x->rowid < y->rowid;
  }
  return a->index < b->index;
}

static rh_u64 recovery_expect(const recovery_case_t *c, int join, unsigned char *bytes) {
  probe_place_t places[64];
  rh_u64 length = 0;
  int i;
  int j;
  for (i = 0; i < c->probe_count; i++) place_probe(c, &c->probe[i], i, &places[i]);
  for (i = 1; i < c->probe_count; i++) {
    for (j = i; j > 0 && place_before(&places[j], &places[j - 1], c); j--) {
      probe_place_t swap = places[j];
      places[j] = places[j - 1];
      places[j - 1] = swap;
    }
  }
  for (i = 0; i < c->probe_count; i++) {
    const hand_row_t *probe = &c->probe[places[i].index];
    int build_total = c->builds[0] + c->builds[1] + c->builds[2];
    rh_u64 matched[2200];
    int matches = 0;
    int b;
    for (b = 0; b < build_total && !probe->null; b++) {
      if (!c->build[b].null && c->build[b].key == probe->key) matched[matches++] = c->build[b].rowid;
    }
    // The build side of a sort-merge group is in row identifier order, as every key is equal.
    if (places[i].smj) {
      for (b = 1; b < matches; b++) {
        for (j = b; j > 0 && matched[j] < matched[j - 1]; j--) {
          rh_u64 swap = matched[j];
          matched[j] = matched[j - 1];
          matched[j - 1] = swap;
        }
      }
    }
    if (join == RH_JOIN_INNER) {
      for (b = 0; b < matches; b++) {
        store_u64(bytes + length, probe->rowid);
        store_u64(bytes + length + 8, matched[b]);
        length += 16;
      }
    } else if ((join == RH_JOIN_SEMI) == (matches > 0)) {
      store_u64(bytes + length, probe->rowid);
      length += 8;
    }
  }
  return length;
}

// BUILDs of pages with nulls and row identifier columns, the first with NEW
static void recovery_builds(const recovery_case_t *c) {
  rh_u64 address = DATA_BASE;
  int first = 0;
  int b;
  for (b = 0; b < c->build_count; b++) {
    rh_u64 block = param_block(20 + b);
    rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 10);
    int keys = rh_keys_new();
    int rowids = rh_keys_new();
    rh_u64 bytes;
    int i;
    int job;
    for (i = first; i < first + c->builds[b]; i++) {
      rh_keys_push(keys, c->build[i].key, c->build[i].null);
      rh_keys_push(rowids, c->build[i].rowid, 0);
    }
    rh_param_clear(block);
    rh_param_set_config(block, RH_CFG_SIDE_A_ROWID_COL);
    rh_param_set_seed(block, RECOVERY_SEED);
    bytes = rh_column_write(address, keys, 64, 1, 300);
    rh_param_set_column(block, 0, 0, address, bytes);
    address += (bytes + 4095) & ~4095ull;
    bytes = rh_column_write(address, rowids, 64, 0, 300);
    rh_param_set_column(block, 0, 2, address, bytes);
    address += (bytes + 4095) & ~4095ull;
    post_job(10, RH_OP_BUILD, 0, b == 0, 0, block, 0);
    job = rh_job_predict(5, descriptor, 0);
    EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "recovery case BUILD %d code 0x%x", b, rh_job_code(job));
    EXPECT((rh_job_flags(job) == RH_FLAG_TABLE_OVERFLOW) == (b == c->build_count - 1),
           "recovery case BUILD %d flags 0x%x", b, rh_job_flags(job));
    first += c->builds[b];
  }
}

// The probe side as records with a null array, or as pages
static void recovery_probe_block(const recovery_case_t *c, rh_u64 block, int records, rh_u64 output_capacity,
                                 rh_u64 scratch_capacity) {
  rh_u64 address = DATA_BASE + 0x800000;
  int keys = rh_keys_new();
  int rowids = rh_keys_new();
  int i;
  for (i = 0; i < c->probe_count; i++) {
    rh_keys_push(keys, c->probe[i].key, c->probe[i].null);
    rh_keys_push(rowids, c->probe[i].rowid, 0);
  }
  rh_param_clear(block);
  rh_param_set_seed(block, RECOVERY_SEED);
  if (records) {
    rh_u64 bytes = rh_records_write(address, keys, -1, rowids, 0, 64, 0);
    rh_param_set_config(block, RH_CFG_SIDE_A_RECORDS | RH_CFG_SIDE_A_NULLS);
    rh_param_set_column(block, 0, 0, address, bytes);
    rh_param_set_column(block, 0, 1, address + 0x10000, rh_null_array_write(address + 0x10000, keys, -1));
  } else {
    rh_u64 bytes = rh_column_write(address, keys, 64, 1, 7);
    rh_param_set_config(block, RH_CFG_SIDE_A_ROWID_COL);
    rh_param_set_column(block, 0, 0, address, bytes);
    rh_param_set_column(block, 0, 2, address + 0x10000, rh_column_write(address + 0x10000, rowids, 64, 0, 7));
  }
  rh_param_set_output(block, RH_OUT_0, 0, output_capacity);
  rh_param_set_output(block, RH_OUT_SCRATCH, RECOVERY_SCRATCH, scratch_capacity);
}

static rh_u64 recovery_scratch_need(const recovery_case_t *c) {
  int build_total = c->builds[0] + c->builds[1] + c->builds[2];
  return 8 * (rh_u64)(build_total + c->probe_count) * 17 + 16384;
}

// Every join kind on both probe input forms against the nested loop, each PROBE
// recovering the same marked table again.
static void recovery_case(const recovery_case_t *c, const char *name) {
  static unsigned char expected[80000];
  rh_u64 block = param_block(24);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 11);
  int join;
  rh_mem_reset();
  rh_model_reset();
  recovery_builds(c);
  EXPECT(rh_model_table_state() == RH_TABLE_RECOVERY, "%s: table marked for recovery", name);
  for (join = RH_JOIN_INNER; join <= RH_JOIN_ANTI; join++) {
    rh_u64 length = recovery_expect(c, join, expected);
    int records;
    for (records = 0; records < 2; records++) {
      rh_u64 rows_out = join == RH_JOIN_INNER ? length / 16 : length / 8;
      int flags = RH_FLAG_RECOVERED | (c->fallback ? RH_FLAG_SMJ_FALLBACK : 0);
      int job;
      recovery_probe_block(c, block, records, length, recovery_scratch_need(c));
      post_job(11, RH_OP_PROBE, join, 0, 0, block, OUTPUT_BASE);
      job = rh_job_predict(5, descriptor, 0);
      EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_flags(job) == flags,
             "%s join %d records %d: code 0x%x flags 0x%x", name, join, records, rh_job_code(job), rh_job_flags(job));
      EXPECT(rh_job_rows_in(job) == (rh_u64)c->probe_count && rh_job_rows_out(job) == rows_out,
             "%s join %d: rows %llu %llu, expected %d %llu", name, join, rh_job_rows_in(job), rh_job_rows_out(job),
             c->probe_count, rows_out);
      EXPECT(rh_model_recovery_depth() == c->deep_depth, "%s: depth %d, expected %d", name,
             rh_model_recovery_depth(), c->deep_depth);
      EXPECT(same_bytes(job, 0, expected, length), "%s join %d records %d: output differs from the nested loop",
             name, join, records);
      EXPECT(rh_model_table_state() == RH_TABLE_RECOVERY, "%s: still marked after success", name);
      rh_mem_write_bytes(OUTPUT_BASE, expected, (size_t)length);
      engine_status(descriptor, RH_CODE_SUCCESS, flags, (rh_u64)c->probe_count, rows_out, 0);
      EXPECT(rh_job_check(job) == 0, "%s join %d: the status a recovering engine writes passes", name, join);
      engine_status(descriptor, RH_CODE_SUCCESS, RH_FLAG_RECOVERED ^ flags, (rh_u64)c->probe_count, rows_out, 0);
      EXPECT(quiet_check(job) == 1, "%s join %d: wrong flags are caught", name, join);
    }
  }
}

static void recovery_add_key(recovery_case_t *c, rh_u64 key, int copies, rh_u64 *rowid) {
  int i;
  int b = c->build_count - 1;
  for (i = 0; i < copies; i++) {
    hand_row_t *row = &c->build[c->builds[0] + c->builds[1] + c->builds[2]];
    row->key = key;
    row->null = 0;
    row->rowid = (*rowid)++;
    c->builds[b]++;
  }
}

static void recovery_add_probe(recovery_case_t *c, rh_u64 key, int is_null, rh_u64 rowid) {
  c->probe[c->probe_count].key = is_null ? 0 : key;
  c->probe[c->probe_count].null = is_null;
  c->probe[c->probe_count].rowid = rowid;
  c->probe_count++;
}

// Two keys of one bank and one path down to depth - 1 that part at depth.
static void colliding_keys(int depth, rh_u64 *first, rh_u64 *second) {
  rh_u64 candidate;
  rh_u64 hash;
  int level;
  *first = 0x1000;
  hash = rh_hash(RECOVERY_SEED, *first, 0, 0);
  for (candidate = *first + 1;; candidate++) {
    rh_u64 other = rh_hash(RECOVERY_SEED, candidate, 0, 0);
    int same = rh_hash_bank(other) == rh_hash_bank(hash);
    for (level = 1; level < depth; level++) same = same && split_of(candidate, level) == split_of(*first, level);
    if (same && split_of(candidate, depth) != split_of(*first, depth)) break;
  }
  *second = candidate;
}

// The sort-merge fallback with its answer written out from the Recovery and SMJ sections.
// A heavy key and two near keys share one depth-3 sub-partition, and no other one has probe
// rows. The heavy key overflows at every depth, so the whole sub-partition is joined by
// sort-merge: keys in order (the near keys are the smaller ones), then probe row
// identifiers, then build row identifiers, which the BUILD gives in descending order.
static void recovery_fallback_known_answer(void) {
  static recovery_case_t c;
  static unsigned char expected[16 * 4300];
  static const int flags = RH_FLAG_RECOVERED | RH_FLAG_SMJ_FALLBACK;
  rh_u64 heavy = 0x42000000;
  rh_u64 near[2];
  rh_u64 candidate;
  rh_u64 block = param_block(25);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 11);
  int found = 0;
  int join;
  int i;
  memset(&c, 0, sizeof c);
  for (candidate = 1; found < 2; candidate++) {
    int depth;
    int same = 1;
    for (depth = 1; depth <= 3; depth++) same = same && split_of(candidate, depth) == split_of(heavy, depth);
    if (same) near[found++] = candidate;
  }
  EXPECT(near[1] < heavy, "near keys 0x%llx and 0x%llx below the heavy key", near[0], near[1]);

  c.build_count = 1;
  for (i = 0; i < 2100; i++) {
    c.build[i].key = heavy;
    c.build[i].rowid = 9099 - (rh_u64)i;
  }
  c.build[2100].key = near[1];
  c.build[2100].rowid = 900;
  c.builds[0] = 2101;
  recovery_add_probe(&c, heavy, 0, 30);
  recovery_add_probe(&c, near[0], 0, 20);
  recovery_add_probe(&c, near[1], 0, 25);
  recovery_add_probe(&c, heavy, 0, 12);
  rh_mem_reset();
  rh_model_reset();
  recovery_builds(&c);

  for (join = RH_JOIN_INNER; join <= RH_JOIN_ANTI; join++) {
    rh_u64 length = 0;
    int job;
    if (join == RH_JOIN_INNER) {
      static const rh_u64 probe_order[2] = {12, 30};
      int p;
      store_u64(expected, 25);
      store_u64(expected + 8, 900);
      length = 16;
      for (p = 0; p < 2; p++) {
        for (i = 0; i < 2100; i++) {
          store_u64(expected + length, probe_order[p]);
          store_u64(expected + length + 8, 7000 + (rh_u64)i);
          length += 16;
        }
      }
    } else if (join == RH_JOIN_SEMI) {
      store_u64(expected, 25);
      store_u64(expected + 8, 12);
      store_u64(expected + 16, 30);
      length = 24;
    } else {
      store_u64(expected, 20);
      length = 8;
    }
    recovery_probe_block(&c, block, join == RH_JOIN_SEMI, length, recovery_scratch_need(&c));
    post_job(11, RH_OP_PROBE, join, 0, 0, block, OUTPUT_BASE);
    job = rh_job_predict(5, descriptor, 0);
    EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_flags(job) == flags,
           "fallback known answer join %d: code 0x%x flags 0x%x", join, rh_job_code(job), rh_job_flags(job));
    EXPECT(rh_model_recovery_depth() == 3 && rh_model_recovery_fallback() == 1,
           "fallback known answer join %d: depth %d fallback %d", join, rh_model_recovery_depth(),
           rh_model_recovery_fallback());
    EXPECT(rh_job_output_length(job) == length && same_bytes(job, 0, expected, length),
           "fallback known answer join %d: output differs from the written answer", join);
  }
  rh_model_reset();
}

static void recovery_hand_test(void) {
  static recovery_case_t c;
  int targeted = rh_keys_new();
  rh_u64 rowid = 1000;
  rh_u64 first;
  rh_u64 second;
  int i;

  // Seventeen keys for one bucket pair over two BUILDs, with duplicates and a null
  memset(&c, 0, sizeof c);
  EXPECT(rh_keys_gen_targeted(targeted, 17, RECOVERY_SEED, 64, 0, 3, 10, 20, 1) == 17, "targeted keys");
  c.build_count = 1;
  for (i = 0; i < 10; i++) recovery_add_key(&c, rh_keys_value(targeted, i), i == 2 ? 3 : 1, &rowid);
  c.build_count = 2;
  for (i = 10; i < 17; i++) recovery_add_key(&c, rh_keys_value(targeted, i), i == 12 ? 2 : 1, &rowid);
  c.build[c.builds[0] + c.builds[1] - 1].null = 1;
  recovery_add_key(&c, rh_keys_value(targeted, 16), 1, &rowid);
  for (i = 0; i < 17; i += 2) recovery_add_probe(&c, rh_keys_value(targeted, 16 - i), 0, 500 - (rh_u64)i);
  recovery_add_probe(&c, 0, 1, 77);
  recovery_add_probe(&c, 0x4444, 0, 78);
  recovery_add_probe(&c, rh_keys_value(targeted, 2), 0, 79);
  recovery_add_probe(&c, rh_keys_value(targeted, 12), 0, 80);
  c.deep_key = rh_keys_value(targeted, 0);
  c.deep_depth = 1;
  recovery_case(&c, "bucket overflow");

  // Duplicates overflow one bank's region until depth 2, then 3, part the two keys
  for (i = 2; i <= 3; i++) {
    char name[32];
    memset(&c, 0, sizeof c);
    colliding_keys(i, &first, &second);
    c.build_count = 1;
    recovery_add_key(&c, first, 1100, &rowid);
    recovery_add_key(&c, 0x77, 3, &rowid);
    recovery_add_key(&c, 0, 2, &rowid);
    recovery_add_key(&c, 5, 1, &rowid);
    c.build[c.builds[0] - 1].null = 1;
    recovery_add_key(&c, second, 1000, &rowid);
    recovery_add_key(&c, first + 0x10000, 2, &rowid);
    recovery_add_probe(&c, second, 0, 9);
    recovery_add_probe(&c, 0x77, 0, 8);
    recovery_add_probe(&c, 0, 1, 7);
    recovery_add_probe(&c, first, 0, 6);
    recovery_add_probe(&c, first + 0x10000, 0, 5);
    recovery_add_probe(&c, 0x99, 0, 4);
    recovery_add_probe(&c, 0, 0, 3);
    c.deep_key = first;
    c.deep_depth = i;
    snprintf(name, sizeof name, "depth %d", i);
    recovery_case(&c, name);
  }

  // One key 2,100 times overflows at every depth and falls back to sort-merge
  memset(&c, 0, sizeof c);
  c.build_count = 1;
  recovery_add_key(&c, 0x42, 1000, &rowid);
  recovery_add_key(&c, 0x43, 1, &rowid);
  recovery_add_key(&c, 0x42, 1100, &rowid);
  recovery_add_probe(&c, 0x42, 0, 30);
  recovery_add_probe(&c, 0x43, 0, 31);
  recovery_add_probe(&c, 0x42, 0, 12);
  recovery_add_probe(&c, 0, 1, 40);
  recovery_add_probe(&c, 0x44, 0, 2);
  c.deep_key = 0x42;
  c.deep_depth = 3;
  c.fallback = 1;
  recovery_case(&c, "sort-merge fallback");
}

// Scratch and output limits, the table after a failure, and the switch.
static void recovery_rules_test(void) {
  static recovery_case_t c;
  static unsigned char expected[4096];
  rh_u64 block = param_block(24);
  rh_u64 descriptor = rh_ring_desc_address(RING_BASE, 11);
  rh_u64 rowid = 1;
  rh_u64 length;
  rh_u64 need;
  int records;
  int job;
  memset(&c, 0, sizeof c);
  c.build_count = 1;
  recovery_add_key(&c, 0x42, 2100, &rowid);
  recovery_add_probe(&c, 0x42, 0, 5);
  recovery_add_probe(&c, 0x41, 0, 6);
  c.deep_key = 0x42;
  c.deep_depth = 3;
  c.fallback = 1;
  length = recovery_expect(&c, RH_JOIN_SEMI, expected);
  need = recovery_scratch_need(&c);
  EXPECT(need == 8 * 2102 * 17 + 16384, "scratch bound");

  for (records = 0; records < 2; records++) {
    // SCRATCH one byte short, with DETAIL naming the recovery controller
    rh_mem_reset();
    rh_model_reset();
    recovery_builds(&c);
    recovery_probe_block(&c, block, records, length, need - 1);
    post_job(11, RH_OP_PROBE, RH_JOIN_SEMI, 0, 0, block, OUTPUT_BASE);
    job = rh_job_predict(5, descriptor, 0);
    EXPECT(rh_job_code(job) == RH_CODE_SCRATCH && rh_job_detail(job) == 9,
           "scratch one byte short: code 0x%x detail %d", rh_job_code(job), rh_job_detail(job));
    EXPECT(rh_model_table_state() == RH_TABLE_INVALID, "a failed recovery invalidates the table");
    engine_status(descriptor, RH_CODE_SCRATCH, 0, 0, 0, 0);
    rh_mem_write_u8(descriptor + 2, 8);
    EXPECT(quiet_check(job) == 1, "DETAIL of SCRATCH is checked");
    job = rh_job_predict(5, descriptor, 0);
    EXPECT(rh_job_code(job) == RH_CODE_TABLE_ERROR, "the next PROBE finds the table invalid");

    // Exactly enough scratch, then output 0 one record short
    rh_model_reset();
    recovery_builds(&c);
    recovery_probe_block(&c, block, records, length, need);
    job = rh_job_predict(5, descriptor, 0);
    EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "exact scratch: code 0x%x", rh_job_code(job));
    recovery_probe_block(&c, block, records, length - 8, need);
    job = rh_job_predict(5, descriptor, 0);
    EXPECT(rh_job_code(job) == RH_CODE_OVERFLOW, "output 0 short: code 0x%x", rh_job_code(job));
    EXPECT(rh_model_table_state() == RH_TABLE_INVALID, "OVERFLOW in recovery invalidates the table");
  }

  // Probe rows only outside the overflowing key's path: its sub-partitions are skipped
  rh_model_reset();
  recovery_builds(&c);
  c.probe_count = 0;
  recovery_add_probe(&c, 0x41, 0, 6);
  EXPECT(split_of(0x41, 1) != split_of(0x42, 1) || split_of(0x41, 2) != split_of(0x42, 2) ||
             split_of(0x41, 3) != split_of(0x42, 3),
         "0x41 and 0x42 share a sub-partition path");
  recovery_probe_block(&c, block, 0, 8, need);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_job_flags(job) == RH_FLAG_RECOVERED && !rh_model_recovery_fallback(),
         "a sub-partition without probe rows is skipped: flags 0x%x", rh_job_flags(job));
  c.probe_count = 0;
  recovery_add_probe(&c, 0x42, 0, 5);
  recovery_add_probe(&c, 0x41, 0, 6);

  // A scratch read error, a forced abort, RELEASE, and the release without recovery
  rh_model_reset();
  recovery_builds(&c);
  recovery_probe_block(&c, block, 1, length, need);
  rh_mem_set_response(RECOVERY_SCRATCH + 64 * 40, 0, RH_RESP_SLVERR);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_BUS_ERROR, "scratch read error: code 0x%x", rh_job_code(job));
  EXPECT(rh_model_table_state() == RH_TABLE_INVALID, "bus error in recovery invalidates the table");
  rh_mem_clear_responses();
  rh_model_reset();
  recovery_builds(&c);
  job = rh_job_predict_forced(5, descriptor, 0, RH_CODE_ABORTED);
  EXPECT(rh_model_table_state() == RH_TABLE_INVALID, "abort in recovery invalidates the table");
  engine_status(descriptor, RH_CODE_ABORTED, RH_FLAG_RECOVERED, 0, 0, 0);
  EXPECT(rh_job_check(job) == 0, "the flags of an aborted recovery are not compared");
  rh_model_reset();
  recovery_builds(&c);
  post_job(11, RH_OP_PROBE, RH_JOIN_SEMI, 0, 1, block, OUTPUT_BASE);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS && rh_model_table_owner() == -1, "RELEASE after recovery");
  rh_model_set_recovery(0);
  rh_model_reset();
  recovery_builds(&c);
  job = rh_job_predict(5, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_UNSUPPORTED, "without recovery the PROBE is UNSUPPORTED");
  rh_model_set_recovery(1);
  rh_model_reset();
}

static void recovery_test(void) {
  rh_model_set_recovery(1);
  recovery_hand_test();
  recovery_fallback_known_answer();
  recovery_rules_test();
}

static void sort_test(void) {
  rh_model_set_opcodes(RH_OPCODES_ALL);
  sort_hand_test();
  sort_rules_test();
  sort_random_test(0, 31);
  sort_random_test(1, 32);
  smj_hand_test();
  smj_random_test(41);
  smj_random_test(42);
  rh_model_set_opcodes(RH_OPCODES_RELEASE);
}

// ============================================================================
// POISON RULES
// ============================================================================
// Tagged queue entries of the write engine and the front end, one fresh prediction of the
// PROBE at descriptor for each case, with the status written by hand.
static int queue_case(rh_u64 descriptor, int queue, rh_u64 where, int detail, int flags,
                      rh_u64 rows_in, rh_u64 rows_out, rh_u64 error_address) {
  int job = rh_job_predict_forced(0, descriptor, 0, RH_CODE_ECC_ERROR);
  int mismatches;
  rh_job_expect_queue_poison(job, queue, where);
  engine_status(descriptor, RH_CODE_ECC_ERROR, flags, rows_in, rows_out, error_address);
  rh_mem_write_u8(descriptor + 2, detail);
  mismatches = quiet_check(job);
  rh_job_free(job);
  return mismatches;
}

static void queue_poison_test(rh_u64 descriptor, rh_u64 block) {
  rh_u64 line = block + 0x40;

  // Write engine status queue: ECC_ERROR, DETAIL 8 and every other field 0
  EXPECT(queue_case(descriptor, RH_QUEUE_WRITE_STATUS, 0, 8, 0, 0, 0, 0) == 0,
         "a status queue error writes ECC_ERROR, DETAIL 8 and zeros");
  EXPECT(queue_case(descriptor, RH_QUEUE_WRITE_STATUS, 0, 8, 0, 300, 0, 0) == 1,
         "a status queue error with ROWS_IN 300 is caught");
  EXPECT(queue_case(descriptor, RH_QUEUE_WRITE_STATUS, 0, 8, 0, 0, 12, 0) == 1,
         "a status queue error with ROWS_OUT 12 is caught");
  EXPECT(queue_case(descriptor, RH_QUEUE_WRITE_STATUS, 0, 8, 4, 0, 0, 0) == 1,
         "a status queue error with FLAGS 4 is caught");
  EXPECT(queue_case(descriptor, RH_QUEUE_WRITE_STATUS, 0, 0, 0, 0, 0, 0) == 1,
         "a status queue error with DETAIL 0 is caught");

  // Tagged data entries fail the owner with ERROR_ADDRESS 0, the counts stay open
  EXPECT(queue_case(descriptor, RH_QUEUE_WRITE_DATA, 0, 8, 0, 300, 12, 0) == 0,
         "a data queue error writes ECC_ERROR, DETAIL 8 and ERROR_ADDRESS 0");
  EXPECT(queue_case(descriptor, RH_QUEUE_WRITE_DATA, 0, 8, 0, 300, 12, 0x40) == 1,
         "a data queue error with ERROR_ADDRESS 0x40 is caught");
  EXPECT(queue_case(descriptor, RH_QUEUE_WRITE_UNTAGGED, 0, 8, 0, 7, 0, 0) == 0,
         "an untagged W queue error fails the job as a data queue error does");

  // Front end status queue: as the write engine's with DETAIL 0
  EXPECT(queue_case(descriptor, RH_QUEUE_FRONT_STATUS, 0, 0, 0, 0, 0, 0) == 0,
         "a front end status queue error writes ECC_ERROR, DETAIL 0 and zeros");
  EXPECT(queue_case(descriptor, RH_QUEUE_FRONT_STATUS, 0, 8, 0, 0, 0, 0) == 1,
         "a front end status queue error with DETAIL 8 is caught");
  EXPECT(queue_case(descriptor, RH_QUEUE_FRONT_STATUS, 0, 0, 0, 0, 5, 0) == 1,
         "a front end status queue error with ROWS_OUT 5 is caught");

  // Front end read queue on a parameter block read: its last line
  EXPECT(queue_case(descriptor, RH_QUEUE_FRONT_READ, line, 0, 0, 0, 0, line) == 0,
         "a parameter read queue error names the block's last line");
  EXPECT(queue_case(descriptor, RH_QUEUE_FRONT_READ, line, 0, 0, 0, 0, 0) == 1,
         "a parameter read queue error with ERROR_ADDRESS 0 is caught");
  EXPECT(queue_case(descriptor, RH_QUEUE_FRONT_READ, line, 0, 0, 0, 0, block) == 1,
         "a parameter read queue error naming the block's first line is caught");
}

// SORT_ORDER names the sort unit in DETAIL and gives ERROR_ADDRESS 0, with the counts open
static int sort_order_case(rh_u64 descriptor, int detail, rh_u64 rows_in, rh_u64 error_address) {
  int job = rh_job_predict_forced(0, descriptor, 0, RH_CODE_SORT_ORDER);
  int mismatches;
  rh_job_expect_sort_order(job);
  engine_status(descriptor, RH_CODE_SORT_ORDER, 0, rows_in, 0, error_address);
  rh_mem_write_u8(descriptor + 2, detail);
  mismatches = quiet_check(job);
  rh_job_free(job);
  return mismatches;
}

static void sort_order_test(rh_u64 descriptor) {
  EXPECT(sort_order_case(descriptor, 7, 300, 0) == 0,
         "SORT_ORDER with DETAIL 7 and ERROR_ADDRESS 0 passes, whatever ROWS_IN");
  EXPECT(sort_order_case(descriptor, 0, 300, 0) == 1, "SORT_ORDER with DETAIL 0 is caught");
  EXPECT(sort_order_case(descriptor, 7, 300, 0x40) == 1,
         "SORT_ORDER with ERROR_ADDRESS 0x40 is caught");
}

// A double flip armed before a BUILD of keys 5 and 7 lands on the bucket of key 5, the first
// insert. Key 5 goes to its left bucket in an empty bank. A PROBE of 6, 7 and 5 then fails
// at key 5 with MEMORY 1 above the bucket's log address, and the table is invalid.
static void poison_test(void) {
  int build_keys = rh_keys_new();
  int probe_keys = rh_keys_new();
  rh_u64 descriptor;
  rh_u64 hash = rh_hash(0x5EED, 5, 0, 0);
  rh_u64 word = ((rh_u64)rh_hash_bank(hash) << 10) | (rh_u64)rh_hash_left(hash);
  rh_u64 page;
  int job;
  rh_mem_reset();
  rh_model_reset();
  rh_keys_push(build_keys, 5, 0);
  rh_keys_push(build_keys, 7, 0);
  rh_keys_push(probe_keys, 6, 0);
  rh_keys_push(probe_keys, 7, 0);
  rh_keys_push(probe_keys, 5, 0);
  page_job(param_block(0), DATA_BASE, build_keys, 100);
  page_job(param_block(1), DATA_BASE + 0x10000, probe_keys, 200);

  // BUILD, then PROBE of the poisoned word
  post_job(0, RH_OP_BUILD, 0, 1, 0, param_block(0), 0);
  job = rh_job_predict(0, rh_ring_desc_address(RING_BASE, 0), 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "BUILD with no flip armed succeeds");
  rh_job_free(job);
  rh_model_inject_buckets();
  post_job(1, RH_OP_BUILD, 0, 1, 0, param_block(0), 0);
  job = rh_job_predict(0, rh_ring_desc_address(RING_BASE, 1), 0);
  EXPECT(rh_job_code(job) == RH_CODE_SUCCESS, "the BUILD that takes the flip succeeds");
  EXPECT(rh_model_poisoned_bucket() == -2, "a flip armed ahead of the clear of NEW is lost");
  rh_job_free(job);
  rh_model_inject_buckets();
  post_job(2, RH_OP_BUILD, 0, 0, 0, param_block(0), 0);
  job = rh_job_predict(0, rh_ring_desc_address(RING_BASE, 2), 0);
  EXPECT(rh_model_poisoned_bucket() == -2, "a flip armed ahead of a duplicate is lost");
  rh_job_free(job);

  rh_model_reset();
  rh_table_take(0);
  rh_model_inject_buckets();
  EXPECT(rh_table_insert(0x5EED, 0, 5, 0, 100) == 0 && rh_model_poisoned_bucket() == (int)word,
         "the flip lands on key 5's left bucket %d, model %d", (int)word, rh_model_poisoned_bucket());
  EXPECT(rh_table_insert(0x5EED, 0, 7, 0, 101) == 0, "key 7 inserted");
  descriptor = rh_ring_desc_address(RING_BASE, 3);
  post_job(3, RH_OP_PROBE, RH_JOIN_INNER, 0, 0, param_block(1), OUTPUT_BASE);
  job = rh_job_predict(0, descriptor, 0);
  EXPECT(rh_job_code(job) == RH_CODE_ECC_ERROR && rh_job_detail(job) == 5,
         "PROBE reading the word fails with ECC_ERROR in the hash table, code %x detail %d",
         rh_job_code(job), rh_job_detail(job));
  EXPECT(rh_job_error_address(job) == (((rh_u64)1 << 24) | word), "ERROR_ADDRESS %llx",
         rh_job_error_address(job));
  EXPECT(rh_model_table_state() == RH_TABLE_INVALID, "the table is invalid");
  engine_status(descriptor, RH_CODE_ECC_ERROR, 0, 0, 0, ((rh_u64)1 << 24) | word);
  rh_mem_write_u8(descriptor + 2, 5);
  EXPECT(rh_job_check(job) == 0, "matching ECC_ERROR status passes");
  rh_mem_write_u64(descriptor + 24, 0);
  EXPECT(quiet_check(job) == 1, "ERROR_ADDRESS 0 is caught");
  rh_job_free(job);

  // A line of the second page of a column names that page
  page = rh_column_page_address(DATA_BASE + 0x10000, 1);
  post_job(4, RH_OP_PROBE, RH_JOIN_INNER, 0, 0, param_block(1), OUTPUT_BASE);
  job = rh_job_predict_forced(0, rh_ring_desc_address(RING_BASE, 4), 0, RH_CODE_ECC_ERROR);
  rh_job_expect_poison(job, 8, 2, page + 64);
  EXPECT(rh_job_error_address(job) == page, "a value queue error names its page %llx, model %llx",
         page, rh_job_error_address(job));
  rh_job_expect_poison(job, 0, 2, page + 64);
  EXPECT(rh_job_error_address(job) == page + 64, "a reassembly error names its line");
  rh_job_expect_poison(job, 5, 8, page);
  engine_status(rh_ring_desc_address(RING_BASE, 4), RH_CODE_ECC_ERROR, 0, 0, 0, 0x1234);
  rh_mem_write_u8(rh_ring_desc_address(RING_BASE, 4) + 2, 8);
  EXPECT(quiet_check(job) == 1, "a write engine FIFO error with ERROR_ADDRESS 0x1234 is caught");
  rh_mem_write_u64(rh_ring_desc_address(RING_BASE, 4) + 24, 0);
  EXPECT(rh_job_check(job) == 0, "a write engine FIFO error gives ERROR_ADDRESS 0");
  rh_job_free(job);
  queue_poison_test(rh_ring_desc_address(RING_BASE, 4), param_block(1));
  sort_order_test(rh_ring_desc_address(RING_BASE, 4));
  rh_model_reset();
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
  chunk_rule_test();
  reference_test();
  random_join_test(1);
  random_join_test(2);
  output_error_test();
  partition_test();
  filter_test();
  sort_test();
  recovery_test();
  poison_test();
  printf("selftest: %d failures\n", failures);
  return failures;
}

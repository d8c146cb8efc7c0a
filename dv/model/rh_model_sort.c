#include <stdlib.h>
#include <string.h>

#include "rh_model_internal.h"

enum {
  RUN_ROWS = 256,  // rows sorted on chip per run
  SCRATCH_SLACK = 128,
  SMJ_PARTS = 4
};

// ============================================================================
// SIZES
// ============================================================================
// One SORT region or one SMJ part
static rh_u64 scratch_need(rh_u64 rows, int two_keys) {
  return rows * (rh_u64)(rh_record_bytes(two_keys) + 1) + SCRATCH_SLACK;
}

static rh_u64 part_bytes(rh_u64 capacity) { return (capacity / SMJ_PARTS) & ~63ull; }

static rh_u64 min_u64(rh_u64 a, rh_u64 b) { return a < b ? a : b; }

// ============================================================================
// ORDER
// ============================================================================
static int compare_u64(rh_u64 a, rh_u64 b) { return a < b ? -1 : a > b ? 1 : 0; }

// Keys only: (key 0 not null, key 0, key 1 not null, key 1). The side reader
// has already taken null keys as 0.
static int key_compare(const rh_row_t *a, const rh_row_t *b, int two_keys) {
  int result = compare_u64(!a->null0, !b->null0);
  if (!result) result = compare_u64(a->key0, b->key0);
  if (!result && two_keys) result = compare_u64(!a->null1, !b->null1);
  if (!result && two_keys) result = compare_u64(a->key1, b->key1);
  return result;
}

static int row_compare(const rh_row_t *a, const rh_row_t *b, int two_keys) {
  int result = key_compare(a, b, two_keys);
  return result ? result : compare_u64(a->rowid, b->rowid);
}

static int compare_one_key(const void *a, const void *b) {
  return row_compare((const rh_row_t *)a, (const rh_row_t *)b, 0);
}

static int compare_two_keys(const void *a, const void *b) {
  return row_compare((const rh_row_t *)a, (const rh_row_t *)b, 1);
}

// Rows equal under the whole tuple are identical records, so qsort's
// instability cannot change a byte of the output.
static void rows_sort(rh_row_t *rows, size_t count, int two_keys) {
  if (count > 1) qsort(rows, count, sizeof(rh_row_t), two_keys ? compare_two_keys : compare_one_key);
}

// ============================================================================
// FAULTS
// ============================================================================
// Every fault the job can meet, in the order the model finds them. The first
// gives the predicted code. With two or more the address is not defined, and
// with different codes the code is free.
typedef struct {
  int count;
  int code;
  int detail;
  rh_u64 address;
  int mixed;
  int address_unknown;
  int address_guessed;
} rh_faults_t;

static void fault_add(rh_faults_t *faults, int code, int detail, rh_u64 address, int guessed) {
  if (faults->count == 0) {
    faults->code = code;
    faults->detail = detail;
    faults->address = address;
    faults->address_guessed = guessed;
  } else {
    if (faults->code != code) faults->mixed = 1;
    faults->address_unknown = 1;
  }
  faults->count++;
}

static void fault_input(rh_faults_t *faults, const rh_side_result_t *input) {
  if (input->code == RH_CODE_SUCCESS) return;
  fault_add(faults, input->code, input->code == RH_CODE_BUS_ERROR ? UNIT_READ : UNIT_DECODER,
            input->address, 0);
  if (!input->code_known) faults->mixed = 1;
  if (!input->address_known) faults->address_unknown = 1;
}

// The scratch lines the engine touches are its own choice, so a fault there is
// reported at a line the model cannot name. Reads and writes both count.
static void fault_scratch(rh_faults_t *faults, rh_u64 address, rh_u64 length) {
  rh_u64 line = 0;
  rh_u64 written;
  int found = rh_bus_error_line(address, length, 0, &line);
  if (rh_bus_error_line(address, length, 1, &written) && (!found || written < line)) {
    line = written;
    found = 1;
  }
  if (found) fault_add(faults, RH_CODE_BUS_ERROR, UNIT_WRITE, line, 1);
}

// A write response covers a whole burst, and the bursts are the engine's choice.
static void fault_output(rh_faults_t *faults, rh_u64 address, rh_u64 length) {
  rh_u64 line;
  if (rh_bus_error_line(address, length, 1, &line)) fault_add(faults, RH_CODE_BUS_ERROR, UNIT_WRITE, line, 1);
}

static void faults_apply(rh_job_t *job, const rh_faults_t *faults) {
  job->code = faults->code;
  job->detail = faults->detail;
  job->error_address = faults->code == RH_CODE_BUS_ERROR || faults->code == RH_CODE_PAGE_ERROR ? faults->address : 0;
  job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT);
  if (faults->mixed) job->guessed |= FIELD_CODE;
  if (faults->address_unknown) job->care &= ~FIELD_ERROR_ADDRESS;
  if (faults->address_guessed) job->guessed |= FIELD_ERROR_ADDRESS;
}

// ============================================================================
// RECORDS
// ============================================================================
static void put_u64(unsigned char *place, rh_u64 value) {
  int byte;
  for (byte = 0; byte < 8; byte++) place[byte] = (unsigned char)(value >> (8 * byte));
}

static unsigned char *records_of(const rh_row_t *rows, size_t count, int two_keys, rh_u64 *length) {
  size_t size = (size_t)rh_record_bytes(two_keys);
  unsigned char *bytes = (unsigned char *)malloc(count * size + 1);
  size_t i;
  for (i = 0; i < count; i++) {
    unsigned char *record = bytes + i * size;
    put_u64(record, rows[i].key0);
    if (two_keys) put_u64(record + 8, rows[i].key1);
    put_u64(record + size - 8, rows[i].rowid);
  }
  *length = (rh_u64)(count * size);
  return bytes;
}

static unsigned char *nulls_of(const rh_row_t *rows, size_t count) {
  unsigned char *bytes = (unsigned char *)malloc(count + 1);
  size_t i;
  for (i = 0; i < count; i++) bytes[i] = (unsigned char)(rows[i].null0 | (rows[i].null1 << 1));
  return bytes;
}

static void side_read(rh_u64 block, int side, rh_side_result_t *result) {
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  rh_side_t params;
  rh_side_params(block, side, &params);
  rh_side_read(&params, (int)((config >> 1) & 1), (int)((config >> 2) & 1), result);
}

// ============================================================================
// PARAMETER RULES
// ============================================================================
// Side A and output 0 are checked by the executor.
int rh_sort_rules(rh_u64 block, int opcode) {
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  int two_keys = (int)(config & RH_CFG_KEY1_ENABLE ? 1 : 0);
  int uses_scratch = 1;
  if (opcode == RH_OP_SMJ) {
    rh_side_t params;
    rh_side_params(block, 1, &params);
    if (rh_side_check(&params)) return 1;
  } else {
    if ((config & RH_CFG_OUTPUT_NULLS) && (rh_param_word(block, RH_PW_OUTPUT + 4) & 63)) return 1;
    if (config & RH_CFG_SIDE_A_RECORDS) {
      rh_u64 rows = rh_param_word(block, RH_PW_SIDE_A + 1) / (rh_u64)rh_record_bytes(two_keys);
      uses_scratch = rows > RUN_ROWS;
    }
  }
  if (uses_scratch && (rh_param_word(block, RH_PW_OUTPUT + 6) & 63)) return 1;
  return 0;
}

// ============================================================================
// SORT
// ============================================================================
static void sort_run(rh_job_t *job, rh_u64 block, rh_u64 output) {
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  int two_keys = (int)(config & RH_CFG_KEY1_ENABLE ? 1 : 0);
  int records = (int)(config & RH_CFG_SIDE_A_RECORDS ? 1 : 0);
  int output_nulls = (int)(config & RH_CFG_OUTPUT_NULLS ? 1 : 0);
  rh_u64 output_capacity = rh_param_word(block, RH_PW_OUTPUT + 1);
  rh_u64 nulls_address = rh_param_word(block, RH_PW_OUTPUT + 4);
  rh_u64 nulls_capacity = rh_param_word(block, RH_PW_OUTPUT + 5);
  rh_u64 scratch = rh_param_word(block, RH_PW_OUTPUT + 6);
  rh_u64 scratch_capacity = rh_param_word(block, RH_PW_OUTPUT + 7);
  rh_u64 size = (rh_u64)rh_record_bytes(two_keys);
  rh_faults_t faults;
  rh_side_result_t input;
  rh_u64 rows;
  rh_u64 need;
  int uses_scratch;
  int overflow;
  memset(&faults, 0, sizeof faults);

  side_read(block, 0, &input);
  rows = (rh_u64)input.count;
  fault_input(&faults, &input);

  // SIZE RULES
  uses_scratch = !records || rows > RUN_ROWS;
  need = scratch_need(rows, two_keys);
  overflow = rows * size > output_capacity || (output_nulls && rows > nulls_capacity) ||
             (uses_scratch && need > scratch_capacity);
  if (overflow) fault_add(&faults, RH_CODE_OVERFLOW, UNIT_SORT, 0, 0);

  // SCRATCH AND OUTPUT FAULTS
  // Record input is checked before any write, page input runs into scratch first.
  if (uses_scratch && !(records && overflow)) fault_scratch(&faults, scratch, min_u64(need, scratch_capacity));
  if (input.code == RH_CODE_SUCCESS && !overflow) {
    fault_output(&faults, output, rows * size);
    if (output_nulls) fault_output(&faults, nulls_address, rows);
  }

  // OUTCOME
  job->output_address = output;
  job->rows_in = rows;
  job->rows_out = rows;
  if (faults.count) {
    faults_apply(job, &faults);
  } else {
    rh_u64 length;
    unsigned char *bytes;
    rows_sort(input.rows, input.count, two_keys);
    bytes = records_of(input.rows, input.count, two_keys, &length);
    rh_job_set_output(job, 0, output, bytes, length);
    free(bytes);
    if (output_nulls) {
      bytes = nulls_of(input.rows, input.count);
      rh_job_set_output(job, 2, nulls_address, bytes, rows);
      free(bytes);
    }
    job->care |= FIELD_OUTPUT;
  }
  free(input.rows);
}

// ============================================================================
// SMJ
// ============================================================================
static size_t lower_bound(const rh_row_t *rows, size_t count, const rh_row_t *key, int two_keys) {
  size_t low = 0;
  size_t high = count;
  while (low < high) {
    size_t middle = low + (high - low) / 2;
    if (key_compare(&rows[middle], key, two_keys) < 0) {
      low = middle + 1;
    } else {
      high = middle;
    }
  }
  return low;
}

static int has_null_key(const rh_row_t *row, int two_keys) { return row->null0 || (two_keys && row->null1); }

// Join of two sorted sides. Semi and anti joins only need to know whether a
// group exists, so they stop at its first row.
static unsigned char *join_rows(const rh_row_t *probe, size_t probe_count, const rh_row_t *build,
                                size_t build_count, int two_keys, int join, rh_u64 *length,
                                rh_u64 *records) {
  size_t *start = (size_t *)malloc(sizeof(size_t) * (probe_count + 1));
  size_t *end = (size_t *)malloc(sizeof(size_t) * (probe_count + 1));
  unsigned char *bytes;
  rh_u64 total = 0;
  rh_u64 offset = 0;
  size_t p;

  // MATCH GROUPS
  for (p = 0; p < probe_count; p++) {
    start[p] = end[p] = 0;
    if (!has_null_key(&probe[p], two_keys)) {
      size_t limit = build_count;
      start[p] = lower_bound(build, build_count, &probe[p], two_keys);
      if (join != RH_JOIN_INNER && start[p] < build_count) limit = start[p] + 1;
      end[p] = start[p];
      while (end[p] < limit && key_compare(&build[end[p]], &probe[p], two_keys) == 0) end[p]++;
    }
    if (join == RH_JOIN_INNER) {
      total += 16 * (rh_u64)(end[p] - start[p]);
    } else if ((join == RH_JOIN_SEMI) == (end[p] > start[p])) {
      total += 8;
    }
  }

  // RECORDS
  bytes = (unsigned char *)malloc((size_t)total + 1);
  *records = 0;
  for (p = 0; p < probe_count; p++) {
    if (join == RH_JOIN_INNER) {
      size_t b;
      for (b = start[p]; b < end[p]; b++) {
        put_u64(bytes + offset, probe[p].rowid);
        put_u64(bytes + offset + 8, build[b].rowid);
        offset += 16;
        (*records)++;
      }
    } else if ((join == RH_JOIN_SEMI) == (end[p] > start[p])) {
      put_u64(bytes + offset, probe[p].rowid);
      offset += 8;
      (*records)++;
    }
  }
  *length = total;
  free(start);
  free(end);
  return bytes;
}

static void smj_run(rh_job_t *job, rh_u64 block, int join, rh_u64 output) {
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  int two_keys = (int)(config & RH_CFG_KEY1_ENABLE ? 1 : 0);
  rh_u64 output_capacity = rh_param_word(block, RH_PW_OUTPUT + 1);
  rh_u64 scratch = rh_param_word(block, RH_PW_OUTPUT + 6);
  rh_u64 part = part_bytes(rh_param_word(block, RH_PW_OUTPUT + 7));
  rh_faults_t faults;
  rh_side_result_t probe;
  rh_side_result_t build;
  rh_u64 need[2];
  unsigned char *bytes;
  rh_u64 length;
  rh_u64 records;
  int overflow;
  int i;
  memset(&faults, 0, sizeof faults);

  side_read(block, 0, &probe);
  side_read(block, 1, &build);
  fault_input(&faults, &probe);
  fault_input(&faults, &build);

  // SCRATCH PARTS
  // Parts 0 and 1 hold side A, parts 2 and 3 side B.
  need[0] = scratch_need((rh_u64)probe.count, two_keys);
  need[1] = scratch_need((rh_u64)build.count, two_keys);
  overflow = need[0] > part || need[1] > part;
  if (overflow) fault_add(&faults, RH_CODE_OVERFLOW, UNIT_SORT, 0, 0);
  for (i = 0; i < SMJ_PARTS; i++) fault_scratch(&faults, scratch + part * (rh_u64)i, min_u64(need[i / 2], part));

  // JOIN
  rows_sort(probe.rows, probe.count, two_keys);
  rows_sort(build.rows, build.count, two_keys);
  bytes = join_rows(probe.rows, probe.count, build.rows, build.count, two_keys, join, &length, &records);

  // OUTPUT 0
  // The join output size is known only as it is written, so a write fault
  // inside the capacity can come before the overflow.
  if (probe.code == RH_CODE_SUCCESS && build.code == RH_CODE_SUCCESS && !overflow) {
    fault_output(&faults, output, min_u64(length, output_capacity));
    if (length > output_capacity) fault_add(&faults, RH_CODE_OVERFLOW, UNIT_WRITE, 0, 0);
  }

  // OUTCOME
  job->output_address = output;
  job->rows_in = (rh_u64)(probe.count + build.count);
  job->rows_out = records;
  if (faults.count) {
    faults_apply(job, &faults);
  } else {
    rh_job_set_output(job, 0, output, bytes, length);
    job->care |= FIELD_OUTPUT;
  }
  free(bytes);
  free(probe.rows);
  free(build.rows);
}

// SMJ of rows already read, for the recovery fallback
unsigned char *rh_smj_rows(rh_row_t *probe, size_t probe_count, rh_row_t *build, size_t build_count,
                           int two_keys, int join, rh_u64 *length, rh_u64 *records) {
  rows_sort(probe, probe_count, two_keys);
  rows_sort(build, build_count, two_keys);
  return join_rows(probe, probe_count, build, build_count, two_keys, join, length, records);
}

void rh_sort_run(rh_job_t *job, rh_u64 block, int opcode, int join, rh_u64 output) {
  if (opcode == RH_OP_SMJ) {
    smj_run(job, block, join, output);
  } else {
    sort_run(job, block, output);
  }
}

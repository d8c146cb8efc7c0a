#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rh_model_internal.h"
#include "rh_model_table.h"

enum {
  SPLIT_WAYS = 16,
  SPLIT_BITS = 4,
  SPLIT_LOW = 32,  // depth 1 splits on h[32 +: 4]
  MAX_DEPTH = 3,
  SCRATCH_FACTOR = 8,
  SCRATCH_FIXED = 16384
};

static int last_depth = 0;
static int last_fallback = 0;

int rh_model_recovery_depth(void) { return last_depth; }
int rh_model_recovery_fallback(void) { return last_fallback; }

// ============================================================================
// JOIN STATE
// ============================================================================
typedef struct {
  rh_u64 seed;
  int two_keys;
  int join;
  unsigned char *bytes;
  rh_u64 length;
  rh_u64 capacity;
  rh_u64 records;
  rh_u64 *matches;
  size_t match_capacity;
  int fallback;           // a depth-3 sub-partition with probe rows went to sort-merge
  int fallback_unprobed;  // one without probe rows would have
  int deepest;
} rh_recovery_t;

static void emit(rh_recovery_t *state, const unsigned char *bytes, rh_u64 length) {
  if (state->length + length > state->capacity) {
    while (state->length + length > state->capacity) state->capacity = state->capacity ? state->capacity * 2 : 4096;
    state->bytes = (unsigned char *)realloc(state->bytes, (size_t)state->capacity);
  }
  memcpy(state->bytes + state->length, bytes, (size_t)length);
  state->length += length;
}

static void emit_pair(rh_recovery_t *state, rh_u64 probe_rowid, rh_u64 build_rowid, int pair) {
  unsigned char record[16];
  int byte;
  for (byte = 0; byte < 8; byte++) {
    record[byte] = (unsigned char)(probe_rowid >> (8 * byte));
    record[8 + byte] = (unsigned char)(build_rowid >> (8 * byte));
  }
  emit(state, record, pair ? 16 : 8);
  state->records++;
}

static int null_key(const rh_row_t *row, int two_keys) { return row->null0 || (two_keys && row->null1); }

// ============================================================================
// SPLIT
// ============================================================================
static int split_field(const rh_recovery_t *state, const rh_row_t *row, int depth) {
  rh_u64 hash = rh_hash(state->seed, row->key0, state->two_keys ? row->key1 : 0, state->two_keys);
  return (int)((hash >> (SPLIT_LOW + SPLIT_BITS * (depth - 1))) & (SPLIT_WAYS - 1));
}

// Stable 16-way split. parts[k] points into one array of count rows.
static rh_row_t *split(const rh_recovery_t *state, const rh_row_t *rows, size_t count, int depth,
                       size_t start[SPLIT_WAYS + 1]) {
  rh_row_t *out = (rh_row_t *)malloc(sizeof(rh_row_t) * (count ? count : 1));
  size_t fill[SPLIT_WAYS];
  size_t i;
  int k;
  memset(start, 0, sizeof(size_t) * (SPLIT_WAYS + 1));
  for (i = 0; i < count; i++) start[split_field(state, &rows[i], depth) + 1]++;
  for (k = 0; k < SPLIT_WAYS; k++) start[k + 1] += start[k];
  for (k = 0; k < SPLIT_WAYS; k++) fill[k] = start[k];
  for (i = 0; i < count; i++) out[fill[split_field(state, &rows[i], depth)]++] = rows[i];
  return out;
}

// ============================================================================
// SUB-PARTITIONS
// ============================================================================
static void table_join(rh_recovery_t *state, const rh_row_t *probe, size_t probe_count) {
  size_t i;
  for (i = 0; i < probe_count; i++) {
    size_t found = 0;
    size_t match;
    if (!null_key(&probe[i], state->two_keys)) {
      found = rh_table_lookup(state->seed, state->two_keys, probe[i].key0, probe[i].key1, &state->matches,
                              &state->match_capacity);
    }
    if (state->join == RH_JOIN_INNER) {
      for (match = 0; match < found; match++) emit_pair(state, probe[i].rowid, state->matches[match], 1);
    } else if ((state->join == RH_JOIN_SEMI) == (found > 0)) {
      emit_pair(state, probe[i].rowid, 0, 0);
    }
  }
}

static void sort_merge(rh_recovery_t *state, const rh_row_t *build, size_t build_count, const rh_row_t *probe,
                       size_t probe_count) {
  rh_row_t *build_copy = (rh_row_t *)malloc(sizeof(rh_row_t) * (build_count ? build_count : 1));
  rh_row_t *probe_copy = (rh_row_t *)malloc(sizeof(rh_row_t) * (probe_count ? probe_count : 1));
  unsigned char *bytes;
  rh_u64 length;
  rh_u64 records;
  memcpy(build_copy, build, sizeof(rh_row_t) * build_count);
  memcpy(probe_copy, probe, sizeof(rh_row_t) * probe_count);
  bytes = rh_smj_rows(probe_copy, probe_count, build_copy, build_count, state->two_keys, state->join, &length,
                      &records);
  emit(state, bytes, length);
  state->records += records;
  if (probe_count) {
    state->fallback = 1;
  } else {
    state->fallback_unprobed = 1;
  }
  free(bytes);
  free(build_copy);
  free(probe_copy);
}

static void sub_partition(rh_recovery_t *state, const rh_row_t *build, size_t build_count, const rh_row_t *probe,
                          size_t probe_count, int depth) {
  size_t i;
  int overflow = 0;
  if (!build_count && !probe_count) return;
  if (depth > state->deepest) state->deepest = depth;

  // BUILD
  rh_table_clear();
  for (i = 0; i < build_count && !overflow; i++) {
    if (null_key(&build[i], state->two_keys)) continue;
    overflow = rh_table_insert(state->seed, state->two_keys, build[i].key0, build[i].key1, build[i].rowid);
  }
  if (!overflow) {
    table_join(state, probe, probe_count);
    return;
  }
  if (depth == MAX_DEPTH) {
    sort_merge(state, build, build_count, probe, probe_count);
    return;
  }

  // SPLIT AGAIN
  {
    size_t build_start[SPLIT_WAYS + 1];
    size_t probe_start[SPLIT_WAYS + 1];
    rh_row_t *build_parts = split(state, build, build_count, depth + 1, build_start);
    rh_row_t *probe_parts = split(state, probe, probe_count, depth + 1, probe_start);
    int k;
    for (k = 0; k < SPLIT_WAYS; k++) {
      sub_partition(state, build_parts + build_start[k], build_start[k + 1] - build_start[k],
                    probe_parts + probe_start[k], probe_start[k + 1] - probe_start[k], depth + 1);
    }
    free(build_parts);
    free(probe_parts);
  }
}

// ============================================================================
// FAULTS
// ============================================================================
// The first fault gives the predicted code, as in the other operators.
typedef struct {
  int count;
  int code;
  int detail;
  rh_u64 address;
  int mixed;
  int address_unknown;
  int address_guessed;
} rh_recovery_faults_t;

static void fault_add(rh_recovery_faults_t *faults, int code, int detail, rh_u64 address, int guessed) {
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

static void fault_input(rh_recovery_faults_t *faults, const rh_side_result_t *input) {
  if (input->code == RH_CODE_SUCCESS) return;
  fault_add(faults, input->code, input->code == RH_CODE_BUS_ERROR ? UNIT_READ : UNIT_DECODER, input->address, 0);
  if (!input->code_known) faults->mixed = 1;
  if (!input->address_known) faults->address_unknown = 1;
}

// Where the engine places its streams inside scratch is its own choice, so an
// injected error on any line of the region it may use counts, at a line the
// model cannot name.
static void fault_scratch(rh_recovery_faults_t *faults, rh_u64 address, rh_u64 length) {
  rh_u64 line;
  if (rh_bus_error_line(address, length, 0, &line)) {
    fault_add(faults, RH_CODE_BUS_ERROR, UNIT_READ, line, 1);
  } else if (rh_bus_error_line(address, length, 1, &line)) {
    fault_add(faults, RH_CODE_BUS_ERROR, UNIT_WRITE, line, 1);
  }
}

// ============================================================================
// RECOVERED PROBE
// ============================================================================
void rh_recovery_run(rh_job_t *job, rh_u64 block, int join, rh_u64 output, const rh_saved_build_t *builds,
                     int build_count) {
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  rh_u64 capacity = rh_param_word(block, RH_PW_OUTPUT + 1);
  rh_u64 scratch = rh_param_word(block, RH_PW_OUTPUT + 6);
  rh_u64 scratch_capacity = rh_param_word(block, RH_PW_OUTPUT + 7);
  int key0_signed = (int)((config >> 1) & 1);
  int key1_signed = (int)((config >> 2) & 1);
  rh_recovery_t state;
  rh_recovery_faults_t faults;
  rh_side_t probe_params;
  rh_side_result_t probe;
  rh_row_t *build = NULL;
  size_t build_rows = 0;
  rh_u64 need;
  rh_u64 line;
  int short_scratch;
  int b;
  memset(&state, 0, sizeof state);
  memset(&faults, 0, sizeof faults);
  state.seed = rh_param_word(block, RH_PW_SEED);
  state.two_keys = (int)(config & RH_CFG_KEY1_ENABLE ? 1 : 0);
  state.join = join;

  // COPIES
  rh_side_params(block, 0, &probe_params);
  rh_side_read(&probe_params, key0_signed, key1_signed, &probe);
  for (b = 0; b < build_count; b++) {
    rh_side_result_t input;
    rh_side_read(&builds[b].side, builds[b].key0_signed, builds[b].key1_signed, &input);
    fault_input(&faults, &input);
    build = (rh_row_t *)realloc(build, sizeof(rh_row_t) * (build_rows + input.count + 1));
    memcpy(build + build_rows, input.rows, sizeof(rh_row_t) * input.count);
    build_rows += input.count;
    free(input.rows);
    if (builds[b].seed != state.seed || builds[b].side.two_keys != state.two_keys ||
        builds[b].key0_signed != key0_signed || builds[b].key1_signed != key1_signed) {
      // The specification leaves a PROBE whose key configuration differs from its BUILDs' undefined.
      job->guessed |= FIELD_FLAGS | FIELD_ROWS_OUT | FIELD_OUTPUT;
    }
  }

  // SCRATCH BOUND
  // A record probe input is checked before anything is written, a page input after the copies.
  need = SCRATCH_FACTOR * ((rh_u64)build_rows + (rh_u64)probe.count) * (rh_u64)(rh_record_bytes(state.two_keys) + 1) +
         SCRATCH_FIXED;
  short_scratch = scratch_capacity < need;
  if (probe_params.records) {
    if (short_scratch) fault_add(&faults, RH_CODE_SCRATCH, UNIT_RECOVERY, 0, 0);
    fault_input(&faults, &probe);
  } else {
    fault_input(&faults, &probe);
    if (short_scratch) fault_add(&faults, RH_CODE_SCRATCH, UNIT_RECOVERY, 0, 0);
  }
  if (!(short_scratch && probe_params.records)) {
    fault_scratch(&faults, scratch, short_scratch ? scratch_capacity : need);
  }

  // SPLIT AND JOIN
  {
    size_t build_start[SPLIT_WAYS + 1];
    size_t probe_start[SPLIT_WAYS + 1];
    rh_row_t *build_parts = split(&state, build, build_rows, 1, build_start);
    rh_row_t *probe_parts = split(&state, probe.rows, probe.count, 1, probe_start);
    int k;
    for (k = 0; k < SPLIT_WAYS; k++) {
      sub_partition(&state, build_parts + build_start[k], build_start[k + 1] - build_start[k],
                    probe_parts + probe_start[k], probe_start[k + 1] - probe_start[k], 1);
    }
    free(build_parts);
    free(probe_parts);
    rh_table_clear();
  }

  // OUTPUT 0
  if (!faults.count) {
    if (rh_bus_error_line(output, state.length < capacity ? state.length : capacity, 1, &line)) {
      fault_add(&faults, RH_CODE_BUS_ERROR, UNIT_WRITE, line, 1);
    }
    if (state.length > capacity) fault_add(&faults, RH_CODE_OVERFLOW, UNIT_WRITE, 0, 0);
  }

  // OUTCOME
  job->output_address = output;
  job->rows_in = (rh_u64)probe.count;
  job->rows_out = state.records;
  if (faults.count) {
    job->code = faults.code;
    job->detail = faults.detail;
    job->error_address =
        faults.code == RH_CODE_BUS_ERROR || faults.code == RH_CODE_PAGE_ERROR ? faults.address : 0;
    job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT);
    if (faults.mixed) job->guessed |= FIELD_CODE;
    if (faults.address_unknown) job->care &= ~FIELD_ERROR_ADDRESS;
    if (faults.address_guessed) job->guessed |= FIELD_ERROR_ADDRESS;
    // Whether a PROBE that fails in recovery shows RECOVERED is not specified.
    job->guessed |= FIELD_FLAGS;
  } else {
    job->flags |= RH_FLAG_RECOVERED;
    if (state.fallback) job->flags |= RH_FLAG_SMJ_FALLBACK;
    if (state.fallback_unprobed && !state.fallback) job->guessed |= FIELD_FLAGS;
    rh_job_set_output(job, 0, output, state.bytes, state.length);
    job->care |= FIELD_OUTPUT;
  }
  last_depth = state.deepest;
  last_fallback = state.fallback;
  if (rh_model_verbose_level()) {
    printf("rh_model: recovery of %llu build and %llu probe rows reached depth %d%s\n", (rh_u64)build_rows,
           (rh_u64)probe.count, state.deepest, state.fallback ? " with sort-merge" : "");
  }
  free(state.bytes);
  free(state.matches);
  free(build);
  free(probe.rows);
}

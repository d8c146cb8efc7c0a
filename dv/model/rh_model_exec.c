#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rh_model_internal.h"
#include "rh_model_table.h"

// ============================================================================
// JOB RECORDS
// ============================================================================
static rh_job_t *jobs = NULL;
static int job_count = 0;
static int strict_checks = 0;
static int verbose = 0;
static int max_prints = 16;
static int total_mismatches = 0;

void rh_model_set_strict(int strict) { strict_checks = strict; }
void rh_model_set_verbose(int level) { verbose = level; }
int rh_model_verbose_level(void) { return verbose; }
void rh_model_set_max_prints(int count) { max_prints = count; }
int rh_model_mismatches(void) { return total_mismatches; }

static rh_u64 table_seed = 0;
static int table_two_keys = 0;
static int table_mixed = 0;
static rh_saved_build_t saved_builds[RH_MAX_BUILDS];
static int saved_build_count = 0;

static int recovery_built = 1;

void rh_model_set_recovery(int built) { recovery_built = built; }

void rh_jobs_reset(void) {
  int i;
  table_seed = 0;
  table_two_keys = 0;
  table_mixed = 0;
  saved_build_count = 0;
  for (i = 0; i < job_count; i++) {
    free(jobs[i].output);
    free(jobs[i].extra[0].bytes);
    free(jobs[i].extra[1].bytes);
  }
  free(jobs);
  jobs = NULL;
  job_count = 0;
}

static rh_job_t *job_get(int job) {
  if (job < 0 || job >= job_count || !jobs[job].used) {
    rh_model_error("job %d does not exist", job);
    return NULL;
  }
  return &jobs[job];
}

static int job_new(int ring, rh_u64 descriptor) {
  rh_job_t *job;
  jobs = (rh_job_t *)realloc(jobs, sizeof(rh_job_t) * (size_t)(job_count + 1));
  job = &jobs[job_count];
  memset(job, 0, sizeof *job);
  job->used = 1;
  job->ring = ring;
  job->descriptor = descriptor;
  job->care = FIELD_ALL & ~FIELD_OUTPUT;
  return job_count++;
}

static void job_fail(rh_job_t *job, int code, int detail) {
  job->code = code;
  job->detail = detail;
}

void rh_job_set_output(rh_job_t *job, int index, rh_u64 address, const unsigned char *bytes,
                       rh_u64 length) {
  unsigned char *copy = (unsigned char *)malloc(length ? (size_t)length : 1);
  if (length) memcpy(copy, bytes, (size_t)length);
  if (index == 0) {
    free(job->output);
    job->output = copy;
    job->output_address = address;
    job->output_length = length;
  } else {
    free(job->extra[index - 1].bytes);
    job->extra[index - 1].bytes = copy;
    job->extra[index - 1].address = address;
    job->extra[index - 1].length = length;
  }
}

void rh_job_input_failed(rh_job_t *job, const rh_side_result_t *input) {
  job_fail(job, input->code, input->code == RH_CODE_BUS_ERROR ? UNIT_READ : UNIT_DECODER);
  job->error_address = input->address;
  job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT);
  if (!input->code_known) job->guessed |= FIELD_CODE;
  if (!input->address_known) job->care &= ~FIELD_ERROR_ADDRESS;
}

int rh_job_write_error(const rh_job_t *job, rh_u64 *line_out) {
  if (rh_bus_error_line(job->output_address, job->output_length, 1, line_out)) return 1;
  if (rh_bus_error_line(job->extra[0].address, job->extra[0].length, 1, line_out)) return 1;
  return rh_bus_error_line(job->extra[1].address, job->extra[1].length, 1, line_out);
}

void rh_job_finish_writes(rh_job_t *job) {
  rh_u64 line;
  if (rh_job_write_error(job, &line)) {
    // A write response covers a whole burst, and the bursts are the engine's choice.
    job_fail(job, RH_CODE_BUS_ERROR, UNIT_WRITE);
    job->error_address = line;
    job->guessed |= FIELD_ERROR_ADDRESS;
    job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT);
  } else {
    job->care |= FIELD_OUTPUT;
  }
}

// ============================================================================
// INPUT EVENTS
// ============================================================================
// Errors met while reading one job's inputs, in the order the model reads.
// The engine reads ahead, so with two or more events the reported address is
// not defined, and the code only when every event has the same code.
typedef struct {
  int count;
  int code;
  rh_u64 address;
  int mixed;
} rh_events_t;

static void event_add(rh_events_t *events, int code, rh_u64 address) {
  if (events->count == 0) {
    events->code = code;
    events->address = address;
  } else if (events->code != code) {
    events->mixed = 1;
  }
  events->count++;
}

// Lines of [address, address + length) answered with an error, from first.
static void bus_scan(rh_events_t *events, rh_u64 address, rh_u64 length, int is_write) {
  rh_u64 line;
  if (!length) return;
  for (line = address & ~63ull; line < address + length; line += 64) {
    if (rh_mem_response(line, is_write) != RH_RESP_OKAY) event_add(events, RH_CODE_BUS_ERROR, line);
  }
}

int rh_bus_error_line(rh_u64 address, rh_u64 length, int is_write, rh_u64 *line_out) {
  rh_u64 line;
  if (!length) return 0;
  for (line = address & ~63ull; line < address + length; line += 64) {
    if (rh_mem_response(line, is_write) != RH_RESP_OKAY) {
      *line_out = line;
      return 1;
    }
  }
  return 0;
}

// ============================================================================
// SIDE INPUT
// ============================================================================
typedef struct {
  rh_u64 *value;
  unsigned char *null;
  size_t count;
  size_t capacity;
} rh_column_t;

static void column_push(rh_column_t *column, rh_u64 value, int is_null) {
  if (column->count == column->capacity) {
    column->capacity = column->capacity ? column->capacity * 2 : 1024;
    column->value = (rh_u64 *)realloc(column->value, sizeof(rh_u64) * column->capacity);
    column->null = (unsigned char *)realloc(column->null, column->capacity);
  }
  column->value[column->count] = value;
  column->null[column->count] = (unsigned char)is_null;
  column->count++;
}

static void column_free(rh_column_t *column) {
  free(column->value);
  free(column->null);
  memset(column, 0, sizeof *column);
}

static rh_u64 bits_read(const unsigned char *area, rh_u64 bit, int width) {
  rh_u64 value = 0;
  int i;
  for (i = 0; i < width; i++, bit++) value |= (rh_u64)((area[bit >> 3] >> (bit & 7)) & 1) << i;
  return value;
}

// Decodes a page column. normalize is 0 for a row identifier column, whose
// values are zero-extended and whose null bitmap is ignored. Returns 0 when
// the column decoded, else 1 with an event recorded.
static int column_decode(rh_events_t *events, rh_u64 address, rh_u64 length, int normalize,
                         int is_signed, rh_column_t *column) {
  rh_u64 position = 0;
  while (position < length) {
    rh_u64 page = address + position;
    unsigned char header[64];
    unsigned char *body;
    rh_u64 rows;
    rh_u64 lines;
    rh_u64 expected_lines;
    rh_u64 bitmap_lines;
    rh_u64 line;
    rh_u64 row;
    unsigned int crc;
    int width;
    int with_nulls;

    // HEADER
    if (length - position < 64) {
      event_add(events, RH_CODE_PAGE_ERROR, page);
      return 1;
    }
    if (rh_bus_error_line(page, 64, 0, &line)) {
      event_add(events, RH_CODE_BUS_ERROR, line);
      bus_scan(events, page + 64, length - position - 64, 0);
      return 1;
    }
    rh_mem_read_bytes(page, header, 64);
    width = header[4];
    with_nulls = header[5] & 1;
    rows = (rh_u64)header[8] | ((rh_u64)header[9] << 8) | ((rh_u64)header[10] << 16) |
           ((rh_u64)header[11] << 24);
    lines = (rh_u64)header[12] | ((rh_u64)header[13] << 8) | ((rh_u64)header[14] << 16) |
            ((rh_u64)header[15] << 24);
    bitmap_lines = with_nulls ? (rows + 511) / 512 : 0;
    expected_lines = 2 + bitmap_lines + (rows * (rh_u64)(width ? width : 1) + 511) / 512;
    if (rh_mem_read_u32(page) != RH_PAGE_MAGIC || width < 1 || width > 64 ||
        lines != expected_lines || lines * 64 > length - position) {
      event_add(events, RH_CODE_PAGE_ERROR, page);
      bus_scan(events, page + 64, length - position - 64, 0);
      return 1;
    }

    // BODY AND CRC
    if (rh_bus_error_line(page + 64, (lines - 1) * 64, 0, &line)) {
      event_add(events, RH_CODE_BUS_ERROR, line);
      bus_scan(events, line + 64, address + length - line - 64, 0);
      return 1;
    }
    crc = rh_crc32c_mem(page, (lines - 1) * 64);
    if (crc != rh_mem_read_u32(page + (lines - 1) * 64)) {
      event_add(events, RH_CODE_PAGE_ERROR, page);
      bus_scan(events, page + lines * 64, length - position - lines * 64, 0);
      return 1;
    }
    body = (unsigned char *)malloc((size_t)(lines * 64));
    rh_mem_read_bytes(page, body, (size_t)(lines * 64));
    for (row = 0; row < rows; row++) {
      const unsigned char *bitmap = body + 64;
      const unsigned char *values = body + 64 + bitmap_lines * 64;
      rh_u64 raw = bits_read(values, row * (rh_u64)width, width);
      int is_null = with_nulls ? (bitmap[row >> 3] >> (row & 7)) & 1 : 0;
      if (normalize) {
        column_push(column, rh_normalize(raw, width, is_signed), is_null);
      } else {
        column_push(column, raw, 0);
      }
    }
    free(body);
    position += lines * 64;
  }
  return 0;
}

void rh_side_params(rh_u64 block, int side, rh_side_t *params) {
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  int base = side ? RH_PW_SIDE_B : RH_PW_SIDE_A;
  int slot;
  memset(params, 0, sizeof *params);
  params->side = side;
  params->two_keys = (int)(config & RH_CFG_KEY1_ENABLE ? 1 : 0);
  params->records = (int)((config >> (4 + side)) & 1);
  params->rowid_column = (int)((config >> (6 + side)) & 1);
  params->nulls = (int)((config >> (8 + side)) & 1);
  params->rowid_base = rh_param_word(block, side ? RH_PW_ROWID_BASE_B : RH_PW_ROWID_BASE_A);
  for (slot = 0; slot < 4; slot++) {
    params->slot_address[slot] = rh_param_word(block, base + 2 * slot);
    params->slot_length[slot] = rh_param_word(block, base + 2 * slot + 1);
  }
}

int rh_record_bytes(int two_keys) { return two_keys ? 24 : 16; }

// DESC_ERROR rules of a side, checked before any data is read.
int rh_side_check(const rh_side_t *params) {
  if (params->records) {
    rh_u64 size = (rh_u64)rh_record_bytes(params->two_keys);
    if (params->slot_address[0] & 63) return 1;
    if (params->slot_length[0] % size) return 1;
    if (params->nulls) {
      if (params->slot_address[1] & 63) return 1;
      if (params->slot_length[1] != params->slot_length[0] / size) return 1;
    }
    return 0;
  }
  if (params->slot_address[0] & 63) return 1;
  if (params->two_keys && (params->slot_address[1] & 63)) return 1;
  if (params->rowid_column && (params->slot_address[2] & 63)) return 1;
  return 0;
}

void rh_side_read(const rh_side_t *params, int key0_signed, int key1_signed,
                  rh_side_result_t *result) {
  rh_events_t events;
  rh_column_t key0;
  rh_column_t key1;
  rh_column_t rowid;
  rh_column_t filter;
  size_t count;
  size_t i;
  int short_column = 0;
  memset(&events, 0, sizeof events);
  memset(&key0, 0, sizeof key0);
  memset(&key1, 0, sizeof key1);
  memset(&rowid, 0, sizeof rowid);
  memset(&filter, 0, sizeof filter);
  memset(result, 0, sizeof *result);

  if (params->records) {
    // RECORD STREAM
    rh_u64 size = (rh_u64)rh_record_bytes(params->two_keys);
    rh_u64 rows = params->slot_length[0] / size;
    bus_scan(&events, params->slot_address[0], params->slot_length[0], 0);
    if (params->nulls) bus_scan(&events, params->slot_address[1], params->slot_length[1], 0);
    for (i = 0; i < rows; i++) {
      rh_u64 record = params->slot_address[0] + i * size;
      int flags = params->nulls ? rh_mem_read_u8(params->slot_address[1] + i) : 0;
      column_push(&key0, rh_mem_read_u64(record), flags & 1);
      if (params->two_keys) column_push(&key1, rh_mem_read_u64(record + 8), (flags >> 1) & 1);
      column_push(&rowid, rh_mem_read_u64(record + size - 8), 0);
    }
  } else {
    // PAGE COLUMNS
    column_decode(&events, params->slot_address[0], params->slot_length[0], 1, key0_signed, &key0);
    if (params->two_keys) {
      column_decode(&events, params->slot_address[1], params->slot_length[1], 1, key1_signed, &key1);
    }
    if (params->rowid_column) {
      column_decode(&events, params->slot_address[2], params->slot_length[2], 0, 0, &rowid);
    }
    if (params->filter_column) {
      column_decode(&events, params->slot_address[3], params->slot_length[3], 1,
                    params->filter_signed, &filter);
    }
    if (!events.count) {
      if (params->two_keys && key1.count != key0.count) short_column = 1;
      if (params->rowid_column && rowid.count != key0.count) short_column = 1;
      if (params->filter_column && filter.count != key0.count) short_column = 1;
    }
  }

  // ROWS
  count = key0.count;
  if (params->two_keys && key1.count < count) count = key1.count;
  if (params->rowid_column && !params->records && rowid.count < count) count = rowid.count;
  if (params->filter_column && filter.count < count) count = filter.count;
  result->rows = (rh_row_t *)calloc(count ? count : 1, sizeof(rh_row_t));
  result->count = count;
  for (i = 0; i < count; i++) {
    rh_row_t *row = &result->rows[i];
    // A null value is taken as 0 wherever it is used.
    row->null0 = key0.null[i];
    row->key0 = row->null0 ? 0 : key0.value[i];
    if (params->two_keys) {
      row->null1 = key1.null[i];
      row->key1 = row->null1 ? 0 : key1.value[i];
    }
    if (params->filter_column) {
      row->null_filter = filter.null[i];
      row->filter = row->null_filter ? 0 : filter.value[i];
    }
    if (params->records || params->rowid_column) {
      row->rowid = rowid.value[i];
    } else {
      row->rowid = params->rowid_base + i;
    }
  }
  column_free(&key0);
  column_free(&key1);
  column_free(&rowid);
  column_free(&filter);

  // OUTCOME
  result->code = RH_CODE_SUCCESS;
  result->code_known = 1;
  result->address_known = 1;
  if (events.count) {
    result->code = events.code;
    result->address = events.address;
    result->code_known = !events.mixed;
    result->address_known = events.count == 1;
  } else if (short_column) {
    result->code = RH_CODE_PAGE_ERROR;
    result->address_known = 0;
  }
}

int rh_ref_read_side(rh_u64 block, int side, rh_row_t **rows, size_t *count, rh_u64 *error_address) {
  rh_side_t params;
  rh_side_result_t result;
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  rh_side_params(block, side, &params);
  if (rh_side_check(&params)) {
    *rows = NULL;
    *count = 0;
    *error_address = 0;
    return RH_CODE_DESC_ERROR;
  }
  rh_side_read(&params, (int)((config >> 1) & 1), (int)((config >> 2) & 1), &result);
  *rows = result.rows;
  *count = result.count;
  *error_address = result.address;
  return result.code;
}

// ============================================================================
// PRE-EXECUTION RULES
// ============================================================================
// Every rule that applies is collected. The first one in this order gives
// the predicted code, and the code counts as guessed when rules with
// different codes apply, because the specification orders none of them.
typedef struct {
  int count;
  int code;
  int detail;
  rh_u64 address;
  int mixed;
  int ninth_build;
  int table_reject;
} rh_rules_t;

static void rule_add(rh_rules_t *rules, int code, int detail, rh_u64 address) {
  if (rules->count == 0) {
    rules->code = code;
    rules->detail = detail;
    rules->address = address;
  } else if (rules->code != code) {
    rules->mixed = 1;
  }
  rules->count++;
}

static int opcode_known(int opcode) { return opcode >= RH_OP_FILTER && opcode <= RH_OP_SMJ; }

// The specification's CAPABILITIES value lists the opcodes of this release.
// SORT and SMJ complete with UNSUPPORTED until the sort unit is released, but
// their predictions stay in place for the runs that exercise them, which set
// the bitmap of a release that has them.
static unsigned int opcodes_built = RH_OPCODES_RELEASE;

void rh_model_set_opcodes(unsigned int bitmap) { opcodes_built = bitmap; }

unsigned int rh_model_opcodes(void) { return opcodes_built; }

static int opcode_built(int opcode) {
  return opcode_known(opcode) && ((opcodes_built >> opcode) & 1);
}

// ============================================================================
// EXECUTOR
// ============================================================================
typedef struct {
  rh_u64 control;
  rh_u64 block;
  rh_u64 buffer2;
  int opcode;
  int join;
  int chain;
  int new_table;
  int release;
} rh_descriptor_t;

static void descriptor_read(rh_u64 address, rh_descriptor_t *descriptor) {
  descriptor->control = rh_mem_read_u64(address + 32);
  descriptor->block = rh_mem_read_u64(address + 40);
  descriptor->buffer2 = rh_mem_read_u64(address + 48);
  descriptor->opcode = (int)(descriptor->control & 0xF);
  descriptor->join = (int)((descriptor->control >> 4) & 3);
  descriptor->chain = (int)((descriptor->control >> 9) & 1);
  descriptor->new_table = (int)((descriptor->control >> 10) & 1);
  descriptor->release = (int)((descriptor->control >> 11) & 1);
}

// An uncorrectable bucket word read by a BUILD or PROBE fails it in the hash table, with
// MEMORY 1 above the word's log address, and leaves the table invalid.
static void table_poison_fail(rh_job_t *job, int word) {
  job_fail(job, RH_CODE_ECC_ERROR, UNIT_TABLE);
  job->error_address = ((rh_u64)1 << 24) | (rh_u64)word;
  job->poison = 1;
  job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT | FIELD_OUTPUT);
  rh_table_set_state(RH_TABLE_INVALID);
}

static void build_run(rh_job_t *job, const rh_descriptor_t *descriptor, int ring) {
  rh_u64 config = rh_param_word(descriptor->block, RH_PW_CONFIG);
  rh_u64 seed = rh_param_word(descriptor->block, RH_PW_SEED);
  rh_side_t params;
  rh_side_result_t input;
  size_t i;
  int overflow = 0;
  int poisoned = 0;
  int poison_word = -1;
  rh_side_params(descriptor->block, 0, &params);
  rh_side_read(&params, (int)((config >> 1) & 1), (int)((config >> 2) & 1), &input);

  // TABLE TAKE
  if (descriptor->new_table) {
    rh_table_take(ring);
    table_seed = seed;
    table_two_keys = params.two_keys;
    table_mixed = 0;
    saved_build_count = 0;
  } else if (seed != table_seed || params.two_keys != table_two_keys) {
    table_mixed = 1;
  }
  rh_table_count_build();
  if (saved_build_count < RH_MAX_BUILDS) {
    rh_saved_build_t *saved = &saved_builds[saved_build_count++];
    saved->side = params;
    saved->key0_signed = (int)((config >> 1) & 1);
    saved->key1_signed = (int)((config >> 2) & 1);
    saved->seed = seed;
  }

  // INSERT
  for (i = 0; i < input.count && !overflow && !poisoned; i++) {
    const rh_row_t *row = &input.rows[i];
    if (row->null0 || (params.two_keys && row->null1)) continue;
    poison_word = rh_table_poison_read(seed, params.two_keys, row->key0, row->key1);
    if (poison_word >= 0) {
      poisoned = 1;
      break;
    }
    if (rh_table_insert(seed, params.two_keys, row->key0, row->key1, row->rowid)) {
      overflow = 1;
    } else {
      job->rows_out++;
    }
  }
  job->rows_in = input.count;

  if (poisoned) {
    table_poison_fail(job, poison_word);
  } else if (input.code != RH_CODE_SUCCESS) {
    job_fail(job, input.code, input.code == RH_CODE_BUS_ERROR ? UNIT_READ : UNIT_DECODER);
    job->error_address = input.address;
    job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT);
    if (!input.code_known) job->guessed |= FIELD_CODE;
    if (!input.address_known) job->care &= ~FIELD_ERROR_ADDRESS;
    // An overflow ahead of the bad input may end the job before the error is read.
    if (overflow) job->guessed |= FIELD_CODE | FIELD_FLAGS;
    rh_table_set_state(RH_TABLE_INVALID);
  } else if (overflow) {
    job->flags |= RH_FLAG_TABLE_OVERFLOW;
    // Banks insert in parallel, so rows after the first overflowing one may
    // already be in, and the specification leaves ROWS_OUT open here.
    job->care &= ~FIELD_ROWS_OUT;
    rh_table_set_state(RH_TABLE_RECOVERY);
  }
  free(input.rows);
}

static void probe_run(rh_job_t *job, const rh_descriptor_t *descriptor, int chain_mode) {
  rh_u64 config = rh_param_word(descriptor->block, RH_PW_CONFIG);
  rh_u64 seed = rh_param_word(descriptor->block, RH_PW_SEED);
  rh_u64 capacity = rh_param_word(descriptor->block, RH_PW_OUTPUT + 1);
  rh_side_t params;
  rh_side_result_t input;
  rh_u64 *matches = NULL;
  size_t match_capacity = 0;
  size_t output_capacity = 4096;
  rh_u64 line;
  size_t i;
  int poison_word = -1;
  rh_side_params(descriptor->block, 0, &params);
  rh_side_read(&params, (int)((config >> 1) & 1), (int)((config >> 2) & 1), &input);
  if (table_mixed || seed != table_seed || params.two_keys != table_two_keys) {
    // The table was built with another seed or key count, so bucket lookup and
    // key equality can disagree. The model follows the buckets.
    job->guessed |= FIELD_ROWS_OUT | FIELD_OUTPUT;
  }
  job->output_address = chain_mode ? rh_param_word(descriptor->block, RH_PW_OUTPUT) : descriptor->buffer2;
  job->output = (unsigned char *)malloc(output_capacity);

  // LOOKUP
  for (i = 0; i < input.count && poison_word < 0; i++) {
    const rh_row_t *row = &input.rows[i];
    size_t found = 0;
    size_t match;
    if (!row->null0 && !(params.two_keys && row->null1)) {
      poison_word = rh_table_poison_read(seed, params.two_keys, row->key0, row->key1);
      if (poison_word >= 0) break;
      found = rh_table_lookup(seed, params.two_keys, row->key0, row->key1, &matches, &match_capacity);
    }
    while (job->output_length + 16 * (found ? found : 1) > output_capacity) {
      output_capacity *= 2;
      job->output = (unsigned char *)realloc(job->output, output_capacity);
    }
    if (descriptor->join == RH_JOIN_INNER) {
      for (match = 0; match < found; match++) {
        int byte;
        for (byte = 0; byte < 8; byte++) {
          job->output[job->output_length + byte] = (unsigned char)(row->rowid >> (8 * byte));
          job->output[job->output_length + 8 + byte] = (unsigned char)(matches[match] >> (8 * byte));
        }
        job->output_length += 16;
        job->rows_out++;
      }
    } else if ((descriptor->join == RH_JOIN_SEMI) == (found > 0)) {
      int byte;
      for (byte = 0; byte < 8; byte++) {
        job->output[job->output_length + byte] = (unsigned char)(row->rowid >> (8 * byte));
      }
      job->output_length += 8;
      job->rows_out++;
    }
  }
  job->rows_in = input.count;
  free(matches);

  // OUTCOME
  if (poison_word >= 0) {
    table_poison_fail(job, poison_word);
  } else if (input.code != RH_CODE_SUCCESS) {
    job_fail(job, input.code, input.code == RH_CODE_BUS_ERROR ? UNIT_READ : UNIT_DECODER);
    job->error_address = input.address;
    job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT);
    if (!input.code_known) job->guessed |= FIELD_CODE;
    if (!input.address_known) job->care &= ~FIELD_ERROR_ADDRESS;
  } else if (job->output_length > capacity) {
    job_fail(job, RH_CODE_OVERFLOW, UNIT_WRITE);
    job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT);
  } else if (rh_bus_error_line(job->output_address, job->output_length, 1, &line)) {
    // A write response covers a whole burst, and the bursts are the engine's choice.
    job_fail(job, RH_CODE_BUS_ERROR, UNIT_WRITE);
    job->error_address = line;
    job->guessed |= FIELD_ERROR_ADDRESS;
    job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT);
  } else {
    job->care |= FIELD_OUTPUT;
  }
  free(input.rows);
}

static void job_print(const rh_job_t *job, int id) {
  printf("rh_model: job %d ring %d descriptor 0x%llx opcode %d predicted code 0x%02x flags 0x%02x "
         "rows in %llu out %llu error address 0x%llx output %llu bytes\n",
         id, job->ring, job->descriptor, job->opcode, job->code, job->flags, job->rows_in,
         job->rows_out, job->error_address, job->output_length);
}

int rh_job_predict(int ring, rh_u64 address, int chain_mode) {
  int id = job_new(ring, address);
  rh_job_t *job = &jobs[id];
  rh_descriptor_t descriptor;
  rh_rules_t rules;
  int holds = rh_model_table_owner() == ring;
  int state = rh_model_table_state();
  int recovering = 0;
  rh_u64 line;
  descriptor_read(address, &descriptor);
  memset(&rules, 0, sizeof rules);
  job->opcode = descriptor.opcode;
  job->code = RH_CODE_SUCCESS;

  // DESCRIPTOR RULES
  if (descriptor.chain != (chain_mode ? 1 : 0)) rule_add(&rules, RH_CODE_DESC_ERROR, UNIT_FRONT_END, 0);
  if (!opcode_known(descriptor.opcode)) rule_add(&rules, RH_CODE_DESC_ERROR, UNIT_FRONT_END, 0);
  if ((descriptor.opcode == RH_OP_PROBE || descriptor.opcode == RH_OP_SMJ) && descriptor.join == 3) {
    rule_add(&rules, RH_CODE_DESC_ERROR, UNIT_FRONT_END, 0);
  }
  if (descriptor.block & 63) {
    rule_add(&rules, RH_CODE_DESC_ERROR, UNIT_FRONT_END, 0);
  } else if (rh_bus_error_line(descriptor.block, RH_PARAM_BYTES, 0, &line)) {
    rule_add(&rules, RH_CODE_BUS_ERROR, UNIT_READ, line);
  } else if (opcode_built(descriptor.opcode)) {
    // PARAMETER RULES
    rh_side_t params;
    rh_side_params(descriptor.block, 0, &params);
    if (rh_side_check(&params)) rule_add(&rules, RH_CODE_DESC_ERROR, UNIT_FRONT_END, 0);
    if (descriptor.opcode != RH_OP_BUILD) {
      rh_u64 output = chain_mode ? rh_param_word(descriptor.block, RH_PW_OUTPUT) : descriptor.buffer2;
      if (output & 63) rule_add(&rules, RH_CODE_DESC_ERROR, UNIT_FRONT_END, 0);
    }
    if (descriptor.opcode == RH_OP_FILTER || descriptor.opcode == RH_OP_PARTITION) {
      int verdict = descriptor.opcode == RH_OP_FILTER ? rh_filter_rules(descriptor.block)
                                                      : rh_partition_rules(descriptor.block);
      if (verdict) rule_add(&rules, RH_CODE_DESC_ERROR, UNIT_FRONT_END, 0);
      if (verdict == 2) job->guessed |= FIELD_CODE | FIELD_ROWS_IN | FIELD_ROWS_OUT | FIELD_OUTPUT;
    }
    if ((descriptor.opcode == RH_OP_SORT || descriptor.opcode == RH_OP_SMJ) &&
        rh_sort_rules(descriptor.block, descriptor.opcode)) {
      rule_add(&rules, RH_CODE_DESC_ERROR, UNIT_FRONT_END, 0);
    }
  }
  if (opcode_known(descriptor.opcode) && !opcode_built(descriptor.opcode)) {
    rule_add(&rules, RH_CODE_UNSUPPORTED, UNIT_SEQUENCER, 0);
  }

  // TABLE RULES
  if (descriptor.opcode == RH_OP_BUILD && !descriptor.new_table) {
    if (!holds) {
      rule_add(&rules, RH_CODE_TABLE_ERROR, UNIT_SEQUENCER, 0);
      rules.table_reject = 1;
    } else if (state == RH_TABLE_RECOVERY) {
      rule_add(&rules, RH_CODE_UNSUPPORTED, UNIT_SEQUENCER, 0);
    } else if (rh_model_table_builds() >= RH_MAX_BUILDS) {
      rule_add(&rules, RH_CODE_TABLE_ERROR, UNIT_SEQUENCER, 0);
      rules.ninth_build = 1;
    } else if (state == RH_TABLE_INVALID) {
      rule_add(&rules, RH_CODE_TABLE_ERROR, UNIT_SEQUENCER, 0);
      job->guessed |= FIELD_CODE;
    }
  }
  if (descriptor.opcode == RH_OP_BUILD && descriptor.new_table && rh_model_table_owner() >= 0 && !holds) {
    snprintf(job->note, sizeof job->note, "BUILD with NEW completed while ring %d holds the table",
             rh_model_table_owner());
  }
  if (descriptor.opcode == RH_OP_PROBE) {
    if (!holds || state == RH_TABLE_INVALID) {
      rule_add(&rules, RH_CODE_TABLE_ERROR, UNIT_SEQUENCER, 0);
    } else if (state == RH_TABLE_RECOVERY && !recovery_built) {
      rule_add(&rules, RH_CODE_UNSUPPORTED, UNIT_SEQUENCER, 0);
    } else if (state == RH_TABLE_RECOVERY && (rh_param_word(descriptor.block, RH_PW_OUTPUT + 6) & 63)) {
      rule_add(&rules, RH_CODE_DESC_ERROR, UNIT_FRONT_END, 0);
    }
  }
  recovering = descriptor.opcode == RH_OP_PROBE && holds && state == RH_TABLE_RECOVERY && recovery_built;

  if (rules.count) {
    // REJECTED BEFORE ANY DATA
    job_fail(job, rules.code, rules.detail);
    job->error_address = rules.address;
    if (rules.mixed) job->guessed |= FIELD_CODE;
    if (descriptor.opcode == RH_OP_BUILD) {
      if (rules.ninth_build) {
        rh_table_set_state(RH_TABLE_INVALID);
      } else if (!rules.table_reject && rules.code != RH_CODE_UNSUPPORTED &&
                 rules.code != RH_CODE_TABLE_ERROR) {
        // A BUILD that ends in an error leaves its table invalid.
        if (descriptor.new_table && (rh_model_table_owner() < 0 || holds)) rh_table_take(ring);
        if (rh_model_table_owner() == ring) {
          rh_table_count_build();
          rh_table_set_state(RH_TABLE_INVALID);
        }
      }
    }
  } else {
    rh_u64 output = chain_mode ? rh_param_word(descriptor.block, RH_PW_OUTPUT) : descriptor.buffer2;
    switch (descriptor.opcode) {
      case RH_OP_FILTER:
        rh_filter_run(job, descriptor.block, output);
        break;
      case RH_OP_PARTITION:
        rh_partition_run(job, descriptor.block, output);
        break;
      case RH_OP_SORT:
      case RH_OP_SMJ:
        rh_sort_run(job, descriptor.block, descriptor.opcode, descriptor.join, output);
        break;
      case RH_OP_BUILD:
        build_run(job, &descriptor, ring);
        break;
      default:
        if (recovering) {
          rh_recovery_run(job, descriptor.block, descriptor.join, output, saved_builds, saved_build_count);
        } else {
          probe_run(job, &descriptor, chain_mode);
        }
        break;
    }
  }

  // A PROBE on a marked table that fails leaves the table invalid, even when it was turned
  // away before any data.
  if (recovering && job->code != RH_CODE_SUCCESS) rh_table_set_state(RH_TABLE_INVALID);

  // RELEASE
  if (descriptor.opcode == RH_OP_PROBE && descriptor.release && rh_model_table_owner() == ring) {
    rh_table_release();
  }

  if (job->code != RH_CODE_SUCCESS) {
    job->flags = 0;
    if (job->code != RH_CODE_BUS_ERROR && job->code != RH_CODE_PAGE_ERROR && !job->poison) {
      job->error_address = 0;
    }
  }
  if (job->code == RH_CODE_SUCCESS) job->detail = 0;
  // Only SCRATCH and the poison rules name the unit in the specification.
  if (job->code != RH_CODE_SUCCESS && job->code != RH_CODE_SCRATCH && !job->poison) {
    job->guessed |= FIELD_DETAIL;
  }
  if (verbose) job_print(job, id);
  return id;
}

int rh_job_predict_forced(int ring, rh_u64 address, int chain_mode, int code) {
  int id = job_new(ring, address);
  rh_job_t *job = &jobs[id];
  rh_descriptor_t descriptor;
  (void)chain_mode;
  descriptor_read(address, &descriptor);
  job->opcode = descriptor.opcode;
  job->code = code;
  job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT | FIELD_DETAIL);
  // The ERROR_ADDRESS of an ECC_ERROR depends on where the error was found, which only the test
  // can know, so it is checked only when the test names it.
  if (code != RH_CODE_ABORTED) job->care &= ~FIELD_ERROR_ADDRESS;

  // TABLE EFFECTS
  if (descriptor.opcode == RH_OP_BUILD) {
    if (descriptor.new_table && rh_model_table_owner() < 0) rh_table_take(ring);
    if (descriptor.new_table && rh_model_table_owner() == ring) rh_table_take(ring);
    if (rh_model_table_owner() == ring) {
      rh_table_count_build();
      rh_table_set_state(RH_TABLE_INVALID);
    }
  }
  if (descriptor.opcode == RH_OP_PROBE && recovery_built && rh_model_table_owner() == ring &&
      rh_model_table_state() == RH_TABLE_RECOVERY) {
    // The FLAGS of a PROBE that fails on a marked table are undefined.
    job->care &= ~FIELD_FLAGS;
    rh_table_set_state(RH_TABLE_INVALID);
  }
  if (descriptor.opcode == RH_OP_PROBE && descriptor.release && rh_model_table_owner() == ring) {
    rh_table_release();
  }
  if (verbose) job_print(job, id);
  return id;
}

// ============================================================================
// ACCESSORS
// ============================================================================
// A correctable error corrected during the job sets FLAGS bit 2, so the predicted flags carry it
// once a test names such an error. The model cannot see where an injected flip lands.
void rh_job_expect_corrected(int id, int corrected) {
  rh_job_t *job = job_get(id);
  if (!job) return;
  job->corrected = corrected;
  job->flags &= ~RH_FLAG_CORRECTED;
  if (corrected == 1) job->flags |= RH_FLAG_CORRECTED;
}

// The model cannot see where an injected error was found, so a test that knows names it.
void rh_job_expect_error_address(int id, rh_u64 address) {
  rh_job_t *job = job_get(id);
  if (!job) return;
  job->error_address = address;
  job->care |= FIELD_ERROR_ADDRESS;
  job->guessed &= ~FIELD_ERROR_ADDRESS;
}

// Page of a side A or B column that holds the line, walked from the parameter block
static rh_u64 page_of_line(rh_u64 descriptor, rh_u64 line) {
  rh_u64 block = rh_mem_read_u64(descriptor + 40);
  int side;
  int slot;
  for (side = 0; side < 2; side++) {
    for (slot = 0; slot < 4; slot++) {
      rh_u64 column = rh_param_word(block, 4 + 8 * side + 2 * slot);
      rh_u64 end = column + rh_param_word(block, 5 + 8 * side + 2 * slot);
      rh_u64 page = column;
      while (page < end) {
        rh_u64 lines = rh_mem_read_u32(page + 12);
        if (!lines) break;
        if (line >= page && line < page + 64 * lines) return page;
        page += 64 * lines;
      }
    }
  }
  return line;
}

void rh_job_expect_poison(int id, int memory, int unit, rh_u64 where) {
  rh_job_t *job = job_get(id);
  if (!job) return;
  job->code = RH_CODE_ECC_ERROR;
  job->detail = unit;
  job->poison = 1;
  job->flags = 0;
  job->care |= FIELD_CODE | FIELD_DETAIL | FIELD_ERROR_ADDRESS;
  job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT | FIELD_OUTPUT);
  job->guessed &= ~(FIELD_CODE | FIELD_DETAIL | FIELD_ERROR_ADDRESS);
  switch (memory) {
    case 0:  // reassembly buffer: a parameter, page or record line names itself
      if (unit == UNIT_FRONT_END || unit == UNIT_DECODER) job->error_address = where;
      else job->care &= ~FIELD_ERROR_ADDRESS;
      break;
    case 7:  // null bitmap buffers and value queues name the page
    case 8:
      job->error_address = page_of_line(job->descriptor, where);
      break;
    case 1:  // hash table memories: MEMORY above the log address
    case 2:
    case 6:
      job->error_address = ((rh_u64)memory << 24) | (where & 0xFFFFFF);
      break;
    case 5:  // table FIFOs as the table memories, write engine FIFOs 0
      if (unit == UNIT_TABLE) job->error_address = ((rh_u64)memory << 24) | (where & 0xFFFFFF);
      else if (unit == UNIT_WRITE) job->error_address = 0;
      else job->care &= ~FIELD_ERROR_ADDRESS;
      break;
    case 9:  // front end queues: a parameter block read names its last line, a status 0
      job->error_address = where;
      break;
    default:
      job->error_address = 0;
      break;
  }
}

// A SORT or SMJ that read back a run out of sort order: DETAIL the sort unit, ERROR_ADDRESS 0
void rh_job_expect_sort_order(int id) {
  rh_job_t *job = job_get(id);
  if (!job) return;
  job->code = RH_CODE_SORT_ORDER;
  job->detail = UNIT_SORT;
  job->flags = 0;
  job->error_address = 0;
  job->care |= FIELD_CODE | FIELD_FLAGS | FIELD_DETAIL | FIELD_ERROR_ADDRESS;
  job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT | FIELD_OUTPUT);
  job->guessed &= ~(FIELD_CODE | FIELD_FLAGS | FIELD_DETAIL | FIELD_ERROR_ADDRESS);
}

// The test compares the outputs itself, for a job whose data the test damaged on purpose
void rh_job_skip_output(int id) {
  rh_job_t *job = job_get(id);
  if (job) job->care &= ~FIELD_OUTPUT;
}

void rh_job_expect_queue_poison(int id, int queue, rh_u64 where) {
  enum { MEMORY_FIFOS = 5, MEMORY_FRONT_END = 9 };
  rh_job_t *job = job_get(id);
  if (!job) return;
  switch (queue) {
    case RH_QUEUE_WRITE_DATA:
    case RH_QUEUE_WRITE_UNTAGGED:
      rh_job_expect_poison(id, MEMORY_FIFOS, UNIT_WRITE, 0);
      break;
    case RH_QUEUE_FRONT_READ:
      rh_job_expect_poison(id, MEMORY_FRONT_END, UNIT_FRONT_END, where);
      break;
    case RH_QUEUE_WRITE_STATUS:
    case RH_QUEUE_FRONT_STATUS:
      // The status is rebuilt from the tag alone, so the counts are 0 as well
      if (queue == RH_QUEUE_WRITE_STATUS) rh_job_expect_poison(id, MEMORY_FIFOS, UNIT_WRITE, 0);
      else rh_job_expect_poison(id, MEMORY_FRONT_END, UNIT_FRONT_END, 0);
      job->rows_in = 0;
      job->rows_out = 0;
      job->care |= FIELD_FLAGS | FIELD_ROWS_IN | FIELD_ROWS_OUT;
      job->guessed &= ~(FIELD_FLAGS | FIELD_ROWS_IN | FIELD_ROWS_OUT);
      break;
    default:
      rh_model_error("unknown queue %d for a poisoned job", queue);
      break;
  }
}

int rh_job_code(int id) {
  rh_job_t *job = job_get(id);
  return job ? job->code : -1;
}

int rh_job_flags(int id) {
  rh_job_t *job = job_get(id);
  return job ? job->flags : -1;
}

int rh_job_detail(int id) {
  rh_job_t *job = job_get(id);
  return job ? job->detail : -1;
}

unsigned int rh_job_status_word(int id) {
  rh_job_t *job = job_get(id);
  if (!job) return 0;
  return (unsigned int)job->code | ((unsigned int)job->flags << 8) | ((unsigned int)job->detail << 16);
}

rh_u64 rh_job_rows_in(int id) {
  rh_job_t *job = job_get(id);
  return job ? job->rows_in : 0;
}

rh_u64 rh_job_rows_out(int id) {
  rh_job_t *job = job_get(id);
  return job ? job->rows_out : 0;
}

rh_u64 rh_job_error_address(int id) {
  rh_job_t *job = job_get(id);
  return job ? job->error_address : 0;
}

rh_u64 rh_job_output_address(int id) {
  rh_job_t *job = job_get(id);
  return job ? job->output_address : 0;
}

rh_u64 rh_job_output_length(int id) {
  rh_job_t *job = job_get(id);
  return job ? job->output_length : 0;
}

int rh_job_output_byte(int id, rh_u64 offset) {
  rh_job_t *job = job_get(id);
  if (!job || offset >= job->output_length) return -1;
  return job->output[offset];
}

rh_u64 rh_job_buffer_address(int id, int index) {
  rh_job_t *job = job_get(id);
  if (!job || index < 0 || index > 2) return 0;
  return index ? job->extra[index - 1].address : job->output_address;
}

rh_u64 rh_job_buffer_length(int id, int index) {
  rh_job_t *job = job_get(id);
  if (!job || index < 0 || index > 2) return 0;
  return index ? job->extra[index - 1].length : job->output_length;
}

int rh_job_buffer_byte(int id, int index, rh_u64 offset) {
  rh_job_t *job = job_get(id);
  if (!job || index < 0 || index > 2) return -1;
  if (!index) return rh_job_output_byte(id, offset);
  if (offset >= job->extra[index - 1].length) return -1;
  return job->extra[index - 1].bytes[offset];
}

void rh_job_free(int id) {
  rh_job_t *job = job_get(id);
  if (!job) return;
  free(job->output);
  free(job->extra[0].bytes);
  free(job->extra[1].bytes);
  job->output = NULL;
  job->extra[0].bytes = NULL;
  job->extra[1].bytes = NULL;
  job->used = 0;
}

// ============================================================================
// CHECKERS
// ============================================================================
typedef struct {
  const rh_job_t *job;
  int id;
  int mismatches;
} rh_check_t;

static void mismatch(rh_check_t *check, const char *field, rh_u64 expected, rh_u64 seen) {
  if (check->mismatches < max_prints) {
    printf("rh_model: MISMATCH job %d ring %d descriptor 0x%llx %s expected 0x%llx seen 0x%llx\n",
           check->id, check->job->ring, check->job->descriptor, field, expected, seen);
  }
  check->mismatches++;
}

static int checked(const rh_job_t *job, int field) {
  if (!(job->care & field)) return 0;
  return strict_checks || !(job->guessed & field);
}

static void compare(rh_check_t *check, int field, const char *name, rh_u64 expected, rh_u64 seen) {
  if (checked(check->job, field) && expected != seen) mismatch(check, name, expected, seen);
}

static int status_check(const rh_job_t *job, int id, rh_check_t *check) {
  rh_u64 address = job->descriptor;
  int flags_seen = rh_mem_read_u8(address + 1);
  int flag_mask = RH_FLAG_TABLE_OVERFLOW | RH_FLAG_RECOVERED | RH_FLAG_SMJ_FALLBACK | 0xF0;
  check->job = job;
  check->id = id;
  check->mismatches = 0;
  if (job->note[0]) {
    printf("rh_model: MISMATCH job %d ring %d descriptor 0x%llx %s\n", id, job->ring, job->descriptor,
           job->note);
    check->mismatches++;
  }

  // STATUS WORD
  compare(check, FIELD_CODE, "CODE", (rh_u64)job->code, (rh_u64)rh_mem_read_u8(address));
  compare(check, FIELD_FLAGS, "FLAGS (bits 0, 1, 3 and 7:4)", (rh_u64)(job->flags & flag_mask),
          (rh_u64)(flags_seen & flag_mask));
  if (job->corrected >= 0 && ((flags_seen >> 2) & 1) != job->corrected) {
    mismatch(check, "FLAGS.CORRECTED", (rh_u64)job->corrected, (rh_u64)((flags_seen >> 2) & 1));
  }
  compare(check, FIELD_DETAIL, "DETAIL unit", (rh_u64)job->detail, (rh_u64)(rh_mem_read_u8(address + 2) & 0xF));
  if (rh_mem_read_u8(address + 2) & 0xF0) {
    mismatch(check, "DETAIL bits 7:4", 0, (rh_u64)(rh_mem_read_u8(address + 2) >> 4));
  }
  if (rh_mem_read_u8(address + 3)) mismatch(check, "status bits 31:24 (OWN and reserved)", 0, (rh_u64)rh_mem_read_u8(address + 3));
  if (rh_mem_read_u32(address + 4)) mismatch(check, "bytes 4 to 7", 0, rh_mem_read_u32(address + 4));

  // COUNTS AND ADDRESS
  compare(check, FIELD_ROWS_IN, "ROWS_IN", job->rows_in, rh_mem_read_u64(address + 8));
  compare(check, FIELD_ROWS_OUT, "ROWS_OUT", job->rows_out, rh_mem_read_u64(address + 16));
  compare(check, FIELD_ERROR_ADDRESS, "ERROR_ADDRESS", job->error_address, rh_mem_read_u64(address + 24));
  return check->mismatches;
}

int rh_job_check_status(int id) {
  rh_job_t *job = job_get(id);
  rh_check_t check;
  if (!job) {
    total_mismatches++;
    return 1;
  }
  status_check(job, id, &check);
  total_mismatches += check.mismatches;
  return check.mismatches;
}

static void buffer_check(rh_check_t *check, int index, rh_u64 address, const unsigned char *expected,
                         rh_u64 length) {
  unsigned char *seen;
  rh_u64 offset;
  if (!length) return;
  seen = (unsigned char *)malloc((size_t)length);
  rh_mem_read_bytes(address, seen, (size_t)length);
  for (offset = 0; offset < length; offset++) {
    if (seen[offset] != expected[offset]) {
      char field[96];
      snprintf(field, sizeof field, "output %d byte 0x%llx (address 0x%llx)", index, offset,
               address + offset);
      mismatch(check, field, expected[offset], seen[offset]);
    }
  }
  free(seen);
}

int rh_job_check(int id) {
  rh_job_t *job = job_get(id);
  rh_check_t check;
  if (!job) {
    total_mismatches++;
    return 1;
  }
  status_check(job, id, &check);

  // OUTPUT BYTES
  if (checked(job, FIELD_OUTPUT)) {
    buffer_check(&check, 0, job->output_address, job->output, job->output_length);
    buffer_check(&check, 1, job->extra[0].address, job->extra[0].bytes, job->extra[0].length);
    buffer_check(&check, 2, job->extra[1].address, job->extra[1].bytes, job->extra[1].length);
  }
  if (max_prints > 0 && check.mismatches > max_prints) {
    printf("rh_model: job %d has %d mismatches, %d printed\n", id, check.mismatches, max_prints);
  }
  total_mismatches += check.mismatches;
  return check.mismatches;
}

// ============================================================================
// SORT AND PARTITION REFERENCE
// ============================================================================
static int row_before(const rh_row_t *a, const rh_row_t *b) {
  if (a->key0 != b->key0) return a->key0 < b->key0;
  if (a->key1 != b->key1) return a->key1 < b->key1;
  return a->rowid < b->rowid;
}

void rh_ref_sort(rh_row_t *rows, size_t count) {
  rh_row_t *buffer;
  size_t width;
  if (count < 2) return;
  buffer = (rh_row_t *)malloc(sizeof(rh_row_t) * count);

  // bottom-up merge sort, which keeps equal rows in input order
  for (width = 1; width < count; width *= 2) {
    size_t low;
    for (low = 0; low < count; low += 2 * width) {
      size_t middle = low + width < count ? low + width : count;
      size_t high = low + 2 * width < count ? low + 2 * width : count;
      size_t left = low;
      size_t right = middle;
      size_t out = low;
      while (left < middle && right < high) {
        buffer[out++] = row_before(&rows[right], &rows[left]) ? rows[right++] : rows[left++];
      }
      while (left < middle) buffer[out++] = rows[left++];
      while (right < high) buffer[out++] = rows[right++];
    }
    memcpy(rows, buffer, sizeof(rh_row_t) * count);
  }
  free(buffer);
}

void rh_ref_partition(const rh_row_t *rows, size_t count, rh_u64 seed, int two_keys, int radix_shift,
                      int fanout_log2, rh_row_t *out, uint64_t *offsets) {
  size_t fanout = (size_t)1 << fanout_log2;
  size_t *start = (size_t *)calloc(fanout + 1, sizeof(size_t));
  size_t *field = (size_t *)malloc(sizeof(size_t) * (count ? count : 1));
  size_t i;
  int low = 32 + radix_shift;
  for (i = 0; i < count; i++) {
    rh_u64 hash = rh_hash(seed, rows[i].key0, two_keys ? rows[i].key1 : 0, two_keys);
    rh_u64 bits = low < 64 ? hash >> low : 0;
    field[i] = (size_t)(bits & (fanout - 1));
    start[field[i] + 1]++;
  }
  for (i = 0; i < fanout; i++) start[i + 1] += start[i];
  for (i = 0; i <= fanout; i++) offsets[i] = (uint64_t)start[i] * (uint64_t)rh_record_bytes(two_keys);
  for (i = 0; i < count; i++) out[start[field[i]]++] = rows[i];
  free(start);
  free(field);
}

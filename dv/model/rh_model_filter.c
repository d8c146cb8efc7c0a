#include <stdlib.h>
#include <string.h>

#include "rh_model_internal.h"

enum { PREDICATES = 4, SET_VALUES = 16 };
enum { COLUMN_KEY0 = 0, COLUMN_KEY1 = 1, COLUMN_FILTER = 2 };
enum { OP_RANGE = 0, OP_EQUAL = 1, OP_UNEQUAL = 2, OP_SET = 3 };

typedef struct {
  int enabled;
  int column;
  int op;
  rh_u64 lo;
  rh_u64 hi;
} rh_predicate_t;

static void predicate_read(rh_u64 block, int index, rh_predicate_t *predicate) {
  int word = RH_PW_PREDICATE + 4 * index;
  rh_u64 config = rh_param_word(block, word);
  predicate->enabled = (int)(config & 1);
  predicate->column = (int)((config >> 1) & 3);
  predicate->op = (int)((config >> 3) & 3);
  predicate->lo = rh_param_word(block, word + 1);
  predicate->hi = rh_param_word(block, word + 2);
}

// ============================================================================
// PARAMETER RULES
// ============================================================================
int rh_filter_rules(rh_u64 block) {
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  int records = (config & RH_CFG_SIDE_A_RECORDS) != 0;
  rh_u64 filter_address = rh_param_word(block, RH_PW_SIDE_A + 6);
  rh_u64 filter_length = rh_param_word(block, RH_PW_SIDE_A + 7);
  int definite = 0;
  int chosen = 0;
  int i;

  for (i = 0; i < PREDICATES; i++) {
    rh_predicate_t predicate;
    predicate_read(block, i, &predicate);
    if (!predicate.enabled) continue;
    if (predicate.column == 3) definite = 1;
    if (predicate.column == COLUMN_KEY1 && !(config & RH_CFG_KEY1_ENABLE)) definite = 1;
    if (predicate.column == COLUMN_FILTER) {
      // A record stream has no filter column slot.
      if (filter_length == 0) definite = 1;
      else if (records) chosen = 1;
    }
    if (predicate.op == OP_SET && (predicate.hi & 31) > SET_VALUES) definite = 1;
  }

  // ALIGNMENT OF THE BUFFERS IN USE
  if (!records && filter_length && (filter_address & 63)) definite = 1;
  if (rh_param_word(block, RH_PW_OUTPUT + 3) && (rh_param_word(block, RH_PW_OUTPUT + 2) & 63)) definite = 1;
  if ((config & RH_CFG_OUTPUT_NULLS) && (rh_param_word(block, RH_PW_OUTPUT + 4) & 63)) definite = 1;
  return definite ? 1 : chosen ? 2 : 0;
}

// ============================================================================
// PREDICATES
// ============================================================================
static int predicate_holds(const rh_predicate_t *predicate, const rh_u64 *set, const rh_row_t *row) {
  rh_u64 value;
  int is_null;
  int i;
  switch (predicate->column) {
    case COLUMN_KEY0:
      value = row->key0;
      is_null = row->null0;
      break;
    case COLUMN_KEY1:
      value = row->key1;
      is_null = row->null1;
      break;
    default:
      value = row->filter;
      is_null = row->null_filter;
      break;
  }
  if (is_null) return 0;
  switch (predicate->op) {
    case OP_RANGE:
      return predicate->lo <= value && value <= predicate->hi;
    case OP_EQUAL:
      return value == predicate->lo;
    case OP_UNEQUAL:
      return value != predicate->lo;
    default:
      for (i = 0; i < (int)(predicate->hi & 31); i++) {
        if (set[i] == value) return 1;
      }
      return 0;
  }
}

// ============================================================================
// EXECUTION
// ============================================================================
static void put_u64(unsigned char *bytes, rh_u64 value) {
  int i;
  for (i = 0; i < 8; i++) bytes[i] = (unsigned char)(value >> (8 * i));
}

void rh_filter_run(rh_job_t *job, rh_u64 block, rh_u64 output) {
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  int with_nulls = (config & RH_CFG_OUTPUT_NULLS) != 0;
  rh_u64 bitmap_capacity = rh_param_word(block, RH_PW_OUTPUT + 3);
  rh_predicate_t predicate[PREDICATES];
  rh_u64 set[SET_VALUES];
  rh_side_t params;
  rh_side_result_t input;
  unsigned char *records;
  unsigned char *bitmap;
  unsigned char *nulls;
  rh_u64 size;
  rh_u64 bitmap_bytes;
  rh_u64 selected = 0;
  rh_u64 line;
  size_t i;
  int p;

  for (p = 0; p < PREDICATES; p++) predicate_read(block, p, &predicate[p]);
  for (p = 0; p < SET_VALUES; p++) set[p] = rh_param_word(block, RH_PW_SET_VALUE + p);
  rh_side_params(block, 0, &params);
  params.filter_column = !params.records && params.slot_length[3] != 0;
  params.filter_signed = (config & RH_CFG_FILTER_SIGNED) != 0;
  rh_side_read(&params, (config & RH_CFG_KEY0_SIGNED) != 0, (config & RH_CFG_KEY1_SIGNED) != 0, &input);
  job->rows_in = input.count;
  if (input.code != RH_CODE_SUCCESS) {
    rh_job_input_failed(job, &input);
    free(input.rows);
    return;
  }

  // SELECTION
  size = (rh_u64)rh_record_bytes(params.two_keys);
  bitmap_bytes = (input.count + 7) / 8;
  records = (unsigned char *)malloc((size_t)(input.count * size) + 1);
  nulls = (unsigned char *)malloc(input.count + 1);
  bitmap = (unsigned char *)calloc((size_t)bitmap_bytes + 1, 1);
  for (i = 0; i < input.count; i++) {
    const rh_row_t *row = &input.rows[i];
    int keep = 1;
    for (p = 0; p < PREDICATES && keep; p++) {
      if (predicate[p].enabled) keep = predicate_holds(&predicate[p], set, row);
    }
    if (!keep) continue;
    bitmap[i / 8] |= (unsigned char)(1u << (i % 8));
    put_u64(records + selected * size, row->key0);
    if (params.two_keys) put_u64(records + selected * size + 8, row->key1);
    put_u64(records + selected * size + size - 8, row->rowid);
    nulls[selected] = (unsigned char)((row->null0 ? 1 : 0) | (params.two_keys && row->null1 ? 2 : 0));
    selected++;
  }
  job->rows_out = selected;
  rh_job_set_output(job, 0, output, records, selected * size);
  if (bitmap_capacity) rh_job_set_output(job, 1, rh_param_word(block, RH_PW_OUTPUT + 2), bitmap, bitmap_bytes);
  if (with_nulls) rh_job_set_output(job, 2, rh_param_word(block, RH_PW_OUTPUT + 4), nulls, selected);

  // SIZE RULES
  if (selected * size > rh_param_word(block, RH_PW_OUTPUT + 1) ||
      (bitmap_capacity && bitmap_bytes > bitmap_capacity) ||
      (with_nulls && selected > rh_param_word(block, RH_PW_OUTPUT + 5))) {
    job->code = RH_CODE_OVERFLOW;
    job->detail = UNIT_WRITE;
    job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT);
    // FILTER writes as it goes, so a faulted line ahead of the overflow may fail it first.
    if (rh_job_write_error(job, &line)) job->guessed |= FIELD_CODE | FIELD_ERROR_ADDRESS;
  } else {
    rh_job_finish_writes(job);
  }
  free(records);
  free(bitmap);
  free(nulls);
  free(input.rows);
}

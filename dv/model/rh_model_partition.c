#include <stdlib.h>
#include <string.h>

#include "rh_model_internal.h"

// ============================================================================
// PARAMETER RULES
// ============================================================================
static int fanout_log2_of(rh_u64 config) { return (int)((config >> RH_CFG_FANOUT_LOG2_SHIFT) & 0xF); }

static int radix_shift_of(rh_u64 config) { return (int)((config >> RH_CFG_RADIX_SHIFT_SHIFT) & 0x3F); }

int rh_partition_rules(rh_u64 block) {
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  int fanout_log2 = fanout_log2_of(config);
  if (fanout_log2 < 4 || fanout_log2 > 8) return 1;
  if (radix_shift_of(config) + fanout_log2 > 32) return 1;

  // output 1 always carries the offset table, output 2 only with OUTPUT_NULLS
  if (rh_param_word(block, RH_PW_OUTPUT + 2) & 63) return 1;
  if ((config & RH_CFG_OUTPUT_NULLS) && (rh_param_word(block, RH_PW_OUTPUT + 4) & 63)) return 1;
  return 0;
}

// ============================================================================
// RECORDS
// ============================================================================
static void put_u64(unsigned char *bytes, rh_u64 value) {
  int i;
  for (i = 0; i < 8; i++) bytes[i] = (unsigned char)(value >> (8 * i));
}

static void record_put(unsigned char *bytes, const rh_row_t *row, int two_keys) {
  put_u64(bytes, row->key0);
  if (two_keys) put_u64(bytes + 8, row->key1);
  put_u64(bytes + (two_keys ? 16 : 8), row->rowid);
}

static unsigned char null_flags(const rh_row_t *row, int two_keys) {
  return (unsigned char)((row->null0 ? 1 : 0) | (two_keys && row->null1 ? 2 : 0));
}

// ============================================================================
// EXECUTION
// ============================================================================
void rh_partition_run(rh_job_t *job, rh_u64 block, rh_u64 output) {
  rh_u64 config = rh_param_word(block, RH_PW_CONFIG);
  rh_u64 seed = rh_param_word(block, RH_PW_SEED);
  int fanout_log2 = fanout_log2_of(config);
  size_t fanout = (size_t)1 << fanout_log2;
  int with_nulls = (config & RH_CFG_OUTPUT_NULLS) != 0;
  rh_side_t params;
  rh_side_result_t input;
  rh_row_t *ordered;
  uint64_t *offsets;
  unsigned char *records;
  unsigned char *table;
  unsigned char *nulls;
  rh_u64 size;
  size_t i;

  rh_side_params(block, 0, &params);
  rh_side_read(&params, (config & RH_CFG_KEY0_SIGNED) != 0, (config & RH_CFG_KEY1_SIGNED) != 0, &input);
  job->rows_in = input.count;
  job->rows_out = input.count;
  if (input.code != RH_CODE_SUCCESS) {
    rh_job_input_failed(job, &input);
    free(input.rows);
    return;
  }

  // SIZE RULES, checked once the first pass has counted the rows
  size = (rh_u64)rh_record_bytes(params.two_keys);
  if (rh_param_word(block, RH_PW_OUTPUT + 1) < input.count * size ||
      rh_param_word(block, RH_PW_OUTPUT + 3) < (rh_u64)(fanout + 1) * 8 ||
      (with_nulls && rh_param_word(block, RH_PW_OUTPUT + 5) < input.count)) {
    job->code = RH_CODE_OVERFLOW;
    job->detail = UNIT_PARTITIONER;
    job->care &= ~(FIELD_ROWS_IN | FIELD_ROWS_OUT);
    free(input.rows);
    return;
  }

  // PARTITION ORDER
  ordered = (rh_row_t *)malloc(sizeof(rh_row_t) * (input.count ? input.count : 1));
  offsets = (uint64_t *)malloc(sizeof(uint64_t) * (fanout + 1));
  rh_ref_partition(input.rows, input.count, seed, params.two_keys, radix_shift_of(config), fanout_log2,
                   ordered, offsets);

  // OUTPUT BYTES
  records = (unsigned char *)malloc((size_t)(input.count * size) + 1);
  table = (unsigned char *)malloc((fanout + 1) * 8);
  nulls = (unsigned char *)malloc(input.count + 1);
  for (i = 0; i < input.count; i++) {
    record_put(records + i * size, &ordered[i], params.two_keys);
    nulls[i] = null_flags(&ordered[i], params.two_keys);
  }
  for (i = 0; i <= fanout; i++) put_u64(table + 8 * i, offsets[i]);
  rh_job_set_output(job, 0, output, records, input.count * size);
  rh_job_set_output(job, 1, rh_param_word(block, RH_PW_OUTPUT + 2), table, (rh_u64)(fanout + 1) * 8);
  if (with_nulls) rh_job_set_output(job, 2, rh_param_word(block, RH_PW_OUTPUT + 4), nulls, input.count);
  rh_job_finish_writes(job);

  free(records);
  free(table);
  free(nulls);
  free(ordered);
  free(offsets);
  free(input.rows);
}

#ifndef RH_MODEL_INTERNAL_H
#define RH_MODEL_INTERNAL_H

#include "rh_model.h"

#ifdef __cplusplus
extern "C" {
#endif

rh_u64 rh_splitmix(rh_u64 *state);
void rh_model_error(const char *format, ...);
int rh_model_verbose_level(void);
unsigned int rh_crc32c_update(unsigned int crc, const unsigned char *data, size_t length);

// ============================================================================
// EXECUTOR
// ============================================================================
// Shared by the executor and the operator files.
enum {
  FIELD_CODE = 1 << 0,
  FIELD_FLAGS = 1 << 1,
  FIELD_DETAIL = 1 << 2,
  FIELD_ROWS_IN = 1 << 3,
  FIELD_ROWS_OUT = 1 << 4,
  FIELD_ERROR_ADDRESS = 1 << 5,
  FIELD_OUTPUT = 1 << 6,  // the bytes of outputs 0, 1 and 2
  FIELD_ALL = (1 << 7) - 1
};

enum {
  UNIT_FRONT_END = 0,
  UNIT_READ = 1,
  UNIT_DECODER = 2,
  UNIT_FILTER = 3,
  UNIT_HASH = 4,
  UNIT_TABLE = 5,
  UNIT_PARTITIONER = 6,
  UNIT_SORT = 7,
  UNIT_WRITE = 8,
  UNIT_RECOVERY = 9,
  UNIT_SEQUENCER = 10
};

typedef struct {
  rh_u64 address;
  unsigned char *bytes;
  rh_u64 length;  // bytes the job writes, checked exactly
} rh_buffer_t;

typedef struct {
  int used;
  int ring;
  rh_u64 descriptor;
  int opcode;
  int code;
  int flags;
  int detail;
  rh_u64 rows_in;
  rh_u64 rows_out;
  rh_u64 error_address;
  int care;     // fields with a defined value
  int guessed;  // fields whose rule the model had to choose
  int corrected;
  int poison;   // DETAIL and ERROR_ADDRESS set by the poison rules
  rh_u64 output_address;
  unsigned char *output;
  rh_u64 output_length;
  rh_buffer_t extra[2];  // outputs 1 and 2
  char note[256];
} rh_job_t;

typedef struct {
  int side;
  int records;
  int two_keys;
  int rowid_column;
  int nulls;
  int filter_column;  // slot 3 is read, set by the caller
  int filter_signed;
  rh_u64 rowid_base;
  rh_u64 slot_address[4];
  rh_u64 slot_length[4];
} rh_side_t;

typedef struct {
  int code;           // SUCCESS or the error code
  int code_known;
  rh_u64 address;
  int address_known;
  rh_row_t *rows;     // rows decoded, all of them on success
  size_t count;
} rh_side_result_t;

int rh_record_bytes(int two_keys);
int rh_bus_error_line(rh_u64 address, rh_u64 length, int is_write, rh_u64 *line_out);
void rh_side_params(rh_u64 block, int side, rh_side_t *params);
int rh_side_check(const rh_side_t *params);  // DESC_ERROR rules of a side
void rh_side_read(const rh_side_t *params, int key0_signed, int key1_signed,
                  rh_side_result_t *result);  // null keys read as 0

// Job results. Output index 0 to 2; the bytes are copied.
void rh_job_set_output(rh_job_t *job, int index, rh_u64 address, const unsigned char *bytes,
                       rh_u64 length);
void rh_job_input_failed(rh_job_t *job, const rh_side_result_t *input);
int rh_job_write_error(const rh_job_t *job, rh_u64 *line_out);  // first faulted line of the outputs
void rh_job_finish_writes(rh_job_t *job);  // BUS_ERROR on a faulted output line, else outputs checked

// Operators. The rules return 0 when the parameters pass, 1 for DESC_ERROR, and 2 for
// DESC_ERROR by a rule the model chose.
int rh_filter_rules(rh_u64 block);
void rh_filter_run(rh_job_t *job, rh_u64 block, rh_u64 output);
int rh_partition_rules(rh_u64 block);
void rh_partition_run(rh_job_t *job, rh_u64 block, rh_u64 output);
int rh_sort_rules(rh_u64 block, int opcode);  // SORT and SMJ
void rh_sort_run(rh_job_t *job, rh_u64 block, int opcode, int join, rh_u64 output);
unsigned char *rh_smj_rows(rh_row_t *probe, size_t probe_count, rh_row_t *build, size_t build_count,
                           int two_keys, int join, rh_u64 *length,
                           rh_u64 *records);  // sorts both sides in place

// Recovery. The parameters of every BUILD since NEW are kept as the engine keeps them.
typedef struct {
  rh_side_t side;
  int key0_signed;
  int key1_signed;
  rh_u64 seed;
} rh_saved_build_t;

void rh_recovery_run(rh_job_t *job, rh_u64 block, int join, rh_u64 output,
                     const rh_saved_build_t *builds, int build_count);

#ifdef __cplusplus
}
#endif

#endif

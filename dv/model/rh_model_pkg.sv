// DPI imports of the C reference model.
package rh_model_pkg;

  // Opcode bitmap with SORT and SMJ, as CAPABILITIES[15:8] would show it
  localparam int unsigned RH_OPCODES_ALL = 32'h7E;

  // Tagged queue entries, as rh_model.h numbers them
  localparam int RH_QUEUE_WRITE_DATA = 0;
  localparam int RH_QUEUE_WRITE_UNTAGGED = 1;
  localparam int RH_QUEUE_WRITE_STATUS = 2;
  localparam int RH_QUEUE_FRONT_READ = 3;
  localparam int RH_QUEUE_FRONT_STATUS = 4;

  // HOST MEMORY
  import "DPI-C" function void rh_mem_reset();
  import "DPI-C" function void rh_mem_read_line(input longint unsigned address,
                                                output bit [511:0] data);
  import "DPI-C" function void rh_mem_write_line(input longint unsigned address,
                                                 input bit [511:0] data, input bit [63:0] strobe);
  import "DPI-C" function void rh_mem_write_u8(input longint unsigned address, input int value);
  import "DPI-C" function int rh_mem_read_u8(input longint unsigned address);
  import "DPI-C" function void rh_mem_write_u32(input longint unsigned address,
                                                input int unsigned value);
  import "DPI-C" function int unsigned rh_mem_read_u32(input longint unsigned address);
  import "DPI-C" function void rh_mem_write_u64(input longint unsigned address,
                                                input longint unsigned value);
  import "DPI-C" function longint unsigned rh_mem_read_u64(input longint unsigned address);
  import "DPI-C" function void rh_mem_fill(input longint unsigned address,
                                           input longint unsigned length, input int pattern);
  import "DPI-C" function longint unsigned rh_mem_count_unlike(input longint unsigned address,
                                                               input longint unsigned length,
                                                               input int pattern);
  import "DPI-C" function longint unsigned rh_mem_lines_used();
  import "DPI-C" function void rh_mem_set_response(input longint unsigned address,
                                                   input int is_write, input int response);
  import "DPI-C" function int rh_mem_response(input longint unsigned address, input int is_write);
  import "DPI-C" function void rh_mem_clear_responses();

  // KEY SETS
  import "DPI-C" function int rh_keys_new();
  import "DPI-C" function void rh_keys_clear(input int set);
  import "DPI-C" function int rh_keys_count(input int set);
  import "DPI-C" function void rh_keys_push(input int set, input longint unsigned value,
                                            input int is_null);
  import "DPI-C" function longint unsigned rh_keys_value(input int set, input int index);
  import "DPI-C" function int rh_keys_is_null(input int set, input int index);
  import "DPI-C" function void rh_keys_set(input int set, input int index,
                                           input longint unsigned value, input int is_null);
  import "DPI-C" function void rh_keys_append(input int set, input int source);
  import "DPI-C" function void rh_keys_gen_uniform(input int set, input int count,
                                                   input longint unsigned seed);
  import "DPI-C" function void rh_keys_gen_sequential(input int set, input int count,
                                                      input longint unsigned start,
                                                      input longint unsigned step);
  import "DPI-C" function void rh_keys_gen_equal(input int set, input int count,
                                                 input longint unsigned value);
  import "DPI-C" function void rh_keys_gen_duplicates(input int set, input int count,
                                                      input int factor,
                                                      input longint unsigned seed);
  import "DPI-C" function void rh_keys_gen_corners(input int set, input int count,
                                                   input int width, input int is_signed,
                                                   input longint unsigned seed);
  import "DPI-C" function int rh_keys_gen_targeted(
      input int set, input int count, input longint unsigned hash_seed, input int width,
      input int is_signed, input int bank, input int left, input int right,
      input longint unsigned search_seed);
  import "DPI-C" function void rh_keys_set_nulls(input int set, input int rate_permille,
                                                 input longint unsigned seed);
  import "DPI-C" function void rh_keys_shuffle(input int set, input longint unsigned seed);
  import "DPI-C" function void rh_keys_mask(input int set, input int width);

  // DATA BUILDERS
  import "DPI-C" function longint unsigned rh_page_bytes(input int rows, input int width,
                                                         input int with_nulls);
  import "DPI-C" function longint unsigned rh_page_write(
      input longint unsigned address, input int set, input int first_row, input int rows,
      input int width, input int with_nulls);
  import "DPI-C" function longint unsigned rh_column_bytes(input int rows, input int width,
                                                           input int with_nulls,
                                                           input int rows_per_page);
  import "DPI-C" function longint unsigned rh_column_write(
      input longint unsigned address, input int set, input int width, input int with_nulls,
      input int rows_per_page);
  import "DPI-C" function longint unsigned rh_column_page_address(input longint unsigned column,
                                                                  input int page);
  import "DPI-C" function void rh_page_corrupt(input longint unsigned page, input int kind);
  import "DPI-C" function void rh_page_reseal(input longint unsigned page);
  import "DPI-C" function longint unsigned rh_records_write(
      input longint unsigned address, input int key0_set, input int key1_set,
      input int rowid_set, input longint unsigned rowid_base, input int width,
      input int is_signed);
  import "DPI-C" function longint unsigned rh_null_array_write(input longint unsigned address,
                                                               input int key0_set,
                                                               input int key1_set);

  // PARAMETER BLOCKS
  import "DPI-C" function void rh_param_clear(input longint unsigned block);
  import "DPI-C" function void rh_param_set_word(input longint unsigned block, input int word,
                                                 input longint unsigned value);
  import "DPI-C" function longint unsigned rh_param_word(input longint unsigned block,
                                                         input int word);
  import "DPI-C" function longint unsigned rh_config_field(input string name,
                                                           input longint unsigned value);
  import "DPI-C" function void rh_param_set_config(input longint unsigned block,
                                                   input longint unsigned config_word);
  import "DPI-C" function void rh_param_set_seed(input longint unsigned block,
                                                 input longint unsigned seed);
  import "DPI-C" function void rh_param_set_rowid_base(input longint unsigned block,
                                                       input int side,
                                                       input longint unsigned base);
  import "DPI-C" function void rh_param_set_column(input longint unsigned block, input int side,
                                                   input int slot,
                                                   input longint unsigned address,
                                                   input longint unsigned length);
  import "DPI-C" function void rh_param_set_output(input longint unsigned block, input int index,
                                                   input longint unsigned address,
                                                   input longint unsigned capacity);
  import "DPI-C" function void rh_param_set_predicate(input longint unsigned block,
                                                      input int index,
                                                      input longint unsigned config_word,
                                                      input longint unsigned lo,
                                                      input longint unsigned hi);
  import "DPI-C" function void rh_param_set_set_value(input longint unsigned block,
                                                      input int index,
                                                      input longint unsigned value);

  // DESCRIPTORS
  import "DPI-C" function longint unsigned rh_desc_control(input int opcode, input int join_kind,
                                                           input int ioc, input int chain,
                                                           input int new_table,
                                                           input int release_table);
  import "DPI-C" function void rh_desc_write(input longint unsigned address,
                                             input longint unsigned control,
                                             input longint unsigned buffer1,
                                             input longint unsigned buffer2,
                                             input longint unsigned user_tag);
  import "DPI-C" function longint unsigned rh_ring_desc_address(input longint unsigned base,
                                                                input int index);
  import "DPI-C" function void rh_desc_set_next(input longint unsigned address,
                                                input longint unsigned next);
  import "DPI-C" function void rh_desc_post(input longint unsigned address);
  import "DPI-C" function void rh_desc_post_dirty(input longint unsigned address,
                                                  input int pattern);
  import "DPI-C" function void rh_desc_unpost(input longint unsigned address);
  import "DPI-C" function int rh_desc_owned(input longint unsigned address);
  import "DPI-C" function int unsigned rh_desc_status_word(input longint unsigned address);

  // HASH, CRC AND KEYS
  import "DPI-C" function longint unsigned rh_hash_mix(input longint unsigned value);
  import "DPI-C" function longint unsigned rh_hash(input longint unsigned seed,
                                                   input longint unsigned key0,
                                                   input longint unsigned key1,
                                                   input int two_keys);
  import "DPI-C" function int rh_hash_bank(input longint unsigned hash);
  import "DPI-C" function int rh_hash_left(input longint unsigned hash);
  import "DPI-C" function int rh_hash_right(input longint unsigned hash);
  import "DPI-C" function longint unsigned rh_normalize(input longint unsigned raw,
                                                        input int width, input int is_signed);
  import "DPI-C" function int unsigned rh_crc32c_mem(input longint unsigned address,
                                                     input longint unsigned length);

  // MODEL STATE
  import "DPI-C" function void rh_model_reset();
  import "DPI-C" function void rh_model_soft_reset();
  import "DPI-C" function void rh_model_ring_reset(input int ring);
  import "DPI-C" function void rh_model_ring_stopped(input int ring);
  import "DPI-C" function void rh_model_table_invalidate();
  import "DPI-C" function void rh_model_inject_buckets();
  import "DPI-C" function int rh_model_poisoned_bucket();
  import "DPI-C" function int rh_model_table_owner();
  import "DPI-C" function int rh_model_table_state();
  import "DPI-C" function int rh_model_table_rows();
  import "DPI-C" function int rh_model_table_builds();
  import "DPI-C" function int unsigned rh_model_global_status_table();
  import "DPI-C" function void rh_model_set_choice(input int policy);
  import "DPI-C" function void rh_model_set_strict(input int strict);
  import "DPI-C" function void rh_model_set_opcodes(input int unsigned bitmap);
  import "DPI-C" function int unsigned rh_model_opcodes();
  import "DPI-C" function void rh_model_set_recovery(input int built);
  import "DPI-C" function int rh_model_recovery_depth();
  import "DPI-C" function int rh_model_recovery_fallback();
  import "DPI-C" function void rh_model_set_verbose(input int level);
  import "DPI-C" function void rh_model_set_max_prints(input int count);

  // EXECUTOR AND CHECKERS
  import "DPI-C" function int rh_job_predict(input int ring, input longint unsigned descriptor,
                                             input int chain_mode);
  import "DPI-C" function int rh_job_predict_forced(input int ring,
                                                    input longint unsigned descriptor,
                                                    input int chain_mode, input int code);
  import "DPI-C" function void rh_job_expect_corrected(input int job, input int corrected);
  import "DPI-C" function void rh_job_expect_error_address(input int job,
                                                            input longint unsigned address);
  import "DPI-C" function void rh_job_expect_poison(input int job, input int memory, input int unit,
                                                    input longint unsigned where);
  import "DPI-C" function void rh_job_expect_queue_poison(input int job, input int entry,
                                                          input longint unsigned where);
  import "DPI-C" function void rh_job_expect_sort_order(input int job);
  import "DPI-C" function void rh_job_skip_output(input int job);
  import "DPI-C" function int rh_job_code(input int job);
  import "DPI-C" function int rh_job_flags(input int job);
  import "DPI-C" function int rh_job_detail(input int job);
  import "DPI-C" function int unsigned rh_job_status_word(input int job);
  import "DPI-C" function longint unsigned rh_job_rows_in(input int job);
  import "DPI-C" function longint unsigned rh_job_rows_out(input int job);
  import "DPI-C" function longint unsigned rh_job_error_address(input int job);
  import "DPI-C" function longint unsigned rh_job_output_address(input int job);
  import "DPI-C" function longint unsigned rh_job_output_length(input int job);
  import "DPI-C" function int rh_job_output_byte(input int job, input longint unsigned offset);
  import "DPI-C" function longint unsigned rh_job_buffer_address(input int job, input int index);
  import "DPI-C" function longint unsigned rh_job_buffer_length(input int job, input int index);
  import "DPI-C" function int rh_job_buffer_byte(input int job, input int index,
                                                 input longint unsigned offset);
  import "DPI-C" function int rh_job_check_status(input int job);
  import "DPI-C" function int rh_job_check(input int job);
  import "DPI-C" function void rh_job_free(input int job);
  import "DPI-C" function int rh_model_mismatches();

endpackage

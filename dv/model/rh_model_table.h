#ifndef RH_MODEL_TABLE_H
#define RH_MODEL_TABLE_H

#include "rh_model.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  RH_BANKS = 16,
  RH_BUCKETS = 256,
  RH_WAYS = 8,
  RH_CHUNKS = 512,    // overflow chunks per bank
  RH_CHUNK_ROWS = 4,  // row identifiers per chunk
  RH_MAX_BUILDS = 8
};

void rh_table_clear(void);
void rh_table_take(int ring);  // owner set, valid, cleared, build count 0
void rh_table_set_state(int state);
void rh_table_count_build(void);
void rh_table_release(void);
int rh_table_insert(rh_u64 seed, int two_keys, rh_u64 key0, rh_u64 key1, rh_u64 rowid);
size_t rh_table_lookup(rh_u64 seed, int two_keys, rh_u64 key0, rh_u64 key1, rh_u64 **rowids,
                       size_t *capacity);
void rh_table_entry_counts(int *keys, int *overflow_rows);
int rh_table_bucket_fill(int bank, int half, int bucket);
int rh_table_poison_read(rh_u64 seed, int two_keys, rh_u64 key0, rh_u64 key1);  // log address or -1
void rh_jobs_reset(void);

#ifdef __cplusplus
}
#endif

#endif

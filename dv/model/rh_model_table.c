#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rh_model_internal.h"
#include "rh_model_table.h"

// ============================================================================
// TABLE STATE
// ============================================================================
typedef struct {
  rh_u64 key0;
  rh_u64 key1;
  int head;  // first build row of the key
  int tail;
  int duplicates;
  int closed;  // no chunk was left when the key filled its last one
} rh_entry_t;

typedef struct {
  rh_u64 key0;
  rh_u64 key1;
  rh_u64 rowid;
  int next;  // next build row of the same entry, -1 at the end
} rh_build_row_t;

static int table_owner = -1;
static int table_state = RH_TABLE_FREE;
static int table_builds = 0;
static int choice_policy = RH_CHOICE_LESS_FULL;
static int bucket_fill[RH_BANKS][2][RH_BUCKETS];
static int bucket_way[RH_BANKS][2][RH_BUCKETS][RH_WAYS];
static int chunks_taken[RH_BANKS];
static int overflow_rows_held[RH_BANKS];
static rh_entry_t *entries = NULL;
static int entry_count = 0;
static int entry_capacity = 0;
static rh_build_row_t *build_rows = NULL;
static int build_row_count = 0;
static int build_row_capacity = 0;

// Uncorrectable bucket word left by an armed double flip, as its RAS log address
static int poison_armed = 0;
static int poison_word = -1;
static int poison_lost = 0;  // the flip went to a word the model cannot name

void rh_table_clear(void) {
  memset(bucket_fill, 0, sizeof bucket_fill);
  memset(chunks_taken, 0, sizeof chunks_taken);
  memset(overflow_rows_held, 0, sizeof overflow_rows_held);
  entry_count = 0;
  build_row_count = 0;
  poison_word = -1;
}

void rh_model_reset(void) {
  rh_table_clear();
  table_owner = -1;
  table_state = RH_TABLE_FREE;
  table_builds = 0;
  rh_jobs_reset();
}

static void table_release(void) {
  table_owner = -1;
  table_state = RH_TABLE_FREE;
  table_builds = 0;
  rh_table_clear();
}

void rh_model_soft_reset(void) { table_release(); }

void rh_model_ring_reset(int ring) {
  if (table_owner == ring) table_release();
}

void rh_model_ring_stopped(int ring) {
  if (table_owner == ring) table_release();
}

void rh_model_table_invalidate(void) {
  if (table_owner >= 0) table_state = RH_TABLE_INVALID;
}

int rh_model_table_owner(void) { return table_owner; }
int rh_model_table_state(void) { return table_state; }
int rh_model_table_rows(void) { return build_row_count; }
int rh_model_table_builds(void) { return table_builds; }

unsigned int rh_model_global_status_table(void) {
  unsigned int status = 0;
  if (table_owner < 0) return 0;
  status |= 1u << 3;
  status |= (unsigned int)table_owner << 4;
  if (table_state == RH_TABLE_INVALID) status |= 1u << 7;
  if (table_state == RH_TABLE_RECOVERY) status |= 1u << 8;
  return status;
}

void rh_model_set_choice(int policy) { choice_policy = policy; }

void rh_table_take(int ring) {
  table_owner = ring;
  table_state = RH_TABLE_VALID;
  table_builds = 0;
  rh_table_clear();

  // The clear writes every bucket, so a flip armed before it lands on a cleared word.
  if (poison_armed) poison_lost = 1;
  poison_armed = 0;
}

// ============================================================================
// INJECTED BUCKET ERRORS
// ============================================================================
// A double flip armed on the buckets lands on the next bucket write, which is the insert of
// the next new key. A duplicate writes its chunk, and whether it also writes the bucket is
// not specified, so a flip armed ahead of a duplicate is lost to the model.
void rh_model_inject_buckets(void) {
  poison_armed = 1;
  poison_lost = 0;
}

int rh_model_poisoned_bucket(void) { return poison_lost ? -2 : poison_word; }

static int bucket_word(int bank, int half, int bucket) { return (bank << 10) | (half << 9) | bucket; }

// Log address of the poisoned word when a row of this key reads it, else -1
int rh_table_poison_read(rh_u64 seed, int two_keys, rh_u64 key0, rh_u64 key1) {
  rh_u64 hash;
  int bank;
  if (poison_word < 0) return -1;
  if (!two_keys) key1 = 0;
  hash = rh_hash(seed, key0, key1, two_keys);
  bank = rh_hash_bank(hash);
  if (poison_word == bucket_word(bank, 0, rh_hash_left(hash))) return poison_word;
  if (poison_word == bucket_word(bank, 1, rh_hash_right(hash))) return poison_word;
  return -1;
}

void rh_table_set_state(int state) { table_state = state; }
void rh_table_count_build(void) { table_builds++; }
void rh_table_release(void) { table_release(); }

// ============================================================================
// INSERTION AND LOOKUP
// ============================================================================
static int entry_find(int bank, int half, int bucket, rh_u64 key0, rh_u64 key1) {
  int way;
  for (way = 0; way < bucket_fill[bank][half][bucket]; way++) {
    const rh_entry_t *entry = &entries[bucket_way[bank][half][bucket][way]];
    if (entry->key0 == key0 && entry->key1 == key1) return bucket_way[bank][half][bucket][way];
  }
  return -1;
}

static int build_row_add(rh_u64 key0, rh_u64 key1, rh_u64 rowid) {
  if (build_row_count == build_row_capacity) {
    build_row_capacity = build_row_capacity ? build_row_capacity * 2 : 4096;
    build_rows = (rh_build_row_t *)realloc(build_rows, sizeof(rh_build_row_t) * (size_t)build_row_capacity);
  }
  build_rows[build_row_count].key0 = key0;
  build_rows[build_row_count].key1 = key1;
  build_rows[build_row_count].rowid = rowid;
  build_rows[build_row_count].next = -1;
  return build_row_count++;
}

// A key's two candidate buckets are searched first, so a duplicate never
// takes a way. Returns 1 when the row did not fit.
int rh_table_insert(rh_u64 seed, int two_keys, rh_u64 key0, rh_u64 key1, rh_u64 rowid) {
  rh_u64 hash;
  int bank;
  int bucket[2];
  int half;
  int found = -1;
  if (!two_keys) key1 = 0;
  hash = rh_hash(seed, key0, key1, two_keys);
  bank = rh_hash_bank(hash);
  bucket[0] = rh_hash_left(hash);
  bucket[1] = rh_hash_right(hash);
  for (half = 0; half < 2 && found < 0; half++) found = entry_find(bank, half, bucket[half], key0, key1);

  // DUPLICATE
  // The first duplicate takes a chunk, and the one that fills a chunk takes the key's next
  // chunk at once, so a key can hold an empty chunk while other keys of its bank run out.
  if (found >= 0) {
    rh_entry_t *entry = &entries[found];
    int row;
    if (poison_armed) {
      poison_armed = 0;
      poison_lost = 1;
    }
    if (entry->closed) return 1;
    if (entry->duplicates == 0) {
      if (chunks_taken[bank] == RH_CHUNKS) return 1;
      chunks_taken[bank]++;
    }
    entry->duplicates++;
    overflow_rows_held[bank]++;
    if (entry->duplicates % RH_CHUNK_ROWS == 0) {
      if (chunks_taken[bank] == RH_CHUNKS) entry->closed = 1;
      else chunks_taken[bank]++;
    }
    row = build_row_add(key0, key1, rowid);
    build_rows[entry->tail].next = row;
    entry->tail = row;
    return 0;
  }

  // NEW KEY
  {
    int left = bucket_fill[bank][0][bucket[0]];
    int right = bucket_fill[bank][1][bucket[1]];
    int chosen;
    int row;
    if (left == RH_WAYS && right == RH_WAYS) return 1;
    if (choice_policy == RH_CHOICE_LEFT_FIRST) {
      chosen = left < RH_WAYS ? 0 : 1;
    } else {
      chosen = right < left ? 1 : 0;
    }
    if (entry_count == entry_capacity) {
      entry_capacity = entry_capacity ? entry_capacity * 2 : 4096;
      entries = (rh_entry_t *)realloc(entries, sizeof(rh_entry_t) * (size_t)entry_capacity);
    }
    row = build_row_add(key0, key1, rowid);
    entries[entry_count].key0 = key0;
    entries[entry_count].key1 = key1;
    entries[entry_count].head = row;
    entries[entry_count].tail = row;
    entries[entry_count].duplicates = 0;
    entries[entry_count].closed = 0;
    bucket_way[bank][chosen][bucket[chosen]][bucket_fill[bank][chosen][bucket[chosen]]++] = entry_count;
    if (poison_armed) {
      poison_armed = 0;
      poison_word = bucket_word(bank, chosen, bucket[chosen]);
    }
    entry_count++;
    return 0;
  }
}

static int compare_int(const void *a, const void *b) {
  int left = *(const int *)a;
  int right = *(const int *)b;
  return (left > right) - (left < right);
}

// Fills rowids with every build row identifier of the key, in build order.
size_t rh_table_lookup(rh_u64 seed, int two_keys, rh_u64 key0, rh_u64 key1, rh_u64 **rowids,
                       size_t *capacity) {
  rh_u64 hash;
  int bank;
  int bucket[2];
  int half;
  int matched[2];
  int matches = 0;
  int *rows = NULL;
  size_t count = 0;
  size_t i;
  if (!two_keys) key1 = 0;
  hash = rh_hash(seed, key0, key1, two_keys);
  bank = rh_hash_bank(hash);
  bucket[0] = rh_hash_left(hash);
  bucket[1] = rh_hash_right(hash);
  for (half = 0; half < 2; half++) {
    int found = entry_find(bank, half, bucket[half], key0, key1);
    if (found >= 0 && (matches == 0 || matched[0] != found)) matched[matches++] = found;
  }
  if (!matches) return 0;

  // Two entries of one key exist only when BUILDs used different seeds.
  for (half = 0; half < matches; half++) {
    int row;
    for (row = entries[matched[half]].head; row >= 0; row = build_rows[row].next) count++;
  }
  rows = (int *)malloc(sizeof(int) * count);
  count = 0;
  for (half = 0; half < matches; half++) {
    int row;
    for (row = entries[matched[half]].head; row >= 0; row = build_rows[row].next) rows[count++] = row;
  }
  if (matches > 1) qsort(rows, count, sizeof(int), compare_int);
  if (*capacity < count) {
    *capacity = count;
    *rowids = (rh_u64 *)realloc(*rowids, sizeof(rh_u64) * count);
  }
  for (i = 0; i < count; i++) (*rowids)[i] = build_rows[rows[i]].rowid;
  free(rows);
  return count;
}

void rh_table_entry_counts(int *keys, int *overflow_rows) {
  int bank;
  *keys = entry_count;
  *overflow_rows = 0;
  for (bank = 0; bank < RH_BANKS; bank++) *overflow_rows += overflow_rows_held[bank];
}

int rh_table_bucket_fill(int bank, int half, int bucket) { return bucket_fill[bank][half][bucket]; }

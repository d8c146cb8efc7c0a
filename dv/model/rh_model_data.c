#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rh_model_internal.h"

// ============================================================================
// KEY SETS
// ============================================================================
typedef struct {
  rh_u64 *value;
  unsigned char *null;
  int count;
  int capacity;
} rh_key_set_t;

static rh_key_set_t *key_sets = NULL;
static int key_set_count = 0;

static rh_key_set_t *key_set(int set) {
  if (set < 0 || set >= key_set_count) {
    rh_model_error("key set %d does not exist", set);
    return NULL;
  }
  return &key_sets[set];
}

int rh_keys_new(void) {
  key_sets = (rh_key_set_t *)realloc(key_sets, sizeof(rh_key_set_t) * (size_t)(key_set_count + 1));
  memset(&key_sets[key_set_count], 0, sizeof(rh_key_set_t));
  return key_set_count++;
}

void rh_keys_clear(int set) {
  rh_key_set_t *keys = key_set(set);
  if (keys) keys->count = 0;
}

int rh_keys_count(int set) {
  rh_key_set_t *keys = key_set(set);
  return keys ? keys->count : 0;
}

void rh_keys_push(int set, rh_u64 value, int is_null) {
  rh_key_set_t *keys = key_set(set);
  if (!keys) return;
  if (keys->count == keys->capacity) {
    keys->capacity = keys->capacity ? keys->capacity * 2 : 1024;
    keys->value = (rh_u64 *)realloc(keys->value, sizeof(rh_u64) * (size_t)keys->capacity);
    keys->null = (unsigned char *)realloc(keys->null, (size_t)keys->capacity);
  }
  keys->value[keys->count] = value;
  keys->null[keys->count] = is_null ? 1 : 0;
  keys->count++;
}

rh_u64 rh_keys_value(int set, int index) {
  rh_key_set_t *keys = key_set(set);
  if (!keys || index < 0 || index >= keys->count) return 0;
  return keys->value[index];
}

int rh_keys_is_null(int set, int index) {
  rh_key_set_t *keys = key_set(set);
  if (!keys || index < 0 || index >= keys->count) return 0;
  return keys->null[index];
}

void rh_keys_set(int set, int index, rh_u64 value, int is_null) {
  rh_key_set_t *keys = key_set(set);
  if (!keys || index < 0 || index >= keys->count) return;
  keys->value[index] = value;
  keys->null[index] = is_null ? 1 : 0;
}

void rh_keys_append(int set, int source) {
  int count = rh_keys_count(source);
  int i;
  for (i = 0; i < count; i++) rh_keys_push(set, rh_keys_value(source, i), rh_keys_is_null(source, i));
}

// KEY GENERATORS
void rh_keys_gen_uniform(int set, int count, rh_u64 seed) {
  rh_u64 state = seed;
  int i;
  for (i = 0; i < count; i++) rh_keys_push(set, rh_splitmix(&state), 0);
}

void rh_keys_gen_sequential(int set, int count, rh_u64 start, rh_u64 step) {
  int i;
  for (i = 0; i < count; i++) rh_keys_push(set, start + step * (rh_u64)i, 0);
}

void rh_keys_gen_equal(int set, int count, rh_u64 value) {
  int i;
  for (i = 0; i < count; i++) rh_keys_push(set, value, 0);
}

static void shuffle_range(rh_key_set_t *keys, int first, rh_u64 seed) {
  rh_u64 state = seed;
  int i;
  for (i = keys->count - 1; i > first; i--) {
    int j = first + (int)(rh_splitmix(&state) % (rh_u64)(i - first + 1));
    rh_u64 value = keys->value[i];
    unsigned char null = keys->null[i];
    keys->value[i] = keys->value[j];
    keys->null[i] = keys->null[j];
    keys->value[j] = value;
    keys->null[j] = null;
  }
}

void rh_keys_shuffle(int set, rh_u64 seed) {
  rh_key_set_t *keys = key_set(set);
  if (keys) shuffle_range(keys, 0, seed);
}

void rh_keys_gen_duplicates(int set, int count, int factor, rh_u64 seed) {
  rh_key_set_t *keys = key_set(set);
  rh_u64 state = seed;
  rh_u64 value = 0;
  int first;
  int i;
  if (!keys) return;
  if (factor < 1) factor = 1;
  first = keys->count;
  for (i = 0; i < count; i++) {
    if (i % factor == 0) value = rh_splitmix(&state);
    rh_keys_push(set, value, 0);
  }
  shuffle_range(&key_sets[set], first, rh_splitmix(&state));
}

void rh_keys_gen_corners(int set, int count, int width, int is_signed, rh_u64 seed) {
  rh_u64 mask = width >= 64 ? ~0ull : (1ull << width) - 1;
  rh_u64 corner[5];
  rh_u64 state = seed;
  int i;
  corner[0] = 0;
  corner[1] = 1 & mask;
  corner[2] = mask;
  corner[3] = is_signed ? 1ull << (width - 1) : 0;
  corner[4] = is_signed ? mask >> 1 : mask;
  for (i = 0; i < count; i++) rh_keys_push(set, corner[rh_splitmix(&state) % 5], 0);
}

void rh_keys_set_nulls(int set, int rate_permille, rh_u64 seed) {
  rh_key_set_t *keys = key_set(set);
  rh_u64 state = seed;
  int i;
  if (!keys) return;
  for (i = 0; i < keys->count; i++) {
    if ((int)(rh_splitmix(&state) % 1000) < rate_permille) keys->null[i] = 1;
  }
}

void rh_keys_mask(int set, int width) {
  rh_key_set_t *keys = key_set(set);
  int i;
  if (!keys || width >= 64) return;
  for (i = 0; i < keys->count; i++) keys->value[i] &= (1ull << width) - 1;
}

// DISTINCT KEY SEARCH
typedef struct {
  rh_u64 *value;
  unsigned char *taken;
  size_t capacity;
} rh_distinct_t;

// Returns 1 when value was not yet in the set.
static int distinct_insert(rh_distinct_t *distinct, rh_u64 value) {
  size_t position = (size_t)(rh_hash_mix(value) & (distinct->capacity - 1));
  while (distinct->taken[position]) {
    if (distinct->value[position] == value) return 0;
    position = (position + 1) & (distinct->capacity - 1);
  }
  distinct->taken[position] = 1;
  distinct->value[position] = value;
  return 1;
}

int rh_keys_gen_targeted(int set, int count, rh_u64 hash_seed, int width, int is_signed, int bank,
                         int left, int right, rh_u64 search_seed) {
  rh_u64 try_limit = 64;
  rh_u64 mask = width >= 64 ? ~0ull : (1ull << width) - 1;
  rh_u64 state = search_seed;
  rh_u64 tries = 0;
  rh_distinct_t distinct;
  int existing = rh_keys_count(set);
  int added = 0;
  int i;
  distinct.capacity = 1024;
  while (distinct.capacity < (size_t)(count + existing) * 2) distinct.capacity *= 2;
  distinct.value = (rh_u64 *)calloc(distinct.capacity, sizeof(rh_u64));
  distinct.taken = (unsigned char *)calloc(distinct.capacity, 1);
  for (i = 0; i < existing; i++) {
    distinct_insert(&distinct, rh_normalize(rh_keys_value(set, i), width, is_signed));
  }

  // Narrow widths can run out of keys, so the search for one key gives up
  // after 64 times the expected number of tries.
  if (bank >= 0) try_limit *= 16;
  if (left >= 0) try_limit *= 256;
  if (right >= 0) try_limit *= 256;
  while (added < count && tries < try_limit) {
    rh_u64 raw = rh_splitmix(&state) & mask;
    rh_u64 normalized = rh_normalize(raw, width, is_signed);
    rh_u64 hash = rh_hash(hash_seed, normalized, 0, 0);
    tries++;
    if (bank >= 0 && rh_hash_bank(hash) != bank) continue;
    if (left >= 0 && rh_hash_left(hash) != left) continue;
    if (right >= 0 && rh_hash_right(hash) != right) continue;
    if (!distinct_insert(&distinct, normalized)) continue;
    rh_keys_push(set, raw, 0);
    added++;
    tries = 0;
  }
  free(distinct.value);
  free(distinct.taken);
  return added;
}

// ============================================================================
// PAGES
// ============================================================================
static rh_u64 page_lines(rh_u64 rows, int width, int with_nulls) {
  rh_u64 bitmap_lines = with_nulls ? (rows + 511) / 512 : 0;
  rh_u64 value_lines = (rows * (rh_u64)width + 511) / 512;
  return 2 + bitmap_lines + value_lines;
}

rh_u64 rh_page_bytes(int rows, int width, int with_nulls) {
  return page_lines((rh_u64)rows, width, with_nulls) * 64;
}

static void bits_write(unsigned char *area, rh_u64 bit, int width, rh_u64 value) {
  int i;
  for (i = 0; i < width; i++, bit++) {
    if ((value >> i) & 1) area[bit >> 3] |= (unsigned char)(1u << (bit & 7));
  }
}

static void page_seal(rh_u64 page, rh_u64 lines) {
  rh_u64 body = (lines - 1) * 64;
  unsigned char trailer[64];
  unsigned int crc = rh_crc32c_mem(page, body);
  int i;
  memset(trailer, 0, sizeof trailer);
  for (i = 0; i < 4; i++) trailer[i] = (unsigned char)(crc >> (8 * i));
  rh_mem_write_bytes(page + body, trailer, 64);
}

rh_u64 rh_page_write(rh_u64 address, int set, int first_row, int rows, int width, int with_nulls) {
  rh_u64 lines = page_lines((rh_u64)rows, width, with_nulls);
  rh_u64 bitmap_lines = with_nulls ? ((rh_u64)rows + 511) / 512 : 0;
  size_t bytes = (size_t)(lines * 64);
  unsigned char *page = (unsigned char *)calloc(bytes, 1);
  unsigned char *bitmap = page + 64;
  unsigned char *values = page + 64 + bitmap_lines * 64;
  int i;
  if (width < 1 || width > 64) rh_model_error("page width %d is outside 1 to 64", width);

  // HEADER
  page[0] = 0x52;
  page[1] = 0x48;
  page[2] = 0x50;
  page[3] = 0x47;
  page[4] = (unsigned char)width;
  page[5] = with_nulls ? 1 : 0;
  for (i = 0; i < 4; i++) {
    page[8 + i] = (unsigned char)((unsigned int)rows >> (8 * i));
    page[12 + i] = (unsigned char)(lines >> (8 * i));
  }

  // NULL BITMAP AND VALUES
  for (i = 0; i < rows; i++) {
    int row = first_row + i;
    if (with_nulls && rh_keys_is_null(set, row)) bitmap[i >> 3] |= (unsigned char)(1u << (i & 7));
    bits_write(values, (rh_u64)i * (rh_u64)width, width, rh_keys_value(set, row));
  }

  rh_mem_write_bytes(address, page, bytes - 64);
  page_seal(address, lines);
  free(page);
  return lines * 64;
}

rh_u64 rh_column_bytes(int rows, int width, int with_nulls, int rows_per_page) {
  rh_u64 bytes = 0;
  int row = 0;
  if (rows_per_page <= 0) rows_per_page = rows > 0 ? rows : 1;
  if (rows == 0) return rh_page_bytes(0, width, with_nulls);
  while (row < rows) {
    int count = rows - row < rows_per_page ? rows - row : rows_per_page;
    bytes += rh_page_bytes(count, width, with_nulls);
    row += count;
  }
  return bytes;
}

rh_u64 rh_column_write(rh_u64 address, int set, int width, int with_nulls, int rows_per_page) {
  int rows = rh_keys_count(set);
  rh_u64 bytes = 0;
  int row = 0;
  if (rows_per_page <= 0) rows_per_page = rows > 0 ? rows : 1;
  if (rows == 0) return rh_page_write(address, set, 0, 0, width, with_nulls);
  while (row < rows) {
    int count = rows - row < rows_per_page ? rows - row : rows_per_page;
    bytes += rh_page_write(address + bytes, set, row, count, width, with_nulls);
    row += count;
  }
  return bytes;
}

rh_u64 rh_column_page_address(rh_u64 column, int page) {
  rh_u64 address = column;
  int i;
  for (i = 0; i < page; i++) address += (rh_u64)rh_mem_read_u32(address + 12) * 64;
  return address;
}

void rh_page_reseal(rh_u64 page) { page_seal(page, rh_mem_read_u32(page + 12)); }

void rh_page_corrupt(rh_u64 page, int kind) {
  rh_u64 lines = rh_mem_read_u32(page + 12);
  int with_nulls = rh_mem_read_u8(page + 5) & 1;
  rh_u64 rows = rh_mem_read_u32(page + 8);
  switch (kind) {
    case RH_CORRUPT_CRC:
      rh_mem_write_u8(page + (lines - 1) * 64, rh_mem_read_u8(page + (lines - 1) * 64) ^ 0x01);
      break;
    case RH_CORRUPT_DATA: {
      // flip the first value byte, or the reserved header byte 6 of a page without values
      rh_u64 bitmap_lines = with_nulls ? (rows + 511) / 512 : 0;
      rh_u64 target = lines > 2 + bitmap_lines ? page + 64 + bitmap_lines * 64 : page + 6;
      rh_mem_write_u8(target, rh_mem_read_u8(target) ^ 0x01);
      break;
    }
    case RH_CORRUPT_MAGIC:
      rh_mem_write_u8(page, rh_mem_read_u8(page) ^ 0x01);
      page_seal(page, lines);
      break;
    case RH_CORRUPT_WIDTH_ZERO:
      rh_mem_write_u8(page + 4, 0);
      page_seal(page, lines);
      break;
    case RH_CORRUPT_WIDTH_WIDE:
      rh_mem_write_u8(page + 4, 65);
      page_seal(page, lines);
      break;
    case RH_CORRUPT_LENGTH:
      rh_mem_write_u32(page + 12, (unsigned int)(lines + 1));
      page_seal(page, lines);
      break;
    default:
      rh_model_error("unknown page corruption kind %d", kind);
  }
}

// ============================================================================
// RECORDS
// ============================================================================
rh_u64 rh_records_write(rh_u64 address, int key0_set, int key1_set, int rowid_set, rh_u64 rowid_base,
                        int width, int is_signed) {
  int rows = rh_keys_count(key0_set);
  rh_u64 offset = 0;
  int i;
  for (i = 0; i < rows; i++) {
    rh_mem_write_u64(address + offset, rh_normalize(rh_keys_value(key0_set, i), width, is_signed));
    offset += 8;
    if (key1_set >= 0) {
      rh_mem_write_u64(address + offset, rh_normalize(rh_keys_value(key1_set, i), width, is_signed));
      offset += 8;
    }
    rh_mem_write_u64(address + offset,
                     rowid_set >= 0 ? rh_keys_value(rowid_set, i) : rowid_base + (rh_u64)i);
    offset += 8;
  }
  return offset;
}

rh_u64 rh_null_array_write(rh_u64 address, int key0_set, int key1_set) {
  int rows = rh_keys_count(key0_set);
  int i;
  for (i = 0; i < rows; i++) {
    int flags = rh_keys_is_null(key0_set, i);
    if (key1_set >= 0) flags |= rh_keys_is_null(key1_set, i) << 1;
    rh_mem_write_u8(address + (rh_u64)i, flags);
  }
  return (rh_u64)rows;
}

// ============================================================================
// PARAMETER BLOCKS
// ============================================================================
void rh_param_clear(rh_u64 block) { rh_mem_fill(block, RH_PARAM_BYTES, 0); }

void rh_param_set_word(rh_u64 block, int word, rh_u64 value) {
  if (word < 0 || word > 63) {
    rh_model_error("parameter word %d is outside 0 to 63", word);
    return;
  }
  rh_mem_write_u64(block + 8 * (rh_u64)word, value);
}

rh_u64 rh_param_word(rh_u64 block, int word) { return rh_mem_read_u64(block + 8 * (rh_u64)word); }

rh_u64 rh_config_field(const char *name, rh_u64 value) {
  static const struct {
    const char *name;
    int low;
    int width;
  } field[] = {
      {"KEY1_ENABLE", 0, 1},      {"KEY0_SIGNED", 1, 1},      {"KEY1_SIGNED", 2, 1},
      {"FILTER_SIGNED", 3, 1},    {"SIDE_A_RECORDS", 4, 1},   {"SIDE_B_RECORDS", 5, 1},
      {"SIDE_A_ROWID_COL", 6, 1}, {"SIDE_B_ROWID_COL", 7, 1}, {"SIDE_A_NULLS", 8, 1},
      {"SIDE_B_NULLS", 9, 1},     {"OUTPUT_NULLS", 10, 1},    {"FANOUT_LOG2", 12, 4},
      {"RADIX_SHIFT", 16, 6},     {"SORT_OPTIONS", 24, 8}};
  size_t i;
  for (i = 0; i < sizeof field / sizeof field[0]; i++) {
    if (strcmp(name, field[i].name) == 0) {
      return (value & ((1ull << field[i].width) - 1)) << field[i].low;
    }
  }
  rh_model_error("unknown configuration field %s", name);
  return 0;
}

void rh_param_set_config(rh_u64 block, rh_u64 config) { rh_param_set_word(block, RH_PW_CONFIG, config); }
void rh_param_set_seed(rh_u64 block, rh_u64 seed) { rh_param_set_word(block, RH_PW_SEED, seed); }

void rh_param_set_rowid_base(rh_u64 block, int side, rh_u64 base) {
  rh_param_set_word(block, side ? RH_PW_ROWID_BASE_B : RH_PW_ROWID_BASE_A, base);
}

void rh_param_set_column(rh_u64 block, int side, int slot, rh_u64 address, rh_u64 length) {
  int word = (side ? RH_PW_SIDE_B : RH_PW_SIDE_A) + 2 * slot;
  rh_param_set_word(block, word, address);
  rh_param_set_word(block, word + 1, length);
}

void rh_param_set_output(rh_u64 block, int index, rh_u64 address, rh_u64 capacity) {
  rh_param_set_word(block, RH_PW_OUTPUT + 2 * index, address);
  rh_param_set_word(block, RH_PW_OUTPUT + 2 * index + 1, capacity);
}

void rh_param_set_predicate(rh_u64 block, int index, rh_u64 config, rh_u64 lo, rh_u64 hi) {
  int word = RH_PW_PREDICATE + 4 * index;
  rh_param_set_word(block, word, config);
  rh_param_set_word(block, word + 1, lo);
  rh_param_set_word(block, word + 2, hi);
  rh_param_set_word(block, word + 3, 0);
}

void rh_param_set_set_value(rh_u64 block, int index, rh_u64 value) {
  rh_param_set_word(block, RH_PW_SET_VALUE + index, value);
}

// ============================================================================
// DESCRIPTORS
// ============================================================================
rh_u64 rh_desc_control(int opcode, int join, int ioc, int chain, int new_table, int release) {
  return ((rh_u64)(opcode & 0xF)) | ((rh_u64)(join & 3) << 4) | ((rh_u64)(ioc & 1) << 8) |
         ((rh_u64)(chain & 1) << 9) | ((rh_u64)(new_table & 1) << 10) | ((rh_u64)(release & 1) << 11);
}

void rh_desc_write(rh_u64 address, rh_u64 control, rh_u64 buffer1, rh_u64 buffer2, rh_u64 user_tag) {
  rh_mem_fill(address, 32, 0);
  rh_mem_write_u64(address + 32, control);
  rh_mem_write_u64(address + 40, buffer1);
  rh_mem_write_u64(address + 48, buffer2);
  rh_mem_write_u64(address + 56, user_tag);
}

rh_u64 rh_ring_desc_address(rh_u64 base, int index) { return base + 64 * (rh_u64)index; }

void rh_desc_set_next(rh_u64 address, rh_u64 next) { rh_mem_write_u64(address + 48, next); }

void rh_desc_post(rh_u64 address) {
  rh_mem_fill(address, 32, 0);
  rh_mem_write_u32(address, 0x80000000u);
}

void rh_desc_post_dirty(rh_u64 address, int pattern) {
  rh_mem_fill(address, 32, pattern);
  rh_mem_write_u8(address + 3, rh_mem_read_u8(address + 3) | 0x80);
}

void rh_desc_unpost(rh_u64 address) { rh_mem_write_u8(address + 3, rh_mem_read_u8(address + 3) & 0x7F); }

int rh_desc_owned(rh_u64 address) { return (rh_mem_read_u8(address + 3) >> 7) & 1; }

unsigned int rh_desc_status_word(rh_u64 address) { return rh_mem_read_u32(address); }

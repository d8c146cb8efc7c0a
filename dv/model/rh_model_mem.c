#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rh_model_internal.h"

// ============================================================================
// SPARSE LINE STORE
// ============================================================================
typedef struct {
  rh_u64 line;            // address / 64, plus one so that 0 marks an empty slot
  size_t index;           // into line_data
} rh_slot_t;

static rh_slot_t *slot_table = NULL;
static size_t slot_capacity = 0;
static size_t slot_used = 0;
static unsigned char *line_data = NULL;
static size_t line_capacity = 0;

typedef struct {
  rh_u64 key;  // (line << 1 | is_write) plus one
  int response;
} rh_response_t;

static rh_response_t *response_table = NULL;
static size_t response_capacity = 0;
static size_t response_used = 0;

static size_t slot_hash(rh_u64 key, size_t capacity) {
  key ^= key >> 31;
  key *= 0x7FB5D329728EA185ull;
  key ^= key >> 27;
  return (size_t)(key & (capacity - 1));
}

static void slot_grow(void) {
  size_t old_capacity = slot_capacity;
  rh_slot_t *old_table = slot_table;
  size_t i;
  slot_capacity = old_capacity ? old_capacity * 2 : 4096;
  slot_table = (rh_slot_t *)calloc(slot_capacity, sizeof(rh_slot_t));
  for (i = 0; i < old_capacity; i++) {
    if (old_table[i].line) {
      size_t position = slot_hash(old_table[i].line, slot_capacity);
      while (slot_table[position].line) position = (position + 1) & (slot_capacity - 1);
      slot_table[position] = old_table[i];
    }
  }
  free(old_table);
}

// Returns the line's bytes, or NULL when it was never written and create is 0.
static unsigned char *line_find(rh_u64 address, int create) {
  rh_u64 key = (address >> 6) + 1;
  size_t position;
  if (!slot_capacity) {
    if (!create) return NULL;
    slot_grow();
  }
  position = slot_hash(key, slot_capacity);
  while (slot_table[position].line) {
    if (slot_table[position].line == key) return line_data + slot_table[position].index * 64;
    position = (position + 1) & (slot_capacity - 1);
  }
  if (!create) return NULL;
  if ((slot_used + 1) * 2 > slot_capacity) {
    slot_grow();
    return line_find(address, create);
  }
  if (slot_used == line_capacity) {
    line_capacity = line_capacity ? line_capacity * 2 : 4096;
    line_data = (unsigned char *)realloc(line_data, line_capacity * 64);
  }
  slot_table[position].line = key;
  slot_table[position].index = slot_used;
  memset(line_data + slot_used * 64, 0, 64);
  slot_used++;
  return line_data + (slot_used - 1) * 64;
}

void rh_mem_reset(void) {
  free(slot_table);
  free(line_data);
  slot_table = NULL;
  line_data = NULL;
  slot_capacity = slot_used = line_capacity = 0;
  rh_mem_clear_responses();
}

rh_u64 rh_mem_lines_used(void) { return slot_used; }

// ============================================================================
// DPI LINE ACCESS
// ============================================================================
void rh_mem_read_line(rh_u64 address, svBitVecVal *data) {
  const unsigned char *line = line_find(address & ~63ull, 0);
  int word;
  for (word = 0; word < 16; word++) {
    unsigned int value = 0;
    if (line) {
      value = (unsigned int)line[word * 4] | ((unsigned int)line[word * 4 + 1] << 8) |
              ((unsigned int)line[word * 4 + 2] << 16) | ((unsigned int)line[word * 4 + 3] << 24);
    }
    data[word] = value;
  }
}

void rh_mem_write_line(rh_u64 address, const svBitVecVal *data, const svBitVecVal *strobe) {
  unsigned char *line = NULL;
  int byte;
  for (byte = 0; byte < 64; byte++) {
    if ((strobe[byte / 32] >> (byte % 32)) & 1u) {
      if (!line) line = line_find(address & ~63ull, 1);
      line[byte] = (unsigned char)(data[byte / 4] >> (8 * (byte % 4)));
    }
  }
}

// ============================================================================
// BYTE HELPERS
// ============================================================================
void rh_mem_write_bytes(rh_u64 address, const void *data, size_t length) {
  const unsigned char *source = (const unsigned char *)data;
  while (length) {
    size_t offset = (size_t)(address & 63);
    size_t chunk = 64 - offset;
    unsigned char *line;
    if (chunk > length) chunk = length;
    line = line_find(address & ~63ull, 1);
    memcpy(line + offset, source, chunk);
    source += chunk;
    address += chunk;
    length -= chunk;
  }
}

void rh_mem_read_bytes(rh_u64 address, void *data, size_t length) {
  unsigned char *target = (unsigned char *)data;
  while (length) {
    size_t offset = (size_t)(address & 63);
    size_t chunk = 64 - offset;
    const unsigned char *line;
    if (chunk > length) chunk = length;
    line = line_find(address & ~63ull, 0);
    if (line) {
      memcpy(target, line + offset, chunk);
    } else {
      memset(target, 0, chunk);
    }
    target += chunk;
    address += chunk;
    length -= chunk;
  }
}

void rh_mem_write_u8(rh_u64 address, int value) {
  unsigned char byte = (unsigned char)value;
  rh_mem_write_bytes(address, &byte, 1);
}

int rh_mem_read_u8(rh_u64 address) {
  unsigned char byte;
  rh_mem_read_bytes(address, &byte, 1);
  return byte;
}

void rh_mem_write_u32(rh_u64 address, unsigned int value) {
  unsigned char bytes[4];
  int i;
  for (i = 0; i < 4; i++) bytes[i] = (unsigned char)(value >> (8 * i));
  rh_mem_write_bytes(address, bytes, 4);
}

unsigned int rh_mem_read_u32(rh_u64 address) {
  unsigned char bytes[4];
  unsigned int value = 0;
  int i;
  rh_mem_read_bytes(address, bytes, 4);
  for (i = 3; i >= 0; i--) value = (value << 8) | bytes[i];
  return value;
}

void rh_mem_write_u64(rh_u64 address, rh_u64 value) {
  unsigned char bytes[8];
  int i;
  for (i = 0; i < 8; i++) bytes[i] = (unsigned char)(value >> (8 * i));
  rh_mem_write_bytes(address, bytes, 8);
}

rh_u64 rh_mem_read_u64(rh_u64 address) {
  unsigned char bytes[8];
  rh_u64 value = 0;
  int i;
  rh_mem_read_bytes(address, bytes, 8);
  for (i = 7; i >= 0; i--) value = (value << 8) | bytes[i];
  return value;
}

void rh_mem_fill(rh_u64 address, rh_u64 length, int pattern) {
  unsigned char chunk[64];
  memset(chunk, pattern & 0xFF, sizeof chunk);
  while (length) {
    size_t step = length < 64 ? (size_t)length : 64;
    rh_mem_write_bytes(address, chunk, step);
    address += step;
    length -= step;
  }
}

rh_u64 rh_mem_count_unlike(rh_u64 address, rh_u64 length, int pattern) {
  unsigned char chunk[64];
  rh_u64 count = 0;
  while (length) {
    size_t step = length < 64 ? (size_t)length : 64;
    size_t i;
    rh_mem_read_bytes(address, chunk, step);
    for (i = 0; i < step; i++) count += chunk[i] != (unsigned char)pattern;
    address += step;
    length -= step;
  }
  return count;
}

// ============================================================================
// INJECTED RESPONSES
// ============================================================================
static rh_response_t *response_find(rh_u64 key, int create) {
  size_t position;
  if (!response_capacity) {
    if (!create) return NULL;
    response_capacity = 256;
    response_table = (rh_response_t *)calloc(response_capacity, sizeof(rh_response_t));
  }
  if (create && (response_used + 1) * 2 > response_capacity) {
    rh_response_t *old_table = response_table;
    size_t old_capacity = response_capacity;
    size_t i;
    response_capacity *= 2;
    response_table = (rh_response_t *)calloc(response_capacity, sizeof(rh_response_t));
    for (i = 0; i < old_capacity; i++) {
      if (old_table[i].key) {
        size_t slot = slot_hash(old_table[i].key, response_capacity);
        while (response_table[slot].key) slot = (slot + 1) & (response_capacity - 1);
        response_table[slot] = old_table[i];
      }
    }
    free(old_table);
  }
  position = slot_hash(key, response_capacity);
  while (response_table[position].key) {
    if (response_table[position].key == key) return &response_table[position];
    position = (position + 1) & (response_capacity - 1);
  }
  if (!create) return NULL;
  response_table[position].key = key;
  response_table[position].response = RH_RESP_OKAY;
  response_used++;
  return &response_table[position];
}

void rh_mem_set_response(rh_u64 address, int is_write, int response) {
  rh_u64 key = (((address >> 6) << 1) | (is_write ? 1u : 0u)) + 1;
  rh_response_t *entry = response_find(key, response != RH_RESP_OKAY);
  if (entry) entry->response = response;
}

int rh_mem_response(rh_u64 address, int is_write) {
  rh_u64 key = (((address >> 6) << 1) | (is_write ? 1u : 0u)) + 1;
  rh_response_t *entry = response_find(key, 0);
  return entry ? entry->response : RH_RESP_OKAY;
}

void rh_mem_clear_responses(void) {
  free(response_table);
  response_table = NULL;
  response_capacity = response_used = 0;
}

// ============================================================================
// SHARED HELPERS
// ============================================================================
rh_u64 rh_splitmix(rh_u64 *state) {
  rh_u64 z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void rh_model_error(const char *format, ...) {
  va_list arguments;
  va_start(arguments, format);
  fputs("rh_model: ", stdout);
  vprintf(format, arguments);
  fputs("\n", stdout);
  fflush(stdout);
  va_end(arguments);
}

// ============================================================================
// HASH, CRC AND NORMALIZATION
// ============================================================================
static rh_u64 rotl(rh_u64 value, int amount) { return (value << amount) | (value >> (64 - amount)); }

rh_u64 rh_hash_mix(rh_u64 value) {
  static const int rotate_a[4] = {11, 23, 37, 47};
  static const int rotate_b[4] = {29, 13, 41, 19};
  static const rh_u64 constant[4] = {0x9E3779B97F4A7C15ull, 0xC2B2AE3D27D4EB4Full,
                                     0x165667B19E3779F9ull, 0xD6E8FEB86659FD93ull};
  int i;
  for (i = 0; i < 4; i++) {
    value = value + (rotl(value, rotate_a[i]) ^ constant[i]);
    value = value ^ rotl(value, rotate_b[i]);
  }
  return value;
}

rh_u64 rh_hash(rh_u64 seed, rh_u64 key0, rh_u64 key1, int two_keys) {
  rh_u64 hash = rh_hash_mix(seed ^ key0);
  return two_keys ? rh_hash_mix(hash ^ key1) : hash;
}

int rh_hash_bank(rh_u64 hash) { return (int)(hash & 0xF); }
int rh_hash_left(rh_u64 hash) { return (int)((hash >> 4) & 0xFF); }
int rh_hash_right(rh_u64 hash) { return (int)((hash >> 12) & 0xFF); }

rh_u64 rh_normalize(rh_u64 raw, int width, int is_signed) {
  rh_u64 value = raw;
  if (width < 64) {
    value &= (1ull << width) - 1;
    if (is_signed && ((value >> (width - 1)) & 1)) value |= ~0ull << width;
  }
  return is_signed ? value ^ (1ull << 63) : value;
}

static unsigned int crc_table[256];
static int crc_table_ready = 0;

unsigned int rh_crc32c_update(unsigned int crc, const unsigned char *data, size_t length) {
  size_t i;
  if (!crc_table_ready) {
    unsigned int entry;
    for (entry = 0; entry < 256; entry++) {
      unsigned int value = entry;
      int bit;
      for (bit = 0; bit < 8; bit++) value = (value >> 1) ^ ((value & 1) ? 0x82F63B78u : 0);
      crc_table[entry] = value;
    }
    crc_table_ready = 1;
  }
  for (i = 0; i < length; i++) crc = (crc >> 8) ^ crc_table[(crc ^ data[i]) & 0xFF];
  return crc;
}

unsigned int rh_crc32c(const void *data, size_t length) {
  return rh_crc32c_update(0xFFFFFFFFu, (const unsigned char *)data, length) ^ 0xFFFFFFFFu;
}

unsigned int rh_crc32c_mem(rh_u64 address, rh_u64 length) {
  unsigned char chunk[64];
  unsigned int crc = 0xFFFFFFFFu;
  while (length) {
    size_t step = length < 64 ? (size_t)length : 64;
    rh_mem_read_bytes(address, chunk, step);
    crc = rh_crc32c_update(crc, chunk, step);
    address += step;
    length -= step;
  }
  return crc ^ 0xFFFFFFFFu;
}

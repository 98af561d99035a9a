// ============================================================================
// evn_model.c : C transaction model of the pooling engine
// ============================================================================

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "evn_model.h"

// ============================================================================
// Sparse byte memories and beat sets
// ============================================================================
#define PAGE_BITS   12
#define PAGE_BYTES  (1u << PAGE_BITS)
#define HASH_SIZE   4096u

typedef struct page {
  uint64_t     key;
  struct page *next;
  uint8_t      data[PAGE_BYTES];
} page_t;

typedef struct beat {
  uint64_t     key;
  struct beat *next;
} beat_t;

typedef struct {
  page_t *bucket[HASH_SIZE];
} memory_t;

typedef struct {
  beat_t *bucket[HASH_SIZE];
} beat_set_t;

static uint32_t hash_key(uint64_t key)
{
  key ^= key >> 33;
  key *= 0xff51afd7ed558ccdULL;
  key ^= key >> 33;
  return (uint32_t)(key & (HASH_SIZE - 1));
}

static page_t *page_find(memory_t *memory, uint64_t key, int create)
{
  uint32_t hash = hash_key(key);
  page_t *page;

  for (page = memory->bucket[hash]; page; page = page->next)
    if (page->key == key)
      return page;
  if (!create)
    return NULL;
  page = calloc(1, sizeof(*page));
  page->key = key;
  page->next = memory->bucket[hash];
  memory->bucket[hash] = page;
  return page;
}

static uint8_t memory_read(memory_t *memory, uint64_t addr)
{
  page_t *page = page_find(memory, addr >> PAGE_BITS, 0);
  return page ? page->data[addr & (PAGE_BYTES - 1)] : 0;
}

static void memory_write(memory_t *memory, uint64_t addr, uint8_t value)
{
  page_find(memory, addr >> PAGE_BITS, 1)->data[addr & (PAGE_BYTES - 1)] = value;
}

static void memory_clear(memory_t *memory)
{
  for (uint32_t i = 0; i < HASH_SIZE; i++) {
    while (memory->bucket[i]) {
      page_t *next = memory->bucket[i]->next;
      free(memory->bucket[i]);
      memory->bucket[i] = next;
    }
  }
}

static int beat_has(beat_set_t *set, uint64_t key)
{
  for (beat_t *beat = set->bucket[hash_key(key)]; beat; beat = beat->next)
    if (beat->key == key)
      return 1;
  return 0;
}

static void beat_add(beat_set_t *set, uint64_t key)
{
  uint32_t hash = hash_key(key);
  beat_t *beat;

  if (beat_has(set, key))
    return;
  beat = calloc(1, sizeof(*beat));
  beat->key = key;
  beat->next = set->bucket[hash];
  set->bucket[hash] = beat;
}

static void beat_clear(beat_set_t *set)
{
  for (uint32_t i = 0; i < HASH_SIZE; i++) {
    while (set->bucket[i]) {
      beat_t *next = set->bucket[i]->next;
      free(set->bucket[i]);
      set->bucket[i] = next;
    }
  }
}

/* Any 32-byte beat of [addr, addr + bytes) in the set */
static int beat_range_has(beat_set_t *set, uint64_t addr, uint64_t bytes)
{
  if (bytes == 0)
    return 0;
  for (uint64_t beat = addr >> 5; beat <= (addr + bytes - 1) >> 5; beat++)
    if (beat_has(set, beat))
      return 1;
  return 0;
}

// ============================================================================
// Model state
// ============================================================================
#define TABLES        64
#define DIM_MAX       512
#define BAG_LEN_MAX   65535u
#define NONE          0xFFFFFFFFu
#define FP16_ONE      0x3C00
#define FP16_QNAN     0x7E00
#define FP16_POS_INF  0x7C00
#define FP16_NEG_INF  0xFC00

enum {
  ST_OK          = 0,
  ST_ABORT_INDEX = 1,
  ST_ABORT_READ  = 2,
  ST_ABORT_BAG   = 3,
  ST_DESC_ERROR  = 4,
  ST_HOST_ABORT  = 5,
  ST_ABORT_ECC   = 6
};

typedef struct {
  uint64_t base;
  uint32_t rows;
  uint32_t dim;
  uint32_t stride;
  uint32_t ecc;
} table_t;

typedef struct {
  __int128 sum;
  uint8_t  nan;
  uint8_t  pos_inf;
  uint8_t  neg_inf;
} element_t;

typedef struct {
  uint32_t  status;
  uint32_t  write_error;
  uint32_t  tag;
  uint32_t  bags_written;
  uint32_t  first_skip;
  uint32_t  skips;
  uint32_t  ecc_skips;
  uint32_t  abort_pos;
  uint32_t  ring_index;
  uint32_t  halted;
  uint32_t  dim;
  uint16_t *vectors;
  uint64_t  capacity;
} job_result_t;

static memory_t     host_memory;
static memory_t     dev_memory;
static beat_set_t   host_read_errors;
static beat_set_t   host_write_errors;
static table_t      tables[TABLES];
static uint64_t     dev_mask = (1ULL << 34) - 1;
static job_result_t job;
static element_t    bag[DIM_MAX];
static uint32_t     bag_dim;
static uint64_t     ecc_corrected;
static uint64_t     ecc_uncorrected;

static void job_clear(void)
{
  free(job.vectors);
  memset(&job, 0, sizeof(job));
  job.first_skip = NONE;
  job.abort_pos = NONE;
}

// ============================================================================
// FP16 arithmetic
// ============================================================================
static float fp16_to_float(uint16_t bits)
{
  _Float16 half;

  memcpy(&half, &bits, sizeof(half));
  return (float)half;
}

/* Finite FP32 product of two FP16 values, as a multiple of 2^-48 */
static __int128 float_to_fixed(float value)
{
  int exponent;
  float fraction;
  __int128 mantissa;
  int shift;

  if (value == 0.0f)
    return 0;
  fraction = frexpf(value, &exponent);
  mantissa = (int64_t)ldexpf(fraction, 24);
  shift = exponent - 24 + 48;
  if (shift >= 0)
    return mantissa * ((__int128)1 << shift);
  return mantissa / ((__int128)1 << -shift);
}

uint16_t evn_model_round_fixed(__int128 value)
{
  unsigned __int128 magnitude, quotient, remainder, half;
  uint16_t sign;
  int msb, shift, biased;

  if (value == 0)
    return 0;
  sign = value < 0 ? 0x8000 : 0;
  magnitude = value < 0 ? -(unsigned __int128)value : (unsigned __int128)value;
  for (msb = 127; !((magnitude >> msb) & 1); msb--)
    ;

  /* Quantum of the result: 11 significant bits, never below 2^-24 */
  shift = msb - 10 < 24 ? 24 : msb - 10;
  quotient = magnitude >> shift;
  remainder = magnitude - (quotient << shift);
  half = (unsigned __int128)1 << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1)))
    quotient++;
  if (quotient == 2048) {
    quotient = 1024;
    shift++;
  }

  /* Subnormal, or a nonzero sum below half the smallest subnormal */
  if (quotient < 1024)
    return sign | (uint16_t)quotient;
  biased = shift - 23;
  if (biased >= 31)
    return sign | FP16_POS_INF;
  return sign | (uint16_t)(biased << 10) | (uint16_t)(quotient - 1024);
}

// ============================================================================
// Bag accumulation
// ============================================================================
static void bag_begin(uint32_t dim)
{
  bag_dim = dim > DIM_MAX ? DIM_MAX : dim;
  memset(bag, 0, sizeof(bag));
}

static void bag_row(uint16_t weight, uint16_t scale, uint16_t bias, const uint8_t *nibble)
{
  float w = fp16_to_float(weight);
  float s = fp16_to_float(scale);
  float b = fp16_to_float(bias);
  float a = w * s;
  float c = w * b;
  int a_nan = isnan(a), c_nan = isnan(c);
  int a_inf = isinf(a), c_inf = isinf(c);
  int a_neg = signbit(a) != 0, c_neg = signbit(c) != 0;
  __int128 a_fixed = (a_nan || a_inf) ? 0 : float_to_fixed(a);
  __int128 c_fixed = (c_nan || c_inf) ? 0 : float_to_fixed(c);

  for (uint32_t i = 0; i < bag_dim; i++) {
    element_t *element = &bag[i];
    unsigned q = nibble[i];

    if (a_nan || c_nan) {
      element->nan = 1;
    } else if (a_inf) {
      if (q == 0 || (c_inf && c_neg != a_neg))
        element->nan = 1;
      else if (a_neg)
        element->neg_inf = 1;
      else
        element->pos_inf = 1;
    } else if (c_inf) {
      if (c_neg)
        element->neg_inf = 1;
      else
        element->pos_inf = 1;
    } else {
      element->sum += a_fixed * (__int128)q + c_fixed;
    }
  }
}

static uint16_t bag_element(uint32_t i)
{
  element_t *element = &bag[i];

  if (element->nan || (element->pos_inf && element->neg_inf))
    return FP16_QNAN;
  if (element->pos_inf)
    return FP16_POS_INF;
  if (element->neg_inf)
    return FP16_NEG_INF;
  return evn_model_round_fixed(element->sum);
}

void evn_model_bag_begin(uint32_t dim)
{
  bag_begin(dim);
}

void evn_model_bag_row(uint16_t weight, uint16_t scale, uint16_t bias,
                       const svBitVecVal *nibbles)
{
  uint8_t nibble[DIM_MAX];

  for (uint32_t i = 0; i < DIM_MAX; i++)
    nibble[i] = (uint8_t)((nibbles[i / 8] >> (4 * (i % 8))) & 0xF);
  bag_row(weight, scale, bias, nibble);
}

uint16_t evn_model_bag_result(uint32_t elem)
{
  return elem < bag_dim ? bag_element(elem) : 0;
}

// ============================================================================
// ECC record code
// ============================================================================
#define ECC_WORD_DATA   7
#define ECC_DATA_BITS   56
#define ECC_BURST_DATA  28
#define ECC_RECORD_MAX  (10 * 32)

/* Data bits covered by each check bit, as the specification lists them */
static const uint8_t ecc_cover[8][21] = {
  {0, 1, 2, 4, 5, 7, 10, 11, 13, 16, 20, 21, 23, 26, 30, 35, 36, 38, 41, 45, 50},
  {0, 1, 3, 4, 6, 8, 10, 12, 14, 17, 20, 22, 24, 27, 31, 35, 37, 39, 42, 46, 51},
  {0, 2, 3, 5, 6, 9, 11, 12, 15, 18, 21, 22, 25, 28, 32, 36, 37, 40, 43, 47, 52},
  {1, 2, 3, 7, 8, 9, 13, 14, 15, 19, 23, 24, 25, 29, 33, 38, 39, 40, 44, 48, 53},
  {4, 5, 6, 7, 8, 9, 16, 17, 18, 19, 26, 27, 28, 29, 34, 41, 42, 43, 44, 49, 54},
  {10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 30, 31, 32, 33, 34, 45, 46, 47, 48, 49, 55},
  {20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 50, 51, 52, 53, 54, 55},
  {35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49, 50, 51, 52, 53, 54, 55}
};

static uint8_t ecc_column(uint32_t data_bit)
{
  uint8_t column = 0;

  for (uint32_t j = 0; j < 8; j++)
    for (uint32_t k = 0; k < 21; k++)
      if (ecc_cover[j][k] == data_bit)
        column |= (uint8_t)(1u << j);
  return column;
}

static uint32_t weight8(uint8_t value)
{
  uint32_t count = 0;

  for (; value; value &= (uint8_t)(value - 1))
    count++;
  return count;
}

uint8_t evn_model_ecc_check_byte(unsigned long long data)
{
  uint8_t check = 0;

  for (uint32_t j = 0; j < 8; j++) {
    uint32_t parity = 0;

    for (uint32_t k = 0; k < 21; k++)
      parity ^= (uint32_t)(data >> ecc_cover[j][k]) & 1u;
    check |= (uint8_t)(parity << j);
  }
  return check;
}

uint32_t evn_model_record_bursts(uint32_t dim, uint32_t ecc)
{
  uint32_t length = 4 + dim / 2;

  return ecc ? (length + ECC_BURST_DATA - 1) / ECC_BURST_DATA : (length + 31) / 32;
}

/* 56 data bits of a word, with the bytes at or beyond the record length as zero */
static uint64_t ecc_word_data(const uint8_t *word, uint32_t first_byte, uint32_t length)
{
  uint64_t data = 0;

  for (uint32_t k = 0; k < ECC_WORD_DATA; k++)
    if (first_byte + k < length)
      data |= (uint64_t)word[k] << (8 * k);
  return data;
}

/*
 * Stored layout of an ECC record. Every word keeps seven bytes of the plain
 * buffer as given, junk beyond the record length included, and its check
 * byte covers those bytes with the junk taken as zero. Padding words get
 * the code of their own bytes, which nothing reads.
 */
void evn_model_ecc_encode(uint32_t dim, const svBitVecVal *plain, svBitVecVal *stored)
{
  uint32_t length = 4 + dim / 2;
  uint32_t words = evn_model_record_bursts(dim, 1) * 4;
  uint8_t  out[ECC_RECORD_MAX];

  memset(out, 0, sizeof(out));
  for (uint32_t w = 0; w < words && w < ECC_RECORD_MAX / 8; w++) {
    uint8_t *word = &out[8 * w];

    for (uint32_t k = 0; k < ECC_WORD_DATA; k++) {
      uint32_t p = ECC_WORD_DATA * w + k;
      word[k] = (uint8_t)(plain[p / 4] >> (8 * (p % 4)));
    }
    word[7] = evn_model_ecc_check_byte(
        ecc_word_data(word, ECC_WORD_DATA * w, ECC_WORD_DATA * w < length ? length : ~0u));
  }
  for (uint32_t i = 0; i < ECC_RECORD_MAX / 4; i++)
    stored[i] = (uint32_t)out[4 * i] | (uint32_t)out[4 * i + 1] << 8 |
                (uint32_t)out[4 * i + 2] << 16 | (uint32_t)out[4 * i + 3] << 24;
}

typedef struct {
  uint32_t corrected;
  uint32_t uncorrectable;
} ecc_outcome_t;

enum {
  WORD_CLEAN,
  WORD_CORRECTED,
  WORD_UNCORRECTABLE
};

/* Checks one stored word and corrects its data bits in place */
static uint32_t ecc_decode_word(const uint8_t *word, uint32_t first_byte, uint32_t length,
                                uint64_t *data)
{
  uint8_t  syndrome;
  uint32_t weight;

  *data = ecc_word_data(word, first_byte, length);
  syndrome = word[7] ^ evn_model_ecc_check_byte(*data);
  weight = weight8(syndrome);
  if (weight == 0)
    return WORD_CLEAN;
  if (weight == 1)
    return WORD_CORRECTED;
  if (weight == 3) {
    for (uint32_t i = 0; i < ECC_DATA_BITS; i++) {
      if (ecc_column(i) == syndrome) {
        *data ^= 1ULL << i;
        break;
      }
    }
    return WORD_CORRECTED;
  }
  return WORD_UNCORRECTABLE;
}

/*
 * Checks the stored record and writes the corrected plain record. The
 * corrected words of an uncorrectable row are counted too, because the
 * counter counts every checked word.
 */
static ecc_outcome_t ecc_decode(const uint8_t *stored, uint32_t dim, uint8_t *plain)
{
  uint32_t      length = 4 + dim / 2;
  ecc_outcome_t outcome = {0, 0};

  for (uint32_t w = 0; ECC_WORD_DATA * w < length; w++) {
    uint64_t data;
    uint32_t result = ecc_decode_word(&stored[8 * w], ECC_WORD_DATA * w, length, &data);

    if (result == WORD_CORRECTED)
      outcome.corrected++;
    else if (result == WORD_UNCORRECTABLE)
      outcome.uncorrectable = 1;
    for (uint32_t k = 0; k < ECC_WORD_DATA && ECC_WORD_DATA * w + k < length; k++)
      plain[ECC_WORD_DATA * w + k] = (uint8_t)(data >> (8 * k));
  }
  return outcome;
}

// ============================================================================
// Memories, tables and errors
// ============================================================================
void evn_model_reset(void)
{
  memory_clear(&host_memory);
  memory_clear(&dev_memory);
  beat_clear(&host_read_errors);
  beat_clear(&host_write_errors);
  memset(tables, 0, sizeof(tables));
  job_clear();
  bag_begin(0);
  evn_model_ecc_clear();
}

void evn_model_engine_reset(void)
{
  memory_clear(&dev_memory);
  memset(tables, 0, sizeof(tables));
  evn_model_ecc_clear();
}

void evn_model_ecc_clear(void)
{
  ecc_corrected = 0;
  ecc_uncorrected = 0;
}

static uint32_t saturate32(uint64_t value)
{
  return value > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)value;
}

uint32_t evn_model_ecc_corrected(void)
{
  return saturate32(ecc_corrected);
}

uint32_t evn_model_ecc_uncorrected(void)
{
  return saturate32(ecc_uncorrected);
}

static uint32_t log2_floor(uint32_t value)
{
  uint32_t bits = 0;

  while (value > 1) {
    value >>= 1;
    bits++;
  }
  return bits;
}

/* Byte address bits: 5 in the burst, column 6, channel, bank group 2, bank, row 17 */
void evn_model_set_build(uint32_t channels, uint32_t banks)
{
  uint32_t bits = 5 + 6 + log2_floor(channels) + 2 + log2_floor(banks / 4) + 17;

  dev_mask = (1ULL << bits) - 1;
}

void evn_model_host_write8(unsigned long long addr, uint8_t value)
{
  memory_write(&host_memory, addr, value);
}

uint8_t evn_model_host_read8(unsigned long long addr)
{
  return memory_read(&host_memory, addr);
}

void evn_model_host_error(unsigned long long addr)
{
  beat_add(&host_read_errors, addr >> 5);
}

void evn_model_host_write_error(unsigned long long addr)
{
  beat_add(&host_write_errors, addr >> 5);
}

void evn_model_dev_write(unsigned long long byte_addr, const svBitVecVal *data, const svBitVecVal *mask)
{
  unsigned long long base = byte_addr & dev_mask & ~31ULL;

  for (uint32_t i = 0; i < 32; i++)
    if ((mask[0] >> i) & 1)
      memory_write(&dev_memory, base + i, (uint8_t)(data[i / 4] >> (8 * (i % 4))));
}

uint8_t evn_model_dev_read8(unsigned long long byte_addr)
{
  return memory_read(&dev_memory, byte_addr & dev_mask);
}

void evn_model_dev_flip(unsigned long long byte_addr, uint32_t bit)
{
  uint64_t addr = byte_addr & dev_mask;

  memory_write(&dev_memory, addr, memory_read(&dev_memory, addr) ^ (uint8_t)(1u << (bit & 7)));
}

void evn_model_set_table(uint32_t id, unsigned long long base_bytes, uint32_t rows, uint32_t dim,
                         uint32_t stride_units)
{
  if (id >= TABLES)
    return;
  tables[id].base = base_bytes & ~31ULL;
  tables[id].rows = rows;
  tables[id].dim = dim;
  tables[id].stride = stride_units;
  tables[id].ecc = 0;
}

void evn_model_set_table_ecc(uint32_t id, uint32_t ecc)
{
  if (id < TABLES)
    tables[id].ecc = ecc ? 1 : 0;
}

static int table_valid(const table_t *table)
{
  uint32_t bursts = evn_model_record_bursts(table->dim, table->ecc);

  return table->rows != 0 && table->dim >= 32 && table->dim <= DIM_MAX &&
         table->dim % 32 == 0 && table->stride >= bursts;
}

// ============================================================================
// Jobs
// ============================================================================
static uint32_t host_read32(uint64_t addr)
{
  uint32_t value = 0;

  for (int i = 3; i >= 0; i--)
    value = (value << 8) | memory_read(&host_memory, addr + (uint64_t)i);
  return value;
}

static uint64_t host_read64(uint64_t addr)
{
  return ((uint64_t)host_read32(addr + 4) << 32) | host_read32(addr);
}

static void job_store_bag(void)
{
  uint64_t need = (uint64_t)(job.bags_written + 1) * job.dim;

  if (need > job.capacity) {
    job.capacity = need * 2;
    job.vectors = realloc(job.vectors, job.capacity * sizeof(uint16_t));
  }
  for (uint32_t i = 0; i < job.dim; i++)
    job.vectors[(uint64_t)job.bags_written * job.dim + i] = bag_element(i);
  job.bags_written++;
}

static void job_abort(uint32_t status, uint32_t position)
{
  job.status = status;
  job.abort_pos = position;
}

/* Plain record of a row, checked first on a table with ECC */
static ecc_outcome_t read_record(const table_t *table, uint32_t index, uint8_t *record)
{
  uint64_t      addr = table->base + (uint64_t)index * table->stride * 32;
  uint8_t       stored[ECC_RECORD_MAX];
  uint32_t      length = 4 + table->dim / 2;
  ecc_outcome_t outcome = {0, 0};

  if (!table->ecc) {
    for (uint32_t i = 0; i < length; i++)
      record[i] = memory_read(&dev_memory, (addr + i) & dev_mask);
    return outcome;
  }
  for (uint32_t i = 0; i < evn_model_record_bursts(table->dim, 1) * 32; i++)
    stored[i] = memory_read(&dev_memory, (addr + i) & dev_mask);
  return ecc_decode(stored, table->dim, record);
}

static void pool_record(const table_t *table, const uint8_t *record, uint16_t weight)
{
  uint8_t nibble[DIM_MAX];

  for (uint32_t i = 0; i < table->dim; i++)
    nibble[i] = (record[4 + i / 2] >> (4 * (i % 2))) & 0xF;
  bag_row(weight, (uint16_t)(record[0] | record[1] << 8), (uint16_t)(record[2] | record[3] << 8),
          nibble);
}

uint32_t evn_model_row_outcome(uint32_t id, uint32_t index)
{
  uint8_t       record[4 + DIM_MAX / 2];
  ecc_outcome_t outcome;

  if (id >= TABLES || !tables[id].ecc || tables[id].dim > DIM_MAX)
    return 0;
  outcome = read_record(&tables[id], index, record);
  return (outcome.uncorrectable ? 1u << 31 : 0) | outcome.corrected;
}

static void skip_position(uint32_t position)
{
  if (job.skips == 0)
    job.first_skip = position;
  job.skips++;
}

/*
 * Errors are taken in bag order. Within a bag the bounds come first (an offset
 * read error, then a decreasing or over-long bag), then the positions in order
 * (index read error, weight read error, range check, ECC check). Skips are
 * counted for positions before the abort position, the aborted bag included.
 * Every row read is checked and counted, up to an uncorrectable row that
 * aborts the job.
 */
static void job_bags(const table_t *table, uint32_t bags, uint64_t offsets, uint64_t indices,
                     uint64_t weights, int weighted, int abort_policy)
{
  for (uint32_t b = 0; b < bags; b++) {
    uint64_t lo_addr = offsets + 4ULL * b;
    uint32_t lo, hi;

    if (beat_range_has(&host_read_errors, lo_addr, 8)) {
      job_abort(ST_ABORT_READ, b);
      return;
    }
    lo = host_read32(lo_addr);
    hi = host_read32(lo_addr + 4);
    if (hi < lo || hi - lo > BAG_LEN_MAX) {
      job_abort(ST_ABORT_BAG, b);
      return;
    }

    bag_begin(table->dim);
    for (uint32_t p = lo; p < hi; p++) {
      uint64_t index_addr = indices + 4ULL * p;
      uint64_t weight_addr = weights + 2ULL * p;
      uint32_t index;
      uint8_t  record[4 + DIM_MAX / 2];
      ecc_outcome_t outcome;

      if (beat_range_has(&host_read_errors, index_addr, 4) ||
          (weighted && beat_range_has(&host_read_errors, weight_addr, 2))) {
        job_abort(ST_ABORT_READ, p);
        return;
      }
      index = host_read32(index_addr);
      if (index >= table->rows) {
        if (abort_policy) {
          job_abort(ST_ABORT_INDEX, p);
          return;
        }
        skip_position(p);
        continue;
      }

      outcome = read_record(table, index, record);
      if (table->ecc) {
        ecc_corrected += outcome.corrected;
        ecc_uncorrected += outcome.uncorrectable;
      }
      if (outcome.uncorrectable) {
        if (abort_policy) {
          job_abort(ST_ABORT_ECC, p);
          return;
        }
        skip_position(p);
        job.ecc_skips++;
        continue;
      }
      pool_record(table, record,
                  weighted ? (uint16_t)(memory_read(&host_memory, weight_addr) |
                                        memory_read(&host_memory, weight_addr + 1) << 8)
                           : FP16_ONE);
    }
    job_store_bag();
  }
}

uint32_t evn_model_run_job(unsigned long long desc_addr, uint32_t ring_index)
{
  uint32_t control, bags;
  unsigned long long offsets, indices, weights, output;
  const table_t *table;
  int weighted, abort_policy;

  job_clear();
  job.ring_index = ring_index;
  if (beat_range_has(&host_read_errors, desc_addr, 64)) {
    job.halted = 1;
    return 0;
  }

  /* Descriptor */
  control = host_read32(desc_addr);
  bags = host_read32(desc_addr + 4);
  offsets = host_read64(desc_addr + 8);
  indices = host_read64(desc_addr + 16);
  weights = host_read64(desc_addr + 24);
  output = host_read64(desc_addr + 32);
  job.tag = host_read32(desc_addr + 40);
  table = &tables[control & 0x3F];
  weighted = (control >> 8) & 1;
  abort_policy = (control >> 9) & 1;

  /* The weight address is checked only in weighted mode, where it is read */
  if (!table_valid(table) || (offsets & 3) || (indices & 3) || (weighted && (weights & 1)) ||
      (output & 31)) {
    job.status = ST_DESC_ERROR;
    return 0;
  }
  if (bags == 0)
    return 0;

  job.dim = table->dim;
  job_bags(table, bags, offsets, indices, weights, weighted, abort_policy);
  job.write_error = beat_range_has(&host_write_errors, output,
                                   2ULL * job.dim * job.bags_written);
  return job.bags_written;
}

uint32_t evn_model_halted(void)
{
  return job.halted;
}

uint16_t evn_model_vec(uint32_t bag_index, uint32_t elem)
{
  if (bag_index >= job.bags_written || elem >= job.dim)
    return 0;
  return job.vectors[(uint64_t)bag_index * job.dim + elem];
}

uint32_t evn_model_cpl(uint32_t word)
{
  switch (word) {
  case 0:
    return job.status | (job.skips ? 1u << 8 : 0) | (job.write_error ? 1u << 9 : 0) |
           (job.ecc_skips ? 1u << 10 : 0);
  case 1:
    return job.tag;
  case 2:
    return job.bags_written;
  case 3:
    return job.first_skip;
  case 4:
    return job.skips;
  case 5:
    return job.abort_pos;
  case 6:
    return job.ring_index;
  default:
    return 0;
  }
}

uint32_t evn_model_out_bytes(void)
{
  return 2 * job.dim * job.bags_written;
}

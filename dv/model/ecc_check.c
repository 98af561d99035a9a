// ============================================================================
// ecc_check.c : self-check of the model's ECC record code
// ============================================================================

#include <stdio.h>

#include "evn_model.c"

static int failures;

static void expect(int condition, const char *what, uint32_t a, uint32_t b)
{
  if (!condition && failures++ < 10)
    printf("FAIL %s (%u, %u)\n", what, a, b);
}

static uint32_t next_random(void)
{
  static uint64_t state = 0x9E3779B97F4A7C15ULL;

  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return (uint32_t)state;
}

// ============================================================================
// Columns against their definition
// ============================================================================
// The transcribed table must give, for data bit i, the i-th byte value of
// weight three in increasing order, and bit j alone for check bit j.
static void check_columns(void)
{
  uint32_t i = 0;

  for (uint32_t value = 0; value < 256; value++) {
    if (weight8((uint8_t)value) != 3)
      continue;
    expect(evn_model_ecc_check_byte(1ULL << i) == value, "column of data bit", i, value);
    expect(ecc_column(i) == value, "decoder column of data bit", i, value);
    i++;
  }
  expect(i == ECC_DATA_BITS, "weight-three values", i, ECC_DATA_BITS);
}

// ============================================================================
// Single and double flips of one word
// ============================================================================
static void check_flips(void)
{
  for (uint32_t trial = 0; trial < 64; trial++) {
    uint8_t word[8];
    uint64_t data = ((uint64_t)next_random() << 32 | next_random()) & ((1ULL << 56) - 1);

    for (uint32_t a = 0; a < 64; a++) {
      for (uint32_t b = a; b < 64; b++) {
        uint64_t got;
        uint32_t result;

        for (uint32_t k = 0; k < 7; k++)
          word[k] = (uint8_t)(data >> (8 * k));
        word[7] = evn_model_ecc_check_byte(data);
        word[a / 8] ^= (uint8_t)(1u << (a % 8));
        if (b != a)
          word[b / 8] ^= (uint8_t)(1u << (b % 8));

        // Word 0 of a D = 32 record holds plain bytes 0 to 6, all in use
        result = ecc_decode_word(word, 0, 20, &got);
        if (a == b) {
          expect(result == WORD_CORRECTED, "single flip corrected", a, 0);
          expect(got == data, "single flip data restored", a, 0);
        } else {
          expect(result == WORD_UNCORRECTABLE, "double flip detected", a, b);
        }
      }
    }
  }
}

// ============================================================================
// Whole records through the device memory
// ============================================================================
// Junk in the unused bytes of the last word and in the padding words must
// leave the row clean, and the stored record must give back the plain one.
static void check_records(void)
{
  static const uint32_t dims[] = {32, 64, 96, 128, 224, 256, 480, 512};

  for (uint32_t n = 0; n < sizeof(dims) / sizeof(dims[0]); n++) {
    uint32_t    dim = dims[n];
    uint32_t    length = 4 + dim / 2;
    uint32_t    bursts = evn_model_record_bursts(dim, 1);
    svBitVecVal plain[ECC_RECORD_MAX / 4];
    svBitVecVal stored[ECC_RECORD_MAX / 4];
    svBitVecVal mask = 0xFFFFFFFFu;
    uint8_t     record[4 + DIM_MAX / 2];
    uint32_t    outcome;

    expect(bursts * ECC_BURST_DATA >= length && (bursts - 1) * ECC_BURST_DATA < length,
           "burst count", dim, bursts);
    evn_model_reset();
    evn_model_set_table(0, 0x1000, 4, dim, bursts);
    evn_model_set_table_ecc(0, 1);
    for (uint32_t i = 0; i < ECC_RECORD_MAX / 4; i++)
      plain[i] = next_random();
    evn_model_ecc_encode(dim, plain, stored);
    for (uint32_t k = 0; k < bursts; k++)
      evn_model_dev_write(0x1000 + 32 * k, &stored[8 * k], &mask);

    outcome = evn_model_row_outcome(0, 0);
    expect(outcome == 0, "encoded record clean", dim, outcome);
    read_record(&tables[0], 0, record);
    for (uint32_t p = 0; p < length; p++)
      expect(record[p] == (uint8_t)(plain[p / 4] >> (8 * (p % 4))), "plain byte", dim, p);

    for (uint32_t p = length; p < bursts * ECC_BURST_DATA; p++)
      evn_model_dev_flip(0x1000 + p + p / 7, next_random() % 8);
    outcome = evn_model_row_outcome(0, 0);
    expect(outcome == 0, "flips in unused bytes ignored", dim, outcome);

    evn_model_dev_flip(0x1000 + 7, 0);
    evn_model_dev_flip(0x1000 + 8 * ((length - 1) / 7), 5);
    outcome = evn_model_row_outcome(0, 0);
    expect(outcome == ((length - 1) / 7 == 0 ? 1u << 31 : 2u), "two corrected words", dim, outcome);
  }
}

int main(void)
{
  check_columns();
  check_flips();
  check_records();
  if (failures) {
    printf("%d failures\n", failures);
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}

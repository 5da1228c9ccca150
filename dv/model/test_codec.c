// Standalone checks of the reference line codec
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lzf_codec.h"

static int failures;

static uint32_t rng_state = 12345u;

static uint32_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

static void random_line(uint8_t data[LZF_LINE_BYTES]) {
  for (int k = 0; k < LZF_LINE_BYTES; k++) data[k] = (uint8_t)next_random();
}

static void fail(const char *what, int fmt, int a, int b) {
  if (failures < 20) printf("FAIL %s (t=%d, %d, %d)\n", what, lzf_bch_t(fmt), a, b);
  failures++;
}

// Decode and compare with what was written
static void expect(const uint8_t levels[LZF_CELLS], int region_fmt, const uint8_t data[LZF_LINE_BYTES],
                   uint8_t flags, int fmt, int odd_status, int even_status, int even_bits,
                   const char *what, int a, int b) {
  lzf_decode_result_t result;
  lzf_decode(levels, region_fmt, &result);
  if (result.odd_status != odd_status || result.even_status != even_status ||
      result.even_bits != even_bits) {
    fail(what, fmt, a, b);
    return;
  }
  if (odd_status != LZF_UNCORR && even_status != LZF_UNCORR &&
      (memcmp(result.data, data, LZF_LINE_BYTES) != 0 || result.flags != flags ||
       result.fmt != fmt))
    fail(what, fmt, a, b);
}

// Structure of the codes
static void check_tables(void) {
  unsigned seen[1024] = {0};
  for (int i = 0; i < LZF_ODD_N; i++) {
    unsigned column = lzf_hsiao_column(i);
    int weight = __builtin_popcount(column);
    if (column == 0 || seen[column] || (weight & 1) == 0) fail("hsiao column", 0, i, (int)column);
    seen[column] = 1;
  }
  if (lzf_hsiao_column(0) != 0x007 || lzf_hsiao_column(1) != 0x00b || lzf_hsiao_column(4) != 0x013 ||
      __builtin_popcount(lzf_hsiao_column(120)) != 5 || lzf_hsiao_column(265) != 1)
    fail("hsiao order", 0, 0, 0);

  // g(x) has the roots alpha^1..alpha^(2t)
  for (int fmt = 0; fmt < 2; fmt++) {
    uint64_t generator = lzf_bch_generator(fmt);
    for (int j = 1; j <= 2 * lzf_bch_t(fmt); j++) {
      unsigned value = 0;
      for (int k = 0; k <= lzf_bch_r(fmt); k++)
        if ((generator >> k) & 1u) value ^= lzf_gf_alpha_pow(j * k);
      if (value != 0) fail("generator root", fmt, j, 0);
    }
  }
}

// Fixed and random lines decode clean and give back their contents
static void check_round_trips(int count) {
  uint8_t data[LZF_LINE_BYTES];
  uint8_t levels[LZF_CELLS];
  uint8_t odd[LZF_CELLS];
  uint8_t even[LZF_CELLS];
  for (int line = 0; line < count; line++) {
    int fmt = line & 1;
    uint8_t flags = line < 4 ? (uint8_t)(line < 2 ? 0x00 : 0xff) : (uint8_t)next_random();
    if (line < 2)
      memset(data, 0x00, sizeof(data));
    else if (line < 4)
      memset(data, 0xff, sizeof(data));
    else
      random_line(data);
    lzf_encode(data, flags, fmt, levels);
    lzf_split(levels, odd, even);
    if (lzf_odd_syndrome(odd) != 0) fail("odd codeword", fmt, line, 0);
    if (!lzf_even_is_codeword(even, fmt)) fail("even codeword", fmt, line, 0);
    for (int i = LZF_ODD_N; i < LZF_CELLS; i++)
      if (odd[i] != 1) fail("odd pad", fmt, line, i);
    for (int i = lzf_bch_n(fmt); i < LZF_CELLS; i++)
      if (even[i] != 0) fail("even pad", fmt, line, i);
    expect(levels, !fmt, data, flags, fmt, LZF_CLEAN, LZF_CLEAN, 0, "round trip", line, 0);
  }
}

// Every single bit error, every second level of a cell and every double error
static void check_errors(int fmt) {
  uint8_t data[LZF_LINE_BYTES];
  uint8_t levels[LZF_CELLS];
  uint8_t odd[LZF_CELLS];
  uint8_t even[LZF_CELLS];
  uint8_t corrupted[LZF_CELLS];
  uint8_t flags = (uint8_t)next_random();
  int n = lzf_bch_n(fmt);

  random_line(data);
  lzf_encode(data, flags, fmt, levels);
  lzf_split(levels, odd, even);

  for (int i = 0; i < LZF_CELLS; i++) {
    // Odd bit
    lzf_split(levels, odd, even);
    odd[i] ^= 1u;
    lzf_join(odd, even, corrupted);
    if (i < LZF_ODD_N)
      expect(corrupted, fmt, data, flags, fmt, LZF_CORR, LZF_CLEAN, 0, "odd single", i, 0);
    else
      expect(corrupted, fmt, data, flags, fmt, LZF_CLEAN, LZF_CLEAN, 0, "odd pad single", i, 0);

    // Even bit
    lzf_split(levels, odd, even);
    even[i] ^= 1u;
    lzf_join(odd, even, corrupted);
    if (i < n)
      expect(corrupted, fmt, data, flags, fmt, LZF_CLEAN, LZF_CORR, 1, "even single", i, 0);
    else
      expect(corrupted, fmt, data, flags, fmt, LZF_CLEAN, LZF_CLEAN, 0, "even pad single", i, 0);

    // Every other level of the cell
    for (uint8_t level = 0; level < 4; level++) {
      if (level == levels[i]) continue;
      memcpy(corrupted, levels, sizeof(corrupted));
      corrupted[i] = level;
      uint8_t odd_bit, even_bit, sensed_odd, sensed_even;
      lzf_level_to_bits(levels[i], &odd_bit, &even_bit);
      lzf_level_to_bits(level, &sensed_odd, &sensed_even);
      int wrong_odd = odd_bit != sensed_odd;
      int wrong_even = even_bit != sensed_even;
      int odd_status = (wrong_odd && i < LZF_ODD_N) ? LZF_CORR : LZF_CLEAN;
      int even_status = (wrong_even && i < n) ? LZF_CORR : LZF_CLEAN;
      expect(corrupted, fmt, data, flags, fmt, odd_status, even_status,
             even_status == LZF_CORR, "cell level", i, level);
    }
  }

  // Double errors: odd detected, even corrected up to t
  for (int i = 0; i < LZF_CELLS; i++) {
    for (int j = i + 1; j < LZF_CELLS; j++) {
      lzf_split(levels, odd, even);
      odd[i] ^= 1u;
      odd[j] ^= 1u;
      lzf_join(odd, even, corrupted);
      int in_code = (i < LZF_ODD_N) + (j < LZF_ODD_N);
      int odd_status = in_code == 2 ? LZF_UNCORR : in_code == 1 ? LZF_CORR : LZF_CLEAN;
      expect(corrupted, fmt, data, flags, fmt, odd_status, LZF_CLEAN, 0, "odd double", i, j);

      lzf_split(levels, odd, even);
      even[i] ^= 1u;
      even[j] ^= 1u;
      lzf_join(odd, even, corrupted);
      in_code = (i < n) + (j < n);
      expect(corrupted, fmt, data, flags, fmt, LZF_CLEAN, in_code ? LZF_CORR : LZF_CLEAN, in_code,
             "even double", i, j);
    }
  }
}

// Random patterns of up to t+1 even errors; t+1 errors are never reported clean
static void check_random_errors(int fmt, int count) {
  uint8_t data[LZF_LINE_BYTES];
  uint8_t levels[LZF_CELLS];
  uint8_t odd[LZF_CELLS];
  uint8_t even[LZF_CELLS];
  uint8_t corrupted[LZF_CELLS];
  int n = lzf_bch_n(fmt);
  int t = lzf_bch_t(fmt);
  int detected = 0;
  int miscorrected = 0;

  for (int trial = 0; trial < count; trial++) {
    uint8_t flags = (uint8_t)next_random();
    random_line(data);
    lzf_encode(data, flags, fmt, levels);
    int errors = 1 + trial % (t + 1);
    int positions[LZF_BCH_T_MAX + 1];
    for (int e = 0; e < errors; e++) {
      int fresh;
      do {
        positions[e] = (int)(next_random() % (uint32_t)n);
        fresh = 1;
        for (int f = 0; f < e; f++) fresh &= positions[f] != positions[e];
      } while (!fresh);
    }
    lzf_split(levels, odd, even);
    for (int e = 0; e < errors; e++) even[positions[e]] ^= 1u;
    lzf_join(odd, even, corrupted);
    if (errors <= t) {
      expect(corrupted, fmt, data, flags, fmt, LZF_CLEAN, LZF_CORR, errors, "even random", trial,
             errors);
    } else {
      lzf_decode_result_t result;
      lzf_decode(corrupted, fmt, &result);
      if (result.even_status == LZF_UNCORR)
        detected++;
      else if (result.even_status == LZF_CORR)
        miscorrected++;
      else
        fail("t+1 errors decoded clean", fmt, trial, 0);
    }
  }
  printf("t=%d: %d random patterns, t+1 errors: %d detected, %d miscorrected\n", t, count, detected,
         miscorrected);
}

int main(void) {
  check_tables();
  check_round_trips(200);
  check_errors(LZF_FMT_T2);
  check_errors(LZF_FMT_T4);
  check_random_errors(LZF_FMT_T2, 20000);
  check_random_errors(LZF_FMT_T4, 20000);

  if (failures) {
    printf("FAIL test_codec: %d failures\n", failures);
    return 1;
  }
  printf("PASS test_codec\n");
  return 0;
}

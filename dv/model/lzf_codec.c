// Reference line codec, written from the line format definition
#include "lzf_codec.h"

#include <string.h>

// GF(2^9) tables
static unsigned gf_exp[2 * LZF_GF_N];
static int gf_log[LZF_GF_N + 1];
static unsigned hsiao_columns[LZF_ODD_N];
static int tables_ready;

static int popcount10(unsigned value) {
  int count = 0;
  for (int k = 0; k < LZF_ODD_R; k++) count += (value >> k) & 1u;
  return count;
}

static void init_tables(void) {
  if (tables_ready) return;

  unsigned element = 1;
  for (int i = 0; i < LZF_GF_N; i++) {
    gf_exp[i] = element;
    gf_exp[i + LZF_GF_N] = element;
    gf_log[element] = i;
    element <<= 1;
    if (element & (1u << LZF_GF_M)) element ^= LZF_GF_PRIM;
  }
  gf_log[0] = -1;

  // Hsiao columns: weight 3 ascending, then weight 5 ascending, then units
  int position = 0;
  for (unsigned value = 0; value < (1u << LZF_ODD_R) && position < LZF_ODD_K; value++)
    if (popcount10(value) == 3) hsiao_columns[position++] = value;
  for (unsigned value = 0; value < (1u << LZF_ODD_R) && position < LZF_ODD_K; value++)
    if (popcount10(value) == 5) hsiao_columns[position++] = value;
  for (int k = 0; k < LZF_ODD_R; k++) hsiao_columns[LZF_ODD_K + k] = 1u << k;

  tables_ready = 1;
}

unsigned lzf_gf_mul(unsigned a, unsigned b) {
  init_tables();
  if (a == 0 || b == 0) return 0;
  return gf_exp[gf_log[a] + gf_log[b]];
}

unsigned lzf_gf_inv(unsigned a) {
  init_tables();
  if (a == 0) return 0;
  return gf_exp[(LZF_GF_N - gf_log[a]) % LZF_GF_N];
}

unsigned lzf_gf_alpha_pow(int exponent) {
  init_tables();
  int reduced = exponent % LZF_GF_N;
  if (reduced < 0) reduced += LZF_GF_N;
  return gf_exp[reduced];
}

// Code parameters
int lzf_bch_t(int fmt) { return fmt ? 4 : 2; }
int lzf_bch_n(int fmt) { return fmt ? LZF_CELLS : LZF_BCH_SPLIT_CELL; }
int lzf_bch_r(int fmt) { return fmt ? 36 : 18; }
uint64_t lzf_bch_generator(int fmt) { return fmt ? LZF_BCH_GEN_T4 : LZF_BCH_GEN_T2; }

unsigned lzf_hsiao_column(int position) {
  init_tables();
  if (position < 0 || position >= LZF_ODD_N) return 0;
  return hsiao_columns[position];
}

// Gray map
void lzf_level_to_bits(uint8_t level, uint8_t *odd, uint8_t *even) {
  *odd = (level >> 1) & 1u;
  *even = ((level >> 1) ^ level) & 1u;
}

uint8_t lzf_bits_to_level(uint8_t odd, uint8_t even) {
  return (uint8_t)(((odd & 1u) << 1) | ((odd ^ even) & 1u));
}

void lzf_split(const uint8_t levels[LZF_CELLS], uint8_t odd[LZF_CELLS],
               uint8_t even[LZF_CELLS]) {
  for (int i = 0; i < LZF_CELLS; i++) lzf_level_to_bits(levels[i] & 3u, &odd[i], &even[i]);
}

void lzf_join(const uint8_t odd[LZF_CELLS], const uint8_t even[LZF_CELLS],
              uint8_t levels[LZF_CELLS]) {
  for (int i = 0; i < LZF_CELLS; i++) levels[i] = lzf_bits_to_level(odd[i], even[i]);
}

// Odd half
unsigned lzf_odd_syndrome(const uint8_t odd[LZF_CELLS]) {
  init_tables();
  unsigned syndrome = 0;
  for (int i = 0; i < LZF_ODD_N; i++)
    if (odd[i] & 1u) syndrome ^= hsiao_columns[i];
  return syndrome;
}

int lzf_odd_decode(uint8_t odd[LZF_CELLS], int *bits) {
  unsigned syndrome = lzf_odd_syndrome(odd);
  *bits = 0;
  if (syndrome == 0) return LZF_CLEAN;
  for (int i = 0; i < LZF_ODD_N; i++) {
    if (hsiao_columns[i] == syndrome) {
      odd[i] ^= 1u;
      *bits = 1;
      return LZF_CORR;
    }
  }
  return LZF_UNCORR;
}

// Even half
void lzf_even_syndromes(const uint8_t even[LZF_CELLS], int fmt,
                        unsigned syndromes[2 * LZF_BCH_T_MAX + 1]) {
  init_tables();
  int n = lzf_bch_n(fmt);
  int t = lzf_bch_t(fmt);
  memset(syndromes, 0, sizeof(unsigned) * (2 * LZF_BCH_T_MAX + 1));
  for (int j = 1; j <= 2 * t; j++) {
    unsigned sum = 0;
    for (int i = 0; i < n; i++)
      if (even[i] & 1u) sum ^= gf_exp[(j * i) % LZF_GF_N];
    syndromes[j] = sum;
  }
}

int lzf_even_is_codeword(const uint8_t even[LZF_CELLS], int fmt) {
  unsigned syndromes[2 * LZF_BCH_T_MAX + 1];
  lzf_even_syndromes(even, fmt, syndromes);
  for (int j = 1; j <= 2 * lzf_bch_t(fmt); j++)
    if (syndromes[j] != 0) return 0;
  return 1;
}

// Berlekamp-Massey over S_1..S_2t; returns the LFSR length L and the
// connection polynomial lambda[0..2t] with lambda[0] = 1
static int berlekamp_massey(const unsigned syndromes[], int t,
                            unsigned lambda[2 * LZF_BCH_T_MAX + 1]) {
  unsigned previous[2 * LZF_BCH_T_MAX + 1];
  unsigned scratch[2 * LZF_BCH_T_MAX + 1];
  int length = 0;
  int shift = 1;
  unsigned previous_discrepancy = 1;
  int size = 2 * t + 1;

  memset(lambda, 0, sizeof(unsigned) * (2 * LZF_BCH_T_MAX + 1));
  memset(previous, 0, sizeof(previous));
  lambda[0] = 1;
  previous[0] = 1;

  for (int step = 0; step < 2 * t; step++) {
    unsigned discrepancy = syndromes[step + 1];
    for (int k = 1; k <= length; k++)
      discrepancy ^= lzf_gf_mul(lambda[k], syndromes[step + 1 - k]);

    if (discrepancy == 0) {
      shift++;
      continue;
    }

    unsigned scale = lzf_gf_mul(discrepancy, lzf_gf_inv(previous_discrepancy));
    memcpy(scratch, lambda, sizeof(scratch));
    for (int k = 0; k + shift < size; k++)
      lambda[k + shift] ^= lzf_gf_mul(scale, previous[k]);

    if (2 * length <= step) {
      length = step + 1 - length;
      memcpy(previous, scratch, sizeof(previous));
      previous_discrepancy = discrepancy;
      shift = 1;
    } else {
      shift++;
    }
  }
  return length;
}

int lzf_even_decode(uint8_t even[LZF_CELLS], int fmt, int *bits) {
  unsigned syndromes[2 * LZF_BCH_T_MAX + 1];
  unsigned lambda[2 * LZF_BCH_T_MAX + 1];
  int n = lzf_bch_n(fmt);
  int t = lzf_bch_t(fmt);
  int nonzero = 0;

  *bits = 0;
  lzf_even_syndromes(even, fmt, syndromes);
  for (int j = 1; j <= 2 * t; j++) nonzero |= syndromes[j] != 0;
  if (!nonzero) return LZF_CLEAN;

  int length = berlekamp_massey(syndromes, t, lambda);
  if (length > t) return LZF_UNCORR;

  // Root search over the valid positions only
  int roots[2 * LZF_BCH_T_MAX];
  int root_count = 0;
  for (int i = 0; i < n; i++) {
    unsigned x = gf_exp[(LZF_GF_N - i) % LZF_GF_N];
    unsigned power = 1;
    unsigned value = 0;
    for (int k = 0; k <= length; k++) {
      value ^= lzf_gf_mul(lambda[k], power);
      power = lzf_gf_mul(power, x);
    }
    if (value == 0) {
      if (root_count < 2 * LZF_BCH_T_MAX) roots[root_count] = i;
      root_count++;
    }
  }
  if (root_count != length) return LZF_UNCORR;

  for (int k = 0; k < root_count; k++) even[roots[k]] ^= 1u;
  *bits = length;
  return LZF_CORR;
}

// Line encoder
void lzf_encode(const uint8_t data[LZF_LINE_BYTES], uint8_t flags, int fmt,
                uint8_t levels[LZF_CELLS]) {
  uint8_t odd[LZF_CELLS];
  uint8_t even[LZF_CELLS];
  init_tables();
  fmt = fmt ? LZF_FMT_T4 : LZF_FMT_T2;

  // Pad is the SET level
  for (int i = 0; i < LZF_CELLS; i++) {
    odd[i] = 1;
    even[i] = 0;
  }

  // User bits, flip per subblock
  for (int i = 0; i < LZF_DATA_CELLS; i++) {
    int flip = (flags >> (i / LZF_SUBBLOCK_CELLS)) & 1;
    odd[i] = (data[(2 * i + 1) / 8] >> ((2 * i + 1) % 8)) & 1u;
    even[i] = ((data[(2 * i) / 8] >> ((2 * i) % 8)) & 1u) ^ (uint8_t)flip;
  }
  for (int j = 0; j < LZF_FLAGS; j++) odd[LZF_FLAG_CELL + j] = (flags >> j) & 1u;
  odd[LZF_FMT_CELL] = (uint8_t)fmt;

  // SEC-DED check bits
  unsigned odd_check = 0;
  for (int i = 0; i < LZF_ODD_K; i++)
    if (odd[i]) odd_check ^= hsiao_columns[i];
  for (int k = 0; k < LZF_ODD_R; k++) odd[LZF_ODD_CHECK_CELL + k] = (odd_check >> k) & 1u;

  // BCH check bits: p(x) = d(x) x^255 mod g(x), because x^-256 = x^255 modulo
  // g(x) (x has order 511 there)
  int r = lzf_bch_r(fmt);
  uint64_t generator = lzf_bch_generator(fmt);
  uint64_t remainder = 0;
  for (int degree = LZF_DATA_CELLS - 1 + 255; degree >= 0; degree--) {
    int data_position = degree - 255;
    remainder <<= 1;
    if (data_position >= 0 && even[data_position]) remainder ^= 1u;
    if ((remainder >> r) & 1u) remainder ^= generator;
  }
  for (int j = 0; j < r; j++) even[LZF_BCH_CHECK_CELL + j] = (remainder >> j) & 1u;

  lzf_join(odd, even, levels);
}

// Line decoder
void lzf_decode(const uint8_t levels[LZF_CELLS], int region_fmt,
                lzf_decode_result_t *result) {
  uint8_t odd[LZF_CELLS];
  uint8_t even[LZF_CELLS];
  init_tables();
  memset(result, 0, sizeof(*result));

  lzf_split(levels, odd, even);

  result->odd_status = lzf_odd_decode(odd, &result->odd_bits);
  if (result->odd_status == LZF_UNCORR)
    result->fmt = region_fmt ? LZF_FMT_T4 : LZF_FMT_T2;
  else
    result->fmt = odd[LZF_FMT_CELL];

  uint8_t flags = 0;
  for (int j = 0; j < LZF_FLAGS; j++) flags |= (uint8_t)(odd[LZF_FLAG_CELL + j] << j);
  result->flags = flags;

  // An uncorrectable even half is left as sensed
  uint8_t even_work[LZF_CELLS];
  memcpy(even_work, even, sizeof(even_work));
  result->even_status = lzf_even_decode(even_work, result->fmt, &result->even_bits);
  if (result->even_status != LZF_UNCORR) memcpy(even, even_work, sizeof(even));

  for (int i = 0; i < LZF_DATA_CELLS; i++) {
    int flip = (flags >> (i / LZF_SUBBLOCK_CELLS)) & 1;
    uint8_t even_bit = even[i] ^ (uint8_t)flip;
    if (odd[i]) result->data[(2 * i + 1) / 8] |= (uint8_t)(1u << ((2 * i + 1) % 8));
    if (even_bit) result->data[(2 * i) / 8] |= (uint8_t)(1u << ((2 * i) % 8));
  }
}

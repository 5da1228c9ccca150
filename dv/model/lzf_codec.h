// Reference line codec: Gray map, SEC-DED odd half, BCH even half
#ifndef LZF_CODEC_H
#define LZF_CODEC_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Geometry
#define LZF_LINE_BYTES 64
#define LZF_CELLS 292
#define LZF_DATA_CELLS 256
#define LZF_FLAGS 8
#define LZF_SUBBLOCK_CELLS 32
#define LZF_FLAG_CELL 256
#define LZF_FMT_CELL 264

// Odd half, Hsiao SEC-DED (275,265)
#define LZF_ODD_K 265
#define LZF_ODD_N 275
#define LZF_ODD_R 10
#define LZF_ODD_CHECK_CELL 265

// Even half, binary BCH over GF(2^9)
#define LZF_GF_M 9
#define LZF_GF_N 511
#define LZF_GF_PRIM 0x211u
#define LZF_BCH_K 256
#define LZF_BCH_CHECK_CELL 256
#define LZF_BCH_SPLIT_CELL 274
#define LZF_BCH_T_MAX 4
#define LZF_BCH_GEN_T2 0x495c9ull
#define LZF_BCH_GEN_T4 0x1cc2b989a1ull

// Formats and half statuses
#define LZF_FMT_T2 0
#define LZF_FMT_T4 1
#define LZF_CLEAN 0
#define LZF_CORR 1
#define LZF_UNCORR 2

typedef struct {
  uint8_t data[LZF_LINE_BYTES];
  int odd_status;
  int even_status;
  int odd_bits;
  int even_bits;
  // Format the even half was decoded with: the decoded format bit, or the
  // region format when the odd half is uncorrectable.
  int fmt;
  uint8_t flags;
} lzf_decode_result_t;

// Line codec
void lzf_encode(const uint8_t data[LZF_LINE_BYTES], uint8_t flags, int fmt,
                uint8_t levels[LZF_CELLS]);
void lzf_decode(const uint8_t levels[LZF_CELLS], int region_fmt,
                lzf_decode_result_t *result);

// Code parameters
int lzf_bch_t(int fmt);
int lzf_bch_n(int fmt);
int lzf_bch_r(int fmt);
uint64_t lzf_bch_generator(int fmt);
unsigned lzf_hsiao_column(int position);

// Gray map
void lzf_level_to_bits(uint8_t level, uint8_t *odd, uint8_t *even);
uint8_t lzf_bits_to_level(uint8_t odd, uint8_t even);
void lzf_split(const uint8_t levels[LZF_CELLS], uint8_t odd[LZF_CELLS],
               uint8_t even[LZF_CELLS]);
void lzf_join(const uint8_t odd[LZF_CELLS], const uint8_t even[LZF_CELLS],
              uint8_t levels[LZF_CELLS]);

// Codeword checks on split bit vectors (one bit per byte)
unsigned lzf_odd_syndrome(const uint8_t odd[LZF_CELLS]);
int lzf_even_is_codeword(const uint8_t even[LZF_CELLS], int fmt);
void lzf_even_syndromes(const uint8_t even[LZF_CELLS], int fmt,
                        unsigned syndromes[2 * LZF_BCH_T_MAX + 1]);

// Half decoders on split bit vectors, correcting in place; return the status
// and write the corrected bit count
int lzf_odd_decode(uint8_t odd[LZF_CELLS], int *bits);
int lzf_even_decode(uint8_t even[LZF_CELLS], int fmt, int *bits);

// GF(2^9) arithmetic, elements in the polynomial basis
unsigned lzf_gf_mul(unsigned a, unsigned b);
unsigned lzf_gf_inv(unsigned a);
unsigned lzf_gf_alpha_pow(int exponent);

#ifdef __cplusplus
}
#endif

#endif

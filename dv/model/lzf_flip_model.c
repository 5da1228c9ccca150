// Expected subblock flips and residual stuck cells of one program, from the line jobs rules
#include <stdint.h>

#include "svdpi.h"

#include "lzf_codec.h"

// Verilator builds this file as C++
#ifdef __cplusplus
extern "C" {
#endif

static unsigned vec_bit(const svBitVecVal *vector, int index) {
  return (vector[index / 32] >> (index % 32)) & 1u;
}

static unsigned odd_of(unsigned level) { return (level >> 1) & 1u; }

static unsigned even_of(unsigned level) { return ((level >> 1) ^ level) & 1u; }

// Pad bits belong to no codeword and are not counted: odd bits of cells 275
// to 291, and at t=2 the even bits of cells 274 to 291
static int odd_counted(int cell) { return cell < LZF_ODD_N; }

static int even_counted(int cell, int fmt) { return cell < lzf_bch_n(fmt); }

// data: 512 user bits. stuck: bit i set for a stuck cell i. stuck_levels:
// level of stuck cell i at [2i+1:2i]. The first write is encoded with all
// flags clear, and every cell that is not stuck reaches its target. Subblock
// j is flipped when more of its off-target stuck cells have a wrong even bit
// than would have one with the subblock inverted. Ties (as many of each, at
// least one) come back in ties. The residual counts are taken against the
// line as finally encoded.
void lzf_flip_expect(const svBitVecVal *data, int fmt, const svBitVecVal *stuck,
                     const svBitVecVal *stuck_levels, int *flags, int *odd_bits,
                     int *even_bits, int *ties) {
  uint8_t bytes[LZF_LINE_BYTES];
  uint8_t target[LZF_CELLS];
  unsigned flip = 0;
  unsigned tie = 0;

  for (int k = 0; k < LZF_LINE_BYTES; k++) bytes[k] = (uint8_t)(data[k / 4] >> (8 * (k % 4)));
  lzf_encode(bytes, 0, fmt, target);

  // Flip decision per even subblock
  for (int j = 0; j < LZF_FLAGS; j++) {
    int wrong_now = 0;
    int wrong_flipped = 0;
    for (int cell = LZF_SUBBLOCK_CELLS * j; cell < LZF_SUBBLOCK_CELLS * (j + 1); cell++) {
      unsigned level;
      if (!vec_bit(stuck, cell)) continue;
      level = vec_bit(stuck_levels, 2 * cell) | (vec_bit(stuck_levels, 2 * cell + 1) << 1);
      if (level == target[cell]) continue;
      if (even_of(level) != even_of(target[cell])) wrong_now++;
      else wrong_flipped++;
    }
    if (wrong_now > wrong_flipped) flip |= 1u << j;
    else if (wrong_now > 0 && wrong_now == wrong_flipped) tie |= 1u << j;
  }

  // Second write with the flags
  if (flip) lzf_encode(bytes, (uint8_t)flip, fmt, target);

  *odd_bits = 0;
  *even_bits = 0;
  for (int cell = 0; cell < LZF_CELLS; cell++) {
    unsigned level;
    if (!vec_bit(stuck, cell)) continue;
    level = vec_bit(stuck_levels, 2 * cell) | (vec_bit(stuck_levels, 2 * cell + 1) << 1);
    if (odd_counted(cell) && odd_of(level) != odd_of(target[cell])) (*odd_bits)++;
    if (even_counted(cell, fmt) && even_of(level) != even_of(target[cell])) (*even_bits)++;
  }
  *flags = (int)flip;
  *ties = (int)tie;
}

#ifdef __cplusplus
}
#endif

// DPI bindings of the reference line codec
#include "svdpi.h"

#include "lzf_codec.h"

// Verilator builds this file as C++
#ifdef __cplusplus
extern "C" {
#endif

// Data bit 8k+b is bit b of byte k; levels[2i+1:2i] is the level of cell i
static unsigned vec_bit(const svBitVecVal *vector, int index) {
  return (vector[index / 32] >> (index % 32)) & 1u;
}

static void vec_clear(svBitVecVal *vector, int bits) {
  for (int word = 0; word < (bits + 31) / 32; word++) vector[word] = 0;
}

static void vec_set(svBitVecVal *vector, int index, unsigned value) {
  if (value & 1u) vector[index / 32] |= (svBitVecVal)1u << (index % 32);
}

void lzf_ref_encode(const svBitVecVal *data, const svBitVecVal *flags, svBit fmt,
                    svBitVecVal *levels) {
  uint8_t bytes[LZF_LINE_BYTES];
  uint8_t cells[LZF_CELLS];

  for (int k = 0; k < LZF_LINE_BYTES; k++) bytes[k] = (uint8_t)(data[k / 4] >> (8 * (k % 4)));
  lzf_encode(bytes, (uint8_t)(flags[0] & 0xffu), fmt & 1u, cells);

  vec_clear(levels, 2 * LZF_CELLS);
  for (int i = 0; i < LZF_CELLS; i++) {
    vec_set(levels, 2 * i, cells[i]);
    vec_set(levels, 2 * i + 1, cells[i] >> 1);
  }
}

void lzf_ref_decode(const svBitVecVal *levels, svBit region_fmt, svBitVecVal *data,
                    int *odd_status, int *even_status, int *even_bits, svBit *fmt,
                    svBitVecVal *flags) {
  uint8_t cells[LZF_CELLS];
  lzf_decode_result_t result;

  for (int i = 0; i < LZF_CELLS; i++)
    cells[i] = (uint8_t)(vec_bit(levels, 2 * i) | (vec_bit(levels, 2 * i + 1) << 1));
  lzf_decode(cells, region_fmt & 1u, &result);

  vec_clear(data, 8 * LZF_LINE_BYTES);
  for (int k = 0; k < LZF_LINE_BYTES; k++)
    data[k / 4] |= (svBitVecVal)result.data[k] << (8 * (k % 4));
  *odd_status = result.odd_status;
  *even_status = result.even_status;
  *even_bits = result.even_bits;
  *fmt = (svBit)(result.fmt & 1);
  flags[0] = result.flags;
}

#ifdef __cplusplus
}
#endif

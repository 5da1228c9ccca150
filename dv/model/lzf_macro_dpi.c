/* DPI layer of the macro model, one chandle per macro instance */
#include "svdpi.h"

#include <string.h>

#include "lzf_macro.h"

#ifdef __cplusplus
extern "C" {
#endif

#define LEVEL_WORDS ((2 * LZF_MACRO_CELLS + 31) / 32)

static void unpack_levels(const svBitVecVal *v, uint8_t *levels) {
  for (int i = 0; i < LZF_MACRO_CELLS; i++) levels[i] = (uint8_t)((v[(2 * i) / 32] >> ((2 * i) % 32)) & 3u);
}

static void pack_levels(const uint8_t *levels, svBitVecVal *v) {
  memset(v, 0, LEVEL_WORDS * sizeof(svBitVecVal));
  for (int i = 0; i < LZF_MACRO_CELLS; i++) v[(2 * i) / 32] |= (svBitVecVal)(levels[i] & 3u) << ((2 * i) % 32);
}

static void unpack_mask(const svBitVecVal *v, uint8_t *mask) {
  for (int i = 0; i < LZF_MACRO_CELLS; i++) mask[i] = (uint8_t)((v[i / 32] >> (i % 32)) & 1u);
}

void *lzf_macro_dpi_new(int seed) { return lzf_macro_new((uint32_t)seed); }

void *lzf_macro_dpi_new_rows(int seed, int rows) { return lzf_macro_new_rows((uint32_t)seed, rows); }

int lzf_macro_dpi_rows(void *h) { return lzf_macro_rows((lzf_macro *)h); }

void lzf_macro_dpi_cycle(void *h, long long cycle) { lzf_macro_set_cycle((lzf_macro *)h, (uint64_t)cycle); }

void lzf_macro_dpi_load_all(void *h, const svBitVecVal *levels) {
  uint8_t l[LZF_MACRO_CELLS];
  unpack_levels(levels, l);
  lzf_macro_load_all((lzf_macro *)h, l);
}

void lzf_macro_dpi_load_row(void *h, int row, const svBitVecVal *levels) {
  uint8_t l[LZF_MACRO_CELLS];
  unpack_levels(levels, l);
  lzf_macro_load_row((lzf_macro *)h, row, l);
}

void lzf_macro_dpi_sense(void *h, int row, int refs, svBitVecVal *levels) {
  uint8_t l[LZF_MACRO_CELLS];
  lzf_macro_sense((lzf_macro *)h, row, refs & 63, (refs >> 6) & 63, (refs >> 12) & 63, l);
  pack_levels(l, levels);
}

void lzf_macro_dpi_pulse(void *h, int row, int kind, const svBitVecVal *mask) {
  uint8_t m[LZF_MACRO_CELLS];
  unpack_mask(mask, m);
  lzf_macro_pulse((lzf_macro *)h, row, kind, m);
}

void lzf_macro_dpi_pulse_cut(void *h, int row, int kind, const svBitVecVal *mask) {
  uint8_t m[LZF_MACRO_CELLS];
  unpack_mask(mask, m);
  lzf_macro_pulse_cut((lzf_macro *)h, row, kind, m);
}

double lzf_macro_dpi_resistance(void *h, int row, int cell) { return lzf_macro_resistance((lzf_macro *)h, row, cell); }

void lzf_macro_dpi_set_stuck(void *h, int row, int cell, int level) { lzf_macro_set_stuck((lzf_macro *)h, row, cell, level); }

void lzf_macro_dpi_set_raw_ber(void *h, double p, int seed) { lzf_macro_set_raw_ber((lzf_macro *)h, p, (uint32_t)seed); }

void lzf_macro_dpi_set_age(void *h, int row, double seconds) { lzf_macro_set_age((lzf_macro *)h, row, seconds); }

void lzf_macro_dpi_advance(void *h, double seconds) { lzf_macro_advance((lzf_macro *)h, seconds); }

void lzf_macro_dpi_set_time_scale(void *h, double seconds_per_cycle) {
  lzf_macro_set_time_scale((lzf_macro *)h, seconds_per_cycle);
}

void lzf_macro_dpi_set_spread(void *h, int level, double sigma) { lzf_macro_set_spread((lzf_macro *)h, level, sigma); }

void lzf_macro_dpi_set_drift(void *h, double nu, double ratio, double t0) { lzf_macro_set_drift((lzf_macro *)h, nu, ratio, t0); }

void lzf_macro_dpi_set_overshoot(void *h, double p) { lzf_macro_set_overshoot((lzf_macro *)h, p); }

void lzf_macro_dpi_set_wear(void *h, int row, int cell, int count) {
  lzf_macro_set_wear((lzf_macro *)h, row, cell, (uint32_t)count);
}

int lzf_macro_dpi_pulses(void *h, int row, int cell) { return (int)lzf_macro_pulses((lzf_macro *)h, row, cell); }

int lzf_macro_dpi_program_count(void *h, int row, int cell) { return (int)lzf_macro_program_count((lzf_macro *)h, row, cell); }

int lzf_macro_dpi_flips(void *h, int row, int cell) { return lzf_macro_flips((lzf_macro *)h, row, cell); }

double lzf_macro_dpi_threshold(int code) { return lzf_macro_threshold(code); }

double lzf_macro_dpi_now(void *h) { return lzf_macro_now((lzf_macro *)h); }

#ifdef __cplusplus
}
#endif

/* Behavioural model of the two-bit MLC phase-change macro array */
#ifndef LZF_MACRO_H
#define LZF_MACRO_H

#include <stdint.h>

/* Rows of the one-bank macro, and of one bank of the two-bank macro */
#define LZF_MACRO_ROWS 32833
#define LZF_MACRO_BANK_ROWS 16417
#define LZF_MACRO_ROWS_MAX 65536
#define LZF_MACRO_CELLS 292
#define LZF_MACRO_LEVELS 4

/* Level codes as on the macro port (00 RESET, highest resistance) */
enum {
  LZF_LEVEL_RESET = 0,
  LZF_LEVEL_01 = 1,
  LZF_LEVEL_10 = 2,
  LZF_LEVEL_SET = 3
};

enum {
  LZF_PULSE_RESET = 0,
  LZF_PULSE_SET = 1,
  LZF_PULSE_PSET = 2
};

/* Stuck-SET drop of the RESET level, dR = a * N^b ohm */
#define LZF_DROP_A 151601.0
#define LZF_DROP_B 0.16036

#ifdef __cplusplus
extern "C" {
#endif

typedef struct lzf_macro lzf_macro;

/* Instance: lzf_macro_new has LZF_MACRO_ROWS rows; lzf_macro_new_rows takes 1 to
   LZF_MACRO_ROWS_MAX rows and returns NULL otherwise. Rows past the count read as level 00 and
   ignore pulses, loads and knobs. */
lzf_macro *lzf_macro_new(uint32_t seed);
lzf_macro *lzf_macro_new_rows(uint32_t seed, int rows);
int lzf_macro_rows(const lzf_macro *m);
void lzf_macro_free(lzf_macro *m);

/* Model time: cycles from the wrapper, seconds of retention from the testbench */
void lzf_macro_set_cycle(lzf_macro *m, uint64_t cycle);
void lzf_macro_set_time_scale(lzf_macro *m, double seconds_per_cycle);
void lzf_macro_advance(lzf_macro *m, double seconds);
double lzf_macro_now(const lzf_macro *m);
void lzf_macro_set_age(lzf_macro *m, int row, double seconds);

/* Physics knobs */
void lzf_macro_set_spread(lzf_macro *m, int level, double sigma_log10);
void lzf_macro_set_drift(lzf_macro *m, double nu, double nu_sigma_ratio, double t0_seconds);
void lzf_macro_set_overshoot(lzf_macro *m, double probability);
void lzf_macro_set_raw_ber(lzf_macro *m, double probability, uint32_t seed);
void lzf_macro_set_wear(lzf_macro *m, int row, int cell, uint32_t count);
void lzf_macro_set_stuck(lzf_macro *m, int row, int cell, int level);

/* Array access, levels[i] and mask[i] one byte per cell */
void lzf_macro_load_all(lzf_macro *m, const uint8_t *levels);
void lzf_macro_load_row(lzf_macro *m, int row, const uint8_t *levels);
void lzf_macro_sense(lzf_macro *m, int row, int r0, int r1, int r2, uint8_t *levels);
void lzf_macro_pulse(lzf_macro *m, int row, int kind, const uint8_t *mask);
void lzf_macro_pulse_cut(lzf_macro *m, int row, int kind, const uint8_t *mask);

/* Backdoor reads */
double lzf_macro_resistance(lzf_macro *m, int row, int cell);
uint32_t lzf_macro_pulses(lzf_macro *m, int row, int cell);
uint32_t lzf_macro_program_count(lzf_macro *m, int row, int cell);
int lzf_macro_flips(lzf_macro *m, int row, int cell);

/* Threshold of a 6-bit reference code, R(c) = 10^(3 + 4c/63) ohm */
double lzf_macro_threshold(int code);

/* Nominal resistance of a level */
double lzf_macro_nominal(int level);

#ifdef __cplusplus
}
#endif

#endif

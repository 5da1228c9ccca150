/* Behavioural model of the two-bit MLC phase-change macro array */
#include "lzf_macro.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

typedef struct {
  float log_r[LZF_MACRO_CELLS];
  float nu[LZF_MACRO_CELLS];
  double prog_time[LZF_MACRO_CELLS];
  uint32_t prog_count[LZF_MACRO_CELLS];
  uint32_t pulses[LZF_MACRO_CELLS];
  uint8_t state[LZF_MACRO_CELLS];
  int8_t stuck[LZF_MACRO_CELLS];
  uint8_t flip[LZF_MACRO_CELLS];
  uint32_t loads;
} lzf_row;

struct lzf_macro {
  lzf_row **rows;
  int row_count;
  uint64_t rng[4];
  uint32_t seed;

  /* time */
  uint64_t cycle;
  double seconds_per_cycle;
  double advanced;

  /* physics */
  double sigma[LZF_MACRO_LEVELS];
  double nu;
  double nu_ratio;
  double t0;
  double overshoot;
  double ber;
  uint32_t ber_seed;

  /* pattern of rows not yet built */
  uint8_t default_levels[LZF_MACRO_CELLS];
  double default_prog_time;
  uint32_t default_wear;
  double default_ber;
  uint32_t default_ber_seed;
  double default_nu_ratio;
  uint32_t generation;
};

static const double nominal_ohm[LZF_MACRO_LEVELS] = {2300e3, 46e3, 15e3, 10e3};

/* Random numbers */
static uint64_t splitmix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static uint64_t hash5(uint64_t a, uint64_t b, uint64_t c, uint64_t d, uint64_t e) {
  uint64_t h = splitmix(a);
  h = splitmix(h ^ b);
  h = splitmix(h ^ c);
  h = splitmix(h ^ d);
  return splitmix(h ^ e);
}

static double unit_open(uint64_t x) { return ((double)(x >> 11) + 0.5) * (1.0 / 9007199254740992.0); }

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t next_u64(lzf_macro *m) {
  uint64_t *s = m->rng;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static double gauss_from(double u1, double u2) {
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

static double next_gauss(lzf_macro *m) { return gauss_from(unit_open(next_u64(m)), unit_open(next_u64(m))); }

static double draw_nu(double nu, double ratio, double z) {
  double v = nu * (1.0 + ratio * z);
  return v < 0.0 ? 0.0 : v;
}

/* Instance */
lzf_macro *lzf_macro_new_rows(uint32_t seed, int rows) {
  if (rows < 1 || rows > LZF_MACRO_ROWS_MAX) return NULL;
  lzf_macro *m = (lzf_macro *)calloc(1, sizeof(*m));
  if (!m) return NULL;
  m->rows = (lzf_row **)calloc((size_t)rows, sizeof(*m->rows));
  if (!m->rows) {
    free(m);
    return NULL;
  }
  m->row_count = rows;
  m->seed = seed;
  uint64_t x = seed;
  for (int i = 0; i < 4; i++) {
    x = splitmix(x);
    m->rng[i] = x;
  }
  m->sigma[LZF_LEVEL_RESET] = 0.17;
  m->sigma[LZF_LEVEL_01] = 0.05;
  m->sigma[LZF_LEVEL_10] = 0.008;
  m->sigma[LZF_LEVEL_SET] = 0.004;
  m->nu = 0.11;
  m->nu_ratio = 0.4;
  m->t0 = 1.0;
  m->overshoot = 1e-3;

  /* Encoded all-zero line at t=2: check bits of zero data are zero, pads (275..291) read SET */
  uint8_t zero_line[LZF_MACRO_CELLS];
  for (int i = 0; i < LZF_MACRO_CELLS; i++) zero_line[i] = i < 275 ? LZF_LEVEL_RESET : LZF_LEVEL_SET;
  lzf_macro_load_all(m, zero_line);
  return m;
}

lzf_macro *lzf_macro_new(uint32_t seed) { return lzf_macro_new_rows(seed, LZF_MACRO_ROWS); }

int lzf_macro_rows(const lzf_macro *m) { return m->row_count; }

void lzf_macro_free(lzf_macro *m) {
  if (!m) return;
  for (int r = 0; r < m->row_count; r++) free(m->rows[r]);
  free(m->rows);
  free(m);
}

/* Time */
double lzf_macro_now(const lzf_macro *m) { return (double)m->cycle * m->seconds_per_cycle + m->advanced; }

void lzf_macro_set_cycle(lzf_macro *m, uint64_t cycle) { m->cycle = cycle; }

void lzf_macro_set_time_scale(lzf_macro *m, double seconds_per_cycle) {
  /* keep the present model time continuous across a change of scale */
  double now = lzf_macro_now(m);
  m->seconds_per_cycle = seconds_per_cycle;
  m->advanced = now - (double)m->cycle * seconds_per_cycle;
}

void lzf_macro_advance(lzf_macro *m, double seconds) { m->advanced += seconds; }

/* Row storage */
static int row_ok(const lzf_macro *m, int row) { return row >= 0 && row < m->row_count; }
static int cell_ok(int cell) { return cell >= 0 && cell < LZF_MACRO_CELLS; }

static void draw_flips(lzf_macro *m, lzf_row *r, int row, double p, uint32_t seed) {
  for (int i = 0; i < LZF_MACRO_CELLS; i++) {
    uint8_t f = 0;
    if (p > 0.0) {
      if (unit_open(hash5(seed, m->generation, (uint64_t)row, r->loads, 2u * i + 1u)) < p) f |= 2;
      if (unit_open(hash5(seed, m->generation, (uint64_t)row, r->loads, 2u * i)) < p) f |= 1;
    }
    r->flip[i] = f;
  }
}

static void load_cells(lzf_macro *m, lzf_row *r, int row, const uint8_t *levels, double now, double ratio) {
  for (int i = 0; i < LZF_MACRO_CELLS; i++) {
    uint8_t lvl = levels[i] & 3;
    r->state[i] = lvl;
    r->log_r[i] = (float)log10(nominal_ohm[lvl]);
    r->prog_time[i] = now;
    double z = 0.0;
    if (ratio > 0.0) {
      uint64_t salt = 0x6e75ULL << 32;
      double u1 = unit_open(hash5(m->seed, m->generation, (uint64_t)row, r->loads, salt | (2u * i)));
      double u2 = unit_open(hash5(m->seed, m->generation, (uint64_t)row, r->loads, salt | (2u * i + 1u)));
      z = gauss_from(u1, u2);
    }
    r->nu[i] = (float)draw_nu(m->nu, ratio, z);
  }
}

/* Rows untouched since load_all are built here on first access. Their random draws come from a
 * hash of the seed, the row and its load count, so the result does not depend on access order.
 */
static lzf_row *new_row(lzf_macro *m, int row) {
  lzf_row *r = (lzf_row *)calloc(1, sizeof(*r));
  if (!r) abort();
  for (int i = 0; i < LZF_MACRO_CELLS; i++) {
    r->stuck[i] = -1;
    r->prog_count[i] = m->default_wear;
  }
  m->rows[row] = r;
  return r;
}

static lzf_row *get_row(lzf_macro *m, int row) {
  lzf_row *r = m->rows[row];
  if (r) return r;
  r = new_row(m, row);
  load_cells(m, r, row, m->default_levels, m->default_prog_time, m->default_nu_ratio);
  draw_flips(m, r, row, m->default_ber, m->default_ber_seed);
  return r;
}

/* Loads */
void lzf_macro_load_all(lzf_macro *m, const uint8_t *levels) {
  for (int r = 0; r < m->row_count; r++) {
    free(m->rows[r]);
    m->rows[r] = NULL;
  }
  m->generation++;
  for (int i = 0; i < LZF_MACRO_CELLS; i++) m->default_levels[i] = levels[i] & 3;
  m->default_prog_time = lzf_macro_now(m);
  m->default_wear = 0;
  m->default_ber = m->ber;
  m->default_ber_seed = m->ber_seed;
  m->default_nu_ratio = m->nu_ratio;
}

void lzf_macro_load_row(lzf_macro *m, int row, const uint8_t *levels) {
  if (!row_ok(m, row)) return;
  /* the default contents would be overwritten at once, so a new row skips them */
  lzf_row *r = m->rows[row] ? m->rows[row] : new_row(m, row);
  r->loads++;
  load_cells(m, r, row, levels, lzf_macro_now(m), m->nu_ratio);
  draw_flips(m, r, row, m->ber, m->ber_seed);
}

/* Physics knobs */
void lzf_macro_set_spread(lzf_macro *m, int level, double sigma_log10) {
  if (level >= 0 && level < LZF_MACRO_LEVELS) m->sigma[level] = sigma_log10;
}

void lzf_macro_set_drift(lzf_macro *m, double nu, double nu_sigma_ratio, double t0_seconds) {
  m->nu = nu;
  m->nu_ratio = nu_sigma_ratio;
  m->t0 = t0_seconds > 0.0 ? t0_seconds : 1.0;
}

void lzf_macro_set_overshoot(lzf_macro *m, double probability) { m->overshoot = probability; }

void lzf_macro_set_raw_ber(lzf_macro *m, double probability, uint32_t seed) {
  m->ber = probability;
  m->ber_seed = seed;
}

void lzf_macro_set_age(lzf_macro *m, int row, double seconds) {
  double t = lzf_macro_now(m) - seconds;
  if (row < 0) {
    m->default_prog_time = t;
    for (int k = 0; k < m->row_count; k++) {
      lzf_row *r = m->rows[k];
      if (r)
        for (int i = 0; i < LZF_MACRO_CELLS; i++) r->prog_time[i] = t;
    }
    return;
  }
  if (!row_ok(m, row)) return;
  lzf_row *r = get_row(m, row);
  for (int i = 0; i < LZF_MACRO_CELLS; i++) r->prog_time[i] = t;
}

void lzf_macro_set_wear(lzf_macro *m, int row, int cell, uint32_t count) {
  if (row < 0) {
    m->default_wear = count;
    for (int k = 0; k < m->row_count; k++) {
      lzf_row *r = m->rows[k];
      if (r)
        for (int i = 0; i < LZF_MACRO_CELLS; i++) r->prog_count[i] = count;
    }
    return;
  }
  if (!row_ok(m, row)) return;
  lzf_row *r = get_row(m, row);
  for (int i = 0; i < LZF_MACRO_CELLS; i++)
    if (cell < 0 || cell == i) r->prog_count[i] = count;
}

void lzf_macro_set_stuck(lzf_macro *m, int row, int cell, int level) {
  if (!row_ok(m, row) || !cell_ok(cell)) return;
  lzf_row *r = get_row(m, row);
  r->stuck[cell] = (level >= 0 && level < LZF_MACRO_LEVELS) ? (int8_t)level : -1;
}

/* Resistance of one cell at the present model time */
double lzf_macro_nominal(int level) { return nominal_ohm[level & 3]; }

double lzf_macro_threshold(int code) { return pow(10.0, 3.0 + 4.0 * (double)(code & 63) / 63.0); }

static double cell_resistance(const lzf_macro *m, const lzf_row *r, int i) {
  if (r->stuck[i] >= 0) return nominal_ohm[r->stuck[i]];
  double ohm = pow(10.0, (double)r->log_r[i]);
  if (r->state[i] != LZF_LEVEL_SET) {
    double age = lzf_macro_now(m) - r->prog_time[i];
    if (age > m->t0) ohm *= pow(age / m->t0, (double)r->nu[i]);
  }
  return ohm;
}

double lzf_macro_resistance(lzf_macro *m, int row, int cell) {
  if (!row_ok(m, row) || !cell_ok(cell)) return 0.0;
  return cell_resistance(m, get_row(m, row), cell);
}

/* Sense */
void lzf_macro_sense(lzf_macro *m, int row, int r0, int r1, int r2, uint8_t *levels) {
  if (!row_ok(m, row)) {
    memset(levels, 0, LZF_MACRO_CELLS);
    return;
  }
  lzf_row *r = get_row(m, row);
  double th0 = lzf_macro_threshold(r0);
  double th1 = lzf_macro_threshold(r1);
  double th2 = lzf_macro_threshold(r2);
  for (int i = 0; i < LZF_MACRO_CELLS; i++) {
    double ohm = cell_resistance(m, r, i);
    uint8_t lvl;
    if (ohm < th0)
      lvl = LZF_LEVEL_SET;
    else if (ohm < th1)
      lvl = LZF_LEVEL_10;
    else if (ohm < th2)
      lvl = LZF_LEVEL_01;
    else
      lvl = LZF_LEVEL_RESET;

    /* persistent raw errors act on the Gray-mapped bits */
    uint8_t odd = (lvl >> 1) ^ ((r->flip[i] >> 1) & 1);
    uint8_t even = ((lvl >> 1) ^ (lvl & 1)) ^ (r->flip[i] & 1);
    levels[i] = (uint8_t)((odd << 1) | (odd ^ even));
  }
}

/* Pulse */
static double draw_log_r(lzf_macro *m, int level) {
  return log10(nominal_ohm[level]) + m->sigma[level] * next_gauss(m);
}

static void apply_pulse(lzf_macro *m, int row, int kind, const uint8_t *mask, int cut_short) {
  if (!row_ok(m, row) || kind < LZF_PULSE_RESET || kind > LZF_PULSE_PSET) return;
  lzf_row *r = get_row(m, row);
  double now = lzf_macro_now(m);
  for (int i = 0; i < LZF_MACRO_CELLS; i++) {
    if (!mask[i]) continue;
    r->pulses[i]++;
    if (r->stuck[i] >= 0) continue;
    if (cut_short && (next_u64(m) >> 63)) continue;

    double log_r;
    if (kind == LZF_PULSE_RESET) {
      if (r->prog_count[i] != UINT32_MAX) r->prog_count[i]++;
      double ohm = pow(10.0, draw_log_r(m, LZF_LEVEL_RESET));
      ohm -= LZF_DROP_A * pow((double)r->prog_count[i], LZF_DROP_B);
      /* a fully worn cell does not fall below the crystalline level */
      if (ohm < nominal_ohm[LZF_LEVEL_SET]) ohm = nominal_ohm[LZF_LEVEL_SET];
      r->state[i] = LZF_LEVEL_RESET;
      log_r = log10(ohm);
    } else if (kind == LZF_PULSE_SET) {
      r->state[i] = LZF_LEVEL_SET;
      log_r = draw_log_r(m, LZF_LEVEL_SET);
    } else {
      if (r->state[i] == LZF_LEVEL_SET) continue;
      int next = r->state[i] + 1;
      if (next < LZF_LEVEL_SET && unit_open(next_u64(m)) < m->overshoot) next++;
      r->state[i] = (uint8_t)next;
      log_r = draw_log_r(m, next);
    }
    r->log_r[i] = (float)log_r;
    r->nu[i] = (float)draw_nu(m->nu, m->nu_ratio, m->nu_ratio > 0.0 ? next_gauss(m) : 0.0);
    r->prog_time[i] = now;
  }
}

void lzf_macro_pulse(lzf_macro *m, int row, int kind, const uint8_t *mask) { apply_pulse(m, row, kind, mask, 0); }

/* A pulse cut short by a reset takes full effect on a random half of its cells */
void lzf_macro_pulse_cut(lzf_macro *m, int row, int kind, const uint8_t *mask) { apply_pulse(m, row, kind, mask, 1); }

/* Counters */
uint32_t lzf_macro_pulses(lzf_macro *m, int row, int cell) {
  if (!row_ok(m, row) || !cell_ok(cell)) return 0;
  return get_row(m, row)->pulses[cell];
}

uint32_t lzf_macro_program_count(lzf_macro *m, int row, int cell) {
  if (!row_ok(m, row) || !cell_ok(cell)) return 0;
  return get_row(m, row)->prog_count[cell];
}

int lzf_macro_flips(lzf_macro *m, int row, int cell) {
  if (!row_ok(m, row) || !cell_ok(cell)) return 0;
  return get_row(m, row)->flip[cell];
}

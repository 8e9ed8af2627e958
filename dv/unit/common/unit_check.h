/* =============================================================================
 * unit_check.h
 * Helpers and covariance generator shared by unit checkers
 * ============================================================================= */

#ifndef UNIT_CHECK_H
#define UNIT_CHECK_H

#include <math.h>
#include <stdint.h>

#define MAXN 64

/* Everything here is static, so every checker keeps its own random state */

/* =============================================================================
 * Fixed-point helpers
 * ============================================================================= */

typedef struct {
  int64_t re;
  int64_t im;
} cint_t;

static inline int64_t clamp64(int64_t x, int64_t lo, int64_t hi)
{
  return (x < lo) ? lo : ((x > hi) ? hi : x);
}

static inline int64_t sat18(int64_t x)
{
  return clamp64(x, -131072, 131071);
}

static inline int msb64(int64_t x)
{
  int p = 0;
  while (p < 62 && (x >> (p + 1)) != 0) {
    p++;
  }
  return p;
}

/* =============================================================================
 * Random numbers
 * ============================================================================= */

static uint64_t rng_state;

static inline double uniform(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return ((rng_state >> 11) + 0.5) / 9007199254740992.0;
}

static inline double gauss(void)
{
  return sqrt(-2.0 * log(uniform())) * cos(6.283185307179586 * uniform());
}

/* =============================================================================
 * Covariance generator
 * ============================================================================= */

typedef double matrix_t[MAXN][MAXN];

/* R = noise I + sum over interferers of power g g^H, each g of unit
 * entries, with the later interferers leaning on the first by corr */
static inline void interference(int n, double noise, int count, double power_db_max, double corr,
                                matrix_t rr, matrix_t ri)
{
  double gr[8][MAXN];
  double gi[8][MAXN];
  double power[8];
  for (int k = 0; k < count; k++) {
    power[k] = noise * pow(10.0, uniform() * power_db_max / 10.0);
    for (int r = 0; r < n; r++) {
      gr[k][r] = gauss() * 0.7071067811865476;
      gi[k][r] = gauss() * 0.7071067811865476;
      if (k > 0) {
        gr[k][r] = corr * gr[0][r] + sqrt(1.0 - corr * corr) * gr[k][r];
        gi[k][r] = corr * gi[0][r] + sqrt(1.0 - corr * corr) * gi[k][r];
      }
    }
  }
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      double sr = (i == j) ? noise : 0.0;
      double si = 0.0;
      for (int k = 0; k < count; k++) {
        sr += power[k] * (gr[k][i] * gr[k][j] + gi[k][i] * gi[k][j]);
        si += power[k] * (gi[k][i] * gr[k][j] - gr[k][i] * gi[k][j]);
      }
      rr[i][j] = sr;
      ri[i][j] = (i == j) ? 0.0 : si;
    }
  }
}

#endif

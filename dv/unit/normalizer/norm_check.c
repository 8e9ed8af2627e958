/* =============================================================================
 * norm_check.c
 * Bit-true precoder normalizer reference for the unit testbench
 * ============================================================================= */

#include <math.h>
#include <stdint.h>

#include "../../model/mtn_lut.h"

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Operators of the arithmetic documents
 * ============================================================================= */

/* Arithmetic shifts of negative values are floor divisions here, as in the
 * documents, so they go through these helpers */
static int64_t shr(int64_t x, int s)
{
  return (x < 0) ? -((-x - 1) >> s) - 1 : x >> s;
}

static int64_t rnd(int64_t x, int s)
{
  if (s >= 1) {
    return shr(x + ((int64_t)1 << (s - 1)), s);
  }
  return x * ((int64_t)1 << -s);
}

static int64_t clamp(int64_t x, int64_t lo, int64_t hi)
{
  return x < lo ? lo : (x > hi ? hi : x);
}

static int msb(uint64_t x)
{
  int p = -1;
  while (x != 0) {
    p++;
    x >>= 1;
  }
  return p;
}

/* nrm(x) for x > 0: mantissa in [2^17, 2^18) and exponent */
static void nrm(uint64_t x, int64_t *m, int *e)
{
  int p = msb(x);
  *m = (p >= 17) ? (int64_t)(x >> (p - 17)) : (int64_t)(x << (17 - p));
  *e = p - 17;
}

/* SINR and Demapper Arithmetic, section 3 */
static int64_t recip(int64_t xm)
{
  int64_t y0 = mtn_recip_seed[(xm >> 9) - 256];
  int64_t t  = rnd(xm * y0, 17);
  int64_t d  = ((int64_t)1 << 18) - t;
  return rnd(y0 * d, 17);
}

/* Cholesky Array Arithmetic, section 5, inverse square root only */
static int64_t rsqrt(int64_t s, int *k)
{
  int     p  = msb((uint64_t)s);
  int64_t y;
  int64_t r0;
  int64_t t1;
  int64_t t2;
  int64_t e;
  *k = (p - 16) / 2;
  y  = s >> (2 * *k);
  r0 = mtn_rsqrt_seed[(y >> 9) - 128];
  t1 = rnd(r0 * r0, 17);
  t2 = rnd(y * t1, 16);
  e  = clamp(((int64_t)1 << 17) - t2, -((int64_t)1 << 17), ((int64_t)1 << 17) - 1);
  return clamp(r0 + rnd(r0 * e, 18), 0, ((int64_t)1 << 18) - 1);
}

/* =============================================================================
 * Group scale (Precoder Normalizer Arithmetic, sections 4 and 6)
 * ============================================================================= */

static void group_scale(uint64_t f, uint32_t t, int failed, int *mant, int *shift, int *root_mant)
{
  int64_t tm;
  int64_t r;
  int64_t fm;
  int64_t z;
  int64_t s;
  int64_t rr;
  int     te;
  int     fe;
  int     d;
  int     h;
  int     k;

  *mant      = 0;
  *shift     = 0;
  *root_mant = 0;
  if (failed || f == 0 || t == 0) {
    return;
  }
  nrm(t, &tm, &te);
  r = recip(tm);
  nrm(f, &fm, &fe);
  z  = fm * r;
  d  = fe - te - 34;
  s  = (d & 1) ? z * 2 : z;
  h  = (d - (d & 1)) / 2;
  rr = rsqrt(s, &k);
  *root_mant = (int)rr;
  *mant      = (int)(rr > 131071 ? 131071 : rr);
  *shift     = 12 + k + h;
}

/* Scale and report words of one group. f is the sum of the layer norms. */
void nc_group(int f_high, int f_low, int target, int failed, int layer_exp,
              int *beta_mant, int *beta_shift, int *failed_out, int *beta_word, int *power_word)
{
  uint64_t f = ((uint64_t)(uint32_t)f_high << 32) | (uint32_t)f_low;
  int      root;
  int      fs;
  uint64_t pm;

  group_scale(f, (uint32_t)target, failed, beta_mant, beta_shift, &root);
  *failed_out = failed || f == 0;
  *beta_word  = (int)((uint32_t)*beta_mant | ((uint32_t)(layer_exp & 0x7F) << 17) |
                      ((uint32_t)(*beta_shift & 0xFF) << 24));
  fs = (f == 0) ? 0 : msb(f) - 26;
  if (fs < 0) {
    fs = 0;
  }
  pm          = f >> fs;
  *power_word = (int)((uint32_t)pm | ((uint32_t)fs << 27));
}

/* Erased-layer mask of report bytes 4-5 (Precoder Normalizer Arithmetic,
 * section 7). Bit m of zero_norms is set when w_norm_m is zero, and failed
 * is the report's failed bit. */
int nc_erased_mask(int failed, int layers, int zero_norms)
{
  int mask = 0;

  for (int m = 0; m < layers && m < 16; m++) {
    if (failed || ((zero_norms >> m) & 1)) {
      mask |= 1 << m;
    }
  }
  return mask;
}

/* =============================================================================
 * Antenna sample (Precoder Normalizer Arithmetic, section 5)
 * ============================================================================= */

int nc_sample(long long acc, int beta_mant, int beta_shift)
{
  int64_t v = clamp(rnd(acc, beta_shift), -((int64_t)1 << 26) + 1, ((int64_t)1 << 26) - 1);
  return (int)clamp(rnd(v * beta_mant, 27), -32767, 32767);
}

/* =============================================================================
 * Beta against double precision (Precoder Normalizer Arithmetic, section 8)
 * ============================================================================= */

static uint64_t rng_state = 0x9e3779b97f4a7c15ULL;

static uint64_t rng_next(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

/* Largest relative error of beta over random F and T, log-uniform and
 * uniform, plus the ends of both ranges. Also counts mantissas outside
 * [2^16 - 2, 2^17], which the saturation argument of the Precoder Normalizer
 * Arithmetic, section 5, needs. */
double nc_beta_error(int seed, int count, int *range_faults)
{
  double   worst = 0.0;
  uint64_t ends_f[] = {1, 2, 3, 131071, 131072, 1ULL << 33, (1ULL << 44) - 1, 1ULL << 43};
  uint32_t ends_t[] = {1, 2, 3, 12345, 1U << 31, 0xFFFFFFFFU};
  int      total = count + 48;

  rng_state     = 0x9e3779b97f4a7c15ULL ^ (uint64_t)(uint32_t)seed;
  *range_faults = 0;
  for (int i = 0; i < total; i++) {
    uint64_t f;
    uint32_t t;
    int      mant;
    int      shift;
    int      root;
    double   value;
    double   exact;
    double   error;

    /* One draw per statement, so the order of the draws is fixed */
    if (i < 48) {
      f = ends_f[i / 6];
      t = ends_t[i % 6];
    } else if (i & 1) {
      f = (rng_next() >> 20) | 1;
      t = (uint32_t)(rng_next() >> 32) | 1;
    } else {
      uint64_t top_f = rng_next() % 44;
      uint64_t low_f = rng_next() >> 20;
      uint64_t cut_f = rng_next() % 44;
      uint64_t top_t = rng_next() % 32;
      uint64_t low_t = rng_next() >> 32;
      uint64_t cut_t = rng_next() % 32;
      f = (1ULL << top_f) | (low_f >> cut_f);
      t = (uint32_t)((1ULL << top_t) | (low_t >> cut_t));
    }
    if (f >= (1ULL << 44)) {
      f = (1ULL << 44) - 1;
    }
    group_scale(f, t, 0, &mant, &shift, &root);
    if (root < 65534 || root > 131072) {
      (*range_faults)++;
    }
    value = ldexp((double)mant, -shift - 27 + 14);
    exact = sqrt((double)t / (double)f);
    error = fabs(value / exact - 1.0);
    if (error > worst) {
      worst = error;
    }
  }
  return worst;
}

#ifdef __cplusplus
}
#endif

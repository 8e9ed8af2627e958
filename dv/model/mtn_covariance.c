/* =============================================================================
 * mtn_covariance.c
 * Bit-true covariance factor and L^-1 of a span
 * ============================================================================= */

#include <math.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"
#include "mtn_lut.h"

#define LIMIT17         ((int64_t)1 << 17)
#define LIMIT23         ((int64_t)1 << 23)
#define LIMIT30         ((int64_t)1 << 30)
#define UNDERFLOW_LIMIT ((int64_t)1 << 32)
#define ROOT_SHIFT      12

/* ---------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */

static int64_t sat18(int64_t value)
{
  return mtn_clamp(value, -LIMIT17, LIMIT17 - 1);
}

static int64_t sym24(int64_t value)
{
  return mtn_clamp(value, -LIMIT23 + 1, LIMIT23 - 1);
}

/* Working L^-1 numerator: a part outside 31 bits saturates the attempt */
static int64_t working(int64_t value, int *saturated)
{
  if (value < -LIMIT30 || value > LIMIT30 - 1) {
    *saturated = 1;
    return mtn_clamp(value, -LIMIT30, LIMIT30 - 1);
  }
  return value;
}

static int64_t absolute(int64_t value)
{
  return value < 0 ? -value : value;
}

/* Inverse root of the Cholesky array: 1 / sqrt(S 2^-32) ~= rr 2^(8 - k - 17) */
static int64_t inverse_root(int64_t pivot, int *shift)
{
  int k = (mtn_msb((uint64_t)pivot) - 16) / 2;
  int64_t y = pivot >> (2 * k);
  int64_t r0 = mtn_rsqrt_seed[(y >> 9) - 128];
  int64_t t1 = mtn_rnd(r0 * r0, 17);
  int64_t t2 = mtn_rnd(y * t1, 16);
  int64_t e = mtn_clamp(LIMIT17 - t2, -LIMIT17, LIMIT17 - 1);

  *shift = k;
  return mtn_clamp(r0 + mtn_rnd(r0 * e, 18), 0, 2 * LIMIT17 - 1);
}

/* ---------------------------------------------------------------------------
 * Normalization and attempt scale
 * ------------------------------------------------------------------------- */

typedef struct {
  int       N;
  int       p;
  int       o;
  int       e_r;
  int       saturated;
  int64_t   largest;
  mtn_c64_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
} normalized_t;

static void normalize(const mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS], int N,
                      int e_r, normalized_t *cov)
{
  int64_t top = 0;
  int n, k;

  for (n = 0; n < N; n++)
    if (n == 0 || words[n][n].re > top)
      top = words[n][n].re;
  cov->N = N;
  cov->e_r = e_r;
  cov->p = top > 0 ? mtn_msb((uint64_t)top) : 0;
  cov->o = (e_r + cov->p) & 1;
  cov->largest = 0;
  cov->saturated = 0;
  for (n = 0; n < N; n++) {
    for (k = 0; k <= n; k++) {
      int64_t re = (int64_t)words[n][k].re * ((int64_t)1 << (16 - cov->p));
      int64_t im = k == n ? 0 : (int64_t)words[n][k].im * ((int64_t)1 << (16 - cov->p));
      cov->r[n][k].re = sat18(re);
      cov->r[n][k].im = sat18(im);
      if (cov->r[n][k].re != re || cov->r[n][k].im != im)
        cov->saturated = 1;
      cov->r[k][n].re = cov->r[n][k].re;
      cov->r[k][n].im = -cov->r[n][k].im;
    }
    if (n == 0 || cov->r[n][n].re > cov->largest)
      cov->largest = cov->r[n][n].re;
  }
}

static int attempt_shift(const normalized_t *cov, int64_t load)
{
  int64_t loaded = (cov->largest + load) * ((int64_t)1 << cov->o);

  if (loaded < ((int64_t)1 << 18))
    return 0;
  return (mtn_msb((uint64_t)loaded) - 16) / 2;
}

int64_t mtn_cov_load(const mtn_job_t *job, int attempt)
{
  return attempt ? (int64_t)job->cov_load_step << (4 * attempt) : 0;
}

/* ---------------------------------------------------------------------------
 * One attempt
 * ------------------------------------------------------------------------- */

static mtn_c64_t l[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
static mtn_c64_t x[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
static int       column_shift[MTN_MAX_ANTENNAS];

/* Returns N when every pivot passes, else the step whose pivot underflowed.
 * After a working saturation the numerators are held at their range, so
 * the later values of the attempt stay bounded. The span then fails and
 * they are never used. */
static int factor_attempt(const normalized_t *cov, int64_t load, int t, int *saturated)
{
  int g = 28 + cov->o - 2 * t;
  int N = cov->N;
  int c, i, j, k;

  memset(l, 0, sizeof(l));
  memset(x, 0, sizeof(x));
  *saturated = 0;
  for (c = 0; c < N; c++) {
    int64_t pivot = (cov->r[c][c].re + load) * ((int64_t)1 << g);
    int64_t rr;
    int kc;

    for (k = 0; k < c; k++)
      pivot -= l[c][k].re * l[c][k].re + l[c][k].im * l[c][k].im;
    if (pivot <= UNDERFLOW_LIMIT)
      return c;
    rr = inverse_root(pivot >> ROOT_SHIFT, &kc);
    column_shift[c] = kc;

    /* Column c of L */
    for (i = c + 1; i < N; i++) {
      int64_t c_re = cov->r[i][c].re * ((int64_t)1 << g);
      int64_t c_im = cov->r[i][c].im * ((int64_t)1 << g);
      int64_t m_re, m_im;

      for (k = 0; k < c; k++) {
        c_re -= l[i][k].re * l[c][k].re + l[i][k].im * l[c][k].im;
        c_im -= l[i][k].im * l[c][k].re - l[i][k].re * l[c][k].im;
      }
      m_re = sym24(mtn_rnd(c_re, 15 + kc));
      m_im = sym24(mtn_rnd(c_im, 15 + kc));
      l[i][c].re = sym24(mtn_rnd(m_re * rr, 16));
      l[i][c].im = sym24(mtn_rnd(m_im * rr, 16));
    }

    /* Row c of L^-1 */
    x[c][c].re = mtn_rnd(rr, 1);
    x[c][c].im = 0;
    for (j = 0; j < c; j++) {
      int64_t t_re = 0, t_im = 0, n_re, n_im;

      for (k = j; k < c; k++) {
        t_re -= l[c][k].re * x[k][j].re - l[c][k].im * x[k][j].im;
        t_im -= l[c][k].re * x[k][j].im + l[c][k].im * x[k][j].re;
      }
      n_re = working(mtn_rnd(t_re, 15 + kc), saturated);
      n_im = working(mtn_rnd(t_im, 15 + kc), saturated);
      x[c][j].re = mtn_rnd(n_re * rr, 16);
      x[c][j].im = mtn_rnd(n_im * rr, 16);
    }
  }
  return N;
}

/* ---------------------------------------------------------------------------
 * Span
 * ------------------------------------------------------------------------- */

static void factor_span(const mtn_job_t *job, const normalized_t *cov, mtn_cov_factor_t *factor)
{
  int N = cov->N;
  int attempt, j, m;

  memset(factor, 0, sizeof(*factor));
  for (attempt = 0; attempt < 3; attempt++) {
    int64_t load = mtn_cov_load(job, attempt);
    int t = attempt_shift(cov, load);
    int saturated;
    int step = factor_attempt(cov, load, t, &saturated);
    int v, top = 0;

    factor->steps[attempt] = step;
    factor->retries = attempt;
    if (step < N)
      continue;

    /* Saturated attempt that passed its pivots: the span fails */
    if (cov->saturated || saturated) {
      factor->saturated = (cov->saturated ? MTN_COV_INPUT_SATURATION : 0) |
                          (saturated ? MTN_COV_WORKING_SATURATION : 0);
      factor->failed = 1;
      factor->exponent = 0;
      return;
    }

    /* One exponent for the whole of L^-1, each column's position raised
     * where rounding its largest part to 17 bits carries */
    for (j = 0; j < N; j++) {
      int64_t largest = 0;
      int position;
      for (m = j; m < N; m++) {
        int64_t part = absolute(x[m][j].re) > absolute(x[m][j].im) ? absolute(x[m][j].re)
                                                                     : absolute(x[m][j].im);
        if (part > largest)
          largest = part;
      }
      position = mtn_msb((uint64_t)largest);
      if (mtn_rnd(largest, position - 16) == LIMIT17)
        position++;
      if (j == 0 || position - column_shift[j] > top)
        top = position - column_shift[j];
    }
    for (j = 0; j < N; j++) {
      int shift = top - 16 + column_shift[j];
      for (m = j; m < N; m++) {
        factor->linv[m][j].re = (int32_t)mtn_rnd(x[m][j].re, shift);
        factor->linv[m][j].im = (int32_t)mtn_rnd(x[m][j].im, shift);
      }
    }
    v = (cov->e_r + cov->p - cov->o) / 2 + t;
    factor->exponent = top - 24 - v;
    return;
  }
  factor->failed = 1;
  factor->retries = 2;
  factor->exponent = 0;
}

/* A job reads every span's covariance for each of its groups, so the last
 * factor is kept and reused while the words and the load step are those
 * it was formed from. */
const mtn_cov_factor_t *mtn_fixed_covariance(const mtn_job_t *job, int span)
{
  static mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  static mtn_c32_t kept_words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  static normalized_t cov;
  static mtn_cov_factor_t factor;
  static int kept_n = -1, kept_e_r;
  static uint32_t kept_load;
  int e_r = mtn_job_read_cov(job, span, words);

  if (kept_n == job->N && kept_e_r == e_r && kept_load == job->cov_load_step &&
      !memcmp(words, kept_words, sizeof(words)))
    return &factor;
  normalize(words, job->N, e_r, &cov);
  factor_span(job, &cov, &factor);
  memcpy(kept_words, words, sizeof(words));
  kept_n = job->N;
  kept_e_r = e_r;
  kept_load = job->cov_load_step;
  return &factor;
}

/* ---------------------------------------------------------------------------
 * Scale of a span, for scenarios that aim at a retry
 * ------------------------------------------------------------------------- */

/* shifts[r] is the exponent g of attempt r less ROOT_SHIFT, so that a pivot
 * (w 2^(16 - p) + d_r) 2^g of a cleared antenna underflows exactly when
 * (w 2^(16 - p) + d_r) 2^shifts[r] <= 2^20 */

void mtn_cov_scale(const mtn_job_t *job, const mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS],
                   int e_r, int *p, int shifts[3])
{
  static normalized_t cov;
  int attempt;

  normalize(words, job->N, e_r, &cov);
  *p = cov.p;
  for (attempt = 0; attempt < 3; attempt++)
    shifts[attempt] = 28 - ROOT_SHIFT + cov.o - 2 * attempt_shift(&cov, mtn_cov_load(job, attempt));
}

/* Loading of the attempt that succeeded, in squared sample units */
double mtn_cov_loading(const mtn_job_t *job, int span)
{
  static mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  const mtn_cov_factor_t *factor = mtn_fixed_covariance(job, span);
  int e_r = mtn_job_read_cov(job, span, words);
  int p, shifts[3];

  if (factor->failed || !factor->retries)
    return 0.0;
  mtn_cov_scale(job, words, e_r, &p, shifts);
  return ldexp((double)mtn_cov_load(job, factor->retries), e_r + p - 16);
}

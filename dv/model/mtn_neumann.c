/* =============================================================================
 * mtn_neumann.c
 * Bit-true Neumann series and its product stage
 * ============================================================================= */

#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"

#define LIMIT17 ((int64_t)1 << 17)
#define LIMIT15 ((int64_t)1 << 15)

#define ERASED_EXPONENT (-64)

/* ---------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */

static int64_t sat18(int64_t value)
{
  return mtn_clamp(value, -LIMIT17 + 1, LIMIT17 - 1);
}

static int64_t sat16(int64_t value)
{
  return mtn_clamp(value, -LIMIT15 + 1, LIMIT15 - 1);
}

static int64_t magnitude(int64_t value)
{
  return value >= 0 ? value : -value - 1;
}

static int bitlen(int64_t value)
{
  return value > 0 ? mtn_msb((uint64_t)value) + 1 : 0;
}

static int clamp_int(int value, int low, int high)
{
  return value < low ? low : value > high ? high : value;
}

/* ---------------------------------------------------------------------------
 * Product stage (Filter Former Arithmetic, section 5)
 * ------------------------------------------------------------------------- */

static void product_stage(const mtn_job_t *job, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                          mtn_group_fixed_t *group)
{
  int M = job->M;
  int i, m, n;

  for (i = 0; i < M; i++) {
    int64_t norm = 0;

    for (n = 0; n < job->N; n++) {
      int64_t q_re = 0, q_im = 0;
      for (m = 0; m < M; m++) {
        q_re += (int64_t)group->y[i][m].re * h[n][m].re + (int64_t)group->y[i][m].im * h[n][m].im;
        q_im += (int64_t)group->y[i][m].im * h[n][m].re - (int64_t)group->y[i][m].re * h[n][m].im;
      }
      group->w[i][n].re = (int32_t)sat16(mtn_rnd(q_re, group->layer_shift[i]));
      group->w[i][n].im = (int32_t)sat16(mtn_rnd(q_im, group->layer_shift[i]));
      norm += (int64_t)group->w[i][n].re * group->w[i][n].re +
              (int64_t)group->w[i][n].im * group->w[i][n].im;
    }
    group->w_norm[i] = norm;
  }
}

/* Downlink groups carry the largest layer exponent on every layer */
static void common_exponent(const mtn_job_t *job, mtn_group_fixed_t *group)
{
  int largest, i;

  if (job->direction != MTN_DIRECTION_DOWNLINK || job->M < 1)
    return;
  largest = group->w_exp[0];
  for (i = 1; i < job->M; i++)
    if (group->w_exp[i] > largest)
      largest = group->w_exp[i];
  for (i = 0; i < job->M; i++) {
    group->layer_shift[i] = clamp_int(group->layer_shift[i] + largest - group->w_exp[i], -20, 60);
    group->w_exp[i] = largest;
  }
}

/* ---------------------------------------------------------------------------
 * Series
 * ------------------------------------------------------------------------- */

void mtn_fixed_neumann(const mtn_job_t *job, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                       mtn_group_fixed_t *group)
{
  mtn_c64_t f[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_c64_t sums[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  uint64_t rc[MTN_MAX_LAYERS];
  int p[MTN_MAX_LAYERS], c[MTN_MAX_LAYERS], erased[MTN_MAX_LAYERS];
  int M = job->M;
  int kept = 0;
  int i, j, m;

  memset(group->y, 0, sizeof(group->y));
  memset(group->k, 0, sizeof(group->k));
  memset(group->w, 0, sizeof(group->w));
  memset(group->w_exp, 0, sizeof(group->w_exp));
  memset(group->w_norm, 0, sizeof(group->w_norm));
  memset(group->layer_shift, 0, sizeof(group->layer_shift));
  group->retries = 0;
  group->failed = 0;

  /* Diagonal reciprocals */
  for (i = 0; i < M; i++) {
    erased[i] = !mtn_fixed_diagonal_recip(group->a[i][i].re, &p[i], &rc[i]);
    if (erased[i]) {
      p[i] = 4;
      rc[i] = 0;
    } else {
      kept++;
    }
  }
  if (!kept) {
    group->failed = 1;
    return;
  }

  /* F = E D^-1 */
  for (i = 0; i < M; i++)
    for (j = 0; j < M; j++) {
      if (j == i || erased[i] || erased[j]) {
        f[i][j].re = 0;
        f[i][j].im = 0;
        continue;
      }
      f[i][j].re = sat18(mtn_rnd((int64_t)group->a[i][j].re * (int64_t)rc[j], p[j] + 1));
      f[i][j].im = sat18(mtn_rnd((int64_t)group->a[i][j].im * (int64_t)rc[j], p[j] + 1));
    }

  /* S = I - F + F^2, cut after k terms */
  for (i = 0; i < M; i++)
    for (j = 0; j < M; j++) {
      int64_t re = i == j ? (int64_t)1 << 32 : 0, im = 0;
      if (group->terms >= 2) {
        re -= f[i][j].re * 65536;
        im -= f[i][j].im * 65536;
      }
      if (group->terms >= 3)
        for (m = 0; m < M; m++) {
          re += f[i][m].re * f[m][j].re - f[i][m].im * f[m][j].im;
          im += f[i][m].re * f[m][j].im + f[i][m].im * f[m][j].re;
        }
      sums[i][j].re = re;
      sums[i][j].im = im;
    }

  /* X = D^-1 S and Y = Es X, one exponent per row */
  for (i = 0; i < M; i++) {
    int64_t largest = 0;
    int xs;

    c[i] = 0;
    if (erased[i])
      continue;
    for (j = 0; j < M; j++) {
      if (magnitude(sums[i][j].re) > largest)
        largest = magnitude(sums[i][j].re);
      if (magnitude(sums[i][j].im) > largest)
        largest = magnitude(sums[i][j].im);
    }
    xs = bitlen(largest) - 16;
    c[i] = xs - p[i] - 32 - group->a_exp;
    for (j = 0; j < M; j++) {
      int64_t s_re = sat18(mtn_rnd(sums[i][j].re, xs));
      int64_t s_im = sat18(mtn_rnd(sums[i][j].im, xs));
      int64_t x_re = sat18(mtn_rnd((int64_t)rc[i] * s_re, 17));
      int64_t x_im = sat18(mtn_rnd((int64_t)rc[i] * s_im, 17));
      group->y[i][j].re = (int32_t)sat18(mtn_rnd((int64_t)job->es * x_re, 15));
      group->y[i][j].im = (int32_t)sat18(mtn_rnd((int64_t)job->es * x_im, 15));
    }
  }

  /* K = Es X G */
  for (i = 0; i < M; i++) {
    int shift = clamp_int(-16 - c[i] - group->g_exp, -20, 60);

    if (erased[i])
      continue;
    for (j = 0; j < M; j++) {
      int64_t re = 0, im = 0;

      /* Kept for an erased layer j, because a weak column of G still leaks
       * into row i through the applied filter and the SINR must count it */
      for (m = 0; m < M; m++) {
        re += (int64_t)group->y[i][m].re * group->g[m][j].re -
              (int64_t)group->y[i][m].im * group->g[m][j].im;
        im += (int64_t)group->y[i][m].re * group->g[m][j].im +
              (int64_t)group->y[i][m].im * group->g[m][j].re;
      }
      group->k[i][j].re = (int32_t)sat18(mtn_rnd(re, shift));
      group->k[i][j].im = (int32_t)sat18(mtn_rnd(im, shift));
    }
  }

  /* Layer exponent and shift */
  for (i = 0; i < M; i++) {
    int64_t energy = 0;
    int v, s, w;

    /* The lowest exponent keeps an erased row out of the downlink's common exponent */
    if (erased[i]) {
      group->w_exp[i] = ERASED_EXPONENT;
      continue;
    }
    for (j = 0; j < M; j++)
      energy += (int64_t)group->k[i][j].re * group->y[i][j].re +
                (int64_t)group->k[i][j].im * group->y[i][j].im;
    v = bitlen(energy) - 16 - c[i];
    s = (int)mtn_asr(v + 1, 1) - 14;
    w = clamp_int(s + c[i], -64, 63);
    group->w_exp[i] = w;
    group->layer_shift[i] = clamp_int(w - c[i], -20, 60);
    if (group->whitened)
      mtn_fixed_noise_term(energy, c[i], &group->noise_mant[i], &group->noise_exp[i]);
  }

  if (group->whitened)
    mtn_fixed_fold(job, group, group->layer_shift);
  common_exponent(job, group);
  product_stage(job, h, group);
}

/* =============================================================================
 * mtn_whiten.c
 * Bit-true whitening of the channel and slot matrix B
 * ============================================================================= */

#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"

#define WHITE_SCALE 7

/* ---------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */

static int64_t clamp16(int64_t value)
{
  return mtn_clamp(value, -((int64_t)1 << 15), ((int64_t)1 << 15) - 1);
}

static int bitlen(uint64_t value)
{
  return value ? mtn_msb(value) + 1 : 0;
}

static int clog2(uint64_t value)
{
  return value ? bitlen(value - 1) : 0;
}

static int64_t absolute(int64_t value)
{
  return value < 0 ? -value : value;
}

/* Variable shifts beyond [-20, 60] change nothing for sums below 2^47 */
static int64_t rnd_wide(int64_t value, int shift)
{
  if (shift < -20)
    shift = -20;
  if (shift > 60)
    shift = 60;
  return mtn_rnd(value, shift);
}

/* ---------------------------------------------------------------------------
 * Whitened channel and B
 * ------------------------------------------------------------------------- */

void mtn_fixed_whiten(const mtn_job_t *job, const mtn_cov_factor_t *factor,
                      mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                      mtn_c32_t white[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                      mtn_c32_t basis[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS], int *exponent,
                      int *norm_shift)
{
  uint64_t largest_c = 0, largest_d = 0, frobenius = 0, largest_u = 0, largest_v = 0;
  int N = job->N, M = job->M;
  int st = -(factor->exponent + WHITE_SCALE);
  int sb, bv, top, n, k, m;

  memset(white, 0, sizeof(mtn_c32_t) * MTN_MAX_ANTENNAS * MTN_MAX_LAYERS);
  memset(basis, 0, sizeof(mtn_c32_t) * MTN_MAX_ANTENNAS * MTN_MAX_LAYERS);

  /* H~ = L^-1 H at 2^7 above unit noise */
  for (n = 0; n < N; n++)
    for (m = 0; m < M; m++) {
      int64_t re = 0, im = 0;
      for (k = 0; k <= n; k++) {
        const mtn_c32_t *l = &factor->linv[n][k];
        re += (int64_t)l->re * h[k][m].re - (int64_t)l->im * h[k][m].im;
        im += (int64_t)l->re * h[k][m].im + (int64_t)l->im * h[k][m].re;
      }
      white[n][m].re = (int32_t)clamp16(rnd_wide(re, st));
      white[n][m].im = (int32_t)clamp16(rnd_wide(im, st));
    }

  /* Norms of the bound */
  for (n = 0; n < N; n++) {
    uint64_t column = 0, column_sum = 0, row_sum = 0;
    for (k = n; k < N; k++) {
      const mtn_c32_t *l = &factor->linv[k][n];
      column += (uint64_t)((int64_t)l->re * l->re + (int64_t)l->im * l->im);
      column_sum += (uint64_t)(absolute(l->re) + absolute(l->im));
    }
    for (k = 0; k <= n; k++)
      row_sum += (uint64_t)(absolute(factor->linv[n][k].re) + absolute(factor->linv[n][k].im));
    frobenius += column;
    if (column > largest_c)
      largest_c = column;
    if (column_sum > largest_u)
      largest_u = column_sum;
    if (row_sum > largest_v)
      largest_v = row_sum;
  }
  for (m = 0; m < M; m++) {
    uint64_t column = 0;
    for (n = 0; n < N; n++)
      column += (uint64_t)((int64_t)white[n][m].re * white[n][m].re +
                           (int64_t)white[n][m].im * white[n][m].im);
    if (column > largest_d)
      largest_d = column;
  }
  top = (bitlen(largest_c) + bitlen(largest_d) + 1) >> 1;
  sb = top - 14;

  /* B = L^-H H~ */
  for (n = 0; n < N; n++)
    for (m = 0; m < M; m++) {
      int64_t re = 0, im = 0;
      for (k = n; k < N; k++) {
        const mtn_c32_t *l = &factor->linv[k][n];
        re += (int64_t)l->re * white[k][m].re + (int64_t)l->im * white[k][m].im;
        im += (int64_t)l->re * white[k][m].im - (int64_t)l->im * white[k][m].re;
      }
      basis[n][m].re = (int32_t)mtn_rnd(re, sb);
      basis[n][m].im = (int32_t)mtn_rnd(im, sb);
    }

  *exponent = (int)mtn_clamp(sb + factor->exponent + WHITE_SCALE, -128, 127);

  /* Growth bound, signed */
  bv = clog2(frobenius);
  if (clog2(largest_u * largest_v) < bv)
    bv = clog2(largest_u * largest_v);
  *norm_shift = ((bv + 1) >> 1) - sb;
}

/* =============================================================================
 * mtn_double.c
 * Double-precision MMSE path
 * ============================================================================= */

#include <math.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"
#include "mtn_constellation.h"

/* ---------------------------------------------------------------------------
 * Complex helpers
 * ------------------------------------------------------------------------- */

static mtn_cd_t complex_mul(mtn_cd_t x, mtn_cd_t y)
{
  mtn_cd_t r;

  r.re = x.re * y.re - x.im * y.im;
  r.im = x.re * y.im + x.im * y.re;
  return r;
}

static mtn_cd_t complex_conj_mul(mtn_cd_t x, mtn_cd_t y)
{
  mtn_cd_t r;

  r.re = x.re * y.re + x.im * y.im;
  r.im = x.re * y.im - x.im * y.re;
  return r;
}

static mtn_cd_t complex_mul_conj(mtn_cd_t x, mtn_cd_t y)
{
  mtn_cd_t r;

  r.re = x.re * y.re + x.im * y.im;
  r.im = x.im * y.re - x.re * y.im;
  return r;
}

static double complex_abs2(mtn_cd_t x)
{
  return x.re * x.re + x.im * x.im;
}

static double constellation_distance(int bits)
{
  static const double energy[4] = { 2.0, 10.0, 42.0, 170.0 };

  return 1.0 / sqrt(energy[(bits - 2) / 2]);
}

/* ---------------------------------------------------------------------------
 * Inverses
 * ------------------------------------------------------------------------- */

static int cholesky_inverse(mtn_group_double_t *group)
{
  mtn_cd_t linv[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  int M = group->M;
  int i, j, k;

  for (j = 0; j < M; j++) {
    double pivot = group->a[j][j].re;
    for (k = 0; k < j; k++)
      pivot -= complex_abs2(group->l[j][k]);
    if (!(pivot > 0.0))
      return 0;
    group->l[j][j].re = sqrt(pivot);
    for (i = j + 1; i < M; i++) {
      mtn_cd_t sum = group->a[i][j];
      for (k = 0; k < j; k++) {
        mtn_cd_t p = complex_mul_conj(group->l[i][k], group->l[j][k]);
        sum.re -= p.re;
        sum.im -= p.im;
      }
      group->l[i][j].re = sum.re / group->l[j][j].re;
      group->l[i][j].im = sum.im / group->l[j][j].re;
    }
  }

  /* Inverse of L by forward substitution */
  memset(linv, 0, sizeof(linv));
  for (j = 0; j < M; j++) {
    linv[j][j].re = 1.0 / group->l[j][j].re;
    for (i = j + 1; i < M; i++) {
      mtn_cd_t sum = { 0.0, 0.0 };
      for (k = j; k < i; k++) {
        mtn_cd_t p = complex_mul(group->l[i][k], linv[k][j]);
        sum.re += p.re;
        sum.im += p.im;
      }
      linv[i][j].re = -sum.re / group->l[i][i].re;
      linv[i][j].im = -sum.im / group->l[i][i].re;
    }
  }

  /* A^-1 = L^-H L^-1 */
  for (i = 0; i < M; i++)
    for (j = 0; j < M; j++) {
      mtn_cd_t sum = { 0.0, 0.0 };
      for (k = (i > j ? i : j); k < M; k++) {
        mtn_cd_t p = complex_conj_mul(linv[k][i], linv[k][j]);
        sum.re += p.re;
        sum.im += p.im;
      }
      group->inverse[i][j] = sum;
    }
  return 1;
}

/* X_1 = D^-1 and X_(t+1) = D^-1 - D^-1 E X_t, so X_2 = D^-1 - B and
 * X_3 = D^-1 - B + B D B with B = D^-1 E D^-1 */
static int neumann_inverse(mtn_group_double_t *group, int terms)
{
  mtn_cd_t next[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  int M = group->M;
  int kept = 0;
  int term, i, j, k;

  /* A layer without a positive diagonal keeps a zero row and column */
  memset(group->inverse, 0, sizeof(group->inverse));
  for (i = 0; i < M; i++)
    if (group->a[i][i].re > 0.0) {
      group->inverse[i][i].re = 1.0 / group->a[i][i].re;
      kept++;
    }
  if (!kept)
    return 0;

  for (term = 1; term < terms; term++) {
    for (i = 0; i < M; i++)
      for (j = 0; j < M; j++) {
        mtn_cd_t sum = { 0.0, 0.0 };
        if (!(group->a[i][i].re > 0.0)) {
          next[i][j] = sum;
          continue;
        }
        for (k = 0; k < M; k++) {
          mtn_cd_t p;
          if (k == i)
            continue;
          p = complex_mul(group->a[i][k], group->inverse[k][j]);
          sum.re += p.re;
          sum.im += p.im;
        }
        next[i][j].re = ((i == j ? 1.0 : 0.0) - sum.re) / group->a[i][i].re;
        next[i][j].im = -sum.im / group->a[i][i].re;
      }
    memcpy(group->inverse, next, sizeof(next));
  }
  return 1;
}

/* ---------------------------------------------------------------------------
 * Monitor and route
 * ------------------------------------------------------------------------- */

double mtn_bound_constant(int N, int M)
{
  return 2.0 * M * M * (N + 1) / ((double)(N - 4) * (N - 4));
}

static void route(const mtn_job_t *job, mtn_group_double_t *group)
{
  double level = job->neumann_level / 256.0;
  double tau = job->neumann_tau / 65536.0;
  double phi = 0.0;
  int M = group->M;
  int kept = 0;
  int i, j;

  /* A row that the series erases adds nothing */
  for (i = 0; i < M; i++) {
    double row = 0.0, diagonal = group->a[i][i].re;
    if (!(diagonal > 0.0))
      continue;
    for (j = 0; j < M; j++)
      if (j != i)
        row += complex_abs2(group->a[i][j]);
    phi += row / (diagonal * diagonal);
    kept++;
  }
  group->phi = kept ? phi : INFINITY;
  group->divergent = phi >= 1.0;
  group->fallback = 0;

  switch (job->inverse_mode) {
  case MTN_INV_MATCHED:
    group->mode = MTN_INV_MATCHED;
    group->terms = 1;
    break;
  case MTN_INV_NEUMANN:
    group->mode = MTN_INV_NEUMANN;
    group->terms = job->neumann_terms < 2 ? 2 : job->neumann_terms;
    break;
  case MTN_INV_AUTO:
    if (mtn_bound_constant(job->N, M) <= tau * level && phi < 1.0 && phi <= level) {
      group->mode = MTN_INV_NEUMANN;
      group->terms = job->neumann_terms < 2 ? 2 : job->neumann_terms;
    } else {
      group->mode = MTN_INV_CHOLESKY;
      group->terms = 0;
    }
    break;
  default:
    group->mode = MTN_INV_CHOLESKY;
    group->terms = 0;
    break;
  }

  /* Forced series with fallback */
  if (group->mode != MTN_INV_CHOLESKY && job->inverse_mode != MTN_INV_AUTO &&
      job->fallback_enable && group->divergent) {
    group->mode = MTN_INV_CHOLESKY;
    group->terms = 0;
    group->fallback = 1;
  }
}

/* ---------------------------------------------------------------------------
 * Group
 * ------------------------------------------------------------------------- */

/* Route, inverse, W = Es X basis^H, K = Es X G and the SINR, from g and a.
 * A whitened group counts w R w^H = Es Re sum_j K_ij conj(X_ij) as its
 * noise, in the units where the whitened noise is one. */
static int finish_group(const mtn_job_t *job, mtn_cd_t basis[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                        double n0, int whitened, mtn_group_double_t *group)
{
  double es = job->es / 32768.0;
  int M = job->M, N = job->N;
  int i, j, k, n, ok;

  route(job, group);
  if (group->mode == MTN_INV_CHOLESKY)
    ok = cholesky_inverse(group);
  else
    ok = neumann_inverse(group, group->terms);
  if (!ok)
    return 0;

  /* Filter and gain */
  for (i = 0; i < M; i++) {
    for (n = 0; n < N; n++) {
      mtn_cd_t sum = { 0.0, 0.0 };
      for (k = 0; k < M; k++) {
        mtn_cd_t p = complex_mul_conj(group->inverse[i][k], basis[n][k]);
        sum.re += p.re;
        sum.im += p.im;
      }
      group->w[i][n].re = es * sum.re;
      group->w[i][n].im = es * sum.im;
    }
    for (j = 0; j < M; j++) {
      mtn_cd_t sum = { 0.0, 0.0 };
      for (k = 0; k < M; k++) {
        mtn_cd_t p = complex_mul(group->inverse[i][k], group->g[k][j]);
        sum.re += p.re;
        sum.im += p.im;
      }
      group->k[i][j].re = es * sum.re;
      group->k[i][j].im = es * sum.im;
    }
  }

  /* SINR */
  for (i = 0; i < M; i++) {
    double interference = 0.0, noise = 0.0, signal;
    for (j = 0; j < M; j++)
      if (j != i)
        interference += complex_abs2(group->k[i][j]);
    if (whitened) {
      for (j = 0; j < M; j++)
        noise += group->k[i][j].re * group->inverse[i][j].re +
                 group->k[i][j].im * group->inverse[i][j].im;
      noise *= es;
    } else {
      for (n = 0; n < N; n++)
        noise += complex_abs2(group->w[i][n]);
      noise *= n0;
    }
    signal = es * complex_abs2(group->k[i][i]);
    group->sinr[i] = signal > 0.0 ? signal / (es * interference + noise) : 0.0;
  }

  group->whitened = whitened;
  group->ok = 1;
  return 1;
}

int mtn_double_solve(const mtn_job_t *job, const mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                     mtn_group_double_t *group)
{
  static mtn_cd_t hd[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  double es = job->es / 32768.0;
  double n0 = job->noise / 256.0;
  int M = job->M, N = job->N;
  int i, j, n;

  memset(group, 0, sizeof(*group));
  group->M = M;
  group->N = N;
  for (n = 0; n < N; n++)
    for (i = 0; i < M; i++) {
      hd[n][i].re = h[n][i].re;
      hd[n][i].im = h[n][i].im;
    }

  /* Gram and regularized matrix */
  for (i = 0; i < M; i++)
    for (j = 0; j < M; j++) {
      mtn_cd_t sum = { 0.0, 0.0 };
      for (n = 0; n < N; n++) {
        mtn_cd_t p = complex_conj_mul(hd[n][i], hd[n][j]);
        sum.re += p.re;
        sum.im += p.im;
      }
      group->g[i][j] = sum;
      group->a[i][j].re = es * sum.re + (i == j ? n0 : 0.0);
      group->a[i][j].im = es * sum.im;
    }
  return finish_group(job, hd, n0, 0, group);
}

/* ---------------------------------------------------------------------------
 * Whitened group
 * ------------------------------------------------------------------------- */

/* R = L L^H in place of a lower triangle, 0 when R is not positive definite */
static int covariance_factor(int N, const mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS],
                             mtn_cd_t l[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS])
{
  int i, j, k;

  memset(l, 0, sizeof(mtn_cd_t) * MTN_MAX_ANTENNAS * MTN_MAX_ANTENNAS);
  for (j = 0; j < N; j++) {
    double pivot = r[j][j].re;
    for (k = 0; k < j; k++)
      pivot -= complex_abs2(l[j][k]);
    if (!(pivot > 0.0))
      return 0;
    l[j][j].re = sqrt(pivot);
    for (i = j + 1; i < N; i++) {
      mtn_cd_t sum = r[i][j];
      for (k = 0; k < j; k++) {
        mtn_cd_t p = complex_mul_conj(l[i][k], l[j][k]);
        sum.re -= p.re;
        sum.im -= p.im;
      }
      l[i][j].re = sum.re / l[j][j].re;
      l[i][j].im = sum.im / l[j][j].re;
    }
  }
  return 1;
}

int mtn_double_irc_solve(const mtn_job_t *job, const mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                         const mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS],
                         mtn_group_double_t *group)
{
  static mtn_cd_t l[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  static mtn_cd_t white[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  static mtn_cd_t basis[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  double es = job->es / 32768.0;
  int M = job->M, N = job->N;
  int i, j, k, m, n;

  /* A covariance without a factor leaves the group to plain MMSE */
  if (!covariance_factor(N, r, l))
    return mtn_double_solve(job, h, group);

  memset(group, 0, sizeof(*group));
  group->M = M;
  group->N = N;

  /* H~ = L^-1 H, forward */
  for (m = 0; m < M; m++)
    for (n = 0; n < N; n++) {
      mtn_cd_t sum;
      sum.re = h[n][m].re;
      sum.im = h[n][m].im;
      for (k = 0; k < n; k++) {
        mtn_cd_t p = complex_mul(l[n][k], white[k][m]);
        sum.re -= p.re;
        sum.im -= p.im;
      }
      white[n][m].re = sum.re / l[n][n].re;
      white[n][m].im = sum.im / l[n][n].re;
    }

  /* B = L^-H H~, backward */
  for (m = 0; m < M; m++)
    for (n = N - 1; n >= 0; n--) {
      mtn_cd_t sum = white[n][m];
      for (k = n + 1; k < N; k++) {
        mtn_cd_t p = complex_conj_mul(l[k][n], basis[k][m]);
        sum.re -= p.re;
        sum.im -= p.im;
      }
      basis[n][m].re = sum.re / l[n][n].re;
      basis[n][m].im = sum.im / l[n][n].re;
    }

  /* Whitened Gram and A~ = Es G~ + I */
  for (i = 0; i < M; i++)
    for (j = 0; j < M; j++) {
      mtn_cd_t sum = { 0.0, 0.0 };
      for (n = 0; n < N; n++) {
        mtn_cd_t p = complex_conj_mul(white[n][i], white[n][j]);
        sum.re += p.re;
        sum.im += p.im;
      }
      group->g[i][j] = sum;
      group->a[i][j].re = es * sum.re + (i == j ? 1.0 : 0.0);
      group->a[i][j].im = es * sum.im;
    }
  return finish_group(job, basis, 1.0, 1, group);
}

void mtn_double_span_cov(const mtn_job_t *job, int span,
                         mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS])
{
  static mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  int exponent = mtn_job_read_cov(job, span, words);
  int n, k;

  for (n = 0; n < MTN_MAX_ANTENNAS; n++)
    for (k = 0; k < MTN_MAX_ANTENNAS; k++) {
      r[n][k].re = ldexp((double)words[n][k].re, exponent);
      r[n][k].im = ldexp((double)words[n][k].im, exponent);
    }
}

int mtn_double_group(const mtn_job_t *job, int group_index, mtn_group_double_t *group)
{
  static mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  static mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];

  int span, n;
  double load;

  mtn_job_read_h(job, group_index, h);
  if (!job->irc_enable)
    return mtn_double_solve(job, h, group);

  /* The span's retries and failure are the block's, so a retried span is
   * whitened with its loading and a failed one detected as plain */
  span = group_index / job->span_length;
  if (mtn_fixed_covariance(job, span)->failed)
    return mtn_double_solve(job, h, group);
  mtn_double_span_cov(job, span, r);
  load = mtn_cov_loading(job, span);
  for (n = 0; n < job->N; n++)
    r[n][n].re += load;
  return mtn_double_irc_solve(job, h, r, group);
}

/* ---------------------------------------------------------------------------
 * LLRs
 * ------------------------------------------------------------------------- */

/* Max-log value of every bit of one axis, (min_1 - min_0) / 4 with the
 * squared distances in units of d_m, searched over the labelled points */
void mtn_double_axis_maxlog(double u, int bits, int axis, double values[4])
{
  const double (*points)[2] = mtn_constellation[(bits - 2) / 2];
  double d = constellation_distance(bits);
  double nearest[4][2];
  int levels = bits / 2;
  int label, level;

  for (level = 0; level < levels; level++)
    nearest[level][0] = nearest[level][1] = HUGE_VAL;
  for (label = 0; label < (1 << bits); label++) {
    double distance = u - points[label][axis] / d;
    distance *= distance;
    for (level = 0; level < levels; level++) {
      int bit = (label >> (bits - 1 - (2 * level + axis))) & 1;
      if (distance < nearest[level][bit])
        nearest[level][bit] = distance;
    }
  }
  for (level = 0; level < levels; level++)
    values[level] = (nearest[level][1] - nearest[level][0]) / 4.0;
}

/* Equalized symbol of every layer in units of d_m, zero where the layer
 * has no gain. Returns a mask of the layers with a symbol. */
uint32_t mtn_double_coordinates(const mtn_job_t *job, const mtn_group_double_t *group,
                                const mtn_c32_t y[MTN_MAX_ANTENNAS], mtn_cd_t u[MTN_MAX_LAYERS])
{
  uint32_t present = 0;
  int i, n;

  for (i = 0; i < job->M; i++) {
    double d = constellation_distance(job->bits[i]);
    double mu = group->ok ? group->k[i][i].re : 0.0;
    mtn_cd_t x = { 0.0, 0.0 };

    u[i] = x;
    if (!group->ok || mu <= 0.0)
      continue;
    for (n = 0; n < job->N; n++) {
      mtn_cd_t sample, p;
      sample.re = y[n].re;
      sample.im = y[n].im;
      p = complex_mul(group->w[i][n], sample);
      x.re += p.re;
      x.im += p.im;
    }
    u[i].re = x.re / mu / d;
    u[i].im = x.im / mu / d;
    present |= 1u << i;
  }
  return present;
}

void mtn_double_llrs(const mtn_job_t *job, const mtn_group_double_t *group,
                     const mtn_c32_t y[MTN_MAX_ANTENNAS], double *llrs)
{
  mtn_cd_t u[MTN_MAX_LAYERS];
  uint32_t present = mtn_double_coordinates(job, group, y, u);
  int i, level, offset = 0;

  for (i = 0; i < job->M; i++) {
    int bits = job->bits[i];
    double d = constellation_distance(bits);
    double scale = 4.0 * d * d * group->sinr[i] * (job->llr_scale / 256.0);
    double values_i[4], values_q[4];

    if (!(present >> i & 1)) {
      for (level = 0; level < bits; level++)
        llrs[offset + level] = 0.0;
      offset += bits;
      continue;
    }
    mtn_double_axis_maxlog(u[i].re, bits, 0, values_i);
    mtn_double_axis_maxlog(u[i].im, bits, 1, values_q);
    for (level = 0; level < bits / 2; level++) {
      llrs[offset + 2 * level] = scale * values_i[level];
      llrs[offset + 2 * level + 1] = scale * values_q[level];
    }
    offset += bits;
  }
}

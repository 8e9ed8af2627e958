/* =============================================================================
 * mtn_irc.c
 * Covariances and true SINR of IRC scenarios
 * ============================================================================= */

#include <math.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"

/* ---------------------------------------------------------------------------
 * Filter against a covariance
 * ------------------------------------------------------------------------- */

void mtn_filter_sinr(const mtn_job_t *job, const mtn_cd_t w[MTN_MAX_LAYERS][MTN_MAX_ANTENNAS],
                     const mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                     const mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS], double *sinr)
{
  double es = job->es / 32768.0;
  int i, j, n, k;

  for (i = 0; i < job->M; i++) {
    double signal = 0.0, interference = 0.0, noise = 0.0;

    for (j = 0; j < job->M; j++) {
      double re = 0.0, im = 0.0;
      for (n = 0; n < job->N; n++) {
        re += w[i][n].re * h[n][j].re - w[i][n].im * h[n][j].im;
        im += w[i][n].re * h[n][j].im + w[i][n].im * h[n][j].re;
      }
      if (j == i)
        signal = es * (re * re + im * im);
      else
        interference += es * (re * re + im * im);
    }

    /* w R w^H */
    for (n = 0; n < job->N; n++) {
      double re = 0.0, im = 0.0;
      for (k = 0; k < job->N; k++) {
        re += r[n][k].re * w[i][k].re + r[n][k].im * w[i][k].im;
        im += r[n][k].im * w[i][k].re - r[n][k].re * w[i][k].im;
      }
      noise += w[i][n].re * re - w[i][n].im * im;
    }
    sinr[i] = signal > 0.0 ? signal / (interference + noise) : 0.0;
  }
}

/* ---------------------------------------------------------------------------
 * Applied filters of a group
 * ------------------------------------------------------------------------- */

/* Bit-true coefficients carry one exponent per layer */
static int applied_filter(const mtn_job_t *job, int group_index, int bit_true,
                          mtn_cd_t w[MTN_MAX_LAYERS][MTN_MAX_ANTENNAS])
{
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  int i, n;

  memset(w, 0, sizeof(mtn_cd_t) * MTN_MAX_LAYERS * MTN_MAX_ANTENNAS);
  if (!bit_true) {
    if (!mtn_double_group(job, group_index, &ideal))
      return 0;
    memcpy(w, ideal.w, sizeof(ideal.w));
    return 1;
  }
  mtn_fixed_group(job, group_index, &fixed);
  if (fixed.failed)
    return 0;
  for (i = 0; i < job->M; i++)
    for (n = 0; n < job->N; n++) {
      w[i][n].re = ldexp((double)fixed.w[i][n].re, fixed.w_exp[i]);
      w[i][n].im = ldexp((double)fixed.w[i][n].im, fixed.w_exp[i]);
    }
  return 1;
}

static int scenario_job(int handle, int plain, mtn_job_t *job)
{
  if (mtn_scenario_job(handle, job) < 0 || !job->geometry_ok ||
      job->direction != MTN_DIRECTION_UPLINK)
    return 0;
  if (plain)
    job->irc_enable = 0;
  return 1;
}

/* ---------------------------------------------------------------------------
 * Exports
 * ------------------------------------------------------------------------- */

int mtn_scenario_true_sinr(int handle, int group, int bit_true, int plain, double *sinr)
{
  static mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  static mtn_cd_t w[MTN_MAX_LAYERS][MTN_MAX_ANTENNAS];
  static mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  mtn_job_t job;

  if (!scenario_job(handle, plain, &job) || group < 0 || group >= job.G)
    return -1;
  if (!applied_filter(&job, group, bit_true, w))
    return -2;
  mtn_job_read_h(&job, group, h);
  mtn_scenario_true_cov(mtn_scenario_get(handle), &job, group, r);
  mtn_filter_sinr(&job, w, h, r, sinr);
  return job.M;
}

int mtn_scenario_true_sinr_centi_db(int handle, int bit_true, int plain)
{
  double sinr[MTN_MAX_LAYERS], total = 0.0;
  mtn_job_t job;
  int g, i, count = 0;

  if (!scenario_job(handle, plain, &job))
    return MTN_SINR_NONE;
  for (g = 0; g < job.G; g++) {
    if (mtn_scenario_true_sinr(handle, g, bit_true, plain, sinr) != job.M)
      continue;
    for (i = 0; i < job.M; i++)
      total += sinr[i];
    count += job.M;
  }
  if (!count || !(total > 0.0))
    return MTN_SINR_NONE;
  return (int)floor(1000.0 * log10(total / count) + 0.5);
}

static void interleave_square(mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS], int N, double *out)
{
  int n, k;

  for (n = 0; n < N; n++)
    for (k = 0; k < N; k++) {
      out[2 * (n * N + k)] = r[n][k].re;
      out[2 * (n * N + k) + 1] = r[n][k].im;
    }
}

int mtn_scenario_true_covariance(int handle, int group, double *covariance)
{
  static mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  mtn_job_t job;

  if (!scenario_job(handle, 0, &job) || group < 0 || group >= job.G)
    return -1;
  mtn_scenario_true_cov(mtn_scenario_get(handle), &job, group, r);
  interleave_square(r, job.N, covariance);
  return job.N;
}

int mtn_scenario_span_covariance(int handle, int span, double *covariance)
{
  static mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  mtn_job_t job;

  if (!scenario_job(handle, 0, &job) || !job.irc_enable || job.status != MTN_STATUS_OK ||
      span < 0 || span >= job.spans)
    return -1;
  mtn_double_span_cov(&job, span, r);
  interleave_square(r, job.N, covariance);
  return job.N;
}

/* ---------------------------------------------------------------------------
 * Whitening of a span
 * ------------------------------------------------------------------------- */

/* Largest entry magnitude of L^-1 (R + load I) L^-H - I, with R the span's
 * covariance as read and the loading of the attempt that succeeded. A
 * column of L^-1 that saturated leaves its entries far from I. */
double mtn_cov_whitening_error(const mtn_job_t *job, int span)
{
  static mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  static mtn_cd_t product[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  const mtn_cov_factor_t *factor = mtn_fixed_covariance(job, span);
  double load = mtn_cov_loading(job, span);
  double scale = ldexp(1.0, 2 * factor->exponent);
  double worst = 0.0;
  int N = job->N;
  int i, j, k, m;

  if (factor->failed)
    return -1.0;
  mtn_double_span_cov(job, span, r);
  for (i = 0; i < N; i++)
    r[i][i].re += load;

  /* (R + load I) L^-H */
  for (k = 0; k < N; k++)
    for (j = 0; j < N; j++) {
      mtn_cd_t sum = { 0.0, 0.0 };
      for (m = 0; m <= j; m++) {
        double a_re = factor->linv[j][m].re, a_im = -factor->linv[j][m].im;
        sum.re += r[k][m].re * a_re - r[k][m].im * a_im;
        sum.im += r[k][m].re * a_im + r[k][m].im * a_re;
      }
      product[k][j] = sum;
    }

  /* L^-1 times that, less I */
  for (i = 0; i < N; i++)
    for (j = 0; j < N; j++) {
      double re = 0.0, im = 0.0;
      for (k = 0; k <= i; k++) {
        re += factor->linv[i][k].re * product[k][j].re - factor->linv[i][k].im * product[k][j].im;
        im += factor->linv[i][k].re * product[k][j].im + factor->linv[i][k].im * product[k][j].re;
      }
      re = re * scale - (i == j ? 1.0 : 0.0);
      im *= scale;
      worst = fmax(worst, sqrt(re * re + im * im));
    }
  return worst;
}

/* ---------------------------------------------------------------------------
 * Factor schedule
 * ------------------------------------------------------------------------- */

/* Step c of an attempt broadcasts its terms two per cycle, ceil(c / 2)
 * cycles and one for c = 0, and the rows of L^-1 are copied out one per
 * cycle, so these counts bound the time of a span from below. */
int mtn_scenario_span_ready_cycles(int handle, int span)
{
  const mtn_cov_factor_t *factor;
  mtn_job_t job;
  int attempt, step, cycles = 0;

  if (!scenario_job(handle, 0, &job) || !job.irc_enable || job.status != MTN_STATUS_OK ||
      span < 0 || span >= job.spans)
    return -1;
  factor = mtn_fixed_covariance(&job, span);
  for (attempt = 0; attempt <= factor->retries; attempt++) {
    int last = factor->steps[attempt] < job.N ? factor->steps[attempt] : job.N - 1;
    for (step = 0; step <= last; step++)
      cycles += step ? (step + 1) / 2 : 1;
  }
  if (!factor->failed)
    cycles += job.N;
  return cycles;
}

int mtn_scenario_span_factor(int handle, int span, int *retries, int *failed, int *exponent)
{
  const mtn_cov_factor_t *factor;
  mtn_job_t job;

  if (!scenario_job(handle, 0, &job) || !job.irc_enable || job.status != MTN_STATUS_OK ||
      span < 0 || span >= job.spans)
    return -1;
  factor = mtn_fixed_covariance(&job, span);
  *retries = factor->retries;
  *failed = factor->failed;
  *exponent = factor->exponent;
  return 0;
}

double mtn_scenario_span_whitening_error(int handle, int span)
{
  mtn_job_t job;

  if (!scenario_job(handle, 0, &job) || !job.irc_enable || job.status != MTN_STATUS_OK ||
      span < 0 || span >= job.spans)
    return -2.0;
  return mtn_cov_whitening_error(&job, span);
}

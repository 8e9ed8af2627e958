/* =============================================================================
 * mtn_estimator.c
 * Interferers, DMRS residuals and span covariances
 * ============================================================================= */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"

/* ---------------------------------------------------------------------------
 * Constants
 * ------------------------------------------------------------------------- */

/* DMRS symbols per group, on every subcarrier of the group */
#define DMRS_SYMBOLS        2

#define WORD_LIMIT          32767.0

#define STREAM_INTERFERER   0x494E5446ULL
#define STREAM_JAMMING      0x4A414D53ULL
#define STREAM_DMRS_JAMMING 0x444D4A4DULL
#define STREAM_PILOT        0x50494C54ULL
#define STREAM_DMRS_NOISE   0x444D4E53ULL
#define STREAM_FILLER       0x46494C4CULL

/* ---------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */

struct mtn_estimator {
  mtn_scenario_t *scenario;
  mtn_rng_t       channel_rng;
  mtn_rng_t       symbol_rng;
  mtn_rng_t       pilot_symbol_rng;
  mtn_rng_t       pilot_rng;
  mtn_rng_t       noise_rng;
  mtn_rng_t       filler_rng;
  double          sigma[MTN_MAX_INTERFERERS];
  double          noise_sigma;
  int             write;
  int             samples;
  int             groups;
  mtn_cd_t        sum[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  mtn_cd_t        truth[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
};

static double to_sample(double value)
{
  double rounded = floor(value + 0.5);

  return rounded > 32767.0 ? 32767.0 : rounded < -32768.0 ? -32768.0 : rounded;
}

static uint32_t pack(int32_t re, int32_t im)
{
  return ((uint32_t)(uint16_t)(int16_t)im << 16) | (uint32_t)(uint16_t)(int16_t)re;
}

static mtn_cd_t *channels_of(const mtn_scenario_t *scenario, int group)
{
  return scenario->interference + (size_t)group * MTN_MAX_INTERFERERS * MTN_MAX_ANTENNAS;
}

static void draw_symbol(const struct mtn_estimator *estimator, mtn_rng_t *rng, double *re,
                        double *im)
{
  uint64_t bits;

  if (estimator->scenario->irc_options & MTN_IRC_GAUSSIAN) {
    *re = sqrt(0.5) * mtn_rng_gaussian(rng);
    *im = sqrt(0.5) * mtn_rng_gaussian(rng);
    return;
  }
  bits = mtn_rng_next(rng) >> 62;
  *re = (bits & 1u) ? -sqrt(0.5) : sqrt(0.5);
  *im = (bits & 2u) ? -sqrt(0.5) : sqrt(0.5);
}

/* ---------------------------------------------------------------------------
 * Start and finish
 * ------------------------------------------------------------------------- */

mtn_estimator_t *mtn_estimator_start(mtn_scenario_t *scenario, const mtn_job_t *job)
{
  struct mtn_estimator *estimator;
  int i;

  estimator = (struct mtn_estimator *)calloc(1, sizeof(*estimator));
  if (!estimator)
    return NULL;
  scenario->interference = (mtn_cd_t *)calloc((size_t)job->G * MTN_MAX_INTERFERERS *
                                              MTN_MAX_ANTENNAS, sizeof(mtn_cd_t));
  if (!scenario->interference) {
    free(estimator);
    return NULL;
  }
  estimator->scenario = scenario;
  estimator->noise_sigma = sqrt(0.5 * scenario->noise_power);
  for (i = 0; i < scenario->interferers; i++)
    estimator->sigma[i] = sqrt(0.5 * scenario->noise_power *
                               pow(10.0, scenario->inr_centi_db[i] / 1000.0));
  estimator->write = job->irc_enable && job->status == MTN_STATUS_OK;
  mtn_rng_seed(&estimator->channel_rng, scenario->seed, STREAM_INTERFERER);
  mtn_rng_seed(&estimator->symbol_rng, scenario->seed, STREAM_JAMMING);
  mtn_rng_seed(&estimator->pilot_symbol_rng, scenario->seed, STREAM_DMRS_JAMMING);
  mtn_rng_seed(&estimator->pilot_rng, scenario->seed, STREAM_PILOT);
  mtn_rng_seed(&estimator->noise_rng, scenario->seed, STREAM_DMRS_NOISE);
  mtn_rng_seed(&estimator->filler_rng, scenario->seed, STREAM_FILLER);
  return estimator;
}

void mtn_estimator_finish(mtn_estimator_t *estimator)
{
  free(estimator);
}

/* ---------------------------------------------------------------------------
 * Covariance of one span
 * ------------------------------------------------------------------------- */

static void span_covariance(struct mtn_estimator *estimator, const mtn_job_t *job,
                            mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS])
{
  const mtn_scenario_t *scenario = estimator->scenario;
  double n0 = job->noise / 256.0;
  double weight = job->N;
  int n, k;

  for (n = 0; n < job->N; n++)
    for (k = 0; k < job->N; k++) {
      mtn_cd_t value = { 0.0, 0.0 };
      double diagonal = n == k ? 1.0 : 0.0;

      /* Loaded toward N0 I with the weight of N samples, so that a span
       * with fewer samples than antennas still gives a regular matrix */
      switch (scenario->cov_kind) {
      case MTN_COV_NOISE:
        value.re = n0 * diagonal;
        break;
      case MTN_COV_TRUE:
        value.re = estimator->truth[n][k].re / estimator->groups;
        value.im = estimator->truth[n][k].im / estimator->groups;
        break;
      default:
        value.re = (estimator->sum[n][k].re + weight * n0 * diagonal) /
                   (estimator->samples + weight);
        value.im = estimator->sum[n][k].im / (estimator->samples + weight);
        break;
      }
      r[n][k] = value;
    }
}

static int quantize(struct mtn_estimator *estimator, const mtn_job_t *job,
                    mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS],
                    mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS])
{
  double largest = 0.0, scale;
  int exponent = 0;
  int n, k;

  for (n = 0; n < job->N; n++)
    for (k = 0; k <= n; k++) {
      largest = fmax(largest, fabs(r[n][k].re));
      largest = fmax(largest, fabs(r[n][k].im));
    }

  /* Smallest exponent that keeps every part within 16 bits */
  if (largest > 0.0) {
    exponent = (int)ceil(log2(largest / WORD_LIMIT));
    while (floor(ldexp(largest, -exponent) + 0.5) > WORD_LIMIT)
      exponent++;
    if (estimator->scenario->irc_options & MTN_IRC_SHORT_WORDS)
      exponent += 1 + (int)(mtn_rng_next(&estimator->filler_rng) % 4u);
    exponent = exponent < -128 ? -128 : exponent > 127 ? 127 : exponent;
  }
  scale = ldexp(1.0, -exponent);
  for (n = 0; n < job->N; n++)
    for (k = 0; k <= n; k++) {
      words[n][k].re = (int32_t)to_sample(scale * r[n][k].re);
      words[n][k].im = k == n ? 0 : (int32_t)to_sample(scale * r[n][k].im);
      words[k][n].re = words[n][k].re;
      words[k][n].im = -words[n][k].im;
    }
  return exponent;
}

static int64_t floor_divide(int64_t numerator, int64_t denominator)
{
  int64_t quotient = numerator / denominator;

  return quotient * denominator > numerator ? quotient - 1 : quotient;
}

/* The last antenna gets a row and column of zeros and a diagonal word w
 * whose pivot (w 2^(16 - p) + d_r) 2^g_r stays at or below the underflow
 * limit of 2^20 for every attempt before the one that must succeed. */
static void aim_attempt(const mtn_job_t *job, int e_r, int last_failing,
                        mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS])
{
  int64_t word = 32767;
  int last = job->N - 1;
  int p, shifts[3], attempt, n;

  for (n = 0; n < job->N; n++) {
    words[last][n].re = words[last][n].im = 0;
    words[n][last] = words[last][n];
  }
  mtn_cov_scale(job, words, e_r, &p, shifts);
  for (attempt = 0; attempt <= last_failing; attempt++) {
    int64_t room = shifts[attempt] > 20 ? 0 : (int64_t)1 << (20 - shifts[attempt]);
    int64_t highest = floor_divide(room - mtn_cov_load(job, attempt), (int64_t)1 << (16 - p));
    if (highest < word)
      word = highest;
  }
  words[last][last].re = (int32_t)mtn_clamp(word, -32768, 32767);
}

/* A covariance that passes every pivot check and still saturates the
 * working L^-1: R tridiagonal with R_00 = 642, R_nn = 16672 and
 * R_n,n-1 = 3208 in the words and an even e_R. Its factor is a fixed point
 * of the integer arithmetic of the Covariance Factor Arithmetic: every
 * pivot from step 1 on is the same, rr_c = 82768 at k_c = 5 in every step
 * and l_n,n-1 = 4148746, so column j of L^-1 grows by 5.0 a row and its
 * numerator leaves 31 bits 7 rows below the diagonal. The exact factor of
 * these words would lose the growth to rounding, which the fixed point
 * does not have. */
static int saturate_working(const mtn_job_t *job, int e_r,
                            mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS])
{
  int n, k;

  for (n = 0; n < job->N; n++)
    for (k = 0; k < job->N; k++) {
      words[n][k].re = n == k ? (n ? 16672 : 642) : (n == k + 1 || k == n + 1) ? 3208 : 0;
      words[n][k].im = 0;
    }
  if (e_r & 1)
    e_r += e_r < 127 ? 1 : -1;
  return e_r;
}

/* A covariance word above the largest diagonal: the words are shifted down
 * by two bits, which keeps the largest diagonal below 2^13, and R_10 is set
 * to full scale, which sat18 clamps to 2^17 - 1. The matrix is then not
 * positive semidefinite, so attempt 0 underflows. A loading of at least
 * 2^18 in units of 2^-16 of r_hat (cov_load_step >= 16384) exceeds that
 * change of R_10 and lets attempt 1 pass its pivots. */
static int saturate_input(const mtn_job_t *job, int e_r,
                          mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS])
{
  int n, k;

  for (n = 0; n < job->N; n++)
    for (k = 0; k < job->N; k++) {
      words[n][k].re = (int32_t)mtn_asr(words[n][k].re, 2);
      words[n][k].im = (int32_t)mtn_asr(words[n][k].im, 2);
    }
  words[1][0].re = 32767;
  words[0][1].re = 32767;
  return e_r + 2 > 127 ? 127 : e_r + 2;
}

static void write_covariance(struct mtn_estimator *estimator, const mtn_job_t *job, int span,
                             mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS], int exponent)
{
  int n, k, beat, word;

  /* Ignored words and halves carry filler */
  for (n = 0; n < job->N; n++) {
    uint32_t base = mtn_job_cov_row_addr(job, span, n);
    for (beat = 0; beat <= n / 16; beat++)
      for (word = 0; word < 16; word++) {
        uint32_t filler = (uint32_t)mtn_rng_next(&estimator->filler_rng);
        uint32_t value = filler;
        k = 16 * beat + word;
        if (k < n)
          value = pack(words[n][k].re, words[n][k].im);
        else if (k == n)
          value = pack(words[n][k].re, (int32_t)(filler >> 16));
        else if (n == 0 && word == 15)
          value = (filler & 0xFFFFFF00u) | (uint32_t)(uint8_t)(int8_t)exponent;
        mtn_mem_poke_word(base + 64u * (uint32_t)beat + 4u * (uint32_t)word, value);
      }
  }
}

static void finish_span(struct mtn_estimator *estimator, const mtn_job_t *job, int span)
{
  static mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  static mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  int kind = estimator->scenario->cov_kind;
  int exponent;

  span_covariance(estimator, job, r);
  exponent = quantize(estimator, job, r, words);
  if (span % 2 && kind == MTN_COV_RETRY_ODD)
    aim_attempt(job, exponent, 0, words);
  if (span % 2 && kind == MTN_COV_RETRY2_ODD)
    aim_attempt(job, exponent, 1, words);
  if (span % 2 && kind == MTN_COV_FAIL_ODD)
    aim_attempt(job, exponent, 2, words);
  if (span % 2 && kind == MTN_COV_SATURATE_ODD)
    exponent = saturate_working(job, exponent, words);
  if (span % 2 && kind == MTN_COV_INPUT_ODD)
    exponent = saturate_input(job, exponent, words);
  write_covariance(estimator, job, span, words, exponent);
}

/* ---------------------------------------------------------------------------
 * Group
 * ------------------------------------------------------------------------- */

void mtn_estimator_group(mtn_estimator_t *estimator, const mtn_job_t *job, int group,
                         mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS])
{
  static mtn_cd_t covariance[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
  mtn_scenario_t *scenario = estimator->scenario;
  mtn_cd_t *channels = channels_of(scenario, group);
  int N = job->N;
  int size = mtn_job_group_size(job, group);
  int i, n, k, m, symbol, re_index;

  /* Interferer channels, new at the start of every block */
  if (group % scenario->block_length == 0) {
    for (i = 0; i < scenario->interferers; i++)
      for (n = 0; n < N; n++) {
        channels[i * MTN_MAX_ANTENNAS + n].re = estimator->sigma[i] *
                                                mtn_rng_gaussian(&estimator->channel_rng);
        channels[i * MTN_MAX_ANTENNAS + n].im = estimator->sigma[i] *
                                                mtn_rng_gaussian(&estimator->channel_rng);
      }
  } else {
    memcpy(channels, channels_of(scenario, group - 1),
           sizeof(mtn_cd_t) * MTN_MAX_INTERFERERS * MTN_MAX_ANTENNAS);
  }
  if (!estimator->write)
    return;

  if (group % job->span_length == 0) {
    memset(estimator->sum, 0, sizeof(estimator->sum));
    memset(estimator->truth, 0, sizeof(estimator->truth));
    estimator->samples = 0;
    estimator->groups = 0;
  }

  /* DMRS residuals y - H x */
  for (symbol = 0; symbol < DMRS_SYMBOLS; symbol++)
    for (re_index = 0; re_index < size; re_index++) {
      double x_re[MTN_MAX_LAYERS], x_im[MTN_MAX_LAYERS];
      double s_re[MTN_MAX_INTERFERERS], s_im[MTN_MAX_INTERFERERS];
      mtn_cd_t residual[MTN_MAX_ANTENNAS];

      for (m = 0; m < job->M; m++) {
        uint64_t bits = mtn_rng_next(&estimator->pilot_rng) >> 62;
        x_re[m] = (bits & 1u) ? -sqrt(0.5) : sqrt(0.5);
        x_im[m] = (bits & 2u) ? -sqrt(0.5) : sqrt(0.5);
      }
      for (i = 0; i < scenario->interferers; i++)
        draw_symbol(estimator, &estimator->pilot_symbol_rng, &s_re[i], &s_im[i]);
      for (n = 0; n < N; n++) {
        double known_re = 0.0, known_im = 0.0, v_re, v_im;
        for (m = 0; m < job->M; m++) {
          known_re += h[n][m].re * x_re[m] - h[n][m].im * x_im[m];
          known_im += h[n][m].re * x_im[m] + h[n][m].im * x_re[m];
        }
        v_re = known_re;
        v_im = known_im;
        for (i = 0; i < scenario->interferers; i++) {
          mtn_cd_t g = channels[i * MTN_MAX_ANTENNAS + n];
          v_re += g.re * s_re[i] - g.im * s_im[i];
          v_im += g.re * s_im[i] + g.im * s_re[i];
        }
        if (estimator->noise_sigma > 0.0) {
          v_re += estimator->noise_sigma * mtn_rng_gaussian(&estimator->noise_rng);
          v_im += estimator->noise_sigma * mtn_rng_gaussian(&estimator->noise_rng);
        }
        residual[n].re = to_sample(v_re) - known_re;
        residual[n].im = to_sample(v_im) - known_im;
      }
      for (n = 0; n < N; n++)
        for (k = 0; k < N; k++) {
          estimator->sum[n][k].re += residual[n].re * residual[k].re +
                                     residual[n].im * residual[k].im;
          estimator->sum[n][k].im += residual[n].im * residual[k].re -
                                     residual[n].re * residual[k].im;
        }
      estimator->samples++;
    }

  mtn_scenario_true_cov(scenario, job, group, covariance);
  for (n = 0; n < N; n++)
    for (k = 0; k < N; k++) {
      estimator->truth[n][k].re += covariance[n][k].re;
      estimator->truth[n][k].im += covariance[n][k].im;
    }
  estimator->groups++;

  /* Span complete */
  if (group % job->span_length == job->span_length - 1 || group == job->G - 1)
    finish_span(estimator, job, group / job->span_length);
}

/* ---------------------------------------------------------------------------
 * Data RE
 * ------------------------------------------------------------------------- */

void mtn_estimator_re(mtn_estimator_t *estimator, const mtn_job_t *job, int group,
                      double re[MTN_MAX_ANTENNAS], double im[MTN_MAX_ANTENNAS])
{
  const mtn_cd_t *channels = channels_of(estimator->scenario, group);
  int i, n;

  for (n = 0; n < MTN_MAX_ANTENNAS; n++)
    re[n] = im[n] = 0.0;
  for (i = 0; i < estimator->scenario->interferers; i++) {
    double s_re, s_im;
    draw_symbol(estimator, &estimator->symbol_rng, &s_re, &s_im);
    for (n = 0; n < job->N; n++) {
      mtn_cd_t g = channels[i * MTN_MAX_ANTENNAS + n];
      re[n] += g.re * s_re - g.im * s_im;
      im[n] += g.re * s_im + g.im * s_re;
    }
  }
}

/* ---------------------------------------------------------------------------
 * Truth
 * ------------------------------------------------------------------------- */

const mtn_cd_t *mtn_scenario_interferer(const mtn_scenario_t *scenario, const mtn_job_t *job,
                                        int group, int interferer)
{
  if (!scenario->interference || group < 0 || group >= job->G || interferer < 0 ||
      interferer >= scenario->interferers)
    return NULL;
  return channels_of(scenario, group) + interferer * MTN_MAX_ANTENNAS;
}

void mtn_scenario_true_cov(const mtn_scenario_t *scenario, const mtn_job_t *job, int group,
                           mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS])
{
  int i, n, k;

  memset(r, 0, sizeof(mtn_cd_t) * MTN_MAX_ANTENNAS * MTN_MAX_ANTENNAS);
  for (n = 0; n < job->N; n++)
    r[n][n].re = scenario->noise_power;
  for (i = 0; i < scenario->interferers; i++) {
    const mtn_cd_t *g = mtn_scenario_interferer(scenario, job, group, i);
    if (!g)
      continue;
    for (n = 0; n < job->N; n++)
      for (k = 0; k < job->N; k++) {
        r[n][k].re += g[n].re * g[k].re + g[n].im * g[k].im;
        r[n][k].im += g[n].im * g[k].re - g[n].re * g[k].im;
      }
  }
}

/* =============================================================================
 * mtn_downlink.c
 * Downlink precoder, normalizer and leakage figures
 * ============================================================================= */

#include <math.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"
#include "mtn_lut.h"

#define SYMBOL_ONE 16384.0
#define LIMIT26    ((int64_t)1 << 26)
#define LIMIT15    ((int64_t)1 << 15)

/* ===========================================================================
 * Normalizer group constants
 * ========================================================================= */

static int nrm_exponent(uint64_t value, uint64_t *mantissa)
{
  int position = mtn_msb(value);

  *mantissa = position >= 17 ? value >> (position - 17) : value << (17 - position);
  return position - 17;
}

/* Inverse square root of the Cholesky array, y in [2^16, 2^18) */
static int64_t inverse_root(int64_t y)
{
  int64_t r0 = mtn_rsqrt_seed[(y >> 9) - 128];
  int64_t t1 = mtn_rnd(r0 * r0, 17);
  int64_t t2 = mtn_rnd(y * t1, 16);
  int64_t e = mtn_clamp(((int64_t)1 << 17) - t2, -((int64_t)1 << 17), ((int64_t)1 << 17) - 1);

  return mtn_clamp(r0 + mtn_rnd(r0 * e, 18), 0, ((int64_t)1 << 18) - 1);
}

static void put_word(uint8_t *bytes, uint32_t word)
{
  bytes[0] = (uint8_t)(word & 0xFF);
  bytes[1] = (uint8_t)(word >> 8 & 0xFF);
  bytes[2] = (uint8_t)(word >> 16 & 0xFF);
  bytes[3] = (uint8_t)(word >> 24);
}

void mtn_fixed_normalize_group(const mtn_job_t *job, int group_index, mtn_group_fixed_t *group)
{
  uint64_t power = 0, target_mant = 0, recip_target = 0;
  uint32_t power_word = 0;
  uint16_t erase_mask = 0;
  int layer_exp = job->M > 0 ? group->w_exp[0] : 0;
  int target_exp = 0, m;

  group->beta_mant = 0;
  group->beta_shift = 0;

  /* Job constant */
  if (job->power_target) {
    target_exp = nrm_exponent(job->power_target, &target_mant);
    recip_target = mtn_recip(target_mant);
  }

  /* Precoder power */
  for (m = 0; m < job->M; m++)
    power += (uint64_t)group->w_norm[m];
  if (power) {
    int fs = mtn_msb(power) - 26;
    fs = fs < 0 ? 0 : fs;
    power_word = (uint32_t)(power >> fs) | (uint32_t)fs << 27;
  }
  group->power_mant = power;
  group->power_exp = 2 * layer_exp;

  /* Scale */
  if (!group->failed && power && job->power_target) {
    uint64_t power_mant, z, scaled;
    int d, odd, half, k;

    d = nrm_exponent(power, &power_mant) - target_exp - 34;
    z = power_mant * recip_target;
    odd = d & 1;
    scaled = z << odd;
    half = (d - odd) / 2;
    k = (mtn_msb(scaled) - 16) / 2;
    group->beta_mant = (uint32_t)mtn_clamp(inverse_root((int64_t)(scaled >> (2 * k))), 0,
                                           ((int64_t)1 << 17) - 1);
    group->beta_shift = 12 + k + half;
  }

  /* A precoder without power counts as failed */
  if (!power)
    group->failed = 1;

  /* Erased layers, every layer of a failed group */
  for (m = 0; m < MTN_MAX_LAYERS; m++) {
    group->erased[m] = m < job->M && (group->failed || group->w_norm[m] == 0);
    if (group->erased[m])
      erase_mask |= (uint16_t)(1u << m);
  }

  /* Report */
  memset(group->report, 0, sizeof(group->report));
  group->report[0] = (uint8_t)(group_index & 0xFF);
  group->report[1] = (uint8_t)(group_index >> 8);
  group->report[2] = (uint8_t)(group->mode | group->fallback << 3 | group->retries << 4 |
                               group->failed << 6 | group->divergent << 7);
  group->report[3] = (uint8_t)(int8_t)group->a_exp;
  group->report[4] = (uint8_t)(erase_mask & 0xFF);
  group->report[5] = (uint8_t)(erase_mask >> 8);
  group->report[6] = (uint8_t)(group->phi & 0xFF);
  group->report[7] = (uint8_t)(group->phi >> 8);
  put_word(group->report + 8, group->beta_mant | ((uint32_t)layer_exp & 0x7Fu) << 17 |
                                  ((uint32_t)group->beta_shift & 0xFFu) << 24);
  put_word(group->report + 12, power_word);
}

/* ===========================================================================
 * Antenna samples of one RE
 * ========================================================================= */

static int32_t scale_part(const mtn_group_fixed_t *group, int64_t accumulated)
{
  int64_t v = mtn_clamp(mtn_rnd(accumulated, group->beta_shift), -LIMIT26 + 1, LIMIT26 - 1);

  return (int32_t)mtn_clamp(mtn_rnd(v * (int64_t)group->beta_mant, 27), -LIMIT15 + 1,
                            LIMIT15 - 1);
}

void mtn_fixed_downlink_re(const mtn_job_t *job, const mtn_group_fixed_t *group,
                           const mtn_c32_t s[MTN_MAX_LAYERS], uint8_t *record)
{
  int m, n;

  for (n = 0; n < job->N; n++) {
    int64_t re = 0, im = 0;
    int32_t x_re, x_im;

    /* Layers at or above M count as zero */
    for (m = 0; m < job->M; m++) {
      re += (int64_t)group->w[m][n].re * s[m].re - (int64_t)group->w[m][n].im * s[m].im;
      im += (int64_t)group->w[m][n].re * s[m].im + (int64_t)group->w[m][n].im * s[m].re;
    }
    x_re = scale_part(group, re);
    x_im = scale_part(group, im);
    put_word(record + 4 * n, (uint32_t)(uint16_t)(int16_t)x_im << 16 |
                                 (uint32_t)(uint16_t)(int16_t)x_re);
  }
}

/* ===========================================================================
 * Double path
 * ========================================================================= */

double mtn_downlink_target(const mtn_job_t *job)
{
  return (double)job->power_target;
}

/* P = W^T with W = X H^H from the uplink chain at Es = 1, N0 = alpha */
int mtn_double_precoder(const mtn_job_t *job, int group_index, mtn_group_double_t *group,
                        mtn_cd_t p[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS], double *beta)
{
  double power = 0.0;
  int m, n;

  memset(p, 0, sizeof(mtn_cd_t) * MTN_MAX_ANTENNAS * MTN_MAX_LAYERS);
  *beta = 0.0;
  if (!mtn_double_group(job, group_index, group))
    return 0;
  for (n = 0; n < job->N; n++)
    for (m = 0; m < job->M; m++) {
      p[n][m] = group->w[m][n];
      power += p[n][m].re * p[n][m].re + p[n][m].im * p[n][m].im;
    }
  if (!(power > 0.0))
    return 0;
  *beta = sqrt(mtn_downlink_target(job) / power);
  return 1;
}

/* Antenna samples of one RE before rounding, in output units */
void mtn_double_downlink_re(const mtn_job_t *job, mtn_cd_t p[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                            double beta, const mtn_c32_t s[MTN_MAX_LAYERS],
                            mtn_cd_t x[MTN_MAX_ANTENNAS])
{
  int m, n;

  for (n = 0; n < job->N; n++) {
    x[n].re = 0.0;
    x[n].im = 0.0;
    for (m = 0; m < job->M; m++) {
      x[n].re += p[n][m].re * s[m].re - p[n][m].im * s[m].im;
      x[n].im += p[n][m].re * s[m].im + p[n][m].im * s[m].re;
    }
    x[n].re *= beta / SYMBOL_ONE;
    x[n].im *= beta / SYMBOL_ONE;
  }
}

/* ===========================================================================
 * Leakage and power of a precoder
 * ========================================================================= */

/* Solves B X = C for X in place of C, B M x M Hermitian positive definite,
 * C M x N. Returns 0 when B is singular. */
static int solve_hermitian(int M, int N, mtn_cd_t b[MTN_MAX_LAYERS][MTN_MAX_LAYERS],
                           mtn_cd_t c[MTN_MAX_LAYERS][MTN_MAX_ANTENNAS])
{
  int pivot, row, column;

  for (pivot = 0; pivot < M; pivot++) {
    double magnitude = b[pivot][pivot].re * b[pivot][pivot].re +
                       b[pivot][pivot].im * b[pivot][pivot].im;
    mtn_cd_t inverse;

    if (!(magnitude > 0.0))
      return 0;
    inverse.re = b[pivot][pivot].re / magnitude;
    inverse.im = -b[pivot][pivot].im / magnitude;
    for (row = 0; row < M; row++) {
      mtn_cd_t factor;
      if (row == pivot)
        continue;
      factor.re = b[row][pivot].re * inverse.re - b[row][pivot].im * inverse.im;
      factor.im = b[row][pivot].re * inverse.im + b[row][pivot].im * inverse.re;
      for (column = 0; column < M; column++) {
        b[row][column].re -= factor.re * b[pivot][column].re - factor.im * b[pivot][column].im;
        b[row][column].im -= factor.re * b[pivot][column].im + factor.im * b[pivot][column].re;
      }
      for (column = 0; column < N; column++) {
        c[row][column].re -= factor.re * c[pivot][column].re - factor.im * c[pivot][column].im;
        c[row][column].im -= factor.re * c[pivot][column].im + factor.im * c[pivot][column].re;
      }
    }
  }

  /* Only the diagonal of B is left */
  for (pivot = 0; pivot < M; pivot++) {
    double magnitude = b[pivot][pivot].re * b[pivot][pivot].re +
                       b[pivot][pivot].im * b[pivot][pivot].im;
    mtn_cd_t inverse;

    inverse.re = b[pivot][pivot].re / magnitude;
    inverse.im = -b[pivot][pivot].im / magnitude;
    for (column = 0; column < N; column++) {
      mtn_cd_t value = c[pivot][column];
      c[pivot][column].re = value.re * inverse.re - value.im * inverse.im;
      c[pivot][column].im = value.re * inverse.im + value.im * inverse.re;
    }
  }
  return 1;
}

void mtn_precoder_fit_clear(mtn_precoder_fit_t *fit, int N, int M)
{
  memset(fit, 0, sizeof(*fit));
  fit->N = N;
  fit->M = M;
}

void mtn_precoder_fit_add(mtn_precoder_fit_t *fit, const mtn_c32_t s[MTN_MAX_LAYERS],
                          const mtn_cd_t x[MTN_MAX_ANTENNAS])
{
  int i, j, n;

  for (i = 0; i < fit->M; i++) {
    for (j = 0; j < fit->M; j++) {
      fit->ss[i][j].re += (double)s[i].re * s[j].re + (double)s[i].im * s[j].im;
      fit->ss[i][j].im += (double)s[i].im * s[j].re - (double)s[i].re * s[j].im;
    }
    for (n = 0; n < fit->N; n++) {
      fit->sx[i][n].re += x[n].re * s[i].re + x[n].im * s[i].im;
      fit->sx[i][n].im += x[n].im * s[i].re - x[n].re * s[i].im;
    }
  }
  fit->count++;
}

/* Least-squares precoder from the symbols and samples of a group, P^T =
 * (S^* S^T)^-1 S^* X^T, then the leakage and power of H^T P */
int mtn_precoder_fit_figures(mtn_precoder_fit_t *fit,
                             const mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                             double *leakage_db, double *power, double *spread_db)
{
  double strongest = 0.0, weakest = INFINITY;
  mtn_cd_t gram[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_cd_t pt[MTN_MAX_LAYERS][MTN_MAX_ANTENNAS];
  double worst = INFINITY, total = 0.0;
  int i, j, m, n;

  if (fit->count < fit->M)
    return 0;

  /* The normal equations hold conj(S S^H), so P^T comes out directly */
  for (i = 0; i < fit->M; i++)
    for (j = 0; j < fit->M; j++) {
      gram[i][j].re = fit->ss[j][i].re;
      gram[i][j].im = fit->ss[j][i].im;
    }
  memcpy(pt, fit->sx, sizeof(pt));
  if (!solve_hermitian(fit->M, fit->N, gram, pt))
    return 0;

  for (m = 0; m < fit->M; m++)
    for (n = 0; n < fit->N; n++)
      total += pt[m][n].re * pt[m][n].re + pt[m][n].im * pt[m][n].im;

  /* User i receives sum_n h_ni x_n */
  for (i = 0; i < fit->M; i++) {
    double signal = 0.0, leakage = 0.0;
    for (m = 0; m < fit->M; m++) {
      double re = 0.0, im = 0.0, energy;
      for (n = 0; n < fit->N; n++) {
        re += h[n][i].re * pt[m][n].re - h[n][i].im * pt[m][n].im;
        im += h[n][i].re * pt[m][n].im + h[n][i].im * pt[m][n].re;
      }
      energy = re * re + im * im;
      if (m == i)
        signal = energy;
      else
        leakage += energy;
    }
    if (leakage > 0.0 && 10.0 * log10(signal / leakage) < worst)
      worst = 10.0 * log10(signal / leakage);
    strongest = signal > strongest ? signal : strongest;
    weakest = signal < weakest ? signal : weakest;
  }
  *leakage_db = worst;
  *power = total;
  *spread_db = weakest > 0.0 ? 10.0 * log10(strongest / weakest) : INFINITY;
  return 1;
}

/* ===========================================================================
 * Use case 4 figures of a scenario
 * ========================================================================= */

static void record_samples(const mtn_job_t *job, const uint8_t *record,
                           mtn_cd_t x[MTN_MAX_ANTENNAS])
{
  int n;

  for (n = 0; n < job->N; n++) {
    x[n].re = (int16_t)(uint16_t)(record[4 * n] | record[4 * n + 1] << 8);
    x[n].im = (int16_t)(uint16_t)(record[4 * n + 2] | record[4 * n + 3] << 8);
  }
}

int mtn_scenario_downlink_quality(int handle, int source, int *leakage_centi_db,
                                  int *power_centi_db, int *spread_centi_db)
{
  static mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  static mtn_cd_t p[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  static mtn_precoder_fit_t fit;
  double worst_leakage = INFINITY, worst_power = 0.0, worst_spread = 0.0;
  mtn_job_t job;
  int g, t, k, n, measured = 0;

  if (mtn_scenario_job(handle, &job) < 0 || job.status != MTN_STATUS_OK ||
      job.direction != MTN_DIRECTION_DOWNLINK || source < 0 || source > 2 ||
      job.power_target == 0)
    return -1;

  for (g = 0; g < job.G; g++) {
    double beta = 0.0, leakage, power, spread, error;
    int first = g * job.S, size = mtn_job_group_size(&job, g);

    /* Failed groups send nothing */
    if (source == 0 && !mtn_double_precoder(&job, g, &ideal, p, &beta))
      continue;
    if (source >= 1) {
      mtn_fixed_group(&job, g, &fixed);
      if (fixed.failed)
        continue;
    }

    mtn_precoder_fit_clear(&fit, job.N, job.M);
    for (t = 0; t < job.T; t++)
      for (k = first; k < first + size; k++) {
        mtn_c32_t s[MTN_MAX_LAYERS];
        mtn_cd_t x[MTN_MAX_ANTENNAS];
        uint8_t record[MTN_RECORD_BYTES];

        mtn_job_read_symbols(&job, t, k, s);
        if (source == 0) {
          mtn_double_downlink_re(&job, p, beta, s, x);
        } else if (source == 1) {
          mtn_fixed_downlink_re(&job, &fixed, s, record);
          record_samples(&job, record, x);
        } else {
          for (n = 0; n < job.R; n++)
            record[n] = mtn_mem_read_byte(mtn_job_record_addr(&job, t, k) + (uint32_t)n);
          record_samples(&job, record, x);
        }
        mtn_precoder_fit_add(&fit, s, x);
      }

    mtn_job_read_h(&job, g, h);
    if (!mtn_precoder_fit_figures(&fit, h, &leakage, &power, &spread))
      continue;

    /* Symbols are Q2.14, so the fitted precoder is 2^-14 of the true one */
    error = 10.0 * log10(power * SYMBOL_ONE * SYMBOL_ONE / mtn_downlink_target(&job));
    worst_leakage = leakage < worst_leakage ? leakage : worst_leakage;
    worst_power = fabs(error) > fabs(worst_power) ? error : worst_power;
    worst_spread = spread > worst_spread ? spread : worst_spread;
    measured++;
  }
  if (!measured)
    return -2;
  *leakage_centi_db = isinf(worst_leakage) ? 99999 : (int)floor(100.0 * worst_leakage + 0.5);
  *power_centi_db = (int)floor(100.0 * worst_power + 0.5);
  *spread_centi_db = isinf(worst_spread) ? 99999 : (int)floor(100.0 * worst_spread + 0.5);
  return measured;
}

int mtn_scenario_double_precoder(int handle, int group, double *precoder, double *beta)
{
  static mtn_group_double_t ideal;
  static mtn_cd_t p[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  mtn_job_t job;
  int m, n;

  if (mtn_scenario_job(handle, &job) < 0 || !job.geometry_ok || group < 0 || group >= job.G ||
      job.direction != MTN_DIRECTION_DOWNLINK)
    return -1;
  if (!mtn_double_precoder(&job, group, &ideal, p, beta))
    return -2;
  for (n = 0; n < job.N; n++)
    for (m = 0; m < job.M; m++) {
      precoder[2 * (n * job.M + m)] = p[n][m].re;
      precoder[2 * (n * job.M + m) + 1] = p[n][m].im;
    }
  return job.M;
}

int mtn_scenario_double_erased(int handle, int group)
{
  static mtn_group_double_t ideal;
  static mtn_cd_t p[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  mtn_job_t job;
  double beta;
  int mask = 0, m, n;

  if (mtn_scenario_job(handle, &job) < 0 || !job.geometry_ok || group < 0 || group >= job.G ||
      job.direction != MTN_DIRECTION_DOWNLINK)
    return -1;
  if (!mtn_double_precoder(&job, group, &ideal, p, &beta))
    return (1 << job.M) - 1;
  for (m = 0; m < job.M; m++) {
    double column = 0.0;
    for (n = 0; n < job.N; n++)
      column += p[n][m].re * p[n][m].re + p[n][m].im * p[n][m].im;
    if (!(column > 0.0))
      mask |= 1 << m;
  }
  return mask;
}

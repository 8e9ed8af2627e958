/* =============================================================================
 * mtn_accuracy_test.c
 * Bit-true SINR against the double path
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"
#include "mtn_test_jobs.h"

static void test_sinr_sweep(void)
{
  static const int layer_counts[4] = { 2, 4, 8, 16 };
  static const int snrs[3] = { 0, 2000, 3500 };
  char name[128];
  int code, index, level;

  for (level = 0; level < 3; level++)
    for (code = 0; code < 3; code++)
      for (index = 0; index < 4; index++) {
        job_spec_t spec = default_spec();
        int handle, layer, case_worst = 0;

        if (layer_counts[index] * 2 > (16 << code))
          continue;
        spec.antenna_code = code;
        spec.layers = layer_counts[index];
        spec.modulation = 0xFFFFFFFFu;
        spec.group_size = 12;
        spec.subcarriers = 120;
        spec.symbols = 1;
        spec.noise = mtn_noise_field_for_snr(snrs[level]);
        mtn_mem_reset();
        handle = build(&spec, (uint32_t)(100 + 10 * code + index), MTN_CHANNEL_RAYLEIGH,
                       snrs[level]);
        for (layer = 0; layer < spec.layers; layer++) {
          int difference = abs(mtn_scenario_sinr_centi_db(handle, layer, 1) -
                               mtn_scenario_sinr_centi_db(handle, layer, 0));
          case_worst = difference > case_worst ? difference : case_worst;
        }
        snprintf(name, sizeof(name),
                 "SNR %2d dB N %2d M %2d: double SINR %.2f dB, largest difference %.2f dB",
                 snrs[level] / 100, 16 << code, spec.layers,
                 mtn_scenario_sinr_centi_db(handle, 0, 0) / 100.0, case_worst / 100.0);
        expect(case_worst <= 20, name);
        mtn_scenario_release(handle);
      }
}

static void test_sinr_sweep_series(void)
{
  static const int layer_counts[4] = { 2, 4, 8, 16 };
  static const int snrs[3] = { 0, 2000, 3500 };
  static const int modes[3] = { MTN_INV_MATCHED, MTN_INV_NEUMANN, MTN_INV_NEUMANN };
  static const int terms[3] = { 1, 2, 3 };
  static const char *const names[3] = { "MF", "Neumann k 2", "Neumann k 3" };
  char name[160];
  int route, code, index, level;

  for (route = 0; route < 3; route++)
    for (level = 0; level < 3; level++)
      for (code = 0; code < 3; code++)
        for (index = 0; index < 4; index++) {
          job_spec_t spec = default_spec();
          int handle, layer, groups = 0, case_worst = 0;

          if (layer_counts[index] * 2 > (16 << code))
            continue;
          spec.antenna_code = code;
          spec.layers = layer_counts[index];
          spec.modulation = 0xFFFFFFFFu;
          spec.group_size = 12;
          spec.subcarriers = 240;
          spec.symbols = 1;
          spec.inverse_mode = modes[route];
          spec.neumann_terms = route ? terms[route] : 2;
          spec.noise = mtn_noise_field_for_snr(snrs[level]);
          mtn_mem_reset();
          handle = build(&spec, (uint32_t)(300 + 10 * code + index), MTN_CHANNEL_RAYLEIGH,
                         snrs[level]);
          for (layer = 0; layer < spec.layers; layer++) {
            int ideal = mtn_scenario_sinr_stable_centi_db(handle, layer, 0, &groups);
            int fixed = mtn_scenario_sinr_stable_centi_db(handle, layer, 1, &groups);
            int difference = abs(fixed - ideal);
            case_worst = difference > case_worst ? difference : case_worst;
          }
          if (groups == 0) {
            printf("  %s SNR %2d dB N %2d M %2d: no group with phi below 1\n", names[route],
                   snrs[level] / 100, 16 << code, spec.layers);
            mtn_scenario_release(handle);
            continue;
          }
          snprintf(name, sizeof(name),
                   "%s SNR %2d dB N %2d M %2d, %2d groups: double SINR %.2f dB, "
                   "largest difference %.2f dB",
                   names[route], snrs[level] / 100, 16 << code, spec.layers, groups,
                   mtn_scenario_sinr_stable_centi_db(handle, 0, 0, &groups) / 100.0,
                   case_worst / 100.0);
          expect(case_worst <= 20, name);
          mtn_scenario_release(handle);
        }
}

static void test_zero_column(void)
{
  static mtn_group_fixed_t fixed;
  job_spec_t spec = default_spec();
  mtn_job_t job;
  int handle, groups, retries, failures, flags, errors, i, spread = 0;

  /* Noiseless samples, noise term at 10 dB */
  spec.noise = mtn_noise_field_for_snr(1000);
  mtn_mem_reset();
  handle = build(&spec, 14, MTN_CHANNEL_ZERO_COL, MTN_SNR_NOISELESS);
  mtn_scenario_write_expected(handle);
  mtn_scenario_job(handle, &job);
  mtn_fixed_group(&job, 0, &fixed);
  for (i = 0; i < job.M; i++)
    if (abs(fixed.rinv_exp[i] - fixed.rinv_exp[1]) > spread)
      spread = abs(fixed.rinv_exp[i] - fixed.rinv_exp[1]);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  errors = mtn_scenario_sign_errors(handle);
  printf("  zero column: rinv_exp spread %d, sign errors outside layer 1: %d of %d bits\n",
         spread, errors, job.T * job.K * (job.R - job.bits[1]));
  expect(failures == 0 && fixed.erased[1] && !fixed.erased[0] && errors == 0,
         "zero column erases only its own layer");
  mtn_scenario_release(handle);
}

/* ---------------------------------------------------------------------------
 * Neumann tail probability
 * ------------------------------------------------------------------------- */

#define TAIL_GROUPS     4000
#define TAIL_CONFIDENCE 0.99

static uint64_t tail_state = 0x9E3779B97F4A7C15ULL;

static double tail_uniform(void)
{
  tail_state ^= tail_state << 13;
  tail_state ^= tail_state >> 7;
  tail_state ^= tail_state << 17;
  return ((double)(tail_state >> 11) + 0.5) / 9007199254740992.0;
}

static double tail_gaussian(void)
{
  return sqrt(-2.0 * log(tail_uniform())) * cos(6.283185307179586 * tail_uniform());
}

/* log of the binomial probability of exactly count successes */
static double log_binomial(int trials, int count, double p)
{
  return lgamma(trials + 1.0) - lgamma(count + 1.0) - lgamma(trials - count + 1.0) +
         count * log(p) + (trials - count) * log1p(-p);
}

/* Clopper-Pearson upper limit: the p at which count or fewer successes
 * have probability 1 - confidence */
static double upper_limit(int trials, int count, double confidence)
{
  double low = (double)count / trials, high = 1.0;
  int step, c;

  if (count >= trials)
    return 1.0;
  for (step = 0; step < 60; step++) {
    double middle = 0.5 * (low + high), cumulative = 0.0;
    for (c = 0; c <= count; c++)
      cumulative += exp(log_binomial(trials, c, middle));
    if (cumulative > 1.0 - confidence)
      low = middle;
    else
      high = middle;
  }
  return high;
}

static double theta_energy(const mtn_group_double_t *group)
{
  double total = 0.0;
  int i, j, k;

  for (i = 0; i < group->M; i++)
    for (j = 0; j < group->M; j++) {
      double re = i == j ? 1.0 : 0.0, im = 0.0;
      for (k = 0; k < group->M; k++) {
        re -= group->inverse[i][k].re * group->a[k][j].re -
              group->inverse[i][k].im * group->a[k][j].im;
        im -= group->inverse[i][k].re * group->a[k][j].im +
              group->inverse[i][k].im * group->a[k][j].re;
      }
      total += re * re + im * im;
    }
  return total;
}

static void test_neumann_tail(void)
{
  static const int layer_counts[4] = { 2, 4, 8, 16 };
  static const double bounds[3] = { 0.5, 0.1, 0.01 };
  static mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  static mtn_group_double_t group;
  char name[192];
  int code, index, terms, level, draw, n, m;

  for (code = 0; code < 3; code++)
    for (index = 0; index < 4; index++) {
      int N = 16 << code, M = layer_counts[index];
      double constant = mtn_bound_constant(N, M);
      double phi_sum = 0.0, phi_square = 0.0, expected_phi, deviation;
      int exceed[2][3] = { { 0 } }, inequality_ok = 1;
      mtn_job_t job;

      if (M > N)
        continue;
      memset(&job, 0, sizeof(job));
      job.N = N;
      job.M = M;
      job.es = 32768;
      job.noise = 0;
      job.inverse_mode = MTN_INV_NEUMANN;

      for (draw = 0; draw < TAIL_GROUPS; draw++) {
        for (n = 0; n < N; n++)
          for (m = 0; m < M; m++) {
            h[n][m].re = (int32_t)floor(512.0 * tail_gaussian() + 0.5);
            h[n][m].im = (int32_t)floor(512.0 * tail_gaussian() + 0.5);
          }
        for (terms = 2; terms <= 3; terms++) {
          double energy;
          job.neumann_terms = terms;
          if (!mtn_double_solve(&job, h, &group))
            continue;
          energy = theta_energy(&group);

          /* ||Theta_k A||_F^2 <= phi^k holds for every group */
          if (energy > pow(group.phi, terms) * (1.0 + 1e-9))
            inequality_ok = 0;
          for (level = 0; level < 3; level++)
            if (energy > pow(constant / bounds[level], terms))
              exceed[terms - 2][level]++;
        }
        phi_sum += group.phi;
        phi_square += group.phi * group.phi;
      }

      /* At N0 = 0 the mean of phi is M (M - 1) / (N - 1) */
      expected_phi = M * (M - 1.0) / (N - 1.0);
      deviation = sqrt((phi_square - phi_sum * phi_sum / TAIL_GROUPS) / (TAIL_GROUPS - 1.0) /
                       TAIL_GROUPS);
      snprintf(name, sizeof(name),
               "tail N %2d M %2d: mean phi %.3f, expected %.3f, C(N, M) %.3f, "
               "||Theta_k A||_F^2 <= phi^k", N, M, phi_sum / TAIL_GROUPS, expected_phi,
               constant);
      expect(inequality_ok && fabs(phi_sum / TAIL_GROUPS - expected_phi) <= 5.0 * deviation,
             name);

      for (terms = 2; terms <= 3; terms++)
        for (level = 0; level < 3; level++) {
          double limit = upper_limit(TAIL_GROUPS, exceed[terms - 2][level], TAIL_CONFIDENCE);
          snprintf(name, sizeof(name),
                   "tail N %2d M %2d k %d alpha_T %.3g: %d of %d groups above, "
                   "99%% upper limit %.2e, bound %.2g",
                   N, M, terms, pow(constant / bounds[level], terms), exceed[terms - 2][level],
                   TAIL_GROUPS, limit, bounds[level]);
          expect(limit < bounds[level], name);
        }
    }
}

/* ---------------------------------------------------------------------------
 * Use case 4: zero-forcing leakage and power
 * ------------------------------------------------------------------------- */

static void test_downlink_leakage(void)
{
  static const char *const sources[2] = { "double", "bit-true" };
  job_spec_t spec = default_spec();
  char name[160];
  int handle, source, leakage, power, spread, groups;

  spec.direction = MTN_DIRECTION_DOWNLINK;
  spec.antenna_code = 2;
  spec.layers = 8;
  spec.group_size = 6;
  spec.subcarriers = 120;
  spec.symbols = 14;
  spec.modulation = 0xE4E4u;
  spec.noise = 0;
  spec.power_target = 64u * 4096u * 4096u;
  mtn_mem_reset();
  handle = build(&spec, 400, MTN_CHANNEL_RAYLEIGH, MTN_SNR_NOISELESS);
  for (source = 0; source < 2; source++) {
    groups = mtn_scenario_downlink_quality(handle, source, &leakage, &power, &spread);
    snprintf(name, sizeof(name),
             "use case 4 %s, %d groups: leakage at least %.2f dB below signal, "
             "power within %.2f dB of target, user gains within %.2f dB",
             sources[source], groups, leakage / 100.0, abs(power) / 100.0, spread / 100.0);
    expect(groups == 20 && leakage >= 3500 && abs(power) <= 10 && spread <= 10, name);
  }
  mtn_scenario_release(handle);
}

int main(void)
{
  test_sinr_sweep();
  test_sinr_sweep_series();
  test_zero_column();
  test_neumann_tail();
  test_downlink_leakage();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

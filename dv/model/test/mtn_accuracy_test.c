/* =============================================================================
 * mtn_accuracy_test.c
 * Bit-true SINR against the double path
 * ============================================================================= */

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

int main(void)
{
  test_sinr_sweep();
  test_zero_column();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

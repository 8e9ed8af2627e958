/* =============================================================================
 * mtn_group.c
 * One group and one RE through every unit
 * ============================================================================= */

#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"

/* ---------------------------------------------------------------------------
 * Group
 * ------------------------------------------------------------------------- */

int mtn_fixed_group(const mtn_job_t *job, int group_index, mtn_group_fixed_t *group)
{
  static mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  static mtn_c32_t white[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  static mtn_c32_t basis[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  mtn_c32_t (*gram_input)[MTN_MAX_LAYERS] = h;
  mtn_c32_t (*slot)[MTN_MAX_LAYERS] = h;
  const mtn_job_t *matrix_job = job;
  mtn_job_t whitened_job;

  memset(group, 0, sizeof(*group));
  group->M = job->M;
  group->N = job->N;
  mtn_job_read_h(job, group_index, h);

  /* Whitening, or plain MMSE for a failed span */
  if (job->irc_enable) {
    const mtn_cov_factor_t *factor = mtn_fixed_covariance(job, group_index / job->span_length);
    group->cov_retries = factor->retries;
    group->cov_failed = factor->failed;
    if (!factor->failed) {
      mtn_fixed_whiten(job, factor, h, white, basis, &group->b_exponent, &group->norm_shift);
      group->whitened = 1;
      whitened_job = *job;
      whitened_job.noise = MTN_WHITENED_NOISE;
      matrix_job = &whitened_job;
      gram_input = white;
      slot = basis;
    }
  }
  mtn_fixed_gram(matrix_job, gram_input, group);

  /* Route */
  mtn_fixed_monitor(matrix_job, group);
  if (group->mode == MTN_INV_CHOLESKY) {
    mtn_fixed_cholesky(matrix_job, group);
    mtn_fixed_former(matrix_job, slot, group);
  } else {
    mtn_fixed_neumann(matrix_job, slot, group);
  }

  /* Constants */
  if (job->direction == MTN_DIRECTION_DOWNLINK)
    mtn_fixed_normalize_group(job, group_index, group);
  else
    mtn_fixed_demap_group(job, group_index, group);
  return 0;
}

/* ---------------------------------------------------------------------------
 * RE
 * ------------------------------------------------------------------------- */

void mtn_fixed_re(const mtn_job_t *job, const mtn_group_fixed_t *group, int symbol,
                  int subcarrier, uint8_t *record)
{
  mtn_c32_t y[MTN_MAX_ANTENNAS];
  mtn_c32_t s[MTN_MAX_LAYERS];
  mtn_c64_t z[MTN_MAX_LAYERS];

  if (job->direction == MTN_DIRECTION_DOWNLINK) {
    mtn_job_read_symbols(job, symbol, subcarrier, s);
    mtn_fixed_downlink_re(job, group, s, record);
  } else {
    mtn_job_read_y(job, symbol, subcarrier, y);
    mtn_fixed_apply(job, group, y, z);
    mtn_fixed_demap_re(job, group, z, (int8_t *)record);
  }
}

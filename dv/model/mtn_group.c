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

  memset(group, 0, sizeof(*group));
  group->M = job->M;
  group->N = job->N;
  mtn_job_read_h(job, group_index, h);
  mtn_fixed_gram(job, h, group);

  /* Route */
  mtn_fixed_monitor(job, group);
  if (group->mode == MTN_INV_CHOLESKY) {
    mtn_fixed_cholesky(job, group);
    mtn_fixed_former(job, h, group);
  } else {
    mtn_fixed_neumann(job, h, group);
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

/* =============================================================================
 * mtn_monitor.c
 * Bit-true conditioning monitor and group route
 * ============================================================================= */

#include "mtn_model.h"
#include "mtn_model_int.h"

#define PHI_MAX   0xFFFFu
#define PHI_ONE   256u
#define TINY_DIAG 16

/* ---------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */

static int bitlen(uint64_t value)
{
  return value ? mtn_msb(value) + 1 : 0;
}

static uint64_t square_term(int64_t value)
{
  return (uint64_t)(value * value) >> 8;
}

/* ---------------------------------------------------------------------------
 * Diagonal reciprocal, shared with the Neumann unit
 * ------------------------------------------------------------------------- */

int mtn_fixed_diagonal_recip(int64_t diagonal, int *position, uint64_t *reciprocal)
{
  uint64_t value;

  if (diagonal <= TINY_DIAG)
    return 0;
  *position = mtn_msb((uint64_t)diagonal);
  value = mtn_recip((uint64_t)diagonal << (17 - *position));
  *reciprocal = value > 131071u ? 131071u : value;
  return 1;
}

/* ---------------------------------------------------------------------------
 * Job bound
 * ------------------------------------------------------------------------- */

/* ceil(2^24 C(N, M)) computed from its formula, independent of the table */
uint32_t mtn_neumann_bound_q24(int N, int M)
{
  uint64_t numerator = ((uint64_t)1 << 25) * (uint64_t)(M * M) * (uint64_t)(N + 1);
  uint64_t denominator = (uint64_t)(N - 4) * (uint64_t)(N - 4);

  return (uint32_t)((numerator + denominator - 1) / denominator);
}

int mtn_fixed_bound_ok(const mtn_job_t *job)
{
  return (uint64_t)mtn_neumann_bound_q24(job->N, job->M) <=
         (uint64_t)job->neumann_tau * job->neumann_level;
}

/* ---------------------------------------------------------------------------
 * Monitor
 * ------------------------------------------------------------------------- */

void mtn_fixed_monitor(const mtn_job_t *job, mtn_group_fixed_t *group)
{
  uint64_t phi = 0;
  int M = job->M;
  int tiny = 0;
  int i, j, terms;

  for (i = 0; i < M; i++) {
    uint64_t off = 0, rc, q, om, t;
    int p, so, u;

    for (j = 0; j < M; j++)
      if (j != i)
        off += square_term(group->a[i][j].re) + square_term(group->a[i][j].im);

    /* A tiny row adds nothing, because the series erases it */
    if (!mtn_fixed_diagonal_recip(group->a[i][i].re, &p, &rc)) {
      tiny++;
      continue;
    }
    q = (uint64_t)mtn_rnd((int64_t)(rc * rc), 17);
    so = bitlen(off) - 17;
    so = so < 0 ? 0 : so;
    om = off >> so;
    u = 1 + 2 * p - so;
    t = (uint64_t)mtn_rnd((int64_t)(om * q), u);
    phi += t > PHI_MAX ? PHI_MAX : t;
  }
  if (tiny == M)
    phi = PHI_MAX;
  group->phi = (uint32_t)(phi > PHI_MAX ? PHI_MAX : phi);
  group->divergent = group->phi >= PHI_ONE;
  group->fallback = 0;

  /* Route */
  terms = job->neumann_terms < 2 ? 2 : job->neumann_terms;
  switch (job->inverse_mode) {
  case MTN_INV_MATCHED:
  case MTN_INV_NEUMANN:
    if (job->fallback_enable && group->divergent) {
      group->mode = MTN_INV_CHOLESKY;
      group->terms = 0;
      group->fallback = 1;
    } else {
      group->mode = job->inverse_mode;
      group->terms = job->inverse_mode == MTN_INV_MATCHED ? 1 : terms;
    }
    break;
  case MTN_INV_AUTO:
    if (mtn_fixed_bound_ok(job) && !group->divergent && group->phi <= job->neumann_level) {
      group->mode = MTN_INV_NEUMANN;
      group->terms = terms;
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
}

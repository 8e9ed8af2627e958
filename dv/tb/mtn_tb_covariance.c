/* =============================================================================
 * mtn_tb_covariance.c
 * Pivot steps of a span's factor attempts
 * ============================================================================= */

#include "../model/mtn_model.h"
#include "../model/mtn_model_int.h"

#ifdef __cplusplus
extern "C" {
#endif
int mtn_tb_span_steps(int handle, int span, int *steps);
#ifdef __cplusplus
}
#endif

/* Step at which each attempt of the span ended in the model, N for an
 * attempt whose pivots all passed and -1 for an attempt not made. Returns
 * the span's retries, or -1 for a job without IRC or a bad span. */
int mtn_tb_span_steps(int handle, int span, int *steps)
{
  const mtn_cov_factor_t *factor;
  mtn_job_t job;
  int attempt;

  if (mtn_scenario_job(handle, &job) < 0 || !job.irc_enable || job.status != MTN_STATUS_OK ||
      span < 0 || span >= job.spans)
    return -1;
  factor = mtn_fixed_covariance(&job, span);
  for (attempt = 0; attempt < 3; attempt++)
    steps[attempt] = attempt <= factor->retries ? factor->steps[attempt] : -1;
  return factor->retries;
}

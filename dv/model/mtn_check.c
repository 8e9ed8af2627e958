/* =============================================================================
 * mtn_check.c
 * Job walk, image comparison and accuracy figures
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"

#define MAX_PRINTED 8

/* ---------------------------------------------------------------------------
 * Mismatch reporting
 * ------------------------------------------------------------------------- */

typedef struct {
  const mtn_job_t *job;
  int              handle;
  int              errors;
} check_t;

static void mismatch(check_t *check, const char *what, uint32_t addr, int expected, int actual,
                     int count)
{
  if (check->errors < MAX_PRINTED)
    printf("model: scenario %d %s at 0x%08x: expected 0x%02x, image 0x%02x, written %d times\n",
           check->handle, what, (unsigned)addr, expected & 0xFF, actual & 0xFF, count);
  else if (check->errors == MAX_PRINTED)
    printf("model: scenario %d further mismatches not printed\n", check->handle);
  check->errors++;
}

static void compare_bytes(check_t *check, const char *what, uint32_t addr, const uint8_t *expected,
                          int length)
{
  int byte;

  for (byte = 0; byte < length; byte++) {
    uint32_t where = addr + (uint32_t)byte;
    int count = mtn_mem_write_count(where);
    int actual = mtn_mem_read_byte(where);
    if (count != 1 || actual != expected[byte])
      mismatch(check, what, where, expected[byte], actual, count);
  }
}

/* ---------------------------------------------------------------------------
 * Expected regions
 * ------------------------------------------------------------------------- */

static int in_outputs(const mtn_job_t *job, uint32_t addr)
{
  int64_t offset;
  int t;

  if (job->status != MTN_STATUS_OK)
    return 0;
  if (job->report_base != 0) {
    offset = (int64_t)addr - (int64_t)job->report_base;
    if (offset >= 0 && offset < (int64_t)MTN_REPORT_BYTES * job->G)
      return 1;
  }
  for (t = 0; t < job->T; t++) {
    offset = (int64_t)addr - (int64_t)job->output_base - (int64_t)t * job->output_stride;
    if (offset >= 0 && offset < (int64_t)job->K * job->R)
      return 1;
  }
  return 0;
}

static void visit_written(uint32_t addr, int count, void *context)
{
  check_t *check = (check_t *)context;

  if (!in_outputs(check->job, addr))
    mismatch(check, "stray write", addr, 0, mtn_mem_read_byte(addr), count);
}

/* ---------------------------------------------------------------------------
 * Job walk
 * ------------------------------------------------------------------------- */

typedef void (*record_fn)(const mtn_job_t *job, const mtn_group_fixed_t *group, int t, int k,
                          const int8_t *record, void *context);
typedef void (*report_fn)(const mtn_job_t *job, int g, const mtn_group_fixed_t *group,
                          void *context);

static int walk_job(const mtn_job_t *job, record_fn on_record, report_fn on_report, void *context)
{
  static mtn_group_fixed_t group;
  uint8_t record[MTN_RECORD_BYTES];
  int g, t, k;

  if (job->status != MTN_STATUS_OK)
    return 0;
  for (g = 0; g < job->G; g++) {
    int first = g * job->S;
    int size = mtn_job_group_size(job, g);

    mtn_fixed_group(job, g, &group);
    if (on_report)
      on_report(job, g, &group, context);
    if (!on_record)
      continue;
    for (t = 0; t < job->T; t++)
      for (k = first; k < first + size; k++) {
        mtn_fixed_re(job, &group, t, k, record);
        on_record(job, &group, t, k, (const int8_t *)record, context);
      }
  }
  return job->G;
}

/* ---------------------------------------------------------------------------
 * Image check
 * ------------------------------------------------------------------------- */

static void check_record(const mtn_job_t *job, const mtn_group_fixed_t *group, int t, int k,
                         const int8_t *record, void *context)
{
  (void)group;
  compare_bytes((check_t *)context,
                job->direction == MTN_DIRECTION_DOWNLINK ? "antenna byte" : "LLR byte",
                mtn_job_record_addr(job, t, k), (const uint8_t *)record, job->R);
}

static void check_report(const mtn_job_t *job, int g, const mtn_group_fixed_t *group,
                         void *context)
{
  if (job->report_base != 0)
    compare_bytes((check_t *)context, "report byte", job->report_base + MTN_REPORT_BYTES * (uint32_t)g,
                  group->report, MTN_REPORT_BYTES);
}

int mtn_scenario_check(int handle)
{
  mtn_job_t job;
  check_t check;

  if (mtn_scenario_job(handle, &job) < 0) {
    printf("model: scenario %d does not exist\n", handle);
    return 1;
  }
  check.job = &job;
  check.handle = handle;
  check.errors = 0;
  walk_job(&job, check_record, check_report, &check);
  mtn_mem_for_each_written(visit_written, &check);
  if (check.errors)
    printf("model: scenario %d has %d mismatches\n", handle, check.errors);
  return check.errors;
}

/* ---------------------------------------------------------------------------
 * Partial image of a job that ended early
 * ------------------------------------------------------------------------- */

/* Written bytes only, each written once and with the job's own value */
static void compare_written(check_t *check, const char *what, uint32_t addr,
                            const uint8_t *expected, int length)
{
  int byte;

  for (byte = 0; byte < length; byte++) {
    uint32_t where = addr + (uint32_t)byte;
    int count = mtn_mem_write_count(where);
    int actual = mtn_mem_read_byte(where);
    if (count == 0)
      continue;
    if (count != 1 || actual != expected[byte])
      mismatch(check, what, where, expected[byte], actual, count);
  }
}

static int any_written(uint32_t addr, int length)
{
  int byte;

  for (byte = 0; byte < length; byte++)
    if (mtn_mem_write_count(addr + (uint32_t)byte))
      return 1;
  return 0;
}

/* The model runs only the groups with a written byte, so a job ended early
 * in a long slot costs no more than the part it wrote. */
static int group_written(const mtn_job_t *job, int g)
{
  int first = g * job->S;
  int size = mtn_job_group_size(job, g);
  int t;

  if (job->report_base != 0 &&
      any_written(job->report_base + MTN_REPORT_BYTES * (uint32_t)g, MTN_REPORT_BYTES))
    return 1;
  for (t = 0; t < job->T; t++)
    if (any_written(mtn_job_record_addr(job, t, first), size * job->R))
      return 1;
  return 0;
}

int mtn_scenario_check_partial(int handle)
{
  static mtn_group_fixed_t group;
  uint8_t record[MTN_RECORD_BYTES];
  const char *what;
  mtn_job_t job;
  check_t check;
  int g, t, k;

  if (mtn_scenario_job(handle, &job) < 0) {
    printf("model: scenario %d does not exist\n", handle);
    return 1;
  }
  check.job = &job;
  check.handle = handle;
  check.errors = 0;
  if (job.status != MTN_STATUS_OK)
    return 0;
  what = job.direction == MTN_DIRECTION_DOWNLINK ? "partial antenna byte" : "partial LLR byte";
  for (g = 0; g < job.G; g++) {
    int first = g * job.S;
    int size = mtn_job_group_size(&job, g);

    if (!group_written(&job, g))
      continue;
    mtn_fixed_group(&job, g, &group);
    if (job.report_base != 0)
      compare_written(&check, "partial report byte",
                      job.report_base + MTN_REPORT_BYTES * (uint32_t)g, group.report,
                      MTN_REPORT_BYTES);
    for (t = 0; t < job.T; t++)
      for (k = first; k < first + size; k++) {
        uint32_t addr = mtn_job_record_addr(&job, t, k);
        if (!any_written(addr, job.R))
          continue;
        mtn_fixed_re(&job, &group, t, k, record);
        compare_written(&check, what, addr, record, job.R);
      }
  }
  if (check.errors)
    printf("model: scenario %d has %d mismatches in its partial output\n", handle,
           check.errors);
  return check.errors;
}

int mtn_scenario_expected_status(int handle)
{
  mtn_job_t job;

  if (mtn_scenario_job(handle, &job) < 0)
    return -1;
  return job.status;
}

/* ---------------------------------------------------------------------------
 * Expected outputs written as a design would
 * ------------------------------------------------------------------------- */

static void write_bytes(uint32_t addr, const uint8_t *bytes, int length)
{
  while (length > 0) {
    uint32_t beat = addr & ~63u;
    uint32_t data[16] = { 0 };
    uint32_t strobe[2] = { 0, 0 };
    int offset = (int)(addr - beat);

    for (; offset < 64 && length > 0; offset++, length--, addr++, bytes++) {
      data[offset / 4] |= (uint32_t)*bytes << (8 * (offset % 4));
      strobe[offset / 32] |= 1u << (offset % 32);
    }
    mtn_mem_write_beat(beat, data, strobe);
  }
}

static void write_record(const mtn_job_t *job, const mtn_group_fixed_t *group, int t, int k,
                         const int8_t *record, void *context)
{
  (void)group;
  (void)context;
  write_bytes(mtn_job_record_addr(job, t, k), (const uint8_t *)record, job->R);
}

static void write_report(const mtn_job_t *job, int g, const mtn_group_fixed_t *group,
                         void *context)
{
  (void)context;
  if (job->report_base != 0)
    write_bytes(job->report_base + MTN_REPORT_BYTES * (uint32_t)g, group->report,
                MTN_REPORT_BYTES);
}

int mtn_scenario_write_expected(int handle)
{
  mtn_job_t job;

  if (mtn_scenario_job(handle, &job) < 0)
    return -1;
  return walk_job(&job, write_record, write_report, NULL);
}

/* ---------------------------------------------------------------------------
 * Completion summary
 * ------------------------------------------------------------------------- */

typedef struct {
  int retries;
  int failures;
  int flags;
  int cov_restarts;
  int cov_fallbacks;
  int span;
} summary_t;

static void sum_report(const mtn_job_t *job, int g, const mtn_group_fixed_t *group, void *context)
{
  summary_t *summary = (summary_t *)context;
  int i;

  summary->retries += group->retries;
  if (group->retries)
    summary->flags |= MTN_FLAG_RETRY;
  if (group->failed) {
    summary->failures++;
    summary->flags |= MTN_FLAG_FAILED;
  }

  /* A failed group has every layer erased */
  for (i = 0; i < job->M; i++)
    if (group->erased[i])
      summary->flags |= MTN_FLAG_ERASED;

  if (group->divergent)
    summary->flags |= MTN_FLAG_DIVERGENCE;
  if (group->fallback)
    summary->flags |= MTN_FLAG_FALLBACK;

  /* Restarts count once per span, at its first group */
  if (group->cov_retries)
    summary->flags |= MTN_FLAG_COV_RETRY;
  if (group->cov_failed) {
    summary->flags |= MTN_FLAG_COV_FAILED;
    summary->cov_fallbacks++;
  }
  if (job->irc_enable && g / job->span_length != summary->span) {
    summary->span = g / job->span_length;
    summary->cov_restarts += group->cov_retries;
  }
}

int mtn_scenario_summary(int handle, int *groups, int *retries, int *failures, int *flags)
{
  summary_t summary = { 0, 0, 0, 0, 0, -1 };
  mtn_job_t job;

  if (mtn_scenario_job(handle, &job) < 0)
    return -1;
  *groups = walk_job(&job, NULL, sum_report, &summary);
  *retries = summary.retries;
  *failures = summary.failures;
  *flags = summary.flags;
  return 0;
}

int mtn_scenario_irc_summary(int handle, int *cov_restarts, int *cov_fallbacks)
{
  summary_t summary = { 0, 0, 0, 0, 0, -1 };
  mtn_job_t job;

  if (mtn_scenario_job(handle, &job) < 0)
    return -1;
  walk_job(&job, NULL, sum_report, &summary);
  *cov_restarts = summary.cov_restarts;
  *cov_fallbacks = summary.cov_fallbacks;
  return 0;
}

int mtn_scenario_group_report(int handle, int group, uint32_t words[16])
{
  static mtn_group_fixed_t fixed;
  mtn_job_t job;
  int word;

  if (mtn_scenario_job(handle, &job) < 0 || job.status != MTN_STATUS_OK || group < 0 ||
      group >= job.G)
    return -1;
  mtn_fixed_group(&job, group, &fixed);
  for (word = 0; word < 16; word++)
    words[word] = (uint32_t)fixed.report[4 * word] | (uint32_t)fixed.report[4 * word + 1] << 8 |
                  (uint32_t)fixed.report[4 * word + 2] << 16 |
                  (uint32_t)fixed.report[4 * word + 3] << 24;
  return 0;
}

/* ---------------------------------------------------------------------------
 * Signs against the transmitted bits
 * ------------------------------------------------------------------------- */

static int label_bit(int label, int bits, int index)
{
  return (label >> (bits - 1 - index)) & 1;
}

typedef struct {
  const mtn_scenario_t *scenario;
  int                   errors;
} signs_t;

static void sign_record(const mtn_job_t *job, const mtn_group_fixed_t *group, int t, int k,
                        const int8_t *record, void *context)
{
  signs_t *signs = (signs_t *)context;
  uint32_t addr = mtn_job_record_addr(job, t, k);
  int i, bit, offset = 0;

  (void)record;
  for (i = 0; i < job->M; i++) {
    int label = mtn_scenario_label(signs->scenario, job, t, k, i);
    for (bit = 0; bit < job->bits[i] && !group->erased[i]; bit++) {
      int8_t llr = (int8_t)mtn_mem_read_byte(addr + (uint32_t)(offset + bit));
      int sent = label_bit(label, job->bits[i], bit);
      if (llr == 0 || (llr > 0) != (sent == 0))
        signs->errors++;
    }
    offset += job->bits[i];
  }
}

int mtn_scenario_sign_errors(int handle)
{
  signs_t signs;
  mtn_job_t job;

  signs.scenario = mtn_scenario_get(handle);
  if (mtn_scenario_job(handle, &job) < 0 || !mtn_scenario_has_labels(signs.scenario, &job) ||
      job.direction != MTN_DIRECTION_UPLINK)
    return -1;
  signs.errors = 0;
  walk_job(&job, sign_record, NULL, &signs);
  return signs.errors;
}

/* ---------------------------------------------------------------------------
 * Double path figures
 * ------------------------------------------------------------------------- */

int mtn_scenario_double_group(int handle, int group, double *a, double *l, double *inverse)
{
  static mtn_group_double_t result;
  mtn_job_t job;
  int i, j;

  if (mtn_scenario_job(handle, &job) < 0 || !job.geometry_ok || group < 0 || group >= job.G)
    return -1;
  if (!mtn_double_group(&job, group, &result))
    return -2;
  for (i = 0; i < job.M; i++)
    for (j = 0; j < job.M; j++) {
      int at = 2 * (i * job.M + j);
      a[at] = result.a[i][j].re;
      a[at + 1] = result.a[i][j].im;
      l[at] = result.l[i][j].re;
      l[at + 1] = result.l[i][j].im;
      inverse[at] = result.inverse[i][j].re;
      inverse[at + 1] = result.inverse[i][j].im;
    }
  return job.M;
}

static void interleave(const mtn_cd_t *values, int count, double *out)
{
  int index;

  for (index = 0; index < count; index++) {
    out[2 * index] = values[index].re;
    out[2 * index + 1] = values[index].im;
  }
}

int mtn_scenario_double_route(int handle, int group, double *phi, int *mode, int *terms,
                              int *fallback)
{
  static mtn_group_double_t result;
  mtn_job_t job;
  int ok;

  if (mtn_scenario_job(handle, &job) < 0 || !job.geometry_ok || group < 0 || group >= job.G)
    return -1;
  ok = mtn_double_group(&job, group, &result);
  *phi = result.phi;
  *mode = result.mode;
  *terms = result.terms;
  *fallback = result.fallback;
  return ok ? job.M : -2;
}

int mtn_scenario_double_filter(int handle, int group, double *inverse, double *gain,
                               double *filter, double *sinr)
{
  static mtn_group_double_t result;
  mtn_job_t job;
  int i;

  if (mtn_scenario_job(handle, &job) < 0 || !job.geometry_ok || group < 0 || group >= job.G)
    return -1;
  if (!mtn_double_group(&job, group, &result))
    return -2;
  for (i = 0; i < job.M; i++) {
    interleave(result.inverse[i], job.M, inverse + 2 * i * job.M);
    interleave(result.k[i], job.M, gain + 2 * i * job.M);
    interleave(result.w[i], job.N, filter + 2 * i * job.N);
    sinr[i] = result.sinr[i];
  }
  return job.M;
}

int mtn_scenario_double_re(int handle, int symbol, int subcarrier, double *llrs,
                           double *coordinates)
{
  static mtn_group_double_t ideal;
  mtn_c32_t y[MTN_MAX_ANTENNAS];
  mtn_cd_t u[MTN_MAX_LAYERS];
  mtn_job_t job;
  int ok;

  if (mtn_scenario_job(handle, &job) < 0 || !job.geometry_ok ||
      job.direction != MTN_DIRECTION_UPLINK || symbol < 0 || symbol >= job.T || subcarrier < 0 ||
      subcarrier >= job.K)
    return -1;
  ok = mtn_double_group(&job, subcarrier / job.S, &ideal);
  mtn_job_read_y(&job, symbol, subcarrier, y);
  mtn_double_llrs(&job, &ideal, y, llrs);
  mtn_double_coordinates(&job, &ideal, y, u);
  interleave(u, job.M, coordinates);
  return ok ? job.R : -2;
}

int mtn_scenario_sinr_centi_db(int handle, int layer, int bit_true)
{
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  mtn_job_t job;
  double total = 0.0;
  int g;

  if (mtn_scenario_job(handle, &job) < 0 || !job.geometry_ok || layer < 0 || layer >= job.M)
    return MTN_SINR_NONE;
  for (g = 0; g < job.G; g++) {
    if (bit_true) {
      mtn_fixed_group(&job, g, &fixed);
      if (fixed.sinr_state[layer] == 2)
        return MTN_SINR_NONE;
      if (fixed.sinr_state[layer] == 1)
        total += ldexp((double)fixed.sinr_mant[layer], fixed.sinr_exp[layer]);
    } else if (mtn_double_group(&job, g, &ideal)) {
      total += ideal.sinr[layer];
    }
  }
  if (!(total > 0.0) || isinf(total))
    return MTN_SINR_NONE;
  return (int)floor(1000.0 * log10(total / job.G) + 0.5);
}

/* Both paths over the same groups: those whose double inverse exists and,
 * for a Neumann series, whose double phi is below 1 */
int mtn_scenario_sinr_stable_centi_db(int handle, int layer, int bit_true, int *groups)
{
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  mtn_job_t job;
  double total = 0.0;
  int g, used = 0;

  *groups = 0;
  if (mtn_scenario_job(handle, &job) < 0 || !job.geometry_ok || layer < 0 || layer >= job.M)
    return MTN_SINR_NONE;
  for (g = 0; g < job.G; g++) {
    if (!mtn_double_group(&job, g, &ideal))
      continue;
    if (ideal.mode == MTN_INV_NEUMANN && ideal.phi >= 1.0)
      continue;
    used++;
    if (!bit_true) {
      total += ideal.sinr[layer];
      continue;
    }
    mtn_fixed_group(&job, g, &fixed);
    if (fixed.sinr_state[layer] == 2)
      return MTN_SINR_NONE;
    if (fixed.sinr_state[layer] == 1)
      total += ldexp((double)fixed.sinr_mant[layer], fixed.sinr_exp[layer]);
  }
  *groups = used;
  if (!(total > 0.0) || isinf(total))
    return MTN_SINR_NONE;
  return (int)floor(1000.0 * log10(total / used) + 0.5);
}

/* ---------------------------------------------------------------------------
 * Signs of the two paths
 * ------------------------------------------------------------------------- */

typedef struct {
  const mtn_scenario_t *scenario;
  mtn_group_double_t    ideal;
  int                   group;
  int                   double_errors;
  int                   mismatches;
} paths_t;

static void paths_record(const mtn_job_t *job, const mtn_group_fixed_t *group, int t, int k,
                         const int8_t *record, void *context)
{
  paths_t *paths = (paths_t *)context;
  mtn_c32_t y[MTN_MAX_ANTENNAS];
  double llrs[128];
  int i, bit, offset = 0;

  if (paths->group != k / job->S) {
    paths->group = k / job->S;
    mtn_double_group(job, paths->group, &paths->ideal);
  }
  mtn_job_read_y(job, t, k, y);
  mtn_double_llrs(job, &paths->ideal, y, llrs);
  for (i = 0; i < job->M; i++) {
    int label = mtn_scenario_label(paths->scenario, job, t, k, i);
    for (bit = 0; bit < job->bits[i]; bit++) {
      double soft = llrs[offset + bit];
      int sent = label_bit(label, job->bits[i], bit);
      if (soft == 0.0 || (soft > 0.0) != (sent == 0))
        paths->double_errors++;
      if (!group->erased[i] && (record[offset + bit] == 0 || (record[offset + bit] > 0) != (soft > 0.0)))
        paths->mismatches++;
    }
    offset += job->bits[i];
  }
}

static int compare_paths(int handle, paths_t *paths)
{
  mtn_job_t job;

  paths->scenario = mtn_scenario_get(handle);
  if (mtn_scenario_job(handle, &job) < 0 || !mtn_scenario_has_labels(paths->scenario, &job) ||
      job.direction != MTN_DIRECTION_UPLINK)
    return -1;
  paths->group = -1;
  paths->double_errors = 0;
  paths->mismatches = 0;
  walk_job(&job, paths_record, NULL, paths);
  return 0;
}

int mtn_scenario_double_sign_errors(int handle)
{
  static paths_t paths;

  if (compare_paths(handle, &paths) < 0)
    return -1;
  return paths.double_errors;
}

int mtn_scenario_sign_mismatches(int handle)
{
  static paths_t paths;

  if (compare_paths(handle, &paths) < 0)
    return -1;
  return paths.mismatches;
}

/* =============================================================================
 * mtn_irc_test.c
 * Interference-rejection combining in the reference model
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"
#include "mtn_test_jobs.h"

static const int interferer_inr[4] = { 2000, 1500, 1000, 500 };

/* Exit code when checks failed and the program ran to its summary line.
 * make test-accuracy (MODEL_CHECKS_EXIT) takes no other failing end. */
#define EXIT_CHECKS_FAILED 3

/* ---------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */

static void measure(const char *name, double value, double limit, int pass)
{
  printf("MEASURE %s %.3f %.3f %s\n", name, value, limit, pass ? "PASS" : "FAIL");
  expect(pass, name);
}

static job_spec_t irc_spec(int antenna_code, int layers, int span_length)
{
  job_spec_t spec = default_spec();

  spec.antenna_code = antenna_code;
  spec.layers = layers;
  spec.irc_enable = 1;
  spec.span_length = span_length;
  spec.cov_load_step = 16;
  return spec;
}

static int build_irc(const job_spec_t *spec, uint32_t seed, int snr_centi_db, int interferers,
                     int cov_kind)
{
  mtn_scenario_set_irc(interferers, interferer_inr[0], cov_kind);
  mtn_scenario_set_irc_detail(interferer_inr, 0);
  return build(spec, seed, MTN_CHANNEL_RAYLEIGH, snr_centi_db);
}

static double sinr_word_db(uint16_t word)
{
  int e = word >> 11;

  if (e == 0)
    return -1000.0;
  if (word == 0xFFFF)
    return 1000.0;
  return 10.0 * log10((1.0 + (word & 0x7FF) / 2048.0) * ldexp(1.0, e - 16));
}

static uint32_t image_hash(uint32_t base, uint32_t bytes)
{
  uint32_t hash = 2166136261u, addr;

  for (addr = base; addr < base + bytes; addr++)
    hash = (hash ^ mtn_mem_read_byte(addr)) * 16777619u;
  return hash;
}

/* ---------------------------------------------------------------------------
 * Fields and descriptor checks
 * ------------------------------------------------------------------------- */

static void test_fields(void)
{
  static const struct {
    const char *name;
    int         direction;
    int         span_length;
    uint32_t    base_offset;
    uint32_t    stride_offset;
    int         status;
  } cases[] = {
    { "IRC job accepted",                     0,  4,  0,  0, MTN_STATUS_OK },
    { "IRC downlink refused",                 1,  4,  0,  0, MTN_STATUS_DESC_ERROR },
    { "span_length 0 refused",                0,  0,  0,  0, MTN_STATUS_DESC_ERROR },
    { "span_length 17 refused",               0, 17,  0,  0, MTN_STATUS_DESC_ERROR },
    { "span_length 16 accepted",              0, 16,  0,  0, MTN_STATUS_OK },
    { "unaligned covariance_base refused",    0,  4, 32,  0, MTN_STATUS_DESC_ERROR },
    { "unaligned span_stride refused",        0,  4,  0,  4, MTN_STATUS_DESC_ERROR },
  };
  uint32_t template_words[9], descriptor_words[16];
  char name[128];
  int index, handle;

  for (index = 0; index < (int)(sizeof(cases) / sizeof(cases[0])); index++) {
    job_spec_t spec = irc_spec(0, 2, cases[index].span_length);
    spec.direction = cases[index].direction;
    make_job(&spec, template_words, descriptor_words);
    descriptor_words[9] += cases[index].base_offset;
    descriptor_words[10] += cases[index].stride_offset;
    mtn_mem_reset();
    handle = mtn_scenario_build(5, template_words, descriptor_words, DESCRIPTOR_ADDR,
                                MTN_CHANNEL_RAYLEIGH, 2000);
    snprintf(name, sizeof(name), "%s", cases[index].name);
    expect(handle >= 0 && mtn_scenario_expected_status(handle) == cases[index].status, name);
    mtn_scenario_release(handle);
  }

  /* Without irc_enable word 8 and descriptor words 9 and 10 mean nothing */
  {
    job_spec_t spec = default_spec();
    uint32_t plain_hash;
    int plain;

    make_job(&spec, template_words, descriptor_words);
    mtn_mem_reset();
    plain = mtn_scenario_build(5, template_words, descriptor_words, DESCRIPTOR_ADDR,
                               MTN_CHANNEL_RAYLEIGH, 2000);
    mtn_scenario_write_expected(plain);
    plain_hash = image_hash(OUTPUT_BASE, 4096) ^ image_hash(REPORT_BASE, 64u * 7u);
    template_words[8] = 0xFFFFFF00u;
    descriptor_words[9] = 0x12345678u;
    descriptor_words[10] = 0x3u;
    mtn_mem_reset();
    handle = mtn_scenario_build(5, template_words, descriptor_words, DESCRIPTOR_ADDR,
                                MTN_CHANNEL_RAYLEIGH, 2000);
    mtn_scenario_write_expected(handle);
    expect(mtn_scenario_expected_status(handle) == MTN_STATUS_OK &&
           (image_hash(OUTPUT_BASE, 4096) ^ image_hash(REPORT_BASE, 64u * 7u)) == plain_hash &&
           mtn_mem_read_byte(REPORT_BASE + 48) == 0,
           "irc_enable clear ignores word 8 and descriptor words 9 and 10");
    mtn_scenario_release(plain);
    mtn_scenario_release(handle);
  }
}

/* ---------------------------------------------------------------------------
 * Samples of IRC and plain builds
 * ------------------------------------------------------------------------- */

static void test_samples(void)
{
  job_spec_t spec = irc_spec(1, 4, 3);
  uint32_t sample_bytes = (uint32_t)(spec.symbols * spec.subcarriers * 4 * 32);
  uint32_t estimate_bytes = 7u * 64u * 32u;
  uint32_t irc_samples, irc_estimates, plain_samples;
  int handle;

  mtn_mem_reset();
  handle = build_irc(&spec, 21, 1500, 2, MTN_COV_ESTIMATED);
  irc_samples = image_hash(SAMPLE_BASE, sample_bytes);
  irc_estimates = image_hash(ESTIMATE_BASE, estimate_bytes);
  mtn_scenario_release(handle);

  spec.irc_enable = 0;
  mtn_mem_reset();
  handle = build_irc(&spec, 21, 1500, 2, MTN_COV_ESTIMATED);
  expect(image_hash(SAMPLE_BASE, sample_bytes) == irc_samples &&
         image_hash(ESTIMATE_BASE, estimate_bytes) == irc_estimates &&
         mtn_mem_read_word(COVARIANCE_BASE) == 0,
         "irc_enable alone changes no sample and writes no covariance");
  mtn_scenario_release(handle);

  mtn_mem_reset();
  handle = build(&spec, 21, MTN_CHANNEL_RAYLEIGH, 1500);
  plain_samples = image_hash(SAMPLE_BASE, sample_bytes);
  expect(plain_samples != irc_samples, "interferers enter the samples");
  mtn_scenario_release(handle);

  spec.irc_enable = 1;
  mtn_mem_reset();
  handle = build_irc(&spec, 21, 1500, 0, MTN_COV_NOISE);
  expect(image_hash(SAMPLE_BASE, sample_bytes) == plain_samples &&
         image_hash(ESTIMATE_BASE, estimate_bytes) == irc_estimates,
         "IRC build without interferers has the plain samples");
  mtn_scenario_release(handle);
}

/* ---------------------------------------------------------------------------
 * Covariance layout and factor
 * ------------------------------------------------------------------------- */

static void test_covariance(void)
{
  static const int spans_of[3] = { 16, 48, 160 };
  char name[160];
  int code;

  for (code = 0; code < 3; code++) {
    job_spec_t spec = irc_spec(code, 4, 2);
    const mtn_cov_factor_t *factor;
    double error;
    uint32_t before;
    mtn_job_t job;
    int handle;

    /* Strong interferers, for the record */
    mtn_mem_reset();
    handle = build_irc(&spec, 30 + (uint32_t)code, 2000, 2, MTN_COV_TRUE);
    mtn_scenario_job(handle, &job);
    printf("  N %d, two interferers at 20 and 15 dB: L^-1 R L^-H within %.2e of I\n", job.N,
           mtn_cov_whitening_error(&job, 0));
    mtn_scenario_release(handle);

    mtn_mem_reset();
    mtn_scenario_set_irc(2, 0, MTN_COV_TRUE);
    handle = build(&spec, 30 + (uint32_t)code, MTN_CHANNEL_RAYLEIGH, 2000);
    mtn_scenario_job(handle, &job);

    /* Beats per span, then L^-1 against the covariance */
    expect(mtn_job_cov_row_addr(&job, 1, 0) - mtn_job_cov_row_addr(&job, 0, 0) == SPAN_STRIDE &&
           mtn_job_cov_row_addr(&job, 0, job.N - 1) + 64u * (uint32_t)((job.N - 1) / 16 + 1) -
             mtn_job_cov_row_addr(&job, 0, 0) == 64u * (uint32_t)spans_of[code],
           "covariance rows take the beats of the layout");
    factor = mtn_fixed_covariance(&job, 0);
    error = mtn_cov_whitening_error(&job, 0);
    snprintf(name, sizeof(name),
             "N %d, two interferers at 0 dB: L^-1 R L^-H within %.2e of I, exponent %d, "
             "no retry", job.N, error, factor->exponent);
    expect(error < 1.0 / 16.0 && !factor->failed && factor->retries == 0, name);

    /* Ignored words and halves change nothing */
    mtn_scenario_write_expected(handle);
    before = image_hash(OUTPUT_BASE, 4096);
    mtn_mem_poke_word(COVARIANCE_BASE + 4, 0xDEADBEEFu);
    mtn_mem_poke_word(COVARIANCE_BASE + 60, (mtn_mem_read_word(COVARIANCE_BASE + 60) & 0xFFu) |
                                              0xA5A5A500u);
    mtn_mem_poke_word(COVARIANCE_BASE + 68, mtn_mem_read_word(COVARIANCE_BASE + 68) ^ 0x7FFF0000u);
    mtn_mem_poke_word(COVARIANCE_BASE + 72, mtn_mem_read_word(COVARIANCE_BASE + 72) ^ 0x00010001u);
    mtn_mem_clear_write_counts();
    mtn_scenario_write_expected(handle);
    expect(image_hash(OUTPUT_BASE, 4096) == before, "ignored covariance bits change nothing");

    /* A used word does change the outputs */
    mtn_mem_poke_word(COVARIANCE_BASE + 64, mtn_mem_read_word(COVARIANCE_BASE + 64) ^ 0x00000100u);
    mtn_mem_clear_write_counts();
    mtn_scenario_write_expected(handle);
    expect(image_hash(OUTPUT_BASE, 4096) != before, "covariance words reach the outputs");
    mtn_scenario_release(handle);
  }
}

/* ---------------------------------------------------------------------------
 * Whole jobs: check, reports, retries and failed spans
 * ------------------------------------------------------------------------- */

static void test_job(void)
{
  static mtn_group_fixed_t fixed;
  job_spec_t spec = irc_spec(2, 8, 2);
  int handle, groups, retries, failures, flags, restarts, fallbacks, g, whitened = 1;
  mtn_job_t job;

  mtn_mem_reset();
  handle = build_irc(&spec, 41, 2000, 2, MTN_COV_ESTIMATED);
  mtn_scenario_write_expected(handle);
  expect(mtn_scenario_check(handle) == 0, "IRC job checks clean against its own outputs");
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  mtn_scenario_irc_summary(handle, &restarts, &fallbacks);
  mtn_scenario_job(handle, &job);
  for (g = 0; g < job.G; g++) {
    mtn_fixed_group(&job, g, &fixed);
    whitened &= fixed.whitened && mtn_mem_read_byte(REPORT_BASE + 64u * (uint32_t)g + 48) == 1;
  }
  expect(whitened && !(flags & (MTN_FLAG_COV_RETRY | MTN_FLAG_COV_FAILED)) && restarts == 0 &&
           fallbacks == 0, "every group whitened, report byte 48 is 1, no span flag");
  mtn_mem_poke_byte(REPORT_BASE + 48, 0);
  expect(mtn_scenario_check(handle) > 0, "check sees report byte 48");
  mtn_scenario_release(handle);
}

/* Odd spans built to retry, to fail by underflow or to fail by saturation.
 * Kinds 3 to 5 underflow at the last step, so an odd span is ready after
 * the even ones. A working saturation publishes its failure after the last
 * step, without a copy-out, and the input kind underflows at step 1. */
enum { READY_AFTER_PLAIN, READY_WITHOUT_COPY, READY_ANY };

typedef struct {
  int         cov_kind;
  int         antenna_code;
  uint32_t    cov_load_step;
  int         retries;
  int         failed;
  int         saturated;
  int         ready;
  const char *what;
} span_case_t;

static void test_spans(const span_case_t *spans_case)
{
  static mtn_group_fixed_t irc, plain;
  job_spec_t spec = irc_spec(spans_case->antenna_code, 4, 2);
  uint8_t irc_record[MTN_RECORD_BYTES], plain_record[MTN_RECORD_BYTES];
  int handle, groups, retries, failures, flags, restarts, fallbacks, g, t, k, span;
  int bytes_ok = 1, same_as_plain = 1, odd_groups = 0, causes_ok = 1;
  int failed = spans_case->failed;
  uint8_t expected_byte = (uint8_t)((failed ? 0x08 : 0x01) | spans_case->retries << 1);
  const char *what = spans_case->what;
  mtn_job_t job, plain_job;
  char name[160];

  spec.subcarriers = 34;
  spec.group_size = 4;
  spec.cov_load_step = spans_case->cov_load_step;
  mtn_mem_reset();
  handle = build_irc(&spec, 51 + (uint32_t)spans_case->cov_kind, 2000, 2, spans_case->cov_kind);
  mtn_scenario_write_expected(handle);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  mtn_scenario_irc_summary(handle, &restarts, &fallbacks);
  mtn_scenario_job(handle, &job);
  plain_job = job;
  plain_job.irc_enable = 0;

  for (g = 0; g < job.G; g++) {
    int odd = (g / job.span_length) % 2;
    uint8_t byte = mtn_mem_read_byte(REPORT_BASE + 64u * (uint32_t)g + 48);

    odd_groups += odd;
    bytes_ok &= byte == (odd ? expected_byte : 1);
    if (!odd || !failed)
      continue;

    /* A failed span's groups are those of the plain job, byte 48 aside */
    mtn_fixed_group(&job, g, &irc);
    mtn_fixed_group(&plain_job, g, &plain);
    same_as_plain &= !memcmp(irc.report, plain.report, 48) && !irc.whitened;
    for (t = 0; t < job.T; t++)
      for (k = g * job.S; k < g * job.S + mtn_job_group_size(&job, g); k++) {
        mtn_fixed_re(&job, &irc, t, k, irc_record);
        mtn_fixed_re(&plain_job, &plain, t, k, plain_record);
        same_as_plain &= !memcmp(irc_record, plain_record, (size_t)job.R);
      }
  }
  for (span = 0; span < job.spans; span++)
    causes_ok &= mtn_fixed_covariance(&job, span)->saturated ==
                 (span % 2 ? spans_case->saturated : 0);

  snprintf(name, sizeof(name), "%s: report byte 48 0x%02x on odd spans, 0x01 on even spans",
           what, expected_byte);
  expect(bytes_ok, name);
  snprintf(name, sizeof(name), "%s: saturation cause 0x%x on odd spans only", what,
           spans_case->saturated);
  expect(causes_ok, name);

  {
    static const int bound[3] = { 448, 864, 1745 };
    int attempts = spans_case->retries + 1;
    int plain_cycles = mtn_scenario_span_ready_cycles(handle, 0);
    int odd_cycles = mtn_scenario_span_ready_cycles(handle, 1);
    int least = spans_case->ready == READY_AFTER_PLAIN    ? plain_cycles + 1
                : spans_case->ready == READY_WITHOUT_COPY ? plain_cycles - job.N
                                                          : 1;
    snprintf(name, sizeof(name),
             "%s: span ready after at least %d cycles against %d, at most F(N) = %d each attempt",
             what, odd_cycles, plain_cycles, bound[spec.antenna_code]);
    expect(plain_cycles > 0 && plain_cycles <= bound[spec.antenna_code] &&
             odd_cycles >= least && odd_cycles <= attempts * bound[spec.antenna_code],
           name);
  }
  if (!failed) {
    double error = mtn_cov_whitening_error(&job, 1);
    snprintf(name, sizeof(name), "%s: L^-1 of the loaded covariance within %.2e of I", what,
             error);
    expect(error < 1.0 / 16.0, name);
  }
  snprintf(name, sizeof(name), "%s: flags 6 and 7, %d restarts, %d fallback groups", what,
           restarts, fallbacks);
  expect(!!(flags & MTN_FLAG_COV_RETRY) == (spans_case->retries > 0) &&
           !!(flags & MTN_FLAG_COV_FAILED) == failed &&
           restarts == job.spans / 2 * spans_case->retries &&
           fallbacks == (failed ? odd_groups : 0),
         name);
  if (failed)
    expect(same_as_plain, "groups of a failed span are the plain job's, bit for bit");
  expect(mtn_scenario_check(handle) == 0, "job with odd spans checks clean");
  mtn_scenario_release(handle);
}

static const span_case_t span_cases[] = {
  { MTN_COV_RETRY_ODD, 1, 16, 1, 0, 0, READY_AFTER_PLAIN, "one retry on odd spans" },
  { MTN_COV_RETRY2_ODD, 1, 16, 2, 0, 0, READY_AFTER_PLAIN, "two retries on odd spans" },
  { MTN_COV_FAIL_ODD, 1, 16, 2, 1, 0, READY_AFTER_PLAIN, "failure on odd spans" },
  { MTN_COV_SATURATE_ODD, 0, 16, 0, 1, MTN_COV_WORKING_SATURATION, READY_WITHOUT_COPY,
    "working L^-1 saturation on odd spans, N 16" },
  { MTN_COV_SATURATE_ODD, 2, 16, 0, 1, MTN_COV_WORKING_SATURATION, READY_WITHOUT_COPY,
    "working L^-1 saturation on odd spans, N 64" },
  { MTN_COV_INPUT_ODD, 1, 16384, 1, 1, MTN_COV_INPUT_SATURATION, READY_ANY,
    "input word saturation on odd spans" },
  { MTN_COV_INPUT_ODD, 1, 16, 2, 1, 0, READY_ANY,
    "input word saturation on odd spans with a small load, failed by underflow" },
};

/* ---------------------------------------------------------------------------
 * Accuracy against the double path
 * ------------------------------------------------------------------------- */

typedef struct {
  const char *name;
  int         mode;
  int         terms;
} route_t;

static const route_t routes[5] = {
  { "Cholesky",    MTN_INV_CHOLESKY, 2 },
  { "Neumann k 2", MTN_INV_NEUMANN,  2 },
  { "Neumann k 3", MTN_INV_NEUMANN,  3 },
  { "MF",          MTN_INV_MATCHED,  2 },
  { "auto",        MTN_INV_AUTO,     2 },
};

/* Mean SINR of each layer over the groups that both paths invert, and for
 * a series over those whose double phi is below 1 */
static int layer_sinr(const mtn_job_t *job, double *fixed_db, double *ideal_db)
{
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  double fixed_sum[MTN_MAX_LAYERS] = { 0.0 }, ideal_sum[MTN_MAX_LAYERS] = { 0.0 };
  int g, i, used = 0;

  for (i = 0; i < job->M; i++)
    fixed_db[i] = ideal_db[i] = 0.0;

  for (g = 0; g < job->G; g++) {
    if (!mtn_double_group(job, g, &ideal))
      continue;
    if (ideal.mode == MTN_INV_NEUMANN && ideal.phi >= 1.0)
      continue;
    mtn_fixed_group(job, g, &fixed);
    used++;
    for (i = 0; i < job->M; i++) {
      ideal_sum[i] += ideal.sinr[i];
      if (fixed.sinr_state[i] == 1)
        fixed_sum[i] += ldexp((double)fixed.sinr_mant[i], fixed.sinr_exp[i]);
      else if (fixed.sinr_state[i] == 2)
        fixed_sum[i] = INFINITY;
    }
  }
  for (i = 0; i < job->M && used; i++) {
    fixed_db[i] = 10.0 * log10(fixed_sum[i] / used);
    ideal_db[i] = 10.0 * log10(ideal_sum[i] / used);
  }
  return used;
}

/* Strongest interferer of a sweep, the others 5, 10 and 15 dB below it.
 * Above 20 dB the SNRs keep the interference within 20 dB of the signal,
 * so that the samples do not clip, and the sweep adds SNR = INR - 20 dB.
 * Each sweep adds to one figure: 20 dB to the target of section 11.7, 30
 * and 40 dB to the checked extension and 50 dB to a reported one. */
static const int sweep_inrs[4] = { 2000, 3000, 4000, 5000 };
static const int sweep_figure[4] = { 0, 1, 1, 2 };

typedef struct {
  const char *name;
  int         checked;
  double      worst;
  double      whitening;
  int         loaded;
  int         failed;
  int         spans;
  int         cases;
  char        where[96];
} sweep_result_t;

/* Parts of a factored span outside the 18 bits of section 10, or a span
 * whose largest part lies below 2^16 */
static int linv_range_misses(const mtn_job_t *job, const mtn_cov_factor_t *factor)
{
  int32_t largest = 0;
  int misses = 0, n, k;

  for (n = 0; n < job->N; n++)
    for (k = 0; k <= n; k++) {
      int32_t re = abs(factor->linv[n][k].re), im = abs(factor->linv[n][k].im);
      misses += (re > 131071) + (im > 131071);
      largest = re > largest ? re : largest;
      largest = im > largest ? im : largest;
    }
  return misses + (largest < 65536);
}

static int sweep_snrs(int inr, int snrs[4])
{
  static const int base[3] = { 0, 1500, 3000 };
  int count = 0, index, extra = inr - 2000;

  if (extra > 0 && extra != 1500 && extra != 3000)
    snrs[count++] = extra;
  for (index = 0; index < 3; index++)
    if (inr - base[index] <= 2000)
      snrs[count++] = base[index];
  return count;
}

static void report(const sweep_result_t *result, const char *what, double value, double limit,
                   int checked)
{
  char name[64];

  snprintf(name, sizeof(name), "irc_%s_%s", result->name, what);
  if (checked)
    measure(name, value, limit, value <= limit);
  else
    printf("MEASURE %s %.3f - REPORTED\n", name, value);
}

static void test_accuracy(void)
{
  static const int layer_counts[4] = { 2, 4, 8, 16 };
  static const int interferer_counts[3] = { 1, 2, 4 };
  sweep_result_t results[3] = {
    { "", 1, 0.0, 0.0, 0, 0, 0, 0, "none" },
    { "inr40", 1, 0.0, 0.0, 0, 0, 0, 0, "none" },
    { "inr50", 0, 0.0, 0.0, 0, 0, 0, 0, "none" },
  };
  char name[192];
  int sweep, route, code, index, count, snr_index, figure, range_misses = 0;

  for (sweep = 0; sweep < 4; sweep++) {
    sweep_result_t *result = &results[sweep_figure[sweep]];
    int inr = sweep_inrs[sweep];
    int snrs[4], snr_count = sweep_snrs(inr, snrs);

    for (route = 0; route < 5; route++)
      for (code = 0; code < 3; code++)
        for (index = 0; index < 4; index++)
          for (count = 0; count < 3; count++)
            for (snr_index = 0; snr_index < snr_count; snr_index++) {
              job_spec_t spec = irc_spec(code, layer_counts[index], 2);
              double fixed_db[MTN_MAX_LAYERS], ideal_db[MTN_MAX_LAYERS], case_worst = 0.0;
              double case_whitening = 0.0;
              int inrs[4] = { inr, inr - 500, inr - 1000, inr - 1500 };
              int snr = snrs[snr_index];
              int handle, used, i, span, case_loaded = 0;
              mtn_job_t job;

              if (layer_counts[index] * 2 > (16 << code))
                continue;
              spec.modulation = 0xFFFFFFFFu;
              spec.group_size = 12;
              spec.subcarriers = 120;
              spec.symbols = 1;
              spec.inverse_mode = routes[route].mode;
              spec.neumann_terms = routes[route].terms;
              spec.neumann_level = 512;
              spec.neumann_tau = 0xFFFF;
              spec.noise = mtn_noise_field_for_snr(snr);
              mtn_mem_reset();
              mtn_scenario_set_irc(interferer_counts[count], inrs[0], MTN_COV_ESTIMATED);
              mtn_scenario_set_irc_detail(inrs, 0);
              handle = build(&spec, (uint32_t)(600 + 100 * route + 10 * code + index),
                             MTN_CHANNEL_RAYLEIGH, snr);
              mtn_scenario_job(handle, &job);

              /* Spans loaded or failed, the range of L^-1 and its whitening */
              if (sweep_figure[sweep] > 0)
                for (span = 0; span < job.spans; span++) {
                  const mtn_cov_factor_t *factor = mtn_fixed_covariance(&job, span);
                  result->spans++;
                  case_loaded += factor->retries && !factor->failed;
                  result->failed += factor->failed;
                  if (factor->failed)
                    continue;
                  range_misses += linv_range_misses(&job, factor);
                  case_whitening = fmax(case_whitening, mtn_cov_whitening_error(&job, span));
                }
              result->loaded += case_loaded;
              result->whitening = fmax(result->whitening, case_whitening);

              used = layer_sinr(&job, fixed_db, ideal_db);
              if (used == 0) {
                printf("  IRC %s INR %2d dB SNR %2d dB N %2d M %2d: no group with phi below 1\n",
                       routes[route].name, inr / 100, snr / 100, job.N, job.M);
                mtn_scenario_release(handle);
                continue;
              }
              for (i = 0; i < job.M; i++)
                case_worst = fmax(case_worst, fabs(fixed_db[i] - ideal_db[i]));

              /* The figure of section 11.7 fails case by case, the others as figures */
              if (sweep_figure[sweep] == 0) {
                snprintf(name, sizeof(name),
                         "IRC %s SNR %2d dB N %2d M %2d, %d interferers, %2d groups: "
                         "double SINR %.2f dB, largest difference %.3f dB",
                         routes[route].name, snr / 100, job.N, job.M,
                         interferer_counts[count], used, ideal_db[0], case_worst);
                expect(case_worst <= 0.2, name);
              } else {
                printf("  IRC %s INR %2d dB SNR %2d dB N %2d M %2d, %d interferers, %2d groups: "
                       "double SINR %.2f dB, largest difference %.3f dB, %d of %d spans loaded, "
                       "whitening error %.2e\n",
                       routes[route].name, inr / 100, snr / 100, job.N, job.M,
                       interferer_counts[count], used, ideal_db[0], case_worst, case_loaded,
                       job.spans, case_whitening);
              }
              if (case_worst >= result->worst) {
                result->worst = case_worst;
                snprintf(result->where, sizeof(result->where), "%s_inr%d_snr%d_n%d_m%d_i%d",
                         routes[route].name, inr / 100, snr / 100, job.N, job.M,
                         interferer_counts[count]);
              }
              result->cases++;
              mtn_scenario_release(handle);
            }
  }

  printf("  worst SINR difference %.3f dB in %s over %d cases\n", results[0].worst,
         results[0].where, results[0].cases);
  measure("irc_sinr_worst_db", results[0].worst, 0.2, results[0].worst <= 0.2);
  /* No span fails up to 50 dB, and a retry is allowed */
  for (figure = 1; figure < 3; figure++) {
    const sweep_result_t *result = &results[figure];
    printf("  %s: worst SINR difference %.3f dB in %s over %d cases, %d of %d spans factored "
           "after a retry, %d failed, whitening error at most %.2e\n",
           result->name, result->worst, result->where, result->cases, result->loaded,
           result->spans, result->failed, result->whitening);
    report(result, "sinr_worst_db", result->worst, 0.2, result->checked);
    report(result, "failed_spans", result->failed, 0.0, 1);
    report(result, "whitening_error", result->whitening, 1.0 / 16.0, result->checked);
    report(result, "retried_spans", result->loaded, 0.0, 0);
  }
  snprintf(name, sizeof(name), "every L^-1 of the sweeps above 20 dB within 18 bits with its "
           "largest part at least 2^16, %d misses", range_misses);
  expect(range_misses == 0, name);
}

/* ---------------------------------------------------------------------------
 * Rejection: IRC against plain MMSE on the same slot
 * ------------------------------------------------------------------------- */

static void test_rejection(void)
{
  job_spec_t spec = irc_spec(2, 4, 8);
  int handle, irc_fixed, plain_fixed, irc_ideal, plain_ideal;

  spec.group_size = 6;
  spec.subcarriers = 288;
  spec.symbols = 1;
  spec.modulation = 0;
  spec.noise = mtn_noise_field_for_snr(1000);
  mtn_mem_reset();
  handle = build_irc(&spec, 71, 1000, 2, MTN_COV_ESTIMATED);
  irc_fixed = mtn_scenario_true_sinr_centi_db(handle, 1, 0);
  plain_fixed = mtn_scenario_true_sinr_centi_db(handle, 1, 1);
  irc_ideal = mtn_scenario_true_sinr_centi_db(handle, 0, 0);
  plain_ideal = mtn_scenario_true_sinr_centi_db(handle, 0, 1);
  printf("  N 64 M 4, two interferers at 20 dB, SNR 10 dB, 48 groups: bit-true IRC %.2f dB, "
         "plain %.2f dB; double IRC %.2f dB, plain %.2f dB\n",
         irc_fixed / 100.0, plain_fixed / 100.0, irc_ideal / 100.0, plain_ideal / 100.0);
  measure("irc_rejection_margin_db", (irc_fixed - plain_fixed) / 100.0, 10.0,
          irc_fixed != MTN_SINR_NONE && plain_fixed != MTN_SINR_NONE &&
            irc_fixed - plain_fixed >= 1000);
  mtn_scenario_release(handle);
}

/* ---------------------------------------------------------------------------
 * Identity: R = N0 I against the plain job
 * ------------------------------------------------------------------------- */

static void test_identity(void)
{
  static const int layer_counts[5] = { 1, 2, 4, 8, 16 };
  static const int snrs[2] = { 1000, 3000 };
  static mtn_group_fixed_t irc, plain;
  double worst_llr = -1000.0, worst_sinr = 0.0;
  char name[192];
  int route, code, index, level, mismatches = 0, cases = 0;

  for (route = 0; route < 5; route++)
    for (code = 0; code < 3; code++)
      for (index = 0; index < 5; index++)
        for (level = 0; level < 2; level++) {
          job_spec_t spec = irc_spec(code, layer_counts[index], 3);
          uint8_t irc_record[MTN_RECORD_BYTES], plain_record[MTN_RECORD_BYTES];
          double case_llr = -1000.0, case_sinr = 0.0;
          int case_mismatch = 0;
          mtn_job_t job, plain_job;
          int handle, g, t, k, i;

          if (layer_counts[index] * 2 > (16 << code))
            continue;
          spec.modulation = 0xE4E4E4E4u;
          spec.group_size = 6;
          spec.subcarriers = 60;
          spec.symbols = 2;
          spec.inverse_mode = routes[route].mode;
          spec.neumann_terms = routes[route].terms;
          spec.neumann_level = 512;
          spec.neumann_tau = 0xFFFF;
          spec.noise = mtn_noise_field_for_snr(snrs[level]);
          mtn_mem_reset();
          handle = build_irc(&spec, (uint32_t)(800 + 100 * route + 10 * code + index),
                             snrs[level], 0, MTN_COV_NOISE);
          mtn_scenario_job(handle, &job);
          plain_job = job;
          plain_job.irc_enable = 0;
          for (g = 0; g < job.G; g++) {
            mtn_fixed_group(&job, g, &irc);
            mtn_fixed_group(&plain_job, g, &plain);

            /* Mode used and erased-layer mask */
            if ((irc.report[2] & 7) != (plain.report[2] & 7) ||
                irc.report[4] != plain.report[4] || irc.report[5] != plain.report[5])
              case_mismatch++;
            for (i = 0; i < job.M; i++) {
              double plain_db = sinr_word_db(plain.sinr_word[i]);
              if (plain_db > 0.0)
                case_sinr = fmax(case_sinr, fabs(sinr_word_db(irc.sinr_word[i]) - plain_db));
            }

            /* Excess of every LLR over its bound */
            for (t = 0; t < job.T; t++)
              for (k = g * job.S; k < g * job.S + mtn_job_group_size(&job, g); k++) {
                mtn_fixed_re(&job, &irc, t, k, irc_record);
                mtn_fixed_re(&plain_job, &plain, t, k, plain_record);
                for (i = 0; i < job.R; i++) {
                  int a = (int8_t)irc_record[i], b = (int8_t)plain_record[i];
                  case_llr = fmax(case_llr, abs(a - b) - (2.0 + abs(b) / 32.0));
                }
              }
          }
          snprintf(name, sizeof(name),
                   "identity %s SNR %2d dB N %2d M %2d: LLR excess %.2f, SINR within %.3f dB, "
                   "%d groups with another mode or mask",
                   routes[route].name, snrs[level] / 100, job.N, job.M, case_llr, case_sinr,
                   case_mismatch);
          printf("  %s%s\n", name,
                 (case_llr <= 0.0 && case_sinr <= 0.1 && case_mismatch == 0) ? ""
                                                                             : ", over the table");
          worst_llr = fmax(worst_llr, case_llr);
          worst_sinr = fmax(worst_sinr, case_sinr);
          mismatches += case_mismatch;
          cases++;
          mtn_scenario_release(handle);
        }
  printf("  identity over %d cases\n", cases);
  measure("irc_identity_llr_excess", worst_llr, 0.0, worst_llr <= 0.0);
  measure("irc_identity_sinr_db", worst_sinr, 0.1, worst_sinr <= 0.1);
  measure("irc_identity_mode_mask_mismatches", mismatches, 0.0, mismatches == 0);
}

int main(void)
{
  int index;

  test_fields();
  test_samples();
  test_covariance();
  test_job();
  for (index = 0; index < (int)(sizeof(span_cases) / sizeof(span_cases[0])); index++)
    test_spans(&span_cases[index]);
  test_accuracy();
  test_rejection();
  test_identity();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? EXIT_CHECKS_FAILED : 0;
}

/* =============================================================================
 * mtn_test_jobs.h
 * Job set-up shared by the model tests
 * ============================================================================= */

#ifndef MTN_TEST_JOBS_H
#define MTN_TEST_JOBS_H

#include <stdio.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"

#define DESCRIPTOR_ADDR 0x00001000u
#define SAMPLE_BASE     0x10000000u
#define ESTIMATE_BASE   0x20000000u
#define OUTPUT_BASE     0x30000000u
#define REPORT_BASE     0x38000000u
#define COVARIANCE_BASE 0x40000000u
#define SPAN_STRIDE     0x00004000u

static int passed;
static int failed;

static void expect(int condition, const char *name)
{
  printf("%s: %s\n", condition ? "PASS" : "FAIL", name);
  if (condition)
    passed++;
  else
    failed++;
}

/* ---------------------------------------------------------------------------
 * Job set-up
 * ------------------------------------------------------------------------- */

typedef struct {
  int      antenna_code;
  int      layers;
  int      group_size;
  int      subcarriers;
  int      symbols;
  uint32_t modulation;
  uint32_t es;
  uint32_t noise;
  uint32_t load_step;
  uint32_t mu_min;
  uint32_t llr_scale;
  int      inverse_mode;
  int      neumann_terms;
  int      fallback_enable;
  uint32_t neumann_level;
  uint32_t neumann_tau;
  int      direction;
  uint32_t power_target;
  uint32_t sample_base;
  int      irc_enable;
  int      span_length;
  uint32_t cov_load_step;
} job_spec_t;

static void make_job(const job_spec_t *spec, uint32_t template_words[9],
                     uint32_t descriptor_words[16])
{
  int antennas = 16 << spec->antenna_code;
  int record = 0, layer;
  uint32_t output_stride;

  for (layer = 0; layer < spec->layers; layer++)
    record += 2 + 2 * (int)((spec->modulation >> (2 * layer)) & 3u);
  if (spec->direction)
    record = 4 * antennas;
  output_stride = ((uint32_t)(spec->subcarriers * record) + 63u) & ~63u;

  memset(template_words, 0, 9 * sizeof(uint32_t));
  template_words[0] = (uint32_t)spec->direction | (uint32_t)spec->antenna_code << 1 |
                      (uint32_t)spec->layers << 3 | (uint32_t)spec->group_size << 8 |
                      (uint32_t)spec->inverse_mode << 12 | (uint32_t)spec->neumann_terms << 15 |
                      (uint32_t)spec->fallback_enable << 17;
  template_words[1] = spec->modulation;
  template_words[2] = spec->es;
  template_words[3] = spec->noise;
  template_words[4] = spec->load_step | spec->mu_min << 16;
  template_words[5] = spec->neumann_level | spec->neumann_tau << 16;
  template_words[6] = spec->llr_scale;
  template_words[7] = spec->power_target;
  template_words[8] = (uint32_t)spec->irc_enable | (uint32_t)spec->span_length << 8 |
                      spec->cov_load_step << 16;

  memset(descriptor_words, 0, 16 * sizeof(uint32_t));
  descriptor_words[0] = (uint32_t)spec->subcarriers << 16;
  descriptor_words[1] = (uint32_t)spec->symbols;
  descriptor_words[2] = spec->sample_base;
  descriptor_words[3] = (uint32_t)(spec->subcarriers * (spec->direction ? 64 : 4 * antennas));
  descriptor_words[4] = ESTIMATE_BASE;
  descriptor_words[5] = (uint32_t)(64 * antennas);
  descriptor_words[6] = OUTPUT_BASE;
  descriptor_words[7] = output_stride;
  descriptor_words[8] = REPORT_BASE;
  descriptor_words[9] = COVARIANCE_BASE;
  descriptor_words[10] = SPAN_STRIDE;
}

static job_spec_t default_spec(void)
{
  job_spec_t spec;

  memset(&spec, 0, sizeof(spec));
  spec.antenna_code = 2;
  spec.layers = 8;
  spec.group_size = 4;
  spec.subcarriers = 26;
  spec.symbols = 2;
  spec.modulation = 0xE4E4u;
  spec.es = 32768;
  spec.noise = mtn_noise_field_for_snr(2000);
  spec.load_step = 0;
  spec.mu_min = 0;
  spec.llr_scale = 256;
  spec.inverse_mode = MTN_INV_CHOLESKY;
  spec.neumann_terms = 2;
  spec.sample_base = SAMPLE_BASE;
  return spec;
}

static int build(const job_spec_t *spec, uint32_t seed, int kind, int snr_centi_db)
{
  uint32_t template_words[9], descriptor_words[16];

  make_job(spec, template_words, descriptor_words);
  return mtn_scenario_build(seed, template_words, descriptor_words, DESCRIPTOR_ADDR, kind,
                            snr_centi_db);
}

#endif

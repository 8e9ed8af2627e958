/* =============================================================================
 * mtn_job.c
 * Job decode, descriptor checks and memory geometry
 * ============================================================================= */

#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"

/* ---------------------------------------------------------------------------
 * Decode
 * ------------------------------------------------------------------------- */

static int aligned(uint32_t value)
{
  return (value & 63u) == 0;
}

void mtn_job_decode(const uint32_t template_words[8], const uint32_t descriptor_words[16],
                    mtn_job_t *job)
{
  static const int antennas[4] = { 16, 32, 64, 0 };
  int layer;

  memset(job, 0, sizeof(*job));

  job->direction          = (int)(template_words[0] & 1u);
  job->antenna_code       = (int)((template_words[0] >> 1) & 3u);
  job->layers             = (int)((template_words[0] >> 3) & 31u);
  job->group_size         = (int)((template_words[0] >> 8) & 15u);
  job->inverse_mode       = (int)((template_words[0] >> 12) & 7u);
  job->fallback_enable    = (int)((template_words[0] >> 17) & 1u);
  job->neumann_terms      = (int)((template_words[0] >> 15) & 3u);
  job->deadline_flag_only = (int)((template_words[0] >> 18) & 1u);
  job->modulation         = template_words[1];
  job->es                 = template_words[2] & 0xFFFFu;
  job->noise              = template_words[3];
  job->load_step          = template_words[4] & 0xFFFFu;
  job->mu_min             = template_words[4] >> 16;
  job->llr_scale          = template_words[6] & 0xFFFFu;
  job->prior_scale        = template_words[6] >> 16;
  job->neumann_level      = template_words[5] & 0xFFFFu;
  job->neumann_tau        = template_words[5] >> 16;
  job->power_target       = template_words[7];

  /* Downlink runs the uplink matrix chain with Es = 1 and N0 = alpha */
  if (job->direction == MTN_DIRECTION_DOWNLINK)
    job->es = 0x8000u;

  job->first_subcarrier = descriptor_words[0] & 0xFFFu;
  job->subcarriers      = (descriptor_words[0] >> 16) & 0xFFFu;
  job->symbols          = descriptor_words[1] & 0xFu;
  job->sample_base      = descriptor_words[2];
  job->sample_stride    = descriptor_words[3];
  job->estimate_base    = descriptor_words[4];
  job->group_stride     = descriptor_words[5];
  job->output_base      = descriptor_words[6];
  job->output_stride    = descriptor_words[7];
  job->report_base      = descriptor_words[8];

  job->N = antennas[job->antenna_code];
  job->M = job->layers;
  job->S = job->group_size;
  job->K = (int)job->subcarriers;
  job->T = (int)job->symbols;

  /* Geometry the model can walk */
  job->geometry_ok = job->N > 0 && job->M >= 1 && job->M <= MTN_MAX_LAYERS &&
                     job->M <= job->N && job->S >= 2 && job->S <= 12 &&
                     job->K >= 1 && job->first_subcarrier + job->subcarriers <= MTN_MAX_CARRIERS &&
                     job->T >= 1 && job->T <= MTN_MAX_SYMBOLS;

  if (job->geometry_ok) {
    job->G = (job->K + job->S - 1) / job->S;
    for (layer = 0; layer < job->M; layer++) {
      job->bits[layer] = 2 + 2 * (int)((job->modulation >> (2 * layer)) & 3u);
      job->R += job->bits[layer];
    }

    /* A downlink record is one complex sample per antenna */
    if (job->direction == MTN_DIRECTION_DOWNLINK)
      job->R = 4 * job->N;
  }

  /* Scheduler checks */
  if (!job->geometry_ok || job->inverse_mode > MTN_INV_AUTO ||
      !aligned(job->sample_base) || !aligned(job->sample_stride) ||
      !aligned(job->estimate_base) || !aligned(job->group_stride) ||
      !aligned(job->output_base) || !aligned(job->output_stride) ||
      !aligned(job->report_base))
    job->status = MTN_STATUS_DESC_ERROR;
  else
    job->status = MTN_STATUS_OK;
}

void mtn_job_decode_irc(uint32_t template_word8, const uint32_t descriptor_words[16],
                        mtn_job_t *job)
{
  job->irc_enable      = (int)(template_word8 & 1u);
  job->pic_enable      = (int)((template_word8 >> 1) & 1u);
  job->span_length     = (int)((template_word8 >> 8) & 31u);
  job->cov_load_step   = template_word8 >> 16;
  job->covariance_base = descriptor_words[9];
  job->span_stride     = descriptor_words[10];
  job->spans           = 0;

  /* Word 8's other fields mean nothing without irc_enable */
  if (!job->irc_enable) {
    job->span_length = 0;
    job->cov_load_step = 0;
    job->covariance_base = 0;
    job->span_stride = 0;
    return;
  }

  /* Extra checks of an IRC job */
  if (job->direction != MTN_DIRECTION_UPLINK || job->span_length < 1 || job->span_length > 16 ||
      !aligned(job->covariance_base) || !aligned(job->span_stride))
    job->status = MTN_STATUS_DESC_ERROR;
  if (job->geometry_ok && job->span_length >= 1)
    job->spans = (job->G + job->span_length - 1) / job->span_length;
}

/* ---------------------------------------------------------------------------
 * Geometry
 * ------------------------------------------------------------------------- */

int mtn_job_group_size(const mtn_job_t *job, int group)
{
  int remaining = job->K - group * job->S;

  return remaining < job->S ? remaining : job->S;
}

static int16_t low_half(uint32_t word)
{
  return (int16_t)(uint16_t)(word & 0xFFFFu);
}

static int16_t high_half(uint32_t word)
{
  return (int16_t)(uint16_t)(word >> 16);
}

void mtn_job_read_h(const mtn_job_t *job, int group, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS])
{
  uint32_t base = job->estimate_base + (uint32_t)group * job->group_stride;
  int n, m;

  memset(h, 0, sizeof(mtn_c32_t) * MTN_MAX_ANTENNAS * MTN_MAX_LAYERS);
  for (n = 0; n < job->N; n++)
    for (m = 0; m < job->M; m++) {
      uint32_t word = mtn_mem_read_word(base + 64u * (uint32_t)n + 4u * (uint32_t)m);
      h[n][m].re = low_half(word);
      h[n][m].im = high_half(word);
    }
}

void mtn_job_read_y(const mtn_job_t *job, int symbol, int subcarrier, mtn_c32_t y[MTN_MAX_ANTENNAS])
{
  uint32_t base = job->sample_base + (uint32_t)symbol * job->sample_stride +
                  (uint32_t)subcarrier * 4u * (uint32_t)job->N;
  int n;

  memset(y, 0, sizeof(mtn_c32_t) * MTN_MAX_ANTENNAS);
  for (n = 0; n < job->N; n++) {
    uint32_t word = mtn_mem_read_word(base + 4u * (uint32_t)n);
    y[n].re = low_half(word);
    y[n].im = high_half(word);
  }
}

void mtn_job_read_symbols(const mtn_job_t *job, int symbol, int subcarrier,
                          mtn_c32_t s[MTN_MAX_LAYERS])
{
  uint32_t base = job->sample_base + (uint32_t)symbol * job->sample_stride +
                  (uint32_t)subcarrier * 64u;
  int m;

  for (m = 0; m < MTN_MAX_LAYERS; m++) {
    uint32_t word = mtn_mem_read_word(base + 4u * (uint32_t)m);
    s[m].re = low_half(word);
    s[m].im = high_half(word);
  }
}

uint32_t mtn_job_record_addr(const mtn_job_t *job, int symbol, int subcarrier)
{
  return job->output_base + (uint32_t)symbol * job->output_stride +
         (uint32_t)subcarrier * (uint32_t)job->R;
}

/* ---------------------------------------------------------------------------
 * Covariance spans
 * ------------------------------------------------------------------------- */

int mtn_job_span_first(const mtn_job_t *job, int span)
{
  return span * job->span_length;
}

int mtn_job_span_groups(const mtn_job_t *job, int span)
{
  int remaining = job->G - span * job->span_length;

  return remaining < job->span_length ? remaining : job->span_length;
}

/* Row n takes ceil((n + 1) / 16) beats, each row from a fresh beat */
uint32_t mtn_job_cov_row_addr(const mtn_job_t *job, int span, int row)
{
  uint32_t beats = 0;
  int n;

  for (n = 0; n < row; n++)
    beats += (uint32_t)(n / 16 + 1);
  return job->covariance_base + (uint32_t)span * job->span_stride + 64u * beats;
}

int mtn_job_read_cov(const mtn_job_t *job, int span,
                     mtn_c32_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS])
{
  uint32_t row0 = mtn_job_cov_row_addr(job, span, 0);
  int n, k;

  memset(r, 0, sizeof(mtn_c32_t) * MTN_MAX_ANTENNAS * MTN_MAX_ANTENNAS);
  for (n = 0; n < job->N; n++) {
    uint32_t base = mtn_job_cov_row_addr(job, span, n);
    for (k = 0; k <= n; k++) {
      uint32_t word = mtn_mem_read_word(base + 4u * (uint32_t)k);
      r[n][k].re = low_half(word);
      r[n][k].im = k == n ? 0 : high_half(word);
      r[k][n].re = r[n][k].re;
      r[k][n].im = -r[n][k].im;
    }
  }
  return (int)(int8_t)(mtn_mem_read_word(row0 + 60u) & 0xFFu);
}

/* =============================================================================
 * mtn_scenario.c
 * Seeded channels, symbols and noise written into the image
 * ============================================================================= */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"
#include "mtn_constellation.h"

/* ---------------------------------------------------------------------------
 * Scales
 * ------------------------------------------------------------------------- */

/* Channel deviation per component, in sample units */
#define CHANNEL_SIGMA       512.0
#define SATURATE_SIGMA      8192.0

#define MAX_SCENARIOS       256

/* A weak column puts its diagonal of A near 2^-14 of layer 0's, under the
 * series floor of 2^-12 to 2^-13 with room left for N0 at 40 dB. */
#define WEAK_SCALE          (1.0 / 128.0)

/* Unit energy of a downlink layer symbol part, Q2.14 */
#define SYMBOL_ONE          16384.0

#define STREAM_CHANNEL      0x43484E4CULL
#define STREAM_SYMBOL       0x53594D42ULL
#define STREAM_NOISE        0x4E4F4953ULL

/* ---------------------------------------------------------------------------
 * Random streams (xoshiro256**, polar Box-Muller)
 * ------------------------------------------------------------------------- */

static uint64_t splitmix64(uint64_t *x)
{
  uint64_t z = (*x += 0x9E3779B97F4A7C15ULL);

  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k)
{
  return (x << k) | (x >> (64 - k));
}

void mtn_rng_seed(mtn_rng_t *rng, uint32_t seed, uint64_t stream)
{
  uint64_t x = ((uint64_t)seed << 32) ^ stream;
  int word;

  for (word = 0; word < 4; word++)
    rng->state[word] = splitmix64(&x);
  rng->has_spare = 0;
}

uint64_t mtn_rng_next(mtn_rng_t *rng)
{
  uint64_t *s = rng->state;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;

  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double mtn_rng_uniform(mtn_rng_t *rng)
{
  return (double)(mtn_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

double mtn_rng_gaussian(mtn_rng_t *rng)
{
  double u, v, radius;

  if (rng->has_spare) {
    rng->has_spare = 0;
    return rng->spare;
  }
  do {
    u = 2.0 * mtn_rng_uniform(rng) - 1.0;
    v = 2.0 * mtn_rng_uniform(rng) - 1.0;
    radius = u * u + v * v;
  } while (radius >= 1.0 || radius == 0.0);
  radius = sqrt(-2.0 * log(radius) / radius);
  rng->spare = v * radius;
  rng->has_spare = 1;
  return u * radius;
}

/* ---------------------------------------------------------------------------
 * Scenario table
 * ------------------------------------------------------------------------- */

static mtn_scenario_t *scenarios[MAX_SCENARIOS];

mtn_scenario_t *mtn_scenario_get(int handle)
{
  if (handle < 0 || handle >= MAX_SCENARIOS)
    return NULL;
  return scenarios[handle];
}

static void release_data(mtn_scenario_t *scenario)
{
  free(scenario->labels);
  free(scenario->interference);
  free(scenario);
}

void mtn_scenario_release(int handle)
{
  mtn_scenario_t *scenario = mtn_scenario_get(handle);

  if (!scenario)
    return;
  release_data(scenario);
  scenarios[handle] = NULL;
}

int mtn_scenario_job(int handle, mtn_job_t *job)
{
  mtn_scenario_t *scenario = mtn_scenario_get(handle);
  uint32_t descriptor[16];
  int word;

  if (!scenario)
    return -1;
  for (word = 0; word < 16; word++)
    descriptor[word] = mtn_mem_read_word(scenario->descriptor_addr + 4u * (uint32_t)word);
  mtn_job_decode(scenario->template_words, descriptor, job);
  mtn_job_decode_irc(scenario->template_words[8], descriptor, job);

  /* No fetch from a misaligned descriptor address */
  if (scenario->descriptor_addr & 63u)
    job->status = MTN_STATUS_DESC_ERROR;
  return 0;
}

int mtn_scenario_has_labels(const mtn_scenario_t *scenario, const mtn_job_t *job)
{
  return scenario && scenario->labels && job->geometry_ok &&
         job->T == scenario->label_symbols && job->K == scenario->label_subcarriers &&
         job->M == scenario->label_layers;
}

int mtn_scenario_label(const mtn_scenario_t *scenario, const mtn_job_t *job,
                       int symbol, int subcarrier, int layer)
{
  return scenario->labels[((size_t)symbol * (size_t)job->K + (size_t)subcarrier) *
                          MTN_MAX_LAYERS + (size_t)layer];
}

/* ---------------------------------------------------------------------------
 * Sample helpers
 * ------------------------------------------------------------------------- */

static int32_t to_sample(double value)
{
  double rounded = floor(value + 0.5);

  if (rounded > 32767.0)
    return 32767;
  if (rounded < -32768.0)
    return -32768;
  return (int32_t)rounded;
}

static uint32_t pack_sample(int32_t re, int32_t im)
{
  return ((uint32_t)(uint16_t)(int16_t)im << 16) | (uint32_t)(uint16_t)(int16_t)re;
}

uint32_t mtn_noise_field_for_snr(int snr_centi_db)
{
  double sigma_h2 = 2.0 * CHANNEL_SIGMA * CHANNEL_SIGMA;
  double n0 = sigma_h2 / pow(10.0, snr_centi_db / 1000.0);
  double field = floor(n0 * 256.0 + 0.5);

  if (field > 4294967295.0)
    return 0xFFFFFFFFu;
  return (uint32_t)field;
}

/* ---------------------------------------------------------------------------
 * Build
 * ------------------------------------------------------------------------- */

/* Layers whose channel column is cleared in a group, as a bit mask */
static uint32_t zero_columns(int channel_kind, int group, int M)
{
  int first;

  if (channel_kind != MTN_CHANNEL_ZERO_ONE && channel_kind != MTN_CHANNEL_ZERO_TWO)
    return 0;
  first = (group / 3) % M;
  if (group % 3 == 1)
    return 1u << first;
  if (group % 3 == 2 && channel_kind == MTN_CHANNEL_ZERO_TWO)
    return 1u << ((first + 1) % M) | 1u << ((first + 2) % M);
  return 0;
}

/* Layer whose column is a weak copy of layer 0's in a group, or -1 */
static int weak_column(int channel_kind, int group, int M)
{
  if (channel_kind != MTN_CHANNEL_WEAK_ONE || group % 2 == 0)
    return -1;
  return 1 + (group / 2) % (M - 1);
}

/* Interferers and covariance of the next build */
typedef struct {
  int set;
  int interferers;
  int inr_centi_db[MTN_MAX_INTERFERERS];
  int cov_kind;
  int options;
} irc_setting_t;

static irc_setting_t pending;

void mtn_scenario_set_irc(int interferers, int inr_centi_db, int cov_kind)
{
  int i;

  memset(&pending, 0, sizeof(pending));
  pending.set = 1;
  pending.interferers = interferers;
  pending.cov_kind = cov_kind;
  for (i = 0; i < MTN_MAX_INTERFERERS; i++)
    pending.inr_centi_db[i] = inr_centi_db;
}

void mtn_scenario_set_irc_detail(const int inr_centi_db[4], int options)
{
  int i;

  pending.set = 1;
  for (i = 0; i < MTN_MAX_INTERFERERS; i++)
    pending.inr_centi_db[i] = inr_centi_db[i];
  pending.options = options;
}

static int scenario_build(uint32_t seed,
                          const uint32_t template_words[9],
                          const uint32_t descriptor_words[16],
                          uint32_t descriptor_addr,
                          int channel_kind,
                          int snr_centi_db,
                          const irc_setting_t *irc)
{
  static mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  mtn_scenario_t *scenario;
  mtn_estimator_t *estimator = NULL;
  mtn_job_t job;
  mtn_rng_t channel_rng, symbol_rng, noise_rng;
  double sigma, noise_sigma;
  double jam_re[MTN_MAX_ANTENNAS], jam_im[MTN_MAX_ANTENNAS];
  int handle, word, group, n, m, t, k;

  if (channel_kind < MTN_CHANNEL_RAYLEIGH || channel_kind > MTN_CHANNEL_WEAK_ONE)
    return -1;
  mtn_job_decode(template_words, descriptor_words, &job);
  mtn_job_decode_irc(template_words[8], descriptor_words, &job);
  if (irc->interferers < 0 || irc->interferers > MTN_MAX_INTERFERERS ||
      irc->cov_kind < MTN_COV_ESTIMATED || irc->cov_kind > MTN_COV_INPUT_ODD)
    return -1;
  if (channel_kind != MTN_CHANNEL_RAYLEIGH && channel_kind != MTN_CHANNEL_SATURATE &&
      channel_kind != MTN_CHANNEL_UNEQUAL && job.geometry_ok && job.M < 2)
    return -1;

  for (handle = 0; handle < MAX_SCENARIOS; handle++)
    if (!scenarios[handle])
      break;
  if (handle == MAX_SCENARIOS)
    return -1;

  scenario = (mtn_scenario_t *)calloc(1, sizeof(*scenario));
  if (!scenario)
    return -1;
  scenario->seed = seed;
  scenario->kind = channel_kind;
  scenario->snr_centi_db = snr_centi_db;
  scenario->descriptor_addr = descriptor_addr;
  memcpy(scenario->template_words, template_words, sizeof(scenario->template_words));
  scenario->interferers = irc->interferers;
  memcpy(scenario->inr_centi_db, irc->inr_centi_db, sizeof(scenario->inr_centi_db));
  scenario->cov_kind = irc->cov_kind;
  scenario->irc_options = irc->options;
  scenario->block_length = (int)(template_words[8] >> 8 & 31u);
  if ((irc->options & MTN_IRC_PER_GROUP) || scenario->block_length < 1 ||
      scenario->block_length > 16)
    scenario->block_length = 1;

  for (word = 0; word < 16; word++)
    mtn_mem_poke_word(descriptor_addr + 4u * (uint32_t)word, descriptor_words[word]);

  /* No data for a job that cannot be walked */
  if (!job.geometry_ok) {
    scenarios[handle] = scenario;
    return handle;
  }

  scenario->labels = (uint8_t *)calloc((size_t)job.T * (size_t)job.K * MTN_MAX_LAYERS, 1);
  if (!scenario->labels) {
    free(scenario);
    return -1;
  }

  scenario->label_symbols = job.T;
  scenario->label_subcarriers = job.K;
  scenario->label_layers = job.M;

  sigma = channel_kind == MTN_CHANNEL_SATURATE ? SATURATE_SIGMA / sqrt((double)job.M)
                                               : CHANNEL_SIGMA;
  noise_sigma = 0.0;
  if (channel_kind != MTN_CHANNEL_SATURATE && snr_centi_db < MTN_SNR_NOISELESS)
    noise_sigma = sqrt(2.0 * CHANNEL_SIGMA * CHANNEL_SIGMA /
                       pow(10.0, snr_centi_db / 1000.0) / 2.0);

  mtn_rng_seed(&channel_rng, seed, STREAM_CHANNEL);
  mtn_rng_seed(&symbol_rng, seed, STREAM_SYMBOL);
  mtn_rng_seed(&noise_rng, seed, STREAM_NOISE);

  /* Interferers and covariance of an uplink scenario */
  if ((irc->set || job.irc_enable) && job.direction == MTN_DIRECTION_UPLINK) {
    scenario->noise_power = 2.0 * noise_sigma * noise_sigma;
    estimator = mtn_estimator_start(scenario, &job);
    if (!estimator) {
      release_data(scenario);
      return -1;
    }
  }

  /* Transmitted labels */
  for (t = 0; t < job.T; t++)
    for (k = 0; k < job.K; k++)
      for (m = 0; m < job.M; m++)
        scenario->labels[((size_t)t * (size_t)job.K + (size_t)k) * MTN_MAX_LAYERS + (size_t)m] =
          (uint8_t)(mtn_rng_next(&symbol_rng) >> 56 & ((1u << job.bits[m]) - 1u));

  for (group = 0; group < job.G; group++) {
    uint32_t est = job.estimate_base + (uint32_t)group * job.group_stride;
    int first = group * job.S;
    int size = mtn_job_group_size(&job, group);
    uint32_t zeroed = zero_columns(channel_kind, group, job.M);
    int weak = weak_column(channel_kind, group, job.M);

    /* Channel, unused layers filled too */
    for (n = 0; n < job.N; n++)
      for (m = 0; m < MTN_MAX_LAYERS; m++) {
        double scale = channel_kind == MTN_CHANNEL_UNEQUAL ? sigma * pow(2.0, -0.5 * m) : sigma;
        h[n][m].re = to_sample(scale * mtn_rng_gaussian(&channel_rng));
        h[n][m].im = to_sample(scale * mtn_rng_gaussian(&channel_rng));
      }
    for (n = 0; n < job.N; n++) {
      if (channel_kind == MTN_CHANNEL_COLLINEAR)
        h[n][1] = h[n][0];
      if (channel_kind == MTN_CHANNEL_ZERO_COL)
        h[n][1].re = h[n][1].im = 0;
      for (m = 0; m < job.M; m++)
        if (zeroed >> m & 1u)
          h[n][m].re = h[n][m].im = 0;
      if (weak >= 0) {
        h[n][weak].re = to_sample(WEAK_SCALE * h[n][0].re);
        h[n][weak].im = to_sample(WEAK_SCALE * h[n][0].im);
      }
      for (m = 0; m < MTN_MAX_LAYERS; m++)
        mtn_mem_poke_word(est + 64u * (uint32_t)n + 4u * (uint32_t)m,
                          pack_sample(h[n][m].re, h[n][m].im));
    }
    if (estimator)
      mtn_estimator_group(estimator, &job, group, h);

    /* Layer symbols, Q2.14, with filler in the ignored layers */
    if (job.direction == MTN_DIRECTION_DOWNLINK) {
      for (t = 0; t < job.T; t++)
        for (k = first; k < first + size; k++) {
          uint32_t base = job.sample_base + (uint32_t)t * job.sample_stride + 64u * (uint32_t)k;
          for (m = 0; m < MTN_MAX_LAYERS; m++) {
            uint32_t word = (uint32_t)mtn_rng_next(&symbol_rng);
            if (m < job.M) {
              int label = mtn_scenario_label(scenario, &job, t, k, m);
              int order = (job.bits[m] - 2) / 2;
              word = pack_sample(to_sample(SYMBOL_ONE * mtn_constellation[order][label][0]),
                                 to_sample(SYMBOL_ONE * mtn_constellation[order][label][1]));
            }
            mtn_mem_poke_word(base + 4u * (uint32_t)m, word);
          }
        }
      continue;
    }

    /* Samples of the group */
    for (t = 0; t < job.T; t++)
      for (k = first; k < first + size; k++) {
        uint32_t base = job.sample_base + (uint32_t)t * job.sample_stride +
                        (uint32_t)k * 4u * (uint32_t)job.N;
        double x_re[MTN_MAX_LAYERS], x_im[MTN_MAX_LAYERS];

        for (m = 0; m < job.M; m++) {
          int label = mtn_scenario_label(scenario, &job, t, k, m);
          int order = (job.bits[m] - 2) / 2;
          x_re[m] = mtn_constellation[order][label][0];
          x_im[m] = mtn_constellation[order][label][1];
        }
        if (estimator)
          mtn_estimator_re(estimator, &job, group, jam_re, jam_im);
        for (n = 0; n < job.N; n++) {
          double y_re = 0.0, y_im = 0.0;
          for (m = 0; m < job.M; m++) {
            y_re += h[n][m].re * x_re[m] - h[n][m].im * x_im[m];
            y_im += h[n][m].re * x_im[m] + h[n][m].im * x_re[m];
          }
          if (estimator) {
            y_re += jam_re[n];
            y_im += jam_im[n];
          }
          if (noise_sigma > 0.0) {
            y_re += noise_sigma * mtn_rng_gaussian(&noise_rng);
            y_im += noise_sigma * mtn_rng_gaussian(&noise_rng);
          }
          mtn_mem_poke_word(base + 4u * (uint32_t)n, pack_sample(to_sample(y_re), to_sample(y_im)));
        }
      }
  }

  mtn_estimator_finish(estimator);
  scenarios[handle] = scenario;
  return handle;
}

int mtn_scenario_build(uint32_t seed,
                       const uint32_t template_words[9],
                       const uint32_t descriptor_words[16],
                       uint32_t descriptor_addr,
                       int channel_kind,
                       int snr_centi_db)
{
  irc_setting_t irc = pending;

  memset(&pending, 0, sizeof(pending));
  return scenario_build(seed, template_words, descriptor_words, descriptor_addr, channel_kind,
                        snr_centi_db, &irc);
}

/* =============================================================================
 * mtn_soft.c
 * PIC soft mapper and decoder priors
 * ============================================================================= */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"
#include "mtn_lut.h"
#include "mtn_soft_lut.h"

#define ONE16       ((int64_t)1 << 16)
#define ONE17       ((int64_t)1 << 17)
#define TANH_LAST   (MTN_TANH_ENTRIES - 1)

#define STREAM_PRIOR 0x5052494FULL

/* ===========================================================================
 * Prior records and beats
 * ========================================================================= */

static int soft_job_ok(const mtn_job_t *job)
{
  return job->geometry_ok && job->direction == MTN_DIRECTION_UPLINK;
}

static int coordinate_bits(const mtn_job_t *job, int layer)
{
  return job->bits[layer] / 2;
}

uint32_t mtn_prior_record_addr(const mtn_job_t *job, uint32_t base, uint32_t stride, int symbol,
                               int subcarrier)
{
  return base + (uint32_t)symbol * stride + (uint32_t)subcarrier * (uint32_t)job->R;
}

int mtn_soft_chunk_beats(const mtn_job_t *job, uint32_t base, uint32_t stride, int group,
                         int symbol, mtn_prior_beat_t beats[MTN_PRIOR_CHUNK_BEATS])
{
  int size = mtn_job_group_size(job, group);
  uint32_t first = mtn_prior_record_addr(job, base, stride, symbol, group * job->S);
  int offset = (int)(first & 63u);
  int count = (offset + size * job->R + 63) / 64;
  int beat, word, byte;

  if (!soft_job_ok(job) || count > MTN_PRIOR_CHUNK_BEATS)
    return -1;

  for (beat = 0; beat < count; beat++) {
    uint32_t data[16];

    mtn_mem_read_beat((first & ~63u) + 64u * (uint32_t)beat, data);
    beats[beat].seq = group;
    beats[beat].first = beat == 0;
    beats[beat].last = beat == count - 1;
    beats[beat].offset = beat == 0 ? offset : 0;
    for (word = 0; word < 16; word++)
      for (byte = 0; byte < 4; byte++)
        beats[beat].data[4 * word + byte] = (uint8_t)(data[word] >> (8 * byte));
  }
  return count;
}

/* Returns the records of the chunk, or -1 when the beats break the framing */
int mtn_soft_unpack(const mtn_job_t *job, int group, const mtn_prior_beat_t *beats, int count,
                    uint8_t *records)
{
  int size = mtn_job_group_size(job, group);
  int need = size * job->R;
  int taken = 0;
  int beat, byte;

  if (!soft_job_ok(job) || count < 1)
    return -1;

  for (beat = 0; beat < count; beat++) {
    const mtn_prior_beat_t *b = &beats[beat];
    int start = beat == 0 ? b->offset : 0;

    if (b->seq != group || b->first != (beat == 0) || b->last != (beat == count - 1) ||
        (beat > 0 && b->offset != 0) || b->offset < 0 || b->offset > 63)
      return -1;

    /* A beat that holds no byte of the chunk is a framing error */
    if (taken >= need)
      return -1;
    for (byte = start; byte < 64 && taken < need; byte++)
      records[taken++] = b->data[byte];
  }
  return taken == need ? size : -1;
}

/* ===========================================================================
 * Codes to t
 * ========================================================================= */

void mtn_soft_job_table(uint32_t prior_scale, uint32_t table[MTN_SOFT_CODES])
{
  uint32_t scale = prior_scale & 0xFFFFu;
  int64_t y;
  int p, a;

  if (scale == 0) {
    memset(table, 0, MTN_SOFT_CODES * sizeof(uint32_t));
    return;
  }

  p = mtn_msb(scale);
  y = (int64_t)mtn_recip((uint64_t)scale << (17 - p));
  for (a = 0; a < MTN_SOFT_CODES; a++) {
    int64_t x = mtn_rnd((int64_t)a * y, p + 1);

    table[a] = mtn_tanh_table[x > TANH_LAST ? TANH_LAST : x];
  }
}

int32_t mtn_soft_t(const uint32_t table[MTN_SOFT_CODES], int8_t code)
{
  int magnitude = code < 0 ? -(int)code : (int)code;
  int32_t t;

  if (magnitude > MTN_SOFT_CODES - 1)
    magnitude = MTN_SOFT_CODES - 1;
  t = (int32_t)table[magnitude];
  return code < 0 ? -t : t;
}

/* ===========================================================================
 * Bit-true soft symbols
 * ========================================================================= */

void mtn_fixed_soft_coordinate(int q, const int32_t t[4], int64_t *mean, int64_t *second,
                               int64_t *variance, int32_t *xb)
{
  int64_t mu = t[q - 1];
  int64_t pm = ONE16;
  int64_t ur, var;
  int i;

  /* Nested moments, innermost bit first */
  for (i = q - 2; i >= 0; i--) {
    int l = q - 1 - i;
    int64_t d = mtn_rnd((ONE16 << l) - mu, l);

    pm = ((int64_t)1 << (16 + 2 * l)) - ((int64_t)1 << (l + 1)) * mu + pm;
    mu = mtn_rnd((int64_t)t[i] * d, 16 - l);
  }

  /* Unit-energy grid */
  ur = mtn_rnd(mu, q - 1);
  var = pm * ((int64_t)1 << (18 - 2 * q)) - ur * ur;
  if (var < 0)
    var = 0;

  *mean = mu;
  *second = pm;
  *variance = var;
  *xb = (int32_t)mtn_clamp(mtn_rnd(ur * (int64_t)mtn_mean_scale[q - 1], 23), -2047, 2047);
}

/* t holds the record order of the layer, b0 to b(2q - 1) */
void mtn_fixed_soft_layer(int q, const int32_t t[8], int32_t *xb_i, int32_t *xb_q, uint32_t *e)
{
  int32_t t_i[4], t_q[4];
  int64_t mean, second, var_i, var_q, vr;
  int i;

  for (i = 0; i < q; i++) {
    t_i[i] = t[2 * i];
    t_q[i] = t[2 * i + 1];
  }
  mtn_fixed_soft_coordinate(q, t_i, &mean, &second, &var_i, xb_i);
  mtn_fixed_soft_coordinate(q, t_q, &mean, &second, &var_q, xb_q);

  vr = mtn_rnd(var_i + var_q, 17);
  *e = (uint32_t)mtn_rnd(vr * (int64_t)mtn_energy_scale[q - 1], mtn_energy_shift[q - 1]);
}

void mtn_fixed_soft_re(const mtn_job_t *job, const uint32_t table[MTN_SOFT_CODES],
                       const uint8_t *record, int32_t xb_i[MTN_MAX_LAYERS],
                       int32_t xb_q[MTN_MAX_LAYERS], uint32_t e[MTN_MAX_LAYERS])
{
  int first = 0;
  int m, k;

  for (m = 0; m < MTN_MAX_LAYERS; m++) {
    int32_t t[8];
    int q;

    xb_i[m] = xb_q[m] = 0;
    e[m] = 0;
    if (m >= job->M)
      continue;

    q = coordinate_bits(job, m);
    for (k = 0; k < 2 * q; k++)
      t[k] = mtn_soft_t(table, (int8_t)record[first + k]);
    mtn_fixed_soft_layer(q, t, &xb_i[m], &xb_q[m], &e[m]);
    first += 2 * q;
  }
}

void mtn_soft_fifo_word(const int32_t xb_i[MTN_MAX_LAYERS], const int32_t xb_q[MTN_MAX_LAYERS],
                        uint32_t word[MTN_SOFT_FIFO_WORDS])
{
  int m, bit;

  memset(word, 0, MTN_SOFT_FIFO_WORDS * sizeof(uint32_t));
  for (m = 0; m < MTN_MAX_LAYERS; m++) {
    uint32_t entry = ((uint32_t)xb_i[m] & 0xFFFu) | ((uint32_t)xb_q[m] & 0xFFFu) << 12;

    for (bit = 0; bit < 24; bit++)
      if (entry >> bit & 1u) {
        int position = 24 * m + bit;

        word[position / 32] |= 1u << (position % 32);
      }
  }
}

/* ===========================================================================
 * Bit-true group variance and constants
 * ========================================================================= */

uint32_t mtn_fixed_soft_average(uint64_t sum, int count)
{
  int shift = 17 + mtn_msb((uint64_t)count);

  return (uint32_t)mtn_rnd((int64_t)(sum * mtn_count_recip[count]), shift);
}

uint32_t mtn_fixed_soft_clamp(uint32_t average)
{
  return (uint32_t)mtn_clamp(average, MTN_SOFT_RHO_MIN, ONE16);
}

static void normalize(uint64_t value, uint32_t *mant, int *exponent)
{
  int p = mtn_msb(value);

  *mant = (uint32_t)(p >= 17 ? value >> (p - 17) : value << (17 - p));
  *exponent = p - 17;
}

void mtn_fixed_soft_constants(uint32_t rho, mtn_soft_const_t *constants)
{
  int64_t pivot, y, r0, s0, t1, t2, e, rr, u, dd, ss, l;
  uint32_t mi, mq;
  int p, k, ei, eq;

  if (rho >= ONE16) {
    constants->scale = (uint32_t)ONE17;
    constants->inv_mant = (uint32_t)ONE17;
    constants->inv_exp = 0;
    constants->ratio_mant = (uint32_t)ONE17;
    constants->ratio_exp = 0;
    return;
  }

  /* Root path of the Cholesky array */
  pivot = (int64_t)rho << 18;
  p = mtn_msb((uint64_t)pivot);
  k = (p - 16) / 2;
  y = pivot >> (2 * k);
  r0 = mtn_rsqrt_seed[(y >> 9) - 128];
  s0 = mtn_sqrt_seed[(y >> 9) - 128];

  t1 = mtn_rnd(r0 * r0, 17);
  t2 = mtn_rnd(y * t1, 16);
  e  = mtn_clamp(ONE17 - t2, -ONE17, ONE17 - 1);
  rr = mtn_clamp(r0 + mtn_rnd(r0 * e, 18), 0, 2 * ONE17 - 1);

  u  = mtn_rnd(s0 * s0, 16);
  dd = mtn_clamp(y - u, -ONE17, ONE17 - 1);
  ss = mtn_clamp(s0 + mtn_rnd(r0 * dd, 18), 0, 2 * ONE17 - 1);

  l = mtn_rnd(ss, 8 - k);
  constants->scale = (uint32_t)(l < ONE17 - 1 ? l : ONE17 - 1);

  /* Inverse root and its square as floating values */
  normalize((uint64_t)rr, &mi, &ei);
  constants->inv_mant = mi;
  constants->inv_exp = ei + 9 - k;
  normalize((uint64_t)mi * mi, &mq, &eq);
  constants->ratio_mant = mq;
  constants->ratio_exp = eq + 2 * constants->inv_exp - 17;
}

int mtn_fixed_soft_group(const mtn_job_t *job, uint32_t base, uint32_t stride, int group,
                         mtn_soft_group_t *out)
{
  uint32_t table[MTN_SOFT_CODES];
  uint8_t records[12 * MTN_RECORD_BYTES];
  mtn_prior_beat_t beats[MTN_PRIOR_CHUNK_BEATS];
  int size, symbol, subcarrier, m;

  memset(out, 0, sizeof(*out));
  if (!soft_job_ok(job) || !job->pic_enable || group < 0 || group >= job->G)
    return -1;

  size = mtn_job_group_size(job, group);
  out->M = job->M;
  out->count = size * job->T;
  mtn_soft_job_table(job->prior_scale, table);

  /* Chunks in symbol order */
  for (symbol = 0; symbol < job->T; symbol++) {
    int count = mtn_soft_chunk_beats(job, base, stride, group, symbol, beats);

    if (count < 0 || mtn_soft_unpack(job, group, beats, count, records) != size)
      return -1;
    for (subcarrier = 0; subcarrier < size; subcarrier++) {
      int re = symbol * size + subcarrier;

      mtn_fixed_soft_re(job, table, records + subcarrier * job->R, out->xb_i[re], out->xb_q[re],
                        out->e[re]);
      mtn_soft_fifo_word(out->xb_i[re], out->xb_q[re], out->fifo[re]);
      for (m = 0; m < job->M; m++)
        out->sum[m] += out->e[re][m];
    }
  }

  /* Layers outside the job read as exactly one */
  for (m = 0; m < MTN_MAX_LAYERS; m++) {
    if (m < job->M) {
      out->average[m] = mtn_fixed_soft_average(out->sum[m], out->count);
      out->rho[m] = mtn_fixed_soft_clamp(out->average[m]);
    } else {
      out->rho[m] = (uint32_t)ONE16;
    }
    mtn_fixed_soft_constants(out->rho[m], &out->constants[m]);
  }
  return 0;
}

/* ===========================================================================
 * Double soft symbols
 * ========================================================================= */

double mtn_soft_prior_nats(int code, uint32_t prior_scale)
{
  uint32_t scale = prior_scale & 0xFFFFu;

  if (code < -127)
    code = -127;
  if (code > 127)
    code = 127;
  return scale ? (double)code * 256.0 / (double)scale : 0.0;
}

double mtn_soft_grid_energy(int q)
{
  return 2.0 * (double)((1 << (2 * q)) - 1) / 3.0;
}

/* Mean and second moment of one coordinate on the integer grid */
void mtn_double_soft_coordinate(int q, const double llr[4], double *mean, double *second)
{
  double mu = tanh(0.5 * llr[q - 1]);
  double pm = 1.0;
  int i;

  for (i = q - 2; i >= 0; i--) {
    double c = (double)(1 << (q - 1 - i));

    pm = c * c - 2.0 * c * mu + pm;
    mu = tanh(0.5 * llr[i]) * (c - mu);
  }
  *mean = mu;
  *second = pm;
}

void mtn_double_soft_layer(int q, const double llr[8], mtn_cd_t *xbar, double *e)
{
  double llr_i[4], llr_q[4], mean_i, mean_q, second_i, second_q;
  double energy = mtn_soft_grid_energy(q);
  double root = sqrt(energy);
  int i;

  for (i = 0; i < q; i++) {
    llr_i[i] = llr[2 * i];
    llr_q[i] = llr[2 * i + 1];
  }
  mtn_double_soft_coordinate(q, llr_i, &mean_i, &second_i);
  mtn_double_soft_coordinate(q, llr_q, &mean_q, &second_q);

  xbar->re = mean_i / root;
  xbar->im = mean_q / root;
  *e = (second_i - mean_i * mean_i + second_q - mean_q * mean_q) / energy;
}

double mtn_double_soft_clamp(double average)
{
  double floor_rho = (double)MTN_SOFT_RHO_MIN / 65536.0;

  return average < floor_rho ? floor_rho : average > 1.0 ? 1.0 : average;
}

int mtn_double_soft_group(const mtn_job_t *job, uint32_t base, uint32_t stride, int group,
                          mtn_soft_group_double_t *out)
{
  int size, symbol, subcarrier, m, k;

  memset(out, 0, sizeof(*out));
  if (!soft_job_ok(job) || !job->pic_enable || group < 0 || group >= job->G)
    return -1;

  size = mtn_job_group_size(job, group);
  out->M = job->M;
  out->count = size * job->T;

  for (symbol = 0; symbol < job->T; symbol++)
    for (subcarrier = 0; subcarrier < size; subcarrier++) {
      uint32_t addr = mtn_prior_record_addr(job, base, stride, symbol,
                                            group * job->S + subcarrier);
      int re = symbol * size + subcarrier;

      for (m = 0; m < job->M; m++) {
        int q = coordinate_bits(job, m);
        double llr[8];

        for (k = 0; k < 2 * q; k++)
          llr[k] = mtn_soft_prior_nats((int8_t)mtn_mem_read_byte(addr++), job->prior_scale);
        mtn_double_soft_layer(q, llr, &out->xbar[re][m], &out->e[re][m]);
        out->average[m] += out->e[re][m];
      }
    }

  for (m = 0; m < MTN_MAX_LAYERS; m++) {
    if (m < job->M) {
      out->average[m] /= (double)out->count;
      out->rho[m] = mtn_double_soft_clamp(out->average[m]);
    } else {
      out->rho[m] = 1.0;
    }
    out->scale[m] = sqrt(out->rho[m]);
    out->inverse[m] = 1.0 / out->scale[m];
    out->ratio[m] = 1.0 / out->rho[m];
  }
  return 0;
}

/* ===========================================================================
 * Decoder priors
 * ========================================================================= */

static int8_t saturate_code(double value)
{
  double rounded = value < 0.0 ? -floor(-value + 0.5) : floor(value + 0.5);

  return (int8_t)(rounded > 127.0 ? 127 : rounded < -127.0 ? -127 : (int)rounded);
}

/* Nearest code, halves away from zero */
int8_t mtn_prior_code(double llr_nats, uint32_t prior_scale)
{
  return saturate_code(llr_nats * (double)(prior_scale & 0xFFFFu) / 256.0);
}

int8_t mtn_prior_rescale(int8_t code, uint32_t llr_scale, uint32_t prior_scale)
{
  int64_t value = code < -127 ? -127 : code;
  int64_t numerator, denominator = llr_scale & 0xFFFFu;
  int64_t magnitude;

  if (denominator == 0)
    return 0;
  numerator = value * (int64_t)(prior_scale & 0xFFFFu);
  magnitude = (2 * (numerator < 0 ? -numerator : numerator) + denominator) / (2 * denominator);
  if (magnitude > 127)
    magnitude = 127;
  return (int8_t)(numerator < 0 ? -magnitude : magnitude);
}

/* labels hold the bits of each layer with b0 in the MSB, as the scenario's */
void mtn_prior_gaussian_record(const mtn_job_t *job, mtn_rng_t *rng,
                               const int labels[MTN_MAX_LAYERS], double sigma_a,
                               uint8_t *record)
{
  int first = 0;
  int m, k;

  for (m = 0; m < job->M; m++) {
    int bits = job->bits[m];

    for (k = 0; k < bits; k++) {
      int bit = labels[m] >> (bits - 1 - k) & 1;
      double llr = 0.5 * sigma_a * sigma_a * (1 - 2 * bit) + sigma_a * mtn_rng_gaussian(rng);

      record[first + k] = (uint8_t)mtn_prior_code(llr, job->prior_scale);
    }
    first += bits;
  }
}

int mtn_prior_write_gaussian(int handle, uint32_t seed, double sigma_a, uint32_t base,
                             uint32_t stride)
{
  mtn_scenario_t *scenario = mtn_scenario_get(handle);
  uint8_t record[MTN_RECORD_BYTES];
  mtn_rng_t rng;
  mtn_job_t job;
  int symbol, subcarrier, m, byte;

  if (!scenario || mtn_scenario_job(handle, &job) != 0 || !soft_job_ok(&job) ||
      !mtn_scenario_has_labels(scenario, &job))
    return -1;

  mtn_rng_seed(&rng, seed, STREAM_PRIOR);
  for (symbol = 0; symbol < job.T; symbol++)
    for (subcarrier = 0; subcarrier < job.K; subcarrier++) {
      int labels[MTN_MAX_LAYERS] = { 0 };
      uint32_t addr = mtn_prior_record_addr(&job, base, stride, symbol, subcarrier);

      for (m = 0; m < job.M; m++)
        labels[m] = mtn_scenario_label(scenario, &job, symbol, subcarrier, m);
      mtn_prior_gaussian_record(&job, &rng, labels, sigma_a, record);
      for (byte = 0; byte < job.R; byte++)
        mtn_mem_poke_byte(addr + (uint32_t)byte, record[byte]);
    }
  return 0;
}

/* The earlier job's records must have the layout of the PIC job's */
int mtn_prior_write_from_output(const mtn_job_t *earlier, const mtn_job_t *job, uint32_t base,
                                uint32_t stride)
{
  int symbol, subcarrier, byte, m;

  if (!soft_job_ok(earlier) || !soft_job_ok(job) || earlier->M != job->M ||
      earlier->K != job->K || earlier->T != job->T)
    return -1;
  for (m = 0; m < job->M; m++)
    if (earlier->bits[m] != job->bits[m])
      return -1;

  for (symbol = 0; symbol < job->T; symbol++)
    for (subcarrier = 0; subcarrier < job->K; subcarrier++) {
      uint32_t from = mtn_job_record_addr(earlier, symbol, subcarrier);
      uint32_t to = mtn_prior_record_addr(job, base, stride, symbol, subcarrier);

      for (byte = 0; byte < job->R; byte++) {
        int8_t code = (int8_t)mtn_mem_read_byte(from + (uint32_t)byte);

        mtn_mem_poke_byte(to + (uint32_t)byte,
                          (uint8_t)mtn_prior_rescale(code, earlier->llr_scale, job->prior_scale));
      }
    }
  return 0;
}

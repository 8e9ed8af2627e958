/* =============================================================================
 * mtn_soft_test.c
 * PIC soft mapper and decoder priors self-test
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"
#include "mtn_constellation.h"
#include "mtn_soft_lut.h"
#include "mtn_test_jobs.h"

#define PRIOR_BASE   0x50000000u
#define ONE16        65536.0
#define E_MAX        173478u
#define RECIP_BOUND  (1.0 / 32768.0)

/* Relative errors of the constants over every r, Soft Mapper Arithmetic, section 7.1 */
#define SCALE_ERROR  1.3e-4
#define INV_ERROR    1.6e-5
#define RATIO_ERROR  3.9e-5

/* ---------------------------------------------------------------------------
 * Jobs
 * ------------------------------------------------------------------------- */

static job_spec_t pic_spec(int layers, uint32_t modulation, int group_size, int subcarriers,
                           int symbols)
{
  job_spec_t spec = default_spec();

  spec.antenna_code = 0;
  spec.layers = layers;
  spec.modulation = modulation;
  spec.group_size = group_size;
  spec.subcarriers = subcarriers;
  spec.symbols = symbols;
  return spec;
}

static void pic_words(const job_spec_t *spec, uint32_t prior_scale, uint32_t template_words[9],
                      uint32_t descriptor_words[16])
{
  make_job(spec, template_words, descriptor_words);
  template_words[6] |= prior_scale << 16;
  template_words[8] |= 2u;
}

static void pic_job(const job_spec_t *spec, uint32_t prior_scale, mtn_job_t *job)
{
  uint32_t template_words[9], descriptor_words[16];

  pic_words(spec, prior_scale, template_words, descriptor_words);
  mtn_job_decode(template_words, descriptor_words, job);
  mtn_job_decode_irc(template_words[8], descriptor_words, job);
}

static int pic_build(const job_spec_t *spec, uint32_t prior_scale, uint32_t seed, int snr)
{
  uint32_t template_words[9], descriptor_words[16];

  pic_words(spec, prior_scale, template_words, descriptor_words);
  return mtn_scenario_build(seed, template_words, descriptor_words, DESCRIPTOR_ADDR,
                            MTN_CHANNEL_RAYLEIGH, snr);
}

/* Every record of the job's priors, from a code source */
static void write_priors(const mtn_job_t *job, int (*code)(const mtn_job_t *, int, int, int,
                                                           void *),
                         void *context)
{
  int t, k, byte;

  for (t = 0; t < job->T; t++)
    for (k = 0; k < job->K; k++) {
      uint32_t addr = mtn_prior_record_addr(job, PRIOR_BASE, job->output_stride, t, k);

      for (byte = 0; byte < job->R; byte++)
        mtn_mem_poke_byte(addr + (uint32_t)byte, (uint8_t)code(job, t, k, byte, context));
    }
}

static int code_zero(const mtn_job_t *job, int t, int k, int byte, void *context)
{
  (void)job; (void)t; (void)k; (void)byte; (void)context;
  return 0;
}

static int code_random(const mtn_job_t *job, int t, int k, int byte, void *context)
{
  (void)job; (void)t; (void)k; (void)byte;
  return (int)(mtn_rng_next((mtn_rng_t *)context) >> 56) - 128;
}

/* Sign from the stream, magnitude 127 */
static int code_saturated(const mtn_job_t *job, int t, int k, int byte, void *context)
{
  (void)job; (void)t; (void)k; (void)byte;
  return (mtn_rng_next((mtn_rng_t *)context) >> 63) ? -127 : 127;
}

/* 256-QAM, weak sign bits, inner bits -24 codes (bit 1, outer points) */
static int code_outer(const mtn_job_t *job, int t, int k, int byte, void *context)
{
  (void)job; (void)t; (void)k;
  if ((byte % 8) < 2)
    return (int)(mtn_rng_next((mtn_rng_t *)context) >> 61) - 4;
  return -24;
}

/* ---------------------------------------------------------------------------
 * References
 * ------------------------------------------------------------------------- */

static const double (*constellation(int q))[2]
{
  switch (q) {
  case 1:  return mtn_constellation_qpsk;
  case 2:  return mtn_constellation_16qam;
  case 3:  return mtn_constellation_64qam;
  default: return mtn_constellation_256qam;
  }
}

/* Expectation over every point, prob0[k] = P(b_k = 0) in record order */
static void brute_layer(int q, const double prob0[8], mtn_cd_t *mean, double *variance)
{
  const double (*points)[2] = constellation(q);
  double second = 0.0;
  int label, k;

  mean->re = mean->im = 0.0;
  for (label = 0; label < (1 << (2 * q)); label++) {
    double p = 1.0;

    for (k = 0; k < 2 * q; k++)
      p *= (label >> (2 * q - 1 - k) & 1) ? 1.0 - prob0[k] : prob0[k];
    mean->re += p * points[label][0];
    mean->im += p * points[label][1];
    second += p * (points[label][0] * points[label][0] + points[label][1] * points[label][1]);
  }
  *variance = second - mean->re * mean->re - mean->im * mean->im;
}

/* Errors of the bit-true mean on the integer grid: delta[l] after step l of
 * the nested form, pm_error of the second moment, mean_error of ur */
static void rounding_errors(int q, double *mean_error, double *pm_error)
{
  double delta = 0.0, pm = 0.0;
  int l;

  for (l = 1; l <= q - 1; l++) {
    pm += ldexp(1.0, l + 1) * delta;
    delta += ldexp(1.0, l - 17) + ldexp(1.0, -17);
  }
  *mean_error = delta + ldexp(1.0, q - 18);
  *pm_error = pm;
}

/* Bounds in LSB of xb (2^-10) and e (2^-16) against the exact moments at
 * the same t */
static double xb_bound(int q)
{
  double energy = mtn_soft_grid_energy(q), mean_error, pm_error;
  double top = (double)((1 << q) - 1);

  rounding_errors(q, &mean_error, &pm_error);
  return 1024.0 * (mean_error + (top + mean_error) * 0.5 / mtn_mean_scale[q - 1]) /
         sqrt(energy) + 0.5;
}

static double e_bound(int q)
{
  double energy = mtn_soft_grid_energy(q), mean_error, pm_error;
  double top = (double)((1 << q) - 1);
  double variance;

  rounding_errors(q, &mean_error, &pm_error);
  variance = pm_error + 2.0 * top * mean_error + mean_error * mean_error;
  return ONE16 / energy * (2.0 * variance + ldexp(0.5, 2 * q - 17)) +
         (double)E_MAX * 0.5 / mtn_energy_scale[q - 1] + 0.5;
}

static int32_t field12(const uint32_t word[MTN_SOFT_FIFO_WORDS], int position)
{
  int32_t value = 0;
  int bit;

  for (bit = 0; bit < 12; bit++)
    value |= (int32_t)(word[(position + bit) / 32] >> ((position + bit) % 32) & 1u) << bit;
  return value >= 2048 ? value - 4096 : value;
}

/* ---------------------------------------------------------------------------
 * Generated tables against their definitions
 * ------------------------------------------------------------------------- */

static void test_tables(void)
{
  int x, n, q, wrong = 0;

  for (x = 0; x < MTN_TANH_ENTRIES; x++)
    wrong += mtn_tanh_table[x] != (uint32_t)floor(65536.0 * tanh(x / 512.0) + 0.5);
  expect(wrong == 0 && mtn_tanh_table[3195] == 65536u && mtn_tanh_table[3194] < 65536u,
         "tanh table follows its definition and reaches 2^16 at 3,195");

  wrong = 0;
  for (n = 1; n < MTN_COUNT_ENTRIES; n++) {
    uint64_t top = (uint64_t)1 << (17 + mtn_msb((uint64_t)n));
    uint64_t recip = (top + (uint64_t)n - 1) / (uint64_t)n;
    uint32_t average = mtn_fixed_soft_average((uint64_t)n * 65536u, n);

    wrong += mtn_count_recip[n] != recip || recip < 65536u || recip > 131072u ||
             average < 65536u || mtn_fixed_soft_clamp(average) != 65536u;
  }
  expect(wrong == 0, "count reciprocals follow their definition and 2^16 averages clamp to 2^16");

  wrong = 0;
  for (q = 1; q <= 4; q++) {
    double energy = mtn_soft_grid_energy(q);
    int w = mtn_energy_shift[q - 1];

    wrong += mtn_energy_scale[q - 1] !=
             (uint32_t)floor(ldexp(1.0, w + 2 * q - 1) / energy + 0.5);
    wrong += mtn_mean_scale[q - 1] != (uint32_t)floor(ldexp(1.0, 16 + q) / sqrt(energy) + 0.5);
  }
  expect(wrong == 0 && mtn_soft_grid_energy(4) == 170.0,
         "K_q and R_q follow N_q of 2, 10, 42 and 170");
}

/* ---------------------------------------------------------------------------
 * Codes to t
 * ------------------------------------------------------------------------- */

static void test_job_table(void)
{
  uint32_t table[MTN_SOFT_CODES];
  double worst_recip = 0.0, worst_t = 0.0, worst_ratio = 0.0;
  uint32_t xm, scale;
  int a, zero_ok = 1, odd_ok = 1;

  for (xm = 1u << 17; xm < 1u << 18; xm++) {
    double error = fabs((double)mtn_recip(xm) * xm / ldexp(1.0, 34) - 1.0);

    worst_recip = error > worst_recip ? error : worst_recip;
  }
  printf("  reciprocal relative error, worst %.3g\n", worst_recip);
  expect(worst_recip <= RECIP_BOUND, "reciprocal within 2^-15 over every argument");

  /* An index off by dx moves t by at most 128 sech^2 LSB per step */
  for (scale = 0; scale < 65536u; scale++) {
    mtn_soft_job_table(scale, table);
    zero_ok &= table[0] == 0;
    if (scale == 0) {
      for (a = 0; a < MTN_SOFT_CODES; a++)
        zero_ok &= table[a] == 0;
      continue;
    }
    for (a = 1; a < MTN_SOFT_CODES; a++) {
      double x = a * 65536.0 / scale;
      double dx = 0.5 + x * RECIP_BOUND;
      double low = x - dx > 0.0 ? x - dx : 0.0;
      double slope = 1.0 / (cosh(low / 512.0) * cosh(low / 512.0));
      double bound = 128.0 * slope * dx + 0.5;
      double error = fabs(table[a] - 65536.0 * tanh(0.5 * mtn_soft_prior_nats(a, scale)));

      worst_t = error > worst_t ? error : worst_t;
      worst_ratio = error / bound > worst_ratio ? error / bound : worst_ratio;
    }
  }
  printf("  t against 2^16 tanh(L / 2), every scale and code: worst %.2f LSB, %.4f of its bound\n",
         worst_t, worst_ratio);
  expect(zero_ok, "J[0] = 0 at every scale and a zero scale gives J = 0");
  expect(worst_ratio <= 1.0, "t within the bound of the index rounding and the reciprocal");

  mtn_soft_job_table(256u, table);
  for (a = 0; a < MTN_SOFT_CODES; a++)
    odd_ok &= mtn_soft_t(table, (int8_t)-a) == -(int32_t)table[a] &&
              mtn_soft_t(table, (int8_t)a) == (int32_t)table[a];
  expect(odd_ok && mtn_soft_t(table, (int8_t)-128) == -(int32_t)table[127],
         "t is odd in the code and -128 reads as -127");
}

/* ---------------------------------------------------------------------------
 * Layer arithmetic against the expectation at the same t
 * ------------------------------------------------------------------------- */

static int32_t draw_t(mtn_rng_t *rng)
{
  uint64_t r = mtn_rng_next(rng);
  int kind = (int)(r & 7u);
  int32_t magnitude;

  r >>= 3;
  if (kind == 0)
    magnitude = 0;
  else if (kind == 1)
    magnitude = 65536;
  else if (kind == 2)
    magnitude = 65536 - (int32_t)(r % 64u);
  else
    magnitude = (int32_t)(r % 65537u);
  return (r >> 40 & 1u) ? -magnitude : magnitude;
}

static void test_layer_arithmetic(void)
{
  mtn_rng_t rng;
  int q, draw, k;

  mtn_rng_seed(&rng, 7, 0x4C415952ULL);
  for (q = 1; q <= 4; q++) {
    double worst_xb = 0.0, worst_e = 0.0, worst_pm = 0.0, mean_error, pm_error;
    uint32_t top_e = 0;
    int draws = q == 4 ? 40000 : 100000;
    int range_ok = 1;
    char name[160];

    rounding_errors(q, &mean_error, &pm_error);
    for (draw = 0; draw < draws; draw++) {
      int32_t t[8], xb_i, xb_q;
      double prob0[8], variance, exact_second = 0.0;
      mtn_cd_t mean;
      uint32_t e;

      for (k = 0; k < 2 * q; k++) {
        t[k] = draw_t(&rng);
        prob0[k] = 0.5 * (1.0 + t[k] / ONE16);
      }
      mtn_fixed_soft_layer(q, t, &xb_i, &xb_q, &e);
      brute_layer(q, prob0, &mean, &variance);

      worst_xb = fmax(worst_xb, fabs(xb_i - 1024.0 * mean.re));
      worst_xb = fmax(worst_xb, fabs(xb_q - 1024.0 * mean.im));
      worst_e = fmax(worst_e, fabs(e - ONE16 * variance));
      top_e = e > top_e ? e : top_e;
      range_ok &= e <= E_MAX;

      /* Second moment of the I coordinate on the integer grid */
      {
        int32_t t_i[4];
        int64_t mu, pm, var;
        int32_t xb;
        int i;

        for (i = 0; i < q; i++)
          t_i[i] = t[2 * i];
        mtn_fixed_soft_coordinate(q, t_i, &mu, &pm, &var, &xb);
        for (i = 0; i < (1 << (2 * q)); i++) {
          const double (*points)[2] = constellation(q);
          double p = 1.0, u;
          int b;

          for (b = 0; b < 2 * q; b++)
            p *= (i >> (2 * q - 1 - b) & 1) ? 1.0 - prob0[b] : prob0[b];
          u = points[i][0] * sqrt(mtn_soft_grid_energy(q));
          exact_second += p * u * u;
        }
        worst_pm = fmax(worst_pm, fabs(pm / ONE16 - exact_second));
      }
    }
    printf("  q %d: xb worst %.3f LSB (bound %.3f), e worst %.3f LSB (bound %.3f), "
           "pm worst %.3g (bound %.3g), largest e %u\n",
           q, worst_xb, xb_bound(q), worst_e, e_bound(q), worst_pm, pm_error + 1e-9, top_e);
    snprintf(name, sizeof(name), "q = %d: xb and e within the rounding bounds of their words", q);
    expect(worst_xb <= xb_bound(q) && worst_e <= e_bound(q), name);
    snprintf(name, sizeof(name), "q = %d: pm within its bound and e at most 173,478", q);
    expect(worst_pm <= pm_error + 1e-9 && range_ok, name);
  }

  /* Widest variance, 256-QAM with the sign bits unknown and the rest outer */
  {
    int32_t t[8] = { 0, 0, -65536, -65536, -65536, -65536, -65536, -65536 };
    int32_t xb_i, xb_q;
    uint32_t e;

    mtn_fixed_soft_layer(4, t, &xb_i, &xb_q, &e);
    printf("  256-QAM widest layer: e %u\n", e);
    expect(e <= E_MAX && e >= E_MAX - 1 && xb_i == 0 && xb_q == 0,
           "256-QAM outer priors with unknown signs reach e of 2.65 x 2^16");
  }
}

/* ---------------------------------------------------------------------------
 * Double mapper against the expectation over every point
 * ------------------------------------------------------------------------- */

static void test_double_brute(void)
{
  mtn_rng_t rng;
  double worst = 0.0;
  int q, draw, k;

  mtn_rng_seed(&rng, 9, 0x42525554ULL);
  for (q = 1; q <= 4; q++)
    for (draw = 0; draw < 5000; draw++) {
      double llr[8], prob0[8], e, variance;
      mtn_cd_t xbar, mean;

      for (k = 0; k < 2 * q; k++) {
        llr[k] = (draw % 3 == 0 ? 2.0 : 12.0) * (2.0 * mtn_rng_uniform(&rng) - 1.0);
        prob0[k] = 1.0 / (1.0 + exp(-llr[k]));
      }
      mtn_double_soft_layer(q, llr, &xbar, &e);
      brute_layer(q, prob0, &mean, &variance);
      worst = fmax(worst, fabs(xbar.re - mean.re));
      worst = fmax(worst, fabs(xbar.im - mean.im));
      worst = fmax(worst, fabs(e - variance));
    }
  printf("  double mapper against the expectation over every point, worst %.3g\n", worst);
  expect(worst <= 1e-12, "double mean and variance match the expectation within 10^-12");
}

/* ---------------------------------------------------------------------------
 * Zero, saturated and outer priors
 * ------------------------------------------------------------------------- */

static int exactly_one(const mtn_soft_const_t *c)
{
  return c->scale == 131072u && c->inv_mant == 131072u && c->inv_exp == 0 &&
         c->ratio_mant == 131072u && c->ratio_exp == 0;
}

static void test_zero_priors(void)
{
  static mtn_soft_group_t group;
  static mtn_soft_group_double_t ideal;
  static const uint32_t scales[3] = { 256u, 65535u, 0u };
  mtn_rng_t rng;
  mtn_job_t job;
  int s, g, re, m, ok = 1, ones = 1, fifo_zero = 1, double_ok = 1;

  mtn_rng_seed(&rng, 3, 0x5A45524FULL);
  for (s = 0; s < 3; s++) {
    job_spec_t spec = pic_spec(16, 0xE4E4E4E4u, 5, 23, 3);

    mtn_mem_reset();
    pic_job(&spec, scales[s], &job);
    write_priors(&job, scales[s] ? code_zero : code_random, &rng);
    for (g = 0; g < job.G; g++) {
      ok &= mtn_fixed_soft_group(&job, PRIOR_BASE, job.output_stride, g, &group) == 0 &&
            mtn_double_soft_group(&job, PRIOR_BASE, job.output_stride, g, &ideal) == 0;
      for (re = 0; re < group.count; re++) {
        for (m = 0; m < job.M; m++)
          ok &= group.e[re][m] == 65536u && group.xb_i[re][m] == 0 && group.xb_q[re][m] == 0;
        for (m = 0; m < MTN_SOFT_FIFO_WORDS; m++)
          fifo_zero &= group.fifo[re][m] == 0;
      }
      for (m = 0; m < MTN_MAX_LAYERS; m++) {
        ones &= exactly_one(&group.constants[m]) && group.rho[m] == 65536u;
        double_ok &= ideal.rho[m] == 1.0 && ideal.scale[m] == 1.0 && ideal.ratio[m] == 1.0;
      }
    }
  }
  expect(ok, "zero priors and a zero scale give e = 2^16 and xbar = 0 in every modulation");
  expect(fifo_zero, "zero priors give zero FIFO words");
  expect(ones, "zero priors give constants of exactly one in every layer and group");
  expect(double_ok, "the double path gives rho = 1 and unit constants for zero priors");
}

static void test_saturated_priors(void)
{
  static mtn_soft_group_t group, minus;
  static mtn_soft_group_double_t ideal;
  mtn_rng_t rng;
  mtn_job_t job;
  job_spec_t spec = pic_spec(4, 0xE4u, 4, 12, 2);
  int q, g, re, m, points_ok = 1, floor_ok = 1, same = 1, replaced = 0;
  double worst_scale = 0.0;

  mtn_mem_reset();
  pic_job(&spec, 256u, &job);
  mtn_rng_seed(&rng, 5, 0x53415455ULL);
  write_priors(&job, code_saturated, &rng);

  for (g = 0; g < job.G; g++) {
    mtn_fixed_soft_group(&job, PRIOR_BASE, job.output_stride, g, &group);
    mtn_double_soft_group(&job, PRIOR_BASE, job.output_stride, g, &ideal);
    for (re = 0; re < group.count; re++)
      for (m = 0; m < job.M; m++) {
        q = job.bits[m] / 2;
        points_ok &= group.e[re][m] == 0 &&
                     fabs(group.xb_i[re][m] - 1024.0 * ideal.xbar[re][m].re) <= 0.5 &&
                     fabs(group.xb_q[re][m] - 1024.0 * ideal.xbar[re][m].im) <= 0.5 &&
                     fabs(fabs(ideal.xbar[re][m].re) * sqrt(mtn_soft_grid_energy(q)) -
                          floor(fabs(ideal.xbar[re][m].re) * sqrt(mtn_soft_grid_energy(q)) +
                                0.5)) < 1e-9;
      }
    for (m = 0; m < job.M; m++) {
      floor_ok &= group.rho[m] == MTN_SOFT_RHO_MIN && ideal.rho[m] == 1.0 / 1024.0;
      worst_scale = fmax(worst_scale, fabs(group.constants[m].scale / 131072.0 - 1.0 / 32.0));
      floor_ok &= fabs(group.constants[m].inv_mant * ldexp(1.0, group.constants[m].inv_exp - 17) -
                       32.0) <= 32.0 * INV_ERROR &&
                  fabs(group.constants[m].ratio_mant *
                       ldexp(1.0, group.constants[m].ratio_exp - 17) - 1024.0) <=
                  1024.0 * RATIO_ERROR;
    }
  }
  printf("  saturated priors: s at the floor off 1/32 by %.3g\n", worst_scale);
  expect(points_ok, "saturated priors give the exact point and e = 0");
  expect(floor_ok && worst_scale <= SCALE_ERROR / 32.0,
         "saturated priors clamp rho to RhoMin, s = 1/32, 1/s = 32, Es/Ebar = 1024");

  /* The same image with -128 in place of every -127 */
  for (g = 0; g < job.G; g++) {
    int t, k, byte;

    mtn_fixed_soft_group(&job, PRIOR_BASE, job.output_stride, g, &group);
    for (t = 0; t < job.T; t++)
      for (k = g * job.S; k < g * job.S + mtn_job_group_size(&job, g); k++) {
        uint32_t addr = mtn_prior_record_addr(&job, PRIOR_BASE, job.output_stride, t, k);

        for (byte = 0; byte < job.R; byte++)
          if (mtn_mem_read_byte(addr + (uint32_t)byte) == 0x81u) {
            mtn_mem_poke_byte(addr + (uint32_t)byte, 0x80u);
            replaced++;
          }
      }
    mtn_fixed_soft_group(&job, PRIOR_BASE, job.output_stride, g, &minus);
    same &= memcmp(&group, &minus, sizeof(minus)) == 0;
  }
  expect(replaced > 0 && same, "codes of -128 map as -127");
}

static void test_outer_priors(void)
{
  static mtn_soft_group_t group;
  static mtn_soft_group_double_t ideal;
  mtn_rng_t rng;
  mtn_job_t job;
  job_spec_t spec = pic_spec(8, 0xFFFFu, 6, 30, 4);
  int g, re, m, wide = 1, ones = 1;

  mtn_mem_reset();
  pic_job(&spec, 4096u, &job);
  mtn_rng_seed(&rng, 6, 0x4F555445ULL);
  write_priors(&job, code_outer, &rng);
  for (g = 0; g < job.G; g++) {
    mtn_fixed_soft_group(&job, PRIOR_BASE, job.output_stride, g, &group);
    mtn_double_soft_group(&job, PRIOR_BASE, job.output_stride, g, &ideal);
    for (re = 0; re < group.count; re++)
      for (m = 0; m < job.M; m++)
        wide &= group.e[re][m] > 65536u;
    for (m = 0; m < MTN_MAX_LAYERS; m++) {
      ones &= exactly_one(&group.constants[m]) && group.rho[m] == 65536u;
      if (m < job.M)
        ones &= group.average[m] > 65536u && ideal.average[m] > 1.0 && ideal.rho[m] == 1.0;
    }
  }
  expect(wide, "256-QAM priors favouring the outer points give e above 2^16");
  expect(ones, "their group average clamps to Es and the constants are exactly one");
}

/* ---------------------------------------------------------------------------
 * Constants over every r
 * ------------------------------------------------------------------------- */

static void test_constants(void)
{
  double worst_scale = 0.0, worst_inv = 0.0, worst_ratio = 0.0;
  mtn_soft_const_t c;
  uint32_t r;
  int range_ok = 1;

  for (r = MTN_SOFT_RHO_MIN; r < 65536u; r++) {
    double rho = r / ONE16;

    mtn_fixed_soft_constants(r, &c);
    range_ok &= c.inv_exp >= 0 && c.inv_exp <= 5 && c.ratio_exp >= 0 && c.ratio_exp <= 10 &&
                c.inv_mant >= 131072u && c.inv_mant < 262144u && c.ratio_mant >= 131072u &&
                c.ratio_mant < 262144u && c.scale < 131072u;
    worst_scale = fmax(worst_scale, fabs(c.scale / (131072.0 * sqrt(rho)) - 1.0));
    worst_inv = fmax(worst_inv, fabs(c.inv_mant * ldexp(1.0, c.inv_exp - 17) * sqrt(rho) - 1.0));
    worst_ratio = fmax(worst_ratio, fabs(c.ratio_mant * ldexp(1.0, c.ratio_exp - 17) * rho - 1.0));
  }
  printf("  constants over r of 64 to 65,535: s %.3g, 1/s %.3g, Es/Ebar %.3g\n", worst_scale,
         worst_inv, worst_ratio);
  expect(range_ok, "constants keep their exponent ranges and 18-bit mantissas");
  expect(worst_scale <= SCALE_ERROR && worst_inv <= INV_ERROR && worst_ratio <= RATIO_ERROR,
         "constants within the stated relative errors over every r");
  mtn_fixed_soft_constants(65536u, &c);
  expect(exactly_one(&c), "r = 2^16 gives constants of exactly one");
}

/* ---------------------------------------------------------------------------
 * Bit-true against double, from decoder priors
 * ------------------------------------------------------------------------- */

static double t_error_sum(const uint32_t table[MTN_SOFT_CODES], const uint8_t *bytes, int count,
                          uint32_t scale, int from)
{
  double sum = 0.0;
  int k;

  for (k = from; k < count; k += 2)
    sum += fabs(mtn_soft_t(table, (int8_t)bytes[k]) / ONE16 -
                tanh(0.5 * mtn_soft_prior_nats((int8_t)bytes[k], scale)));
  return sum;
}

static void compare_job(int handle, double *worst_xb, double *worst_e, double *worst_rho,
                        double *worst_const, int *framing_ok, int *fifo_ok)
{
  static mtn_soft_group_t group;
  static mtn_soft_group_double_t ideal;
  uint32_t table[MTN_SOFT_CODES];
  mtn_job_t job;
  int g, t, k, m;

  mtn_scenario_job(handle, &job);
  mtn_soft_job_table(job.prior_scale, table);
  for (g = 0; g < job.G; g++) {
    int size = mtn_job_group_size(&job, g);
    double e_bound_sum[MTN_MAX_LAYERS] = { 0 };

    *framing_ok &= mtn_fixed_soft_group(&job, PRIOR_BASE, job.output_stride, g, &group) == 0 &&
                   mtn_double_soft_group(&job, PRIOR_BASE, job.output_stride, g, &ideal) == 0 &&
                   group.count == size * job.T;

    for (t = 0; t < job.T; t++)
      for (k = 0; k < size; k++) {
        int re = t * size + k, first = 0;
        uint8_t record[MTN_RECORD_BYTES];
        uint32_t addr = mtn_prior_record_addr(&job, PRIOR_BASE, job.output_stride, t,
                                              g * job.S + k);

        for (m = 0; m < job.R; m++)
          record[m] = mtn_mem_read_byte(addr + (uint32_t)m);
        for (m = 0; m < MTN_MAX_LAYERS; m++) {
          *fifo_ok &= field12(group.fifo[re], 24 * m) == group.xb_i[re][m] &&
                      field12(group.fifo[re], 24 * m + 12) == group.xb_q[re][m];
          if (m >= job.M)
            *fifo_ok &= group.xb_i[re][m] == 0 && group.xb_q[re][m] == 0;
        }
        for (m = 0; m < job.M; m++) {
          int q = job.bits[m] / 2;
          double energy = mtn_soft_grid_energy(q), top = (double)((1 << q) - 1);
          double half = (top * top - 1.0) / 2.0;
          double sum_i = t_error_sum(table, record + first, 2 * q, job.prior_scale, 0);
          double sum_q = t_error_sum(table, record + first, 2 * q, job.prior_scale, 1);
          double inner_i = sum_i - fabs(mtn_soft_t(table, (int8_t)record[first]) / ONE16 -
                                        tanh(0.5 * mtn_soft_prior_nats((int8_t)record[first],
                                                                       job.prior_scale)));
          double inner_q = sum_q - fabs(mtn_soft_t(table, (int8_t)record[first + 1]) / ONE16 -
                                        tanh(0.5 * mtn_soft_prior_nats((int8_t)record[first + 1],
                                                                       job.prior_scale)));
          double bound_i = xb_bound(q) / 1024.0 + top * sum_i / sqrt(energy);
          double bound_q = xb_bound(q) / 1024.0 + top * sum_q / sqrt(energy);
          double bound_e = e_bound(q) / ONE16 +
                           (half * (inner_i + inner_q) + 2.0 * top * top * (sum_i + sum_q)) /
                           energy;

          *worst_xb = fmax(*worst_xb, fabs(group.xb_i[re][m] / 1024.0 - ideal.xbar[re][m].re) /
                                      bound_i);
          *worst_xb = fmax(*worst_xb, fabs(group.xb_q[re][m] / 1024.0 - ideal.xbar[re][m].im) /
                                      bound_q);
          *worst_e = fmax(*worst_e, fabs(group.e[re][m] / ONE16 - ideal.e[re][m]) / bound_e);
          e_bound_sum[m] += bound_e;
          first += 2 * q;
        }
      }

    for (m = 0; m < job.M; m++) {
      double rho_bt = group.rho[m] / ONE16, rho = ideal.rho[m];
      double e_mean = e_bound_sum[m] / group.count;
      double bound = e_mean + (ideal.average[m] + e_mean) / ONE16 + 0.5 / ONE16;
      double low = fmin(rho_bt, rho);
      const mtn_soft_const_t *c = &group.constants[m];
      double s = c->scale / 131072.0;
      double inv = c->inv_mant * ldexp(1.0, c->inv_exp - 17);
      double ratio = c->ratio_mant * ldexp(1.0, c->ratio_exp - 17);

      *worst_rho = fmax(*worst_rho, fabs(rho_bt - rho) / bound);
      *worst_const = fmax(*worst_const, fabs(s - ideal.scale[m]) /
                                        (SCALE_ERROR * sqrt(rho_bt) + 0.5 * bound / sqrt(low)));
      *worst_const = fmax(*worst_const, fabs(inv - ideal.inverse[m]) /
                                        (INV_ERROR / sqrt(rho_bt) + 0.5 * bound / (low * sqrt(low))));
      *worst_const = fmax(*worst_const, fabs(ratio - ideal.ratio[m]) /
                                        (RATIO_ERROR / rho_bt + bound / (low * low)));
    }
  }
}

static void test_bit_true_against_double(void)
{
  static const uint32_t modulations[4] = { 0x0000u, 0x5555u, 0xAAAAu, 0xFFFFu };
  static const uint32_t scales[4] = { 256u, 1000u, 4096u, 65535u };
  static const double sigmas[4] = { 0.5, 1.5, 3.0, 6.0 };
  double worst_xb = 0.0, worst_e = 0.0, worst_rho = 0.0, worst_const = 0.0;
  int framing_ok = 1, fifo_ok = 1, runs = 0, i, j;

  for (i = 0; i < 4; i++)
    for (j = 0; j < 4; j++) {
      job_spec_t spec = pic_spec(4 + 4 * (i % 2), modulations[i] | modulations[j] << 16, 3 + i + j,
                                 25 + 3 * j, 2 + i);
      int handle;
      mtn_job_t job;

      mtn_mem_reset();
      spec.layers = i == 3 ? 16 : spec.layers;
      handle = pic_build(&spec, scales[j], 100u + (uint32_t)(4 * i + j), 2000);
      if (handle < 0 || mtn_scenario_job(handle, &job) != 0 ||
          mtn_prior_write_gaussian(handle, 200u + (uint32_t)j, sigmas[(i + j) % 4], PRIOR_BASE,
                                   job.output_stride) != 0) {
        framing_ok = 0;
        continue;
      }
      compare_job(handle, &worst_xb, &worst_e, &worst_rho, &worst_const, &framing_ok, &fifo_ok);
      mtn_scenario_release(handle);
      runs++;
    }
  printf("  bit-true against double over %d jobs, worst share of the bound: xbar %.3f, e %.3f, "
         "rho %.3f, constants %.3f\n", runs, worst_xb, worst_e, worst_rho, worst_const);
  expect(runs == 16 && framing_ok, "16 PIC jobs map every group through the prior beats");
  expect(fifo_ok, "FIFO words hold xb_I and xb_Q of every layer and zero above M");
  expect(worst_xb <= 1.0 && worst_e <= 1.0, "bit-true xbar and e within their derived bounds");
  expect(worst_rho <= 1.0 && worst_const <= 1.0,
         "bit-true rho and constants within their derived bounds");
}

/* ---------------------------------------------------------------------------
 * Prior beats
 * ------------------------------------------------------------------------- */

static void test_beats(void)
{
  static mtn_soft_group_t before, after;
  mtn_prior_beat_t beats[MTN_PRIOR_CHUNK_BEATS];
  uint8_t records[12 * MTN_RECORD_BYTES];
  mtn_rng_t rng;
  mtn_job_t job;
  job_spec_t spec = pic_spec(3, 0x39u, 7, 40, 3);
  int g, t, count, offsets = 0, same = 1, refused = 1;

  mtn_mem_reset();
  pic_job(&spec, 700u, &job);
  mtn_rng_seed(&rng, 8, 0x42454154ULL);
  write_priors(&job, code_random, &rng);

  /* Bytes outside the chunks are ignored */
  for (g = 0; g < job.G; g++) {
    mtn_fixed_soft_group(&job, PRIOR_BASE, job.output_stride, g, &before);
    for (t = 0; t < job.T; t++) {
      uint32_t first = mtn_prior_record_addr(&job, PRIOR_BASE, job.output_stride, t, g * job.S);
      uint32_t end = first + (uint32_t)(mtn_job_group_size(&job, g) * job.R);

      offsets += (first & 63u) != 0;
      if (first & 63u)
        mtn_mem_poke_byte(first - 1u, (uint8_t)(mtn_mem_read_byte(first - 1u) ^ 0x5Au));
      if (end & 63u)
        mtn_mem_poke_byte(end, (uint8_t)(mtn_mem_read_byte(end) ^ 0x5Au));
    }
    mtn_fixed_soft_group(&job, PRIOR_BASE, job.output_stride, g, &after);
    same &= memcmp(&before, &after, sizeof(before)) == 0;
    write_priors(&job, code_random, &rng);
  }
  expect(offsets > 10 && same, "chunks start at their offsets and bytes outside them are ignored");

  count = mtn_soft_chunk_beats(&job, PRIOR_BASE, job.output_stride, 2, 1, beats);
  refused &= mtn_soft_unpack(&job, 2, beats, count, records) == mtn_job_group_size(&job, 2);
  beats[count - 1].seq = 3;
  refused &= mtn_soft_unpack(&job, 2, beats, count, records) < 0;
  beats[count - 1].seq = 2;
  beats[0].first = 0;
  refused &= mtn_soft_unpack(&job, 2, beats, count, records) < 0;
  beats[0].first = 1;
  refused &= mtn_soft_unpack(&job, 2, beats, count - 1, records) < 0;
  expect(count >= 2 && refused, "unpacking refuses a wrong group, first flag or a short chunk");
}

/* ---------------------------------------------------------------------------
 * Decoder model
 * ------------------------------------------------------------------------- */

static double normal_tail(double z)
{
  return 0.5 * erfc(z / sqrt(2.0));
}

static void test_decoder(void)
{
  mtn_job_t job;
  job_spec_t spec = pic_spec(4, 0xFFu, 6, 120, 14);
  const double sigma = 2.0;
  const uint32_t scale = 16u * 256u;
  mtn_scenario_t *scenario;
  double agree = 0.0, sum = 0.0, square = 0.0, n = 0.0;
  int handle, t, k, m, b, zero_ok = 1, repeat_ok, differ = 0;

  mtn_mem_reset();
  handle = pic_build(&spec, scale, 41u, 2000);
  mtn_scenario_job(handle, &job);
  scenario = mtn_scenario_get(handle);

  mtn_prior_write_gaussian(handle, 1u, 0.0, PRIOR_BASE, job.output_stride);
  for (t = 0; t < job.T; t++)
    for (k = 0; k < job.K; k++)
      for (b = 0; b < job.R; b++)
        zero_ok &= mtn_mem_read_byte(mtn_prior_record_addr(&job, PRIOR_BASE, job.output_stride, t,
                                                           k) + (uint32_t)b) == 0;
  expect(zero_ok, "decoder priors at sigma_A = 0 are zero");

  mtn_prior_write_gaussian(handle, 1u, sigma, PRIOR_BASE, job.output_stride);
  for (t = 0; t < job.T; t++)
    for (k = 0; k < job.K; k++) {
      uint32_t addr = mtn_prior_record_addr(&job, PRIOR_BASE, job.output_stride, t, k);
      int first = 0;

      for (m = 0; m < job.M; m++) {
        int label = mtn_scenario_label(scenario, &job, t, k, m);

        for (b = 0; b < job.bits[m]; b++) {
          int bit = label >> (job.bits[m] - 1 - b) & 1;
          int code = (int8_t)mtn_mem_read_byte(addr + (uint32_t)(first + b));
          double signed_nats = (bit ? -1.0 : 1.0) * mtn_soft_prior_nats(code, scale);

          agree += bit ? code < 0 : code > 0;
          sum += signed_nats;
          square += signed_nats * signed_nats;
          n += 1.0;
        }
        first += job.bits[m];
      }
    }

  /* A code of zero takes |L| below half a code, 1/32 nat at 16 codes per nat */
  {
    double half_code = 128.0 / scale;
    double p = normal_tail((half_code - 0.5 * sigma * sigma) / sigma);
    double rate = agree / n, mean = sum / n, variance = square / n - mean * mean;
    double rate_tolerance = 5.0 * sqrt(p * (1.0 - p) / n);
    double mean_tolerance = 5.0 * sigma / sqrt(n) + 0.01;
    double variance_tolerance = 5.0 * sqrt(2.0 / n) * sigma * sigma + 0.02;

    printf("  decoder priors over %.0f LLRs: sign agreement %.5f (expected %.5f, tolerance "
           "%.5f), mean %.4f nat (%.4f), variance %.4f (%.4f)\n", n, rate, p, rate_tolerance,
           mean, 0.5 * sigma * sigma, variance, sigma * sigma);
    expect(fabs(rate - p) <= rate_tolerance,
           "decoder prior signs agree with the sent bits at the Gaussian rate, within 5 sigma");
    expect(fabs(mean - 0.5 * sigma * sigma) <= mean_tolerance &&
           fabs(variance - sigma * sigma) <= variance_tolerance,
           "decoder priors are consistent, mean sigma_A^2 / 2 and variance sigma_A^2");
  }

  /* The seed alone decides the draw */
  {
    uint8_t first_draw[256], second_draw[256];
    uint32_t addr = mtn_prior_record_addr(&job, PRIOR_BASE, job.output_stride, 3, 17);

    mtn_prior_write_gaussian(handle, 1u, sigma, PRIOR_BASE, job.output_stride);
    for (b = 0; b < 256; b++)
      first_draw[b] = mtn_mem_read_byte(addr + (uint32_t)b);
    mtn_prior_write_gaussian(handle, 1u, sigma, PRIOR_BASE, job.output_stride);
    for (b = 0; b < 256; b++)
      second_draw[b] = mtn_mem_read_byte(addr + (uint32_t)b);
    repeat_ok = memcmp(first_draw, second_draw, sizeof(first_draw)) == 0;
    mtn_prior_write_gaussian(handle, 2u, sigma, PRIOR_BASE, job.output_stride);
    for (b = 0; b < 256; b++)
      differ += mtn_mem_read_byte(addr + (uint32_t)b) != first_draw[b];
    expect(repeat_ok && differ > 0, "decoder priors repeat with their seed and change with it");
  }

  /* Saturation at 8 bits */
  expect(mtn_prior_code(100.0, scale) == 127 && mtn_prior_code(-100.0, scale) == -127 &&
         mtn_prior_code(1.0 / 32.0, scale) == 1 && mtn_prior_code(0.03, scale) == 0,
         "prior codes round to the nearest code and saturate at 127");
  mtn_scenario_release(handle);
}

static void test_priors_from_output(void)
{
  job_spec_t spec = pic_spec(4, 0xE4u, 4, 20, 2);
  mtn_job_t earlier, job;
  uint32_t template_words[9], descriptor_words[16];
  int handle, t, k, b, same = 1, doubled = 1, halved = 1, nonzero = 0, decoded = 1;
  int pass;

  mtn_mem_reset();
  spec.llr_scale = 512;
  handle = build(&spec, 12u, MTN_CHANNEL_RAYLEIGH, 1500);
  mtn_scenario_job(handle, &earlier);
  mtn_scenario_write_expected(handle);

  for (pass = 0; pass < 3; pass++) {
    static const uint32_t scales[3] = { 512u, 1024u, 256u };

    pic_words(&spec, scales[pass], template_words, descriptor_words);
    mtn_job_decode(template_words, descriptor_words, &job);
    mtn_job_decode_irc(template_words[8], descriptor_words, &job);
    decoded &= job.pic_enable == 1 && job.prior_scale == scales[pass] && job.llr_scale == 512u;
    mtn_prior_write_from_output(&earlier, &job, PRIOR_BASE, job.output_stride);
    for (t = 0; t < job.T; t++)
      for (k = 0; k < job.K; k++)
        for (b = 0; b < job.R; b++) {
          int out = (int8_t)mtn_mem_read_byte(mtn_job_record_addr(&earlier, t, k) + (uint32_t)b);
          int prior = (int8_t)mtn_mem_read_byte(
              mtn_prior_record_addr(&job, PRIOR_BASE, job.output_stride, t, k) + (uint32_t)b);
          int twice = 2 * out > 127 ? 127 : 2 * out < -127 ? -127 : 2 * out;

          nonzero += out != 0;
          if (pass == 0)
            same &= prior == out;
          else if (pass == 1)
            doubled &= prior == twice;
          else
            halved &= abs(2 * prior - out) <= 1 && (prior == 0 || (prior > 0) == (out > 0));
        }
  }
  expect(decoded, "job decode reads pic_enable and prior_scale");
  expect(nonzero > 0 && same, "priors from an earlier job at its own llr_scale are its LLRs");
  expect(doubled && halved, "priors from an earlier job follow the ratio of the two scales");
  mtn_scenario_release(handle);
}

int main(void)
{
  test_tables();
  test_job_table();
  test_layer_arithmetic();
  test_double_brute();
  test_constants();
  test_zero_priors();
  test_saturated_priors();
  test_outer_priors();
  test_beats();
  test_bit_true_against_double();
  test_decoder();
  test_priors_from_output();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

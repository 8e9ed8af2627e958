/* =============================================================================
 * mtn_fixed.c
 * Bit-true Gram, Cholesky, former, application and demapper
 * ============================================================================= */

#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"
#include "mtn_lut.h"

#define LIMIT17 ((int64_t)1 << 17)
#define LIMIT15 ((int64_t)1 << 15)

/* ===========================================================================
 * Integer helpers
 * ========================================================================= */

int64_t mtn_asr(int64_t value, int shift)
{
  if (shift <= 0)
    return value;
  if (shift > 62)
    return value < 0 ? -1 : 0;
  return value >= 0 ? value >> shift : ~((~value) >> shift);
}

int mtn_msb(uint64_t value)
{
  int position = -1;

  while (value) {
    value >>= 1;
    position++;
  }
  return position;
}

int64_t mtn_rnd(int64_t value, int shift)
{
  if (shift == 0)
    return value;
  if (shift < 0)
    return value * ((int64_t)1 << -shift);
  if (shift > 62)
    return 0;
  return mtn_asr(value + ((int64_t)1 << (shift - 1)), shift);
}

int64_t mtn_clamp(int64_t value, int64_t low, int64_t high)
{
  return value < low ? low : value > high ? high : value;
}

int64_t mtn_sat18(int64_t value)
{
  return mtn_clamp(value, -LIMIT17, LIMIT17 - 1);
}

/* Rounding followed by clamping, safe for left shifts that overflow */
static int64_t rnd_clamp(int64_t value, int shift, int64_t low, int64_t high)
{
  if (shift < 0 && value != 0) {
    uint64_t magnitude = value < 0 ? (uint64_t)(-value) : (uint64_t)value;
    if (mtn_msb(magnitude) - shift >= 62)
      return value < 0 ? low : high;
  }
  return mtn_clamp(mtn_rnd(value, shift), low, high);
}

static int64_t sat18_sym(int64_t value)
{
  return mtn_clamp(value, -LIMIT17 + 1, LIMIT17 - 1);
}

static int bitlen(int64_t value)
{
  return value > 0 ? mtn_msb((uint64_t)value) + 1 : 0;
}

/* ===========================================================================
 * Gram
 * ========================================================================= */

static void normalize(mtn_c64_t y[MTN_MAX_LAYERS][MTN_MAX_LAYERS], int M, int64_t largest,
                      mtn_c32_t out[MTN_MAX_LAYERS][MTN_MAX_LAYERS], int *shift)
{
  int i, j;

  memset(out, 0, sizeof(mtn_c32_t) * MTN_MAX_LAYERS * MTN_MAX_LAYERS);
  if (largest <= 0) {
    *shift = 0;
    return;
  }
  *shift = mtn_msb((uint64_t)largest) - 16;
  for (i = 0; i < M; i++)
    for (j = 0; j < M; j++) {
      out[i][j].re = (int32_t)mtn_sat18(mtn_rnd(y[i][j].re, *shift));
      out[i][j].im = (int32_t)mtn_sat18(mtn_rnd(y[i][j].im, *shift));
    }
}

void mtn_fixed_gram(const mtn_job_t *job, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                    mtn_group_fixed_t *group)
{
  mtn_c64_t g[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_c64_t x[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  int64_t largest_g = 0, largest_x = 0;
  int M = job->M;
  int i, j, n, shift;

  memset(g, 0, sizeof(g));
  memset(x, 0, sizeof(x));

  /* Upper triangle, mirrored below */
  for (i = 0; i < M; i++)
    for (j = i; j < M; j++) {
      int64_t re = 0, im = 0;
      for (n = 0; n < job->N; n++) {
        re += (int64_t)h[n][i].re * h[n][j].re + (int64_t)h[n][i].im * h[n][j].im;
        im += (int64_t)h[n][i].re * h[n][j].im - (int64_t)h[n][i].im * h[n][j].re;
      }
      g[i][j].re = re;
      g[i][j].im = im;
      g[j][i].re = re;
      g[j][i].im = -im;
    }

  /* Regularized matrix */
  for (i = 0; i < M; i++)
    for (j = 0; j < M; j++) {
      x[i][j].re = (int64_t)job->es * g[i][j].re + (i == j ? (int64_t)job->noise * 128 : 0);
      x[i][j].im = (int64_t)job->es * g[i][j].im;
    }

  for (i = 0; i < M; i++) {
    if (g[i][i].re > largest_g)
      largest_g = g[i][i].re;
    if (x[i][i].re > largest_x)
      largest_x = x[i][i].re;
  }

  normalize(g, M, largest_g, group->g, &shift);
  group->g_exp = shift;
  normalize(x, M, largest_x, group->a, &shift);
  group->a_exp = largest_x > 0 ? shift - 15 : 0;
}

/* ===========================================================================
 * Cholesky
 * ========================================================================= */

static int cholesky_attempt(const mtn_job_t *job, mtn_group_fixed_t *group, int attempt)
{
  int64_t load = attempt ? (int64_t)job->load_step << (4 * attempt) : 0;
  int M = job->M;
  int i, j, k;

  memset(group->l, 0, sizeof(group->l));
  for (j = 0; j < M; j++) {
    int64_t pivot = ((int64_t)group->a[j][j].re + load) * 65536;
    int64_t y, r0, s0, t1, t2, e, rr, u, dd, ss;
    int p, half;

    for (k = 0; k < j; k++)
      pivot -= (int64_t)group->l[j][k].re * group->l[j][k].re +
               (int64_t)group->l[j][k].im * group->l[j][k].im;
    if (pivot <= ((int64_t)1 << 20))
      return 0;

    /* Roots */
    p = mtn_msb((uint64_t)pivot);
    half = (p - 16) / 2;
    y = pivot >> (2 * half);
    r0 = mtn_rsqrt_seed[(y >> 9) - 128];
    s0 = mtn_sqrt_seed[(y >> 9) - 128];

    t1 = mtn_rnd(r0 * r0, 17);
    t2 = mtn_rnd(y * t1, 16);
    e  = mtn_clamp(LIMIT17 - t2, -LIMIT17, LIMIT17 - 1);
    rr = mtn_clamp(r0 + mtn_rnd(r0 * e, 18), 0, 2 * LIMIT17 - 1);

    u  = mtn_rnd(s0 * s0, 16);
    dd = mtn_clamp(y - u, -LIMIT17, LIMIT17 - 1);
    ss = mtn_clamp(s0 + mtn_rnd(r0 * dd, 18), 0, 2 * LIMIT17 - 1);

    /* Column */
    group->l[j][j].re = (int32_t)mtn_clamp(mtn_rnd(ss, 8 - half), 0, LIMIT17 - 1);
    group->l[j][j].im = 0;
    group->rinv_mant[j] = (uint32_t)rr;
    group->rinv_exp[j] = 8 - half;

    for (i = j + 1; i < M; i++) {
      int64_t c_re = (int64_t)group->a[i][j].re * 65536;
      int64_t c_im = (int64_t)group->a[i][j].im * 65536;
      int64_t m_re, m_im;

      for (k = 0; k < j; k++) {
        c_re -= (int64_t)group->l[i][k].re * group->l[j][k].re +
                (int64_t)group->l[i][k].im * group->l[j][k].im;
        c_im -= (int64_t)group->l[i][k].im * group->l[j][k].re -
                (int64_t)group->l[i][k].re * group->l[j][k].im;
      }
      m_re = mtn_sat18(mtn_rnd(c_re, 9 + half));
      m_im = mtn_sat18(mtn_rnd(c_im, 9 + half));
      group->l[i][j].re = (int32_t)mtn_sat18(mtn_rnd(m_re * rr, 16));
      group->l[i][j].im = (int32_t)mtn_sat18(mtn_rnd(m_im * rr, 16));
    }
  }
  return 1;
}

void mtn_fixed_cholesky(const mtn_job_t *job, mtn_group_fixed_t *group)
{
  int attempt;

  group->failed = 1;
  for (attempt = 0; attempt < 3; attempt++) {
    group->retries = attempt;
    if (cholesky_attempt(job, group, attempt)) {
      group->failed = 0;
      return;
    }
  }
  memset(group->l, 0, sizeof(group->l));
  memset(group->rinv_mant, 0, sizeof(group->rinv_mant));
  memset(group->rinv_exp, 0, sizeof(group->rinv_exp));
}

/* ===========================================================================
 * Former
 * ========================================================================= */

#ifndef MTN_DIRECTION_DOWNLINK
#define MTN_DIRECTION_DOWNLINK 1
#endif

static int64_t magnitude(int64_t value)
{
  return value >= 0 ? value : -value - 1;
}

void mtn_fixed_former(const mtn_job_t *job, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                      mtn_group_fixed_t *group)
{
  mtn_c64_t t[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_c64_t sums[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_c64_t y[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  int xs[MTN_MAX_LAYERS], c[MTN_MAX_LAYERS], shifts[MTN_MAX_LAYERS];
  int M = job->M;
  int E, smallest, i, j, k, m, n;

  memset(group->k, 0, sizeof(group->k));
  memset(group->w, 0, sizeof(group->w));
  memset(group->w_exp, 0, sizeof(group->w_exp));
  memset(group->w_norm, 0, sizeof(group->w_norm));
  if (group->failed)
    return;

  /* Group exponent, largest within four of the smallest */
  smallest = group->rinv_exp[0];
  for (i = 1; i < M; i++)
    if (group->rinv_exp[i] < smallest)
      smallest = group->rinv_exp[i];
  E = smallest;
  for (i = 0; i < M; i++)
    if (group->rinv_exp[i] <= smallest + 4 && group->rinv_exp[i] > E)
      E = group->rinv_exp[i];

  /* Inverse of L */
  memset(t, 0, sizeof(t));
  for (i = 0; i < M; i++) {
    int64_t rinv = group->rinv_mant[i];

    /* A layer above the window saturates here */
    t[i][i].re = rnd_clamp(rinv, E + 4 - group->rinv_exp[i], -LIMIT17 + 1, LIMIT17 - 1);
    for (j = 0; j < i; j++) {
      int64_t s_re = 0, s_im = 0, u_re, u_im;
      for (k = j; k < i; k++) {
        s_re += group->l[i][k].re * t[k][j].re - group->l[i][k].im * t[k][j].im;
        s_im += group->l[i][k].re * t[k][j].im + group->l[i][k].im * t[k][j].re;
      }
      u_re = rnd_clamp(-s_re, 17 - group->rinv_exp[i], -LIMIT17 + 1, LIMIT17 - 1);
      u_im = rnd_clamp(-s_im, 17 - group->rinv_exp[i], -LIMIT17 + 1, LIMIT17 - 1);
      t[i][j].re = sat18_sym(mtn_rnd(rinv * u_re, 16));
      t[i][j].im = sat18_sym(mtn_rnd(rinv * u_im, 16));
    }
  }

  /* X = T^H T, each row with its own shift */
  for (i = 0; i < M; i++) {
    int64_t largest = 0;

    for (j = 0; j < M; j++) {
      int64_t s_re = 0, s_im = 0;
      for (k = 0; k < M; k++) {
        s_re += t[k][i].re * t[k][j].re + t[k][i].im * t[k][j].im;
        s_im += t[k][i].re * t[k][j].im - t[k][i].im * t[k][j].re;
      }
      sums[i][j].re = s_re;
      sums[i][j].im = s_im;
      if (magnitude(s_re) > largest)
        largest = magnitude(s_re);
      if (magnitude(s_im) > largest)
        largest = magnitude(s_im);
    }
    xs[i] = bitlen(largest) - 16;
    c[i] = 2 * E - 42 - group->a_exp + xs[i];

    /* Y = Es X */
    for (j = 0; j < M; j++) {
      int64_t x_re = rnd_clamp(sums[i][j].re, xs[i], -LIMIT17 + 1, LIMIT17 - 1);
      int64_t x_im = rnd_clamp(sums[i][j].im, xs[i], -LIMIT17 + 1, LIMIT17 - 1);
      y[i][j].re = sat18_sym(mtn_rnd((int64_t)job->es * x_re, 15));
      y[i][j].im = sat18_sym(mtn_rnd((int64_t)job->es * x_im, 15));
    }
  }

  /* Gain: the diagonal as (Y G)_ii, every other entry as -nu (A^-1)_ij */
  {
    int base = group->a_exp < -8 ? group->a_exp : -8;
    uint64_t loading = group->retries ? (uint64_t)job->load_step << (4 * group->retries) : 0;
    uint64_t v = ((uint64_t)job->noise << (-8 - base)) + (loading << (group->a_exp - base));
    int nv = v ? mtn_msb(v) + 1 : 0;
    int64_t nm = v ? mtn_rnd((int64_t)v, nv - 16) : 0;

    for (i = 0; i < M; i++) {
      int shift = (int)mtn_clamp(-(nv + base + c[i]), -20, 60);
      int diag_shift = (int)mtn_clamp(-16 - group->g_exp - c[i], -20, 60);
      int64_t d_re = 0, d_im = 0;

      for (m = 0; m < M; m++) {
        d_re += y[i][m].re * group->g[i][m].re + y[i][m].im * group->g[i][m].im;
        d_im += y[i][m].im * group->g[i][m].re - y[i][m].re * group->g[i][m].im;
      }
      for (j = 0; j < M; j++) {
        int64_t x_re = rnd_clamp(sums[i][j].re, xs[i], -LIMIT17 + 1, LIMIT17 - 1);
        int64_t x_im = rnd_clamp(sums[i][j].im, xs[i], -LIMIT17 + 1, LIMIT17 - 1);
        if (i == j) {
          group->k[i][j].re = (int32_t)rnd_clamp(d_re, diag_shift, -LIMIT17 + 1, LIMIT17 - 1);
          group->k[i][j].im = (int32_t)rnd_clamp(d_im, diag_shift, -LIMIT17 + 1, LIMIT17 - 1);
        } else {
          group->k[i][j].re = (int32_t)sat18_sym(-rnd_clamp(nm * x_re, shift, -LIMIT17 * 4, LIMIT17 * 4));
          group->k[i][j].im = (int32_t)sat18_sym(-rnd_clamp(nm * x_im, shift, -LIMIT17 * 4, LIMIT17 * 4));
        }
      }
    }
  }

  /* Layer shift */
  for (i = 0; i < M; i++) {
    int64_t energy = 0;
    int v, w;

    for (j = 0; j < M; j++)
      energy += (int64_t)group->k[i][j].re * y[i][j].re + (int64_t)group->k[i][j].im * y[i][j].im;
    v = bitlen(energy) - 16 - c[i];
    w = (int)mtn_clamp(mtn_asr(v + 1, 1) - 14 + c[i], -64, 63);
    shifts[i] = w - c[i];
    group->w_exp[i] = w;
    if (group->whitened)
      mtn_fixed_noise_term(energy, c[i], &group->noise_mant[i], &group->noise_exp[i]);
  }
  if (group->whitened)
    mtn_fixed_fold(job, group, shifts);

  /* Downlink layers share the largest exponent */
  if (job->direction == MTN_DIRECTION_DOWNLINK) {
    int largest = group->w_exp[0];

    for (i = 1; i < M; i++)
      if (group->w_exp[i] > largest)
        largest = group->w_exp[i];
    for (i = 0; i < M; i++) {
      shifts[i] = (int)mtn_clamp(shifts[i] + largest - group->w_exp[i], -64, 60);
      group->w_exp[i] = largest;
    }
  }

  /* Coefficients */
  for (i = 0; i < M; i++) {
    int64_t norm = 0;

    for (n = 0; n < job->N; n++) {
      int64_t q_re = 0, q_im = 0;
      for (m = 0; m < M; m++) {
        q_re += y[i][m].re * h[n][m].re + y[i][m].im * h[n][m].im;
        q_im += y[i][m].im * h[n][m].re - y[i][m].re * h[n][m].im;
      }
      group->w[i][n].re = (int32_t)rnd_clamp(q_re, shifts[i], -LIMIT15 + 1, LIMIT15 - 1);
      group->w[i][n].im = (int32_t)rnd_clamp(q_im, shifts[i], -LIMIT15 + 1, LIMIT15 - 1);
      norm += (int64_t)group->w[i][n].re * group->w[i][n].re +
              (int64_t)group->w[i][n].im * group->w[i][n].im;
    }
    group->w_norm[i] = norm;
  }
}

/* ===========================================================================
 * Demapper floating values
 * ========================================================================= */

typedef struct {
  int      zero;
  uint64_t mant;
  int      exp;
} floating_t;

static floating_t nrm(uint64_t value)
{
  floating_t r = { 1, 0, 0 };
  int p;

  if (value == 0)
    return r;
  p = mtn_msb(value);
  r.zero = 0;
  r.mant = p >= 17 ? value >> (p - 17) : value << (17 - p);
  r.exp = p - 17;
  return r;
}

static floating_t floating_mul(floating_t a, floating_t b)
{
  floating_t r;

  if (a.zero || b.zero)
    return nrm(0);
  r = nrm(a.mant * b.mant);
  r.exp += a.exp + b.exp;
  return r;
}

static floating_t floating_add(floating_t a, floating_t b)
{
  floating_t r;
  uint64_t sum;
  int top;

  if (a.zero && b.zero)
    return nrm(0);
  if (b.zero)
    return a;
  if (a.zero)
    return b;
  if (a.exp >= b.exp) {
    sum = a.mant + (b.mant >> (a.exp - b.exp < 18 ? a.exp - b.exp : 18));
    top = a.exp;
  } else {
    sum = b.mant + (a.mant >> (b.exp - a.exp < 18 ? b.exp - a.exp : 18));
    top = b.exp;
  }
  r = nrm(sum);
  r.exp += top;
  return r;
}

uint64_t mtn_recip(uint64_t xm)
{
  int64_t y0 = mtn_recip_seed[(xm >> 9) - 256];
  int64_t t = mtn_rnd((int64_t)xm * y0, 17);
  int64_t d = ((int64_t)1 << 18) - t;

  return (uint64_t)mtn_rnd(y0 * d, 17);
}

/* ===========================================================================
 * Demapper group constants and report
 * ========================================================================= */

static const uint32_t d4_mant[4] = { 131072, 209715, 199729, 197379 };
static const int      d4_exp[4]  = { 1, -2, -4, -6 };
static const uint32_t sq_mant[4] = { 185364, 207243, 212361, 213621 };
static const int      sq_exp[4]  = { 0, 1, 2, 3 };

static uint16_t sinr_encode(const mtn_group_fixed_t *group, int layer)
{
  int64_t e, f;

  if (group->sinr_state[layer] == 0)
    return 0x0000;
  if (group->sinr_state[layer] == 2)
    return 0xFFFF;
  e = group->sinr_exp[layer] + 33;
  f = ((int64_t)group->sinr_mant[layer] - LIMIT17 + 32) >> 6;
  if (f == 2048) {
    f = 0;
    e++;
  }
  if (e > 31)
    return 0xFFFF;
  if (e < 1)
    return 0x0000;
  return (uint16_t)(e * 2048 + f);
}

void mtn_fixed_demap_group(const mtn_job_t *job, int group_index, mtn_group_fixed_t *group)
{
  int M = job->M;
  int i, j;
  uint16_t erase_mask = 0;

  memset(group->erased, 0, sizeof(group->erased));
  memset(group->scale_mant, 0, sizeof(group->scale_mant));
  memset(group->scale_shift, 0, sizeof(group->scale_shift));
  memset(group->llr_mant, 0, sizeof(group->llr_mant));
  memset(group->llr_shift, 0, sizeof(group->llr_shift));
  memset(group->sinr_state, 0, sizeof(group->sinr_state));
  memset(group->sinr_mant, 0, sizeof(group->sinr_mant));
  memset(group->sinr_exp, 0, sizeof(group->sinr_exp));
  memset(group->sinr_word, 0, sizeof(group->sinr_word));

  for (i = 0; i < M; i++) {
    int order = (job->bits[i] - 2) / 2;
    uint64_t power = 0, interference = 0;
    int64_t kr = group->k[i][i].re;
    floating_t num, ei, scl, a, t, d, sinr, cf, d4;

    /* Gain sums */
    for (j = 0; j < M; j++) {
      uint64_t p = (uint64_t)((int64_t)group->k[i][j].re * group->k[i][j].re +
                              (int64_t)group->k[i][j].im * group->k[i][j].im);
      if (j == i)
        power = p;
      else
        interference += p;
    }

    /* SINR and LLR factor */
    num = floating_mul(nrm(power), nrm(job->es));
    ei  = floating_mul(nrm(interference), nrm(job->es));
    d4.zero = 0;
    d4.mant = d4_mant[order];
    d4.exp  = d4_exp[order] - 17;
    scl = floating_mul(d4, nrm(job->llr_scale));
    scl.exp -= 8;
    a = floating_mul(num, scl);
    if (group->whitened) {
      t = nrm(group->noise_mant[i]);
      t.exp = group->noise_exp[i] + 47;
    } else {
      t = floating_mul(nrm(job->noise), nrm((uint64_t)group->w_norm[i]));
      t.exp += 2 * group->w_exp[i] + 39;
    }
    d = floating_add(ei, t);

    if (num.zero) {
      group->sinr_state[i] = 0;
      group->llr_mant[i] = 0;
      group->llr_shift[i] = 0;
    } else if (d.zero) {
      group->sinr_state[i] = 2;
      group->llr_mant[i] = a.zero ? 0 : 65535;
      group->llr_shift[i] = a.zero ? 0 : -8;
    } else {
      uint64_t r = mtn_recip(d.mant);
      sinr = nrm(num.mant * r);
      sinr.exp += num.exp - d.exp - 34;
      group->sinr_state[i] = 1;
      group->sinr_mant[i] = (uint32_t)sinr.mant;
      group->sinr_exp[i] = sinr.exp;
      if (a.zero) {
        group->llr_mant[i] = 0;
        group->llr_shift[i] = 0;
      } else {
        cf = nrm(a.mant * r);
        cf.exp += a.exp - d.exp - 34;
        group->llr_mant[i] = (uint32_t)(cf.mant >> 2);
        group->llr_shift[i] = (int)mtn_clamp(10 - cf.exp, -8, 40);
      }
    }
    group->sinr_word[i] = sinr_encode(group, i);

    /* Bias removal and grid scale */
    group->erased[i] = group->failed || kr <= 0 || kr < 2 * (int64_t)job->mu_min;
    if (kr > 0) {
      floating_t mu = nrm((uint64_t)kr);
      uint64_t rmu = mtn_recip(mu.mant);
      floating_t scaled = nrm(rmu * sq_mant[order]);
      int exponent = scaled.exp - mu.exp - 18 + sq_exp[order];
      group->scale_mant[i] = (uint32_t)(scaled.mant >> 1);
      group->scale_shift[i] = (int)mtn_clamp(-(group->w_exp[i] + exponent + 13), -18, 48);
    }
    if (group->erased[i])
      erase_mask |= (uint16_t)(1u << i);
  }

  /* Report */
  memset(group->report, 0, sizeof(group->report));
  group->report[0] = (uint8_t)(group_index & 0xFF);
  group->report[1] = (uint8_t)(group_index >> 8);
  group->report[2] = (uint8_t)(group->mode | group->fallback << 3 | group->retries << 4 |
                               group->failed << 6 | group->divergent << 7);
  group->report[3] = (uint8_t)(int8_t)group->a_exp;
  group->report[4] = (uint8_t)(erase_mask & 0xFF);
  group->report[5] = (uint8_t)(erase_mask >> 8);
  group->report[6] = (uint8_t)(group->phi & 0xFF);
  group->report[7] = (uint8_t)(group->phi >> 8);
  for (i = 0; i < M; i++) {
    group->report[16 + 2 * i] = (uint8_t)(group->sinr_word[i] & 0xFF);
    group->report[17 + 2 * i] = (uint8_t)(group->sinr_word[i] >> 8);
  }
  group->report[48] = (uint8_t)(group->whitened | group->cov_retries << 1 |
                                group->cov_failed << 3);
}

/* ===========================================================================
 * Whitened groups
 * ========================================================================= */

void mtn_fixed_noise_term(int64_t energy, int c, uint32_t *mant, int *exponent)
{
  floating_t product;

  *mant = 0;
  *exponent = 0;
  if (energy <= 0)
    return;
  product = floating_mul(nrm((uint64_t)energy), nrm(MTN_WHITENED_NOISE));
  if (product.zero)
    return;
  *mant = (uint32_t)product.mant;
  *exponent = product.exp + c - 24;
}

void mtn_fixed_fold(const mtn_job_t *job, mtn_group_fixed_t *group, int shifts[MTN_MAX_LAYERS])
{
  int i;

  if (group->failed)
    return;
  for (i = 0; i < job->M; i++) {
    int folded = (int)mtn_clamp(group->w_exp[i] + group->b_exponent + group->norm_shift, -64, 63);
    shifts[i] = (int)mtn_clamp(shifts[i] + folded - group->w_exp[i] - group->b_exponent, -20, 60);
    group->w_exp[i] = folded;
  }
}

/* ===========================================================================
 * Filter application
 * ========================================================================= */

void mtn_fixed_apply(const mtn_job_t *job, const mtn_group_fixed_t *group,
                     const mtn_c32_t y[MTN_MAX_ANTENNAS], mtn_c64_t z[MTN_MAX_LAYERS])
{
  int i, n;

  memset(z, 0, sizeof(mtn_c64_t) * MTN_MAX_LAYERS);
  for (i = 0; i < job->M; i++)
    for (n = 0; n < job->N; n++) {
      z[i].re += (int64_t)group->w[i][n].re * y[n].re - (int64_t)group->w[i][n].im * y[n].im;
      z[i].im += (int64_t)group->w[i][n].re * y[n].im + (int64_t)group->w[i][n].im * y[n].re;
    }
}

/* ===========================================================================
 * Demapper per RE
 * ========================================================================= */

/* W_k of every bit of one axis, with 12 fraction bits like u */
void mtn_fixed_axis_maxlog(int64_t u, int levels, int64_t w[4])
{
  int64_t distance = u;
  int level;

  for (level = 0; level < levels; level++) {
    int64_t magnitude, steps;

    if (level > 0)
      distance = ((int64_t)1 << (levels - level + 12)) - (distance < 0 ? -distance : distance);
    magnitude = distance < 0 ? -distance : distance;
    steps = mtn_clamp((magnitude >> 13) + 1, 1, (int64_t)1 << (levels - level - 1));
    w[level] = steps * (magnitude - (steps - 1) * ((int64_t)1 << 12));
    if (distance < 0)
      w[level] = -w[level];
  }
}

static void coordinate_llrs(const mtn_group_fixed_t *group, int layer, int levels, int64_t z,
                            int8_t *out)
{
  int64_t zs = rnd_clamp(z, group->scale_shift[layer], -LIMIT17, LIMIT17 - 1);
  int64_t u = mtn_rnd(zs * (int64_t)group->scale_mant[layer], 17);
  int64_t w[4];
  int level;

  mtn_fixed_axis_maxlog(u, levels, w);
  for (level = 0; level < levels; level++)
    out[2 * level] = (int8_t)rnd_clamp(w[level] * (int64_t)group->llr_mant[layer],
                                       group->llr_shift[layer], -127, 127);
}

void mtn_fixed_demap_re(const mtn_job_t *job, const mtn_group_fixed_t *group,
                        const mtn_c64_t z[MTN_MAX_LAYERS], int8_t *record)
{
  int i, offset = 0;

  for (i = 0; i < job->M; i++) {
    int bits = job->bits[i];
    if (group->erased[i]) {
      memset(record + offset, 0, (size_t)bits);
    } else {
      coordinate_llrs(group, i, bits / 2, z[i].re, record + offset);
      coordinate_llrs(group, i, bits / 2, z[i].im, record + offset + 1);
    }
    offset += bits;
  }
}

/* =============================================================================
 * soft_check.c
 * Soft mapper checker and prior generator
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/mtn_lut.h"
#include "../../model/mtn_soft_lut.h"
#include "../common/unit_check.h"

#define LAYERS     16
#define MAX_GROUPS 48
#define MAX_RES    168
#define MAX_RECORD 128

#define RHO_MIN 64
#define RHO_ONE 65536
#define ONE     131072

#define KIND_RANDOM    0
#define KIND_GAUSS     1
#define KIND_ZERO      2
#define KIND_SATURATED 3
#define KIND_OUTER     4
#define KIND_MIXED     5
#define KIND_COUNT     6

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Fixed-point helpers
 * ============================================================================= */

static int64_t rnd(int64_t x, int s)
{
  if (s > 0) {
    return (x + ((int64_t)1 << (s - 1))) >> s;
  }
  return x;
}

/* nrm(x) of the specification: m in [2^17, 2^18) and x ~= m 2^e */
static void nrm(int64_t x, int64_t *m, int *e)
{
  int p = msb64(x);
  *m = (p >= 17) ? (x >> (p - 17)) : (x << (17 - p));
  *e = p - 17;
}

/* Seeded reciprocal, SINR and Demapper Arithmetic, section 3 */
static int64_t recip(int64_t xm)
{
  int64_t y0 = mtn_recip_seed[(xm >> 9) - 256];
  int64_t t = rnd(xm * y0, 17);
  int64_t d = ((int64_t)1 << 18) - t;
  return rnd(y0 * d, 17);
}

/* Root path, Cholesky Array Arithmetic, sections 5 and 6 */
static void root(int64_t pivot, int *k_out, int64_t *rr_out, int64_t *l_out)
{
  int p = msb64(pivot);
  int k = (p - 16) / 2;
  int64_t y = pivot >> (2 * k);
  int idx = (int)((y >> 9) - 128);
  int64_t r0 = mtn_rsqrt_seed[idx];
  int64_t s0 = mtn_sqrt_seed[idx];
  int64_t t1 = rnd(r0 * r0, 17);
  int64_t t2 = rnd(y * t1, 16);
  int64_t e = clamp64(((int64_t)1 << 17) - t2, -131072, 131071);
  int64_t rr = clamp64(r0 + rnd(r0 * e, 18), 0, 262143);
  int64_t u = rnd(s0 * s0, 16);
  int64_t dd = clamp64(y - u, -131072, 131071);
  int64_t ss = clamp64(s0 + rnd(r0 * dd, 18), 0, 262143);
  int64_t l = (k <= 8) ? rnd(ss, 8 - k) : (ss << (k - 8));
  *k_out = k;
  *rr_out = rr;
  *l_out = (l > 131071) ? 131071 : l;
}

/* =============================================================================
 * Job
 * ============================================================================= */

typedef struct {
  int layers;
  int bits[LAYERS];
  int first[LAYERS];
  int record;
  int group_size;
  int last_size;
  int symbols;
  int groups;
  int scale;
  int table[128];
  int8_t code[MAX_GROUPS][MAX_RES][MAX_RECORD];
  int kind[MAX_GROUPS];
  /* Expected results */
  int xbar[MAX_GROUPS][MAX_RES][LAYERS][2];
  int unit[MAX_GROUPS][MAX_RES][LAYERS];
  int64_t sum[MAX_GROUPS][LAYERS];
  int64_t average[MAX_GROUPS][LAYERS];
  int rho[MAX_GROUPS][LAYERS];
  int s[MAX_GROUPS][LAYERS];
  int inv_mant[MAX_GROUPS][LAYERS];
  int inv_exp[MAX_GROUPS][LAYERS];
  int ratio_mant[MAX_GROUPS][LAYERS];
  int ratio_exp[MAX_GROUPS][LAYERS];
  /* Double-precision results for the sanity bounds */
  double mean_exact[MAX_GROUPS][MAX_RES][LAYERS][2];
  double unit_exact[MAX_GROUPS][MAX_RES][LAYERS];
  double rho_exact[MAX_GROUPS][LAYERS];
} soft_job_t;

static soft_job_t job;
static int faults;
static double worst_mean_error;
static double worst_unit_error;
static double worst_rho_error;
static double worst_const_error;
static double worst_table_error;

static int group_res(int g)
{
  return ((g == job.groups - 1) ? job.last_size : job.group_size) * job.symbols;
}

/* =============================================================================
 * Job table, section 4.2
 * ============================================================================= */

static void fill_table(int scale)
{
  if (scale == 0) {
    for (int a = 0; a < 128; a++) {
      job.table[a] = 0;
    }
    return;
  }
  int p = msb64(scale);
  int64_t xm = (int64_t)scale << (17 - p);
  int64_t y = recip(xm);
  for (int a = 0; a < 128; a++) {
    int64_t x = rnd((int64_t)a * y, p + 1);
    if (x > MTN_TANH_ENTRIES - 1) {
      x = MTN_TANH_ENTRIES - 1;
    }
    job.table[a] = (int)mtn_tanh_table[x];
  }
}

static int64_t code_t(int code)
{
  int a = (code < 0) ? -code : code;
  if (a > 127) {
    a = 127;
  }
  return (code < 0) ? -(int64_t)job.table[a] : (int64_t)job.table[a];
}

/* tanh(L / 2) of the LLR of a code magnitude, L = a / P nat */
static double table_exact(int a)
{
  return (job.scale == 0) ? 0.0 : tanh((double)a * 256.0 / job.scale / 2.0);
}

/* =============================================================================
 * Soft symbols, section 5
 * ============================================================================= */

static const int grid_energy[4] = {2, 10, 42, 170};

static void coordinate(const int64_t *t, int q, int *xb, int64_t *var)
{
  int64_t mu = t[q - 1];
  int64_t pm = (int64_t)1 << 16;
  for (int i = q - 2; i >= 0; i--) {
    int l = q - 1 - i;
    int64_t d = rnd(((int64_t)1 << (16 + l)) - mu, l);
    if (d < 1 || d >= ((int64_t)1 << 17)) {
      faults++;
    }
    pm = ((int64_t)1 << (16 + 2 * l)) - (mu << (l + 1)) + pm;
    mu = rnd(t[i] * d, 16 - l);
  }
  int64_t ur = rnd(mu, q - 1);
  if (ur <= -((int64_t)1 << 17) || ur >= ((int64_t)1 << 17)) {
    faults++;
  }
  int64_t v = pm * ((int64_t)1 << (18 - 2 * q)) - ur * ur;
  *var = (v < 0) ? 0 : v;
  *xb = (int)clamp64(rnd(ur * (int64_t)mtn_mean_scale[q - 1], 23), -2047, 2047);
}

/* Exact mean and second moment of the integer coordinate from the t */
static void coordinate_exact(const double *t, int q, double *mean, double *second)
{
  double mu = t[q - 1];
  double pm = 1.0;
  for (int i = q - 2; i >= 0; i--) {
    double c = (double)(1 << (q - 1 - i));
    pm = c * c - 2.0 * c * mu + pm;
    mu = t[i] * (c - mu);
  }
  *mean = mu;
  *second = pm;
}

static void map_record(int g, int re)
{
  const int8_t *code = job.code[g][re];
  for (int m = 0; m < job.layers; m++) {
    int q = job.bits[m];
    int64_t var[2];
    double mean[2], second[2];
    for (int part = 0; part < 2; part++) {
      int64_t t[4];
      double te[4];
      for (int i = 0; i < q; i++) {
        int c = code[job.first[m] + 2 * i + part];
        t[i] = code_t(c);
        te[i] = t[i] / 65536.0;
      }
      coordinate(t, q, &job.xbar[g][re][m][part], &var[part]);
      coordinate_exact(te, q, &mean[part], &second[part]);
      job.mean_exact[g][re][m][part] = mean[part] / sqrt((double)grid_energy[q - 1]);
    }
    int64_t vr = rnd(var[0] + var[1], 17);
    if (vr >= ((int64_t)1 << 18)) {
      faults++;
    }
    int64_t e = rnd(vr * (int64_t)mtn_energy_scale[q - 1], mtn_energy_shift[q - 1]);
    job.unit[g][re][m] = (int)e;
    job.unit_exact[g][re][m] =
        (second[0] + second[1] - mean[0] * mean[0] - mean[1] * mean[1]) / grid_energy[q - 1];
  }
}

/* =============================================================================
 * Group constants, sections 6 and 7
 * ============================================================================= */

static void group_constants(int g)
{
  int n = group_res(g);
  int64_t recip_count = mtn_count_recip[n];
  int shift = 17 + msb64(n);
  for (int m = 0; m < job.layers; m++) {
    int64_t sum = 0;
    double exact = 0.0;
    for (int re = 0; re < n; re++) {
      sum += job.unit[g][re][m];
      exact += job.unit_exact[g][re][m];
    }
    int64_t a = rnd(sum * recip_count, shift);
    int64_t r = clamp64(a, RHO_MIN, RHO_ONE);
    job.sum[g][m] = sum;
    job.average[g][m] = a;
    job.rho[g][m] = (int)r;
    exact /= n;
    job.rho_exact[g][m] = exact;
    if (r == RHO_ONE) {
      job.s[g][m] = ONE;
      job.inv_mant[g][m] = ONE;
      job.inv_exp[g][m] = 0;
      job.ratio_mant[g][m] = ONE;
      job.ratio_exp[g][m] = 0;
      continue;
    }
    int k;
    int64_t rr, l, mi, mq;
    int ei, eq;
    root(r << 18, &k, &rr, &l);
    nrm(rr, &mi, &ei);
    nrm(mi * mi, &mq, &eq);
    job.s[g][m] = (int)l;
    job.inv_mant[g][m] = (int)mi;
    job.inv_exp[g][m] = ei + 9 - k;
    job.ratio_mant[g][m] = (int)mq;
    job.ratio_exp[g][m] = eq + 2 * job.inv_exp[g][m] - 17;
    if (job.inv_exp[g][m] < 0 || job.inv_exp[g][m] > 5 || job.ratio_exp[g][m] < 0 ||
        job.ratio_exp[g][m] > 10) {
      faults++;
    }
  }
}

/* =============================================================================
 * Prior generation
 * ============================================================================= */

static int random_int(int bound)
{
  return (int)(uniform() * bound);
}

static int8_t code_of(double nats)
{
  double c = nats * job.scale / 256.0;
  c = (c > 127.0) ? 127.0 : ((c < -127.0) ? -127.0 : c);
  return (int8_t)lround(c);
}

static void generate(int g, int kind, double sigma)
{
  int n = group_res(g);
  for (int re = 0; re < n; re++) {
    int k_re = (kind == KIND_MIXED) ? random_int(KIND_MIXED) : kind;
    int8_t *code = job.code[g][re];
    memset(code, 0, MAX_RECORD);
    for (int m = 0; m < job.layers; m++) {
      int q = job.bits[m];
      for (int b = 0; b < 2 * q; b++) {
        int8_t *c = &code[job.first[m] + b];
        int bit = random_int(2);
        switch (k_re) {
        case KIND_RANDOM:
          *c = (int8_t)((random_int(64) == 0) ? -128 : random_int(255) - 127);
          break;
        case KIND_GAUSS:
          *c = code_of(sigma * sigma / 2.0 * (1 - 2 * bit) + sigma * gauss());
          break;
        case KIND_SATURATED:
          *c = (int8_t)(bit ? -127 : 127);
          break;
        case KIND_OUTER:
          /* Sign bits unknown and every inner bit 1, the outer point of the
           * coordinate */
          *c = (int8_t)((b < 2) ? 0 : -127);
          break;
        default:
          *c = 0;
          break;
        }
      }
    }
  }
}

/* =============================================================================
 * DPI
 * ============================================================================= */

void soft_seed(int seed)
{
  rng_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(uint32_t)seed << 17);
  for (int i = 0; i < 4; i++) {
    (void)uniform();
  }
  worst_mean_error = 0.0;
  worst_unit_error = 0.0;
  worst_rho_error = 0.0;
  worst_const_error = 0.0;
  worst_table_error = 0.0;
}

int soft_rand(int bound)
{
  return (bound <= 0) ? 0 : random_int(bound);
}

/* Sets up a job and its priors. modulation holds two bits a layer as the
 * template does. kind is a prior kind, or -1 for a random kind per group.
 * Returns the record size R. */
int soft_job(int layers, int modulation, int group_size, int last_size, int symbols, int groups,
             int scale, int kind, double sigma)
{
  if (groups > MAX_GROUPS || layers < 1 || layers > LAYERS) {
    return -1;
  }
  faults = 0;
  job.layers = layers;
  job.group_size = group_size;
  job.last_size = last_size;
  job.symbols = symbols;
  job.groups = groups;
  job.scale = scale;
  job.record = 0;
  for (int m = 0; m < LAYERS; m++) {
    job.bits[m] = ((modulation >> (2 * m)) & 3) + 1;
    job.first[m] = job.record;
    if (m < layers) {
      job.record += 2 * job.bits[m];
    }
  }
  fill_table(scale);
  for (int g = 0; g < groups; g++) {
    job.kind[g] = (kind < 0) ? random_int(KIND_COUNT) : kind;
    generate(g, job.kind[g], sigma);
    for (int re = 0; re < group_res(g); re++) {
      map_record(g, re);
    }
    group_constants(g);
  }
  return job.record;
}

int soft_group_kind(int g)
{
  return job.kind[g];
}

int soft_code(int g, int re, int byte)
{
  return job.code[g][re][byte];
}

int soft_xbar(int g, int re, int layer, int part)
{
  return (layer < job.layers) ? job.xbar[g][re][layer][part] : 0;
}

int soft_unit(int g, int re, int layer)
{
  return job.unit[g][re][layer];
}

int soft_rho(int g, int layer)
{
  return job.rho[g][layer];
}

int soft_average(int g, int layer)
{
  return (int)job.average[g][layer];
}

/* Constants of a group, section 7, layers outside the job as one */
int soft_scale(int g, int layer)
{
  return (layer < job.layers) ? job.s[g][layer] : ONE;
}

int soft_inv(int g, int layer)
{
  return (layer < job.layers) ? (job.inv_mant[g][layer] << 3) | job.inv_exp[g][layer] : ONE << 3;
}

int soft_ratio(int g, int layer)
{
  return (layer < job.layers) ? (job.ratio_mant[g][layer] << 4) | job.ratio_exp[g][layer]
                              : ONE << 4;
}

int soft_faults(void)
{
  return faults;
}

/* Compares the fixed-point results of the job with double-precision values
 * and keeps the worst errors. The job table is compared with tanh(L / 2) of
 * the codes, within 2^-9 (the index step of 2^-8 nat and its rounding). The
 * rest starts from the same t as the fixed-point path, so that it measures
 * the arithmetic alone: the mean within 2^-10 on the grid, the unit variance
 * and the clamped group average within 2^-12, and the three constants
 * within 2^-11 relative of those of the clamped average. Returns the number
 * of results past their bounds. */
int soft_sanity(void)
{
  int over = 0;
  for (int a = 0; a < 128; a++) {
    double error = fabs(job.table[a] / 65536.0 - table_exact(a));
    worst_table_error = fmax(worst_table_error, error);
    over += error > 1.0 / 512.0;
  }
  for (int g = 0; g < job.groups; g++) {
    for (int re = 0; re < group_res(g); re++) {
      for (int m = 0; m < job.layers; m++) {
        for (int part = 0; part < 2; part++) {
          double error = fabs(job.xbar[g][re][m][part] / 1024.0 - job.mean_exact[g][re][m][part]);
          worst_mean_error = fmax(worst_mean_error, error);
          over += error > 1.0 / 1024.0;
        }
        double error = fabs(job.unit[g][re][m] / 65536.0 - job.unit_exact[g][re][m]);
        worst_unit_error = fmax(worst_unit_error, error);
        over += error > 1.0 / 4096.0;
      }
    }
    for (int m = 0; m < job.layers; m++) {
      double exact = fmin(fmax(job.rho_exact[g][m], RHO_MIN / 65536.0), 1.0);
      double rho = job.rho[g][m] / 65536.0;
      double error = fabs(rho - exact);
      worst_rho_error = fmax(worst_rho_error, error);
      over += error > 1.0 / 4096.0;
      double s = job.s[g][m] / 131072.0;
      double inv = job.inv_mant[g][m] * pow(2.0, job.inv_exp[g][m] - 17);
      double ratio = job.ratio_mant[g][m] * pow(2.0, job.ratio_exp[g][m] - 17);
      double worst = fmax(fabs(s / sqrt(rho) - 1.0),
                          fmax(fabs(inv * sqrt(rho) - 1.0), fabs(ratio * rho - 1.0)));
      worst_const_error = fmax(worst_const_error, worst);
      over += worst > 1.0 / 2048.0;
    }
  }
  return over;
}

double soft_worst(int which)
{
  switch (which) {
  case 0:
    return worst_mean_error;
  case 1:
    return worst_unit_error;
  case 2:
    return worst_rho_error;
  case 3:
    return worst_const_error;
  default:
    return worst_table_error;
  }
}

#ifdef __cplusplus
}
#endif

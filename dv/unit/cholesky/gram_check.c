/* =============================================================================
 * gram_check.c
 * Gram array unit checker and channel generator
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LAYERS 16
#define ANTENNAS 64
#define MAX_GROUPS 64

/* =============================================================================
 * Generator
 * ============================================================================= */

static uint64_t gram_rng;

static uint32_t gram_next(void)
{
  gram_rng ^= gram_rng << 13;
  gram_rng ^= gram_rng >> 7;
  gram_rng ^= gram_rng << 17;
  return (uint32_t)(gram_rng >> 32);
}

void gram_seed(int seed)
{
  gram_rng = 0x2545f4914f6cdd1dull ^ ((uint64_t)(unsigned)seed * 0x9e3779b97f4a7c15ull);
  for (int i = 0; i < 8; i++) {
    gram_next();
  }
}

int gram_rand(int bound)
{
  return (int)(((uint64_t)gram_next() * (uint64_t)bound) >> 32);
}

/* =============================================================================
 * Group store and bit-true reference
 * ============================================================================= */

static int group_total;
static int h_re[MAX_GROUPS][ANTENNAS][LAYERS];
static int h_im[MAX_GROUPS][ANTENNAS][LAYERS];
static int a_mant[MAX_GROUPS][LAYERS][LAYERS][2];
static int g_mant[MAX_GROUPS][LAYERS][LAYERS][2];
static int a_exp[MAX_GROUPS];
static int g_exp[MAX_GROUPS];
static double a_err[MAX_GROUPS];

static int msb64(int64_t x)
{
  int p = 0;
  while (p < 62 && (x >> (p + 1)) != 0) {
    p++;
  }
  return p;
}

static int64_t shift_round(int64_t x, int s)
{
  if (s > 0) {
    int64_t v = x + ((int64_t)1 << (s - 1));
    return (v >= 0) ? (v >> s) : -((-v + ((int64_t)1 << s) - 1) >> s);
  }
  return x * ((int64_t)1 << -s);
}

static int sat18(int64_t x)
{
  return (int)((x < -131072) ? -131072 : ((x > 131071) ? 131071 : x));
}

void gram_clear(void)
{
  group_total = 0;
}

/* kind 0: full-scale random samples, 1: small samples, 2: all zero,
 * 3: one zero layer column */
int gram_add_group(int n, int m, int es, int noise, int kind)
{
  int g = group_total++;
  int64_t gr[LAYERS][LAYERS];
  int64_t gi[LAYERS][LAYERS];
  int zero_layer = gram_rand(m);
  int bits = (kind == 1) ? 6 + gram_rand(6) : 16;

  for (int r = 0; r < ANTENNAS; r++) {
    for (int l = 0; l < LAYERS; l++) {
      int vr = (int)(gram_next() >> (32 - bits)) - (1 << (bits - 1));
      int vi = (int)(gram_next() >> (32 - bits)) - (1 << (bits - 1));
      if (kind == 2 || (kind == 3 && l == zero_layer)) {
        vr = 0;
        vi = 0;
      }
      h_re[g][r][l] = vr;
      h_im[g][r][l] = vi;
    }
  }

  int64_t dg = 0;
  for (int i = 0; i < LAYERS; i++) {
    for (int j = 0; j < LAYERS; j++) {
      int64_t sr = 0;
      int64_t si = 0;
      if (i < m && j < m) {
        for (int r = 0; r < n; r++) {
          sr += (int64_t)h_re[g][r][i] * h_re[g][r][j] + (int64_t)h_im[g][r][i] * h_im[g][r][j];
          si += (int64_t)h_re[g][r][i] * h_im[g][r][j] - (int64_t)h_im[g][r][i] * h_re[g][r][j];
        }
      }
      gr[i][j] = sr;
      gi[i][j] = si;
    }
    if (i < m && gr[i][i] > dg) {
      dg = gr[i][i];
    }
  }

  int64_t dx = (int64_t)es * dg + (int64_t)noise * 128;
  int sg = (dg == 0) ? 0 : msb64(dg) - 16;
  int sa = (dx == 0) ? 0 : msb64(dx) - 16;
  g_exp[g] = sg;
  a_exp[g] = (dx == 0) ? 0 : sa - 15;

  double worst = 0.0;
  for (int i = 0; i < LAYERS; i++) {
    for (int j = 0; j < LAYERS; j++) {
      int64_t xr = (int64_t)es * gr[i][j] + ((i == j && i < m) ? (int64_t)noise * 128 : 0);
      int64_t xi = (int64_t)es * gi[i][j];
      g_mant[g][i][j][0] = sat18(shift_round(gr[i][j], sg));
      g_mant[g][i][j][1] = sat18(shift_round(gi[i][j], sg));
      a_mant[g][i][j][0] = sat18(shift_round(xr, sa));
      a_mant[g][i][j][1] = sat18(shift_round(xi, sa));
      if (i < m && j < m) {
        /* Against A_true = Es G + N0 I in double, in units of the output LSB */
        double lsb = ldexp(1.0, a_exp[g]);
        double true_re = (es / 32768.0) * (double)gr[i][j] + ((i == j) ? noise / 256.0 : 0.0);
        double true_im = (es / 32768.0) * (double)gi[i][j];
        double er = fabs(a_mant[g][i][j][0] * lsb - true_re) / lsb;
        double ei = fabs(a_mant[g][i][j][1] * lsb - true_im) / lsb;
        if (er > worst) {
          worst = er;
        }
        if (ei > worst) {
          worst = ei;
        }
      }
    }
  }
  a_err[g] = worst;
  return g;
}

int gram_h(int g, int row, int layer, int imag)
{
  return imag ? h_im[g][row][layer] : h_re[g][row][layer];
}

int gram_a(int g, int row, int col, int imag)
{
  return a_mant[g][row][col][imag];
}

int gram_g(int g, int row, int col, int imag)
{
  return g_mant[g][row][col][imag];
}

int gram_a_exponent(int g)
{
  return a_exp[g];
}

int gram_g_exponent(int g)
{
  return g_exp[g];
}

double gram_a_error(int g)
{
  return a_err[g];
}

#ifdef __cplusplus
}
#endif

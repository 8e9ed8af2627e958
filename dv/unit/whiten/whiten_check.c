/* =============================================================================
 * whiten_check.c
 * Whitening array checker, L^-1 and channel generator
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../common/unit_check.h"

#define LANES      16
#define MAX_SPANS  48
#define MAX_GROUPS 96

#define SPAN_WELL   0
#define SPAN_BAD    1
#define SPAN_FULL   2
#define SPAN_UNIT   3
#define SPAN_FAILED 4

#define GROUP_RANDOM 0
#define GROUP_FULL   1
#define GROUP_WEAK   2
#define GROUP_ZERO   3

/* H~ leaves at 2^SCALE_BITS times the whitened channel of unit noise */
#define SCALE_BITS 7

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Fixed-point helpers
 * ============================================================================= */

/* rnd of the doc, for |x| < 2^41 and any shift */
static int64_t rnd(int64_t x, int s)
{
  if (s >= 62) {
    return 0;
  }
  if (s > 0) {
    return (x + ((int64_t)1 << (s - 1))) >> s;
  }
  if (s == 0 || x == 0) {
    return x;
  }
  if (-s > 20) {
    return (x > 0) ? INT64_C(1) << 40 : -(INT64_C(1) << 40);
  }
  return x * ((int64_t)1 << -s);
}

static int64_t clamp16(int64_t x)
{
  return clamp64(x, -32768, 32767);
}

static int bitlen(uint64_t x)
{
  int b = 0;
  while (x != 0) {
    b++;
    x >>= 1;
  }
  return b;
}

static int clog2(uint64_t x)
{
  return (x == 0) ? 0 : bitlen(x - 1);
}

static int64_t abs64(int64_t x)
{
  return (x < 0) ? -x : x;
}

/* =============================================================================
 * Stores
 * ============================================================================= */

typedef struct {
  int n;
  int exponent;
  int retries;
  int failed;
  double noise;
  int linv_re[MAXN][MAXN];
  int linv_im[MAXN][MAXN];
} span_t;

typedef struct {
  int span;
  int n;
  int m;
  int h_re[MAXN][LANES];
  int h_im[MAXN][LANES];
  int ht_re[MAXN][LANES];
  int ht_im[MAXN][LANES];
  int b_re[MAXN][LANES];
  int b_im[MAXN][LANES];
  int exponent;
  int norm_shift;
  int faults;
  double error;
} group_t;

static span_t spans[MAX_SPANS];
static group_t groups[MAX_GROUPS];
static int span_total;
static int group_total;

/* =============================================================================
 * Random numbers
 * ============================================================================= */

int wh_rand(int bound)
{
  return (int)(uniform() * bound);
}

void wh_seed(int seed)
{
  rng_state = 0x853c49e6748fea9bull ^ ((uint64_t)(unsigned)seed * 0x100000001b3ull);
  for (int i = 0; i < 8; i++) {
    uniform();
  }
}

void wh_clear(void)
{
  span_total = 0;
  group_total = 0;
}

/* =============================================================================
 * L^-1 generator
 * ============================================================================= */

/* L^-1 of R in double, then words with the largest part in [2^16, 2^17 - 1]
 * as the covariance factor unit delivers them */
static void factor_words(span_t *sp, matrix_t rr, matrix_t ri)
{
  static matrix_t lr;
  static matrix_t li;
  static matrix_t xr;
  static matrix_t xi;
  int n = sp->n;
  memset(lr, 0, sizeof(lr));
  memset(li, 0, sizeof(li));
  for (int j = 0; j < n; j++) {
    double s = rr[j][j];
    for (int k = 0; k < j; k++) {
      s -= lr[j][k] * lr[j][k] + li[j][k] * li[j][k];
    }
    lr[j][j] = sqrt(s);
    for (int i = j + 1; i < n; i++) {
      double cr = rr[i][j];
      double ci = ri[i][j];
      for (int k = 0; k < j; k++) {
        cr -= lr[i][k] * lr[j][k] + li[i][k] * li[j][k];
        ci -= li[i][k] * lr[j][k] - lr[i][k] * li[j][k];
      }
      lr[i][j] = cr / lr[j][j];
      li[i][j] = ci / lr[j][j];
    }
  }
  memset(xr, 0, sizeof(xr));
  memset(xi, 0, sizeof(xi));
  double top = 0.0;
  for (int j = 0; j < n; j++) {
    xr[j][j] = 1.0 / lr[j][j];
    for (int i = j + 1; i < n; i++) {
      double sr = 0.0;
      double si = 0.0;
      for (int k = j; k < i; k++) {
        sr += lr[i][k] * xr[k][j] - li[i][k] * xi[k][j];
        si += lr[i][k] * xi[k][j] + li[i][k] * xr[k][j];
      }
      xr[i][j] = -sr / lr[i][i];
      xi[i][j] = -si / lr[i][i];
    }
    for (int i = j; i < n; i++) {
      top = fmax(top, fmax(fabs(xr[i][j]), fabs(xi[i][j])));
    }
  }
  int e = (int)floor(log2(top)) - 16;
  if (floor(ldexp(top, -e) + 0.5) > 131071.0) {
    e++;
  }
  sp->exponent = e;
  for (int i = 0; i < n; i++) {
    for (int j = 0; j <= i; j++) {
      sp->linv_re[i][j] = (int)floor(ldexp(xr[i][j], -e) + 0.5);
      sp->linv_im[i][j] = (int)floor(ldexp(xi[i][j], -e) + 0.5);
    }
  }
}

int wh_add_span(int n, int kind, int retries)
{
  static matrix_t rr;
  static matrix_t ri;
  if (span_total >= MAX_SPANS) {
    return -1;
  }
  span_t *sp = &spans[span_total];
  memset(sp, 0, sizeof(*sp));
  sp->n = n;
  sp->retries = retries;

  /* Noise power in squared sample units, 2^2 to 2^24 */
  double noise = ldexp(1.0, 2 + (int)(uniform() * 23));
  sp->noise = noise;
  switch (kind) {
  case SPAN_WELL:
    interference(n, noise, 1 + (int)(uniform() * 3), 20.0, 0.0, rr, ri);
    factor_words(sp, rr, ri);
    break;
  case SPAN_BAD:
    interference(n, noise, 2 + (int)(uniform() * 6), 30.0, 0.5 + 0.4 * uniform(), rr, ri);
    factor_words(sp, rr, ri);
    break;
  case SPAN_FULL:
    /* Any words of the range, -2^17 included, and any exponent of the
     * covariance factor, -91 to 69, with both ends drawn often */
    for (int i = 0; i < n; i++) {
      for (int j = 0; j <= i; j++) {
        int pick = (int)(uniform() * 4);
        sp->linv_re[i][j] = (pick == 0) ? -131072 : (int)(uniform() * 262143) - 131071;
        sp->linv_im[i][j] = (pick == 1) ? 131071 : (int)(uniform() * 262143) - 131071;
      }
      sp->linv_im[i][i] = 0;
    }
    switch ((int)(uniform() * 4)) {
    case 0:
      sp->exponent = -91;
      break;
    case 1:
      sp->exponent = 69;
      break;
    default:
      sp->exponent = (int)(uniform() * 161) - 91;
      break;
    }
    break;
  case SPAN_UNIT:
    for (int i = 0; i < n; i++) {
      sp->linv_re[i][i] = 65536;
    }
    sp->exponent = -21;
    break;
  default:
    sp->failed = 1;
    sp->retries = 2;
    sp->exponent = 0;
    break;
  }
  return span_total++;
}

/* =============================================================================
 * Bit-true whitening and slot matrix
 * ============================================================================= */

static void whiten(group_t *g, const span_t *sp)
{
  static cint_t s[MAXN][LANES];
  static cint_t p[MAXN][LANES];
  int n = g->n;
  int m = g->m;
  int st = -(sp->exponent + SCALE_BITS);

  /* H~ */
  for (int r = 0; r < n; r++) {
    for (int l = 0; l < LANES; l++) {
      s[r][l].re = 0;
      s[r][l].im = 0;
      if (l >= m) {
        continue;
      }
      for (int k = 0; k <= r; k++) {
        int64_t ar = sp->linv_re[r][k];
        int64_t ai = sp->linv_im[r][k];
        s[r][l].re += ar * g->h_re[k][l] - ai * g->h_im[k][l];
        s[r][l].im += ar * g->h_im[k][l] + ai * g->h_re[k][l];
      }
    }
  }
  for (int r = 0; r < n; r++) {
    for (int l = 0; l < LANES; l++) {
      g->ht_re[r][l] = (int)clamp16(rnd(s[r][l].re, st));
      g->ht_im[r][l] = (int)clamp16(rnd(s[r][l].im, st));
    }
  }

  /* Norms */
  uint64_t cmax = 0;
  uint64_t dmax = 0;
  uint64_t f = 0;
  for (int c = 0; c < n; c++) {
    uint64_t norm = 0;
    for (int k = c; k < n; k++) {
      norm += (uint64_t)((int64_t)sp->linv_re[k][c] * sp->linv_re[k][c] +
                         (int64_t)sp->linv_im[k][c] * sp->linv_im[k][c]);
    }
    cmax = (norm > cmax) ? norm : cmax;
    f += norm;
  }
  for (int l = 0; l < m; l++) {
    uint64_t norm = 0;
    for (int r = 0; r < n; r++) {
      norm += (uint64_t)((int64_t)g->ht_re[r][l] * g->ht_re[r][l] +
                         (int64_t)g->ht_im[r][l] * g->ht_im[r][l]);
    }
    dmax = (norm > dmax) ? norm : dmax;
  }
  int t = (bitlen(cmax) + bitlen(dmax) + 1) >> 1;
  int sb = t - 14;
  g->faults += (sb < -14 || sb > 26);

  /* B = L^-H H~ */
  for (int r = 0; r < n; r++) {
    for (int l = 0; l < LANES; l++) {
      p[r][l].re = 0;
      p[r][l].im = 0;
      for (int k = r; k < n && l < m; k++) {
        int64_t ar = sp->linv_re[k][r];
        int64_t ai = sp->linv_im[k][r];
        p[r][l].re += ar * g->ht_re[k][l] + ai * g->ht_im[k][l];
        p[r][l].im += ar * g->ht_im[k][l] - ai * g->ht_re[k][l];
      }
      int64_t br = rnd(p[r][l].re, sb);
      int64_t bi = rnd(p[r][l].im, sb);
      g->faults += (br < -16384 || br > 16384 || bi < -16384 || bi > 16384);
      g->b_re[r][l] = (int)br;
      g->b_im[r][l] = (int)bi;
    }
  }
  g->exponent = (int)clamp64(sb + sp->exponent + SCALE_BITS, -128, 127);

  /* Bound of sigma_max(linv)^2, the smaller of F and the largest column sum
   * times the largest row sum of |Re| + |Im| */
  uint64_t umax = 0;
  uint64_t vmax = 0;
  for (int k = 0; k < n; k++) {
    uint64_t column = 0;
    uint64_t row = 0;
    for (int r = k; r < n; r++) {
      column += (uint64_t)(abs64(sp->linv_re[r][k]) + abs64(sp->linv_im[r][k]));
    }
    for (int c = 0; c <= k; c++) {
      row += (uint64_t)(abs64(sp->linv_re[k][c]) + abs64(sp->linv_im[k][c]));
    }
    umax = (column > umax) ? column : umax;
    vmax = (row > vmax) ? row : vmax;
  }
  int bound_f = clog2(f);
  int bound_g = clog2(umax * vmax);
  int bv = (bound_f < bound_g) ? bound_f : bound_g;
  g->norm_shift = ((bv + 1) >> 1) - sb;
  int low = (n == 64) ? -6 : -5;
  int high = (n == 16) ? 16 : 17;
  g->faults += (g->norm_shift < low || g->norm_shift > high);
}

/* =============================================================================
 * Double-precision check
 * ============================================================================= */

/* Worst of three ratios to their rounding bounds: H~ against 2^7 L^-1 H, B
 * against 2^7 L^-H H~, and B against 2^14 R^-1 H where no entry of H~ was
 * clamped */
static double check_double(const group_t *g, const span_t *sp)
{
  static double xr[MAXN][LANES];
  static double xi[MAXN][LANES];
  int n = g->n;
  int m = g->m;
  double unit = ldexp(1.0, sp->exponent);
  double scale = ldexp(1.0, SCALE_BITS);
  double worst = 0.0;
  int clamped = 0;

  for (int r = 0; r < n; r++) {
    for (int l = 0; l < m; l++) {
      double sr = 0.0;
      double si = 0.0;
      for (int k = 0; k <= r; k++) {
        sr += sp->linv_re[r][k] * unit * g->h_re[k][l] - sp->linv_im[r][k] * unit * g->h_im[k][l];
        si += sp->linv_re[r][k] * unit * g->h_im[k][l] + sp->linv_im[r][k] * unit * g->h_re[k][l];
      }
      xr[r][l] = scale * sr;
      xi[r][l] = scale * si;
      if (fabs(xr[r][l]) > 32767.0 || fabs(xi[r][l]) > 32767.0) {
        clamped = 1;
        continue;
      }
      worst = fmax(worst, fabs(g->ht_re[r][l] - xr[r][l]) / 0.5);
      worst = fmax(worst, fabs(g->ht_im[r][l] - xi[r][l]) / 0.5);
    }
  }

  double bunit = ldexp(1.0, g->exponent);
  for (int r = 0; r < n; r++) {
    double slack = 0.0;
    for (int k = r; k < n; k++) {
      slack += hypot(sp->linv_re[k][r], sp->linv_im[k][r]) * unit * scale * 0.7072;
    }
    for (int l = 0; l < m; l++) {
      double pr = 0.0;
      double pi = 0.0;
      double qr = 0.0;
      double qi = 0.0;
      for (int k = r; k < n; k++) {
        double ar = sp->linv_re[k][r] * unit * scale;
        double ai = sp->linv_im[k][r] * unit * scale;
        pr += ar * g->ht_re[k][l] + ai * g->ht_im[k][l];
        pi += ar * g->ht_im[k][l] - ai * g->ht_re[k][l];
        qr += ar * xr[k][l] + ai * xi[k][l];
        qi += ar * xi[k][l] - ai * xr[k][l];
      }
      double br = g->b_re[r][l] * bunit;
      double bi = g->b_im[r][l] * bunit;
      worst = fmax(worst, fabs(br - pr) / (0.5 * bunit));
      worst = fmax(worst, fabs(bi - pi) / (0.5 * bunit));
      if (!clamped) {
        worst = fmax(worst, fabs(br - qr) / (0.5 * bunit + slack));
        worst = fmax(worst, fabs(bi - qi) / (0.5 * bunit + slack));
      }
    }
  }
  return worst;
}

/* =============================================================================
 * Groups
 * ============================================================================= */

static int sample(double x)
{
  return (int)clamp16((int64_t)floor(x + 0.5));
}

/* span -1 for a plain job */
int wh_add_group(int span, int n, int m, int kind)
{
  if (group_total >= MAX_GROUPS) {
    return -1;
  }
  group_t *g = &groups[group_total];
  memset(g, 0, sizeof(*g));
  g->span = span;
  g->n = n;
  g->m = m;

  /* SNR of -5 to 35 dB against the span's noise */
  double level = ldexp(1.0, 3 + (int)(uniform() * 10));
  if (span >= 0 && !spans[span].failed) {
    level = fmin(sqrt(spans[span].noise) * pow(10.0, (uniform() * 40.0 - 5.0) / 20.0), 16384.0);
  }
  for (int r = 0; r < n; r++) {
    for (int l = 0; l < LANES; l++) {
      if (l >= m) {
        g->h_re[r][l] = (int)(uniform() * 65536) - 32768;
        g->h_im[r][l] = (int)(uniform() * 65536) - 32768;
      } else if (kind == GROUP_FULL) {
        int pick = (int)(uniform() * 3);
        g->h_re[r][l] = (pick == 0) ? -32768 : ((uniform() < 0.5) ? -32767 : 32767);
        g->h_im[r][l] = (pick == 1) ? -32768 : ((uniform() < 0.5) ? -32767 : 32767);
      } else if (kind == GROUP_WEAK) {
        g->h_re[r][l] = sample(gauss() * 2.0);
        g->h_im[r][l] = sample(gauss() * 2.0);
      } else if (kind == GROUP_ZERO) {
        g->h_re[r][l] = 0;
        g->h_im[r][l] = 0;
      } else {
        g->h_re[r][l] = sample(gauss() * level);
        g->h_im[r][l] = sample(gauss() * level);
      }
    }
  }

  if (span < 0 || spans[span].failed) {
    memcpy(g->ht_re, g->h_re, sizeof(g->ht_re));
    memcpy(g->ht_im, g->h_im, sizeof(g->ht_im));
    memcpy(g->b_re, g->h_re, sizeof(g->b_re));
    memcpy(g->b_im, g->h_im, sizeof(g->b_im));
    g->exponent = 0;
    g->norm_shift = 0;
    g->error = 0.0;
  } else {
    whiten(g, &spans[span]);
    g->error = check_double(g, &spans[span]);
  }
  return group_total++;
}

int wh_span_exponent(int sp)
{
  return spans[sp].exponent;
}

int wh_span_retries(int sp)
{
  return spans[sp].retries;
}

int wh_span_failed(int sp)
{
  return spans[sp].failed;
}

/* Words above the diagonal are not zero here, because the array must not
 * use them */
int wh_linv(int sp, int row, int col, int imag)
{
  if (row >= spans[sp].n) {
    return 0;
  }
  if (col > row) {
    uint32_t hash = (uint32_t)(sp * 7919 + row * 131 + col * 2 + imag) * 2654435761u;
    return (int)(hash >> 14) - 131072;
  }
  return imag ? spans[sp].linv_im[row][col] : spans[sp].linv_re[row][col];
}

int wh_h(int g, int row, int layer, int imag)
{
  return imag ? groups[g].h_im[row][layer] : groups[g].h_re[row][layer];
}

int wh_ht(int g, int row, int layer, int imag)
{
  return imag ? groups[g].ht_im[row][layer] : groups[g].ht_re[row][layer];
}

int wh_b(int g, int row, int layer, int imag)
{
  return imag ? groups[g].b_im[row][layer] : groups[g].b_re[row][layer];
}

int wh_b_exponent(int g)
{
  return groups[g].exponent;
}

int wh_norm_shift(int g)
{
  return groups[g].norm_shift;
}

int wh_faults(int g)
{
  return groups[g].faults;
}

double wh_error(int g)
{
  return groups[g].error;
}

/* Every ratio of check_double is at most one, up to the rounding of the sums */
double wh_error_limit(int g)
{
  (void)g;
  return 1.0 + 1.0e-6;
}

#ifdef __cplusplus
}
#endif

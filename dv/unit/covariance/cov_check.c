/* =============================================================================
 * cov_check.c
 * Covariance factor checker and covariance generator
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/mtn_lut.h"
#include "../common/unit_check.h"

#define LANES     16
#define MAX_CASES 24

#define KIND_WELL      0
#define KIND_BAD       1
#define KIND_RETRY1    2
#define KIND_RETRY2    3
#define KIND_FAIL      4
#define KIND_DIAGONAL  5
#define KIND_FULL      6
#define KIND_INR30     8
#define KIND_INR40     9
#define KIND_INR50     10
#define KIND_GROWTH    11
#define KIND_CLAMP     12
#define KIND_INPUT     13
#define KIND_UNDERFLOW 14

/* n of L^-1 lies in [-2^30, 2^30 - 1], x fits 32 bits */
#define WORK_LIMIT ((int64_t)1 << 30)
#define WIDE_LIMIT ((int64_t)1 << 31)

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
  return x * ((int64_t)1 << -s);
}

static int64_t sym24(int64_t x)
{
  return clamp64(x, -8388607, 8388607);
}

static int64_t abs64(int64_t x)
{
  return (x < 0) ? -x : x;
}

/* =============================================================================
 * Case store
 * ============================================================================= */

typedef struct {
  int n;
  int kind;
  int load_step;
  int exponent_r;
  /* Memory words, row-major over 64 columns, as the beats carry them */
  uint32_t word[MAXN * MAXN];
  int linv_re[MAXN * MAXN];
  int linv_im[MAXN * MAXN];
  int linv_exponent;
  /* L^-1 as read from the unit */
  int seen_re[MAXN * MAXN];
  int seen_im[MAXN * MAXN];
  int seen_exponent;
  int retries;
  int failed;
  /* Saturation of the finished attempt, and the growth of its L^-1 */
  int saturated;
  double growth;
  /* Loading of the finished attempt, 2^-16 of r_hat, and e_R + p */
  int64_t loaded;
  int scale;
} cov_case_t;

static cov_case_t cases[MAX_CASES];
static int case_total;

/* =============================================================================
 * Random numbers
 * ============================================================================= */

static uint32_t random_word(void)
{
  return (uint32_t)(uniform() * 4294967296.0);
}

int cov_rand(int bound)
{
  return (int)(uniform() * bound);
}

void cov_seed(int seed)
{
  rng_state = 0x2545f4914f6cdd1dull ^ ((uint64_t)(unsigned)seed * 0x100000001b3ull);
  for (int i = 0; i < 8; i++) {
    uniform();
  }
}

/* =============================================================================
 * Covariance generator
 * ============================================================================= */

/* Gram-Schmidt of a Gaussian matrix, columns of U */
static void random_unitary(int n, matrix_t ur, matrix_t ui)
{
  for (int c = 0; c < n; c++) {
    for (int r = 0; r < n; r++) {
      ur[r][c] = gauss();
      ui[r][c] = gauss();
    }
    for (int p = 0; p < c; p++) {
      double dr = 0.0;
      double di = 0.0;
      for (int r = 0; r < n; r++) {
        dr += ur[r][p] * ur[r][c] + ui[r][p] * ui[r][c];
        di += ur[r][p] * ui[r][c] - ui[r][p] * ur[r][c];
      }
      for (int r = 0; r < n; r++) {
        ur[r][c] -= dr * ur[r][p] - di * ui[r][p];
        ui[r][c] -= dr * ui[r][p] + di * ur[r][p];
      }
    }
    double norm = 0.0;
    for (int r = 0; r < n; r++) {
      norm += ur[r][c] * ur[r][c] + ui[r][c] * ui[r][c];
    }
    norm = sqrt(norm);
    for (int r = 0; r < n; r++) {
      ur[r][c] /= norm;
      ui[r][c] /= norm;
    }
  }
}

/* R = U diag(lambda) U^H */
static void compose(int n, const double *lambda, matrix_t rr, matrix_t ri)
{
  static matrix_t ur;
  static matrix_t ui;
  random_unitary(n, ur, ui);
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      double sr = 0.0;
      double si = 0.0;
      for (int k = 0; k < n; k++) {
        sr += lambda[k] * (ur[i][k] * ur[j][k] + ui[i][k] * ui[j][k]);
        si += lambda[k] * (ui[i][k] * ur[j][k] - ur[i][k] * ui[j][k]);
      }
      rr[i][j] = sr;
      ri[i][j] = (i == j) ? 0.0 : si;
    }
  }
}

static uint32_t pack(int64_t re, int64_t im)
{
  return ((uint32_t)(uint16_t)im << 16) | (uint16_t)re;
}

static int64_t part16(double x)
{
  return clamp64((int64_t)floor(x + 0.5), -32768, 32767);
}

/* Words of a span, scaled so that the largest part is close to top. The
 * words the unit must ignore are random, and word 15 of row 0 carries e_R
 * under random upper bits. */
static void quantize(cov_case_t *c, matrix_t rr, matrix_t ri, double top)
{
  int n = c->n;
  double largest = 0.0;
  for (int i = 0; i < n; i++) {
    for (int j = 0; j <= i; j++) {
      double m = fmax(fabs(rr[i][j]), fabs(ri[i][j]));
      largest = fmax(largest, m);
    }
  }
  int e = (largest > 0.0) ? (int)ceil(log2(largest / top)) : 0;
  e = (int)clamp64(e, -128, 127);
  c->exponent_r = e;
  for (int i = 0; i < n; i++) {
    int width = (i / LANES + 1) * LANES;
    for (int j = 0; j < width; j++) {
      uint32_t w = random_word();
      if (j < i) {
        w = pack(part16(ldexp(rr[i][j], -e)), part16(ldexp(ri[i][j], -e)));
      } else if (j == i) {
        w = pack(part16(ldexp(rr[i][j], -e)), (int64_t)(int16_t)(w >> 16));
      } else if (i == 0 && j == LANES - 1) {
        w = (w & 0xffffff00u) | (uint8_t)e;
      }
      c->word[i * MAXN + j] = w;
    }
  }
}

/* The lower triangle of the words as integers, imaginary diagonal zero */
static void unpack(const cov_case_t *c, int64_t (*re)[MAXN], int64_t (*im)[MAXN])
{
  for (int i = 0; i < c->n; i++) {
    for (int j = 0; j <= i; j++) {
      uint32_t w = c->word[i * MAXN + j];
      re[i][j] = (int16_t)(w & 0xffffu);
      im[i][j] = (i == j) ? 0 : (int16_t)(w >> 16);
    }
  }
}

/* =============================================================================
 * Bit-true factor
 * ============================================================================= */

/* Inverse-square-root path of the Cholesky array, pivot S > 2^20 with 32
 * fraction bits */
static int64_t inverse_root(int64_t s, int *shift)
{
  int k = (msb64(s) - 16) / 2;
  int64_t y = s >> (2 * k);
  int idx = (int)(y >> 9) - 128;
  int64_t r0 = mtn_rsqrt_seed[idx];
  int64_t t1 = rnd(r0 * r0, 17);
  int64_t t2 = rnd(y * t1, 16);
  int64_t e = clamp64(131072 - t2, -131072, 131071);
  *shift = k;
  return clamp64(r0 + rnd(r0 * e, 18), 0, 262143);
}

/* Claims of the arithmetic that the reference checks on every span */
static int range_faults;

/* Step of the first pivot underflow of a factor, -1 without one */
static int first_underflow;

static void fault(int cond)
{
  if (!cond) {
    range_faults++;
  }
}

/* One attempt, 1 when every pivot passes. x holds L^-1 in 32-bit words
 * with one exponent per column, and *saturated is set when n leaves its
 * range. */
static int attempt(int n, const int64_t (*rr)[MAXN], const int64_t (*ri)[MAXN], int64_t d, int g,
                   cint_t (*l)[MAXN], cint_t (*x)[MAXN], int *shift, int *saturated)
{
  *saturated = 0;
  for (int c = 0; c < n; c++) {
    int64_t s = (rr[c][c] + d) * ((int64_t)1 << g);
    for (int k = 0; k < c; k++) {
      s -= l[c][k].re * l[c][k].re + l[c][k].im * l[c][k].im;
    }
    if (s <= ((int64_t)1 << 32)) {
      if (first_underflow < 0) {
        first_underflow = c;
      }
      return 0;
    }

    int kc;
    int64_t rinv = inverse_root(s >> 12, &kc);
    fault(kc >= 2 && kc <= 8);
    shift[c] = kc;

    for (int i = c + 1; i < n; i++) {
      int64_t cr = rr[i][c] * ((int64_t)1 << g);
      int64_t ci = ri[i][c] * ((int64_t)1 << g);
      for (int k = 0; k < c; k++) {
        cr -= l[i][k].re * l[c][k].re + l[i][k].im * l[c][k].im;
        ci -= l[i][k].im * l[c][k].re - l[i][k].re * l[c][k].im;
      }
      int64_t mr = sym24(rnd(cr, 15 + kc));
      int64_t mi = sym24(rnd(ci, 15 + kc));
      l[i][c].re = sym24(rnd(mr * rinv, 16));
      l[i][c].im = sym24(rnd(mi * rinv, 16));
    }

    x[c][c].re = rnd(rinv, 1);
    x[c][c].im = 0;
    fault(x[c][c].re >= 32768 && x[c][c].re <= 65536);
    for (int j = 0; j < c; j++) {
      int64_t tr = 0;
      int64_t ti = 0;
      for (int k = j; k < c; k++) {
        tr -= l[c][k].re * x[k][j].re - l[c][k].im * x[k][j].im;
        ti -= l[c][k].re * x[k][j].im + l[c][k].im * x[k][j].re;
      }
      int64_t nr = rnd(tr, 15 + kc);
      int64_t ni = rnd(ti, 15 + kc);
      if (nr < -WORK_LIMIT || nr >= WORK_LIMIT || ni < -WORK_LIMIT || ni >= WORK_LIMIT) {
        *saturated = 1;
      }
      /* Later values of a saturated attempt are not defined, the clamp only
       * keeps them finite */
      nr = clamp64(nr, -WORK_LIMIT, WORK_LIMIT - 1);
      ni = clamp64(ni, -WORK_LIMIT, WORK_LIMIT - 1);
      x[c][j].re = rnd(nr * rinv, 16);
      x[c][j].im = rnd(ni * rinv, 16);
      fault(x[c][j].re >= -WIDE_LIMIT && x[c][j].re < WIDE_LIMIT);
      fault(x[c][j].im >= -WIDE_LIMIT && x[c][j].im < WIDE_LIMIT);
    }
  }
  return 1;
}

static void factor(cov_case_t *cs)
{
  static int64_t wr[MAXN][MAXN];
  static int64_t wi[MAXN][MAXN];
  static int64_t rr[MAXN][MAXN];
  static int64_t ri[MAXN][MAXN];
  static cint_t l[MAXN][MAXN];
  static cint_t x[MAXN][MAXN];
  int shift[MAXN];
  int n = cs->n;

  /* Normalization */
  unpack(cs, wr, wi);
  int64_t top = wr[0][0];
  for (int i = 1; i < n; i++) {
    top = (wr[i][i] > top) ? wr[i][i] : top;
  }
  int p = (top > 0) ? msb64(top) : 0;
  int input_saturated = 0;
  for (int i = 0; i < n; i++) {
    for (int j = 0; j <= i; j++) {
      rr[i][j] = sat18(wr[i][j] * ((int64_t)1 << (16 - p)));
      ri[i][j] = sat18(wi[i][j] * ((int64_t)1 << (16 - p)));
      input_saturated |= rr[i][j] != wr[i][j] * ((int64_t)1 << (16 - p));
      input_saturated |= ri[i][j] != wi[i][j] * ((int64_t)1 << (16 - p));
    }
  }
  int er = cs->exponent_r;
  int o = (er + p) & 1;
  int64_t rmax = rr[0][0];
  for (int i = 1; i < n; i++) {
    rmax = (rr[i][i] > rmax) ? rr[i][i] : rmax;
  }

  memset(cs->linv_re, 0, sizeof(cs->linv_re));
  memset(cs->linv_im, 0, sizeof(cs->linv_im));
  for (int r = 0; r <= 2; r++) {
    int64_t d = (r == 0) ? 0 : (int64_t)cs->load_step << (4 * r);
    int64_t dl = (rmax + d) * ((int64_t)1 << o);
    int t = (dl < ((int64_t)1 << 18)) ? 0 : (msb64(dl) - 16) / 2;
    fault(t <= 4 && (r != 0 || t == 0));
    int g = 28 + o - 2 * t;
    memset(l, 0, sizeof(l));
    memset(x, 0, sizeof(x));
    int saturated;
    if (!attempt(n, (const int64_t(*)[MAXN])rr, (const int64_t(*)[MAXN])ri, d, g, l, x, shift,
                 &saturated)) {
      continue;
    }

    /* Largest part of each column and its growth over the diagonal */
    int64_t z[MAXN];
    cs->growth = 0.0;
    for (int j = 0; j < n; j++) {
      z[j] = 0;
      for (int m = j; m < n; m++) {
        z[j] = (abs64(x[m][j].re) > z[j]) ? abs64(x[m][j].re) : z[j];
        z[j] = (abs64(x[m][j].im) > z[j]) ? abs64(x[m][j].im) : z[j];
      }
      double growth = (double)z[j] / (double)x[j][j].re;
      cs->growth = (growth > cs->growth) ? growth : cs->growth;
    }

    /* A saturated attempt that passes its pivots fails the span */
    cs->retries = r;
    cs->loaded = d;
    cs->scale = er + p;
    cs->saturated = saturated || input_saturated;
    if (cs->saturated) {
      cs->linv_exponent = 0;
      cs->failed = 1;
      return;
    }

    /* One exponent for the whole of L^-1, with the bit position of a
     * column raised where rounding its largest part would carry */
    int v = (er + p - o) / 2 + t;
    int big = -1000;
    for (int j = 0; j < n; j++) {
      int b = msb64(z[j]);
      int q = (rnd(z[j], b - 16) == ((int64_t)1 << 17)) ? b + 1 : b;
      int ones = (b >= 17) && (((z[j] >> (b - 17)) & 0x3ffff) == 0x3ffff);
      fault((q == b + 1) == ones);
      big = (q - shift[j] > big) ? q - shift[j] : big;
    }
    fault(big >= 7 && big <= 29);
    int64_t largest = 0;
    for (int j = 0; j < n; j++) {
      int sj = big - 16 + shift[j];
      fault(sj >= -1 && sj <= 21);
      for (int m = j; m < n; m++) {
        int64_t a = rnd(x[m][j].re, sj);
        int64_t b = rnd(x[m][j].im, sj);
        fault(a >= -131071 && a <= 131071 && b >= -131071 && b <= 131071);
        cs->linv_re[m * MAXN + j] = (int)a;
        cs->linv_im[m * MAXN + j] = (int)b;
        largest = (abs64(a) > largest) ? abs64(a) : largest;
        largest = (abs64(b) > largest) ? abs64(b) : largest;
      }
    }
    fault(largest >= 65536 && largest <= 131071);
    cs->linv_exponent = big - 24 - v;
    fault(cs->linv_exponent >= -91 && cs->linv_exponent <= 69);
    cs->failed = 0;
    return;
  }
  cs->linv_exponent = 0;
  cs->retries = 2;
  cs->failed = 1;
  cs->saturated = 0;
  cs->growth = 0.0;
  cs->loaded = 0;
  cs->scale = er + p;
}

/* =============================================================================
 * Double-precision check
 * ============================================================================= */

/* Largest entry of linv (r_hat + loading) linv^H - I, with the scale of the
 * span exponent, and the condition estimate of the loaded matrix */
static double whiteness(const cov_case_t *cs, const int *linv_re, const int *linv_im,
                        int exponent, double *kappa)
{
  static int64_t wr[MAXN][MAXN];
  static int64_t wi[MAXN][MAXN];
  static double ar[MAXN][MAXN];
  static double ai[MAXN][MAXN];
  static double lr[MAXN][MAXN];
  static double li[MAXN][MAXN];
  int n = cs->n;

  unpack(cs, wr, wi);
  int64_t top = wr[0][0];
  for (int i = 1; i < n; i++) {
    top = (wr[i][i] > top) ? wr[i][i] : top;
  }
  int p = (top > 0) ? msb64(top) : 0;
  double unit = ldexp(1.0, -16);
  for (int i = 0; i < n; i++) {
    for (int j = 0; j <= i; j++) {
      ar[i][j] = (double)sat18(wr[i][j] * ((int64_t)1 << (16 - p))) * unit;
      ai[i][j] = (double)sat18(wi[i][j] * ((int64_t)1 << (16 - p))) * unit;
      ar[j][i] = ar[i][j];
      ai[j][i] = -ai[i][j];
    }
    ar[i][i] += (double)cs->loaded * unit;
    ai[i][i] = 0.0;
  }

  /* Scale of linv against the normalized matrix, split to stay in range */
  double scale = ldexp(1.0, exponent + (cs->scale - (cs->scale & 1)) / 2);
  double odd = (cs->scale & 1) ? sqrt(2.0) : 1.0;
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      lr[i][j] = linv_re[i * MAXN + j] * scale * odd;
      li[i][j] = linv_im[i * MAXN + j] * scale * odd;
    }
  }

  /* T = A linv^H, then linv T */
  static double tr[MAXN][MAXN];
  static double ti[MAXN][MAXN];
  for (int a = 0; a < n; a++) {
    for (int j = 0; j < n; j++) {
      double sr = 0.0;
      double si = 0.0;
      for (int b = 0; b <= j; b++) {
        sr += ar[a][b] * lr[j][b] + ai[a][b] * li[j][b];
        si += ai[a][b] * lr[j][b] - ar[a][b] * li[j][b];
      }
      tr[a][j] = sr;
      ti[a][j] = si;
    }
  }
  double worst = 0.0;
  for (int i = 0; i < n; i++) {
    for (int j = 0; j <= i; j++) {
      double sr = 0.0;
      double si = 0.0;
      for (int a = 0; a <= i; a++) {
        sr += lr[i][a] * tr[a][j] - li[i][a] * ti[a][j];
        si += lr[i][a] * ti[a][j] + li[i][a] * tr[a][j];
      }
      double err = hypot(sr - ((i == j) ? 1.0 : 0.0), si);
      worst = (err > worst) ? err : worst;
    }
  }

  /* Largest diagonal of A times largest diagonal of A^-1 */
  double amax = 0.0;
  double imax = 0.0;
  for (int i = 0; i < n; i++) {
    amax = (ar[i][i] > amax) ? ar[i][i] : amax;
  }
  static double cr[MAXN][MAXN];
  static double ci[MAXN][MAXN];
  memset(cr, 0, sizeof(cr));
  memset(ci, 0, sizeof(ci));
  for (int j = 0; j < n; j++) {
    double sum = ar[j][j];
    for (int k = 0; k < j; k++) {
      sum -= cr[j][k] * cr[j][k] + ci[j][k] * ci[j][k];
    }
    if (sum <= 0.0) {
      *kappa = 1.0e30;
      return worst;
    }
    cr[j][j] = sqrt(sum);
    for (int i = j + 1; i < n; i++) {
      double tr = ar[i][j];
      double ti = ai[i][j];
      for (int k = 0; k < j; k++) {
        tr -= cr[i][k] * cr[j][k] + ci[i][k] * ci[j][k];
        ti -= ci[i][k] * cr[j][k] - cr[i][k] * ci[j][k];
      }
      cr[i][j] = tr / cr[j][j];
      ci[i][j] = ti / cr[j][j];
    }
  }
  /* Rows of C^-1 by forward substitution, their energy is diag(A^-1) of
   * the conjugate order, which bounds the same condition */
  for (int i = 0; i < n; i++) {
    double yr[MAXN];
    double yi[MAXN];
    double energy = 0.0;
    for (int r = 0; r < n; r++) {
      double tr = (r == i) ? 1.0 : 0.0;
      double ti = 0.0;
      for (int k = 0; k < r; k++) {
        tr -= cr[r][k] * yr[k] - ci[r][k] * yi[k];
        ti -= cr[r][k] * yi[k] + ci[r][k] * yr[k];
      }
      yr[r] = tr / cr[r][r];
      yi[r] = ti / cr[r][r];
      energy += yr[r] * yr[r] + yi[r] * yi[r];
    }
    imax = (energy > imax) ? energy : imax;
  }
  *kappa = amax * imax;
  return worst;
}

/* =============================================================================
 * Cases
 * ============================================================================= */

static double saved_error[MAX_CASES];
static double saved_kappa[MAX_CASES];
static int saved_faults[MAX_CASES];

static void finish(cov_case_t *cs)
{
  range_faults = 0;
  first_underflow = -1;
  factor(cs);
}

static void fill_well(cov_case_t *cs)
{
  static matrix_t rr;
  static matrix_t ri;
  int count = 1 + (int)(uniform() * 2);
  interference(cs->n, 1.0, count, 10.0, 0.0, rr, ri);
  quantize(cs, rr, ri, ldexp(1.0, 9 + (int)(uniform() * 6)) + uniform() * 1000.0);
}

/* Strong, partly aligned interferers, milder on each redraw */
static void fill_bad(cov_case_t *cs, int redraw)
{
  static matrix_t rr;
  static matrix_t ri;
  int count = 2 + (int)(uniform() * (cs->n / 8 < 7 ? cs->n / 8 : 7));
  double power = 30.0 - 3.0 * redraw;
  interference(cs->n, 1.0, count, power, 0.5 + 0.45 * uniform(), rr, ri);
  quantize(cs, rr, ri, 32767.0 - uniform() * 16000.0);
}

/* Smallest eigenvalue chosen by the search of add_retry */
static void fill_eigen(cov_case_t *cs, double smallest)
{
  static matrix_t rr;
  static matrix_t ri;
  double lambda[MAXN];
  for (int k = 0; k < cs->n; k++) {
    lambda[k] = 0.2 + 0.8 * uniform();
  }
  lambda[(int)(uniform() * cs->n)] = smallest;
  compose(cs->n, lambda, rr, ri);
  quantize(cs, rr, ri, 8192.0 + uniform() * 24000.0);
}

static void fill_diagonal(cov_case_t *cs)
{
  static matrix_t rr;
  static matrix_t ri;
  memset(rr, 0, sizeof(rr));
  memset(ri, 0, sizeof(ri));
  for (int i = 0; i < cs->n; i++) {
    rr[i][i] = ldexp(1.0 + uniform(), (int)(uniform() * 15));
  }
  quantize(cs, rr, ri, 32767.0);
  /* Any exponent of the field, the words stay */
  cs->exponent_r = (int)(uniform() * 256) - 128;
  cs->word[LANES - 1] = (cs->word[LANES - 1] & 0xffffff00u) | (uint8_t)cs->exponent_r;
}

/* One strong constant-modulus interferer, parts up to full scale and a few
 * words at -2^15 */
static void fill_full(cov_case_t *cs)
{
  static matrix_t rr;
  static matrix_t ri;
  double phase[MAXN];
  for (int i = 0; i < cs->n; i++) {
    phase[i] = 6.283185307179586 * uniform();
  }
  for (int i = 0; i < cs->n; i++) {
    for (int j = 0; j < cs->n; j++) {
      rr[i][j] = 100.0 * cos(phase[i] - phase[j]) + ((i == j) ? 1.0 : 0.0);
      ri[i][j] = (i == j) ? 0.0 : 100.0 * sin(phase[i] - phase[j]);
    }
  }
  quantize(cs, rr, ri, 32767.0);
  for (int t = 0; t < 4; t++) {
    int i = 1 + (int)(uniform() * (cs->n - 1));
    int j = (int)(uniform() * i);
    uint32_t w = cs->word[i * MAXN + j];
    cs->word[i * MAXN + j] = (t & 1) ? ((w & 0xffffu) | 0x80000000u) : ((w & 0xffff0000u) | 0x8000u);
  }
  cs->exponent_r = (int)(uniform() * 256) - 128;
  cs->word[LANES - 1] = (cs->word[LANES - 1] & 0xffffff00u) | (uint8_t)cs->exponent_r;
}

/* Noise with 1, 2 or 4 interferers, each at the given INR */
static void fill_inr(cov_case_t *cs, double inr_db)
{
  static matrix_t rr;
  static matrix_t ri;
  static double gr[4][MAXN];
  static double gi[4][MAXN];
  int count = 1 << (int)(uniform() * 3);
  double power = pow(10.0, inr_db / 10.0);
  for (int k = 0; k < count; k++) {
    for (int r = 0; r < cs->n; r++) {
      gr[k][r] = gauss() * 0.7071067811865476;
      gi[k][r] = gauss() * 0.7071067811865476;
    }
  }
  for (int i = 0; i < cs->n; i++) {
    for (int j = 0; j < cs->n; j++) {
      double sr = (i == j) ? 1.0 : 0.0;
      double si = 0.0;
      for (int k = 0; k < count; k++) {
        sr += power * (gr[k][i] * gr[k][j] + gi[k][i] * gi[k][j]);
        si += power * (gi[k][i] * gr[k][j] - gr[k][i] * gi[k][j]);
      }
      rr[i][j] = sr;
      ri[i][j] = (i == j) ? 0.0 : si;
    }
  }
  quantize(cs, rr, ri, 16384.0 + uniform() * 16000.0);
}

/* R = L L^H with a chain of links rows p_0 < p_1 < .. in which each later
 * row has the small diagonal eps = 4 and leans on the one before by b.
 * Column p_0 of L^-1 then grows by about (b / eps)^links while every pivot
 * stays at 2^-10 of the largest diagonal, above the underflow limit. Any
 * rounding along the chain grows as fast as the column, so L is integer,
 * R = L L^H is stored exactly and e_R + p is even, which makes the pivots
 * of the chain and their roots exact. */
static void fill_chain(cov_case_t *cs, int links)
{
  static matrix_t rr;
  static matrix_t ri;
  static double lr[MAXN][MAXN];
  static double li[MAXN][MAXN];
  int n = cs->n;
  int rows[8];
  memset(lr, 0, sizeof(lr));
  memset(li, 0, sizeof(li));
  for (int i = 0; i < n; i++) {
    lr[i][i] = 90 + (int)(uniform() * 39);
  }
  rows[0] = (int)(uniform() * (n / 2));
  lr[rows[0]][rows[0]] = 128;
  for (int k = 1; k <= links; k++) {
    int room = n - rows[k - 1] - (links - k) - 1;
    rows[k] = rows[k - 1] + 1 + (int)(uniform() * (room < 4 ? room : 4));
  }
  for (int k = 1; k <= links; k++) {
    double re = 100 + (int)(uniform() * 21);
    double im = (int)(uniform() * 41) - 20;
    lr[rows[k]][rows[k]] = 4;
    lr[rows[k]][rows[k - 1]] = (uniform() < 0.5) ? -re : re;
    li[rows[k]][rows[k - 1]] = im;
  }
  for (int i = 0; i < n; i++) {
    for (int j = 0; j <= i; j++) {
      double sr = 0.0;
      double si = 0.0;
      for (int k = 0; k <= j; k++) {
        sr += lr[i][k] * lr[j][k] + li[i][k] * li[j][k];
        si += li[i][k] * lr[j][k] - lr[i][k] * li[j][k];
      }
      rr[i][j] = sr;
      ri[i][j] = (i == j) ? 0.0 : si;
      rr[j][i] = sr;
      ri[j][i] = -ri[i][j];
    }
  }
  quantize(cs, rr, ri, 16384.0);
  cs->exponent_r = 2 * (int)(uniform() * 21) - 20;
  cs->word[LANES - 1] = (cs->word[LANES - 1] & 0xffffff00u) | (uint8_t)cs->exponent_r;
}

/* A covariance of noise and mild interference with one part of the lower
 * triangle at twice the largest diagonal or more, which the normalization
 * must clamp */
static void fill_input(cov_case_t *cs)
{
  static matrix_t rr;
  static matrix_t ri;
  interference(cs->n, 1.0, 1, 6.0, 0.0, rr, ri);
  quantize(cs, rr, ri, 4096.0 + uniform() * 3000.0);
  int64_t top = 1;
  for (int i = 0; i < cs->n; i++) {
    int64_t d = (int16_t)(cs->word[i * MAXN + i] & 0xffffu);
    top = (d > top) ? d : top;
  }
  int64_t part = ((int64_t)2 << msb64(top)) + (int64_t)(uniform() * 4096.0);
  part = (uniform() < 0.5) ? -part : part;
  int i = 1 + (int)(uniform() * (cs->n - 1));
  int j = (int)(uniform() * i);
  uint32_t w = cs->word[i * MAXN + j];
  cs->word[i * MAXN + j] = (uniform() < 0.5) ? ((w & 0xffff0000u) | (uint16_t)part)
                                             : ((w & 0xffffu) | ((uint32_t)(uint16_t)part << 16));
}

static void fill_zero(cov_case_t *cs)
{
  static matrix_t rr;
  static matrix_t ri;
  memset(rr, 0, sizeof(rr));
  memset(ri, 0, sizeof(ri));
  quantize(cs, rr, ri, 1.0);
  cs->exponent_r = (int)(uniform() * 40) - 20;
  cs->word[LANES - 1] = (cs->word[LANES - 1] & 0xffffff00u) | (uint8_t)cs->exponent_r;
}

/* Scan the smallest eigenvalue for a span that finishes with the wanted
 * retries, 3 for a failed span. Every trial of one draw starts from the
 * same random state, so the chosen value rebuilds the same matrix. */
static int add_retry(cov_case_t *cs, int want)
{
  static cov_case_t trial;
  double found[96];
  for (int draw = 0; draw < 4; draw++) {
    uint64_t start = rng_state;
    int count = 0;
    for (int e = -12; e <= 26; e++) {
      for (int sign = -1; sign <= 1; sign += 2) {
        trial.n = cs->n;
        trial.kind = cs->kind;
        trial.load_step = cs->load_step;
        rng_state = start;
        fill_eigen(&trial, sign * ldexp(1.0, -e));
        factor(&trial);
        if ((trial.failed ? 3 : trial.retries) == want) {
          found[count++] = sign * ldexp(1.0, -e);
        }
      }
    }
    if (count > 0) {
      int pick = (int)(uniform() * count);
      rng_state = start;
      fill_eigen(cs, found[pick]);
      return 1;
    }
    uniform();
  }
  return 0;
}

int cov_add(int n, int kind, int load_step)
{
  if (case_total >= MAX_CASES) {
    return -1;
  }
  cov_case_t *cs = &cases[case_total];
  memset(cs, 0, sizeof(*cs));
  cs->n = n;
  cs->kind = kind;
  cs->load_step = load_step;

  switch (kind) {
  case KIND_WELL:
  case KIND_BAD:
    for (int redraw = 0; redraw < 12; redraw++) {
      if (kind == KIND_WELL) {
        fill_well(cs);
      } else {
        fill_bad(cs, redraw);
      }
      finish(cs);
      if (cs->retries == 0 && !cs->failed) {
        break;
      }
    }
    if (cs->retries != 0 || cs->failed) {
      return -1;
    }
    break;
  case KIND_RETRY1:
  case KIND_RETRY2:
  case KIND_FAIL:
    if (!add_retry(cs, kind - KIND_RETRY1 + 1)) {
      return -1;
    }
    finish(cs);
    break;
  case KIND_DIAGONAL:
    fill_diagonal(cs);
    finish(cs);
    break;
  case KIND_FULL:
    fill_full(cs);
    finish(cs);
    break;
  case KIND_INR30:
  case KIND_INR40:
  case KIND_INR50:
    fill_inr(cs, 30.0 + 10.0 * (kind - KIND_INR30));
    finish(cs);
    break;
  case KIND_GROWTH:
  case KIND_CLAMP:
  case KIND_INPUT:
    for (int redraw = 0; redraw < 12; redraw++) {
      if (kind == KIND_INPUT) {
        fill_input(cs);
      } else {
        fill_chain(cs, (kind == KIND_GROWTH) ? 2 : 4);
      }
      finish(cs);
      if (kind == KIND_GROWTH && cs->retries == 0 && !cs->failed && cs->growth >= 256.0) {
        break;
      }
      if (kind == KIND_CLAMP && cs->retries == 0 && cs->saturated) {
        break;
      }
      if (kind == KIND_INPUT && cs->retries < 2 && cs->saturated) {
        break;
      }
    }
    if (kind == KIND_GROWTH ? (cs->retries != 0 || cs->failed || cs->growth < 256.0)
                            : (!cs->saturated || cs->retries >= 2 ||
                               (kind == KIND_CLAMP && cs->retries != 0))) {
      return -1;
    }
    break;
  default:
    fill_zero(cs);
    finish(cs);
    break;
  }

  saved_faults[case_total] = range_faults;
  saved_kappa[case_total] = 0.0;
  saved_error[case_total] =
      cs->failed ? 0.0
                 : whiteness(cs, cs->linv_re, cs->linv_im, cs->linv_exponent, &saved_kappa[case_total]);
  return case_total++;
}

/* Diagonal words of 20,000, e_R = 12 and one off-diagonal word of
 * (32767, -32768) at the given row and column 3, zero elsewhere in the
 * lower triangle. Attempt 0 underflows at that row's step and attempt 1
 * passes, both checked here. */
int cov_add_underflow(int n, int row, int load_step)
{
  static matrix_t rr;
  static matrix_t ri;
  if (case_total >= MAX_CASES || row <= 3 || row >= n) {
    return -1;
  }
  cov_case_t *cs = &cases[case_total];
  memset(cs, 0, sizeof(*cs));
  cs->n = n;
  cs->kind = KIND_UNDERFLOW;
  cs->load_step = load_step;
  memset(rr, 0, sizeof(rr));
  memset(ri, 0, sizeof(ri));
  quantize(cs, rr, ri, 1.0);
  for (int i = 0; i < n; i++) {
    uint32_t w = cs->word[i * MAXN + i];
    cs->word[i * MAXN + i] = (w & 0xffff0000u) | 20000u;
  }
  cs->word[row * MAXN + 3] = pack(32767, -32768);
  cs->exponent_r = 12;
  cs->word[LANES - 1] = (cs->word[LANES - 1] & 0xffffff00u) | (uint8_t)cs->exponent_r;
  finish(cs);
  if (first_underflow != row || cs->retries != 1 || cs->failed) {
    return -1;
  }
  saved_faults[case_total] = range_faults;
  saved_kappa[case_total] = 0.0;
  saved_error[case_total] =
      whiteness(cs, cs->linv_re, cs->linv_im, cs->linv_exponent, &saved_kappa[case_total]);
  return case_total++;
}

void cov_clear(void)
{
  case_total = 0;
}

/* Memory word of row and column, as the beat carries it */
int cov_word(int c, int row, int col)
{
  return (int)cases[c].word[row * MAXN + col];
}

int cov_linv(int c, int row, int col, int imag)
{
  if (row >= cases[c].n || col >= cases[c].n) {
    return 0;
  }
  return imag ? cases[c].linv_im[row * MAXN + col] : cases[c].linv_re[row * MAXN + col];
}

int cov_exponent(int c)
{
  return cases[c].linv_exponent;
}

int cov_retries(int c)
{
  return cases[c].retries;
}

int cov_failed(int c)
{
  return cases[c].failed;
}

int cov_saturated(int c)
{
  return cases[c].saturated;
}

double cov_growth(int c)
{
  return cases[c].growth;
}

int cov_faults(int c)
{
  return saved_faults[c];
}

double cov_error(int c)
{
  return saved_error[c];
}

double cov_kappa(int c)
{
  return saved_kappa[c];
}

/* Words read from the unit, lower triangle only */
void cov_seen(int c, int row, int col, int re, int im)
{
  if (row < cases[c].n && col <= row) {
    cases[c].seen_re[row * MAXN + col] = re;
    cases[c].seen_im[row * MAXN + col] = im;
  }
}

/* Words of a row that the unit returned differently */
int cov_row_mismatches(int c, int row)
{
  int count = 0;
  for (int col = 0; col <= row && col < cases[c].n; col++) {
    count += cases[c].seen_re[row * MAXN + col] != cases[c].linv_re[row * MAXN + col] ||
             cases[c].seen_im[row * MAXN + col] != cases[c].linv_im[row * MAXN + col];
  }
  return count;
}

void cov_seen_exponent(int c, int exponent)
{
  cases[c].seen_exponent = exponent;
}

double cov_seen_error(int c)
{
  double kappa;
  return whiteness(&cases[c], cases[c].seen_re, cases[c].seen_im, cases[c].seen_exponent, &kappa);
}

/* Loose enough for the 18-bit words of L^-1 at any condition, tight enough
 * to catch a wrong shift or sign */
double cov_error_limit(int c)
{
  return 1.0 / 32.0 + saved_kappa[c] / 1024.0;
}

#ifdef __cplusplus
}
#endif

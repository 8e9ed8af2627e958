/* =============================================================================
 * chol_check.c
 * Cholesky unit checker and matrix generator
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/mtn_lut.h"
#include "../common/unit_check.h"

#define DIM 16

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Fixed-point helpers
 * ============================================================================= */

static int64_t shift_round(int64_t x, int s)
{
  if (s > 0) {
    int64_t v = x + ((int64_t)1 << (s - 1));
    return (v >= 0) ? (v >> s) : -((-v + ((int64_t)1 << s) - 1) >> s);
  }
  if (s == 0) {
    return x;
  }
  return x * ((int64_t)1 << -s);
}

/* =============================================================================
 * Bit-true factorization
 * ============================================================================= */

void chol_ref(const int *a_re, const int *a_im, int m, int load_step,
              int *l_re, int *l_im, int *rinv_mant, int *rinv_exp,
              int *retries, int *failed)
{
  int64_t lr[DIM][DIM];
  int64_t li[DIM][DIM];
  int64_t rm[DIM];
  int64_t re[DIM];

  for (int r = 0; r <= 2; r++) {
    int64_t d = (r == 0) ? 0 : (int64_t)load_step << (4 * r);
    int ok = 1;
    memset(lr, 0, sizeof(lr));
    memset(li, 0, sizeof(li));
    memset(rm, 0, sizeof(rm));
    memset(re, 0, sizeof(re));

    for (int j = 0; j < m && ok; j++) {
      int64_t s = ((int64_t)a_re[j * DIM + j] + d) * 65536;
      for (int k = 0; k < j; k++) {
        s -= lr[j][k] * lr[j][k] + li[j][k] * li[j][k];
      }
      if (s <= ((int64_t)1 << 20)) {
        ok = 0;
        break;
      }

      int p = msb64(s);
      int sh = (p - 16) / 2;
      int64_t y = s >> (2 * sh);
      int idx = (int)(y >> 9) - 128;
      int64_t r0 = mtn_rsqrt_seed[idx];
      int64_t s0 = mtn_sqrt_seed[idx];

      int64_t t1 = shift_round(r0 * r0, 17);
      int64_t t2 = shift_round(y * t1, 16);
      int64_t e = clamp64(131072 - t2, -131072, 131071);
      int64_t rr = clamp64(r0 + shift_round(r0 * e, 18), 0, 262143);

      int64_t u = shift_round(s0 * s0, 16);
      int64_t dd = clamp64(y - u, -131072, 131071);
      int64_t ss = clamp64(s0 + shift_round(r0 * dd, 18), 0, 262143);

      int64_t ljj = shift_round(ss, 8 - sh);
      if (ljj > 131071) {
        ljj = 131071;
      }
      lr[j][j] = ljj;
      li[j][j] = 0;
      rm[j] = rr;
      re[j] = 8 - sh;

      for (int i = j + 1; i < m; i++) {
        int64_t cr = (int64_t)a_re[i * DIM + j] * 65536;
        int64_t ci = (int64_t)a_im[i * DIM + j] * 65536;
        for (int k = 0; k < j; k++) {
          cr -= lr[i][k] * lr[j][k] + li[i][k] * li[j][k];
          ci -= li[i][k] * lr[j][k] - lr[i][k] * li[j][k];
        }
        int64_t mr = sat18(shift_round(cr, 9 + sh));
        int64_t mi = sat18(shift_round(ci, 9 + sh));
        lr[i][j] = sat18(shift_round(mr * rr, 16));
        li[i][j] = sat18(shift_round(mi * rr, 16));
      }
    }

    if (ok) {
      for (int i = 0; i < DIM * DIM; i++) {
        l_re[i] = (int)lr[i / DIM][i % DIM];
        l_im[i] = (int)li[i / DIM][i % DIM];
      }
      for (int i = 0; i < DIM; i++) {
        rinv_mant[i] = (int)rm[i];
        rinv_exp[i] = (int)re[i];
      }
      *retries = r;
      *failed = 0;
      return;
    }
  }

  memset(l_re, 0, sizeof(int) * DIM * DIM);
  memset(l_im, 0, sizeof(int) * DIM * DIM);
  memset(rinv_mant, 0, sizeof(int) * DIM);
  memset(rinv_exp, 0, sizeof(int) * DIM);
  *retries = 2;
  *failed = 1;
}

/* =============================================================================
 * Double-precision checks
 * ============================================================================= */

/* Largest |(L L^H - a_hat - delta I)_ij| over the leading block */
double chol_backward_error(const int *a_re, const int *a_im, int m, int load_step,
                           int retries, const int *l_re, const int *l_im)
{
  double delta = (retries == 0) ? 0.0 : (double)load_step / 65536.0 * pow(16.0, retries);
  double worst = 0.0;
  for (int i = 0; i < m; i++) {
    for (int j = 0; j <= i; j++) {
      double sr = 0.0;
      double si = 0.0;
      for (int k = 0; k <= j; k++) {
        double ar = l_re[i * DIM + k] / 65536.0;
        double ai = l_im[i * DIM + k] / 65536.0;
        double br = l_re[j * DIM + k] / 65536.0;
        double bi = l_im[j * DIM + k] / 65536.0;
        sr += ar * br + ai * bi;
        si += ai * br - ar * bi;
      }
      double tr = a_re[i * DIM + j] / 65536.0 + ((i == j) ? delta : 0.0);
      double ti = (i == j) ? 0.0 : a_im[i * DIM + j] / 65536.0;
      double err = hypot(sr - tr, si - ti);
      if (err > worst) {
        worst = err;
      }
    }
  }
  return worst;
}

/* Largest |l - l_double| and |rinv * l_jj - 1| against a double factorization */
double chol_forward_error(const int *a_re, const int *a_im, int m, int load_step,
                          int retries, const int *l_re, const int *l_im,
                          const int *rinv_mant, const int *rinv_exp)
{
  double dr[DIM][DIM];
  double di[DIM][DIM];
  double delta = (retries == 0) ? 0.0 : (double)load_step / 65536.0 * pow(16.0, retries);
  double worst = 0.0;

  memset(dr, 0, sizeof(dr));
  memset(di, 0, sizeof(di));
  for (int j = 0; j < m; j++) {
    double s = a_re[j * DIM + j] / 65536.0 + delta;
    for (int k = 0; k < j; k++) {
      s -= dr[j][k] * dr[j][k] + di[j][k] * di[j][k];
    }
    if (s <= 0.0) {
      return 1.0e9;
    }
    dr[j][j] = sqrt(s);
    for (int i = j + 1; i < m; i++) {
      double cr = a_re[i * DIM + j] / 65536.0;
      double ci = a_im[i * DIM + j] / 65536.0;
      for (int k = 0; k < j; k++) {
        cr -= dr[i][k] * dr[j][k] + di[i][k] * di[j][k];
        ci -= di[i][k] * dr[j][k] - dr[i][k] * di[j][k];
      }
      dr[i][j] = cr / dr[j][j];
      di[i][j] = ci / dr[j][j];
    }
  }

  for (int i = 0; i < m; i++) {
    for (int j = 0; j <= i; j++) {
      double err = hypot(l_re[i * DIM + j] / 65536.0 - dr[i][j],
                         l_im[i * DIM + j] / 65536.0 - di[i][j]);
      if (err > worst) {
        worst = err;
      }
    }
    double rinv = rinv_mant[i] * pow(2.0, rinv_exp[i] - 17);
    double rel = fabs(rinv * dr[i][i] - 1.0);
    if (rel > worst) {
      worst = rel;
    }
  }
  return worst;
}

/* =============================================================================
 * Matrix generator
 * ============================================================================= */

int chol_rand(int bound)
{
  return (int)(uniform() * bound);
}

void chol_seed(int seed)
{
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(unsigned)seed * 0x100000001b3ull);
  for (int i = 0; i < 8; i++) {
    uniform();
  }
}

/* A = H^H H + noise N I over an N x M i.i.d. channel, normalized as the Gram
 * array output. collinear makes layer 1 a multiple of layer 0, zero_col
 * zeroes that layer. */
void chol_gen(int m, int n, double noise, int collinear, int zero_col,
              int *a_re, int *a_im)
{
  double hr[64][DIM];
  double hi[64][DIM];
  double ar[DIM][DIM];
  double ai[DIM][DIM];
  double top = 0.0;

  for (int r = 0; r < n; r++) {
    for (int c = 0; c < m; c++) {
      hr[r][c] = gauss() * 0.7071067811865476;
      hi[r][c] = gauss() * 0.7071067811865476;
    }
    if (collinear && m > 1) {
      hr[r][1] = 0.5 * hr[r][0] - 0.25 * hi[r][0];
      hi[r][1] = 0.5 * hi[r][0] + 0.25 * hr[r][0];
    }
    if (zero_col >= 0 && zero_col < m) {
      hr[r][zero_col] = 0.0;
      hi[r][zero_col] = 0.0;
    }
  }
  for (int i = 0; i < m; i++) {
    for (int j = 0; j < m; j++) {
      double sr = 0.0;
      double si = 0.0;
      for (int r = 0; r < n; r++) {
        sr += hr[r][i] * hr[r][j] + hi[r][i] * hi[r][j];
        si += hr[r][i] * hi[r][j] - hi[r][i] * hr[r][j];
      }
      ar[i][j] = sr + ((i == j) ? noise * n : 0.0);
      ai[i][j] = si;
    }
    if (ar[i][i] > top) {
      top = ar[i][i];
    }
  }

  memset(a_re, 0, sizeof(int) * DIM * DIM);
  memset(a_im, 0, sizeof(int) * DIM * DIM);
  if (top <= 0.0) {
    return;
  }
  int e = (int)floor(log2(top));
  double scale = ldexp(1.0, 16 - e);
  for (int i = 0; i < m; i++) {
    for (int j = 0; j < m; j++) {
      a_re[i * DIM + j] = (int)sat18((int64_t)floor(ar[i][j] * scale + 0.5));
      a_im[i * DIM + j] = (i == j) ? 0 : (int)sat18((int64_t)floor(ai[i][j] * scale + 0.5));
    }
  }
}

/* =============================================================================
 * Case store
 * ============================================================================= */

#define MAX_CASES 64

static int case_total;
static int case_m[MAX_CASES];
static int case_load[MAX_CASES];
static int case_a_re[MAX_CASES][DIM * DIM];
static int case_a_im[MAX_CASES][DIM * DIM];
static int case_l_re[MAX_CASES][DIM * DIM];
static int case_l_im[MAX_CASES][DIM * DIM];
static int case_rinv_mant[MAX_CASES][DIM];
static int case_rinv_exp[MAX_CASES][DIM];
static int case_retries[MAX_CASES];
static int case_failed[MAX_CASES];

void chol_clear_cases(void)
{
  case_total = 0;
}

static int finish_case(int m, int load_step)
{
  int c = case_total++;
  case_m[c] = m;
  case_load[c] = load_step;
  chol_ref(case_a_re[c], case_a_im[c], m, load_step, case_l_re[c], case_l_im[c],
           case_rinv_mant[c], case_rinv_exp[c], &case_retries[c], &case_failed[c]);
  return c;
}

int chol_add_random(int m, int n, double noise, int collinear, int zero_col, int load_step)
{
  if (case_total >= MAX_CASES) {
    return -1;
  }
  chol_gen(m, n, noise, collinear, zero_col, case_a_re[case_total], case_a_im[case_total]);
  return finish_case(m, load_step);
}

/* Diagonal matrix with one chosen pivot and the others at 1.0 */
int chol_add_diagonal(int m, int row, int value, int load_step)
{
  if (case_total >= MAX_CASES) {
    return -1;
  }
  memset(case_a_re[case_total], 0, sizeof(case_a_re[0]));
  memset(case_a_im[case_total], 0, sizeof(case_a_im[0]));
  for (int d = 0; d < m; d++) {
    case_a_re[case_total][d * DIM + d] = (d == row) ? value : 65536;
  }
  return finish_case(m, load_step);
}

int chol_a(int c, int r, int k, int imag)
{
  return imag ? case_a_im[c][r * DIM + k] : case_a_re[c][r * DIM + k];
}

int chol_l(int c, int r, int k, int imag)
{
  return imag ? case_l_im[c][r * DIM + k] : case_l_re[c][r * DIM + k];
}

int chol_rinv_mant(int c, int r)
{
  return case_rinv_mant[c][r];
}

int chol_rinv_exp(int c, int r)
{
  return case_rinv_exp[c][r];
}

int chol_retries(int c)
{
  return case_retries[c];
}

int chol_failed(int c)
{
  return case_failed[c];
}

double chol_backward(int c)
{
  return chol_backward_error(case_a_re[c], case_a_im[c], case_m[c], case_load[c],
                             case_retries[c], case_l_re[c], case_l_im[c]);
}

double chol_forward(int c)
{
  return chol_forward_error(case_a_re[c], case_a_im[c], case_m[c], case_load[c],
                            case_retries[c], case_l_re[c], case_l_im[c],
                            case_rinv_mant[c], case_rinv_exp[c]);
}

#ifdef __cplusplus
}
#endif

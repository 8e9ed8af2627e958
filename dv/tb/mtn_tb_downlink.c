/* =============================================================================
 * mtn_tb_downlink.c
 * Downlink leakage and power from the written antenna samples
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../model/mtn_model.h"
#include "../model/mtn_model_ext.h"

#define MAX_N 64
#define MAX_M 16
#define MAX_RES (12 * 14)

/* Geometry words passed from the testbench */
enum {
  GEO_N,
  GEO_M,
  GEO_S,
  GEO_K,
  GEO_T,
  GEO_ESTIMATE_BASE,
  GEO_GROUP_STRIDE,
  GEO_SAMPLE_BASE,
  GEO_SAMPLE_STRIDE,
  GEO_OUTPUT_BASE,
  GEO_OUTPUT_STRIDE,
  GEO_POWER_TARGET,
  GEO_WORDS
};

/* Layer symbols are Q2.14 */
#define SYMBOL_ONE 16384.0

/* Ratios beyond this are reported at it */
#define RATIO_CAP_DB 200.0

/* Complex arithmetic of our own, since the file is also built as C++ */
typedef struct {
  double re;
  double im;
} cplx_t;

static const cplx_t zero = {0.0, 0.0};

static cplx_t cadd(cplx_t a, cplx_t b)
{
  cplx_t r = {a.re + b.re, a.im + b.im};
  return r;
}

static cplx_t csub(cplx_t a, cplx_t b)
{
  cplx_t r = {a.re - b.re, a.im - b.im};
  return r;
}

static cplx_t cmul(cplx_t a, cplx_t b)
{
  cplx_t r = {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
  return r;
}

/* a times the conjugate of b */
static cplx_t cmulc(cplx_t a, cplx_t b)
{
  cplx_t r = {a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im};
  return r;
}

static cplx_t cdiv(cplx_t a, cplx_t b)
{
  double d = b.re * b.re + b.im * b.im;
  cplx_t r = {(a.re * b.re + a.im * b.im) / d, (a.im * b.re - a.re * b.im) / d};
  return r;
}

static double cnorm(cplx_t a)
{
  return a.re * a.re + a.im * a.im;
}

static cplx_t word_value(uint32_t addr, double scale)
{
  uint32_t word = mtn_mem_read_word(addr);
  cplx_t r = {(double)(int16_t)(word & 0xFFFFu) / scale, (double)(int16_t)(word >> 16) / scale};
  return r;
}

/* Solves a x = b for nrhs right-hand sides by Gaussian elimination with
 * partial pivoting. a is n x n, b is n x nrhs, both row major and
 * overwritten. Returns 0, or -1 for a singular system. */
static int solve(int n, int nrhs, cplx_t a[MAX_M][MAX_M], cplx_t b[MAX_M][MAX_N])
{
  int row, col, pivot, j;

  for (col = 0; col < n; col++) {
    pivot = col;
    for (row = col + 1; row < n; row++)
      if (cnorm(a[row][col]) > cnorm(a[pivot][col]))
        pivot = row;
    if (cnorm(a[pivot][col]) < 1e-24)
      return -1;
    if (pivot != col) {
      cplx_t swap;
      for (j = 0; j < n; j++) {
        swap = a[col][j];
        a[col][j] = a[pivot][j];
        a[pivot][j] = swap;
      }
      for (j = 0; j < nrhs; j++) {
        swap = b[col][j];
        b[col][j] = b[pivot][j];
        b[pivot][j] = swap;
      }
    }
    for (row = 0; row < n; row++) {
      cplx_t factor;
      if (row == col)
        continue;
      factor = cdiv(a[row][col], a[col][col]);
      for (j = col; j < n; j++)
        a[row][j] = csub(a[row][j], cmul(factor, a[col][j]));
      for (j = 0; j < nrhs; j++)
        b[row][j] = csub(b[row][j], cmul(factor, b[col][j]));
    }
  }
  for (row = 0; row < n; row++)
    for (j = 0; j < nrhs; j++)
      b[row][j] = cdiv(b[row][j], a[row][row]);
  return 0;
}

/* ---------------------------------------------------------------------------
 * Leakage and power of every group
 *
 * The precoder of a group, scale included, is fitted by least squares to
 * the written antenna samples X (N x R) and the known layer symbols S
 * (M x R) over the group's REs: P = X S^H (S S^H)^-1. The users see the
 * layers through H^T P, whose off-diagonal energy in each row is that
 * user's leakage. The power is ||P||_F^2 for unit-energy symbols against
 * the power target. Groups whose samples are all zero are skipped and
 * counted, as are groups with fewer REs than layers.
 * ------------------------------------------------------------------------- */

#ifdef __cplusplus
extern "C" {
#endif
int mtn_tb_downlink_quality(const uint32_t geometry[GEO_WORDS], int *leakage_centi_db,
                            int *power_centi_db, int *residual_centi_db, int *skipped);
#ifdef __cplusplus
}
#endif

int mtn_tb_downlink_quality(const uint32_t geometry[GEO_WORDS], int *leakage_centi_db,
                            int *power_centi_db, int *residual_centi_db, int *skipped)
{
  static cplx_t h[MAX_N][MAX_M];
  static cplx_t s[MAX_M][MAX_RES];
  static cplx_t x[MAX_N][MAX_RES];
  static cplx_t gram[MAX_M][MAX_M];
  static cplx_t rhs[MAX_M][MAX_N];
  int n_count = (int)geometry[GEO_N];
  int m_count = (int)geometry[GEO_M];
  int size = (int)geometry[GEO_S];
  int count = (int)geometry[GEO_K];
  int symbols = (int)geometry[GEO_T];
  double target = (double)geometry[GEO_POWER_TARGET];
  double worst_leakage = RATIO_CAP_DB;
  double worst_power = 0.0;
  double worst_residual = -RATIO_CAP_DB;
  int groups = (count + size - 1) / size;
  int measured = 0;
  int g, n, m, j, t, k;

  *skipped = 0;
  if (n_count < 1 || n_count > MAX_N || m_count < 1 || m_count > MAX_M || size < 1 ||
      size * symbols > MAX_RES || target <= 0.0)
    return -1;

  for (g = 0; g < groups; g++) {
    int first = g * size;
    int last = first + size < count ? first + size : count;
    int res = 0;
    double energy = 0.0;
    double error = 0.0;
    double power = 0.0;

    /* Channel, layer symbols and antenna samples of the group */
    for (n = 0; n < n_count; n++)
      for (m = 0; m < m_count; m++)
        h[n][m] = word_value(geometry[GEO_ESTIMATE_BASE] + (uint32_t)g * geometry[GEO_GROUP_STRIDE] +
                             64u * (uint32_t)n + 4u * (uint32_t)m, 1.0);
    for (t = 0; t < symbols; t++)
      for (k = first; k < last; k++, res++) {
        for (m = 0; m < m_count; m++)
          s[m][res] = word_value(geometry[GEO_SAMPLE_BASE] + (uint32_t)t * geometry[GEO_SAMPLE_STRIDE] +
                                 64u * (uint32_t)k + 4u * (uint32_t)m, SYMBOL_ONE);
        for (n = 0; n < n_count; n++) {
          x[n][res] = word_value(geometry[GEO_OUTPUT_BASE] + (uint32_t)t * geometry[GEO_OUTPUT_STRIDE] +
                                 4u * (uint32_t)(k * n_count + n), 1.0);
          energy += cnorm(x[n][res]);
        }
      }
    if (res < m_count || energy == 0.0) {
      (*skipped)++;
      continue;
    }

    /* Least squares: (S S^H) P^H = S X^H */
    for (m = 0; m < m_count; m++) {
      for (j = 0; j < m_count; j++) {
        gram[m][j] = zero;
        for (k = 0; k < res; k++)
          gram[m][j] = cadd(gram[m][j], cmulc(s[m][k], s[j][k]));
      }
      for (n = 0; n < n_count; n++) {
        rhs[m][n] = zero;
        for (k = 0; k < res; k++)
          rhs[m][n] = cadd(rhs[m][n], cmulc(s[m][k], x[n][k]));
      }
    }
    if (solve(m_count, n_count, gram, rhs) < 0) {
      (*skipped)++;
      continue;
    }
    /* The precoder is P[n][m] = conj(rhs[m][n]) */

    /* Fit residual */
    for (k = 0; k < res; k++)
      for (n = 0; n < n_count; n++) {
        cplx_t fit = zero;
        for (m = 0; m < m_count; m++)
          fit = cadd(fit, cmulc(s[m][k], rhs[m][n]));
        error += cnorm(csub(x[n][k], fit));
      }

    /* Leakage at each user through H^T P */
    for (m = 0; m < m_count; m++) {
      double signal = 0.0;
      double leakage = 0.0;
      for (j = 0; j < m_count; j++) {
        cplx_t gain = zero;
        for (n = 0; n < n_count; n++)
          gain = cadd(gain, cmulc(h[n][m], rhs[j][n]));
        if (j == m)
          signal = cnorm(gain);
        else
          leakage += cnorm(gain);
      }
      if (signal > 0.0 && leakage > 0.0 && 10.0 * log10(signal / leakage) < worst_leakage)
        worst_leakage = 10.0 * log10(signal / leakage);
      if (signal == 0.0)
        worst_leakage = -RATIO_CAP_DB;
    }

    /* Power of the scaled precoder for unit-energy symbols */
    for (m = 0; m < m_count; m++)
      for (n = 0; n < n_count; n++)
        power += cnorm(rhs[m][n]);
    if (fabs(10.0 * log10(power / target)) > fabs(worst_power))
      worst_power = 10.0 * log10(power / target);
    if (error > 0.0 && 10.0 * log10(error / energy) > worst_residual)
      worst_residual = 10.0 * log10(error / energy);
    measured++;
  }

  *leakage_centi_db = (int)lround(100.0 * worst_leakage);
  *power_centi_db = (int)lround(100.0 * worst_power);
  *residual_centi_db = (int)lround(100.0 * worst_residual);
  return measured;
}

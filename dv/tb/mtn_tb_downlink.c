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
 * Least-squares precoder of one group
 *
 * The precoder of a group, scale included, is fitted by least squares to
 * the written antenna samples X (N x R) and the known layer symbols S
 * (M x R) over the group's REs: P = X S^H (S S^H)^-1.
 * ------------------------------------------------------------------------- */

typedef struct {
  cplx_t h[MAX_N][MAX_M];
  cplx_t s[MAX_M][MAX_RES];
  cplx_t x[MAX_N][MAX_RES];
  cplx_t rhs[MAX_M][MAX_N]; /* P[n][m] = conj(rhs[m][n]) after the fit */
  int    zero_column[MAX_M];
  int    res;
  double energy;
  double error;
} fit_t;

static int geometry_ok(const uint32_t geometry[GEO_WORDS])
{
  int n_count = (int)geometry[GEO_N];
  int m_count = (int)geometry[GEO_M];
  int size = (int)geometry[GEO_S];

  return n_count >= 1 && n_count <= MAX_N && m_count >= 1 && m_count <= MAX_M && size >= 1 &&
         size * (int)geometry[GEO_T] <= MAX_RES;
}

/* Returns 0, or -1 when the group's samples are all zero, it has fewer REs
 * than layers or its symbols are singular */
static int fit_group(const uint32_t geometry[GEO_WORDS], int g, fit_t *fit)
{
  static cplx_t gram[MAX_M][MAX_M];
  int n_count = (int)geometry[GEO_N];
  int m_count = (int)geometry[GEO_M];
  int size = (int)geometry[GEO_S];
  int count = (int)geometry[GEO_K];
  int symbols = (int)geometry[GEO_T];
  int first = g * size;
  int last = first + size < count ? first + size : count;
  int n, m, j, t, k;

  fit->res = 0;
  fit->energy = 0.0;
  fit->error = 0.0;

  /* Channel, layer symbols and antenna samples of the group */
  for (m = 0; m < m_count; m++)
    fit->zero_column[m] = 1;
  for (n = 0; n < n_count; n++)
    for (m = 0; m < m_count; m++) {
      fit->h[n][m] = word_value(geometry[GEO_ESTIMATE_BASE] + (uint32_t)g * geometry[GEO_GROUP_STRIDE] +
                                64u * (uint32_t)n + 4u * (uint32_t)m, 1.0);
      if (cnorm(fit->h[n][m]) != 0.0)
        fit->zero_column[m] = 0;
    }
  for (t = 0; t < symbols; t++)
    for (k = first; k < last; k++, fit->res++) {
      for (m = 0; m < m_count; m++)
        fit->s[m][fit->res] = word_value(geometry[GEO_SAMPLE_BASE] + (uint32_t)t * geometry[GEO_SAMPLE_STRIDE] +
                                         64u * (uint32_t)k + 4u * (uint32_t)m, SYMBOL_ONE);
      for (n = 0; n < n_count; n++) {
        fit->x[n][fit->res] = word_value(geometry[GEO_OUTPUT_BASE] + (uint32_t)t * geometry[GEO_OUTPUT_STRIDE] +
                                         4u * (uint32_t)(k * n_count + n), 1.0);
        fit->energy += cnorm(fit->x[n][fit->res]);
      }
    }
  if (fit->res < m_count || fit->energy == 0.0)
    return -1;

  /* Least squares: (S S^H) P^H = S X^H */
  for (m = 0; m < m_count; m++) {
    for (j = 0; j < m_count; j++) {
      gram[m][j] = zero;
      for (k = 0; k < fit->res; k++)
        gram[m][j] = cadd(gram[m][j], cmulc(fit->s[m][k], fit->s[j][k]));
    }
    for (n = 0; n < n_count; n++) {
      fit->rhs[m][n] = zero;
      for (k = 0; k < fit->res; k++)
        fit->rhs[m][n] = cadd(fit->rhs[m][n], cmulc(fit->s[m][k], fit->x[n][k]));
    }
  }
  if (solve(m_count, n_count, gram, fit->rhs) < 0)
    return -1;

  /* Fit residual */
  for (k = 0; k < fit->res; k++)
    for (n = 0; n < n_count; n++) {
      cplx_t value = zero;
      for (m = 0; m < m_count; m++)
        value = cadd(value, cmulc(fit->s[m][k], fit->rhs[m][n]));
      fit->error += cnorm(csub(fit->x[n][k], value));
    }
  return 0;
}

/* ---------------------------------------------------------------------------
 * Leakage and power of every group
 *
 * The users see the layers through H^T P, whose off-diagonal energy in
 * each row is that user's leakage. A user whose channel column is all zero
 * receives nothing and is left out. The power is ||P||_F^2 for unit-energy
 * symbols against the power target. Groups whose samples are all zero are
 * skipped and counted, as are groups with fewer REs than layers.
 * ------------------------------------------------------------------------- */

#ifdef __cplusplus
extern "C" {
#endif
int mtn_tb_downlink_quality(const uint32_t geometry[GEO_WORDS], int *leakage_centi_db,
                            int *power_centi_db, int *residual_centi_db, int *skipped);
int mtn_tb_downlink_layer_power(const uint32_t geometry[GEO_WORDS], int group, double power[MAX_M]);
#ifdef __cplusplus
}
#endif

int mtn_tb_downlink_quality(const uint32_t geometry[GEO_WORDS], int *leakage_centi_db,
                            int *power_centi_db, int *residual_centi_db, int *skipped)
{
  static fit_t fit;
  int n_count = (int)geometry[GEO_N];
  int m_count = (int)geometry[GEO_M];
  int size = (int)geometry[GEO_S];
  int count = (int)geometry[GEO_K];
  double target = (double)geometry[GEO_POWER_TARGET];
  double worst_leakage = RATIO_CAP_DB;
  double worst_power = 0.0;
  double worst_residual = -RATIO_CAP_DB;
  int groups;
  int measured = 0;
  int g, n, m, j;

  *skipped = 0;
  if (!geometry_ok(geometry) || target <= 0.0)
    return -1;
  groups = (count + size - 1) / size;

  for (g = 0; g < groups; g++) {
    double power = 0.0;

    if (fit_group(geometry, g, &fit) < 0) {
      (*skipped)++;
      continue;
    }

    /* Leakage at each user through H^T P */
    for (m = 0; m < m_count; m++) {
      double signal = 0.0;
      double leakage = 0.0;

      if (fit.zero_column[m])
        continue;
      for (j = 0; j < m_count; j++) {
        cplx_t gain = zero;
        for (n = 0; n < n_count; n++)
          gain = cadd(gain, cmulc(fit.h[n][m], fit.rhs[j][n]));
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
        power += cnorm(fit.rhs[m][n]);
    if (fabs(10.0 * log10(power / target)) > fabs(worst_power))
      worst_power = 10.0 * log10(power / target);
    if (fit.error > 0.0 && 10.0 * log10(fit.error / fit.energy) > worst_residual)
      worst_residual = 10.0 * log10(fit.error / fit.energy);
    measured++;
  }

  *leakage_centi_db = (int)lround(100.0 * worst_leakage);
  *power_centi_db = (int)lround(100.0 * worst_power);
  *residual_centi_db = (int)lround(100.0 * worst_residual);
  return measured;
}

/* Power of each layer's fitted precoder column in one group, for unit-energy
 * symbols. Returns 0, or -1 when the group cannot be fitted. */
int mtn_tb_downlink_layer_power(const uint32_t geometry[GEO_WORDS], int group, double power[MAX_M])
{
  static fit_t fit;
  int n, m;

  for (m = 0; m < MAX_M; m++)
    power[m] = 0.0;
  if (!geometry_ok(geometry) || fit_group(geometry, group, &fit) < 0)
    return -1;
  for (m = 0; m < (int)geometry[GEO_M]; m++)
    for (n = 0; n < (int)geometry[GEO_N]; n++)
      power[m] += cnorm(fit.rhs[m][n]);
  return 0;
}

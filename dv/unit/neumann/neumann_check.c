/* =============================================================================
 * neumann_check.c
 * Monitor and Neumann unit checker and group generator
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/mtn_lut.h"

#define DIM 16
#define MAX_CASES 64
#define MAX_ANT 64

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Fixed-point helpers
 * ============================================================================= */

/* rnd(x, s) with an arithmetic shift, a left shift for s <= 0 */
static int64_t rnd(int64_t x, int s)
{
  if (s > 0) {
    int64_t v = x + ((int64_t)1 << (s - 1));
    return (v >= 0) ? (v >> s) : -((-v + ((int64_t)1 << s) - 1) >> s);
  }
  return x * ((int64_t)1 << -s);
}

static int64_t clamp64(int64_t x, int64_t lo, int64_t hi)
{
  return (x < lo) ? lo : ((x > hi) ? hi : x);
}

/* Gram array saturation, and the symmetric one of the former */
static int64_t sat18g(int64_t x) { return clamp64(x, -131072, 131071); }
static int64_t sat18(int64_t x) { return clamp64(x, -131071, 131071); }

static int msb64(int64_t x)
{
  int p = 0;
  while (p < 62 && (x >> (p + 1)) != 0) {
    p++;
  }
  return p;
}

static int bitlen64(int64_t x)
{
  if (x <= 0) {
    return 0;
  }
  return msb64(x) + 1;
}

static int64_t mag(int64_t v) { return (v >= 0) ? v : -v - 1; }

/* Floating values of the SINR and Demapper Arithmetic, section 2 */
typedef struct {
  int64_t m;
  int e;
} flt_t;

static flt_t nrm(uint64_t x)
{
  flt_t f = {0, 0};
  if (x == 0) {
    return f;
  }
  int p = msb64((int64_t)x);
  f.m = (p >= 17) ? (int64_t)(x >> (p - 17)) : (int64_t)(x << (17 - p));
  f.e = p - 17;
  return f;
}

static flt_t flt_mul(flt_t a, flt_t b)
{
  flt_t f = {0, 0};
  if (a.m == 0 || b.m == 0) {
    return f;
  }
  f = nrm((uint64_t)(a.m * b.m));
  f.e += a.e + b.e;
  return f;
}

/* Reciprocal of the SINR and Demapper Arithmetic, section 3 */
static int64_t recip(int64_t xm)
{
  int64_t y0 = mtn_recip_seed[(xm >> 9) - 256];
  int64_t t = rnd(xm * y0, 17);
  int64_t d = (262144 - t) & 262143;
  return rnd(y0 * d, 17) & 262143;
}

/* =============================================================================
 * Random numbers
 * ============================================================================= */

static uint64_t rng_state = 1;

static uint64_t rng_next(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

void nm_seed(int seed)
{
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(unsigned)seed * 0x100000001b3ull);
  for (int i = 0; i < 8; i++) {
    rng_next();
  }
}

int nm_rand(int bound)
{
  return (bound <= 0) ? 0 : (int)(rng_next() % (uint64_t)bound);
}

static double rng_gauss(void)
{
  double u1 = ((double)(rng_next() >> 11) + 0.5) / 9007199254740992.0;
  double u2 = ((double)(rng_next() >> 11) + 0.5) / 9007199254740992.0;
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* =============================================================================
 * Cases
 * ============================================================================= */

typedef struct {
  int m;
  int n;
  int a_re[DIM][DIM], a_im[DIM][DIM];
  int g_re[DIM][DIM], g_im[DIM][DIM];
  int ea;
  int eg;
  /* monitor */
  int phi;
  int divergent;
  int fallback;
  int neumann;
  int terms;
  /* Neumann unit */
  int failed;
  int erased[DIM];
  int y_re[DIM][DIM], y_im[DIM][DIM];
  int k_re[DIM][DIM], k_im[DIM][DIM];
  int c[DIM];
  int w_exp[DIM];
  int shift[DIM];
  /* whitened group, its noise level and its noise term */
  int irc;
  uint32_t noise_w;
  int noise_mant[DIM];
  int noise_exp[DIM];
} nm_case_t;

static nm_case_t cases[MAX_CASES];
static int case_count;

/* Job settings */
static int job_mode;
static int job_terms;
static int job_fallback;
static int job_tau;
static int job_level;
static int job_es;
static int job_noise;
static int job_antenna_code;

/* Cases added while set are whitened, with this noise level in place of the
 * template's */
static int irc_cases;
static int irc_noise;

void nm_set_irc(int on, int noise_w)
{
  irc_cases = on;
  irc_noise = noise_w;
}

void nm_clear_cases(void) { case_count = 0; }

void nm_set_job(int mode, int terms, int fallback, int tau, int level, int es, int noise,
                int antenna_code)
{
  job_mode = mode;
  job_terms = terms;
  job_fallback = fallback;
  job_tau = tau;
  job_level = level;
  job_es = es;
  job_noise = noise;
  job_antenna_code = antenna_code;
}

int nm_bound_ok(int m)
{
  uint64_t bound = mtn_neumann_bound[16 * job_antenna_code + m - 1];
  return bound <= (uint64_t)job_tau * (uint64_t)job_level;
}

/* =============================================================================
 * Gram array (Gram Array Arithmetic, sections 3 to 5)
 * ============================================================================= */

static void gram(nm_case_t *cs, int h_re[MAX_ANT][DIM], int h_im[MAX_ANT][DIM])
{
  int64_t gr[DIM][DIM], gi[DIM][DIM];
  int64_t dg = 0;
  int64_t dx;
  int64_t noise = cs->irc ? (int64_t)cs->noise_w : (int64_t)job_noise;
  for (int i = 0; i < DIM; i++) {
    for (int j = 0; j < DIM; j++) {
      int64_t sr = 0, si = 0;
      for (int n = 0; n < cs->n; n++) {
        sr += (int64_t)h_re[n][i] * h_re[n][j] + (int64_t)h_im[n][i] * h_im[n][j];
        si += (int64_t)h_re[n][i] * h_im[n][j] - (int64_t)h_im[n][i] * h_re[n][j];
      }
      gr[i][j] = sr;
      gi[i][j] = si;
    }
  }
  for (int i = 0; i < cs->m; i++) {
    if (gr[i][i] > dg) {
      dg = gr[i][i];
    }
  }
  dx = (int64_t)job_es * dg + noise * 128;
  int sa = (dx > 0) ? msb64(dx) - 16 : 0;
  int sg = (dg > 0) ? msb64(dg) - 16 : 0;
  cs->ea = sa - 15;
  cs->eg = sg;
  for (int i = 0; i < DIM; i++) {
    for (int j = 0; j < DIM; j++) {
      int in = (i < cs->m) && (j < cs->m);
      int64_t xr = (int64_t)job_es * gr[i][j] + ((i == j) ? noise * 128 : 0);
      int64_t xi = (int64_t)job_es * gi[i][j];
      cs->a_re[i][j] = (in && dx > 0) ? (int)sat18g(rnd(xr, sa)) : 0;
      cs->a_im[i][j] = (in && dx > 0) ? (int)sat18g(rnd(xi, sa)) : 0;
      cs->g_re[i][j] = (in && dg > 0) ? (int)sat18g(rnd(gr[i][j], sg)) : 0;
      cs->g_im[i][j] = (in && dg > 0) ? (int)sat18g(rnd(gi[i][j], sg)) : 0;
    }
  }
}

/* =============================================================================
 * Conditioning monitor
 * ============================================================================= */

static void monitor(nm_case_t *cs)
{
  int64_t sum = 0;
  int m = cs->m;
  int tiny_count = 0;
  for (int i = 0; i < m; i++) {
    int64_t d = cs->a_re[i][i];
    int64_t off = 0;
    int64_t t;
    for (int j = 0; j < m; j++) {
      if (j != i) {
        off += (((int64_t)cs->a_re[i][j] * cs->a_re[i][j]) >> 8) +
               (((int64_t)cs->a_im[i][j] * cs->a_im[i][j]) >> 8);
      }
    }
    if (d <= 16) {
      t = 0;
      tiny_count++;
    } else {
      int p = msb64(d);
      int64_t rc = recip(d << (17 - p));
      if (rc > 131071) {
        rc = 131071;
      }
      int64_t q = rnd(rc * rc, 17);
      int so = bitlen64(off) - 17;
      if (so < 0) {
        so = 0;
      }
      int64_t om = off >> so;
      int u = 1 + 2 * p - so;
      t = rnd(om * q, u);
      if (t > 65535) {
        t = 65535;
      }
    }
    sum += t;
  }
  cs->phi = (int)((sum > 65535 || tiny_count == m) ? 65535 : sum);
  cs->divergent = cs->phi >= 256;
  cs->fallback = 0;
  cs->neumann = 0;
  cs->terms = 0;
  switch (job_mode) {
  case 0: /* matched filter */
  case 1: /* Neumann */
    if (job_fallback && cs->divergent) {
      cs->fallback = 1;
    } else {
      cs->neumann = 1;
    }
    break;
  case 3: /* auto */
    cs->neumann = nm_bound_ok(m) && !cs->divergent && (cs->phi <= job_level);
    break;
  default:
    break;
  }
  if (cs->neumann) {
    cs->terms = (job_mode == 0) ? 1 : ((job_terms == 3) ? 3 : 2);
  }
}

/* =============================================================================
 * Neumann unit
 * ============================================================================= */

static void neumann(nm_case_t *cs)
{
  int m = cs->m;
  int64_t rc[DIM], fr[DIM][DIM], fi[DIM][DIM];
  int p[DIM];
  int k = cs->terms;

  /* A diagonal at or below the floor erases its layer: its reciprocal is
   * zero, and the group fails only when every layer is erased */
  int erased_count = 0;
  memset(cs->erased, 0, sizeof(cs->erased));
  memset(fr, 0, sizeof(fr));
  memset(fi, 0, sizeof(fi));
  for (int i = 0; i < m; i++) {
    int64_t d = cs->a_re[i][i];
    if (d <= 16) {
      cs->erased[i] = 1;
      erased_count++;
      rc[i] = 0;
      p[i] = 4;
    } else {
      p[i] = msb64(d);
      rc[i] = recip(d << (17 - p[i]));
      if (rc[i] > 131071) {
        rc[i] = 131071;
      }
    }
  }
  cs->failed = (erased_count == m);
  for (int i = 0; i < m; i++) {
    for (int j = 0; j < m; j++) {
      if (j != i && !cs->erased[i] && !cs->erased[j]) {
        fr[i][j] = sat18(rnd((int64_t)cs->a_re[i][j] * rc[j], p[j] + 1));
        fi[i][j] = sat18(rnd((int64_t)cs->a_im[i][j] * rc[j], p[j] + 1));
      }
    }
  }
  memset(cs->y_re, 0, sizeof(cs->y_re));
  memset(cs->y_im, 0, sizeof(cs->y_im));
  memset(cs->k_re, 0, sizeof(cs->k_re));
  memset(cs->k_im, 0, sizeof(cs->k_im));
  for (int i = 0; i < m; i++) {
    int64_t sr[DIM], si[DIM];
    int64_t or_all = 0;
    for (int j = 0; j < DIM; j++) {
      sr[j] = (i == j) ? ((int64_t)1 << 32) : 0;
      si[j] = 0;
      if (k >= 2) {
        sr[j] -= fr[i][j] * 65536;
        si[j] -= fi[i][j] * 65536;
      }
      if (k == 3) {
        for (int n = 0; n < m; n++) {
          sr[j] += fr[i][n] * fr[n][j] - fi[i][n] * fi[n][j];
          si[j] += fr[i][n] * fi[n][j] + fi[i][n] * fr[n][j];
        }
      }
      or_all |= mag(sr[j]) | mag(si[j]);
    }
    int xs = bitlen64(or_all) - 16;
    for (int j = 0; j < DIM; j++) {
      int64_t s_re = sat18(rnd(sr[j], xs));
      int64_t s_im = sat18(rnd(si[j], xs));
      int64_t x_re = sat18(rnd(rc[i] * s_re, 17));
      int64_t x_im = sat18(rnd(rc[i] * s_im, 17));
      cs->y_re[i][j] = (int)sat18(rnd((int64_t)job_es * x_re, 15));
      cs->y_im[i][j] = (int)sat18(rnd((int64_t)job_es * x_im, 15));
    }
    cs->c[i] = xs - p[i] - 32 - cs->ea;
  }
  for (int i = 0; i < m; i++) {
    int amount = (int)clamp64(-16 - cs->c[i] - cs->eg, -20, 60);
    int64_t energy = 0;
    for (int j = 0; j < DIM; j++) {
      int64_t pr = 0, pi = 0;
      for (int n = 0; n < m; n++) {
        pr += (int64_t)cs->y_re[i][n] * cs->g_re[n][j] - (int64_t)cs->y_im[i][n] * cs->g_im[n][j];
        pi += (int64_t)cs->y_re[i][n] * cs->g_im[n][j] + (int64_t)cs->y_im[i][n] * cs->g_re[n][j];
      }
      cs->k_re[i][j] = (int)sat18(rnd(pr, amount));
      cs->k_im[i][j] = (int)sat18(rnd(pi, amount));
      energy += (int64_t)cs->k_re[i][j] * cs->y_re[i][j] + (int64_t)cs->k_im[i][j] * cs->y_im[i][j];
    }
    int v = bitlen64(energy) - 16 - cs->c[i];
    int64_t s = ((v + 1) >= 0) ? ((v + 1) >> 1) - 14 : -((-(v + 1) + 1) >> 1) - 14;
    int w = (int)clamp64(s + cs->c[i], -64, 63);
    cs->w_exp[i] = w;
    cs->shift[i] = (int)clamp64(w - cs->c[i], -20, 60);
    cs->noise_mant[i] = 0;
    cs->noise_exp[i] = 0;
    if (cs->irc && energy > 0) {
      flt_t n = flt_mul(nrm((uint64_t)energy), nrm(cs->noise_w));
      if (n.m != 0) {
        cs->noise_mant[i] = (int)n.m;
        cs->noise_exp[i] = n.e + cs->c[i] - 24;
      }
    }
  }
  /* Only the row of an erased layer is cleared. Its column of Y is already
   * zero, and its column of K stays as computed from G. */
  for (int i = 0; i < m; i++) {
    /* The lowest exponent keeps an erased row out of a downlink group's
     * common exponent */
    if (cs->erased[i]) {
      memset(cs->y_re[i], 0, sizeof(cs->y_re[i]));
      memset(cs->y_im[i], 0, sizeof(cs->y_im[i]));
      memset(cs->k_re[i], 0, sizeof(cs->k_re[i]));
      memset(cs->k_im[i], 0, sizeof(cs->k_im[i]));
      cs->w_exp[i] = -64;
      cs->shift[i] = 0;
      cs->noise_mant[i] = 0;
      cs->noise_exp[i] = 0;
    }
  }
  if (cs->failed) {
    memset(cs->y_re, 0, sizeof(cs->y_re));
    memset(cs->y_im, 0, sizeof(cs->y_im));
    memset(cs->k_re, 0, sizeof(cs->k_re));
    memset(cs->k_im, 0, sizeof(cs->k_im));
    memset(cs->w_exp, 0, sizeof(cs->w_exp));
    memset(cs->shift, 0, sizeof(cs->shift));
    memset(cs->noise_mant, 0, sizeof(cs->noise_mant));
    memset(cs->noise_exp, 0, sizeof(cs->noise_exp));
  }
}

/* =============================================================================
 * Generators
 * ============================================================================= */

/* kind 0: i.i.d. channel, 1: one all-zero column, 2: strong diagonal,
 * 3: every column close to the first one, 4: two all-zero columns (arg and
 * the layer after it), 5: every column zero, 6: column arg at 1/256 of the
 * others, which floors its diagonal but leaves its row of A and G nonzero */
int nm_add_random(int n, int m, int kind, int arg)
{
  static int h_re[MAX_ANT][DIM], h_im[MAX_ANT][DIM];
  nm_case_t *cs;
  if (case_count >= MAX_CASES) {
    return -1;
  }
  cs = &cases[case_count];
  memset(cs, 0, sizeof(*cs));
  memset(h_re, 0, sizeof(h_re));
  memset(h_im, 0, sizeof(h_im));
  cs->m = m;
  cs->n = n;
  cs->irc = irc_cases;
  cs->noise_w = (uint32_t)irc_noise;
  double scale = 256.0 + nm_rand(3000);
  double base_re[MAX_ANT], base_im[MAX_ANT];
  for (int a = 0; a < n; a++) {
    base_re[a] = scale * rng_gauss();
    base_im[a] = scale * rng_gauss();
  }
  for (int a = 0; a < n; a++) {
    for (int l = 0; l < m; l++) {
      double s = scale;
      if ((kind == 1 || kind == 4) && l == arg) {
        s = 0.0;
      }
      if (kind == 4 && l == (arg + 1) % m) {
        s = 0.0;
      }
      if (kind == 5) {
        s = 0.0;
      }
      if (kind == 6 && l == arg) {
        s = scale / 256.0;
      }
      if (kind == 2) {
        /* Layer l mostly on antenna l: the off-diagonal part is small */
        s = (a % m == l) ? scale * 4.0 : scale * (double)arg / 64.0;
      }
      double vr = s * rng_gauss();
      double vi = s * rng_gauss();
      if (kind == 3) {
        vr = base_re[a] + vr * (double)arg / 64.0;
        vi = base_im[a] + vi * (double)arg / 64.0;
      }
      h_re[a][l] = (int)clamp64((int64_t)lround(vr), -32768, 32767);
      h_im[a][l] = (int)clamp64((int64_t)lround(vi), -32768, 32767);
    }
  }
  gram(cs, h_re, h_im);
  monitor(cs);
  neumann(cs);
  return case_count++;
}

/* =============================================================================
 * Accessors
 * ============================================================================= */

int nm_a(int c, int r, int k, int imag) { return imag ? cases[c].a_im[r][k] : cases[c].a_re[r][k]; }
int nm_g(int c, int r, int k, int imag) { return imag ? cases[c].g_im[r][k] : cases[c].g_re[r][k]; }
int nm_ea(int c) { return cases[c].ea; }
int nm_eg(int c) { return cases[c].eg; }
int nm_phi(int c) { return cases[c].phi; }
int nm_divergent(int c) { return cases[c].divergent; }
int nm_fallback(int c) { return cases[c].fallback; }
int nm_route_neumann(int c) { return cases[c].neumann; }
int nm_terms(int c) { return cases[c].terms; }
int nm_failed(int c) { return cases[c].failed; }
int nm_erased(int c)
{
  int count = 0;
  for (int i = 0; i < cases[c].m; i++) {
    count += cases[c].erased[i];
  }
  return count;
}
int nm_y(int c, int r, int k, int imag) { return imag ? cases[c].y_im[r][k] : cases[c].y_re[r][k]; }
int nm_k(int c, int r, int k, int imag) { return imag ? cases[c].k_im[r][k] : cases[c].k_re[r][k]; }
int nm_w_exp(int c, int r) { return cases[c].w_exp[r]; }
int nm_shift(int c, int r) { return cases[c].shift[r]; }
int nm_irc(int c) { return cases[c].irc; }
int nm_noise_mant(int c, int r) { return cases[c].noise_mant[r]; }
int nm_noise_exp(int c, int r) { return cases[c].noise_exp[r]; }

/* =============================================================================
 * Double-precision checks
 * ============================================================================= */

/* phi of the quantized matrix in double, for the monitor's own accuracy.
 * A tiny row adds nothing, and a group with every row tiny has no finite
 * value. */
double nm_phi_double(int c)
{
  nm_case_t *cs = &cases[c];
  double phi = 0.0;
  int tiny_count = 0;
  for (int i = 0; i < cs->m; i++) {
    double d = cs->a_re[i][i];
    double off = 0.0;
    for (int j = 0; j < cs->m; j++) {
      if (j != i) {
        off += (double)cs->a_re[i][j] * cs->a_re[i][j] + (double)cs->a_im[i][j] * cs->a_im[i][j];
      }
    }
    if (d <= 16.0) {
      tiny_count++;
      continue;
    }
    phi += off / (d * d);
  }
  return (tiny_count == cs->m) ? 1.0e9 : phi;
}

static int erased_layer(const nm_case_t *cs, int i) { return cs->a_re[i][i] <= 16; }

/* Largest row error of Y * 2^c against Es X of the series in double, relative
 * to the row norm, and the largest absolute error of K. The series leaves out
 * erased layers, so their rows of X are zero and they add nothing to the
 * other rows, but their columns of K still carry G. */
static void series_double(nm_case_t *cs, double xr[DIM][DIM], double xi[DIM][DIM])
{
  int m = cs->m;
  double fr[DIM][DIM], fi[DIM][DIM], sr[DIM][DIM], si[DIM][DIM];
  for (int i = 0; i < m; i++) {
    for (int j = 0; j < m; j++) {
      int skip = (i == j) || erased_layer(cs, i) || erased_layer(cs, j);
      fr[i][j] = skip ? 0.0 : cs->a_re[i][j] / (double)cs->a_re[j][j];
      fi[i][j] = skip ? 0.0 : cs->a_im[i][j] / (double)cs->a_re[j][j];
    }
  }
  for (int i = 0; i < m; i++) {
    for (int j = 0; j < m; j++) {
      sr[i][j] = (i == j) ? 1.0 : 0.0;
      si[i][j] = 0.0;
      if (cs->terms >= 2) {
        sr[i][j] -= fr[i][j];
        si[i][j] -= fi[i][j];
      }
      if (cs->terms == 3) {
        for (int n = 0; n < m; n++) {
          sr[i][j] += fr[i][n] * fr[n][j] - fi[i][n] * fi[n][j];
          si[i][j] += fr[i][n] * fi[n][j] + fi[i][n] * fr[n][j];
        }
      }
      /* Es X in units of A_true */
      double scale = erased_layer(cs, i) ? 0.0 :
                     (job_es / 32768.0) / ((double)cs->a_re[i][i] * ldexp(1.0, cs->ea));
      xr[i][j] = sr[i][j] * scale;
      xi[i][j] = si[i][j] * scale;
    }
  }
}

double nm_y_error(int c)
{
  nm_case_t *cs = &cases[c];
  double xr[DIM][DIM], xi[DIM][DIM];
  double worst = 0.0;
  series_double(cs, xr, xi);
  for (int i = 0; i < cs->m; i++) {
    double err = 0.0, norm = 0.0;
    if (erased_layer(cs, i)) {
      continue;
    }
    for (int j = 0; j < cs->m; j++) {
      double yr = ldexp((double)cs->y_re[i][j], cs->c[i]);
      double yi = ldexp((double)cs->y_im[i][j], cs->c[i]);
      err += (yr - xr[i][j]) * (yr - xr[i][j]) + (yi - xi[i][j]) * (yi - xi[i][j]);
      norm += xr[i][j] * xr[i][j] + xi[i][j] * xi[i][j];
    }
    if (sqrt(err / norm) > worst) {
      worst = sqrt(err / norm);
    }
  }
  return worst;
}

double nm_k_error(int c)
{
  nm_case_t *cs = &cases[c];
  double xr[DIM][DIM], xi[DIM][DIM];
  double worst = 0.0;
  series_double(cs, xr, xi);
  for (int i = 0; i < cs->m; i++) {
    for (int j = 0; j < cs->m; j++) {
      double kr = 0.0, ki = 0.0;
      for (int n = 0; n < cs->m; n++) {
        double gr = ldexp((double)cs->g_re[n][j], cs->eg);
        double gi = ldexp((double)cs->g_im[n][j], cs->eg);
        kr += xr[i][n] * gr - xi[i][n] * gi;
        ki += xr[i][n] * gi + xi[i][n] * gr;
      }
      double err = hypot(cs->k_re[i][j] / 65536.0 - kr, cs->k_im[i][j] / 65536.0 - ki);
      if (err > worst) {
        worst = err;
      }
    }
  }
  return worst;
}

/* Largest relative error of the noise term of a whitened group against
 * Nw Re sum_j K_ij conj(Es X_ij) of the series in double. A layer whose gain
 * is below 1/64 is left out, because the rounding of K to 2^-16 alone moves
 * its sum by more than the limit. */
double nm_noise_error(int c)
{
  nm_case_t *cs = &cases[c];
  double xr[DIM][DIM], xi[DIM][DIM];
  double worst = 0.0;
  if (!cs->irc) {
    return 0.0;
  }
  series_double(cs, xr, xi);
  for (int i = 0; i < cs->m; i++) {
    double ref = 0.0;
    double gain = 0.0;
    if (erased_layer(cs, i)) {
      continue;
    }
    for (int j = 0; j < cs->m; j++) {
      double kr = 0.0, ki = 0.0;
      for (int n = 0; n < cs->m; n++) {
        double gr = ldexp((double)cs->g_re[n][j], cs->eg);
        double gi = ldexp((double)cs->g_im[n][j], cs->eg);
        kr += xr[i][n] * gr - xi[i][n] * gi;
        ki += xr[i][n] * gi + xi[i][n] * gr;
      }
      ref += kr * xr[i][j] + ki * xi[i][j];
      if (j == i) {
        gain = kr;
      }
    }
    if (gain < 1.0 / 64.0) {
      continue;
    }
    ref *= cs->noise_w / 256.0;
    double got = ldexp((double)cs->noise_mant[i], cs->noise_exp[i]);
    double err = (ref > 0.0) ? fabs(got - ref) / ref : fabs(got);
    if (err > worst) {
      worst = err;
    }
  }
  return worst;
}

#ifdef __cplusplus
}
#endif

/* =============================================================================
 * former_model.c
 * Filter former reference model and stimulus over DPI
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_N 64
#define MAX_M 16
#define GROUPS 16

typedef struct {
  double re;
  double im;
} dcplx;

static dcplx dc(double re, double im) {
  dcplx z;
  z.re = re;
  z.im = im;
  return z;
}
static dcplx dadd(dcplx a, dcplx b) { return dc(a.re + b.re, a.im + b.im); }
static dcplx dsub(dcplx a, dcplx b) { return dc(a.re - b.re, a.im - b.im); }
static dcplx dmul(dcplx a, dcplx b) { return dc(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re); }
static dcplx dconj(dcplx a) { return dc(a.re, -a.im); }
static dcplx dscale(dcplx a, double s) { return dc(a.re * s, a.im * s); }
static double dabs2(dcplx a) { return a.re * a.re + a.im * a.im; }
static dcplx ddiv(dcplx a, dcplx b) {
  double d = dabs2(b);
  return dscale(dmul(a, dconj(b)), 1.0 / d);
}

#define LOAD_STEP 16

typedef struct {
  int n, m, es, failed, retries;
  unsigned noise;
  /* whitened group: B exponent and growth bound of its slot message */
  int irc, b_exp, b_norm;
  /* inputs: the channel of the Gram rows and the H slot's contents */
  int h[MAX_N][MAX_M][2];
  int b[MAX_N][MAX_M][2];
  int g[MAX_M][MAX_M][2];
  int g_exp;
  int e_a;
  int l[MAX_M][MAX_M][2];
  int rinv_mant[MAX_M];
  int rinv_exp[MAX_M];
  /* expected outputs */
  int k[MAX_M][MAX_M][2];
  int wm[MAX_M][MAX_N][2];
  int w_exp[MAX_M];
  int64_t w_norm[MAX_M];
  /* Y and layer shifts, as an inverse source hands them over */
  int y[MAX_M][MAX_M][2];
  int shift[MAX_M];
  int own_w_exp[MAX_M];
  /* IRC noise term, noise_mant * 2^noise_exp */
  int noise_mant[MAX_M];
  int noise_exp[MAX_M];
  /* exact Gram for the double check */
  int64_t gram[MAX_M][MAX_M][2];
} group_t;

static group_t groups[GROUPS];
static int downlink;
static int irc_job;

void former_set_downlink(int on) { downlink = on; }
void former_set_irc_job(int on) { irc_job = on; }
static uint64_t rng_state;

/* =============================================================================
 * Random numbers
 * ============================================================================= */

static uint64_t next_random(void) {
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double uniform(void) { return ((next_random() >> 11) + 0.5) / 9007199254740992.0; }

static double gaussian(void) {
  return sqrt(-2.0 * log(uniform())) * cos(6.283185307179586 * uniform());
}

/* =============================================================================
 * Integer operators of the arithmetic description
 * ============================================================================= */

static int64_t rnd(int64_t x, int s) {
  if (s >= 62) return 0;
  if (s >= 1) return (x + ((int64_t)1 << (s - 1))) >> s;
  if (s == 0) return x;
  /* Every nonzero value saturates at this left shift, so stop before overflow */
  if (-s >= 20) return x > 0 ? ((int64_t)1 << 60) : (x < 0 ? -((int64_t)1 << 60) : 0);
  return x * ((int64_t)1 << (-s));
}

static int64_t clamp64(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }
static int sat18(int64_t x) { return (int)clamp64(x, -131071, 131071); }
static int sat16(int64_t x) { return (int)clamp64(x, -32767, 32767); }

static int bitlen(int64_t x) {
  int n = 0;
  while (x > 0) {
    n++;
    x >>= 1;
  }
  return n;
}

/* Floating value of the SINR and Demapper Arithmetic, m in [2^17, 2^18), zero as m = 0 */
typedef struct {
  int64_t m;
  int e;
} flt;

static flt nrm(uint64_t x) {
  flt f = {0, 0};
  if (x == 0) return f;
  int p = bitlen((int64_t)x) - 1;
  f.m = p >= 17 ? (int64_t)(x >> (p - 17)) : (int64_t)(x << (17 - p));
  f.e = p - 17;
  return f;
}

static flt float_mul(flt a, flt b) {
  flt f = {0, 0};
  if (a.m == 0 || b.m == 0) return f;
  f = nrm((uint64_t)(a.m * b.m));
  f.e += a.e + b.e;
  return f;
}

/* =============================================================================
 * Bit-true former
 * ============================================================================= */

static void former_bit_true(group_t *grp) {
  const int m_count = grp->m;
  int t[MAX_M][MAX_M][2];
  int y[MAX_M][MAX_M][2];
  int shift[MAX_M];
  int e_min = grp->rinv_exp[0];
  int e;

  memset(t, 0, sizeof t);
  memset(y, 0, sizeof y);
  for (int i = 1; i < m_count; i++)
    if (grp->rinv_exp[i] < e_min) e_min = grp->rinv_exp[i];
  e = e_min;
  for (int i = 0; i < m_count; i++)
    if (grp->rinv_exp[i] <= e_min + 4 && grp->rinv_exp[i] > e) e = grp->rinv_exp[i];

  /* Inverse of L */
  for (int i = 0; i < m_count; i++) {
    for (int j = 0; j < i; j++) {
      int64_t s_re = 0, s_im = 0;
      for (int k = j; k < i; k++) {
        int64_t lr = grp->l[i][k][0], li = grp->l[i][k][1];
        s_re += lr * t[k][j][0] - li * t[k][j][1];
        s_im += lr * t[k][j][1] + li * t[k][j][0];
      }
      int u_re = sat18(rnd(-s_re, 17 - grp->rinv_exp[i]));
      int u_im = sat18(rnd(-s_im, 17 - grp->rinv_exp[i]));
      t[i][j][0] = sat18(rnd((int64_t)grp->rinv_mant[i] * u_re, 16));
      t[i][j][1] = sat18(rnd((int64_t)grp->rinv_mant[i] * u_im, 16));
    }
    t[i][i][0] = sat18(rnd(grp->rinv_mant[i], e + 4 - grp->rinv_exp[i]));
    t[i][i][1] = 0;
  }

  /* X and Y, each row with its own shift */
  int xs[MAX_M];
  static int64_t xq[MAX_M][MAX_M][2];
  for (int i = 0; i < m_count; i++) {
    int64_t xsum[MAX_M][2];
    int64_t largest = 0;
    for (int j = 0; j < m_count; j++) {
      int64_t x_re = 0, x_im = 0;
      for (int k = 0; k < m_count; k++) {
        int64_t ar = t[k][i][0], ai = -t[k][i][1];
        x_re += ar * t[k][j][0] - ai * t[k][j][1];
        x_im += ar * t[k][j][1] + ai * t[k][j][0];
      }
      xsum[j][0] = x_re;
      xsum[j][1] = x_im;
      for (int part = 0; part < 2; part++) {
        int64_t mag = xsum[j][part] >= 0 ? xsum[j][part] : -xsum[j][part] - 1;
        if (mag > largest) largest = mag;
      }
    }
    xs[i] = bitlen(largest) - 16;
    for (int j = 0; j < m_count; j++) {
      int xr = sat18(rnd(xsum[j][0], xs[i]));
      int xi = sat18(rnd(xsum[j][1], xs[i]));
      xq[i][j][0] = xr;
      xq[i][j][1] = xi;
      if (!grp->failed) {
        y[i][j][0] = sat18(rnd((int64_t)grp->es * xr, 15));
        y[i][j][1] = sat18(rnd((int64_t)grp->es * xi, 15));
      }
    }
  }

  /* K = I - nu X, and the layer shift */
  memset(grp->k, 0, sizeof grp->k);
  memset(grp->w_exp, 0, sizeof grp->w_exp);
  memset(shift, 0, sizeof shift);
  int base = grp->e_a < -8 ? grp->e_a : -8;
  uint64_t loading = grp->retries ? (uint64_t)LOAD_STEP << (4 * grp->retries) : 0;
  uint64_t v_sum = ((uint64_t)grp->noise << (-8 - base)) + (loading << (grp->e_a - base));
  int nv = bitlen((int64_t)v_sum);
  int64_t nm = v_sum ? rnd((int64_t)v_sum, nv - 16) : 0;
  for (int i = 0; i < m_count; i++) {
    const int c = 2 * e - 42 - grp->e_a + xs[i];
    int sk = -(nv + base + c);
    if (sk < -20) sk = -20;
    if (sk > 60) sk = 60;
    int64_t r = 0;
    int sd = -16 - grp->g_exp - c;
    if (sd < -20) sd = -20;
    if (sd > 60) sd = 60;
    int64_t d_re = 0, d_im = 0;
    for (int mm = 0; mm < m_count; mm++) {
      d_re += (int64_t)y[i][mm][0] * grp->g[i][mm][0] + (int64_t)y[i][mm][1] * grp->g[i][mm][1];
      d_im += (int64_t)y[i][mm][1] * grp->g[i][mm][0] - (int64_t)y[i][mm][0] * grp->g[i][mm][1];
    }
    for (int j = 0; j < m_count; j++) {
      int kr = sat18(-rnd(nm * xq[i][j][0], sk));
      int ki = sat18(-rnd(nm * xq[i][j][1], sk));
      if (i == j) {
        kr = sat18(rnd(d_re, sd));
        ki = sat18(rnd(d_im, sd));
      }
      if (grp->failed) kr = ki = 0;
      grp->k[i][j][0] = kr;
      grp->k[i][j][1] = ki;
      r += (int64_t)kr * y[i][j][0] + (int64_t)ki * y[i][j][1];
    }
    int v = bitlen(r) - 16 - c;
    int s = ((v + 1) >> 1) - 14;
    int w = (int)clamp64(s + c, -64, 63);
    if (grp->failed) w = 0;
    grp->w_exp[i] = w;
    shift[i] = (int)clamp64(w - c, -20, 60);

    /* Noise term of a whitened group, from the same row energy */
    grp->noise_mant[i] = 0;
    grp->noise_exp[i] = 0;
    if (grp->irc && !grp->failed && r > 0) {
      flt p = float_mul(nrm((uint64_t)r), nrm(grp->noise));
      if (p.m != 0) {
        grp->noise_mant[i] = (int)p.m;
        grp->noise_exp[i] = p.e + c - 24;
      }
    }
  }

  memcpy(grp->y, y, sizeof grp->y);
  memcpy(grp->shift, shift, sizeof grp->shift);
  memcpy(grp->own_w_exp, grp->w_exp, sizeof grp->own_w_exp);

  /* Exponent and growth bound of B folded into the layers of an IRC job */
  if (irc_job && !grp->failed) {
    for (int i = 0; i < m_count; i++) {
      int w2 = (int)clamp64((int64_t)grp->w_exp[i] + grp->b_exp + grp->b_norm, -64, 63);
      shift[i] = (int)clamp64((int64_t)shift[i] + w2 - grp->w_exp[i] - grp->b_exp, -20, 60);
      grp->w_exp[i] = w2;
    }
  }

  /* Downlink layers share the largest exponent */
  if (downlink && m_count > 0) {
    int largest = grp->w_exp[0];
    for (int i = 1; i < m_count; i++)
      if (grp->w_exp[i] > largest) largest = grp->w_exp[i];
    for (int i = 0; i < m_count; i++) {
      shift[i] = (int)clamp64(shift[i] + largest - grp->w_exp[i], -20, 60);
      grp->w_exp[i] = largest;
    }
  }

  /* W */
  memset(grp->wm, 0, sizeof grp->wm);
  memset(grp->w_norm, 0, sizeof grp->w_norm);
  for (int i = 0; i < m_count; i++) {
    for (int n = 0; n < grp->n; n++) {
      int64_t q_re = 0, q_im = 0;
      for (int mm = 0; mm < m_count; mm++) {
        int64_t yr = y[i][mm][0], yi = y[i][mm][1];
        int64_t hr = grp->b[n][mm][0], hi = grp->b[n][mm][1];
        q_re += yr * hr + yi * hi;
        q_im += yi * hr - yr * hi;
      }
      int wr = sat16(rnd(q_re, shift[i]));
      int wi = sat16(rnd(q_im, shift[i]));
      grp->wm[i][n][0] = wr;
      grp->wm[i][n][1] = wi;
      grp->w_norm[i] += (int64_t)wr * wr + (int64_t)wi * wi;
    }
  }
}

/* =============================================================================
 * Stimulus
 * ============================================================================= */

static void cholesky_double(const dcplx *a, dcplx *l, int m) {
  memset(l, 0, sizeof(dcplx) * MAX_M * MAX_M);
  for (int j = 0; j < m; j++) {
    double s = a[j * MAX_M + j].re;
    for (int k = 0; k < j; k++) s -= dabs2(l[j * MAX_M + k]);
    double d = sqrt(s > 1e-30 ? s : 1e-30);
    l[j * MAX_M + j] = dc(d, 0.0);
    for (int i = j + 1; i < m; i++) {
      dcplx v = a[i * MAX_M + j];
      for (int k = 0; k < j; k++) v = dsub(v, dmul(l[i * MAX_M + k], dconj(l[j * MAX_M + k])));
      l[i * MAX_M + j] = dscale(v, 1.0 / d);
    }
  }
}

/* Builds one group's inputs and expected outputs. kind: 0 normal, 1 failed,
 * 2 retried with loading, 3 one all-zero channel column. A whitened group
 * (irc = 1) takes noise_field as the whitened noise level, and its H slot
 * holds b with exponent b_exp and growth bound b_norm. */
int former_make_group(int slot, int seed, int n, int m, int es, int kind, int noise_field, int irc,
                      int b_exp, int b_norm) {
  group_t *grp = &groups[slot % GROUPS];
  memset(grp, 0, sizeof *grp);
  grp->irc = irc;
  grp->b_exp = b_exp;
  grp->b_norm = b_norm;
  rng_state = (uint64_t)seed * 0x2545F4914F6CDD1Dull + 1;
  grp->n = n;
  grp->m = m;
  grp->es = es;
  grp->failed = (kind == 1);
  grp->noise = (unsigned)noise_field;

  /* b of a whitened group is the channel scaled by 2^growth, where growth
   * falls short of the bound b_norm by up to two bits. The channel is kept
   * small enough for b to fit in 16 bits. */
  int growth = irc ? b_norm - (int)(next_random() % 3) : 0;
  int amplitude_steps = growth > 0 ? 5 - growth : 5;
  if (amplitude_steps < 1) amplitude_steps = 1;

  /* Channel, with unused layers filled to check that they are ignored */
  double amplitude = ldexp(1.0, 8 + (int)(next_random() % amplitude_steps));
  int zero_layer = (kind == 3) ? (int)(next_random() % m) : -1;
  for (int nn = 0; nn < n; nn++)
    for (int mm = 0; mm < MAX_M; mm++)
      for (int part = 0; part < 2; part++) {
        int v;
        if (mm >= m) {
          v = (int)(next_random() % 65535) - 32767;
        } else if (mm == zero_layer) {
          v = 0;
        } else {
          v = (int)clamp64(llround(gaussian() * amplitude), -32768, 32767);
        }
        grp->h[nn][mm][part] = v;
      }

  /* H slot */
  for (int nn = 0; nn < MAX_N; nn++)
    for (int mm = 0; mm < MAX_M; mm++)
      for (int part = 0; part < 2; part++)
        grp->b[nn][mm][part] =
            (mm < m) ? (int)clamp64(rnd(grp->h[nn][mm][part], -growth), -32768, 32767)
                     : grp->h[nn][mm][part];

  /* Exact Gram and its normalized form */
  int64_t max_diag = 0;
  for (int i = 0; i < m; i++)
    for (int j = 0; j < m; j++) {
      int64_t re = 0, im = 0;
      for (int nn = 0; nn < n; nn++) {
        int64_t ar = grp->h[nn][i][0], ai = grp->h[nn][i][1];
        int64_t br = grp->h[nn][j][0], bi = grp->h[nn][j][1];
        re += ar * br + ai * bi;
        im += ar * bi - ai * br;
      }
      grp->gram[i][j][0] = re;
      grp->gram[i][j][1] = im;
      if (i == j && re > max_diag) max_diag = re;
    }
  grp->g_exp = max_diag > 0 ? bitlen(max_diag) - 17 : 0;
  for (int i = 0; i < m; i++)
    for (int j = 0; j < m; j++)
      for (int part = 0; part < 2; part++)
        grp->g[i][j][part] = sat18(rnd(grp->gram[i][j][part], grp->g_exp));

  /* Regularized matrix in double and its Cholesky factor */
  double noise = noise_field / 256.0;
  static dcplx a[MAX_M * MAX_M];
  static dcplx l[MAX_M * MAX_M];
  double a_max = 0.0;
  for (int i = 0; i < m; i++) {
    double d = (es / 32768.0) * (double)grp->gram[i][i][0] + noise;
    if (d > a_max) a_max = d;
  }
  grp->e_a = (int)floor(log2(a_max)) - 16;
  for (int i = 0; i < m; i++)
    for (int j = 0; j < m; j++) {
      dcplx v = dscale(dc((double)grp->gram[i][j][0], (double)grp->gram[i][j][1]), es / 32768.0);
      if (i == j) v.re += noise;
      double re = fmin(round(ldexp(v.re, -grp->e_a)), 131071.0);
      double im = fmin(round(ldexp(v.im, -grp->e_a)), 131071.0);
      a[i * MAX_M + j] = dc(ldexp(re, -16), ldexp(im, -16));
    }
  /* Diagonal loading as the Cholesky array applies it after an underflow
   * (pivot at or below 2^-16), and failure after the second retry */
  grp->retries = (kind == 2) ? 1 + (int)(next_random() % 2) : 0;
  for (;;) {
    static dcplx loaded[MAX_M * MAX_M];
    double delta = grp->retries ? ldexp(LOAD_STEP, -16) * pow(16.0, grp->retries) : 0.0;
    int underflow = 0;
    memcpy(loaded, a, sizeof loaded);
    for (int i = 0; i < m; i++) loaded[i * MAX_M + i].re += delta;
    cholesky_double(loaded, l, m);
    for (int i = 0; i < m; i++)
      if (l[i * MAX_M + i].re * l[i * MAX_M + i].re <= ldexp(1.0, -16)) underflow = 1;
    if (!underflow) break;
    if (grp->retries == 2) {
      grp->failed = 1;
      break;
    }
    grp->retries++;
  }

  if (!grp->failed) {
    for (int i = 0; i < m; i++) {
      for (int j = 0; j <= i; j++) {
        grp->l[i][j][0] = sat18(llround(ldexp(l[i * MAX_M + j].re, 16)));
        grp->l[i][j][1] = (i == j) ? 0 : sat18(llround(ldexp(l[i * MAX_M + j].im, 16)));
      }
      int lii = grp->l[i][i][0] > 0 ? grp->l[i][i][0] : 1;
      double v = 65536.0 / lii;
      int ex = (int)ceil(log2(v));
      long mant = lround(ldexp(v, 17 - ex));
      if (mant > 131072) {
        mant = (mant + 1) >> 1;
        ex++;
      }
      grp->rinv_mant[i] = (int)mant;
      grp->rinv_exp[i] = ex;
    }
  }

  former_bit_true(grp);
  return grp->e_a;
}

/* =============================================================================
 * Accessors
 * ============================================================================= */

int former_h(int slot, int n, int m, int part) { return groups[slot % GROUPS].b[n][m][part]; }
int former_g(int slot, int i, int j, int part) { return groups[slot % GROUPS].g[i][j][part]; }
int former_g_exp(int slot) { return groups[slot % GROUPS].g_exp; }
int former_l(int slot, int i, int j, int part) { return groups[slot % GROUPS].l[i][j][part]; }
int former_rinv_mant(int slot, int i) { return groups[slot % GROUPS].rinv_mant[i]; }
int former_rinv_exp(int slot, int i) { return groups[slot % GROUPS].rinv_exp[i]; }
int former_retries(int slot) { return groups[slot % GROUPS].retries; }
int former_failed(int slot) { return groups[slot % GROUPS].failed; }
int former_k(int slot, int i, int j, int part) { return groups[slot % GROUPS].k[i][j][part]; }
int former_wm(int slot, int i, int n, int part) { return groups[slot % GROUPS].wm[i][n][part]; }
int former_w_exp(int slot, int i) { return groups[slot % GROUPS].w_exp[i]; }
long long former_w_norm(int slot, int i) { return groups[slot % GROUPS].w_norm[i]; }
int former_y(int slot, int i, int j, int part) { return groups[slot % GROUPS].y[i][j][part]; }
int former_shift(int slot, int i) { return groups[slot % GROUPS].shift[i]; }
int former_inv_w_exp(int slot, int i) { return groups[slot % GROUPS].own_w_exp[i]; }
int former_noise_mant(int slot, int i) { return groups[slot % GROUPS].noise_mant[i]; }
int former_noise_exp(int slot, int i) { return groups[slot % GROUPS].noise_exp[i]; }

/* =============================================================================
 * Double-precision check
 * ============================================================================= */

static int invert(dcplx *a, int m) {
  static dcplx b[MAX_M * MAX_M];
  for (int i = 0; i < m; i++)
    for (int j = 0; j < m; j++) b[i * MAX_M + j] = dc(i == j ? 1.0 : 0.0, 0.0);
  for (int col = 0; col < m; col++) {
    int pivot = col;
    for (int r = col + 1; r < m; r++)
      if (dabs2(a[r * MAX_M + col]) > dabs2(a[pivot * MAX_M + col])) pivot = r;
    if (dabs2(a[pivot * MAX_M + col]) == 0.0) return 0;
    for (int j = 0; j < m; j++) {
      dcplx tmp = a[col * MAX_M + j];
      a[col * MAX_M + j] = a[pivot * MAX_M + j];
      a[pivot * MAX_M + j] = tmp;
      tmp = b[col * MAX_M + j];
      b[col * MAX_M + j] = b[pivot * MAX_M + j];
      b[pivot * MAX_M + j] = tmp;
    }
    dcplx d = a[col * MAX_M + col];
    for (int j = 0; j < m; j++) {
      a[col * MAX_M + j] = ddiv(a[col * MAX_M + j], d);
      b[col * MAX_M + j] = ddiv(b[col * MAX_M + j], d);
    }
    for (int r = 0; r < m; r++) {
      if (r == col) continue;
      dcplx f = a[r * MAX_M + col];
      for (int j = 0; j < m; j++) {
        a[r * MAX_M + j] = dsub(a[r * MAX_M + j], dmul(f, a[col * MAX_M + j]));
        b[r * MAX_M + j] = dsub(b[r * MAX_M + j], dmul(f, b[col * MAX_M + j]));
      }
    }
  }
  memcpy(a, b, sizeof(dcplx) * MAX_M * MAX_M);
  return 1;
}

/* Largest row error of W relative to the row norm of Es A_used^-1 B^H, and
 * largest entry error of K against Es A_used^-1 G on the diagonal and
 * -nu A_used^-1 elsewhere, both from the expected mantissas and exponents. */
static double w_error;
static double k_error;
static double noise_error;

void former_double_check(int slot) {
  group_t *grp = &groups[slot % GROUPS];
  static dcplx a[MAX_M * MAX_M];
  const int m = grp->m;
  const double es = grp->es / 32768.0;
  w_error = 0.0;
  k_error = 0.0;
  noise_error = 0.0;
  if (grp->failed) return;
  const double nu = grp->noise / 256.0 +
                    (grp->retries ? LOAD_STEP * pow(16.0, grp->retries) * ldexp(1.0, grp->e_a) : 0.0);
  memset(a, 0, sizeof a);
  for (int i = 0; i < m; i++)
    for (int j = 0; j < m; j++) {
      dcplx s = dc(0.0, 0.0);
      for (int k = 0; k < m; k++) {
        dcplx li = dc(ldexp(grp->l[i][k][0], -16), ldexp(grp->l[i][k][1], -16));
        dcplx lj = dc(ldexp(grp->l[j][k][0], -16), ldexp(grp->l[j][k][1], -16));
        s = dadd(s, dmul(li, dconj(lj)));
      }
      a[i * MAX_M + j] = dscale(s, ldexp(1.0, 16 + grp->e_a));
    }
  if (!invert(a, m)) {
    w_error = 1e9;
    k_error = 1e9;
    return;
  }
  for (int i = 0; i < m; i++) {
    double ref_norm = 0.0, err_norm = 0.0, whitened_norm = 0.0;
    for (int n = 0; n < grp->n; n++) {
      dcplx ref = dc(0.0, 0.0);
      dcplx whitened = dc(0.0, 0.0);
      for (int mm = 0; mm < m; mm++) {
        ref = dadd(ref, dscale(dmul(a[i * MAX_M + mm], dc(grp->b[n][mm][0], -grp->b[n][mm][1])), es));
        whitened = dadd(whitened,
                        dscale(dmul(a[i * MAX_M + mm], dc(grp->h[n][mm][0], -grp->h[n][mm][1])), es));
      }
      whitened_norm += dabs2(whitened);
      dcplx got = dc(ldexp(grp->wm[i][n][0], grp->w_exp[i]), ldexp(grp->wm[i][n][1], grp->w_exp[i]));
      ref = dscale(ref, ldexp(1.0, grp->b_exp));
      ref_norm += dabs2(ref);
      err_norm += dabs2(dsub(got, ref));
    }
    double e = ref_norm > 0 ? sqrt(err_norm / ref_norm) : sqrt(err_norm);
    if (e > w_error) w_error = e;
    /* n_i = Nw ||Es X_i H~^H||^2 over the channel of the Gram rows */
    if (grp->irc) {
      double ref_noise = grp->noise / 256.0 * whitened_norm;
      double got_noise = ldexp((double)grp->noise_mant[i], grp->noise_exp[i]);
      double d = ref_noise > 0 ? fabs(got_noise - ref_noise) / ref_noise : fabs(got_noise);
      if (d > noise_error) noise_error = d;
    }
    for (int j = 0; j < m; j++) {
      dcplx ref = dscale(a[i * MAX_M + j], -nu);
      if (i == j) {
        ref = dc(0.0, 0.0);
        for (int mm = 0; mm < m; mm++)
          ref = dadd(ref, dscale(dmul(a[i * MAX_M + mm], dc((double)grp->gram[mm][j][0],
                                                            (double)grp->gram[mm][j][1])), es));
      }
      dcplx got = dc(ldexp(grp->k[i][j][0], -16), ldexp(grp->k[i][j][1], -16));
      double d = sqrt(dabs2(dsub(got, ref)));
      if (d > k_error) k_error = d;
    }
  }
}

double former_w_error(void) { return w_error; }
double former_k_error(void) { return k_error; }
double former_noise_error(void) { return noise_error; }

#ifdef __cplusplus
}
#endif

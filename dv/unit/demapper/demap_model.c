/* =============================================================================
 * demap_model.c
 * Bit-true demapper reference and stimulus for the unit testbench
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <string.h>

#define LAYERS 16

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Random numbers
 * ============================================================================= */

static uint64_t rng_state = 0x2545f4914f6cdd1dULL;

void dm_seed(int seed)
{
  rng_state = 0x9e3779b97f4a7c15ULL ^ (uint64_t)(uint32_t)seed;
  if (rng_state == 0) {
    rng_state = 1;
  }
}

static uint64_t rng_next(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

int dm_rand(int bound)
{
  if (bound <= 0) {
    return 0;
  }
  return (int)(rng_next() % (uint64_t)bound);
}

static double rng_uniform(void)
{
  return (double)(rng_next() >> 11) / 9007199254740992.0;
}

static double rng_gauss(void)
{
  double u1 = rng_uniform();
  double u2 = rng_uniform();
  if (u1 < 1e-300) {
    u1 = 1e-300;
  }
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* =============================================================================
 * Operators of the arithmetic document
 * ============================================================================= */

typedef struct {
  int zero;
  int64_t exp;
  uint64_t mant;
} flt_t;

static int msb(uint64_t x)
{
  int p = 0;
  while (p < 63 && (x >> (p + 1)) != 0) {
    p++;
  }
  return p;
}

/* floor((x + 2^(s-1)) / 2^s), a left shift for negative s */
static int64_t rnd(int64_t x, int s)
{
  if (s == 0) {
    return x;
  }
  if (s < 0) {
    return x * ((int64_t)1 << -s);
  }
  if (s > 62) {
    return 0;
  }
  __int128 v = (__int128)x + ((__int128)1 << (s - 1));
  __int128 d = (__int128)1 << s;
  __int128 q = v / d;
  if ((v % d != 0) && (v < 0)) {
    q -= 1;
  }
  return (int64_t)q;
}

static int64_t clampi(int64_t x, int64_t lo, int64_t hi)
{
  return (x < lo) ? lo : ((x > hi) ? hi : x);
}

static flt_t nrm(uint64_t x)
{
  flt_t r;
  if (x == 0) {
    r.zero = 1;
    r.exp = 0;
    r.mant = 0;
    return r;
  }
  int p = msb(x);
  r.zero = 0;
  r.mant = (p >= 17) ? (x >> (p - 17)) : (x << (17 - p));
  r.exp = p - 17;
  return r;
}

static flt_t mul(flt_t a, flt_t b)
{
  if (a.zero || b.zero) {
    flt_t z = {1, 0, 0};
    return z;
  }
  flt_t r = nrm(a.mant * b.mant);
  r.exp += a.exp + b.exp;
  return r;
}

static flt_t add(flt_t a, flt_t b)
{
  if (a.zero && b.zero) {
    return a;
  }
  if (b.zero) {
    return a;
  }
  if (a.zero) {
    return b;
  }
  uint64_t s;
  int64_t e;
  if (a.exp >= b.exp) {
    int64_t d = a.exp - b.exp;
    s = a.mant + ((d >= 18) ? 0 : (b.mant >> d));
    e = a.exp;
  } else {
    int64_t d = b.exp - a.exp;
    s = b.mant + ((d >= 18) ? 0 : (a.mant >> d));
    e = b.exp;
  }
  flt_t r = nrm(s);
  r.exp += e;
  return r;
}

/* Seed computed from its definition, not taken from the generated table */
static uint64_t recip(uint64_t xm)
{
  int i = (int)(xm >> 9) - 256;
  uint64_t y0 = (uint64_t)floor(131072.0 / ((256.0 + i + 0.5) / 256.0) + 0.5);
  int64_t t = rnd((int64_t)(xm * y0), 17);
  int64_t d = ((int64_t)1 << 18) - t;
  return (uint64_t)rnd((int64_t)y0 * d, 17);
}

static const uint64_t d4_mant[4] = {131072, 209715, 199729, 197379};
static const int d4_exp[4] = {1, -2, -4, -6};
static const uint64_t sq_mant[4] = {185364, 207243, 212361, 213621};
static const int sq_exp[4] = {0, 1, 2, 3};

/* =============================================================================
 * Per-group constants
 * ============================================================================= */

void dm_group(const int *k_re, const int *k_im, int m, int es, int noise,
              int llr_scale, int mu_min, const int *mod, const int *w_exp,
              const long long *w_norm, int failed, int irc, const int *noise_mant,
              const int *noise_exp,
              int *scale_mant, int *scale_shift, int *llr_mant, int *llr_shift,
              int *erase, int *sinr_code)
{
  for (int i = 0; i < LAYERS; i++) {
    scale_mant[i] = 0;
    scale_shift[i] = 0;
    llr_mant[i] = 0;
    llr_shift[i] = 0;
    erase[i] = 0;
    sinr_code[i] = 0;
    if (i >= m) {
      continue;
    }

    /* Gain sums */
    uint64_t p_sig = 0;
    uint64_t p_int = 0;
    for (int j = 0; j < m; j++) {
      int64_t re = k_re[i * LAYERS + j];
      int64_t im = k_im[i * LAYERS + j];
      uint64_t p = (uint64_t)(re * re + im * im);
      if (j == i) {
        p_sig = p;
      } else {
        p_int += p;
      }
    }

    /* SINR and LLR factor */
    flt_t es_f = nrm((uint64_t)(uint16_t)es);
    flt_t num = mul(nrm(p_sig), es_f);
    flt_t ei = mul(nrm(p_int), es_f);
    flt_t d4 = {0, d4_exp[mod[i]] - 17, d4_mant[mod[i]]};
    flt_t scl = mul(d4, nrm((uint64_t)(uint16_t)llr_scale));
    scl.exp -= 8;
    flt_t a = mul(num, scl);
    flt_t t = mul(nrm((uint64_t)(uint32_t)noise), nrm((uint64_t)w_norm[i]));
    t.exp += 2 * (int64_t)w_exp[i] + 39;
    /* A whitened group brings its noise term, normalized, section 10.1 */
    if (irc) {
      t.zero = (noise_mant[i] == 0);
      t.mant = t.zero ? 0 : (uint64_t)noise_mant[i];
      t.exp = t.zero ? 0 : (int64_t)noise_exp[i] + 47;
    }
    flt_t den = add(ei, t);

    int sinr_zero = num.zero;
    int infinite = !num.zero && den.zero;
    flt_t sinr = {1, 0, 0};
    flt_t c = {1, 0, 0};
    if (!sinr_zero && !infinite) {
      uint64_t r = recip(den.mant);
      sinr = nrm(num.mant * r);
      sinr.exp += num.exp - den.exp - 34;
      if (!a.zero) {
        c = nrm(a.mant * r);
        c.exp += a.exp - den.exp - 34;
      }
    }

    if (sinr_zero || a.zero) {
      llr_mant[i] = 0;
      llr_shift[i] = 0;
    } else if (infinite) {
      llr_mant[i] = 65535;
      llr_shift[i] = -8;
    } else {
      llr_mant[i] = (int)(c.mant >> 2);
      llr_shift[i] = (int)clampi(10 - c.exp, -8, 40);
    }

    /* Report code */
    if (sinr_zero) {
      sinr_code[i] = 0;
    } else if (infinite) {
      sinr_code[i] = 0xffff;
    } else {
      int64_t e = sinr.exp + 33;
      int64_t f = ((int64_t)sinr.mant - 131072 + 32) >> 6;
      if (f == 2048) {
        f = 0;
        e += 1;
      }
      if (e > 31) {
        sinr_code[i] = 0xffff;
      } else if (e < 1) {
        sinr_code[i] = 0;
      } else {
        sinr_code[i] = (int)(e * 2048 + f);
      }
    }

    /* Bias removal and grid scale */
    int64_t kr = k_re[i * LAYERS + i];
    erase[i] = failed || (kr <= 0) || (kr < 2 * (int64_t)mu_min);
    if (kr > 0) {
      flt_t mu = nrm((uint64_t)kr);
      uint64_t rmu = recip(mu.mant);
      flt_t sc = nrm(rmu * sq_mant[mod[i]]);
      int64_t es_i = sc.exp - mu.exp - 18 + sq_exp[mod[i]];
      scale_mant[i] = (int)(sc.mant >> 1);
      scale_shift[i] = (int)clampi(-((int64_t)w_exp[i] + es_i + 13), -18, 48);
    }
  }
}

/* =============================================================================
 * LLR record of one RE
 * ============================================================================= */

/* Max-log weight of one level from its boundary distance, section 6 */
static int64_t maxlog_weight(int64_t l, int q, int k)
{
  int64_t mag = (l < 0) ? -l : l;
  int64_t cap = (int64_t)1 << (q - k - 1);
  int64_t j = (mag >> 13) + 1;
  if (j > cap) {
    j = cap;
  }
  int64_t sgn = (l > 0) - (l < 0);
  return j * l - sgn * j * (j - 1) * 4096;
}

/* Regions reached by the checked LLRs: per bits per axis, level, point count
 * and sign, counted only where the expected byte is neither zero nor
 * saturated, so that the weight is seen at the port */
static long long region_hits[5][4][9][2];
static long long boundary_hits[5];
static long long edge_hits[5];

void dm_clear_regions(void)
{
  memset(region_hits, 0, sizeof(region_hits));
  memset(boundary_hits, 0, sizeof(boundary_hits));
  memset(edge_hits, 0, sizeof(edge_hits));
}

/* Regions of q bits per axis that no visible LLR reached, plus one if no
 * exact point-count step or no |u| within 2^10 of 2^17 was reached */
int dm_region_misses(int q)
{
  int misses = 0;
  for (int k = 0; k < q; k++) {
    int cap = 1 << (q - k - 1);
    for (int j = 1; j <= cap; j++) {
      for (int sign = 0; sign < 2; sign++) {
        misses += (region_hits[q][k][j][sign] == 0);
      }
    }
  }
  misses += (q > 1 && boundary_hits[q] == 0);
  misses += (edge_hits[q] == 0);
  return misses;
}

static int llr_byte(int64_t w, int mant, int shift)
{
  return (int)clampi(rnd(w * (int64_t)mant, shift), -127, 127);
}

int dm_record(const long long *z_re, const long long *z_im, int m, const int *mod,
              const int *scale_mant, const int *scale_shift, const int *llr_mant,
              const int *llr_shift, const int *erase, int *bytes)
{
  int r = 0;
  for (int i = 0; i < m; i++) {
    int q = mod[i] + 1;
    int64_t lam[2][4];
    for (int part = 0; part < 2; part++) {
      int64_t z = part ? z_im[i] : z_re[i];
      int64_t zs = clampi(rnd(z, scale_shift[i]), -131072, 131071);
      int64_t u = rnd(zs * (int64_t)scale_mant[i], 17);
      lam[part][0] = u;
      for (int k = 1; k < q; k++) {
        int64_t prev = lam[part][k - 1];
        lam[part][k] = ((int64_t)1 << (q - k + 12)) - (prev < 0 ? -prev : prev);
      }
    }
    for (int k = 0; k < q; k++) {
      for (int part = 0; part < 2; part++) {
        int64_t l = lam[part][k];
        int v = erase[i] ? 0 : llr_byte(maxlog_weight(l, q, k), llr_mant[i], llr_shift[i]);
        bytes[r++] = v;
        if (v != 0 && v != 127 && v != -127) {
          int64_t mag = (l < 0) ? -l : l;
          int64_t cap = (int64_t)1 << (q - k - 1);
          int64_t j = (mag >> 13) + 1;
          j = (j > cap) ? cap : j;
          region_hits[q][k][j][l < 0]++;
          if (mag != 0 && (mag & 8191) == 0 && (mag >> 13) < cap) {
            boundary_hits[q]++;
          }
        }
        if (!erase[i] && k == 0 && (l >= 130048 || l <= -130048)) {
          edge_hits[q]++;
        }
      }
    }
  }
  for (int b = r; b < 128; b++) {
    bytes[b] = 0;
  }
  return r;
}

/* =============================================================================
 * Stimulus
 * ============================================================================= */

/* Gain rows: kind 0 random, 1 some layers below mu_min, 2 negative and zero
 * diagonal, 3 large gains for saturation, 4 nearly diagonal (high SINR) */
void dm_make_k(int m, int kind, int mu_min, int *k_re, int *k_im)
{
  for (int i = 0; i < LAYERS; i++) {
    for (int j = 0; j < LAYERS; j++) {
      int re = 0;
      int im = 0;
      if (i < m && j < m) {
        if (i == j) {
          re = 20000 + dm_rand(52000);
          im = dm_rand(257) - 128;
        } else {
          re = dm_rand(6001) - 3000;
          im = dm_rand(6001) - 3000;
        }
      }
      k_re[i * LAYERS + j] = re;
      k_im[i * LAYERS + j] = im;
    }
  }
  if (kind == 1) {
    for (int i = 0; i < m; i += 3) {
      k_re[i * LAYERS + i] = dm_rand(2 * mu_min);
    }
  } else if (kind == 2 && m > 0) {
    k_re[0] = -5000;
    if (m > 1) {
      k_re[1 * LAYERS + 1] = 0;
      for (int j = 0; j < m; j++) {
        k_re[1 * LAYERS + j] = 0;
        k_im[1 * LAYERS + j] = 0;
      }
    }
  } else if (kind == 3) {
    for (int i = 0; i < m; i++) {
      k_re[i * LAYERS + i] = 65536 - dm_rand(2000);
    }
  } else if (kind == 4) {
    for (int i = 0; i < m; i++) {
      for (int j = 0; j < m; j++) {
        if (i != j) {
          k_re[i * LAYERS + j] = dm_rand(41) - 20;
          k_im[i * LAYERS + j] = dm_rand(41) - 20;
        }
      }
    }
  }
}

/* NR bits of one coordinate into a point in grid units */
static int nr_coordinate(const int *bits, int first, int q)
{
  int v = 1;
  for (int k = q - 1; k >= 1; k--) {
    int sign = 1 - 2 * bits[first + 2 * k];
    v = (1 << (q - k)) - sign * v;
  }
  return (1 - 2 * bits[first]) * v;
}

/* Filter outputs for random symbols: z = (mu x + n) 2^-w_exp, n complex
 * Gaussian with deviation sigma per part, in unit-energy terms */
void dm_make_z(int m, const int *mod, const int *k_re, const int *w_exp,
               double sigma, int *bits, long long *z_re, long long *z_im)
{
  static const double dm[4] = {0.7071067811865476, 0.31622776601683794,
                               0.1543033499620919, 0.07669649888473704};
  for (int i = 0; i < LAYERS; i++) {
    z_re[i] = 0;
    z_im[i] = 0;
    for (int b = 0; b < 8; b++) {
      bits[i * 8 + b] = 0;
    }
    if (i >= m) {
      continue;
    }
    int q = mod[i] + 1;
    for (int b = 0; b < 2 * q; b++) {
      bits[i * 8 + b] = dm_rand(2);
    }
    double mu = k_re[i * LAYERS + i] / 65536.0;
    double x_re = nr_coordinate(&bits[i * 8], 0, q) * dm[mod[i]];
    double x_im = nr_coordinate(&bits[i * 8], 1, q) * dm[mod[i]];
    double scale = ldexp(1.0, -w_exp[i]);
    double v_re = (mu * x_re + sigma * rng_gauss()) * scale;
    double v_im = (mu * x_im + sigma * rng_gauss()) * scale;
    double limit = ldexp(1.0, 39) - 1.0;
    v_re = (v_re > limit) ? limit : ((v_re < -limit) ? -limit : v_re);
    v_im = (v_im > limit) ? limit : ((v_im < -limit) ? -limit : v_im);
    z_re[i] = (long long)llround(v_re);
    z_im[i] = (long long)llround(v_im);
  }
}

/* =============================================================================
 * Directed coordinates
 * ============================================================================= */

/* Gain in Q2.16 between 0.5 and 1 whose grid scale has the largest mantissa,
 * so that u reaches close to 2^17 */
int dm_wide_gain(int mod)
{
  int best = 32768;
  int best_mant = -1;
  for (int kr = 32768; kr < 65536; kr++) {
    flt_t mu = nrm((uint64_t)kr);
    flt_t sc = nrm(recip(mu.mant) * sq_mant[mod]);
    int mant = (int)(sc.mant >> 1);
    if (mant > best_mant) {
      best_mant = mant;
      best = kr;
    }
  }
  return best;
}

/* One coordinate drawn from the whole range, the constellation, the points
 * and boundaries (multiples of 2^12 and their neighbours) or the edge of
 * the range of u */
static int64_t target_u(int q, int64_t reach)
{
  int64_t span = ((int64_t)1 << (q + 12)) + 8192;
  int64_t u;
  switch (dm_rand(4)) {
  case 0:
    u = (int64_t)dm_rand((int)(2 * reach + 1)) - reach;
    break;
  case 1:
    u = (int64_t)dm_rand((int)(2 * span + 1)) - span;
    break;
  case 2: {
    int n = (1 << q) + 2;
    u = ((int64_t)dm_rand(2 * n + 1) - n) * 4096 + (dm_rand(4) == 0 ? dm_rand(3) - 1 : 0);
    break;
  }
  default:
    u = reach - dm_rand(1024);
    u = dm_rand(2) ? u : -u;
    break;
  }
  return clampi(u, -reach, reach);
}

/* Filter outputs whose coordinates u are exactly the drawn targets. Returns
 * the number of targets that no z reached. */
int dm_make_target_z(int m, const int *mod, const int *scale_mant, const int *scale_shift,
                     int *bits, long long *z_re, long long *z_im)
{
  int misses = 0;
  for (int i = 0; i < LAYERS; i++) {
    z_re[i] = 0;
    z_im[i] = 0;
    for (int b = 0; b < 8; b++) {
      bits[i * 8 + b] = 0;
    }
    if (i >= m || scale_mant[i] == 0) {
      continue;
    }
    int64_t sm = scale_mant[i];
    int s = scale_shift[i];
    int64_t reach = rnd(131071 * sm, 17);
    for (int part = 0; part < 2; part++) {
      int64_t target = target_u(mod[i] + 1, reach);
      int64_t guess = (int64_t)llround((double)target * 131072.0 / (double)sm);
      int found = 0;
      int64_t z = 0;
      for (int64_t zs = guess - 3; zs <= guess + 3 && !found; zs++) {
        if (zs < -131072 || zs > 131071 || rnd(zs * sm, 17) != target) {
          continue;
        }
        if (s >= 0) {
          z = zs * ((int64_t)1 << s);
        } else if (zs % ((int64_t)1 << -s) == 0) {
          z = zs / ((int64_t)1 << -s);
        } else {
          continue;
        }
        int64_t zs_back = clampi(rnd(z, s), -131072, 131071);
        found = (z >= -((int64_t)1 << 39)) && (z < ((int64_t)1 << 39)) &&
                (rnd(zs_back * sm, 17) == target);
      }
      misses += !found;
      if (part) {
        z_im[i] = found ? z : 0;
      } else {
        z_re[i] = found ? z : 0;
      }
    }
  }
  return misses;
}

/* The weights of section 6 against ((u - s1)^2 - (u - s0)^2) / 4 over the
 * points of the constellation, s_b the nearest point whose bit is b, for
 * every u below 2^17 in magnitude. Returns the number of mismatches. */
int dm_check_weights(void)
{
  int mismatches = 0;
  for (int q = 1; q <= 4; q++) {
    int points = 1 << q;
    int64_t coordinate[16];
    int bits[16][8];
    for (int p = 0; p < points; p++) {
      memset(bits[p], 0, sizeof(bits[p]));
      for (int k = 0; k < q; k++) {
        bits[p][2 * k] = (p >> k) & 1;
      }
      coordinate[p] = (int64_t)nr_coordinate(bits[p], 0, q) * 4096;
    }
    for (int64_t u = -131071; u <= 131071; u++) {
      int64_t l = u;
      for (int k = 0; k < q; k++) {
        if (k > 0) {
          l = ((int64_t)1 << (q - k + 12)) - (l < 0 ? -l : l);
        }
        int64_t nearest[2] = {INT64_MAX, INT64_MAX};
        for (int p = 0; p < points; p++) {
          int64_t d = (u - coordinate[p]) * (u - coordinate[p]);
          int b = bits[p][2 * k];
          nearest[b] = (d < nearest[b]) ? d : nearest[b];
        }
        int64_t diff = nearest[1] - nearest[0];
        if (diff % 16384 != 0 || diff / 16384 != maxlog_weight(l, q, k)) {
          mismatches++;
        }
      }
    }
  }
  return mismatches;
}

#ifdef __cplusplus
}
#endif

/* =============================================================================
 * mtn_model_test.c
 * Reference model self-test
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"
#include "mtn_test_jobs.h"

/* ---------------------------------------------------------------------------
 * Memory image
 * ------------------------------------------------------------------------- */

static void test_memory(void)
{
  uint32_t data[16], back[16], strobe[2] = { 0x0000000Fu, 0x80000000u };
  int word;

  mtn_mem_reset();
  for (word = 0; word < 16; word++)
    data[word] = 0x01010101u * (uint32_t)(word + 1);
  mtn_mem_write_beat(0x12340040u, data, strobe);
  mtn_mem_read_beat(0x12340040u, back);
  expect(back[0] == data[0] && back[1] == 0 && back[15] == (data[15] & 0xFF000000u),
         "memory strobes select bytes");
  expect(mtn_mem_write_count(0x12340040u) == 1 && mtn_mem_write_count(0x12340044u) == 0 &&
         mtn_mem_write_count(0x1234007Fu) == 1, "memory counts written bytes");
  mtn_mem_write_beat(0x12340040u, data, strobe);
  expect(mtn_mem_write_count(0x12340041u) == 2, "memory counts a second write");
  mtn_mem_poke_beat(0x00000000u, data);
  expect(mtn_mem_read_word(0x3Cu) == data[15] && mtn_mem_write_count(0x3Cu) == 0,
         "memory poke is not counted");
  mtn_mem_clear_write_counts();
  expect(mtn_mem_write_count(0x12340040u) == 0 && mtn_mem_read_byte(0x12340040u) == 0x01,
         "memory clear keeps data");
  mtn_mem_reset();
  expect(mtn_mem_read_word(0x12340040u) == 0, "memory reset empties the image");
}

/* ---------------------------------------------------------------------------
 * Noiseless job through both paths
 * ------------------------------------------------------------------------- */

static void test_noiseless(void)
{
  job_spec_t spec = default_spec();
  int handle, errors, groups, retries, failures, flags;

  mtn_mem_reset();
  handle = build(&spec, 11, MTN_CHANNEL_RAYLEIGH, MTN_SNR_NOISELESS);
  expect(handle >= 0 && mtn_scenario_expected_status(handle) == MTN_STATUS_OK,
         "noiseless scenario builds");

  errors = mtn_scenario_double_sign_errors(handle);
  printf("  double path sign errors %d\n", errors);
  expect(errors == 0, "double path signs match the transmitted bits");

  errors = mtn_scenario_sign_mismatches(handle);
  printf("  bit-true against double sign mismatches %d\n", errors);
  expect(errors == 0, "bit-true signs agree with the double path");

  mtn_mem_clear_write_counts();
  expect(mtn_scenario_check(handle) > 0, "check fails on an empty image");
  mtn_mem_clear_write_counts();
  mtn_scenario_write_expected(handle);
  expect(mtn_scenario_check(handle) == 0, "check passes on the expected image");
  errors = mtn_scenario_sign_errors(handle);
  printf("  bit-true sign errors %d\n", errors);
  expect(errors == 0, "bit-true signs match the transmitted bits");

  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  expect(groups == 7 && retries == 0 && failures == 0 && (flags & ~MTN_FLAG_DIVERGENCE) == 0,
         "summary of a clean job");

  mtn_mem_poke_byte(OUTPUT_BASE + 5, (uint8_t)(mtn_mem_read_byte(OUTPUT_BASE + 5) ^ 0x40));
  expect(mtn_scenario_check(handle) == 1, "check finds a wrong byte");
  mtn_mem_poke_byte(OUTPUT_BASE + 5, (uint8_t)(mtn_mem_read_byte(OUTPUT_BASE + 5) ^ 0x40));

  {
    uint32_t data[16] = { 0 }, strobe[2] = { 1u << 20, 0u };
    uint32_t again = REPORT_BASE + 64u;

    /* Byte 1044 lies in the gap after symbol 0 */
    mtn_mem_write_beat(OUTPUT_BASE + 1024u, data, strobe);
    strobe[0] = 1u;
    expect(mtn_scenario_check(handle) == 1, "check finds a stray byte");
    mtn_mem_read_beat(again, data);
    mtn_mem_write_beat(again, data, strobe);
    expect(mtn_scenario_check(handle) == 2, "check finds a byte written twice");
  }
  mtn_scenario_release(handle);
}

/* ---------------------------------------------------------------------------
 * Bit-true matrices against the double path
 * ------------------------------------------------------------------------- */

static double relative_error_k(const mtn_group_fixed_t *fixed, const mtn_group_double_t *ideal,
                               int M)
{
  double error = 0.0, norm = 0.0;
  int i, j;

  for (i = 0; i < M; i++)
    for (j = 0; j < M; j++) {
      double re = fixed->k[i][j].re / 65536.0 - ideal->k[i][j].re;
      double im = fixed->k[i][j].im / 65536.0 - ideal->k[i][j].im;
      error += re * re + im * im;
      norm += ideal->k[i][j].re * ideal->k[i][j].re + ideal->k[i][j].im * ideal->k[i][j].im;
    }
  return sqrt(error / norm);
}

static double relative_error_w(const mtn_group_fixed_t *fixed, const mtn_group_double_t *ideal,
                               int M, int N)
{
  double error = 0.0, norm = 0.0;
  int i, n;

  for (i = 0; i < M; i++)
    for (n = 0; n < N; n++) {
      double scale = ldexp(1.0, fixed->w_exp[i]);
      double re = fixed->w[i][n].re * scale - ideal->w[i][n].re;
      double im = fixed->w[i][n].im * scale - ideal->w[i][n].im;
      error += re * re + im * im;
      norm += ideal->w[i][n].re * ideal->w[i][n].re + ideal->w[i][n].im * ideal->w[i][n].im;
    }
  return sqrt(error / norm);
}

static void test_matrices(void)
{
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  job_spec_t spec = default_spec();
  mtn_job_t job;
  double worst_k = 0.0, worst_w = 0.0;
  int handle, g;

  mtn_mem_reset();
  handle = build(&spec, 5, MTN_CHANNEL_RAYLEIGH, 2000);
  mtn_scenario_job(handle, &job);
  for (g = 0; g < job.G; g++) {
    double error;
    mtn_fixed_group(&job, g, &fixed);
    mtn_double_group(&job, g, &ideal);
    error = relative_error_k(&fixed, &ideal, job.M);
    worst_k = error > worst_k ? error : worst_k;
    error = relative_error_w(&fixed, &ideal, job.M, job.N);
    worst_w = error > worst_w ? error : worst_w;
  }
  printf("  worst relative error of K %.2e, of W %.2e\n", worst_k, worst_w);
  expect(worst_k < 1e-3, "bit-true K follows the double path");
  expect(worst_w < 1e-3, "bit-true W follows the double path");
  mtn_scenario_release(handle);
}

static void test_cholesky(void)
{
  static mtn_group_fixed_t fixed;
  job_spec_t spec = default_spec();
  mtn_job_t job;
  double worst_product = 0.0, worst_inverse = 0.0;
  int handle, kind, g, i, j, k, retried = 0;

  spec.layers = 16;
  spec.load_step = 64;
  for (kind = 0; kind < 2; kind++) {
    /* Collinear layers without a noise term need loading */
    if (kind == 1)
      spec.noise = 0;
    mtn_mem_reset();
    handle = build(&spec, 31, kind ? MTN_CHANNEL_COLLINEAR : MTN_CHANNEL_RAYLEIGH, 1000);
    mtn_scenario_job(handle, &job);
    for (g = 0; g < job.G; g++) {
      double load;
      mtn_fixed_group(&job, g, &fixed);
      load = fixed.retries ? ldexp(spec.load_step, 4 * fixed.retries - 16) : 0.0;
      retried += fixed.retries > 0 && !fixed.failed;
      for (i = 0; i < job.M; i++) {
        double inverse = ldexp((double)fixed.rinv_mant[i], fixed.rinv_exp[i] - 17);
        double error = fabs(inverse * fixed.l[i][i].re / 65536.0 - 1.0);
        worst_inverse = error > worst_inverse ? error : worst_inverse;
        for (j = 0; j <= i; j++) {
          double re = 0.0, im = 0.0;
          for (k = 0; k <= j; k++) {
            re += (fixed.l[i][k].re * (double)fixed.l[j][k].re +
                   fixed.l[i][k].im * (double)fixed.l[j][k].im) / 4294967296.0;
            im += (fixed.l[i][k].im * (double)fixed.l[j][k].re -
                   fixed.l[i][k].re * (double)fixed.l[j][k].im) / 4294967296.0;
          }
          re -= fixed.a[i][j].re / 65536.0 + (i == j ? load : 0.0);
          im -= fixed.a[i][j].im / 65536.0;
          error = sqrt(re * re + im * im);
          worst_product = error > worst_product ? error : worst_product;
        }
      }
    }
    mtn_scenario_release(handle);
  }
  printf("  worst |L L^H - a_hat - delta| %.2e, worst |l_ii / l_ii - 1| %.2e, %d loaded groups\n",
         worst_product, worst_inverse, retried);
  expect(retried > 0 && worst_product < 1e-4, "bit-true L L^H matches the loaded matrix");
  expect(worst_inverse < 1e-4, "bit-true reciprocal matches the diagonal");
}

static void test_llr_values(void)
{
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  job_spec_t spec = default_spec();
  mtn_job_t job;
  mtn_c32_t y[MTN_MAX_ANTENNAS];
  mtn_c64_t z[MTN_MAX_LAYERS];
  int8_t record[128];
  double llrs[128], worst = 0.0;
  int handle, g, t, k, bit, compared = 0;

  spec.llr_scale = 16;
  spec.subcarriers = 60;
  mtn_mem_reset();
  handle = build(&spec, 41, MTN_CHANNEL_RAYLEIGH, 0);
  mtn_scenario_job(handle, &job);
  for (g = 0; g < job.G; g++) {
    mtn_fixed_group(&job, g, &fixed);
    mtn_double_group(&job, g, &ideal);
    for (t = 0; t < job.T; t++)
      for (k = g * job.S; k < g * job.S + mtn_job_group_size(&job, g); k++) {
        mtn_job_read_y(&job, t, k, y);
        mtn_fixed_apply(&job, &fixed, y, z);
        mtn_fixed_demap_re(&job, &fixed, z, record);
        mtn_double_llrs(&job, &ideal, y, llrs);
        for (bit = 0; bit < job.R; bit++) {
          double error = fabs(record[bit] - llrs[bit]) / (1.0 + 0.01 * fabs(llrs[bit]));
          if (fabs(llrs[bit]) > 120.0)
            continue;
          compared++;
          worst = error > worst ? error : worst;
        }
      }
  }
  printf("  %d LLRs compared, worst |bit-true - double| / (1 + |double| / 100) %.2f\n",
         compared, worst);
  expect(compared > 1000 && worst < 1.5, "bit-true LLR values follow the double path");
  mtn_scenario_release(handle);
}

/* ---------------------------------------------------------------------------
 * Max-log LLRs
 * ------------------------------------------------------------------------- */

#define MAXLOG_LIMIT (1 << 17)

typedef struct {
  int counts[4][2][8];
} regions_t;

/* Nested distance L_k of bit k at u, in units of d_m */
static double nested_distance(double u, int levels, int level)
{
  int k;

  for (k = 1; k <= level; k++)
    u = (double)(1 << (levels - k)) - fabs(u);
  return u;
}

/* Side of the nearest boundary of bit k and the number of points from the
 * nearest point to it, clipped at the constellation edge */
static void count_region(regions_t *regions, double u, int levels, int level)
{
  double distance = nested_distance(u, levels, level);
  int steps = (int)floor(fabs(distance) / 2.0) + 1;
  int widest = 1 << (levels - level - 1);

  regions->counts[level][distance < 0.0][(steps > widest ? widest : steps) - 1]++;
}

static int least_region(const regions_t *regions, int levels)
{
  int least = 1 << 30, level, side, step;

  for (level = 0; level < levels; level++)
    for (side = 0; side < 2; side++)
      for (step = 0; step < 1 << (levels - level - 1); step++)
        if (regions->counts[level][side][step] < least)
          least = regions->counts[level][side][step];
  return least;
}

static void print_regions(const regions_t *regions, int levels)
{
  int level, side, step;

  printf("   ");
  for (level = 0; level < levels; level++) {
    printf(" b%d", level);
    for (side = 0; side < 2; side++)
      for (step = 0; step < 1 << (levels - level - 1); step++)
        printf(" %c%d:%d", side ? '-' : '+', step + 1, regions->counts[level][side][step]);
  }
  printf("\n");
}

/* One axis value of W_k against the brute-force search, both in units of
 * d_m, and in the inner region also against the nested form */
static void compare_axis(int64_t u, int bits, regions_t *regions, double *worst,
                         double *worst_inner)
{
  double coordinate = ldexp((double)u, -12);
  double values[4];
  int64_t w[4];
  int levels = bits / 2, level, axis;

  mtn_fixed_axis_maxlog(u, levels, w);
  for (axis = 0; axis < 2; axis++) {
    mtn_double_axis_maxlog(coordinate, bits, axis, values);
    for (level = 0; level < levels; level++) {
      double nested = nested_distance(coordinate, levels, level);
      *worst = fmax(*worst, fabs(ldexp((double)w[level], -12) - values[level]));
      if (fabs(nested) < 2.0)
        *worst_inner = fmax(*worst_inner, fabs(nested - values[level]));
      if (axis == 0)
        count_region(regions, coordinate, levels, level);
    }
  }
}

static void test_maxlog_values(void)
{
  static const char *names[4] = { "QPSK", "16-QAM", "64-QAM", "256-QAM" };
  int64_t w[4];
  int order;

  /* Worked cases of the formula */
  mtn_fixed_axis_maxlog(-12247, 2, w);
  expect(w[0] == -16302 && w[1] == -4055, "16-QAM at u = -2.99 gives W_0 = -3.98");
  mtn_fixed_axis_maxlog(15 * 4096, 4, w);
  expect(w[0] == 64 * 4096 && w[1] == -16 * 4096 && w[2] == -4 * 4096 && w[3] == -4096,
         "256-QAM at u = 15 gives W_0 = 64 and W_1 = -16");

  /* Every u of the range in steps of 13, and each multiple of 2^12 with
   * its neighbours, where regions meet */
  for (order = 0; order < 4; order++) {
    regions_t regions;
    double worst = 0.0, worst_inner = 0.0;
    int bits = 2 + 2 * order, levels = 1 + order, least;
    int64_t u, point;

    memset(&regions, 0, sizeof(regions));
    for (u = -MAXLOG_LIMIT + 1; u < MAXLOG_LIMIT; u += 13)
      compare_axis(u, bits, &regions, &worst, &worst_inner);
    for (point = -31; point <= 31; point++)
      for (u = point * 4096 - 1; u <= point * 4096 + 1; u++)
        compare_axis(u, bits, &regions, &worst, &worst_inner);
    least = least_region(&regions, levels);
    printf("  %s: worst |W_k / 2^12 - max-log| %.2e, inner region against the nested form "
           "%.2e, fewest points in a region %d\n", names[order], worst, worst_inner, least);
    print_regions(&regions, levels);
    expect(worst <= ldexp(1.0, -12) && least >= 100,
           "bit-true W_k equals the brute-force max-log value in every region of every bit");
    expect(worst_inner < 1e-9,
           "brute-force max-log equals the nested form, sign included, in the inner region");
  }
}

/* Uplink at N = 32, M = 2, 28 dB and llr_scale 1/256, every LLR of both
 * paths, and the regions of the compared ones */
static void test_maxlog_scenarios(void)
{
  static const uint32_t modulations[3] = { 0x5u, 0xAu, 0xFu };
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  int order;

  for (order = 0; order < 3; order++) {
    job_spec_t spec = default_spec();
    regions_t regions;
    mtn_job_t job;
    mtn_c32_t y[MTN_MAX_ANTENNAS];
    mtn_cd_t u[MTN_MAX_LAYERS];
    uint8_t record[MTN_RECORD_BYTES];
    double llrs[MTN_RECORD_BYTES], worst = -1000.0;
    int levels = 2 + order, handle, g, t, k, i, b, compared = 0, saturated = 0, least;

    spec.antenna_code = 1;
    spec.layers = 2;
    spec.group_size = 6;
    spec.subcarriers = 96;
    spec.modulation = modulations[order];
    spec.noise = mtn_noise_field_for_snr(2800);
    spec.llr_scale = 1;
    memset(&regions, 0, sizeof(regions));
    mtn_mem_reset();
    handle = build(&spec, 61 + (uint32_t)order, MTN_CHANNEL_RAYLEIGH, 2800);
    mtn_scenario_job(handle, &job);
    for (g = 0; g < job.G; g++) {
      mtn_fixed_group(&job, g, &fixed);
      if (!mtn_double_group(&job, g, &ideal))
        continue;
      for (t = 0; t < job.T; t++)
        for (k = g * job.S; k < g * job.S + mtn_job_group_size(&job, g); k++) {
          mtn_fixed_re(&job, &fixed, t, k, record);
          mtn_job_read_y(&job, t, k, y);
          mtn_double_llrs(&job, &ideal, y, llrs);
          mtn_double_coordinates(&job, &ideal, y, u);
          for (i = 0; i < job.M; i++)
            for (b = 0; b < 2 * levels; b++) {
              int at = i * 2 * levels + b;
              double excess = fabs((int8_t)record[at] - llrs[at]) - (1.5 + 0.02 * fabs(llrs[at]));
              if (fabs(llrs[at]) >= 127.0) {
                saturated++;
                continue;
              }
              worst = fmax(worst, excess);
              compared++;
              count_region(&regions, b % 2 ? u[i].im : u[i].re, levels, b / 2);
            }
        }
    }
    least = least_region(&regions, levels);
    printf("  %d-QAM: %d LLRs compared, %d saturated, worst excess over 1.5 + 2%% %.2f, "
           "fewest in a region %d\n", 1 << (2 * levels), compared, saturated, worst, least);
    print_regions(&regions, levels);
    expect(compared > 1000 && worst <= 0.0 && least >= 8,
           "bit-true LLRs follow the max-log double path in every region at 28 dB");
    mtn_scenario_release(handle);
  }
}

/* ---------------------------------------------------------------------------
 * Former against A_used = L L^H, in double precision
 * ------------------------------------------------------------------------- */

typedef struct {
  double worst_w;
  double worst_k;
  int    groups;
} former_error_t;

/* Row error of W relative to its row norm and entry error of K, with
 * A_used = L L^H 2^(16 + e_a) from the bit-true factor. Rows whose true W
 * is zero are measured against the largest row norm of the group. */
static void former_errors(const mtn_job_t *job, int group_index, const mtn_group_fixed_t *fixed,
                          former_error_t *result)
{
  static mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  mtn_cd_t linv[MTN_MAX_LAYERS][MTN_MAX_LAYERS], inverse[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_cd_t g[MTN_MAX_LAYERS][MTN_MAX_LAYERS], w[MTN_MAX_LAYERS][MTN_MAX_ANTENNAS];
  double es = job->es / 32768.0, scale = ldexp(1.0, -(16 + fixed->a_exp));
  double row_norm[MTN_MAX_LAYERS], largest_norm = 0.0;
  int M = job->M, N = job->N;
  int i, j, k, n;

  mtn_job_read_h(job, group_index, h);

  /* L^-1 in units of a_hat */
  memset(linv, 0, sizeof(linv));
  for (j = 0; j < M; j++) {
    linv[j][j].re = 65536.0 / fixed->l[j][j].re;
    for (i = j + 1; i < M; i++) {
      double re = 0.0, im = 0.0;
      for (k = j; k < i; k++) {
        re += fixed->l[i][k].re / 65536.0 * linv[k][j].re - fixed->l[i][k].im / 65536.0 * linv[k][j].im;
        im += fixed->l[i][k].re / 65536.0 * linv[k][j].im + fixed->l[i][k].im / 65536.0 * linv[k][j].re;
      }
      linv[i][j].re = -re * 65536.0 / fixed->l[i][i].re;
      linv[i][j].im = -im * 65536.0 / fixed->l[i][i].re;
    }
  }

  /* A_used^-1 and G */
  for (i = 0; i < M; i++)
    for (j = 0; j < M; j++) {
      double re = 0.0, im = 0.0;
      for (k = 0; k < M; k++) {
        re += linv[k][i].re * linv[k][j].re + linv[k][i].im * linv[k][j].im;
        im += linv[k][i].re * linv[k][j].im - linv[k][i].im * linv[k][j].re;
      }
      inverse[i][j].re = re * scale;
      inverse[i][j].im = im * scale;
      re = im = 0.0;
      for (n = 0; n < N; n++) {
        re += (double)h[n][i].re * h[n][j].re + (double)h[n][i].im * h[n][j].im;
        im += (double)h[n][i].re * h[n][j].im - (double)h[n][i].im * h[n][j].re;
      }
      g[i][j].re = re;
      g[i][j].im = im;
    }

  /* K entries */
  for (i = 0; i < M; i++)
    for (j = 0; j < M; j++) {
      double re = 0.0, im = 0.0, error;
      for (k = 0; k < M; k++) {
        re += inverse[i][k].re * g[k][j].re - inverse[i][k].im * g[k][j].im;
        im += inverse[i][k].re * g[k][j].im + inverse[i][k].im * g[k][j].re;
      }
      error = hypot(fixed->k[i][j].re / 65536.0 - es * re, fixed->k[i][j].im / 65536.0 - es * im);
      result->worst_k = error > result->worst_k ? error : result->worst_k;
    }

  /* W rows */
  for (i = 0; i < M; i++) {
    row_norm[i] = 0.0;
    for (n = 0; n < N; n++) {
      double re = 0.0, im = 0.0;
      for (k = 0; k < M; k++) {
        re += inverse[i][k].re * h[n][k].re + inverse[i][k].im * h[n][k].im;
        im += inverse[i][k].im * h[n][k].re - inverse[i][k].re * h[n][k].im;
      }
      w[i][n].re = es * re;
      w[i][n].im = es * im;
      row_norm[i] += w[i][n].re * w[i][n].re + w[i][n].im * w[i][n].im;
    }
    row_norm[i] = sqrt(row_norm[i]);
    largest_norm = row_norm[i] > largest_norm ? row_norm[i] : largest_norm;
  }
  for (i = 0; i < M; i++) {
    double error = 0.0, scale_w = ldexp(1.0, fixed->w_exp[i]);
    for (n = 0; n < N; n++) {
      double re = fixed->w[i][n].re * scale_w - w[i][n].re;
      double im = fixed->w[i][n].im * scale_w - w[i][n].im;
      error += re * re + im * im;
    }
    error = sqrt(error) / (row_norm[i] > 0.0 ? row_norm[i] : largest_norm);
    result->worst_w = error > result->worst_w ? error : result->worst_w;
  }
  result->groups++;
}

static void test_former_accuracy(void)
{
  static const int codes[4] = { 2, 2, 1, 0 };
  static const int layer_counts[4] = { 16, 8, 16, 8 };
  static mtn_group_fixed_t fixed;
  former_error_t plain = { 0.0, 0.0, 0 }, zero = { 0.0, 0.0, 0 };
  mtn_job_t job;
  int run, g;

  for (run = 0; run < 8; run++) {
    job_spec_t spec = default_spec();
    int kind = run < 4 ? MTN_CHANNEL_RAYLEIGH : MTN_CHANNEL_ZERO_COL;
    int handle;

    spec.antenna_code = codes[run % 4];
    spec.layers = layer_counts[run % 4];
    spec.subcarriers = 48;
    spec.symbols = 1;
    spec.group_size = 4;
    spec.es = run % 2 ? 16384u : 32768u;
    spec.noise = mtn_noise_field_for_snr(run % 4 < 2 && run < 4 ? 3500 : 1000);
    mtn_mem_reset();
    handle = build(&spec, (uint32_t)(200 + run), kind, MTN_SNR_NOISELESS);
    mtn_scenario_job(handle, &job);
    for (g = 0; g < job.G; g++) {
      mtn_fixed_group(&job, g, &fixed);
      if (!fixed.failed)
        former_errors(&job, g, &fixed, kind == MTN_CHANNEL_RAYLEIGH ? &plain : &zero);
    }
    mtn_scenario_release(handle);
  }
  printf("  former, %d groups: worst W row error %.2e, K entry error %.2e\n", plain.groups,
         plain.worst_w, plain.worst_k);
  printf("  former, %d zero-column groups: worst W row error %.2e, K entry error %.2e\n",
         zero.groups, zero.worst_w, zero.worst_k);
  expect(plain.groups > 40 && plain.worst_w < ldexp(1.0, -8) && plain.worst_k < ldexp(1.0, -8),
         "former within 2^-8 of A_used");
  expect(zero.groups > 40 && zero.worst_w < ldexp(1.0, -5) && zero.worst_k < ldexp(1.0, -5),
         "former with a zero column within 2^-5 of A_used");
}

/* ---------------------------------------------------------------------------
 * SINR at 20 dB, N = 64, M = 8
 * ------------------------------------------------------------------------- */

static void test_sinr(void)
{
  job_spec_t spec = default_spec();
  int handle, layer, worst = 0;

  spec.subcarriers = 240;
  spec.symbols = 1;
  spec.group_size = 12;
  mtn_mem_reset();
  handle = build(&spec, 20, MTN_CHANNEL_RAYLEIGH, 2000);
  for (layer = 0; layer < spec.layers; layer++) {
    int ideal = mtn_scenario_sinr_centi_db(handle, layer, 0);
    int fixed = mtn_scenario_sinr_centi_db(handle, layer, 1);
    int difference = abs(fixed - ideal);
    printf("  layer %d SINR double %.2f dB, bit-true %.2f dB\n", layer, ideal / 100.0,
           fixed / 100.0);
    worst = difference > worst ? difference : worst;
  }
  printf("  largest SINR difference %.2f dB\n", worst / 100.0);
  expect(worst <= 20, "bit-true SINR within 0.2 dB of the double path at 20 dB");
  mtn_scenario_release(handle);
}

/* ---------------------------------------------------------------------------
 * Corner channels and refused jobs
 * ------------------------------------------------------------------------- */

static int same_columns(int first, int second, int zero)
{
  uint32_t base;
  int n, group;

  for (group = 0; group < 7; group++)
    for (n = 0; n < 64; n++) {
      base = ESTIMATE_BASE + 4096u * (uint32_t)group + 64u * (uint32_t)n;
      if (zero && mtn_mem_read_word(base + 4u * (uint32_t)second) != 0)
        return 0;
      if (!zero && mtn_mem_read_word(base + 4u * (uint32_t)first) !=
                   mtn_mem_read_word(base + 4u * (uint32_t)second))
        return 0;
      if (mtn_mem_read_word(base) == 0)
        return 0;
    }
  return 1;
}

static void test_corners(void)
{
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  job_spec_t spec = default_spec();
  mtn_job_t job;
  int handle, groups, retries, failures, flags, report_phi;

  /* Collinear layers, no noise term, loading needed */
  spec.noise = 0;
  spec.load_step = 1;
  mtn_mem_reset();
  handle = build(&spec, 3, MTN_CHANNEL_COLLINEAR, MTN_SNR_NOISELESS);
  expect(same_columns(0, 1, 0), "collinear channel repeats column 0");
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  printf("  collinear: %d groups, %d retries, %d failures\n", groups, retries, failures);
  expect(retries >= 1 && failures == 0 && (flags & MTN_FLAG_RETRY), "collinear layers retry with loading");
  mtn_scenario_write_expected(handle);
  expect(mtn_scenario_check(handle) == 0, "collinear job checks clean");
  mtn_scenario_release(handle);

  /* Zero column without loading fails every group */
  spec.load_step = 0;
  mtn_mem_reset();
  handle = build(&spec, 4, MTN_CHANNEL_ZERO_COL, MTN_SNR_NOISELESS);
  expect(same_columns(1, 1, 1), "zero-column channel clears column 1");
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  expect(failures == groups &&
         (flags & ~MTN_FLAG_DIVERGENCE) == (MTN_FLAG_RETRY | MTN_FLAG_FAILED | MTN_FLAG_ERASED) &&
         retries == 2 * groups && mtn_scenario_sign_errors(handle) == 0,
         "zero column fails and erases");
  mtn_scenario_write_expected(handle);
  mtn_scenario_job(handle, &job);
  mtn_fixed_group(&job, 0, &fixed);
  mtn_double_group(&job, 0, &ideal);
  report_phi = mtn_mem_read_byte(REPORT_BASE + 6) | mtn_mem_read_byte(REPORT_BASE + 7) << 8;
  printf("  zero column: phi %.3f, double %.3f\n", report_phi / 256.0, ideal.phi);
  expect(mtn_scenario_check(handle) == 0 &&
         (mtn_mem_read_byte(REPORT_BASE + 2) & 0x7F) == (MTN_INV_CHOLESKY | 2 << 4 | 1 << 6) &&
         mtn_mem_read_byte(REPORT_BASE + 2) >> 7 == (report_phi >= 256) &&
         report_phi == (int)fixed.phi && fabs(report_phi / 256.0 - ideal.phi) < 0.02,
         "failed group report");
  expect(report_phi < 0xFFFF && isfinite(ideal.phi),
         "tiny row leaves phi to the other rows");
  mtn_scenario_release(handle);

  /* Erased layers without a failed group */
  spec = default_spec();
  spec.noise = mtn_noise_field_for_snr(1000);
  mtn_mem_reset();
  handle = build(&spec, 4, MTN_CHANNEL_ZERO_COL, MTN_SNR_NOISELESS);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  expect(failures == 0 && (flags & ~MTN_FLAG_DIVERGENCE) == MTN_FLAG_ERASED,
         "zero column with noise flags an erased layer");
  mtn_scenario_release(handle);

  spec = default_spec();
  spec.mu_min = 65535;
  mtn_mem_reset();
  handle = build(&spec, 5, MTN_CHANNEL_RAYLEIGH, 2000);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  expect(failures == 0 && (flags & ~MTN_FLAG_DIVERGENCE) == MTN_FLAG_ERASED,
         "low mu flags an erased layer");
  mtn_scenario_release(handle);

  /* Es and N0 both zero leave A empty, with exponent 0 */
  spec = default_spec();
  spec.es = 0;
  spec.noise = 0;
  mtn_mem_reset();
  handle = build(&spec, 6, MTN_CHANNEL_RAYLEIGH, 2000);
  {
    static mtn_group_fixed_t fixed;
    mtn_job_t job;
    mtn_scenario_job(handle, &job);
    mtn_fixed_group(&job, 0, &fixed);
    expect(fixed.a_exp == 0 && fixed.a[0][0].re == 0 && fixed.g_exp > 0 && fixed.failed &&
           fixed.report[3] == 0, "empty A has exponent 0 and fails");
  }
  mtn_scenario_release(handle);

  /* Strong channel clips the LLRs */
  spec = default_spec();
  mtn_mem_reset();
  handle = build(&spec, 6, MTN_CHANNEL_SATURATE, 0);
  mtn_scenario_write_expected(handle);
  expect(mtn_scenario_check(handle) == 0 && (int8_t)mtn_mem_read_byte(OUTPUT_BASE) != 0,
         "saturating channel job");
  mtn_scenario_release(handle);

  /* Refused descriptors write nothing */
  spec = default_spec();
  spec.sample_base = SAMPLE_BASE + 4;
  mtn_mem_reset();
  handle = build(&spec, 7, MTN_CHANNEL_RAYLEIGH, 2000);
  expect(mtn_scenario_expected_status(handle) == MTN_STATUS_DESC_ERROR &&
         mtn_scenario_check(handle) == 0, "misaligned base gives DESC_ERROR");
  mtn_scenario_release(handle);

  spec = default_spec();
  mtn_mem_reset();
  {
    uint32_t template_words[9], descriptor_words[16];
    make_job(&spec, template_words, descriptor_words);
    handle = mtn_scenario_build(9, template_words, descriptor_words, DESCRIPTOR_ADDR + 32u,
                                MTN_CHANNEL_RAYLEIGH, 2000);
  }
  expect(handle >= 0 && mtn_scenario_expected_status(handle) == MTN_STATUS_DESC_ERROR &&
         mtn_scenario_check(handle) == 0, "misaligned descriptor address gives DESC_ERROR");
  mtn_scenario_release(handle);

  spec = default_spec();
  spec.inverse_mode = 4;
  mtn_mem_reset();
  handle = build(&spec, 8, MTN_CHANNEL_RAYLEIGH, 2000);
  expect(mtn_scenario_expected_status(handle) == MTN_STATUS_DESC_ERROR &&
         mtn_scenario_check(handle) == 0, "undefined inverse mode gives DESC_ERROR");
  mtn_scenario_release(handle);
}

/* ---------------------------------------------------------------------------
 * Monitor, series inverses and routes
 * ------------------------------------------------------------------------- */

static void test_monitor(void)
{
  static const int codes[4] = { 0, 1, 2, 2 };
  static const int layer_counts[4] = { 4, 8, 8, 16 };
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  double worst = 0.0;
  int run, g, groups = 0, flags_ok = 1, divergent = 0;

  for (run = 0; run < 4; run++) {
    job_spec_t spec = default_spec();
    mtn_job_t job;
    int handle;

    spec.antenna_code = codes[run];
    spec.layers = layer_counts[run];
    spec.subcarriers = 48;
    spec.symbols = 1;
    spec.noise = mtn_noise_field_for_snr(run * 1000);
    mtn_mem_reset();
    handle = build(&spec, (uint32_t)(500 + run), MTN_CHANNEL_RAYLEIGH, MTN_SNR_NOISELESS);
    mtn_scenario_job(handle, &job);
    for (g = 0; g < job.G; g++) {
      double error;
      mtn_fixed_group(&job, g, &fixed);
      mtn_double_group(&job, g, &ideal);
      if (ideal.phi >= 255.0)
        continue;
      error = fabs(fixed.phi / 256.0 - ideal.phi) / (0.01 * ideal.phi + 2.0 / 256.0);
      worst = error > worst ? error : worst;
      flags_ok = flags_ok && fixed.divergent == (fixed.phi >= 256) && fixed.report[6] ==
                 (fixed.phi & 0xFF) && fixed.report[7] == fixed.phi >> 8 &&
                 (fixed.report[2] >> 7) == fixed.divergent;
      divergent += fixed.divergent;
      groups++;
    }
    mtn_scenario_release(handle);
  }
  printf("  monitor: %d groups, %d divergent, worst phi error %.2f of 1%% + 2 LSB\n", groups,
         divergent, worst);
  expect(groups > 40 && divergent > 0 && divergent < groups && worst <= 1.0,
         "bit-true phi follows the double path");
  expect(flags_ok, "divergent flag and report phi follow phi");

  /* Table entries of the bound, rounded up */
  expect(mtn_neumann_bound_q24(64, 16) == 155096042u && mtn_neumann_bound_q24(16, 2) == 15845149u,
         "Neumann bound constant in Q8.24");
}

static double relative_error(const mtn_group_fixed_t *fixed, const mtn_group_double_t *ideal,
                             int M, int N, double *k_error)
{
  double error = 0.0, norm = 0.0, k_sum = 0.0, k_norm = 0.0;
  int i, j, n;

  for (i = 0; i < M; i++) {
    double scale = ldexp(1.0, fixed->w_exp[i]);
    for (n = 0; n < N; n++) {
      double re = fixed->w[i][n].re * scale - ideal->w[i][n].re;
      double im = fixed->w[i][n].im * scale - ideal->w[i][n].im;
      error += re * re + im * im;
      norm += ideal->w[i][n].re * ideal->w[i][n].re + ideal->w[i][n].im * ideal->w[i][n].im;
    }
    for (j = 0; j < M; j++) {
      double re = fixed->k[i][j].re / 65536.0 - ideal->k[i][j].re;
      double im = fixed->k[i][j].im / 65536.0 - ideal->k[i][j].im;
      k_sum += re * re + im * im;
      k_norm += ideal->k[i][j].re * ideal->k[i][j].re + ideal->k[i][j].im * ideal->k[i][j].im;
    }
  }
  *k_error = sqrt(k_sum / k_norm);
  return sqrt(error / norm);
}

static void test_series(void)
{
  static const int modes[3] = { MTN_INV_MATCHED, MTN_INV_NEUMANN, MTN_INV_NEUMANN };
  static const int terms[3] = { 2, 2, 3 };
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  char name[128];
  int route;

  for (route = 0; route < 3; route++) {
    job_spec_t spec = default_spec();
    mtn_job_t job;
    double worst_w = 0.0, worst_k = 0.0;
    int handle, g, errors, mismatches, reports_ok = 1;

    spec.layers = 4;
    spec.modulation = 0;
    spec.inverse_mode = modes[route];
    spec.neumann_terms = terms[route];
    spec.es = route == 1 ? 24576u : 32768u;
    mtn_mem_reset();
    handle = build(&spec, (uint32_t)(600 + route), MTN_CHANNEL_RAYLEIGH, MTN_SNR_NOISELESS);
    mtn_scenario_job(handle, &job);
    for (g = 0; g < job.G; g++) {
      double k_error, w_error;
      mtn_fixed_group(&job, g, &fixed);
      mtn_double_group(&job, g, &ideal);
      w_error = relative_error(&fixed, &ideal, job.M, job.N, &k_error);
      worst_w = w_error > worst_w ? w_error : worst_w;
      worst_k = k_error > worst_k ? k_error : worst_k;
      reports_ok = reports_ok && (fixed.report[2] & 7) == modes[route] && !fixed.failed &&
                   fixed.terms == (route ? terms[route] : 1);
    }
    mtn_scenario_write_expected(handle);
    errors = mtn_scenario_sign_errors(handle);
    mismatches = mtn_scenario_sign_mismatches(handle);
    printf("  k %d: worst relative error of W %.2e, of K %.2e, %d sign errors, %d mismatches\n",
           route ? terms[route] : 1, worst_w, worst_k, errors, mismatches);
    snprintf(name, sizeof(name), "k %d follows the double path and keeps noiseless QPSK signs",
             route ? terms[route] : 1);
    expect(worst_w < 1e-3 && worst_k < 1e-3 && errors == 0 && mismatches == 0 &&
           mtn_scenario_check(handle) == 0 && reports_ok, name);
    mtn_scenario_release(handle);
  }

  /* A zero column erases its own layer and leaves the group standing */
  {
    job_spec_t spec = default_spec();
    int handle, groups, retries, failures, flags, g, masks_ok = 1;

    spec.inverse_mode = MTN_INV_NEUMANN;
    spec.noise = 0;
    mtn_mem_reset();
    handle = build(&spec, 610, MTN_CHANNEL_ZERO_COL, MTN_SNR_NOISELESS);
    mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
    mtn_scenario_write_expected(handle);
    for (g = 0; g < groups; g++)
      masks_ok = masks_ok && mtn_mem_read_byte(REPORT_BASE + 64u * (uint32_t)g + 4) == 0x02 &&
                 mtn_mem_read_byte(REPORT_BASE + 64u * (uint32_t)g + 5) == 0;
    expect(failures == 0 && retries == 0 && (flags & ~MTN_FLAG_DIVERGENCE) == MTN_FLAG_ERASED &&
           mtn_scenario_check(handle) == 0 && masks_ok &&
           (mtn_mem_read_byte(REPORT_BASE + 2) & 0x7F) == MTN_INV_NEUMANN,
           "series with a zero diagonal erases only that layer");
    mtn_scenario_release(handle);
  }
}

/* ---------------------------------------------------------------------------
 * Erased layers of the series
 * ------------------------------------------------------------------------- */

static uint32_t zero_column_mask(const mtn_job_t *job, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS])
{
  uint32_t mask = 0;
  int m, n;

  for (m = 0; m < job->M; m++) {
    int zero = 1;
    for (n = 0; n < job->N; n++)
      zero = zero && h[n][m].re == 0 && h[n][m].im == 0;
    mask |= (uint32_t)zero << m;
  }
  return mask;
}

/* Runs the series on the layers that are kept and compares every row of the
 * full group with it. Returns the number of differences. */
static int compare_reduced(const mtn_job_t *job, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                           uint32_t erased, const mtn_group_fixed_t *full)
{
  static mtn_c32_t kept_h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  static mtn_group_fixed_t kept;
  mtn_job_t reduced = *job;
  int index[MTN_MAX_LAYERS];
  int differences = 0;
  int i, j, n, count = 0;

  memset(kept_h, 0, sizeof(kept_h));
  for (i = 0; i < job->M; i++)
    if (!(erased >> i & 1u)) {
      for (n = 0; n < job->N; n++)
        kept_h[n][count] = h[n][i];
      index[count++] = i;
    }
  if (!count)
    return 0;

  reduced.M = count;
  memset(&kept, 0, sizeof(kept));
  kept.M = count;
  kept.N = job->N;
  mtn_fixed_gram(&reduced, kept_h, &kept);
  kept.terms = full->terms;
  mtn_fixed_neumann(&reduced, kept_h, &kept);

  differences += full->a_exp != kept.a_exp || full->g_exp != kept.g_exp;
  for (i = 0; i < count; i++) {
    int row = index[i];

    differences += full->w_exp[row] != kept.w_exp[i] ||
                   full->layer_shift[row] != kept.layer_shift[i] ||
                   full->w_norm[row] != kept.w_norm[i];
    for (j = 0; j < count; j++) {
      int column = index[j];
      differences += full->y[row][column].re != kept.y[i][j].re ||
                     full->y[row][column].im != kept.y[i][j].im ||
                     full->k[row][column].re != kept.k[i][j].re ||
                     full->k[row][column].im != kept.k[i][j].im;
    }
    for (n = 0; n < job->N; n++)
      differences += full->w[row][n].re != kept.w[i][n].re || full->w[row][n].im != kept.w[i][n].im;
  }
  return differences;
}

/* Row i of K against row i of Y times column j of G, at the row's own
 * exponent c_i = w_exp - shift. Uplink only, where w_exp is not moved to a
 * common exponent. */
static int gain_entry_wrong(const mtn_group_fixed_t *group, int M, int i, int j)
{
  int c = group->w_exp[i] - group->layer_shift[i];
  int shift = -16 - c - group->g_exp;
  int64_t re = 0, im = 0, limit = ((int64_t)1 << 17) - 1;
  int m;

  shift = shift < -20 ? -20 : shift > 60 ? 60 : shift;
  for (m = 0; m < M; m++) {
    re += (int64_t)group->y[i][m].re * group->g[m][j].re -
          (int64_t)group->y[i][m].im * group->g[m][j].im;
    im += (int64_t)group->y[i][m].re * group->g[m][j].im +
          (int64_t)group->y[i][m].im * group->g[m][j].re;
  }
  re = mtn_clamp(mtn_rnd(re, shift), -limit, limit);
  im = mtn_clamp(mtn_rnd(im, shift), -limit, limit);
  return group->k[i][j].re != re || group->k[i][j].im != im;
}

/* Row of an erased layer and its column of Y are zero, its column of K is
 * the product as for any entry, and the layer is erased */
static int erased_entries(const mtn_job_t *job, uint32_t erased, const mtn_group_fixed_t *group)
{
  int wrong = 0;
  int i, j, n;

  for (i = 0; i < job->M; i++)
    for (j = 0; j < job->M; j++) {
      if (erased >> i & 1u)
        wrong += group->k[i][j].re != 0 || group->k[i][j].im != 0;
      if ((erased >> i | erased >> j) & 1u)
        wrong += group->y[i][j].re != 0 || group->y[i][j].im != 0;
      if (!(erased >> i & 1u) && (erased >> j & 1u) && job->direction == MTN_DIRECTION_UPLINK)
        wrong += gain_entry_wrong(group, job->M, i, j);
    }
  for (i = 0; i < job->M; i++) {
    if (!(erased >> i & 1u))
      continue;
    wrong += group->w_norm[i] != 0;
    for (n = 0; n < job->N; n++)
      wrong += group->w[i][n].re != 0 || group->w[i][n].im != 0;
  }
  if (job->direction == MTN_DIRECTION_UPLINK)
    for (i = 0; i < job->M; i++)
      wrong += group->erased[i] != (int)(erased >> i & 1u);
  return wrong;
}

static void test_erased_layers(void)
{
  static const int modes[3] = { MTN_INV_MATCHED, MTN_INV_NEUMANN, MTN_INV_NEUMANN };
  static const int terms[3] = { 2, 2, 3 };
  static mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  char name[160];
  int route, direction;

  for (direction = 0; direction < 2; direction++)
    for (route = 0; route < 3; route++) {
      job_spec_t spec = default_spec();
      mtn_job_t job;
      double worst_w = 0.0, worst_k = 0.0;
      int singles = 0, pairs = 0, differences = 0, wrong = 0, failures_seen = 0;
      int handle, g, groups, retries, failures, flags;

      spec.direction = direction;
      spec.layers = 4;
      spec.group_size = 4;
      spec.subcarriers = 36;
      spec.modulation = 0;
      spec.noise = 0;
      spec.inverse_mode = modes[route];
      spec.neumann_terms = terms[route];
      spec.power_target = direction ? 64u * 4096u * 4096u : 0;
      mtn_mem_reset();
      handle = build(&spec, (uint32_t)(620 + 3 * direction + route), MTN_CHANNEL_ZERO_TWO,
                     MTN_SNR_NOISELESS);
      mtn_scenario_job(handle, &job);
      for (g = 0; g < job.G; g++) {
        double k_error, w_error;
        uint32_t erased;

        mtn_fixed_group(&job, g, &fixed);
        mtn_job_read_h(&job, g, h);
        erased = zero_column_mask(&job, h);
        singles += erased && !(erased & (erased - 1u));
        pairs += erased && (erased & (erased - 1u));
        differences += compare_reduced(&job, h, erased, &fixed);
        wrong += erased_entries(&job, erased, &fixed) + fixed.failed;
        if (!mtn_double_group(&job, g, &ideal))
          continue;
        w_error = relative_error(&fixed, &ideal, job.M, job.N, &k_error);
        worst_w = w_error > worst_w ? w_error : worst_w;
        worst_k = k_error > worst_k ? k_error : worst_k;
      }
      mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
      failures_seen = failures;
      mtn_scenario_write_expected(handle);
      printf("  %s k %d: %d groups with one and %d with two zero columns, worst relative error "
             "of W %.2e, of K %.2e\n",
             direction ? "downlink" : "uplink", route ? terms[route] : 1, singles, pairs, worst_w,
             worst_k);
      snprintf(name, sizeof(name),
               "%s k %d erases only the zero columns' layers, the others as without them",
               direction ? "downlink" : "uplink", route ? terms[route] : 1);
      expect(singles >= 3 && pairs >= 3 && differences == 0 && wrong == 0 && failures_seen == 0 &&
             worst_w < 1e-3 && worst_k < 1e-3 && mtn_scenario_check(handle) == 0, name);
      if (direction) {
        int leakage, power, spread, ideal_leakage, ideal_power, ideal_spread;

        mtn_scenario_downlink_quality(handle, 1, &leakage, &power, &spread);
        mtn_scenario_downlink_quality(handle, 0, &ideal_leakage, &ideal_power, &ideal_spread);
        printf("  downlink k %d: leakage %.2f dB (double %.2f dB), power %.2f dB\n",
               route ? terms[route] : 1, leakage / 100.0, ideal_leakage / 100.0, power / 100.0);
        snprintf(name, sizeof(name), "downlink k %d with erased layers keeps its power and leakage",
                 route ? terms[route] : 1);
        expect(abs(power) <= 10 && abs(leakage - ideal_leakage) <= 50, name);
      }
      mtn_scenario_release(handle);
    }

  /* A weak column above zero is erased by the floor, and its G column is not zero */
  {
    job_spec_t spec = default_spec();
    mtn_job_t job;
    int handle, n, i, d_weak, differences, wrong, leaks = 0;
    uint32_t column;

    spec.layers = 4;
    spec.modulation = 0;
    spec.noise = 0;
    spec.inverse_mode = MTN_INV_NEUMANN;
    mtn_mem_reset();
    handle = build(&spec, 640, MTN_CHANNEL_ZERO_ONE, MTN_SNR_NOISELESS);
    mtn_scenario_job(handle, &job);
    mtn_job_read_h(&job, 1, h);
    column = zero_column_mask(&job, h);
    for (n = 0; n < job.N; n++)
      mtn_mem_poke_word(job.estimate_base + job.group_stride + 64u * (uint32_t)n +
                          4u * (uint32_t)mtn_msb(column), 0x00050005u);
    mtn_job_read_h(&job, 1, h);
    mtn_fixed_group(&job, 1, &fixed);
    d_weak = fixed.a[mtn_msb(column)][mtn_msb(column)].re;
    differences = compare_reduced(&job, h, column, &fixed);
    wrong = erased_entries(&job, column, &fixed) + fixed.failed;
    for (i = 0; i < job.M; i++)
      leaks += fixed.k[i][mtn_msb(column)].re != 0 || fixed.k[i][mtn_msb(column)].im != 0;
    printf("  weak column: diagonal %d, G column entry %d, %d rows of K with its leak\n", d_weak,
           fixed.g[0][mtn_msb(column)].re, leaks);
    expect(zero_column_mask(&job, h) == 0 && d_weak > 0 && d_weak <= 16 && differences == 0 &&
           wrong == 0 && leaks > 0,
           "a weak column at the floor erases its row and leaks into the other rows of K");
    mtn_scenario_release(handle);
  }

  /* Two layers, both columns zero in every third group */
  for (direction = 0; direction < 2; direction++) {
    job_spec_t spec = default_spec();
    int handle, groups, retries, failures, flags;

    spec.direction = direction;
    spec.layers = 2;
    spec.group_size = 4;
    spec.subcarriers = 36;
    spec.modulation = 0;
    spec.noise = 0;
    spec.inverse_mode = MTN_INV_NEUMANN;
    spec.power_target = direction ? 64u * 4096u * 4096u : 0;
    mtn_mem_reset();
    handle = build(&spec, (uint32_t)(630 + direction), MTN_CHANNEL_ZERO_TWO, MTN_SNR_NOISELESS);
    mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
    mtn_scenario_write_expected(handle);
    snprintf(name, sizeof(name), "%s series fails a group only when every layer is erased",
             direction ? "downlink" : "uplink");
    expect(groups == 9 && failures == 3 && (flags & MTN_FLAG_FAILED) &&
           (mtn_mem_read_byte(REPORT_BASE + 64u * 2u + 2) & 0x40) &&
           !(mtn_mem_read_byte(REPORT_BASE + 64u * 1u + 2) & 0x40) &&
           mtn_scenario_check(handle) == 0, name);

    /* Every row tiny saturates phi */
    snprintf(name, sizeof(name), "%s group with every layer erased is divergent",
             direction ? "downlink" : "uplink");
    expect((mtn_mem_read_byte(REPORT_BASE + 64u * 2u + 2) & 0x80) &&
           mtn_mem_read_byte(REPORT_BASE + 64u * 2u + 6) == 0xFF &&
           mtn_mem_read_byte(REPORT_BASE + 64u * 2u + 7) == 0xFF &&
           !(mtn_mem_read_byte(REPORT_BASE + 64u * 1u + 7) == 0xFF &&
             mtn_mem_read_byte(REPORT_BASE + 64u * 1u + 6) == 0xFF), name);
    mtn_scenario_release(handle);
  }
}

static int count_modes(int handle, int mode, int fallback)
{
  static mtn_group_fixed_t fixed;
  mtn_job_t job;
  int g, count = 0;

  mtn_scenario_job(handle, &job);
  for (g = 0; g < job.G; g++) {
    mtn_fixed_group(&job, g, &fixed);
    count += fixed.mode == mode && fixed.fallback == fallback &&
             (fixed.report[2] & 7) == mode && ((fixed.report[2] >> 3) & 1) == fallback;
  }
  return count;
}

static void test_routes(void)
{
  job_spec_t spec = default_spec();
  mtn_job_t job;
  int handle, groups, retries, failures, flags, taken, kept;

  /* Fallback sends the divergent groups of a forced series to Cholesky */
  spec.antenna_code = 2;
  spec.layers = 8;
  spec.inverse_mode = MTN_INV_NEUMANN;
  spec.neumann_terms = 3;
  spec.fallback_enable = 1;
  spec.subcarriers = 96;
  mtn_mem_reset();
  handle = build(&spec, 700, MTN_CHANNEL_RAYLEIGH, 2000);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  taken = count_modes(handle, MTN_INV_CHOLESKY, 1);
  kept = count_modes(handle, MTN_INV_NEUMANN, 0);
  mtn_scenario_write_expected(handle);
  printf("  fallback: %d of %d groups to Cholesky, %d kept\n", taken, groups, kept);
  expect(taken > 0 && kept > 0 && taken + kept == groups &&
         (flags & (MTN_FLAG_FALLBACK | MTN_FLAG_DIVERGENCE)) ==
           (MTN_FLAG_FALLBACK | MTN_FLAG_DIVERGENCE) && mtn_scenario_check(handle) == 0,
         "fallback routes exactly the divergent groups");
  mtn_scenario_release(handle);

  /* Without fallback every group stays on the series */
  spec.fallback_enable = 0;
  mtn_mem_reset();
  handle = build(&spec, 700, MTN_CHANNEL_RAYLEIGH, 2000);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  expect(count_modes(handle, MTN_INV_NEUMANN, 0) == groups && !(flags & MTN_FLAG_FALLBACK),
         "no fallback without the enable");
  mtn_scenario_release(handle);

  /* Auto with the bound met and phi below a, then the bound missed by one LSB */
  spec = default_spec();
  spec.layers = 4;
  spec.inverse_mode = MTN_INV_AUTO;
  spec.neumann_terms = 2;
  spec.neumann_tau = 0xFFFF;
  spec.neumann_level = 256;
  mtn_mem_reset();
  handle = build(&spec, 710, MTN_CHANNEL_RAYLEIGH, 2000);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  taken = count_modes(handle, MTN_INV_NEUMANN, 0);
  mtn_scenario_release(handle);
  spec.neumann_tau = (uint32_t)(mtn_neumann_bound_q24(64, 4) / 256u);
  spec.neumann_level = 256;
  mtn_mem_reset();
  handle = build(&spec, 710, MTN_CHANNEL_RAYLEIGH, 2000);
  kept = count_modes(handle, MTN_INV_CHOLESKY, 0);
  printf("  auto: %d of %d groups on the series, %d on Cholesky with tau %u\n", taken, groups,
         kept, (unsigned)spec.neumann_tau);
  mtn_scenario_job(handle, &job);
  expect(taken == groups && kept == groups && !mtn_fixed_bound_ok(&job),
         "auto follows the bound and phi");
  mtn_scenario_release(handle);

  /* Auto with a large phi: collinear layers */
  spec.neumann_tau = 0xFFFF;
  mtn_mem_reset();
  handle = build(&spec, 711, MTN_CHANNEL_COLLINEAR, 2000);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  expect(count_modes(handle, MTN_INV_CHOLESKY, 0) == groups, "auto takes Cholesky above a");
  mtn_scenario_release(handle);
}

/* ---------------------------------------------------------------------------
 * Downlink
 * ------------------------------------------------------------------------- */

static job_spec_t downlink_spec(void)
{
  job_spec_t spec = default_spec();

  spec.direction = MTN_DIRECTION_DOWNLINK;
  spec.layers = 8;
  spec.group_size = 6;
  spec.subcarriers = 36;
  spec.symbols = 3;
  spec.noise = mtn_noise_field_for_snr(2000);
  spec.power_target = 64u * 4096u * 4096u;
  return spec;
}

static void test_downlink(void)
{
  static mtn_group_fixed_t fixed;
  static mtn_group_double_t ideal;
  static mtn_cd_t p[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS];
  job_spec_t spec = downlink_spec();
  mtn_job_t job;
  double worst_sample = 0.0, worst_beta = 0.0;
  double level = sqrt((double)spec.power_target / 64.0);
  int handle, g, t, k, n, leakage, power, spread, image_leakage, image_power, image_spread;
  int groups, retries, failures, flags;

  mtn_mem_reset();
  handle = build(&spec, 800, MTN_CHANNEL_RAYLEIGH, MTN_SNR_NOISELESS);
  mtn_scenario_job(handle, &job);
  expect(job.status == MTN_STATUS_OK && job.es == 0x8000u && job.R == 256,
         "downlink job runs with Es = 1 and 4N-byte records");

  /* Samples and beta against the double path */
  for (g = 0; g < job.G; g++) {
    double beta, fixed_beta, error;
    uint32_t word;

    mtn_fixed_group(&job, g, &fixed);
    mtn_double_precoder(&job, g, &ideal, p, &beta);
    word = (uint32_t)fixed.report[8] | (uint32_t)fixed.report[9] << 8 |
           (uint32_t)fixed.report[10] << 16 | (uint32_t)fixed.report[11] << 24;
    fixed_beta = ldexp((double)(word & 0x1FFFFu),
                       -13 - (int8_t)(word >> 24) - ((int)((word >> 17) & 0x7Fu) ^ 64) + 64);
    error = fabs(fixed_beta / beta - 1.0);
    worst_beta = error > worst_beta ? error : worst_beta;
    for (t = 0; t < job.T; t++)
      for (k = g * job.S; k < g * job.S + mtn_job_group_size(&job, g); k++) {
        mtn_c32_t s[MTN_MAX_LAYERS];
        mtn_cd_t x[MTN_MAX_ANTENNAS];
        uint8_t record[MTN_RECORD_BYTES];

        mtn_job_read_symbols(&job, t, k, s);
        mtn_double_downlink_re(&job, p, beta, s, x);
        mtn_fixed_downlink_re(&job, &fixed, s, record);
        for (n = 0; n < job.N; n++) {
          double re = (int16_t)(uint16_t)(record[4 * n] | record[4 * n + 1] << 8) - x[n].re;
          double im = (int16_t)(uint16_t)(record[4 * n + 2] | record[4 * n + 3] << 8) - x[n].im;
          error = sqrt(re * re + im * im) / (2.0 + 2e-3 * level);
          worst_sample = error > worst_sample ? error : worst_sample;
        }
      }
  }
  printf("  downlink: worst beta error %.2e, worst sample error %.2f of 2 + 0.2%% of RMS\n", worst_beta,
         worst_sample);
  expect(worst_beta < ldexp(1.0, -8) && worst_sample <= 1.0,
         "bit-true antenna samples follow the double path");

  mtn_mem_clear_write_counts();
  expect(mtn_scenario_check(handle) > 0, "downlink check fails on an empty image");
  mtn_scenario_write_expected(handle);
  expect(mtn_scenario_check(handle) == 0, "downlink check passes on the expected image");
  mtn_mem_poke_byte(OUTPUT_BASE + 4 * 64 + 2,
                    (uint8_t)(mtn_mem_read_byte(OUTPUT_BASE + 4 * 64 + 2) ^ 0x01));
  expect(mtn_scenario_check(handle) == 1, "downlink check finds a wrong sample byte");
  mtn_mem_poke_byte(OUTPUT_BASE + 4 * 64 + 2,
                    (uint8_t)(mtn_mem_read_byte(OUTPUT_BASE + 4 * 64 + 2) ^ 0x01));

  mtn_scenario_downlink_quality(handle, 1, &leakage, &power, &spread);
  mtn_scenario_downlink_quality(handle, 2, &image_leakage, &image_power, &image_spread);
  expect(leakage == image_leakage && power == image_power && spread == image_spread,
         "downlink figures from the image match the bit-true path");
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  expect(groups == 6 && failures == 0 && (flags & MTN_FLAG_ERASED) == 0 &&
         mtn_scenario_sign_errors(handle) == -1, "downlink summary");
  mtn_scenario_release(handle);

  /* The leakage figure sees the residual of a two-term series */
  spec.inverse_mode = MTN_INV_NEUMANN;
  spec.noise = 0;
  mtn_mem_reset();
  handle = build(&spec, 801, MTN_CHANNEL_RAYLEIGH, MTN_SNR_NOISELESS);
  mtn_scenario_downlink_quality(handle, 1, &leakage, &power, &spread);
  printf("  downlink Neumann k 2: leakage %.2f dB below signal, power %.3f dB\n", leakage / 100.0,
         power / 100.0);
  expect(leakage < 3500 && abs(power) <= 10, "series leakage shows in the figure");
  mtn_scenario_release(handle);

  /* Layers of unequal strength take one common exponent in both inverses */
  for (k = 0; k < 2; k++) {
    char name[128];

    spec = downlink_spec();
    spec.noise = 0;
    spec.inverse_mode = k ? MTN_INV_NEUMANN : MTN_INV_CHOLESKY;
    spec.neumann_terms = 3;
    spec.symbols = 14;
    mtn_mem_reset();
    handle = build(&spec, 804, MTN_CHANNEL_UNEQUAL, MTN_SNR_NOISELESS);
    mtn_scenario_downlink_quality(handle, 0, &leakage, &power, &spread);
    mtn_scenario_downlink_quality(handle, 1, &image_leakage, &image_power, &image_spread);
    printf("  unequal layers, %s: user gain spread %.2f dB double, %.2f dB bit-true\n",
           k ? "Neumann k 3" : "Cholesky", spread / 100.0, image_spread / 100.0);
    snprintf(name, sizeof(name), "%s downlink keeps the user gains of the double path",
             k ? "Neumann" : "Cholesky");
    expect(abs(image_spread - spread) <= 5 && abs(image_power) <= 1, name);
    mtn_scenario_release(handle);
  }

  /* A failed group sends zeros and reports its power */
  spec = downlink_spec();
  spec.noise = 0;
  mtn_mem_reset();
  handle = build(&spec, 802, MTN_CHANNEL_ZERO_COL, MTN_SNR_NOISELESS);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  mtn_scenario_write_expected(handle);
  expect(failures == groups && mtn_scenario_check(handle) == 0 &&
         mtn_mem_read_word(OUTPUT_BASE) == 0 && mtn_mem_read_word(REPORT_BASE + 8) == 0 &&
         (mtn_mem_read_byte(REPORT_BASE + 2) & 0x40), "failed downlink group writes zeros");
  mtn_scenario_release(handle);

  /* A zero target gives zero samples and no flag */
  spec = downlink_spec();
  spec.power_target = 0;
  mtn_mem_reset();
  handle = build(&spec, 803, MTN_CHANNEL_RAYLEIGH, MTN_SNR_NOISELESS);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  mtn_scenario_write_expected(handle);
  expect(failures == 0 && mtn_scenario_check(handle) == 0 && mtn_mem_read_word(OUTPUT_BASE) == 0 &&
         mtn_mem_read_word(REPORT_BASE + 12) != 0, "zero power target writes zeros");
  mtn_scenario_release(handle);
}

/* ---------------------------------------------------------------------------
 * Erased downlink layers
 * ------------------------------------------------------------------------- */

static int report_mask(int g)
{
  return mtn_mem_read_byte(REPORT_BASE + 64u * (uint32_t)g + 4) |
         mtn_mem_read_byte(REPORT_BASE + 64u * (uint32_t)g + 5) << 8;
}

/* Groups whose report has this mask and failed bit, and whose double path
 * gives the same mask */
static int groups_with_mask(int handle, int groups, int mask, int failed_bit)
{
  uint32_t words[16];
  int g, matching = 0;

  for (g = 0; g < groups; g++)
    matching += mtn_scenario_group_report(handle, g, words) == 0 &&
                words[1] == mtn_mem_read_word(REPORT_BASE + 64u * (uint32_t)g + 4) &&
                report_mask(g) == mask &&
                ((mtn_mem_read_byte(REPORT_BASE + 64u * (uint32_t)g + 2) >> 6) & 1) == failed_bit &&
                mtn_scenario_double_erased(handle, g) == mask;
  return matching;
}

static void test_downlink_erased(void)
{
  static const int modes[2] = { MTN_INV_NEUMANN, MTN_INV_CHOLESKY };
  char name[160];
  int route, handle, groups, retries, failures, flags, all;
  job_spec_t spec;

  /* Zero column of layer 1, alpha > 0 so Cholesky keeps the group */
  for (route = 0; route < 2; route++) {
    spec = downlink_spec();
    spec.layers = 6;
    spec.inverse_mode = modes[route];
    spec.neumann_terms = 2;
    spec.noise = route ? mtn_noise_field_for_snr(1000) : 0;
    mtn_mem_reset();
    handle = build(&spec, (uint32_t)(810 + route), MTN_CHANNEL_ZERO_COL, MTN_SNR_NOISELESS);
    mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
    mtn_scenario_write_expected(handle);
    printf("  downlink %s zero column: %d groups, %d failed, flags 0x%02x, mask 0x%04x\n",
           route ? "Cholesky" : "Neumann k 2", groups, failures, flags, report_mask(0));
    snprintf(name, sizeof(name),
             "downlink %s zero column sets mask bit 1 in every group and flag 2",
             route ? "Cholesky" : "Neumann k 2");
    expect(groups == 6 && failures == 0 && (flags & MTN_FLAG_ERASED) &&
           !(flags & MTN_FLAG_FAILED) && groups_with_mask(handle, groups, 0x2, 0) == groups &&
           mtn_scenario_check(handle) == 0, name);

    /* The check compares the mask */
    mtn_mem_poke_byte(REPORT_BASE + 4, (uint8_t)(mtn_mem_read_byte(REPORT_BASE + 4) ^ 0x04));
    snprintf(name, sizeof(name), "downlink %s check finds a wrong mask bit",
             route ? "Cholesky" : "Neumann k 2");
    expect(mtn_scenario_check(handle) == 1, name);
    mtn_scenario_release(handle);
  }

  /* alpha = 0 fails every Cholesky group of a zero column */
  spec = downlink_spec();
  spec.layers = 5;
  spec.noise = 0;
  mtn_mem_reset();
  handle = build(&spec, 812, MTN_CHANNEL_ZERO_COL, MTN_SNR_NOISELESS);
  mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
  mtn_scenario_write_expected(handle);
  all = (1 << spec.layers) - 1;
  expect(failures == groups && (flags & MTN_FLAG_ERASED) && (flags & MTN_FLAG_FAILED) &&
         groups_with_mask(handle, groups, all, 1) == groups && mtn_scenario_check(handle) == 0,
         "failed downlink group sets the mask bits of all M layers and flag 2");
  mtn_scenario_release(handle);

  /* A full channel erases nothing, also at T = 0 */
  for (route = 0; route < 2; route++) {
    spec = downlink_spec();
    spec.power_target = route ? 0 : spec.power_target;
    mtn_mem_reset();
    handle = build(&spec, (uint32_t)(813 + route), MTN_CHANNEL_RAYLEIGH, MTN_SNR_NOISELESS);
    mtn_scenario_summary(handle, &groups, &retries, &failures, &flags);
    mtn_scenario_write_expected(handle);
    snprintf(name, sizeof(name), "downlink Rayleigh channel%s gives a zero mask and no flag 2",
             route ? " at T = 0" : "");
    expect(failures == 0 && !(flags & MTN_FLAG_ERASED) &&
           groups_with_mask(handle, groups, 0, 0) == groups && mtn_scenario_check(handle) == 0,
           name);
    mtn_scenario_release(handle);
  }
}

/* ---------------------------------------------------------------------------
 * Es of one half and a full slot
 * ------------------------------------------------------------------------- */

static void test_es_half(void)
{
  job_spec_t spec = default_spec();
  int handle;

  spec.es = 16384;
  spec.modulation = 0xAAAAu;
  mtn_mem_reset();
  handle = build(&spec, 12, MTN_CHANNEL_RAYLEIGH, MTN_SNR_NOISELESS);
  mtn_scenario_write_expected(handle);
  expect(mtn_scenario_check(handle) == 0 && mtn_scenario_sign_errors(handle) == 0,
         "Es of one half keeps noiseless 64-QAM signs");
  mtn_scenario_release(handle);
}

static void test_full_slot(void)
{
  job_spec_t spec = default_spec();
  int handle, errors;

  spec.layers = 16;
  spec.group_size = 6;
  spec.subcarriers = 3276;
  spec.symbols = 14;
  spec.modulation = 0xFFFFFFFFu;
  mtn_mem_reset();
  handle = build(&spec, 1, MTN_CHANNEL_RAYLEIGH, MTN_SNR_NOISELESS);
  mtn_scenario_write_expected(handle);
  errors = mtn_scenario_check(handle);
  expect(errors == 0, "full slot checks clean");
  errors = mtn_scenario_sign_errors(handle);
  printf("  full slot sign errors %d\n", errors);
  expect(errors == 0, "full slot noiseless 256-QAM signs");
  mtn_scenario_release(handle);
}

/* ---------------------------------------------------------------------------
 * Reproducibility
 * ------------------------------------------------------------------------- */

static void test_seed(void)
{
  job_spec_t spec = default_spec();
  uint32_t first, second;
  int handle;

  mtn_mem_reset();
  handle = build(&spec, 99, MTN_CHANNEL_RAYLEIGH, 1500);
  first = mtn_mem_read_word(SAMPLE_BASE + 1000) ^ mtn_mem_read_word(ESTIMATE_BASE + 2000);
  mtn_scenario_release(handle);
  mtn_mem_reset();
  handle = build(&spec, 99, MTN_CHANNEL_RAYLEIGH, 1500);
  second = mtn_mem_read_word(SAMPLE_BASE + 1000) ^ mtn_mem_read_word(ESTIMATE_BASE + 2000);
  mtn_scenario_release(handle);
  expect(first == second && first != 0, "same seed gives the same scenario");
  printf("  noise field at 15 dB: %u\n", (unsigned)mtn_noise_field_for_snr(1500));
}

/* ---------------------------------------------------------------------------
 * Random templates
 * ------------------------------------------------------------------------- */

static void test_random_jobs(void)
{
  uint32_t state = 12345u;
  int run, clean = 0, sign_clean = 0, sign_runs = 0, runs = 80;

  for (run = 0; run < runs; run++) {
    job_spec_t spec = default_spec();
    int handle, noisy;

    state = state * 1664525u + 1013904223u;
    spec.antenna_code = (int)(state >> 8) % 3;
    spec.layers = 1 + (int)(state >> 12) % 16;
    spec.group_size = 2 + (int)(state >> 20) % 11;
    state = state * 1664525u + 1013904223u;
    spec.subcarriers = 1 + (int)(state >> 8) % 40;
    spec.symbols = 1 + (int)(state >> 16) % 3;
    spec.es = 8192u + (state >> 4) % 24576u;
    state = state * 1664525u + 1013904223u;
    spec.modulation = state;
    spec.load_step = (state >> 3) % 256u;
    spec.mu_min = (state >> 11) % 2048u;
    spec.llr_scale = 1u + (state >> 19) % 1024u;
    state = state * 1664525u + 1013904223u;
    spec.inverse_mode = (int)(state >> 8) % 4;
    spec.neumann_terms = (int)(state >> 12) % 4;
    spec.fallback_enable = (int)(state >> 14) % 2;
    spec.neumann_level = (state >> 16) % 1024u;
    spec.neumann_tau = 0xFFFFu - (state >> 20) % 4096u;
    spec.direction = run % 4 == 3;
    spec.power_target = 16u * (16u << spec.antenna_code) * 4096u * ((state >> 26) % 64u);
    noisy = run % 2;
    spec.noise = mtn_noise_field_for_snr(noisy ? 1500 : 3000);
    mtn_mem_reset();
    handle = build(&spec, (uint32_t)run, MTN_CHANNEL_RAYLEIGH, noisy ? 1500 : MTN_SNR_NOISELESS);
    mtn_scenario_write_expected(handle);
    if (mtn_scenario_check(handle) == 0)
      clean++;
    if (!noisy && !spec.direction && spec.inverse_mode == MTN_INV_CHOLESKY &&
        spec.layers * 2 <= (16 << spec.antenna_code)) {
      sign_runs++;
      if (mtn_scenario_sign_errors(handle) == 0)
        sign_clean++;
    }
    mtn_scenario_release(handle);
  }
  printf("  random jobs: %d of %d check clean, %d of %d without sign errors\n", clean, runs,
         sign_clean, sign_runs);
  expect(clean == runs, "random jobs in every mode check clean against their expected image");
  expect(sign_runs > 3 && sign_clean == sign_runs,
         "random noiseless Cholesky jobs with N >= 2M keep every sign");
}

int main(void)
{
  test_memory();
  test_noiseless();
  test_matrices();
  test_cholesky();
  test_llr_values();
  test_maxlog_values();
  test_maxlog_scenarios();
  test_former_accuracy();
  test_sinr();
  test_corners();
  test_monitor();
  test_series();
  test_erased_layers();
  test_routes();
  test_downlink();
  test_downlink_erased();
  test_seed();
  test_es_half();
  test_random_jobs();
  test_full_slot();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

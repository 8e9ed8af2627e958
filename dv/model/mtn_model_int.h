/* =============================================================================
 * mtn_model_int.h
 * Reference model internals shared between files
 * ============================================================================= */

#ifndef MTN_MODEL_INT_H
#define MTN_MODEL_INT_H

#include <stdint.h>

#include "mtn_model_ext.h"

/* ---------------------------------------------------------------------------
 * Sizes and codes
 * ------------------------------------------------------------------------- */

#define MTN_MAX_ANTENNAS   64
#define MTN_MAX_LAYERS     16
#define MTN_MAX_CARRIERS   3276
#define MTN_MAX_SYMBOLS    14
#define MTN_REPORT_BYTES   64
#define MTN_RECORD_BYTES   256

#define MTN_INV_MATCHED    0
#define MTN_INV_NEUMANN    1
#define MTN_INV_CHOLESKY   2
#define MTN_INV_AUTO       3

#define MTN_DIRECTION_UPLINK   0
#define MTN_DIRECTION_DOWNLINK 1

#define MTN_STATUS_OK          0
#define MTN_STATUS_DESC_ERROR  1
#define MTN_STATUS_UNSUPPORTED 6

typedef struct { int32_t re, im; } mtn_c32_t;
typedef struct { int64_t re, im; } mtn_c64_t;
typedef struct { double re, im; } mtn_cd_t;

/* ---------------------------------------------------------------------------
 * Job
 * ------------------------------------------------------------------------- */

typedef struct {
  /* template */
  int      direction;
  int      antenna_code;
  int      layers;
  int      group_size;
  int      inverse_mode;
  int      fallback_enable;
  int      neumann_terms;
  int      deadline_flag_only;
  uint32_t modulation;
  uint32_t es;
  uint32_t noise;
  uint32_t load_step;
  uint32_t mu_min;
  uint32_t llr_scale;
  uint32_t prior_scale;
  uint32_t neumann_level;
  uint32_t neumann_tau;
  uint32_t power_target;

  /* descriptor */
  uint32_t first_subcarrier;
  uint32_t subcarriers;
  uint32_t symbols;
  uint32_t sample_base;
  uint32_t sample_stride;
  uint32_t estimate_base;
  uint32_t group_stride;
  uint32_t output_base;
  uint32_t output_stride;
  uint32_t report_base;

  /* interference-rejection combining */
  int      irc_enable;
  int      span_length;
  uint32_t cov_load_step;
  uint32_t covariance_base;
  uint32_t span_stride;

  /* soft-input parallel interference cancellation */
  int      pic_enable;

  /* geometry */
  int N;
  int M;
  int S;
  int K;
  int T;
  int G;
  int R;
  int spans;
  int bits[MTN_MAX_LAYERS];
  int geometry_ok;
  int status;
} mtn_job_t;

void mtn_job_decode(const uint32_t template_words[8], const uint32_t descriptor_words[16],
                    mtn_job_t *job);
void mtn_job_decode_irc(uint32_t template_word8, const uint32_t descriptor_words[16],
                        mtn_job_t *job);
int  mtn_job_group_size(const mtn_job_t *job, int group);
void mtn_job_read_h(const mtn_job_t *job, int group, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS]);
void mtn_job_read_y(const mtn_job_t *job, int symbol, int subcarrier, mtn_c32_t y[MTN_MAX_ANTENNAS]);
void mtn_job_read_symbols(const mtn_job_t *job, int symbol, int subcarrier,
                          mtn_c32_t s[MTN_MAX_LAYERS]);
uint32_t mtn_job_record_addr(const mtn_job_t *job, int symbol, int subcarrier);
int  mtn_job_span_first(const mtn_job_t *job, int span);
int  mtn_job_span_groups(const mtn_job_t *job, int span);
uint32_t mtn_job_cov_row_addr(const mtn_job_t *job, int span, int row);
int  mtn_job_read_cov(const mtn_job_t *job, int span,
                      mtn_c32_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS]);

/* ---------------------------------------------------------------------------
 * Random streams
 * ------------------------------------------------------------------------- */

typedef struct {
  uint64_t state[4];
  int      has_spare;
  double   spare;
} mtn_rng_t;

void     mtn_rng_seed(mtn_rng_t *rng, uint32_t seed, uint64_t stream);
uint64_t mtn_rng_next(mtn_rng_t *rng);
double   mtn_rng_uniform(mtn_rng_t *rng);
double   mtn_rng_gaussian(mtn_rng_t *rng);

/* ---------------------------------------------------------------------------
 * Scenario
 * ------------------------------------------------------------------------- */

typedef struct {
  uint32_t  seed;
  int       kind;
  int       snr_centi_db;
  uint32_t  template_words[9];
  uint32_t  descriptor_addr;
  uint8_t  *labels;            /* [t][k][m] transmitted label, b0 in the MSB */
  int       label_symbols;
  int       label_subcarriers;
  int       label_layers;

  /* interference */
  int       interferers;
  int       inr_centi_db[MTN_MAX_INTERFERERS];
  int       cov_kind;
  int       irc_options;
  int       block_length;      /* groups that share interferer channels */
  double    noise_power;       /* N0 of the samples, squared sample units */
  mtn_cd_t *interference;      /* [group][interferer][antenna] channels */
} mtn_scenario_t;

mtn_scenario_t *mtn_scenario_get(int handle);
int  mtn_scenario_job(int handle, mtn_job_t *job);
int  mtn_scenario_has_labels(const mtn_scenario_t *scenario, const mtn_job_t *job);
int  mtn_scenario_label(const mtn_scenario_t *scenario, const mtn_job_t *job,
                        int symbol, int subcarrier, int layer);

/* ---------------------------------------------------------------------------
 * Estimator
 * ------------------------------------------------------------------------- */

typedef struct mtn_estimator mtn_estimator_t;

mtn_estimator_t *mtn_estimator_start(mtn_scenario_t *scenario, const mtn_job_t *job);
void mtn_estimator_group(mtn_estimator_t *estimator, const mtn_job_t *job, int group,
                         mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS]);
void mtn_estimator_re(mtn_estimator_t *estimator, const mtn_job_t *job, int group,
                      double re[MTN_MAX_ANTENNAS], double im[MTN_MAX_ANTENNAS]);
void mtn_estimator_finish(mtn_estimator_t *estimator);
const mtn_cd_t *mtn_scenario_interferer(const mtn_scenario_t *scenario, const mtn_job_t *job,
                                        int group, int interferer);
void mtn_scenario_true_cov(const mtn_scenario_t *scenario, const mtn_job_t *job, int group,
                           mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS]);

/* ---------------------------------------------------------------------------
 * Bit-true path
 * ------------------------------------------------------------------------- */

typedef struct {
  int M;
  int N;

  /* Gram */
  mtn_c32_t a[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_c32_t g[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  int       a_exp;
  int       g_exp;

  /* Cholesky */
  mtn_c32_t l[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  uint32_t  rinv_mant[MTN_MAX_LAYERS];
  int       rinv_exp[MTN_MAX_LAYERS];
  int       retries;
  int       failed;

  /* former */
  mtn_c32_t k[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_c32_t w[MTN_MAX_LAYERS][MTN_MAX_ANTENNAS];
  int       w_exp[MTN_MAX_LAYERS];
  int64_t   w_norm[MTN_MAX_LAYERS];

  /* monitor and route */
  uint32_t  phi;
  int       mode;
  int       terms;
  int       divergent;
  int       fallback;

  /* series inverse, in the former's row formats */
  mtn_c32_t y[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  int       layer_shift[MTN_MAX_LAYERS];

  /* normalizer */
  uint32_t  beta_mant;
  int       beta_shift;
  uint64_t  power_mant;
  int       power_exp;

  /* demapper */
  int       erased[MTN_MAX_LAYERS];
  uint32_t  scale_mant[MTN_MAX_LAYERS];
  int       scale_shift[MTN_MAX_LAYERS];
  uint32_t  llr_mant[MTN_MAX_LAYERS];
  int       llr_shift[MTN_MAX_LAYERS];
  int       sinr_state[MTN_MAX_LAYERS];  /* 0 zero, 1 finite, 2 infinite */
  uint32_t  sinr_mant[MTN_MAX_LAYERS];
  int       sinr_exp[MTN_MAX_LAYERS];
  uint16_t  sinr_word[MTN_MAX_LAYERS];
  uint8_t   report[MTN_REPORT_BYTES];

  /* IRC status, slot message and noise term */
  int       whitened;
  int       cov_retries;
  int       cov_failed;
  int       b_exponent;
  int       norm_shift;
  uint32_t  noise_mant[MTN_MAX_LAYERS];
  int       noise_exp[MTN_MAX_LAYERS];
} mtn_group_fixed_t;

/* ---------------------------------------------------------------------------
 * IRC bit-true path
 * ------------------------------------------------------------------------- */

/* Noise level of the whitened channel, template noise format */
#define MTN_WHITENED_NOISE (1u << 22)

/* Causes of a saturated span, which fails */
#define MTN_COV_INPUT_SATURATION   0x1
#define MTN_COV_WORKING_SATURATION 0x2

typedef struct {
  int       failed;
  int       saturated;         /* MTN_COV_*_SATURATION of a failed span */
  int       retries;
  int       exponent;
  int       steps[3];          /* step at which each attempt ended, N on success */
  mtn_c32_t linv[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS];
} mtn_cov_factor_t;

const mtn_cov_factor_t *mtn_fixed_covariance(const mtn_job_t *job, int span);
int64_t mtn_cov_load(const mtn_job_t *job, int attempt);
double mtn_cov_loading(const mtn_job_t *job, int span);
double mtn_cov_whitening_error(const mtn_job_t *job, int span);
void mtn_cov_scale(const mtn_job_t *job, const mtn_c32_t words[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS],
                   int e_r, int *p, int shifts[3]);
void mtn_fixed_whiten(const mtn_job_t *job, const mtn_cov_factor_t *factor,
                      mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                      mtn_c32_t white[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                      mtn_c32_t basis[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS], int *exponent,
                      int *norm_shift);
void mtn_fixed_noise_term(int64_t energy, int c, uint32_t *mant, int *exponent);
void mtn_fixed_fold(const mtn_job_t *job, mtn_group_fixed_t *group, int shifts[MTN_MAX_LAYERS]);

void mtn_fixed_gram(const mtn_job_t *job, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                    mtn_group_fixed_t *group);
void mtn_fixed_cholesky(const mtn_job_t *job, mtn_group_fixed_t *group);
void mtn_fixed_former(const mtn_job_t *job, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                      mtn_group_fixed_t *group);
void mtn_fixed_demap_group(const mtn_job_t *job, int group_index, mtn_group_fixed_t *group);
void mtn_fixed_apply(const mtn_job_t *job, const mtn_group_fixed_t *group,
                     const mtn_c32_t y[MTN_MAX_ANTENNAS], mtn_c64_t z[MTN_MAX_LAYERS]);
void mtn_fixed_axis_maxlog(int64_t u, int levels, int64_t w[4]);
void mtn_fixed_demap_re(const mtn_job_t *job, const mtn_group_fixed_t *group,
                        const mtn_c64_t z[MTN_MAX_LAYERS], int8_t *record);
int  mtn_fixed_group(const mtn_job_t *job, int group_index, mtn_group_fixed_t *group);
void mtn_fixed_re(const mtn_job_t *job, const mtn_group_fixed_t *group, int symbol,
                  int subcarrier, uint8_t *record);

void mtn_fixed_monitor(const mtn_job_t *job, mtn_group_fixed_t *group);
int  mtn_fixed_diagonal_recip(int64_t diagonal, int *position, uint64_t *reciprocal);
uint32_t mtn_neumann_bound_q24(int N, int M);
int  mtn_fixed_bound_ok(const mtn_job_t *job);
void mtn_fixed_neumann(const mtn_job_t *job, mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                       mtn_group_fixed_t *group);
void mtn_fixed_normalize_group(const mtn_job_t *job, int group_index, mtn_group_fixed_t *group);
void mtn_fixed_downlink_re(const mtn_job_t *job, const mtn_group_fixed_t *group,
                           const mtn_c32_t s[MTN_MAX_LAYERS], uint8_t *record);

/* ---------------------------------------------------------------------------
 * Double path
 * ------------------------------------------------------------------------- */

typedef struct {
  int      M;
  int      N;
  int      ok;

  /* monitor and route */
  double   phi;
  int      mode;
  int      terms;
  int      divergent;
  int      fallback;

  mtn_cd_t g[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_cd_t a[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_cd_t l[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_cd_t inverse[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_cd_t k[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_cd_t w[MTN_MAX_LAYERS][MTN_MAX_ANTENNAS];
  double   sinr[MTN_MAX_LAYERS];
  int      whitened;
} mtn_group_double_t;

int  mtn_double_group(const mtn_job_t *job, int group_index, mtn_group_double_t *group);
int  mtn_double_solve(const mtn_job_t *job, const mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                      mtn_group_double_t *group);
int  mtn_double_irc_solve(const mtn_job_t *job,
                          const mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                          const mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS],
                          mtn_group_double_t *group);
void mtn_double_span_cov(const mtn_job_t *job, int span,
                         mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS]);
double mtn_bound_constant(int N, int M);
void mtn_filter_sinr(const mtn_job_t *job, const mtn_cd_t w[MTN_MAX_LAYERS][MTN_MAX_ANTENNAS],
                     const mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                     const mtn_cd_t r[MTN_MAX_ANTENNAS][MTN_MAX_ANTENNAS], double *sinr);
void mtn_double_axis_maxlog(double u, int bits, int axis, double values[4]);
uint32_t mtn_double_coordinates(const mtn_job_t *job, const mtn_group_double_t *group,
                                const mtn_c32_t y[MTN_MAX_ANTENNAS], mtn_cd_t u[MTN_MAX_LAYERS]);
void mtn_double_llrs(const mtn_job_t *job, const mtn_group_double_t *group,
                     const mtn_c32_t y[MTN_MAX_ANTENNAS], double *llrs);

/* ---------------------------------------------------------------------------
 * Downlink
 * ------------------------------------------------------------------------- */

typedef struct {
  int      N;
  int      M;
  int      count;
  mtn_cd_t ss[MTN_MAX_LAYERS][MTN_MAX_LAYERS];
  mtn_cd_t sx[MTN_MAX_LAYERS][MTN_MAX_ANTENNAS];
} mtn_precoder_fit_t;

double mtn_downlink_target(const mtn_job_t *job);
int    mtn_double_precoder(const mtn_job_t *job, int group_index, mtn_group_double_t *group,
                           mtn_cd_t p[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS], double *beta);
void   mtn_double_downlink_re(const mtn_job_t *job,
                              mtn_cd_t p[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS], double beta,
                              const mtn_c32_t s[MTN_MAX_LAYERS], mtn_cd_t x[MTN_MAX_ANTENNAS]);
void   mtn_precoder_fit_clear(mtn_precoder_fit_t *fit, int N, int M);
void   mtn_precoder_fit_add(mtn_precoder_fit_t *fit, const mtn_c32_t s[MTN_MAX_LAYERS],
                            const mtn_cd_t x[MTN_MAX_ANTENNAS]);
int    mtn_precoder_fit_figures(mtn_precoder_fit_t *fit,
                                const mtn_c32_t h[MTN_MAX_ANTENNAS][MTN_MAX_LAYERS],
                                double *leakage_db, double *power, double *spread_db);

/* ---------------------------------------------------------------------------
 * Soft mapper of PIC
 * ------------------------------------------------------------------------- */

#define MTN_SOFT_CODES       128
#define MTN_SOFT_MAX_RES     (12 * MTN_MAX_SYMBOLS)
#define MTN_SOFT_FIFO_WORDS  12
#define MTN_SOFT_RHO_MIN     64
#define MTN_PRIOR_CHUNK_BEATS 26

typedef struct {
  int      seq;
  int      first;
  int      last;
  int      offset;
  uint8_t  data[64];
} mtn_prior_beat_t;

typedef struct {
  uint32_t scale;              /* s_j, unsigned Q1.17 */
  uint32_t inv_mant;
  int      inv_exp;
  uint32_t ratio_mant;
  int      ratio_exp;
} mtn_soft_const_t;

typedef struct {
  int              M;
  int              count;      /* n_g */
  uint32_t         fifo[MTN_SOFT_MAX_RES][MTN_SOFT_FIFO_WORDS];
  int32_t          xb_i[MTN_SOFT_MAX_RES][MTN_MAX_LAYERS];
  int32_t          xb_q[MTN_SOFT_MAX_RES][MTN_MAX_LAYERS];
  uint32_t         e[MTN_SOFT_MAX_RES][MTN_MAX_LAYERS];
  uint64_t         sum[MTN_MAX_LAYERS];
  uint32_t         average[MTN_MAX_LAYERS];
  uint32_t         rho[MTN_MAX_LAYERS];
  mtn_soft_const_t constants[MTN_MAX_LAYERS];
} mtn_soft_group_t;

/* Unit-energy e_j = E_j / Es, rho_j = Ebar_j / Es after the clamp */
typedef struct {
  int      M;
  int      count;
  mtn_cd_t xbar[MTN_SOFT_MAX_RES][MTN_MAX_LAYERS];
  double   e[MTN_SOFT_MAX_RES][MTN_MAX_LAYERS];
  double   average[MTN_MAX_LAYERS];
  double   rho[MTN_MAX_LAYERS];
  double   scale[MTN_MAX_LAYERS];
  double   inverse[MTN_MAX_LAYERS];
  double   ratio[MTN_MAX_LAYERS];
} mtn_soft_group_double_t;

/* Records and beats */
uint32_t mtn_prior_record_addr(const mtn_job_t *job, uint32_t base, uint32_t stride, int symbol,
                               int subcarrier);
int  mtn_soft_chunk_beats(const mtn_job_t *job, uint32_t base, uint32_t stride, int group,
                          int symbol, mtn_prior_beat_t beats[MTN_PRIOR_CHUNK_BEATS]);
int  mtn_soft_unpack(const mtn_job_t *job, int group, const mtn_prior_beat_t *beats, int count,
                     uint8_t *records);

/* Bit-true mapping */
void     mtn_soft_job_table(uint32_t prior_scale, uint32_t table[MTN_SOFT_CODES]);
int32_t  mtn_soft_t(const uint32_t table[MTN_SOFT_CODES], int8_t code);
void     mtn_fixed_soft_coordinate(int q, const int32_t t[4], int64_t *mean, int64_t *second,
                                   int64_t *variance, int32_t *xb);
void     mtn_fixed_soft_layer(int q, const int32_t t[8], int32_t *xb_i, int32_t *xb_q,
                              uint32_t *e);
void     mtn_fixed_soft_re(const mtn_job_t *job, const uint32_t table[MTN_SOFT_CODES],
                           const uint8_t *record, int32_t xb_i[MTN_MAX_LAYERS],
                           int32_t xb_q[MTN_MAX_LAYERS], uint32_t e[MTN_MAX_LAYERS]);
void     mtn_soft_fifo_word(const int32_t xb_i[MTN_MAX_LAYERS], const int32_t xb_q[MTN_MAX_LAYERS],
                            uint32_t word[MTN_SOFT_FIFO_WORDS]);
uint32_t mtn_fixed_soft_average(uint64_t sum, int count);
uint32_t mtn_fixed_soft_clamp(uint32_t average);
void     mtn_fixed_soft_constants(uint32_t rho, mtn_soft_const_t *constants);
int      mtn_fixed_soft_group(const mtn_job_t *job, uint32_t base, uint32_t stride, int group,
                              mtn_soft_group_t *out);

/* Double mapping, LLRs in nats */
double mtn_soft_prior_nats(int code, uint32_t prior_scale);
double mtn_soft_grid_energy(int q);
void   mtn_double_soft_coordinate(int q, const double llr[4], double *mean, double *second);
void   mtn_double_soft_layer(int q, const double llr[8], mtn_cd_t *xbar, double *e);
double mtn_double_soft_clamp(double average);
int    mtn_double_soft_group(const mtn_job_t *job, uint32_t base, uint32_t stride, int group,
                             mtn_soft_group_double_t *out);

/* Decoder priors */
int8_t mtn_prior_code(double llr_nats, uint32_t prior_scale);
int8_t mtn_prior_rescale(int8_t code, uint32_t llr_scale, uint32_t prior_scale);
void   mtn_prior_gaussian_record(const mtn_job_t *job, mtn_rng_t *rng,
                                 const int labels[MTN_MAX_LAYERS], double sigma_a,
                                 uint8_t *record);
int    mtn_prior_write_gaussian(int handle, uint32_t seed, double sigma_a, uint32_t base,
                                uint32_t stride);
int    mtn_prior_write_from_output(const mtn_job_t *earlier, const mtn_job_t *job, uint32_t base,
                                   uint32_t stride);

/* ---------------------------------------------------------------------------
 * Integer helpers
 * ------------------------------------------------------------------------- */

int64_t mtn_asr(int64_t value, int shift);
int64_t mtn_rnd(int64_t value, int shift);
int64_t mtn_clamp(int64_t value, int64_t low, int64_t high);
int64_t mtn_sat18(int64_t value);
int     mtn_msb(uint64_t value);
uint64_t mtn_recip(uint64_t xm);

/* ---------------------------------------------------------------------------
 * Memory internals
 * ------------------------------------------------------------------------- */

void mtn_mem_for_each_written(void (*visit)(uint32_t addr, int count, void *context),
                              void *context);

#endif

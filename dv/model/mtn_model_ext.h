/* =============================================================================
 * mtn_model_ext.h
 * Extra reference model exports
 * ============================================================================= */

#ifndef MTN_MODEL_EXT_H
#define MTN_MODEL_EXT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Scenarios at or above this SNR get no noise at all */
#define MTN_SNR_NOISELESS 20000

/* Returned by mtn_scenario_sinr_centi_db when there is no SINR to give */
#define MTN_SINR_NONE (-1000000)

/* Completion flags predicted by mtn_scenario_summary */
#define MTN_FLAG_RETRY      0x1
#define MTN_FLAG_FAILED     0x2
#define MTN_FLAG_ERASED     0x4
#define MTN_FLAG_DIVERGENCE 0x8
#define MTN_FLAG_FALLBACK   0x10
#define MTN_FLAG_COV_RETRY  0x40
#define MTN_FLAG_COV_FAILED 0x80

/* ---------------------------------------------------------------------------
 * Interference and covariance of IRC scenarios
 * ------------------------------------------------------------------------- */

#define MTN_MAX_INTERFERERS 4

/* The odd spans of kinds 3 to 5 have the last antenna's row and column
 * cleared and a diagonal word that underflows until the loading of the
 * attempt named. With full-scale words one or two retries need
 * cov_load_step >= 1, and a failure needs cov_load_step <= 500. The odd
 * spans of kind 6 pass every pivot check of attempt 0 and saturate the
 * working L^-1 at N >= 16. Those of kind 7 hold a word above the largest
 * diagonal, underflow in attempt 0 and pass attempt 1 when
 * cov_load_step >= 16384. Both fail as saturated spans. */
enum mtn_cov_kind {
  MTN_COV_ESTIMATED    = 0, /* sample covariance of the DMRS residuals, loaded */
  MTN_COV_NOISE        = 1, /* N0 I from the template's noise field           */
  MTN_COV_TRUE         = 2, /* interference plus noise as drawn               */
  MTN_COV_RETRY_ODD    = 3, /* as ESTIMATED, odd spans need one retry         */
  MTN_COV_FAIL_ODD     = 4, /* as ESTIMATED, odd spans fail                   */
  MTN_COV_RETRY2_ODD   = 5, /* as ESTIMATED, odd spans need two retries       */
  MTN_COV_SATURATE_ODD = 6, /* as ESTIMATED, odd spans saturate the L^-1 word */
  MTN_COV_INPUT_ODD    = 7  /* as ESTIMATED, odd spans saturate an input word */
};

/* Options of an IRC scenario, a bit mask */
#define MTN_IRC_PER_GROUP   0x1 /* interferer channels drawn per group        */
#define MTN_IRC_GAUSSIAN    0x2 /* interferer symbols Gaussian, not QPSK      */
#define MTN_IRC_SHORT_WORDS 0x4 /* covariance words 1 to 4 bits below full    */

/* ---------------------------------------------------------------------------
 * Memory bytes
 * ------------------------------------------------------------------------- */

uint8_t  mtn_mem_read_byte(uint32_t addr);
void     mtn_mem_poke_byte(uint32_t addr, uint8_t value);
uint32_t mtn_mem_read_word(uint32_t addr);
void     mtn_mem_poke_word(uint32_t addr, uint32_t value);
int      mtn_mem_write_count(uint32_t addr);

/* ---------------------------------------------------------------------------
 * Scenarios
 * ------------------------------------------------------------------------- */

/* Template noise field (Q24.8) of a Rayleigh scenario at this SNR. The SNR
 * is taken per receive antenna and layer, E|H_nm|^2 / N0 with unit-energy
 * symbols, where every channel part has a deviation of 512 sample units. */
uint32_t mtn_noise_field_for_snr(int snr_centi_db);

void mtn_scenario_release(int handle);

/* Per-interferer INRs and MTN_IRC_* options of the next build, after
 * mtn_scenario_set_irc, which sets every INR to its one value */
void mtn_scenario_set_irc_detail(const int inr_centi_db[4], int options);

/* Bytes written by a job that ended early against the model: every written
 * byte of its records and reports must be written once with its value. The
 * mismatches are printed and counted. */
int mtn_scenario_check_partial(int handle);

/* Expected job status: 0 OK or 1 DESC_ERROR */
int mtn_scenario_expected_status(int handle);

/* Completion record fields the model predicts for an OK job */
int mtn_scenario_summary(int handle, int *groups, int *retries, int *failures,
                         int *flags);

/* Counter increments of an OK IRC job: COV_RETRY_COUNT (every restart of a
 * span's factorization, two for a failed span) and COV_FALLBACK_COUNT
 * (groups of failed spans). Flags 6 and 7 come with mtn_scenario_summary. */
int mtn_scenario_irc_summary(int handle, int *cov_restarts, int *cov_fallbacks);

/* Expected report of one group as 16 little-endian words, whether or not
 * the job writes reports. Returns 0, or -1 for a bad handle or group. */
int mtn_scenario_group_report(int handle, int group, uint32_t words[16]);

/* Writes the expected records and reports as aligned 64-byte beats */
int mtn_scenario_write_expected(int handle);

/* Double path of one group: A, its Cholesky factor and its inverse, each
 * M x M complex, row major, real and imaginary parts interleaved.
 * Returns M, or a negative value for a bad handle or group. */
int mtn_scenario_double_group(int handle, int group, double *a, double *l,
                              double *inverse);

/* Route of one group in the double path: phi, the inverse used, the number
 * of series terms (1 for the matched filter) and the fallback bit. Returns
 * M, -2 when the inverse failed, or -1 for a bad handle or group. */
int mtn_scenario_double_route(int handle, int group, double *phi, int *mode, int *terms,
                              int *fallback);

/* Double path of one group: the inverse X and K (M x M) and W (M x N),
 * interleaved as above, and the SINR of each layer (M values). */
int mtn_scenario_double_filter(int handle, int group, double *inverse, double *gain,
                               double *filter, double *sinr);

/* Double path of one uplink RE: its R LLRs in codes before saturation
 * (SINR and Demapper Arithmetic, section 6), and the I and Q
 * coordinates of each layer in units of d_m, interleaved as above (M
 * values). A layer without gain has zero LLRs and coordinates. Returns R,
 * -2 when the group's inverse failed, or -1 for a bad handle or RE. */
int mtn_scenario_double_re(int handle, int symbol, int subcarrier, double *llrs,
                           double *coordinates);

/* Mean SINR of a layer in dB times 100, as mtn_scenario_sinr_centi_db,
 * over the groups whose double inverse exists and, for a Neumann series,
 * whose double phi is below 1. groups receives their count. */
int mtn_scenario_sinr_stable_centi_db(int handle, int layer, int bit_true, int *groups);

/* Downlink figures of use case 4 from the double path (source 0), the
 * bit-true path (1) or the antenna samples in the image (2). The precoder
 * of each group that is not failed is fitted by least squares to its layer
 * symbols and antenna samples, and the users receive H^T P. Each figure is
 * the worst over groups, in dB times 100: leakage_centi_db the smallest
 * ratio of a user's signal to its leakage, power_centi_db the power
 * ||P||_F^2 against power_target (signed, largest magnitude) and
 * spread_centi_db the ratio of the strongest to the weakest user gain,
 * which is 0 dB for zero forcing. Returns the number of groups measured,
 * or a negative value when there is nothing to measure. */
int mtn_scenario_downlink_quality(int handle, int source, int *leakage_centi_db,
                                  int *power_centi_db, int *spread_centi_db);

/* Double path of a downlink group: the precoder P (N x M, row major,
 * interleaved as above, in inverse sample units) and beta, so that the
 * antenna samples are beta P s with unit-energy symbols s. */
int mtn_scenario_double_precoder(int handle, int group, double *precoder, double *beta);

/* Erased-layer mask of a downlink group in the double path: every layer
 * when the precoder is absent, else the layers whose precoder column is
 * exactly zero. Returns -1 for a bad handle or group. */
int mtn_scenario_double_erased(int handle, int group);

/* Sign errors of the double path's LLRs against the transmitted bits */
int mtn_scenario_double_sign_errors(int handle);

/* LLR signs where the bit-true and double paths disagree */
int mtn_scenario_sign_mismatches(int handle);

/* ---------------------------------------------------------------------------
 * IRC figures
 * ------------------------------------------------------------------------- */

/* Covariance of a span as the job reads it from the image, or the true
 * interference-plus-noise covariance of a group, N x N, row major,
 * interleaved as above, in squared sample units. Returns N. */
int mtn_scenario_span_covariance(int handle, int span, double *covariance);
int mtn_scenario_true_covariance(int handle, int group, double *covariance);

/* SINR of the applied filter of a group against the true covariance, from
 * the double (0) or bit-true (1) path. plain = 1 detects the same samples
 * as a plain job. Returns M, -2 for a failed group, -1 otherwise. */
int mtn_scenario_true_sinr(int handle, int group, int bit_true, int plain, double *sinr);

/* Mean of that SINR over every layer and group in dB times 100 */
int mtn_scenario_true_sinr_centi_db(int handle, int bit_true, int plain);

/* Factor of a span by the Covariance Factor Arithmetic: retries (2 for a
 * failed span), failed, and the exponent of L^-1. Returns 0, or -1 for a
 * job without IRC or a bad span. */
int mtn_scenario_span_factor(int handle, int span, int *retries, int *failed, int *exponent);

/* Largest entry magnitude of L^-1 (R + load I) L^-H - I for a span, with
 * the bit-true L^-1, the span's covariance as read and the loading of the
 * attempt that succeeded. -1 for a failed span, -2 for a job without IRC
 * or a bad span. */
double mtn_scenario_span_whitening_error(int handle, int span);

/* Fewest cycles from the last covariance beat of a span to its L^-1 ready
 * (or its failure known), every attempt counted: the term cycles of each
 * step up to the one that ended the attempt, and one cycle per row copied
 * into the buffer. -1 for a job without IRC or a bad span. */
int mtn_scenario_span_ready_cycles(int handle, int span);

#ifdef __cplusplus
}
#endif

#endif

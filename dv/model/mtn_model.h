/* =============================================================================
 * mtn_model.h
 * Reference model and memory image, DPI interface
 * ============================================================================= */

#ifndef MTN_MODEL_H
#define MTN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ---------------------------------------------------------------------------
 * Memory image
 *
 * The image is sparse and byte addressed over 32 bits. Every byte written
 * through mtn_mem_write_beat is counted, so a check can prove that each
 * byte of a job's outputs was written exactly once and nothing else was.
 * Beats are 64 bytes, data[0] holds bytes 0..3 of the beat, little-endian.
 * ------------------------------------------------------------------------- */

void mtn_mem_reset(void);
void mtn_mem_read_beat(uint32_t addr, uint32_t data[16]);
void mtn_mem_write_beat(uint32_t addr, const uint32_t data[16], const uint32_t strb[2]);
void mtn_mem_poke_beat(uint32_t addr, const uint32_t data[16]);
void mtn_mem_clear_write_counts(void);

/* ---------------------------------------------------------------------------
 * Scenarios
 *
 * template_words are words 0..8 of a template as written over APB.
 * descriptor_words are the 16 descriptor words. A scenario draws channels,
 * symbols and noise from its seed and writes the descriptor, the channel
 * estimates and the samples into the image, and for a job with irc_enable
 * set the covariance of every span. It returns a handle >= 0, or a
 * negative value when the parameters are refused.
 *
 * mtn_scenario_set_irc sets the interferers and the covariance of the next
 * build only, which then returns to no interferer and an estimated
 * covariance. The interferers enter the samples of an uplink build whether
 * or not irc_enable is set. Their channels are drawn per span_length groups
 * (template word 8, bits 12:8, read even with irc_enable clear), so two
 * builds whose templates differ in irc_enable alone get the same samples.
 * A build of the same seed and template words 0 to 7 without interferers
 * gets the samples of the plain build.
 * ------------------------------------------------------------------------- */

enum mtn_channel_kind {
  MTN_CHANNEL_RAYLEIGH  = 0, /* i.i.d. Rayleigh                         */
  MTN_CHANNEL_COLLINEAR = 1, /* layers 0 and 1 share one channel column */
  MTN_CHANNEL_ZERO_COL  = 2, /* the channel column of layer 1 is zero   */
  MTN_CHANNEL_SATURATE  = 3, /* strong channel, noiseless, LLRs clip    */
  MTN_CHANNEL_UNEQUAL   = 4, /* layer m has amplitude 2^(-m/2)         */
  MTN_CHANNEL_ZERO_ONE  = 5, /* one zero column in groups 1, 4, 7, ...   */
  MTN_CHANNEL_ZERO_TWO  = 6, /* as ZERO_ONE, two in groups 2, 5, 8, ...  */
  MTN_CHANNEL_WEAK_ONE  = 7  /* odd groups: one column 2^-7 of layer 0's */
};

int mtn_scenario_build(uint32_t seed,
                       const uint32_t template_words[9],
                       const uint32_t descriptor_words[16],
                       uint32_t descriptor_addr,
                       int channel_kind,
                       int snr_centi_db);

/* cov_kind: 0 estimated from the DMRS residuals, 1 N0 I (template noise),
 * 2 true covariance, 3, 4 and 5 estimated with odd spans that need one
 * retry, fail, or need two retries, 6 and 7 with odd spans that saturate
 * the working L^-1 or an input word (mtn_cov_kind) */
void mtn_scenario_set_irc(int interferers, int inr_centi_db, int cov_kind);

/* ---------------------------------------------------------------------------
 * Checks
 *
 * mtn_scenario_check runs the bit-true model over the scenario's inputs as
 * they stand in the image, compares every LLR byte and report byte with
 * the image, and checks that every byte of the requested records and
 * reports was written exactly once and no other byte was written since the
 * last mtn_mem_clear_write_counts. It prints at most a few mismatches and
 * returns their total count (0 means pass).
 * mtn_scenario_sign_errors counts LLR signs that disagree with the
 * transmitted bits (noiseless scenarios).
 * ------------------------------------------------------------------------- */

int mtn_scenario_check(int handle);
int mtn_scenario_sign_errors(int handle);

/* Double-precision path: mean post-equalization SINR of a layer in dB,
 * times 100, over the scenario's groups. */
int mtn_scenario_sinr_centi_db(int handle, int layer, int bit_true);

#ifdef __cplusplus
}
#endif

#endif

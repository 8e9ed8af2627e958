/* =============================================================================
 * mtn_regs.h
 * Register offsets and fields for software
 * ============================================================================= */

#ifndef MTN_REGS_H
#define MTN_REGS_H

/* =============================================================================
 * Register offsets
 * ============================================================================= */

#define MTN_ID                      0x000u
#define MTN_VERSION                 0x004u
#define MTN_CTRL                    0x008u
#define MTN_STATUS                  0x00Cu
#define MTN_IRQ_ENABLE              0x010u
#define MTN_IRQ_STATUS              0x014u
#define MTN_SAMPLE_LEAD             0x018u
#define MTN_ESTIMATE_LEAD           0x01Cu
#define MTN_PUSH_CONFIG             0x020u
#define MTN_PUSH_DEADLINE           0x024u
#define MTN_PUSH_DESCRIPTOR         0x028u
#define MTN_ABORT                   0x02Cu
#define MTN_COMPLETION_COUNT        0x030u
#define MTN_COMPLETION_WORD0        0x034u
#define MTN_COMPLETION_WORD1        0x038u
#define MTN_COMPLETION_WORD2        0x03Cu
#define MTN_COMPLETION_POP          0x040u
#define MTN_JOB_COUNT               0x044u
#define MTN_ERROR_COUNT             0x048u
#define MTN_RETRY_COUNT             0x04Cu
#define MTN_FAILURE_COUNT           0x050u
#define MTN_FALLBACK_COUNT          0x054u
#define MTN_DEADLINE_MISS_COUNT     0x058u
#define MTN_COV_RETRY_COUNT         0x05Cu
#define MTN_COV_FALLBACK_COUNT      0x060u
#define MTN_IRC_LEAD                0x064u
#define MTN_FACTOR_LEAD             0x068u

#define MTN_ID_VALUE                0x4D544E31u
#define MTN_VERSION_VALUE           0x00010001u

/* =============================================================================
 * Templates
 * ============================================================================= */

#define MTN_TEMPLATES               8u
#define MTN_TEMPLATE_BASE           0x100u
#define MTN_TEMPLATE_STRIDE         0x040u
#define MTN_TEMPLATE_WORDS          9u
#define MTN_TEMPLATE_COMMIT_WORD    15u

#define MTN_TEMPLATE_WORD(t, w)     (MTN_TEMPLATE_BASE + (t) * MTN_TEMPLATE_STRIDE + (w) * 4u)
#define MTN_TEMPLATE_COMMIT(t)      MTN_TEMPLATE_WORD((t), MTN_TEMPLATE_COMMIT_WORD)

/* Word 0 */
#define MTN_TMPL_DIRECTION_SHIFT    0u
#define MTN_TMPL_DIRECTION_MASK     0x00000001u
#define MTN_TMPL_ANTENNAS_SHIFT     1u
#define MTN_TMPL_ANTENNAS_MASK      0x00000006u
#define MTN_TMPL_LAYERS_SHIFT       3u
#define MTN_TMPL_LAYERS_MASK        0x000000F8u
#define MTN_TMPL_GROUP_SIZE_SHIFT   8u
#define MTN_TMPL_GROUP_SIZE_MASK    0x00000F00u
#define MTN_TMPL_INVERSE_SHIFT      12u
#define MTN_TMPL_INVERSE_MASK       0x00007000u
#define MTN_TMPL_TERMS_SHIFT        15u
#define MTN_TMPL_TERMS_MASK         0x00018000u
#define MTN_TMPL_FALLBACK_SHIFT     17u
#define MTN_TMPL_FALLBACK_MASK      0x00020000u
#define MTN_TMPL_FLAG_ONLY_SHIFT    18u
#define MTN_TMPL_FLAG_ONLY_MASK     0x00040000u

#define MTN_DIRECTION_UPLINK        0u
#define MTN_DIRECTION_DOWNLINK      1u

#define MTN_ANTENNAS_16             0u
#define MTN_ANTENNAS_32             1u
#define MTN_ANTENNAS_64             2u

#define MTN_INVERSE_MATCHED         0u
#define MTN_INVERSE_NEUMANN         1u
#define MTN_INVERSE_CHOLESKY        2u
#define MTN_INVERSE_AUTO            3u

/* Word 1, two bits per layer */
#define MTN_TMPL_MODULATION_SHIFT(m) (2u * (m))
#define MTN_TMPL_MODULATION_MASK(m)  (0x3u << MTN_TMPL_MODULATION_SHIFT(m))

#define MTN_MODULATION_QPSK         0u
#define MTN_MODULATION_16QAM        1u
#define MTN_MODULATION_64QAM        2u
#define MTN_MODULATION_256QAM       3u

/* Words 2 to 7 */
#define MTN_TMPL_ES_WORD            2u
#define MTN_TMPL_ES_MASK            0x0000FFFFu
#define MTN_TMPL_NOISE_WORD         3u
#define MTN_TMPL_ALPHA_WORD         3u
#define MTN_TMPL_NOISE_FRAC_BITS    8u
#define MTN_TMPL_LOAD_WORD          4u
#define MTN_TMPL_LOAD_STEP_SHIFT    0u
#define MTN_TMPL_LOAD_STEP_MASK     0x0000FFFFu
#define MTN_TMPL_MU_MIN_SHIFT       16u
#define MTN_TMPL_MU_MIN_MASK        0xFFFF0000u
#define MTN_TMPL_NEUMANN_WORD       5u
#define MTN_TMPL_LEVEL_SHIFT        0u
#define MTN_TMPL_LEVEL_MASK         0x0000FFFFu
#define MTN_TMPL_TAU_SHIFT          16u
#define MTN_TMPL_TAU_MASK           0xFFFF0000u
#define MTN_TMPL_LLR_SCALE_WORD     6u
#define MTN_TMPL_LLR_SCALE_MASK     0x0000FFFFu
#define MTN_TMPL_POWER_WORD         7u

/* Word 8, interference-rejection combining. span_length and cov_load_step
 * are ignored while irc_enable is clear */
#define MTN_TMPL_IRC_WORD           8u
#define MTN_TMPL_IRC_ENABLE_SHIFT   0u
#define MTN_TMPL_IRC_ENABLE_MASK    0x00000001u
#define MTN_TMPL_SPAN_LENGTH_SHIFT  8u
#define MTN_TMPL_SPAN_LENGTH_MASK   0x00001F00u
#define MTN_TMPL_SPAN_LENGTH_MAX    16u
#define MTN_TMPL_COV_LOAD_SHIFT     16u
#define MTN_TMPL_COV_LOAD_MASK      0xFFFF0000u

/* Downlink: Es is taken as 1.0, word 3 is alpha in Q24.8 and word 7 is the
 * power target in squared output units, unsigned 32-bit */
#define MTN_TMPL_ES_ONE             0x8000u
#define MTN_TMPL_POWER_MASK         0xFFFFFFFFu

/* =============================================================================
 * Control, status and interrupts
 * ============================================================================= */

#define MTN_CTRL_DRAIN              0x00000001u
#define MTN_CTRL_QUIESCE            0x00000002u
#define MTN_CTRL_FLUSH              0x00000004u

#define MTN_STATUS_BUSY             0x00000001u
#define MTN_STATUS_DRAINED          0x00000002u
#define MTN_STATUS_QUIESCED         0x00000004u
#define MTN_STATUS_QUEUED_SHIFT     8u
#define MTN_STATUS_QUEUED_MASK      0x00001F00u
#define MTN_STATUS_RESERVED_SHIFT   16u
#define MTN_STATUS_RESERVED_MASK    0x003F0000u

#define MTN_IRQ_JOB_DONE            0x00000001u
#define MTN_IRQ_JOB_ERROR           0x00000002u
#define MTN_IRQ_PUSH_REFUSED        0x00000004u
#define MTN_IRQ_DESC_ERROR          0x00000008u
#define MTN_IRQ_READ_ERROR          0x00000010u
#define MTN_IRQ_WRITE_ERROR         0x00000020u
#define MTN_IRQ_DRAINED             0x00000040u
#define MTN_IRQ_QUIESCED            0x00000080u
#define MTN_IRQ_ABORT_IGNORED       0x00000100u
#define MTN_IRQ_DEADLINE_MISS       0x00000200u
#define MTN_IRQ_ALL                 0x000003FFu

#define MTN_SAMPLE_LEAD_MASK        0x0000FFFFu
#define MTN_SAMPLE_LEAD_RESET       208u
#define MTN_LEAD_CHOLESKY_SHIFT     0u
#define MTN_LEAD_CHOLESKY_MASK      0x0000FFFFu
#define MTN_LEAD_CHOLESKY_RESET     1400u
#define MTN_LEAD_NEUMANN_SHIFT      16u
#define MTN_LEAD_NEUMANN_MASK       0xFFFF0000u
#define MTN_LEAD_NEUMANN_RESET      736u

/* IRC_LEAD has the fields of ESTIMATE_LEAD, FACTOR_LEAD is in cycles */
#define MTN_IRC_LEAD_CHOLESKY_RESET 1600u
#define MTN_IRC_LEAD_NEUMANN_RESET  936u
#define MTN_FACTOR_LEAD_MASK        0x0000FFFFu
#define MTN_FACTOR_LEAD_RESET       192u

/* =============================================================================
 * Push and completion
 * ============================================================================= */

#define MTN_PUSH_TEMPLATE_SHIFT     0u
#define MTN_PUSH_TEMPLATE_MASK      0x00000007u
#define MTN_PUSH_TAG_SHIFT          16u
#define MTN_PUSH_TAG_MASK           0xFFFF0000u
#define MTN_PUSH_NO_DEADLINE        0u
#define MTN_ABORT_TAG_MASK          0x0000FFFFu

#define MTN_QUEUE_DEPTH             16u
#define MTN_COMPLETION_DEPTH        32u

#define MTN_CPL_TAG_SHIFT           0u
#define MTN_CPL_TAG_MASK            0x0000FFFFu
#define MTN_CPL_STATUS_SHIFT        16u
#define MTN_CPL_STATUS_MASK         0x000F0000u
#define MTN_CPL_FLAGS_SHIFT         20u
#define MTN_CPL_FLAGS_MASK          0xFFF00000u
#define MTN_CPL_GROUPS_MASK         0x00001FFFu
#define MTN_CPL_RETRIES_SHIFT       0u
#define MTN_CPL_RETRIES_MASK        0x0000FFFFu
#define MTN_CPL_FAILURES_SHIFT      16u
#define MTN_CPL_FAILURES_MASK       0xFFFF0000u

/* Flags, after the shift */
#define MTN_FLAG_RETRY              0x001u
#define MTN_FLAG_FAILED             0x002u
#define MTN_FLAG_ERASED             0x004u
#define MTN_FLAG_DIVERGENCE         0x008u
#define MTN_FLAG_FALLBACK           0x010u
#define MTN_FLAG_DEADLINE           0x020u
#define MTN_FLAG_COV_RETRY          0x040u
#define MTN_FLAG_COV_FAILED         0x080u

#define MTN_JOB_OK                  0u
#define MTN_JOB_DESC_ERROR          1u
#define MTN_JOB_BUS_ERROR           2u
#define MTN_JOB_ABORTED             3u
#define MTN_JOB_DEADLINE_MISS       4u
#define MTN_JOB_FLUSHED             5u
#define MTN_JOB_UNSUPPORTED         6u

/* =============================================================================
 * Descriptor words
 * ============================================================================= */

#define MTN_DESC_BYTES              64u
#define MTN_DESC_COUNT_WORD         0u
#define MTN_DESC_FIRST_SHIFT        0u
#define MTN_DESC_FIRST_MASK         0x00000FFFu
#define MTN_DESC_K_SHIFT            16u
#define MTN_DESC_K_MASK             0x0FFF0000u
#define MTN_DESC_SYMBOLS_WORD       1u
#define MTN_DESC_SYMBOLS_MASK       0x0000000Fu
#define MTN_DESC_SAMPLE_BASE_WORD   2u
#define MTN_DESC_SAMPLE_STRIDE_WORD 3u
#define MTN_DESC_EST_BASE_WORD      4u
#define MTN_DESC_GROUP_STRIDE_WORD  5u
#define MTN_DESC_OUTPUT_BASE_WORD   6u
#define MTN_DESC_OUTPUT_STRIDE_WORD 7u
#define MTN_DESC_REPORT_BASE_WORD   8u
#define MTN_DESC_COV_BASE_WORD      9u
#define MTN_DESC_SPAN_STRIDE_WORD   10u

#endif

/* =============================================================================
 * slec_regs.h
 * Stint-LEC register offsets, fields and reset values
 * =============================================================================
 */

#ifndef SLEC_REGS_H
#define SLEC_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Field helpers
 * -----------------------------------------------------------------------------
 */
#define SLEC_FIELD_GET(reg, field, value) \
    (((uint32_t)(value) & SLEC_##reg##_##field##_MASK) >> SLEC_##reg##_##field##_SHIFT)
#define SLEC_FIELD_SET(reg, field, value) \
    (((uint32_t)(value) << SLEC_##reg##_##field##_SHIFT) & SLEC_##reg##_##field##_MASK)

/* -----------------------------------------------------------------------------
 * Default build
 * -----------------------------------------------------------------------------
 */
#define SLEC_DEFAULT_CHANNELS      512u
#define SLEC_DEFAULT_TAPS          1024u
#define SLEC_DEFAULT_SLOTS         256u
#define SLEC_DEFAULT_GROUPS        8u
#define SLEC_TAIL_BLOCK            64u
#define SLEC_FRAME_CYCLES_MIN      2048u
#define SLEC_FRAME_CYCLES_DEFAULT  450000u
#define SLEC_QUANTUM_DEFAULT       256u
#define SLEC_EVENT_FIFO_DEPTH      32u
#define SLEC_GROUP_COUNT_MAX       8u

/* -----------------------------------------------------------------------------
 * Global registers
 * -----------------------------------------------------------------------------
 */
#define SLEC_ID                    0x00000u
#define SLEC_BUILD                 0x00004u
#define SLEC_SLOTS                 0x00008u
#define SLEC_FRAME_CYCLES          0x0000Cu
#define SLEC_QUANTUM               0x00010u
#define SLEC_STATUS                0x00014u
#define SLEC_IRQ_STATUS            0x00018u
#define SLEC_IRQ_ENABLE            0x0001Cu
#define SLEC_EVENT                 0x00020u
#define SLEC_EVENT_STATUS          0x00024u
#define SLEC_OVERRUN_COUNT         0x00028u
#define SLEC_LOST_COUNT            0x0002Cu
#define SLEC_RANGE_COUNT           0x00030u
#define SLEC_TONE_FREQ             0x00034u
#define SLEC_TONE_RELEASE          0x00038u
#define SLEC_GROUP_RESERVE(g)      (0x00040u + 4u * (uint32_t)(g))
#define SLEC_RB_ADDR               0x00080u
#define SLEC_RB_DATA               0x00084u
#define SLEC_ECC_SCRUB             0x00088u
#define SLEC_ECC_CLEAR             0x0008Cu
#define SLEC_INJECT_ADDR           0x00090u
#define SLEC_INJECT_BITS           0x00094u
#define SLEC_INJECT_CTRL           0x00098u
#define SLEC_ECC_COUNT(m)          (0x000A0u + 4u * (uint32_t)(m))
#define SLEC_ECC_CAPTURE(m)        (0x000B0u + 4u * (uint32_t)(m))

/* ID */
#define SLEC_ID_VALUE              0x534C4543u

/* BUILD */
#define SLEC_BUILD_CHANNELS_SHIFT  0u
#define SLEC_BUILD_CHANNELS_MASK   0x0000FFFFu
#define SLEC_BUILD_TAIL_MAX_SHIFT  16u
#define SLEC_BUILD_TAIL_MAX_MASK   0x00FF0000u
#define SLEC_BUILD_TONE_SHIFT      24u
#define SLEC_BUILD_TONE_MASK       0x01000000u
#define SLEC_BUILD_CNG_SHIFT       25u
#define SLEC_BUILD_CNG_MASK        0x02000000u
#define SLEC_BUILD_IPNLMS_SHIFT    26u
#define SLEC_BUILD_IPNLMS_MASK     0x04000000u
#define SLEC_BUILD_RESET                                               \
    (SLEC_DEFAULT_CHANNELS | ((SLEC_DEFAULT_TAPS / SLEC_TAIL_BLOCK) << 16) | \
     SLEC_BUILD_TONE_MASK | SLEC_BUILD_CNG_MASK | SLEC_BUILD_IPNLMS_MASK)

/* SLOTS */
#define SLEC_SLOTS_SLOTS_SHIFT     0u
#define SLEC_SLOTS_SLOTS_MASK      0x0000FFFFu
#define SLEC_SLOTS_GROUPS_SHIFT    16u
#define SLEC_SLOTS_GROUPS_MASK     0x000F0000u
#define SLEC_SLOTS_RESET           (SLEC_DEFAULT_SLOTS | (SLEC_DEFAULT_GROUPS << 16))

/* FRAME_CYCLES */
#define SLEC_FRAME_CYCLES_CYCLES_SHIFT 0u
#define SLEC_FRAME_CYCLES_CYCLES_MASK  0x000FFFFFu
#define SLEC_FRAME_CYCLES_RESET        SLEC_FRAME_CYCLES_DEFAULT

/* QUANTUM */
#define SLEC_QUANTUM_FRAMES_SHIFT  0u
#define SLEC_QUANTUM_FRAMES_MASK   0x0000FFFFu
#define SLEC_QUANTUM_RESET         SLEC_QUANTUM_DEFAULT

/* STATUS */
#define SLEC_STATUS_PHASE_SHIFT    0u
#define SLEC_STATUS_PHASE_MASK     0x00000003u
#define SLEC_STATUS_PENDING_SHIFT  2u
#define SLEC_STATUS_PENDING_MASK   0x00000004u
#define SLEC_STATUS_RESET          0x00000000u
#define SLEC_PHASE_IDLE            0u
#define SLEC_PHASE_COMMIT          1u
#define SLEC_PHASE_PROCESS         2u
#define SLEC_PHASE_BOUNDARY        3u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define SLEC_IRQ_OVERRUN           (1u << 0)
#define SLEC_IRQ_FRAME_LOST        (1u << 1)
#define SLEC_IRQ_LATE              (1u << 2)
#define SLEC_IRQ_MISSING           (1u << 3)
#define SLEC_IRQ_MALFORMED         (1u << 4)
#define SLEC_IRQ_OVERFLOW          (1u << 5)
#define SLEC_IRQ_RANGE             (1u << 6)
#define SLEC_IRQ_EVENT_OVERFLOW    (1u << 7)
#define SLEC_IRQ_TRANSFER          (1u << 8)
#define SLEC_IRQ_PATH_CHANGE       (1u << 9)
#define SLEC_IRQ_TONE              (1u << 10)
#define SLEC_IRQ_NEAR_END          (1u << 11)
#define SLEC_IRQ_ECC_CORRECTED     (1u << 12)
#define SLEC_IRQ_ECC_UNCORRECT     (1u << 13)
#define SLEC_IRQ_ALL               0x00003FFFu
#define SLEC_IRQ_STATUS_RESET      0x00000000u
#define SLEC_IRQ_ENABLE_RESET      0x00000000u

/* EVENT */
#define SLEC_EVENT_CHANNEL_SHIFT   0u
#define SLEC_EVENT_CHANNEL_MASK    0x000001FFu
#define SLEC_EVENT_CODE_SHIFT      24u
#define SLEC_EVENT_CODE_MASK       0x0F000000u
#define SLEC_EVENT_STREAM_SHIFT    28u
#define SLEC_EVENT_STREAM_MASK     0x10000000u
#define SLEC_EVENT_VALID_SHIFT     31u
#define SLEC_EVENT_VALID_MASK      0x80000000u
#define SLEC_EVENT_RESET           0x00000000u
#define SLEC_EVENT_CODE_LATE       1u
#define SLEC_EVENT_CODE_MISSING    2u
#define SLEC_EVENT_CODE_MALFORMED  3u
#define SLEC_EVENT_CODE_OVERFLOW   4u
#define SLEC_EVENT_CODE_TRANSFER   6u
#define SLEC_EVENT_CODE_PATH_CHANGE 7u
#define SLEC_EVENT_CODE_TONE       8u
#define SLEC_EVENT_CODE_NEAR_END   9u
#define SLEC_EVENT_STREAM_RIN      0u
#define SLEC_EVENT_STREAM_SIN      1u

/* EVENT_STATUS */
#define SLEC_EVENT_STATUS_LEVEL_SHIFT    0u
#define SLEC_EVENT_STATUS_LEVEL_MASK     0x0000003Fu
#define SLEC_EVENT_STATUS_OVERFLOW_SHIFT 16u
#define SLEC_EVENT_STATUS_OVERFLOW_MASK  0x00010000u
#define SLEC_EVENT_STATUS_RESET          0x00000000u

/* OVERRUN_COUNT, LOST_COUNT, RANGE_COUNT */
#define SLEC_COUNT_RESET           0x00000000u
#define SLEC_COUNT_MAX             0xFFFFFFFFu

/* TONE_FREQ and TONE_RELEASE, 32-bit values passed to the tone disabler */
#define SLEC_TONE_FREQ_RESET       0x00004333u
#define SLEC_TONE_RELEASE_RESET    0x00FA0708u

/* GROUP_RESERVE */
#define SLEC_GROUP_RESERVE_SLOTS_SHIFT 0u
#define SLEC_GROUP_RESERVE_SLOTS_MASK  0x000001FFu
#define SLEC_GROUP_RESERVE_RESET       0x00000000u

/* RB_ADDR */
#define SLEC_RB_ADDR_ELEMENT_SHIFT 0u
#define SLEC_RB_ADDR_ELEMENT_MASK  0x000007FFu
#define SLEC_RB_ADDR_INDEX_SHIFT   16u
#define SLEC_RB_ADDR_INDEX_MASK    0x01FF0000u
#define SLEC_RB_ADDR_KIND_SHIFT    30u
#define SLEC_RB_ADDR_KIND_MASK     0xC0000000u
#define SLEC_RB_ADDR_RESET         0x00000000u
#define SLEC_RB_KIND_FOREGROUND    0u
#define SLEC_RB_KIND_BACKGROUND    1u
#define SLEC_RB_KIND_HISTORY       2u
#define SLEC_RB_KIND_PARK          3u
#define SLEC_RB_DATA_RESET         0x00000000u

/* -----------------------------------------------------------------------------
 * Error correction
 * -----------------------------------------------------------------------------
 */
/* Memories of ECC_CLEAR, INJECT_ADDR, ECC_COUNT and ECC_CAPTURE */
#define SLEC_ECC_MEM_FOREGROUND    0u
#define SLEC_ECC_MEM_BACKGROUND    1u
#define SLEC_ECC_MEM_HISTORY       2u
#define SLEC_ECC_MEM_PARK          3u
#define SLEC_ECC_MEMS              4u

/* Stored words: 39-bit codewords of 32 data bits and 7 check bits */
#define SLEC_ECC_CODEWORD_BITS     39u
#define SLEC_ECC_DATA_BITS         32u
#define SLEC_ECC_CHECK_SHIFT       32u
#define SLEC_ECC_FG_STORED_BITS    312u
#define SLEC_ECC_PARK_STORED_BITS  312u
#define SLEC_ECC_HIST_STORED_BITS  156u
#define SLEC_ECC_BG_STORED_BITS    468u

/* ECC_SCRUB */
#define SLEC_ECC_SCRUB_WORDS_SHIFT 0u
#define SLEC_ECC_SCRUB_WORDS_MASK  0x000003FFu
#define SLEC_ECC_SCRUB_RESET       0x00000020u

/* ECC_CLEAR, write-only: one bit per memory */
#define SLEC_ECC_CLEAR_MEM(m)      (1u << (m))
#define SLEC_ECC_CLEAR_ALL         0x0000000Fu

/* INJECT_ADDR */
#define SLEC_INJECT_ADDR_WORD_SHIFT  0u
#define SLEC_INJECT_ADDR_WORD_MASK   0x000000FFu
#define SLEC_INJECT_ADDR_INDEX_SHIFT 16u
#define SLEC_INJECT_ADDR_INDEX_MASK  0x01FF0000u
#define SLEC_INJECT_ADDR_MEM_SHIFT   30u
#define SLEC_INJECT_ADDR_MEM_MASK    0xC0000000u
#define SLEC_INJECT_ADDR_RESET       0x00000000u

/* INJECT_BITS, stored bit positions */
#define SLEC_INJECT_BITS_FIRST_SHIFT     0u
#define SLEC_INJECT_BITS_FIRST_MASK      0x000001FFu
#define SLEC_INJECT_BITS_FIRST_EN_SHIFT  15u
#define SLEC_INJECT_BITS_FIRST_EN_MASK   0x00008000u
#define SLEC_INJECT_BITS_SECOND_SHIFT    16u
#define SLEC_INJECT_BITS_SECOND_MASK     0x01FF0000u
#define SLEC_INJECT_BITS_SECOND_EN_SHIFT 31u
#define SLEC_INJECT_BITS_SECOND_EN_MASK  0x80000000u
#define SLEC_INJECT_BITS_RESET           0x00000000u

/* INJECT_CTRL: START on write, BUSY on read */
#define SLEC_INJECT_CTRL_START     (1u << 0)
#define SLEC_INJECT_CTRL_BUSY      (1u << 0)
#define SLEC_INJECT_CTRL_RESET     0x00000000u

/* ECC_COUNT, saturating */
#define SLEC_ECC_COUNT_CORRECTED_SHIFT     0u
#define SLEC_ECC_COUNT_CORRECTED_MASK      0x0000FFFFu
#define SLEC_ECC_COUNT_UNCORRECTABLE_SHIFT 16u
#define SLEC_ECC_COUNT_UNCORRECTABLE_MASK  0xFFFF0000u
#define SLEC_ECC_COUNT_MAX                 0x0000FFFFu
#define SLEC_ECC_COUNT_RESET               0x00000000u

/* ECC_CAPTURE, first error since the last clear */
#define SLEC_ECC_CAPTURE_SYNDROME_SHIFT      0u
#define SLEC_ECC_CAPTURE_SYNDROME_MASK       0x0000007Fu
#define SLEC_ECC_CAPTURE_CODEWORD_SHIFT      8u
#define SLEC_ECC_CAPTURE_CODEWORD_MASK       0x00000F00u
#define SLEC_ECC_CAPTURE_WORD_SHIFT          12u
#define SLEC_ECC_CAPTURE_WORD_MASK           0x000FF000u
#define SLEC_ECC_CAPTURE_INDEX_SHIFT         20u
#define SLEC_ECC_CAPTURE_INDEX_MASK          0x1FF00000u
#define SLEC_ECC_CAPTURE_UNCORRECTABLE_SHIFT 30u
#define SLEC_ECC_CAPTURE_UNCORRECTABLE_MASK  0x40000000u
#define SLEC_ECC_CAPTURE_VALID_SHIFT         31u
#define SLEC_ECC_CAPTURE_VALID_MASK          0x80000000u
#define SLEC_ECC_CAPTURE_RESET               0x00000000u

/* -----------------------------------------------------------------------------
 * Channel configuration (shadow copy)
 * -----------------------------------------------------------------------------
 */
#define SLEC_CH_CFG_BASE           0x10000u
#define SLEC_CH_STAT_BASE          0x20000u
#define SLEC_CH_STRIDE             32u
#define SLEC_CH_CFG(c, reg)        (SLEC_CH_CFG_BASE + SLEC_CH_STRIDE * (uint32_t)(c) + (reg))
#define SLEC_CH_STAT(c, reg)       (SLEC_CH_STAT_BASE + SLEC_CH_STRIDE * (uint32_t)(c) + (reg))
#define SLEC_CH_STAT2_BASE         0x30000u
#define SLEC_CH_STAT2(c, reg)      (SLEC_CH_STAT2_BASE + SLEC_CH_STRIDE * (uint32_t)(c) + (reg))

#define SLEC_CH_CTRL               0x00u
#define SLEC_CH_ADAPT              0x04u
#define SLEC_CH_XFER               0x08u
#define SLEC_CH_TIME               0x0Cu
#define SLEC_CH_CMD                0x10u
#define SLEC_CH_DETECT             0x14u
#define SLEC_CH_NLP                0x18u
#define SLEC_CH_TONE               0x1Cu

/* CH_CTRL */
#define SLEC_CH_CTRL_ENABLE_SHIFT  0u
#define SLEC_CH_CTRL_ENABLE_MASK   0x00000001u
#define SLEC_CH_CTRL_LAW_SHIFT     1u
#define SLEC_CH_CTRL_LAW_MASK      0x00000006u
#define SLEC_CH_CTRL_BYPASS_SHIFT  3u
#define SLEC_CH_CTRL_BYPASS_MASK   0x00000008u
#define SLEC_CH_CTRL_MUTE_SHIFT    4u
#define SLEC_CH_CTRL_MUTE_MASK     0x00000010u
#define SLEC_CH_CTRL_HPF_SHIFT     5u
#define SLEC_CH_CTRL_HPF_MASK      0x00000020u
#define SLEC_CH_CTRL_NLP_SHIFT     6u
#define SLEC_CH_CTRL_NLP_MASK      0x00000040u
#define SLEC_CH_CTRL_CNG_SHIFT     7u
#define SLEC_CH_CTRL_CNG_MASK      0x00000080u
#define SLEC_CH_CTRL_TONE_SHIFT    8u
#define SLEC_CH_CTRL_TONE_MASK     0x00000100u
#define SLEC_CH_CTRL_IPNLMS_SHIFT  9u
#define SLEC_CH_CTRL_IPNLMS_MASK   0x00000200u
#define SLEC_CH_CTRL_INHIBIT_SHIFT 10u
#define SLEC_CH_CTRL_INHIBIT_MASK  0x00000400u
#define SLEC_CH_CTRL_GROUP_SHIFT   12u
#define SLEC_CH_CTRL_GROUP_MASK    0x00007000u
#define SLEC_CH_CTRL_TAIL_SHIFT    16u
#define SLEC_CH_CTRL_TAIL_MASK     0x001F0000u
#define SLEC_LAW_LINEAR            0u
#define SLEC_LAW_ALAW              1u
#define SLEC_LAW_ULAW              2u
/* TAIL resets to the build's maximum, NUM_TAPS / 64 */
#define SLEC_CH_CTRL_RESET_FOR(taps) \
    ((((uint32_t)(taps) / SLEC_TAIL_BLOCK) << 16) | 0x000001E0u)
#define SLEC_CH_CTRL_RESET         SLEC_CH_CTRL_RESET_FOR(SLEC_DEFAULT_TAPS)

/* CH_ADAPT */
#define SLEC_CH_ADAPT_MU_SHIFT     0u
#define SLEC_CH_ADAPT_MU_MASK      0x000000FFu
#define SLEC_CH_ADAPT_A_SHIFT      8u
#define SLEC_CH_ADAPT_A_MASK       0x00000F00u
#define SLEC_CH_ADAPT_FLOOR_SHIFT  16u
#define SLEC_CH_ADAPT_FLOOR_MASK   0xFFFF0000u
#define SLEC_CH_ADAPT_RESET        0x00100080u

/* CH_XFER */
#define SLEC_CH_XFER_THETA_SHIFT   0u
#define SLEC_CH_XFER_THETA_MASK    0x000000FFu
#define SLEC_CH_XFER_GAMMA_SHIFT   8u
#define SLEC_CH_XFER_GAMMA_MASK    0x0000FF00u
#define SLEC_CH_XFER_MSEL_SHIFT    16u
#define SLEC_CH_XFER_MSEL_MASK     0x00030000u
#define SLEC_CH_XFER_D_SHIFT       20u
#define SLEC_CH_XFER_D_MASK        0x00F00000u
#define SLEC_CH_XFER_RESET         0x003120E0u

/* CH_TIME */
#define SLEC_CH_TIME_HANG_SHIFT    0u
#define SLEC_CH_TIME_HANG_MASK     0x000003FFu
#define SLEC_CH_TIME_ERLE_SHIFT    16u
#define SLEC_CH_TIME_ERLE_MASK     0x00FF0000u
#define SLEC_CH_TIME_RESET         0x00080080u

/* CH_DETECT */
#define SLEC_CH_DETECT_NEAR_MARGIN_SHIFT 0u
#define SLEC_CH_DETECT_NEAR_MARGIN_MASK  0x000000FFu
#define SLEC_CH_DETECT_NEAR_HOLD_SHIFT   8u
#define SLEC_CH_DETECT_NEAR_HOLD_MASK    0x0000FF00u
#define SLEC_CH_DETECT_PATH_MARGIN_SHIFT 16u
#define SLEC_CH_DETECT_PATH_MARGIN_MASK  0x00FF0000u
#define SLEC_CH_DETECT_NEAR_GATE_SHIFT   24u
#define SLEC_CH_DETECT_NEAR_GATE_MASK    0x01000000u
#define SLEC_CH_DETECT_PATH_HANG_SHIFT   25u
#define SLEC_CH_DETECT_PATH_HANG_MASK    0x02000000u
#define SLEC_CH_DETECT_RESET             0x0118200Cu

/* CH_NLP */
#define SLEC_CH_NLP_MARGIN_SHIFT   0u
#define SLEC_CH_NLP_MARGIN_MASK    0x000000FFu
#define SLEC_CH_NLP_ATTACK_SHIFT   8u
#define SLEC_CH_NLP_ATTACK_MASK    0x00000F00u
#define SLEC_CH_NLP_RELEASE_SHIFT  16u
#define SLEC_CH_NLP_RELEASE_MASK   0x00FF0000u
#define SLEC_CH_NLP_RESET          0x00200240u

/* CH_TONE */
#define SLEC_CH_TONE_LEVEL_SHIFT    0u
#define SLEC_CH_TONE_LEVEL_MASK     0x000000FFu
#define SLEC_CH_TONE_PURITY_SHIFT   8u
#define SLEC_CH_TONE_PURITY_MASK    0x0000FF00u
#define SLEC_CH_TONE_REVERSAL_SHIFT 16u
#define SLEC_CH_TONE_REVERSAL_MASK  0x00010000u
#define SLEC_CH_TONE_MIN_TIME_SHIFT 24u
#define SLEC_CH_TONE_MIN_TIME_MASK  0xFF000000u
#define SLEC_CH_TONE_RESET          0x4B01805Au

/* CH_CMD, write-only */
#define SLEC_CH_CMD_NEW_CALL       (1u << 0)
#define SLEC_CH_CMD_CLR_STATS      (1u << 1)

/* -----------------------------------------------------------------------------
 * Channel statistics (read-only, reset 0)
 * -----------------------------------------------------------------------------
 */
#define SLEC_ST_STATE              0x00u
#define SLEC_ST_ERL                0x04u
#define SLEC_ST_ERLE               0x08u
#define SLEC_ST_SLOT_TIME          0x0Cu
#define SLEC_ST_XFER_COUNT         0x10u
#define SLEC_ST_FRAMES             0x14u
#define SLEC_ST_ERRORS             0x18u
#define SLEC_ST_NOISE              0x00u
#define SLEC_ST_NEAR_FRAMES        0x04u
#define SLEC_ST_NEAR_CLIPPED       0x08u
#define SLEC_ST_RESET              0x00000000u

/* ST_STATE */
#define SLEC_ST_STATE_CLASS_SHIFT    0u
#define SLEC_ST_STATE_CLASS_MASK     0x00000003u
#define SLEC_ST_STATE_HOLDING_SHIFT  2u
#define SLEC_ST_STATE_HOLDING_MASK   0x00000004u
#define SLEC_ST_STATE_FG_VALID_SHIFT 3u
#define SLEC_ST_STATE_FG_VALID_MASK  0x00000008u
#define SLEC_ST_STATE_PARK_VALID_SHIFT 4u
#define SLEC_ST_STATE_PARK_VALID_MASK  0x00000010u
#define SLEC_ST_STATE_HANGOVER_SHIFT 5u
#define SLEC_ST_STATE_HANGOVER_MASK  0x00000020u
#define SLEC_ST_STATE_NEAR_END_SHIFT 6u
#define SLEC_ST_STATE_NEAR_END_MASK  0x00000040u
#define SLEC_ST_STATE_PATH_CHANGE_SHIFT 7u
#define SLEC_ST_STATE_PATH_CHANGE_MASK  0x00000080u
#define SLEC_ST_STATE_SLOT_SHIFT     8u
#define SLEC_ST_STATE_SLOT_MASK      0x0000FF00u
#define SLEC_ST_STATE_SUPPRESS_SHIFT 16u
#define SLEC_ST_STATE_SUPPRESS_MASK  0x00010000u
#define SLEC_ST_STATE_TONE_PRESENT_SHIFT  17u
#define SLEC_ST_STATE_TONE_PRESENT_MASK   0x00020000u
#define SLEC_ST_STATE_TONE_DISABLED_SHIFT 18u
#define SLEC_ST_STATE_TONE_DISABLED_MASK  0x00040000u
#define SLEC_CLASS_IDLE              0u
#define SLEC_CLASS_TRACKING          1u
#define SLEC_CLASS_URGENT            2u

/* ST_ERL and ST_ERLE, dB in signed Q8.8 */
#define SLEC_ST_DB_VALUE_SHIFT     0u
#define SLEC_ST_DB_VALUE_MASK      0x0000FFFFu

/* ST_FRAMES */
#define SLEC_ST_FRAMES_LATE_SHIFT    0u
#define SLEC_ST_FRAMES_LATE_MASK     0x0000FFFFu
#define SLEC_ST_FRAMES_MISSING_SHIFT 16u
#define SLEC_ST_FRAMES_MISSING_MASK  0xFFFF0000u

/* ST_ERRORS */
#define SLEC_ST_ERRORS_MALFORMED_SHIFT 0u
#define SLEC_ST_ERRORS_MALFORMED_MASK  0x0000FFFFu
#define SLEC_ST_ERRORS_OVERFLOW_SHIFT  16u
#define SLEC_ST_ERRORS_OVERFLOW_MASK   0xFFFF0000u

/* ST_NOISE is replaced by each report. ST_NEAR_FRAMES and ST_NEAR_CLIPPED
 * are 32-bit counts that saturate and are cleared by CLR_STATS. */

#endif /* SLEC_REGS_H */

/* =============================================================================
 * wsc_regs.h: register map of the slice for software
 * ============================================================================= */

#ifndef WSC_REGS_H
#define WSC_REGS_H

/* =============================================================================
 * Register offsets
 * ============================================================================= */

#define WSC_ID                       0x000u
#define WSC_BUILD                    0x004u
#define WSC_CTRL                     0x008u
#define WSC_STATUS                   0x00Cu
#define WSC_COMMIT                   0x010u
#define WSC_FRAME                    0x014u
#define WSC_COEF_CMD                 0x018u
#define WSC_EVENT                    0x01Cu
#define WSC_EVENT_MASK               0x020u
#define WSC_AGC_GAIN                 0x024u

/* Shadowed configuration */
#define WSC_FORMAT                   0x040u
#define WSC_ADAPT                    0x044u
#define WSC_PATTERN                  0x048u
#define WSC_BPS                      0x04Cu
#define WSC_LLR_SCALE                0x050u
#define WSC_RING_QPSK                0x054u
#define WSC_RING16_A                 0x058u
#define WSC_RING16_B                 0x05Cu
#define WSC_RING64_A                 0x060u
#define WSC_RING64_B                 0x064u
#define WSC_RING64_C                 0x068u
#define WSC_AGC                      0x06Cu
#define WSC_LOS                      0x070u
#define WSC_GAP_LIMIT                0x074u
#define WSC_LOS_TIME                 0x078u
#define WSC_FREQ_WORD                0x07Cu

/* Read-only active copy of a shadowed register */
#define WSC_ACTIVE_OFFSET            0x100u
#define WSC_ACTIVE(reg)              ((reg) + WSC_ACTIVE_OFFSET)

/* Saturating counters, cleared by any write */
#define WSC_CNT_RSAT                 0x080u
#define WSC_CNT_XSAT                 0x084u
#define WSC_CNT_COMMIT               0x088u
#define WSC_CNT_LOAD                 0x08Cu
#define WSC_CNT_CANCEL               0x090u
#define WSC_CNT_FLOSS                0x094u
#define WSC_CNT_LOS                  0x098u
#define WSC_CNT_SEQ                  0x09Cu
#define WSC_CNT_ACCSAT               0x0A0u
#define WSC_CNT_MAX                  0xFFFFFFFFu

/* Coefficient windows, 4T words each */
#define WSC_COEF_STAGE               0x400u
#define WSC_COEF_SNAP                0x600u
#define WSC_COEF_INDEX(p, q, t, taps) ((2u * (p) + (q)) * (taps) + (t))
#define WSC_COEF_STAGE_WORD(i)       (WSC_COEF_STAGE + 4u * (i))
#define WSC_COEF_SNAP_WORD(i)        (WSC_COEF_SNAP + 4u * (i))

/* =============================================================================
 * Fields, as shift and in-place mask
 * ============================================================================= */

/* ID and BUILD */
#define WSC_ID_VALUE                 0x57534350u
#define WSC_BUILD_SYMBOLS_SHIFT      0u
#define WSC_BUILD_SYMBOLS_MASK       0x000000FFu
#define WSC_BUILD_TAPS_SHIFT         8u
#define WSC_BUILD_TAPS_MASK          0x0000FF00u
#define WSC_BUILD_LATENCY_SHIFT      16u
#define WSC_BUILD_LATENCY_MASK       0x00FF0000u
#define WSC_BUILD_VERSION_SHIFT      24u
#define WSC_BUILD_VERSION_MASK       0xFF000000u
#define WSC_BUILD_VERSION_VALUE      0x01u

/* CTRL */
#define WSC_CTRL_SOFT_RESET_SHIFT    0u
#define WSC_CTRL_SOFT_RESET_MASK     0x00000001u
#define WSC_CTRL_ADAPT_EN_SHIFT      1u
#define WSC_CTRL_ADAPT_EN_MASK       0x00000002u
#define WSC_CTRL_AGC_EN_SHIFT        2u
#define WSC_CTRL_AGC_EN_MASK         0x00000004u
#define WSC_CTRL_INIT_STAGED_SHIFT   3u
#define WSC_CTRL_INIT_STAGED_MASK    0x00000008u

/* STATUS */
#define WSC_STATUS_FAST_LOSS_SHIFT   0u
#define WSC_STATUS_FAST_LOSS_MASK    0x00000001u
#define WSC_STATUS_LOS_SHIFT         1u
#define WSC_STATUS_LOS_MASK          0x00000002u
#define WSC_STATUS_COMMIT_PEND_SHIFT 2u
#define WSC_STATUS_COMMIT_PEND_MASK  0x00000004u
#define WSC_STATUS_LOAD_PEND_SHIFT   3u
#define WSC_STATUS_LOAD_PEND_MASK    0x00000008u
#define WSC_STATUS_GAIN_RANGE_SHIFT  4u
#define WSC_STATUS_GAIN_RANGE_MASK   0x00000010u
#define WSC_STATUS_EPOCH_SHIFT       8u
#define WSC_STATUS_EPOCH_MASK        0x00000F00u
#define WSC_STATUS_SEQ_STATE_SHIFT   12u
#define WSC_STATUS_SEQ_STATE_MASK    0x0000F000u
#define WSC_STATUS_FORMAT_SHIFT      16u
#define WSC_STATUS_FORMAT_MASK       0x00030000u

/* Sequencer states in STATUS.SEQ_STATE */
#define WSC_SEQ_IDLE                 0u
#define WSC_SEQ_INIT                 1u
#define WSC_SEQ_BLIND                2u

/* COMMIT */
#define WSC_COMMIT_REQUEST_SHIFT     0u
#define WSC_COMMIT_REQUEST_MASK      0x00000001u
#define WSC_COMMIT_AT_FRAME_SHIFT    1u
#define WSC_COMMIT_AT_FRAME_MASK     0x00000002u
#define WSC_COMMIT_CANCEL_SHIFT      2u
#define WSC_COMMIT_CANCEL_MASK       0x00000004u
#define WSC_COMMIT_TARGET_SHIFT      16u
#define WSC_COMMIT_TARGET_MASK       0xFFFF0000u

/* FRAME */
#define WSC_FRAME_NUMBER_SHIFT       0u
#define WSC_FRAME_NUMBER_MASK        0x0000FFFFu
#define WSC_FRAME_POSITION_SHIFT     16u
#define WSC_FRAME_POSITION_MASK      0x01FF0000u
#define WSC_FRAME_SYMBOLS            2048u

/* COEF_CMD */
#define WSC_COEF_CMD_LOAD_SHIFT       0u
#define WSC_COEF_CMD_LOAD_MASK        0x00000001u
#define WSC_COEF_CMD_SNAPSHOT_SHIFT   1u
#define WSC_COEF_CMD_SNAPSHOT_MASK    0x00000002u
#define WSC_COEF_CMD_SNAP_EPOCH_SHIFT 8u
#define WSC_COEF_CMD_SNAP_EPOCH_MASK  0x00000F00u

/* EVENT and EVENT_MASK bits */
#define WSC_EVENT_RSAT               (1u << 0)
#define WSC_EVENT_XSAT               (1u << 1)
#define WSC_EVENT_COMMIT             (1u << 2)
#define WSC_EVENT_LOAD               (1u << 3)
#define WSC_EVENT_CANCEL             (1u << 4)
#define WSC_EVENT_FAST_LOSS          (1u << 5)
#define WSC_EVENT_LOS_SET            (1u << 6)
#define WSC_EVENT_LOS_CLEAR          (1u << 7)
#define WSC_EVENT_GAIN_RANGE         (1u << 8)
#define WSC_EVENT_SEQ                (1u << 9)
#define WSC_EVENT_ACC_SAT            (1u << 10)
#define WSC_EVENT_ALL                0x000007FFu

/* AGC_GAIN */
#define WSC_AGC_GAIN_X_SHIFT         0u
#define WSC_AGC_GAIN_X_MASK          0x00000FFFu
#define WSC_AGC_GAIN_Y_SHIFT         16u
#define WSC_AGC_GAIN_Y_MASK          0x0FFF0000u
#define WSC_AGC_GAIN_UNITY           256u

/* FORMAT */
#define WSC_FORMAT_FORMAT_SHIFT      0u
#define WSC_FORMAT_FORMAT_MASK       0x00000003u
#define WSC_FORMAT_QPSK              0u
#define WSC_FORMAT_QAM16             1u
#define WSC_FORMAT_QAM64             2u

/* ADAPT */
#define WSC_ADAPT_MU_CMA_SHIFT       0u
#define WSC_ADAPT_MU_CMA_MASK        0x0000000Fu
#define WSC_ADAPT_MU_CMA_MIN         2u
#define WSC_ADAPT_MU_CMA_MAX         12u
#define WSC_ADAPT_MU_CMA_STABLE_MIN  8u
#define WSC_ADAPT_LEAK_SHIFT         8u
#define WSC_ADAPT_LEAK_MASK          0x00001F00u

/* PATTERN */
#define WSC_PATTERN_SLOT_SHIFT(i)    (4u * (i))
#define WSC_PATTERN_SLOT_MASK(i)     (0xFu << (4u * (i)))
#define WSC_PATTERN_STEP_SHIFT       16u
#define WSC_PATTERN_STEP_MASK        0x000F0000u

/* BPS */
#define WSC_BPS_HALF_SHIFT           0u
#define WSC_BPS_HALF_MASK            0x00000007u
#define WSC_BPS_HALF_MAX             4u

/* LLR_SCALE */
#define WSC_LLR_SCALE_X_SHIFT        0u
#define WSC_LLR_SCALE_X_MASK         0x000000FFu
#define WSC_LLR_SCALE_Y_SHIFT        8u
#define WSC_LLR_SCALE_Y_MASK         0x0000FF00u

/* Ring powers, unity 16384, two per register */
#define WSC_RING_LOW_SHIFT           0u
#define WSC_RING_LOW_MASK            0x0000FFFFu
#define WSC_RING_HIGH_SHIFT          16u
#define WSC_RING_HIGH_MASK           0xFFFF0000u
#define WSC_RING_UNITY               16384u

/* AGC */
#define WSC_AGC_TARGET_SHIFT         0u
#define WSC_AGC_TARGET_MASK          0x0000FFFFu
#define WSC_AGC_SHIFT_SHIFT          16u
#define WSC_AGC_SHIFT_MASK           0x000F0000u
#define WSC_AGC_WINDOW_SHIFT         20u
#define WSC_AGC_WINDOW_MASK          0x00700000u

/* LOS */
#define WSC_LOS_THRESH_SHIFT         0u
#define WSC_LOS_THRESH_MASK          0x0000FFFFu
#define WSC_LOS_FAST_TWO_SHIFT       16u
#define WSC_LOS_FAST_TWO_MASK        0x00010000u

/* GAP_LIMIT */
#define WSC_GAP_LIMIT_CLOCKS_SHIFT   0u
#define WSC_GAP_LIMIT_CLOCKS_MASK    0x0000FFFFu

/* LOS_TIME */
#define WSC_LOS_TIME_DEBOUNCE_SHIFT  0u
#define WSC_LOS_TIME_DEBOUNCE_MASK   0x0000FFFFu
#define WSC_LOS_TIME_RESUME_SHIFT    16u
#define WSC_LOS_TIME_RESUME_MASK     0xFFFF0000u

/* FREQ_WORD, signed, 2^24 per turn */
#define WSC_FREQ_WORD_WORD_SHIFT     0u
#define WSC_FREQ_WORD_WORD_MASK      0x00FFFFFFu

/* Coefficient window words, 12-bit two's complement, unity 1024 */
#define WSC_COEF_RE_SHIFT            0u
#define WSC_COEF_RE_MASK             0x00000FFFu
#define WSC_COEF_IM_SHIFT            16u
#define WSC_COEF_IM_MASK             0x0FFF0000u
#define WSC_COEF_UNITY               1024u

/* =============================================================================
 * Reset values
 * ============================================================================= */

#define WSC_CTRL_RESET               0x00000006u
#define WSC_STATUS_RESET             0x00010000u
#define WSC_COMMIT_RESET             0x00000000u
#define WSC_FRAME_RESET              0x00000000u
#define WSC_COEF_CMD_RESET           0x00000000u
#define WSC_EVENT_RESET              0x00000000u
#define WSC_EVENT_MASK_RESET         0x00000000u
#define WSC_AGC_GAIN_RESET           0x01000100u
#define WSC_FORMAT_RESET             0x00000001u
#define WSC_ADAPT_RESET              0x0000000Au
#define WSC_PATTERN_RESET_S16        0x0001C840u
#define WSC_PATTERN_RESET_S4         0x00003210u
#define WSC_BPS_RESET                0x00000002u
#define WSC_LLR_SCALE_RESET          0x00002020u
#define WSC_RING_QPSK_RESET          0x00004000u
#define WSC_RING16_A_RESET           0x40000CCDu
#define WSC_RING16_B_RESET           0x00007333u
#define WSC_RING64_A_RESET           0x134D030Cu
#define WSC_RING64_B_RESET           0x51112DB7u
#define WSC_RING64_C_RESET           0x955570C3u
#define WSC_AGC_RESET                0x00300400u
#define WSC_LOS_RESET                0x00010040u
#define WSC_GAP_LIMIT_RESET          0x00001000u
#define WSC_LOS_TIME_RESET           0x00400100u
#define WSC_FREQ_WORD_RESET          0x00000000u
#define WSC_CNT_RESET                0x00000000u
#define WSC_COEF_SNAP_RESET          0x00000000u

#endif /* WSC_REGS_H */

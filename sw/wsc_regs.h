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
#define WSC_FLS_CMD                  0x028u
#define WSC_PILOT_STATUS             0x02Cu
#define WSC_FREQ_EST                 0x030u
#define WSC_SNR                      0x034u
#define WSC_PDL                      0x038u
#define WSC_DGD                      0x03Cu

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
#define WSC_GAINS                    0x0C0u
#define WSC_ACQ_CMA                  0x0C4u
#define WSC_ACQ_DPC                  0x0C8u
#define WSC_ACQ_HUNT                 0x0CCu
#define WSC_FLS                      0x0D0u
#define WSC_FREQ                     0x0D4u
#define WSC_PILOT                    0x0D8u
#define WSC_SING                     0x0DCu
#define WSC_MON                      0x0E0u
#define WSC_CMA_MOD_A                0x0E4u
#define WSC_CMA_MOD_B                0x0E8u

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
#define WSC_CNT_ROTATE               0x0A4u
#define WSC_CNT_REINIT               0x0A8u
#define WSC_CNT_SING                 0x0ACu
#define WSC_CNT_SLIP                 0x0B0u
#define WSC_CNT_UNLOCK               0x0B4u
#define WSC_CNT_WRONG                0x0B8u
#define WSC_CNT_ZSAT                 0x0BCu
#define WSC_CNT_MAX                  0xFFFFFFFFu

/* Skew alignment */
#define WSC_SKEW                     0x0F0u
#define WSC_CNT_SHIFT                0x0F4u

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
#define WSC_BUILD_VERSION_VALUE      0x03u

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
#define WSC_STATUS_FRAME_LOCK_SHIFT  5u
#define WSC_STATUS_FRAME_LOCK_MASK   0x00000020u
#define WSC_STATUS_FRAME_STALE_SHIFT 6u
#define WSC_STATUS_FRAME_STALE_MASK  0x00000040u
#define WSC_STATUS_REINIT_PEND_SHIFT 7u
#define WSC_STATUS_REINIT_PEND_MASK  0x00000080u
#define WSC_STATUS_EPOCH_SHIFT       8u
#define WSC_STATUS_EPOCH_MASK        0x00000F00u
#define WSC_STATUS_SEQ_STATE_SHIFT   12u
#define WSC_STATUS_SEQ_STATE_MASK    0x0000F000u
#define WSC_STATUS_FORMAT_SHIFT      16u
#define WSC_STATUS_FORMAT_MASK       0x00030000u
#define WSC_STATUS_ERR_MODE_SHIFT    18u
#define WSC_STATUS_ERR_MODE_MASK     0x000C0000u
#define WSC_STATUS_DPC_EN_SHIFT      20u
#define WSC_STATUS_DPC_EN_MASK       0x00100000u
#define WSC_STATUS_ROTATE_PEND_SHIFT 21u
#define WSC_STATUS_ROTATE_PEND_MASK  0x00200000u
#define WSC_STATUS_FREQ_FINE_SHIFT   22u
#define WSC_STATUS_FREQ_FINE_MASK    0x00400000u
#define WSC_STATUS_SHIFT_PEND_SHIFT  23u
#define WSC_STATUS_SHIFT_PEND_MASK   0x00800000u
#define WSC_STATUS_FRAME_HOLD_SHIFT  24u
#define WSC_STATUS_FRAME_HOLD_MASK   0x01000000u

/* Sequencer states in STATUS.SEQ_STATE */
#define WSC_SEQ_IDLE                 0u
#define WSC_SEQ_INIT                 1u
#define WSC_SEQ_CMA_QAM              2u
#define WSC_SEQ_CMA                  3u
#define WSC_SEQ_DPC                  4u
#define WSC_SEQ_SEARCH               5u
#define WSC_SEQ_SETTLE               6u
#define WSC_SEQ_HUNT                 7u
#define WSC_SEQ_TRACK                8u
#define WSC_SEQ_RESTART              9u
#define WSC_SEQ_RESUME               10u

/* Error modes in STATUS.ERR_MODE */
#define WSC_ERR_CMA                  0u
#define WSC_ERR_CMA_QAM              1u
#define WSC_ERR_DD                   2u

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
#define WSC_EVENT_ZSAT               (1u << 11)
#define WSC_EVENT_ROTATE             (1u << 12)
#define WSC_EVENT_REINIT             (1u << 13)
#define WSC_EVENT_SINGULAR           (1u << 14)
#define WSC_EVENT_SLIP               (1u << 15)
#define WSC_EVENT_LOCK               (1u << 16)
#define WSC_EVENT_UNLOCK             (1u << 17)
#define WSC_EVENT_WRONG              (1u << 18)
#define WSC_EVENT_FREQ_SAT           (1u << 19)
#define WSC_EVENT_FLS_DONE           (1u << 20)
#define WSC_EVENT_ALL                0x001FFFFFu

/* AGC_GAIN */
#define WSC_AGC_GAIN_X_SHIFT         0u
#define WSC_AGC_GAIN_X_MASK          0x00000FFFu
#define WSC_AGC_GAIN_Y_SHIFT         16u
#define WSC_AGC_GAIN_Y_MASK          0x0FFF0000u
#define WSC_AGC_GAIN_UNITY           256u

/* FLS_CMD */
#define WSC_FLS_CMD_START_SHIFT      0u
#define WSC_FLS_CMD_START_MASK       0x00000001u
#define WSC_FLS_CMD_BEST_SHIFT       16u
#define WSC_FLS_CMD_BEST_MASK        0x003F0000u
#define WSC_FLS_CMD_ROTATED_SHIFT    24u
#define WSC_FLS_CMD_ROTATED_MASK     0x01000000u
#define WSC_FLS_CMD_CANCELLED_SHIFT  25u
#define WSC_FLS_CMD_CANCELLED_MASK   0x02000000u

/* PILOT_STATUS */
#define WSC_PILOT_STATUS_LOCK_SHIFT         0u
#define WSC_PILOT_STATUS_LOCK_MASK          0x00000001u
#define WSC_PILOT_STATUS_NUMBER_VALID_SHIFT 1u
#define WSC_PILOT_STATUS_NUMBER_VALID_MASK  0x00000002u
#define WSC_PILOT_STATUS_SWAP_SHIFT         2u
#define WSC_PILOT_STATUS_SWAP_MASK          0x00000004u
#define WSC_PILOT_STATUS_QUAD_X_SHIFT       4u
#define WSC_PILOT_STATUS_QUAD_X_MASK        0x00000030u
#define WSC_PILOT_STATUS_QUAD_Y_SHIFT       6u
#define WSC_PILOT_STATUS_QUAD_Y_MASK        0x000000C0u
#define WSC_PILOT_STATUS_POSITION_SHIFT     8u
#define WSC_PILOT_STATUS_POSITION_MASK      0x00001F00u
#define WSC_PILOT_STATUS_WRONG_DATA_SHIFT   13u
#define WSC_PILOT_STATUS_WRONG_DATA_MASK    0x00002000u
#define WSC_PILOT_STATUS_PHASE_OK_SHIFT     14u
#define WSC_PILOT_STATUS_PHASE_OK_MASK      0x00004000u
#define WSC_PILOT_STATUS_FRAME_NUMBER_SHIFT 16u
#define WSC_PILOT_STATUS_FRAME_NUMBER_MASK  0xFFFF0000u

/* FREQ_EST */
#define WSC_FREQ_EST_WORD_SHIFT      0u
#define WSC_FREQ_EST_WORD_MASK       0x00FFFFFFu
#define WSC_FREQ_EST_SATURATED_SHIFT 31u
#define WSC_FREQ_EST_SATURATED_MASK  0x80000000u

/* SNR, 0.25 dB per step */
#define WSC_SNR_X_SHIFT              0u
#define WSC_SNR_X_MASK               0x000000FFu
#define WSC_SNR_Y_SHIFT              8u
#define WSC_SNR_Y_MASK               0x0000FF00u
#define WSC_SNR_VALID_SHIFT          31u
#define WSC_SNR_VALID_MASK           0x80000000u
#define WSC_SNR_QUARTER_DB           4u

/* PDL, 0.1 dB per step */
#define WSC_PDL_PDL_SHIFT            0u
#define WSC_PDL_PDL_MASK             0x000000FFu
#define WSC_PDL_EPOCH_SHIFT          8u
#define WSC_PDL_EPOCH_MASK           0x00000F00u
#define WSC_PDL_VALID_SHIFT          31u
#define WSC_PDL_VALID_MASK           0x80000000u

/* DGD, 1/256 symbol per step */
#define WSC_DGD_DGD_SHIFT            0u
#define WSC_DGD_DGD_MASK             0x00000FFFu
#define WSC_DGD_EPOCH_SHIFT          16u
#define WSC_DGD_EPOCH_MASK           0x000F0000u
#define WSC_DGD_VALID_SHIFT          31u
#define WSC_DGD_VALID_MASK           0x80000000u

/* SKEW: pilot skew of output Y against X in symbols and the row shifts of
 * the last shift applied, all signed */
#define WSC_SKEW_SKEW_SHIFT          0u
#define WSC_SKEW_SKEW_MASK           0x0000003Fu
#define WSC_SKEW_VALID_SHIFT         6u
#define WSC_SKEW_VALID_MASK          0x00000040u
#define WSC_SKEW_EPOCH_SHIFT         8u
#define WSC_SKEW_EPOCH_MASK          0x00000F00u
#define WSC_SKEW_SHIFT_X_SHIFT       16u
#define WSC_SKEW_SHIFT_X_MASK        0x00070000u
#define WSC_SKEW_SHIFT_Y_SHIFT       20u
#define WSC_SKEW_SHIFT_Y_MASK        0x00700000u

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
#define WSC_ADAPT_MU_CMA_STABLE_MIN  9u
#define WSC_GAINS_MU_DPC_STABLE_MIN  5u
#define WSC_GAINS_MU_DD_STABLE_MIN   8u
#define WSC_ADAPT_LEAK_SHIFT         8u
#define WSC_ADAPT_LEAK_MASK          0x00001F00u
#define WSC_ADAPT_LEAK_RESET         10u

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

/* GAINS */
#define WSC_GAINS_MU_DD_SHIFT        0u
#define WSC_GAINS_MU_DD_MASK         0x0000000Fu
#define WSC_GAINS_MU_DPC_SHIFT       8u
#define WSC_GAINS_MU_DPC_MASK        0x00000F00u
#define WSC_GAINS_DPC_WEIGHT_SHIFT   16u
#define WSC_GAINS_DPC_WEIGHT_MASK    0x00010000u

/* ACQ_CMA, ACQ_DPC and ACQ_HUNT, durations in blocks */
#define WSC_ACQ_CMA_CMA_SHIFT        0u
#define WSC_ACQ_CMA_CMA_MASK         0x0000FFFFu
#define WSC_ACQ_CMA_QAM_SHIFT        16u
#define WSC_ACQ_CMA_QAM_MASK         0xFFFF0000u
#define WSC_ACQ_DPC_DPC_SHIFT        0u
#define WSC_ACQ_DPC_DPC_MASK         0x0000FFFFu
#define WSC_ACQ_DPC_SETTLE_SHIFT     16u
#define WSC_ACQ_DPC_SETTLE_MASK      0xFFFF0000u
#define WSC_ACQ_HUNT_HUNT_SHIFT      0u
#define WSC_ACQ_HUNT_HUNT_MASK       0x0000FFFFu
#define WSC_ACQ_HUNT_RETRIES_SHIFT   16u
#define WSC_ACQ_HUNT_RETRIES_MASK    0x000F0000u
#define WSC_ACQ_HUNT_CONFIRM_SHIFT   20u
#define WSC_ACQ_HUNT_CONFIRM_MASK    0x00F00000u

/* FLS */
#define WSC_FLS_PAIRS_SHIFT          0u
#define WSC_FLS_PAIRS_MASK           0x0000FFFFu
#define WSC_FLS_MARGIN_SHIFT         16u
#define WSC_FLS_MARGIN_MASK          0xFFFF0000u

/* FREQ */
#define WSC_FREQ_AUTO_SHIFT          0u
#define WSC_FREQ_AUTO_MASK           0x00000001u
#define WSC_FREQ_ACQ_SHIFT_SHIFT     4u
#define WSC_FREQ_ACQ_SHIFT_MASK      0x000000F0u
#define WSC_FREQ_TRACK_SHIFT_SHIFT   8u
#define WSC_FREQ_TRACK_SHIFT_MASK    0x00000F00u
#define WSC_FREQ_WINDOW_SHIFT        12u
#define WSC_FREQ_WINDOW_MASK         0x0000F000u

/* PILOT */
#define WSC_PILOT_LOCK_SHIFT         0u
#define WSC_PILOT_LOCK_MASK          0x00000007u
#define WSC_PILOT_UNLOCK_SHIFT       4u
#define WSC_PILOT_UNLOCK_MASK        0x00000070u
#define WSC_PILOT_SLIP_SHIFT         8u
#define WSC_PILOT_SLIP_MASK          0x00000700u
#define WSC_PILOT_DUPLICATE_SHIFT    12u
#define WSC_PILOT_DUPLICATE_MASK     0x00007000u
#define WSC_PILOT_ERR_THRESH_SHIFT   16u
#define WSC_PILOT_ERR_THRESH_MASK    0x00FF0000u
#define WSC_PILOT_PHASE_THRESH_SHIFT 24u
#define WSC_PILOT_PHASE_THRESH_MASK  0xFF000000u

/* SING */
#define WSC_SING_FRACTION_SHIFT      0u
#define WSC_SING_FRACTION_MASK       0x000000FFu
#define WSC_SING_CHECKS_SHIFT        8u
#define WSC_SING_CHECKS_MASK         0x00000F00u
#define WSC_SING_TAP_SUM_SHIFT       12u
#define WSC_SING_TAP_SUM_MASK        0x00001000u

/* MON */
#define WSC_MON_SNR_WINDOW_SHIFT     0u
#define WSC_MON_SNR_WINDOW_MASK      0x0000000Fu
#define WSC_MON_SNR_WINDOW_MAX       12u
#define WSC_MON_LLR_AUTO_SHIFT       4u
#define WSC_MON_LLR_AUTO_MASK        0x00000010u

/* CMA_MOD_A and CMA_MOD_B, plain-CMA modulus, unity 16384 */
#define WSC_CMA_MOD_A_QPSK_SHIFT     0u
#define WSC_CMA_MOD_A_QPSK_MASK      0x0000FFFFu
#define WSC_CMA_MOD_A_QAM16_SHIFT    16u
#define WSC_CMA_MOD_A_QAM16_MASK     0xFFFF0000u
#define WSC_CMA_MOD_B_QAM64_SHIFT    0u
#define WSC_CMA_MOD_B_QAM64_MASK     0x0000FFFFu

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
#define WSC_ADAPT_RESET              0x00000A09u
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
#define WSC_FLS_CMD_RESET            0x00000000u
#define WSC_PILOT_STATUS_RESET       0x00000000u
#define WSC_SNR_RESET                0x00000000u
#define WSC_PDL_RESET                0x00000000u
#define WSC_DGD_RESET                0x00000000u
#define WSC_GAINS_RESET              0x00000608u
#define WSC_ACQ_CMA_RESET_S16        0x01000400u
#define WSC_ACQ_CMA_RESET_S4         0x04001000u
#define WSC_ACQ_DPC_RESET_S16        0x00400100u
#define WSC_ACQ_DPC_RESET_S4         0x01000400u
#define WSC_ACQ_HUNT_RESET_S16       0x00420200u
#define WSC_ACQ_HUNT_RESET_S4        0x00420800u
#define WSC_FLS_RESET                0x01000080u
#define WSC_FREQ_RESET               0x00004641u
#define WSC_PILOT_RESET              0x16102233u
#define WSC_SING_RESET               0x00001420u
#define WSC_MON_RESET                0x00000008u
#define WSC_CMA_MOD_A_RESET          0x547B4000u
#define WSC_CMA_MOD_B_RESET          0x00005862u
#define WSC_CNT_RESET                0x00000000u
#define WSC_COEF_SNAP_RESET          0x00000000u

#endif /* WSC_REGS_H */

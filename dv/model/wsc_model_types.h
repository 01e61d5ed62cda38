/* =============================================================================
 * wsc_model_types.h: shared types and constants of the slice model
 * ============================================================================= */

#ifndef WSC_MODEL_TYPES_H
#define WSC_MODEL_TYPES_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Sizes
 * ============================================================================= */

#define WSC_MAX_SYMBOLS      16
#define WSC_MAX_SAMPLES      (2 * WSC_MAX_SYMBOLS)
#define WSC_MAX_TAPS         11
#define WSC_NUM_POL          2
#define WSC_NUM_SELECTED     4
#define WSC_RINGS_TOTAL      10
#define WSC_RING_BASE_QPSK   0
#define WSC_RING_BASE_QAM16  1
#define WSC_RING_BASE_QAM64  4
#define WSC_BPS_PHASES       32
#define WSC_BPS_GROUP        4
#define WSC_BPS_HALF_MAX     4
#define WSC_EPOCH_MODULO     64
#define WSC_EPOCH_SHOWN      15
#define WSC_FRAME_SYMBOLS    2048
#define WSC_COEF_WORDS_MAX   (4 * WSC_MAX_TAPS)

/* =============================================================================
 * Pipeline timing, in clocks
 * ============================================================================= */

#define WSC_INGRESS_LAT      9
#define WSC_BUTTERFLY_LAT    6
#define WSC_CARRIER_LAT_BASE 13
#define WSC_PILOT_LAT        1
#define WSC_DEMAP_LAT        5
#define WSC_LOS_STEP_LAT     3
#define WSC_AGC_LAT          13
#define WSC_UPDATE_CLK       9
#define WSC_ACC_TO_USE       3
#define WSC_SHORT_LAT        6

/* =============================================================================
 * Enumerations
 * ============================================================================= */

enum {
  WSC_FMT_QPSK  = 0,
  WSC_FMT_QAM16 = 1,
  WSC_FMT_QAM64 = 2
};

enum {
  WSC_OP_NONE   = 0,
  WSC_OP_LOAD   = 1,
  WSC_OP_REINIT = 2,
  WSC_OP_ROTATE = 3,
  WSC_OP_SHIFT  = 4
};

enum {
  WSC_SEQ_IDLE    = 0,
  WSC_SEQ_INIT    = 1,
  WSC_SEQ_CMA_QAM = 2,
  WSC_SEQ_CMA     = 3,
  WSC_SEQ_DPC     = 4,
  WSC_SEQ_SEARCH  = 5,
  WSC_SEQ_SETTLE  = 6,
  WSC_SEQ_HUNT    = 7,
  WSC_SEQ_TRACK   = 8,
  WSC_SEQ_RESTART = 9,
  WSC_SEQ_RESUME  = 10
};

/* Error that drives the gradient engine (err_mode_e) */
enum {
  WSC_ERR_CMA     = 0,
  WSC_ERR_CMA_QAM = 1,
  WSC_ERR_DD      = 2
};

/* =============================================================================
 * Values
 * ============================================================================= */

typedef struct {
  int re;
  int im;
} wsc_cplx_t;

/* Delay report of coefficient operations (delay_report_t): the operations
 * taken together delay the output of row p by shift[p] symbols, or by an
 * unknown amount */
typedef struct {
  int op;
  int unknown;
  int shift[WSC_NUM_POL];
} wsc_delay_t;

/* Merge of an older report a and a newer report b (delay_merge) */
static inline wsc_delay_t wsc_delay_merge(wsc_delay_t a, wsc_delay_t b)
{
  wsc_delay_t m;
  int p;

  m.op      = a.op || b.op;
  m.unknown = a.unknown || b.unknown;
  for (p = 0; p < WSC_NUM_POL; p++) {
    int v = a.shift[p] + b.shift[p];
    if (v < -16 || v > 15) {
      m.unknown = 1;
    }
    m.shift[p] = v;
  }
  if (m.unknown) {
    m.shift[0] = 0;
    m.shift[1] = 0;
  }
  return m;
}

/* A report that moves an output */
static inline int wsc_delay_change(wsc_delay_t d)
{
  return d.op && (d.unknown || d.shift[0] != 0 || d.shift[1] != 0);
}

/* Tag of a block behind the butterfly (xtag_t). Symbol k is in format_prev
 * when k < format_lane and in format otherwise. */
typedef struct {
  int format;
  int format_prev;
  int format_lane;
  int frame_start;
  int epoch;
  int frame_pos;
  int frame_num;
  /* Operations on the bank since the previous valid block */
  wsc_delay_t delay;
} wsc_xtag_t;

/* Format of symbol k of a block */
static inline int wsc_symbol_format(const wsc_xtag_t *tag, int k)
{
  return k < tag->format_lane ? tag->format_prev : tag->format;
}

/* Active configuration (cfg_t) */
typedef struct {
  int     format;
  int     mu_cma;
  int     leak;
  int     slot[WSC_NUM_SELECTED];
  int     slot_step;
  int     bps_half;
  int     llr_scale[WSC_NUM_POL];
  int     ring_power[WSC_RINGS_TOTAL];
  int     agc_target;
  int     agc_shift;
  int     agc_window;
  int     los_thresh;
  int     fast_two;
  int     gap_limit;
  int     los_debounce;
  int     resume_blocks;
  int32_t freq_word;
  /* Gains of the other adaptation modes */
  int     mu_dd;
  int     mu_dpc;
  int     dpc_weight;
  /* Acquisition sequence */
  int     cma_blocks;
  int     qam_blocks;
  int     dpc_blocks;
  int     settle_blocks;
  int     hunt_blocks;
  int     retries;
  int     confirm_frames;
  /* False-lock search */
  int     fls_pairs;
  int     fls_margin;
  /* Frequency estimator */
  int     freq_auto;
  int     freq_acq_shift;
  int     freq_track_shift;
  int     freq_window;
  /* Pilot unit */
  int     pilot_lock_frames;
  int     pilot_unlock_frames;
  int     pilot_slip_pilots;
  int     pilot_dup_frames;
  int     pilot_err_thresh;
  int     pilot_phase_thresh;
  /* Singularity check and monitors */
  int     sing_fraction;
  int     sing_checks;
  int     sing_tap_sum;
  int     snr_window;
  int     llr_auto;
  /* Plain-CMA modulus by format */
  int     cma_modulus[3];
} wsc_cfg_t;

/* Flat cfg word layout used by the DPI wrappers (int cfg[WSC_CFG_WORDS]) */
enum {
  WSC_CFG_FORMAT           = 0,
  WSC_CFG_MU_CMA           = 1,
  WSC_CFG_LEAK             = 2,
  WSC_CFG_SLOT0            = 3,
  WSC_CFG_SLOT_STEP        = 7,
  WSC_CFG_BPS_HALF         = 8,
  WSC_CFG_LLR_SCALE0       = 9,
  WSC_CFG_RING_POWER0      = 11,
  WSC_CFG_AGC_TARGET       = 21,
  WSC_CFG_AGC_SHIFT        = 22,
  WSC_CFG_AGC_WINDOW       = 23,
  WSC_CFG_LOS_THRESH       = 24,
  WSC_CFG_FAST_TWO         = 25,
  WSC_CFG_GAP_LIMIT        = 26,
  WSC_CFG_LOS_DEBOUNCE     = 27,
  WSC_CFG_RESUME_BLOCKS    = 28,
  WSC_CFG_FREQ_WORD        = 29,
  WSC_CFG_MU_DD            = 32,
  WSC_CFG_MU_DPC           = 33,
  WSC_CFG_DPC_WEIGHT       = 34,
  WSC_CFG_CMA_BLOCKS       = 35,
  WSC_CFG_QAM_BLOCKS       = 36,
  WSC_CFG_DPC_BLOCKS       = 37,
  WSC_CFG_SETTLE_BLOCKS    = 38,
  WSC_CFG_HUNT_BLOCKS      = 39,
  WSC_CFG_RETRIES          = 40,
  WSC_CFG_CONFIRM_FRAMES   = 41,
  WSC_CFG_FLS_PAIRS        = 42,
  WSC_CFG_FLS_MARGIN       = 43,
  WSC_CFG_FREQ_AUTO        = 44,
  WSC_CFG_FREQ_ACQ_SHIFT   = 45,
  WSC_CFG_FREQ_TRACK_SHIFT = 46,
  WSC_CFG_FREQ_WINDOW      = 47,
  WSC_CFG_PILOT_LOCK       = 48,
  WSC_CFG_PILOT_UNLOCK     = 49,
  WSC_CFG_PILOT_SLIP       = 50,
  WSC_CFG_PILOT_DUP        = 51,
  WSC_CFG_PILOT_ERR        = 52,
  WSC_CFG_PILOT_PHASE      = 53,
  WSC_CFG_SING_FRACTION    = 54,
  WSC_CFG_SING_CHECKS      = 55,
  WSC_CFG_SNR_WINDOW       = 56,
  WSC_CFG_LLR_AUTO         = 57,
  WSC_CFG_SING_TAP_SUM     = 58,
  WSC_CFG_CMA_MOD_QPSK     = 59,
  WSC_CFG_CMA_MOD_QAM16    = 60,
  WSC_CFG_CMA_MOD_QAM64    = 61,
  WSC_CFG_WORDS            = 64
};

/* Reset value of the active configuration for a build of S symbols */
void wsc_cfg_reset(wsc_cfg_t *cfg, int symbols);

/* Flat words to and from the structure; the frequency word is sign-extended
 * from 24 bits */
void wsc_cfg_from_words(wsc_cfg_t *cfg, const int *words);
void wsc_cfg_to_words(const wsc_cfg_t *cfg, int *words);

#ifdef __cplusplus
}
#endif

#endif

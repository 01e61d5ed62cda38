/* =============================================================================
 * wsc_model_dd.h: decision-directed error unit stage model
 * ============================================================================= */

#ifndef WSC_MODEL_DD_H
#define WSC_MODEL_DD_H

#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Clocks from the butterfly output register to the short estimate input
 * and to the error output */
#define WSC_DD_SHORT_CLK 6
#define WSC_DD_ERR_CLK   9

/* =============================================================================
 * Stage pins
 * ============================================================================= */

/* One clock of wsc_dd_error. x, x_tag and sel_slot are those of the block in
 * the butterfly output register; short_phase and short_dec those of the
 * carrier recovery in the same clock, which belong to the block of six
 * clocks earlier. short_dec[i][p][s] is (im index << 3) | re index. */
typedef struct {
  int        rst_n;
  int        clear;
  int        x_valid;
  wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t x_tag;
  int        sel_slot[WSC_NUM_SELECTED];
  int        short_valid;
  int        short_phase;
  int        short_dec[WSC_BPS_PHASES][WSC_NUM_POL][WSC_NUM_SELECTED];
} wsc_dd_in_t;

/* Outputs held in the clock; dd_err and dd_epoch are zero while dd_valid is
 * low */
typedef struct {
  int        dd_valid;
  wsc_cplx_t dd_err[WSC_NUM_POL][WSC_NUM_SELECTED];
  int        dd_epoch;
} wsc_dd_out_t;

typedef struct wsc_dd wsc_dd_t;

/* =============================================================================
 * Stage API
 * ============================================================================= */

wsc_dd_t *wsc_dd_new(int symbols);
void      wsc_dd_free(wsc_dd_t *stage);
void      wsc_dd_step(wsc_dd_t *stage, const wsc_dd_in_t *in, wsc_dd_out_t *out);
void      wsc_dd_held(const wsc_dd_t *stage, wsc_dd_out_t *out);

/* =============================================================================
 * Arithmetic of the stage, for direct checks
 * ============================================================================= */

/* Decision table (DC_f[n][i], DS_f[n][i]) */
wsc_cplx_t wsc_dd_decision(int format, int level, int phase);

/* MDDA error of one symbol for level indices n_re, n_im at test phase i */
wsc_cplx_t wsc_dd_symbol(int format, int n_re, int n_im, int phase, wsc_cplx_t x);

#ifdef __cplusplus
}
#endif

#endif

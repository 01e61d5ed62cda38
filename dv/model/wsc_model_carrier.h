/* =============================================================================
 * wsc_model_carrier.h: carrier recovery stage model
 * ============================================================================= */

#ifndef WSC_MODEL_CARRIER_H
#define WSC_MODEL_CARRIER_H

#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Stage pins
 * ============================================================================= */

/* One clock of wsc_carrier, as driven during the clock. bps_half is the
 * HALF field of the active configuration. x[p][symbol] uses S symbols. */
typedef struct {
  int        rst_n;
  int        clear;
  int        bps_half;
  int        x_valid;
  wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t x_tag;
  int        sel_slot[WSC_NUM_SELECTED];
} wsc_carrier_in_t;

/* Outputs seen during the clock. z_valid is high 12 + A clocks after the
 * block's butterfly output clock, short_valid 6 clocks after it. phase is
 * Phi of the last group of the block in z. zsat is set where a component
 * of z saturated. short_dec[i][p][s] is
 * (im index << 3) | re index, the nearest level indices of Y_i of selected
 * symbol s, with index 0 at the most negative level. Every field is zero
 * while its valid is low. */
typedef struct {
  int        z_valid;
  wsc_cplx_t z[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t z_tag;
  int        zsat;
  int        phase;
  int        short_valid;
  int        short_phase;
  int        short_dec[WSC_BPS_PHASES][WSC_NUM_POL][WSC_NUM_SELECTED];
} wsc_carrier_out_t;

typedef struct wsc_carrier wsc_carrier_t;

/* =============================================================================
 * Stage API
 * ============================================================================= */

/* A new stage starts in hard reset state. */
wsc_carrier_t *wsc_carrier_new(int symbols);
void           wsc_carrier_free(wsc_carrier_t *stage);

/* Look-ahead A in blocks and latency 12 + A in clocks for S symbols */
int wsc_carrier_lookahead(int symbols);
int wsc_carrier_latency(int symbols);

/* One clock: the outputs seen during the clock for these inputs, then the
 * state after the rising edge that ends it. rst_n low resets the stage
 * asynchronously and gives reset outputs; clear high resets it at the end
 * of the clock. */
void wsc_carrier_step(wsc_carrier_t *stage, const wsc_carrier_in_t *in, wsc_carrier_out_t *out);

/* Outputs held in the current clock, without stepping */
void wsc_carrier_held(const wsc_carrier_t *stage, wsc_carrier_out_t *out);

/* =============================================================================
 * Tables and arithmetic of the stage, for direct checks
 * ============================================================================= */

/* Test-phase phasor (bc_i, bs_i), i = 0..31 */
wsc_cplx_t wsc_bps_phasor(int phase);

/* Distance table DT_f(y), y = -127..127 */
int wsc_bps_distance(int format, int y);

/* Nearest level index of y for a format, index 0 at the most negative level */
int wsc_bps_level_index(int format, int y);

/* Carrier phasor (rc7[j], rs7[j]), j = 0..127 */
wsc_cplx_t wsc_carrier_phasor(int phase);

#ifdef __cplusplus
}
#endif

#endif

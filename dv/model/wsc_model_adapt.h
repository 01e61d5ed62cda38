/* =============================================================================
 * wsc_model_adapt.h: blind error and gradient engine stage model
 * ============================================================================= */

#ifndef WSC_MODEL_ADAPT_H
#define WSC_MODEL_ADAPT_H

#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Stage pins
 * ============================================================================= */

/* One clock of wsc_blind_error and wsc_gradient together, as driven during
 * the clock. Arrays are indexed as the ports: r[q][sample], x[p][symbol],
 * stage[p][q][t]. Only S symbols, 2S samples and T taps are used. */
typedef struct {
  int        rst_n;
  int        clear;
  wsc_cfg_t  cfg;
  int        cfg_commit;
  int        adapt;
  int        freeze;
  int        r_valid;
  wsc_cplx_t r[WSC_NUM_POL][WSC_MAX_SAMPLES];
  int        x_valid;
  wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t x_tag;
  int        op_load;
  wsc_cplx_t stage[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int        op_reinit;
  int        op_rotate;
  int        rot_angle;
} wsc_adapt_in_t;

/* Outputs seen during the clock. sel_slot is already reduced modulo S.
 * op_ack and op_cancel are combinational in the clock of the operation.
 * acc_sat is high in the clock after an update that saturated. coef_load is
 * high in clock u + 2 for accumulators written at the end of clock u, and
 * coef then holds the rounded set held at u + 1, with its epoch. A rotation
 * acknowledged in clock u writes its last tap at the end of u + T + 3, and
 * coef keeps the set and epoch from before it until u + T + 5, when
 * coef_load rises. acc_epoch is the accumulators' epoch held in the
 * clock. */
typedef struct {
  int        sel_slot[WSC_NUM_SELECTED];
  int        op_ack;
  int        op_cancel;
  int        acc_sat;
  wsc_cplx_t coef[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int        coef_epoch;
  int        coef_load;
  int        acc_epoch;
} wsc_adapt_out_t;

typedef struct wsc_adapt wsc_adapt_t;

/* =============================================================================
 * Stage API
 * ============================================================================= */

/* A new stage starts in hard reset state. */
wsc_adapt_t *wsc_adapt_new(int symbols, int taps);
void         wsc_adapt_free(wsc_adapt_t *stage);

/* One clock: the outputs seen during the clock for these inputs, then the
 * state after the rising edge that ends it. rst_n low resets the stage
 * asynchronously and gives reset outputs; clear high resets it at the end
 * of the clock. */
void wsc_adapt_step(wsc_adapt_t *stage, const wsc_adapt_in_t *in, wsc_adapt_out_t *out);

/* Registered outputs held in the current clock, without stepping; the
 * combinational fields are zero */
void wsc_adapt_held(const wsc_adapt_t *stage, wsc_adapt_out_t *out);

/* Accumulator acc_pq[t] as held in the current clock (26-bit, unity 2^24) */
wsc_cplx_t wsc_adapt_acc(const wsc_adapt_t *stage, int p, int q, int t);

/* Number of updates with a saturated accumulator since hard reset */
uint32_t wsc_adapt_sat_updates(const wsc_adapt_t *stage);

/* =============================================================================
 * Arithmetic of the stage, for direct checks
 * ============================================================================= */

/* Blind error of one symbol x for a format and the ten ring powers */
wsc_cplx_t wsc_blind_error(int format, const int *ring_power, wsc_cplx_t x);

/* Coefficient of an accumulator: sat(rnd(acc, 14), 12) per component */
wsc_cplx_t wsc_acc_to_coef(wsc_cplx_t acc);

/* Rotation phasor of a 10-bit angle: (rc[a], rs[a]) */
wsc_cplx_t wsc_rotation_phasor(int angle);

#ifdef __cplusplus
}
#endif

#endif

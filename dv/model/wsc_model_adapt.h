/* =============================================================================
 * wsc_model_adapt.h: gradient engine stage model
 * ============================================================================= */

#ifndef WSC_MODEL_ADAPT_H
#define WSC_MODEL_ADAPT_H

#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Error source values of err_mode (err_mode_e); 3 selects the blind unit */
#define WSC_ADAPT_ERR_CMA     0
#define WSC_ADAPT_ERR_CMA_QAM 1
#define WSC_ADAPT_ERR_DD      2

/* Clocks from the butterfly output register to the write of each term */
#define WSC_GRAD_WRITE_BLIND  12
#define WSC_GRAD_WRITE_DD     13
#define WSC_GRAD_WRITE_DPC    13

/* Clocks from the butterfly output register to each error input */
#define WSC_GRAD_BLIND_ERR_CLK 8
#define WSC_GRAD_DD_ERR_CLK    9
#define WSC_GRAD_DPC_CLK       10

/* =============================================================================
 * Gradient engine pins
 * ============================================================================= */

/* One clock of wsc_gradient, as driven during the clock. Arrays are indexed
 * as the ports: r[q][sample], e[p][slot], stage[p][q][t]. Only 2S samples
 * and T taps are used. The configuration fields read are mu_cma, mu_dd,
 * mu_dpc, leak, slot and slot_step. */
typedef struct {
  int        rst_n;
  int        clear;
  wsc_cfg_t  cfg;
  int        cfg_commit;
  int        adapt;
  int        err_mode;
  int        dpc_en;
  int        freeze;
  int        r_valid;
  wsc_cplx_t r[WSC_NUM_POL][WSC_MAX_SAMPLES];
  int        x_valid;
  int        e_valid;
  wsc_cplx_t e[WSC_NUM_POL][WSC_NUM_SELECTED];
  int        e_epoch;
  int        dd_valid;
  wsc_cplx_t dd_err[WSC_NUM_POL][WSC_NUM_SELECTED];
  int        dd_epoch;
  int        dpc_valid;
  int        dpc_phase;
  int        dpc_epoch;
  int        op_load;
  wsc_cplx_t stage[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int        op_reinit;
  int        centre_shift;
  int        op_shift;
  int        shift[WSC_NUM_POL];
  int        op_rotate;
  int        rot_angle;
} wsc_grad_in_t;

/* Outputs seen during the clock. sel_slot is already reduced modulo S.
 * op_ack and op_cancel are combinational in the clock of the operation.
 * acc_sat is high in the clock after an update that saturated. coef_load is
 * high in clock u + 2 for accumulators written at the end of clock u, and
 * coef then holds the rounded set held at u + 1, with its epoch. A rotation
 * acknowledged in clock u writes its last tap at the end of u + T + 4, and
 * coef keeps the set and epoch from before it until u + T + 6, when
 * coef_load rises. acc_epoch is the accumulators' epoch held in the
 * clock. */
typedef struct {
  int        sel_slot[WSC_NUM_SELECTED];
  int        op_ack;
  int        op_cancel;
  int        acc_sat;
  wsc_cplx_t coef[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int        coef_epoch;
  wsc_delay_t coef_delay;
  int        coef_load;
  int        acc_epoch;
} wsc_grad_out_t;

typedef struct wsc_grad wsc_grad_t;

/* =============================================================================
 * Gradient engine API
 * ============================================================================= */

/* A new stage starts in hard reset state. */
wsc_grad_t *wsc_grad_new(int symbols, int taps);
void        wsc_grad_free(wsc_grad_t *stage);

/* One clock: the outputs seen during the clock for these inputs, then the
 * state after the rising edge that ends it. rst_n low resets the stage
 * asynchronously and gives reset outputs; clear high resets it at the end
 * of the clock. */
void wsc_grad_step(wsc_grad_t *stage, const wsc_grad_in_t *in, wsc_grad_out_t *out);

/* Registered outputs held in the current clock, without stepping; the
 * combinational fields are zero */
void wsc_grad_held(const wsc_grad_t *stage, wsc_grad_out_t *out);

/* Accumulator acc_pq[t] as held in the current clock (26-bit, unity 2^24) */
wsc_cplx_t wsc_grad_acc(const wsc_grad_t *stage, int p, int q, int t);

/* Number of updates written since hard reset, and of those that saturated */
uint32_t wsc_grad_updates(const wsc_grad_t *stage);
uint32_t wsc_grad_sat_updates(const wsc_grad_t *stage);

/* =============================================================================
 * Blind error and gradient engine together
 * ============================================================================= */

/* The CMA-QAM blind error unit and the gradient engine as one stage, with
 * the blind error computed inside (err_mode CMA-QAM, no DPC), for the
 * self-tests of the update and operation timing */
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
  int        centre_shift;
  int        op_shift;
  int        shift[WSC_NUM_POL];
  int        op_rotate;
  int        rot_angle;
} wsc_adapt_in_t;

typedef wsc_grad_out_t wsc_adapt_out_t;

typedef struct wsc_adapt wsc_adapt_t;

wsc_adapt_t *wsc_adapt_new(int symbols, int taps);
void         wsc_adapt_free(wsc_adapt_t *stage);
void         wsc_adapt_step(wsc_adapt_t *stage, const wsc_adapt_in_t *in, wsc_adapt_out_t *out);
void         wsc_adapt_held(const wsc_adapt_t *stage, wsc_adapt_out_t *out);
wsc_cplx_t   wsc_adapt_acc(const wsc_adapt_t *stage, int p, int q, int t);
uint32_t     wsc_adapt_sat_updates(const wsc_adapt_t *stage);

/* =============================================================================
 * Arithmetic of the stage, for direct checks
 * ============================================================================= */

/* CMA-QAM error of one symbol x for a format and the ten ring powers */
wsc_cplx_t wsc_blind_error(int format, const int *ring_power, wsc_cplx_t x);

/* Coefficient of an accumulator: sat(rnd(acc, 14), 12) per component */
wsc_cplx_t wsc_acc_to_coef(wsc_cplx_t acc);

/* Rotation phasor of a 10-bit angle: (rc[a], rs[a]) */
wsc_cplx_t wsc_rotation_phasor(int angle);

/* DPC row term component d(a) = sat(rnd(dphi * floor(acc / 2^10), mu), 26) */
int64_t wsc_dpc_row_term(int dphi, int64_t acc, int mu_dpc);

#ifdef __cplusplus
}
#endif

#endif

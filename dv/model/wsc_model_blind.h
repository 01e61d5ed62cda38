/* =============================================================================
 * wsc_model_blind.h: blind error unit stage model with DPC
 * ============================================================================= */

#ifndef WSC_MODEL_BLIND_H
#define WSC_MODEL_BLIND_H

#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Clocks from the butterfly output register to each output */
#define WSC_BLIND_ERR_CLK  8
#define WSC_BLIND_PAIR_CLK 8
#define WSC_BLIND_DPC_CLK  10

/* Most test phases of one pair of ring classes */
#define WSC_DPC_MAX_PHASES 24

/* =============================================================================
 * Stage pins
 * ============================================================================= */

/* One clock of wsc_blind_error, as driven during the clock. x[p][symbol],
 * sel_slot the slots of the block at the butterfly output. The configuration
 * fields read are ring_power and dpc_weight. */
typedef struct {
  int        rst_n;
  int        clear;
  wsc_cfg_t  cfg;
  int        err_mode;
  int        dpc_en;
  int        x_valid;
  wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t x_tag;
  int        sel_slot[WSC_NUM_SELECTED];
} wsc_blind_in_t;

/* Outputs held in the clock. The data fields of an output group are zero
 * while its valid is low. pair_angle is A_0 (12-bit binary angle),
 * pair_ring[0] and pair_ring[1] the classes of X1 and X2, dpc_phase the
 * signed sum of the block. */
typedef struct {
  int        e_valid;
  wsc_cplx_t e[WSC_NUM_POL][WSC_NUM_SELECTED];
  int        e_epoch;
  int        pair_valid;
  int        pair_angle;
  int        pair_ring[WSC_NUM_POL];
  int        pair_format;
  int        pair_epoch;
  int        dpc_valid;
  int        dpc_phase;
  int        dpc_epoch;
} wsc_blind_out_t;

typedef struct wsc_blind wsc_blind_t;

/* =============================================================================
 * Stage API
 * ============================================================================= */

wsc_blind_t *wsc_blind_new(int symbols);
void         wsc_blind_free(wsc_blind_t *stage);

/* One clock: the outputs seen during the clock, then the state after the
 * edge that ends it. rst_n low resets at once; clear high drops the block
 * of the clock and empties the pipeline at the end of the clock. */
void wsc_blind_step(wsc_blind_t *stage, const wsc_blind_in_t *in, wsc_blind_out_t *out);
void wsc_blind_held(const wsc_blind_t *stage, wsc_blind_out_t *out);

/* =============================================================================
 * Arithmetic of the stage, for direct checks
 * ============================================================================= */

/* Error of one symbol in an error mode, with the plain-CMA modulus of each
 * format in cma_mod and the ring class in *ring */
wsc_cplx_t wsc_blind_symbol(int format, int err_mode, const int *ring_power,
                            const int *cma_mod, wsc_cplx_t x, int *ring);

/* Reset value of the plain-CMA modulus of a format, unity 2^14 */
int wsc_cma_modulus(int format);

/* Angle A of x1*conj(x2) by the vectoring CORDIC, 12-bit binary angle */
int wsc_dpc_cordic(wsc_cplx_t x1, wsc_cplx_t x2);

/* CORDIC step angle AT_i, i = 0..8 */
int wsc_dpc_cordic_step(int i);

/* wrap(v) = ((v + 512) mod 1024) - 512 */
int wsc_dpc_wrap(int v);

/* Test phases of ring classes (h1, h2) of a format, ascending; returns
 * their number */
int wsc_dpc_test_phases(int format, int h1, int h2, int *phases);

/* dphi of one pair: the wrapped difference of smallest magnitude */
int wsc_dpc_select(int format, int h1, int h2, int angle);

/* Weight of a pair of ring powers: 64, or min(rnd(P1*P2, 22), 255) */
int wsc_dpc_weight(int weighted, int power1, int power2);

#ifdef __cplusplus
}
#endif

#endif

/* =============================================================================
 * wsc_model_units.h: ingress, butterfly, demapper and control models
 * ============================================================================= */

#ifndef WSC_MODEL_UNITS_H
#define WSC_MODEL_UNITS_H

#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Ingress
 * ============================================================================= */

typedef struct {
  int        rst_n;
  int        clear;
  wsc_cfg_t  cfg;
  int        cfg_commit;
  int        agc_en;
  int        in_valid;
  wsc_cplx_t in[WSC_NUM_POL][WSC_MAX_SAMPLES];
  int        in_format;
  int        in_format_prev;
  int        in_format_lane;
  int        in_frame_start;
} wsc_ingress_in_t;

typedef struct {
  int        r_valid;
  wsc_cplx_t r[WSC_NUM_POL][WSC_MAX_SAMPLES];
  int        r_format;
  int        r_format_prev;
  int        r_format_lane;
  int        r_frame_start;
  int        rsat;
  int        fast_loss;
  int        los;
  int        ev_fast_loss;
  int        ev_los_set;
  int        ev_los_clear;
  int        agc_gain[WSC_NUM_POL];
} wsc_ingress_out_t;

typedef struct wsc_ingress wsc_ingress_t;

wsc_ingress_t *wsc_ingress_new(int symbols);
void           wsc_ingress_free(wsc_ingress_t *unit);
void           wsc_ingress_held(const wsc_ingress_t *unit, wsc_ingress_out_t *out);
void           wsc_ingress_step(wsc_ingress_t *unit, const wsc_ingress_in_t *in, wsc_ingress_out_t *out);

/* =============================================================================
 * Butterfly
 * ============================================================================= */

typedef struct {
  int        rst_n;
  int        clear;
  int        r_valid;
  wsc_cplx_t r[WSC_NUM_POL][WSC_MAX_SAMPLES];
  int        r_format;
  int        r_format_prev;
  int        r_format_lane;
  int        r_frame_start;
  wsc_cplx_t coef[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int        coef_epoch;
  wsc_delay_t coef_delay;
  int        coef_load;
} wsc_butterfly_in_t;

typedef struct {
  int        x_valid;
  wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t x_tag;
  int        xsat;
  wsc_cplx_t bank[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int        bank_epoch;
} wsc_butterfly_out_t;

typedef struct wsc_butterfly wsc_butterfly_t;

wsc_butterfly_t *wsc_butterfly_new(int symbols, int taps);
void             wsc_butterfly_free(wsc_butterfly_t *unit);
void             wsc_butterfly_held(const wsc_butterfly_t *unit, wsc_butterfly_out_t *out);
void             wsc_butterfly_step(wsc_butterfly_t *unit, const wsc_butterfly_in_t *in,
                                    wsc_butterfly_out_t *out);

/* =============================================================================
 * Demapper
 * ============================================================================= */

typedef struct {
  int        rst_n;
  int        clear;
  int        llr_scale[WSC_NUM_POL];
  int        z_valid;
  wsc_cplx_t z[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t z_tag;
} wsc_demap_in_t;

typedef struct {
  int        out_valid;
  int        hard[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  int        llr[WSC_NUM_POL][WSC_MAX_SYMBOLS][6];
  int        frame_start;
  int        format[WSC_MAX_SYMBOLS];
} wsc_demap_out_t;

typedef struct wsc_demap wsc_demap_t;

wsc_demap_t *wsc_demap_new(int symbols);
void         wsc_demap_free(wsc_demap_t *unit);
void         wsc_demap_held(const wsc_demap_t *unit, wsc_demap_out_t *out);
void         wsc_demap_step(wsc_demap_t *unit, const wsc_demap_in_t *in, wsc_demap_out_t *out);

/* Max-log metric Lambda of every bit of one dimension y; returns the number
 * of bits of the dimension */
int wsc_demap_metrics(int format, int y, int *lambda);

/* LLR of a metric for an LLR scale */
int wsc_demap_llr(int lambda, int scale);

#ifdef __cplusplus
}
#endif

#endif

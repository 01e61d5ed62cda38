/* =============================================================================
 * wsc_model_unit_dpi.c: DPI-C wrappers of the stage models
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model_adapt.h"
#include "wsc_model_arith.h"
#include "wsc_model_carrier.h"
#include "wsc_model_dpi.h"

/* =============================================================================
 * Blind error and gradient engine
 * ============================================================================= */

typedef struct {
  wsc_adapt_t *stage;
  int          symbols;
  int          taps;
} adapt_handle_t;

void *wsc_dpi_adapt_new(int symbols, int taps)
{
  adapt_handle_t *h;
  wsc_adapt_t *stage = wsc_adapt_new(symbols, taps);

  if (stage == NULL) {
    return NULL;
  }
  h = (adapt_handle_t *)malloc(sizeof(adapt_handle_t));
  if (h == NULL) {
    wsc_adapt_free(stage);
    return NULL;
  }
  h->stage   = stage;
  h->symbols = symbols;
  h->taps    = taps;
  return (void *)h;
}

void wsc_dpi_adapt_free(void *stage)
{
  adapt_handle_t *h = (adapt_handle_t *)stage;

  if (h != NULL) {
    wsc_adapt_free(h->stage);
    free(h);
  }
}

static void coef_from_words(const adapt_handle_t *h, const int *re, const int *im,
                            wsc_cplx_t set[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS])
{
  int i;

  for (i = 0; i < 4 * h->taps; i++) {
    wsc_cplx_t *c = &set[i / (2 * h->taps)][(i / h->taps) & 1][i % h->taps];
    c->re = wsc_sign_extend((uint32_t)re[i], 12);
    c->im = wsc_sign_extend((uint32_t)im[i], 12);
  }
}

void wsc_dpi_adapt_step(void *stage,
                        int rst_n, int clear, const int *cfg, int cfg_commit,
                        int adapt, int freeze,
                        int r_valid, const int *r_re, const int *r_im,
                        int x_valid, const int *x_re, const int *x_im,
                        int x_format, int x_frame_start, int x_epoch,
                        int op_load, const int *stage_re, const int *stage_im,
                        int op_reinit, int op_rotate, int rot_angle,
                        int *sel_slot, int *op_ack, int *op_cancel, int *acc_sat,
                        int *coef_re, int *coef_im, int *coef_epoch, int *coef_load,
                        int *acc_epoch)
{
  adapt_handle_t *h = (adapt_handle_t *)stage;
  wsc_adapt_in_t in;
  wsc_adapt_out_t out;
  int p;
  int n;
  int i;

  memset(&in, 0, sizeof(in));
  in.rst_n      = rst_n != 0;
  in.clear      = clear != 0;
  wsc_cfg_from_words(&in.cfg, cfg);
  in.cfg_commit = cfg_commit != 0;
  in.adapt      = adapt != 0;
  in.freeze     = freeze != 0;
  in.r_valid    = r_valid != 0;
  in.x_valid    = x_valid != 0;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < 2 * h->symbols; n++) {
      in.r[p][n].re = wsc_sign_extend((uint32_t)r_re[p * 32 + n], 8);
      in.r[p][n].im = wsc_sign_extend((uint32_t)r_im[p * 32 + n], 8);
    }
    for (n = 0; n < h->symbols; n++) {
      in.x[p][n].re = wsc_sign_extend((uint32_t)x_re[p * 16 + n], 12);
      in.x[p][n].im = wsc_sign_extend((uint32_t)x_im[p * 16 + n], 12);
    }
  }
  in.x_tag.format      = x_format & 3;
  in.x_tag.frame_start = x_frame_start != 0;
  in.x_tag.epoch       = x_epoch & (WSC_EPOCH_MODULO - 1);
  in.op_load           = op_load != 0;
  coef_from_words(h, stage_re, stage_im, in.stage);
  in.op_reinit         = op_reinit != 0;
  in.op_rotate         = op_rotate != 0;
  in.rot_angle         = rot_angle & 1023;

  wsc_adapt_step(h->stage, &in, &out);

  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    sel_slot[i] = out.sel_slot[i];
  }
  *op_ack     = out.op_ack;
  *op_cancel  = out.op_cancel;
  *acc_sat    = out.acc_sat;
  for (i = 0; i < 4 * h->taps; i++) {
    const wsc_cplx_t *c = &out.coef[i / (2 * h->taps)][(i / h->taps) & 1][i % h->taps];
    coef_re[i] = c->re;
    coef_im[i] = c->im;
  }
  *coef_epoch = out.coef_epoch;
  *coef_load  = out.coef_load;
  *acc_epoch  = out.acc_epoch;
}

static wsc_cplx_t adapt_acc_word(void *stage, int idx)
{
  adapt_handle_t *h = (adapt_handle_t *)stage;
  wsc_cplx_t zero = {0, 0};

  if (h == NULL || idx < 0 || idx >= 4 * h->taps) {
    return zero;
  }
  return wsc_adapt_acc(h->stage, idx / (2 * h->taps), (idx / h->taps) & 1, idx % h->taps);
}

int wsc_dpi_adapt_acc_re(void *stage, int idx)
{
  return adapt_acc_word(stage, idx).re;
}

int wsc_dpi_adapt_acc_im(void *stage, int idx)
{
  return adapt_acc_word(stage, idx).im;
}

/* =============================================================================
 * Carrier recovery
 * ============================================================================= */

typedef struct {
  wsc_carrier_t *stage;
  int            symbols;
} carrier_handle_t;

void *wsc_dpi_carrier_new(int symbols)
{
  carrier_handle_t *h;
  wsc_carrier_t *stage = wsc_carrier_new(symbols);

  if (stage == NULL) {
    return NULL;
  }
  h = (carrier_handle_t *)malloc(sizeof(carrier_handle_t));
  if (h == NULL) {
    wsc_carrier_free(stage);
    return NULL;
  }
  h->stage   = stage;
  h->symbols = symbols;
  return (void *)h;
}

void wsc_dpi_carrier_free(void *stage)
{
  carrier_handle_t *h = (carrier_handle_t *)stage;

  if (h != NULL) {
    wsc_carrier_free(h->stage);
    free(h);
  }
}

void wsc_dpi_carrier_step(void *stage,
                          int rst_n, int clear, int bps_half,
                          int x_valid, const int *x_re, const int *x_im,
                          int x_format, int x_frame_start, int x_epoch,
                          const int *sel_slot,
                          int *z_valid, int *z_re, int *z_im,
                          int *z_format, int *z_frame_start, int *z_epoch,
                          int *phase, int *short_valid, int *short_phase,
                          int *short_dec)
{
  carrier_handle_t *h = (carrier_handle_t *)stage;
  wsc_carrier_in_t in;
  wsc_carrier_out_t out;
  int p;
  int n;
  int i;

  memset(&in, 0, sizeof(in));
  in.rst_n    = rst_n != 0;
  in.clear    = clear != 0;
  in.bps_half = bps_half & 7;
  in.x_valid  = x_valid != 0;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < h->symbols; n++) {
      in.x[p][n].re = wsc_sign_extend((uint32_t)x_re[p * 16 + n], 12);
      in.x[p][n].im = wsc_sign_extend((uint32_t)x_im[p * 16 + n], 12);
    }
  }
  in.x_tag.format      = x_format & 3;
  in.x_tag.frame_start = x_frame_start != 0;
  in.x_tag.epoch       = x_epoch & (WSC_EPOCH_MODULO - 1);
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    in.sel_slot[i] = sel_slot[i] & 15;
  }

  wsc_carrier_step(h->stage, &in, &out);

  *z_valid = out.z_valid;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < WSC_MAX_SYMBOLS; n++) {
      z_re[p * 16 + n] = out.z[p][n].re;
      z_im[p * 16 + n] = out.z[p][n].im;
    }
  }
  *z_format      = out.z_tag.format;
  *z_frame_start = out.z_tag.frame_start;
  *z_epoch       = out.z_tag.epoch;
  *phase         = out.phase;
  *short_valid   = out.short_valid;
  *short_phase   = out.short_phase;
  for (i = 0; i < WSC_BPS_PHASES; i++) {
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (n = 0; n < WSC_NUM_SELECTED; n++) {
        short_dec[(i * 2 + p) * 4 + n] = out.short_dec[i][p][n];
      }
    }
  }
}

/* =============================================================================
 * wsc_model_unit_dpi.c: DPI-C wrappers of the stage models
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model_adapt.h"
#include "wsc_model_blind.h"
#include "wsc_model_dd.h"
#include "wsc_model_fls.h"
#include "wsc_model_arith.h"
#include "wsc_model_carrier.h"
#include "wsc_model_ctrl.h"
#include "wsc_model_pilot.h"
#include "wsc_model_dpi.h"

/* Delay report as one word: shift of row 0 in bits 5:0, of row 1 in bits
 * 13:8, op in bit 16 and unknown in bit 17 */
static int wsc_delay_pack(const wsc_delay_t *d)
{
  return (d->shift[0] & 63) | ((d->shift[1] & 63) << 8) | (d->op << 16) | (d->unknown << 17);
}

static wsc_delay_t wsc_delay_unpack(int word)
{
  wsc_delay_t d;

  d.shift[0] = wsc_sign_extend((uint32_t)word & 63u, 6);
  d.shift[1] = wsc_sign_extend((uint32_t)(word >> 8) & 63u, 6);
  d.op       = (word >> 16) & 1;
  d.unknown  = (word >> 17) & 1;
  return d;
}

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
  in.x_tag.format_prev = x_format & 3;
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
 * Adaptation units one by one
 * ============================================================================= */

/* Error arrays are p*4 + slot */
static void errors_from_words(const int *re, const int *im,
                              wsc_cplx_t e[WSC_NUM_POL][WSC_NUM_SELECTED])
{
  int p;
  int i;

  for (p = 0; p < WSC_NUM_POL; p++) {
    for (i = 0; i < WSC_NUM_SELECTED; i++) {
      e[p][i].re = wsc_sign_extend((uint32_t)re[p * 4 + i], 12);
      e[p][i].im = wsc_sign_extend((uint32_t)im[p * 4 + i], 12);
    }
  }
}

static void errors_to_words(const wsc_cplx_t e[WSC_NUM_POL][WSC_NUM_SELECTED], int *re, int *im)
{
  int p;
  int i;

  for (p = 0; p < WSC_NUM_POL; p++) {
    for (i = 0; i < WSC_NUM_SELECTED; i++) {
      re[p * 4 + i] = e[p][i].re;
      im[p * 4 + i] = e[p][i].im;
    }
  }
}

static void symbols_from_words(int symbols, const int *re, const int *im,
                               wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS])
{
  int p;
  int n;

  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < symbols; n++) {
      x[p][n].re = wsc_sign_extend((uint32_t)re[p * 16 + n], 12);
      x[p][n].im = wsc_sign_extend((uint32_t)im[p * 16 + n], 12);
    }
  }
}

/* Gradient engine */

typedef struct {
  wsc_grad_t *stage;
  int         symbols;
  int         taps;
} grad_handle_t;

void *wsc_dpi_grad_new(int symbols, int taps)
{
  grad_handle_t *h;
  wsc_grad_t *stage = wsc_grad_new(symbols, taps);

  if (stage == NULL) {
    return NULL;
  }
  h = (grad_handle_t *)malloc(sizeof(grad_handle_t));
  if (h == NULL) {
    wsc_grad_free(stage);
    return NULL;
  }
  h->stage   = stage;
  h->symbols = symbols;
  h->taps    = taps;
  return (void *)h;
}

void wsc_dpi_grad_free(void *stage)
{
  grad_handle_t *h = (grad_handle_t *)stage;

  if (h != NULL) {
    wsc_grad_free(h->stage);
    free(h);
  }
}

void wsc_dpi_grad_step(void *stage,
                       int rst_n, int clear, const int *cfg, int mu_dd, int mu_dpc,
                       int cfg_commit, int adapt, int err_mode, int dpc_en, int freeze,
                       int r_valid, const int *r_re, const int *r_im, int x_valid,
                       int e_valid, const int *e_re, const int *e_im, int e_epoch,
                       int dd_valid, const int *dd_re, const int *dd_im, int dd_epoch,
                       int dpc_valid, int dpc_phase, int dpc_epoch,
                       int op_load, const int *stage_re, const int *stage_im,
                       int op_reinit, int centre_shift, int op_shift, int shift_0,
                       int shift_1, int op_rotate, int rot_angle,
                       int *sel_slot, int *op_ack, int *op_cancel, int *acc_sat,
                       int *coef_re, int *coef_im, int *coef_epoch, int *coef_delay, int *coef_load,
                       int *acc_epoch)
{
  grad_handle_t *h = (grad_handle_t *)stage;
  wsc_grad_in_t in;
  wsc_grad_out_t out;
  int p;
  int n;
  int i;

  memset(&in, 0, sizeof(in));
  in.rst_n      = rst_n != 0;
  in.clear      = clear != 0;
  wsc_cfg_from_words(&in.cfg, cfg);
  in.cfg.mu_dd  = mu_dd & 15;
  in.cfg.mu_dpc = mu_dpc & 15;
  in.cfg_commit = cfg_commit != 0;
  in.adapt      = adapt != 0;
  in.err_mode   = err_mode & 3;
  in.dpc_en     = dpc_en != 0;
  in.freeze     = freeze != 0;
  in.r_valid    = r_valid != 0;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < 2 * h->symbols; n++) {
      in.r[p][n].re = wsc_sign_extend((uint32_t)r_re[p * 32 + n], 8);
      in.r[p][n].im = wsc_sign_extend((uint32_t)r_im[p * 32 + n], 8);
    }
  }
  in.x_valid   = x_valid != 0;
  in.e_valid   = e_valid != 0;
  errors_from_words(e_re, e_im, in.e);
  in.e_epoch   = e_epoch & (WSC_EPOCH_MODULO - 1);
  in.dd_valid  = dd_valid != 0;
  errors_from_words(dd_re, dd_im, in.dd_err);
  in.dd_epoch  = dd_epoch & (WSC_EPOCH_MODULO - 1);
  in.dpc_valid = dpc_valid != 0;
  in.dpc_phase = wsc_sign_extend((uint32_t)dpc_phase, 14);
  in.dpc_epoch = dpc_epoch & (WSC_EPOCH_MODULO - 1);
  in.op_load   = op_load != 0;
  for (i = 0; i < 4 * h->taps; i++) {
    wsc_cplx_t *c = &in.stage[i / (2 * h->taps)][(i / h->taps) & 1][i % h->taps];
    c->re = wsc_sign_extend((uint32_t)stage_re[i], 12);
    c->im = wsc_sign_extend((uint32_t)stage_im[i], 12);
  }
  in.op_reinit    = op_reinit != 0;
  in.centre_shift = wsc_sign_extend((uint32_t)centre_shift & 7u, 3);
  in.op_shift     = op_shift != 0;
  in.shift[0]     = wsc_sign_extend((uint32_t)shift_0 & 7u, 3);
  in.shift[1]     = wsc_sign_extend((uint32_t)shift_1 & 7u, 3);
  in.op_rotate    = op_rotate != 0;
  in.rot_angle    = rot_angle & 1023;

  wsc_grad_step(h->stage, &in, &out);

  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    sel_slot[i] = out.sel_slot[i];
  }
  *op_ack    = out.op_ack;
  *op_cancel = out.op_cancel;
  *acc_sat   = out.acc_sat;
  for (i = 0; i < 4 * h->taps; i++) {
    const wsc_cplx_t *c = &out.coef[i / (2 * h->taps)][(i / h->taps) & 1][i % h->taps];
    coef_re[i] = c->re;
    coef_im[i] = c->im;
  }
  *coef_epoch = out.coef_epoch;
  *coef_delay = wsc_delay_pack(&out.coef_delay);
  *coef_load  = out.coef_load;
  *acc_epoch  = out.acc_epoch;
}

static wsc_cplx_t grad_acc_word(void *stage, int idx)
{
  grad_handle_t *h = (grad_handle_t *)stage;
  wsc_cplx_t zero = {0, 0};

  if (h == NULL || idx < 0 || idx >= 4 * h->taps) {
    return zero;
  }
  return wsc_grad_acc(h->stage, idx / (2 * h->taps), (idx / h->taps) & 1, idx % h->taps);
}

int wsc_dpi_grad_acc_re(void *stage, int idx)
{
  return grad_acc_word(stage, idx).re;
}

int wsc_dpi_grad_acc_im(void *stage, int idx)
{
  return grad_acc_word(stage, idx).im;
}

int wsc_dpi_grad_acc_epoch(void *stage)
{
  wsc_grad_out_t held;

  wsc_grad_held(((grad_handle_t *)stage)->stage, &held);
  return held.acc_epoch;
}

int wsc_dpi_grad_updates(void *stage)
{
  return (int)wsc_grad_updates(((grad_handle_t *)stage)->stage);
}

/* Blind error unit */

typedef struct {
  wsc_blind_t *stage;
  int          symbols;
} blind_handle_t;

void *wsc_dpi_blind_new(int symbols)
{
  blind_handle_t *h;
  wsc_blind_t *stage = wsc_blind_new(symbols);

  if (stage == NULL) {
    return NULL;
  }
  h = (blind_handle_t *)malloc(sizeof(blind_handle_t));
  if (h == NULL) {
    wsc_blind_free(stage);
    return NULL;
  }
  h->stage   = stage;
  h->symbols = symbols;
  return (void *)h;
}

void wsc_dpi_blind_free(void *stage)
{
  blind_handle_t *h = (blind_handle_t *)stage;

  if (h != NULL) {
    wsc_blind_free(h->stage);
    free(h);
  }
}

void wsc_dpi_blind_step(void *stage,
                        int rst_n, int clear, const int *cfg, int dpc_weight,
                        int err_mode, int dpc_en,
                        int x_valid, const int *x_re, const int *x_im,
                        int x_format, int x_epoch, const int *sel_slot,
                        int *e_valid, int *e_re, int *e_im, int *e_epoch,
                        int *pair_valid, int *pair_angle, int *pair_ring0, int *pair_ring1,
                        int *pair_format, int *pair_epoch,
                        int *dpc_valid, int *dpc_phase, int *dpc_epoch)
{
  blind_handle_t *h = (blind_handle_t *)stage;
  wsc_blind_in_t in;
  wsc_blind_out_t out;
  int i;

  memset(&in, 0, sizeof(in));
  in.rst_n   = rst_n != 0;
  in.clear   = clear != 0;
  wsc_cfg_from_words(&in.cfg, cfg);
  in.cfg.dpc_weight = dpc_weight != 0;
  in.err_mode       = err_mode & 3;
  in.dpc_en         = dpc_en != 0;
  in.x_valid        = x_valid != 0;
  symbols_from_words(h->symbols, x_re, x_im, in.x);
  in.x_tag.format      = x_format & 3;
  in.x_tag.format_prev = x_format & 3;
  in.x_tag.epoch  = x_epoch & (WSC_EPOCH_MODULO - 1);
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    in.sel_slot[i] = sel_slot[i] & 15;
  }

  wsc_blind_step(h->stage, &in, &out);

  *e_valid = out.e_valid;
  errors_to_words(out.e, e_re, e_im);
  *e_epoch     = out.e_epoch;
  *pair_valid  = out.pair_valid;
  *pair_angle  = out.pair_angle;
  *pair_ring0  = out.pair_ring[0];
  *pair_ring1  = out.pair_ring[1];
  *pair_format = out.pair_format;
  *pair_epoch  = out.pair_epoch;
  *dpc_valid   = out.dpc_valid;
  *dpc_phase   = out.dpc_phase;
  *dpc_epoch   = out.dpc_epoch;
}

/* False-lock search */

void *wsc_dpi_fls_new(void)
{
  return (void *)wsc_fls_new();
}

void wsc_dpi_fls_free(void *stage)
{
  wsc_fls_free((wsc_fls_t *)stage);
}

void wsc_dpi_fls_step(void *stage,
                      int rst_n, int clear, int format, int fls_pairs, int fls_margin,
                      int acc_epoch, int hold,
                      int pair_valid, int pair_angle, int pair_ring0, int pair_ring1,
                      int pair_format, int pair_epoch, int fls_start,
                      int *fls_busy, int *fls_done, int *fls_best, int *fls_rotated,
                      int *rot_req_valid, int *rot_req_angle, int *rot_req_epoch)
{
  wsc_fls_in_t in;
  wsc_fls_out_t out;

  memset(&in, 0, sizeof(in));
  in.rst_n          = rst_n != 0;
  in.clear          = clear != 0;
  wsc_cfg_reset(&in.cfg, 16);
  in.cfg.format     = format & 3;
  in.cfg.fls_pairs  = fls_pairs & 0xFFFF;
  in.cfg.fls_margin = fls_margin & 0xFFFF;
  in.acc_epoch      = acc_epoch & (WSC_EPOCH_MODULO - 1);
  in.hold           = hold != 0;
  in.pair_valid     = pair_valid != 0;
  in.pair_angle     = pair_angle & 4095;
  in.pair_ring[0]   = pair_ring0 & 7;
  in.pair_ring[1]   = pair_ring1 & 7;
  in.pair_format    = pair_format & 3;
  in.pair_epoch     = pair_epoch & (WSC_EPOCH_MODULO - 1);
  in.fls_start      = fls_start != 0;

  wsc_fls_step((wsc_fls_t *)stage, &in, &out);

  *fls_busy      = out.fls_busy;
  *fls_done      = out.fls_done;
  *fls_best      = out.fls_best;
  *fls_rotated   = out.fls_rotated;
  *rot_req_valid = out.rot_req_valid;
  *rot_req_angle = out.rot_req_angle;
  *rot_req_epoch = out.rot_req_epoch;
}

/* Decision-directed error unit */

typedef struct {
  wsc_dd_t *stage;
  int       symbols;
} dd_handle_t;

void *wsc_dpi_dd_new(int symbols)
{
  dd_handle_t *h;
  wsc_dd_t *stage = wsc_dd_new(symbols);

  if (stage == NULL) {
    return NULL;
  }
  h = (dd_handle_t *)malloc(sizeof(dd_handle_t));
  if (h == NULL) {
    wsc_dd_free(stage);
    return NULL;
  }
  h->stage   = stage;
  h->symbols = symbols;
  return (void *)h;
}

void wsc_dpi_dd_free(void *stage)
{
  dd_handle_t *h = (dd_handle_t *)stage;

  if (h != NULL) {
    wsc_dd_free(h->stage);
    free(h);
  }
}

void wsc_dpi_dd_step(void *stage,
                     int rst_n, int clear, int x_valid, const int *x_re, const int *x_im,
                     int x_format, int x_epoch, const int *sel_slot,
                     int short_valid, int short_phase, const int *short_dec,
                     int *dd_valid, int *dd_re, int *dd_im, int *dd_epoch)
{
  dd_handle_t *h = (dd_handle_t *)stage;
  wsc_dd_in_t in;
  wsc_dd_out_t out;
  int i;
  int p;
  int n;

  memset(&in, 0, sizeof(in));
  in.rst_n   = rst_n != 0;
  in.clear   = clear != 0;
  in.x_valid = x_valid != 0;
  symbols_from_words(h->symbols, x_re, x_im, in.x);
  in.x_tag.format      = x_format & 3;
  in.x_tag.format_prev = x_format & 3;
  in.x_tag.epoch  = x_epoch & (WSC_EPOCH_MODULO - 1);
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    in.sel_slot[i] = sel_slot[i] & 15;
  }
  in.short_valid = short_valid != 0;
  in.short_phase = short_phase & 31;
  for (i = 0; i < WSC_BPS_PHASES; i++) {
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (n = 0; n < WSC_NUM_SELECTED; n++) {
        in.short_dec[i][p][n] = short_dec[(i * 2 + p) * 4 + n] & 63;
      }
    }
  }

  wsc_dd_step(h->stage, &in, &out);

  *dd_valid = out.dd_valid;
  errors_to_words(out.dd_err, dd_re, dd_im);
  *dd_epoch = out.dd_epoch;
}

/* =============================================================================
 * Carrier recovery
 * ============================================================================= */

typedef struct {
  wsc_carrier_t *stage;
  int            symbols;
  int            zsat;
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
  h->zsat    = 0;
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
  in.x_tag.format_prev = x_format & 3;
  in.x_tag.frame_start = x_frame_start != 0;
  in.x_tag.epoch       = x_epoch & (WSC_EPOCH_MODULO - 1);
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    in.sel_slot[i] = sel_slot[i] & 15;
  }

  wsc_carrier_step(h->stage, &in, &out);

  *z_valid = out.z_valid;
  h->zsat  = out.zsat;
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

/* Saturation flag of the outputs of the last step */
int wsc_dpi_carrier_zsat(void *stage)
{
  const carrier_handle_t *h = (const carrier_handle_t *)stage;

  return h->zsat;
}

/* =============================================================================
 * Pilot unit stage
 * ============================================================================= */

typedef struct {
  wsc_pilot_t *stage;
  int          symbols;
} pilot_handle_t;

void *wsc_dpi_pilot_new(int symbols)
{
  pilot_handle_t *h;
  wsc_pilot_t *stage = wsc_pilot_new(symbols);

  if (stage == NULL) {
    return NULL;
  }
  h = (pilot_handle_t *)malloc(sizeof(pilot_handle_t));
  if (h == NULL) {
    wsc_pilot_free(stage);
    return NULL;
  }
  h->stage   = stage;
  h->symbols = symbols;
  return h;
}

void wsc_dpi_pilot_free(void *stage)
{
  pilot_handle_t *h = (pilot_handle_t *)stage;

  if (h != NULL) {
    wsc_pilot_free(h->stage);
    free(h);
  }
}

void wsc_dpi_pilot_step(void *stage, int rst_n, int clear, int lock_frames, int unlock_frames,
                        int slip_pilots, int dup_frames, int err_thresh, int phase_thresh,
                        int format,
                        int z_valid, const int *z_re, const int *z_im, const int *z_tag,
                        int *zp_valid, int *zp_re, int *zp_im, int *zp_tag, int *zp_pilot,
                        int *status, int *events, int *align)
{
  pilot_handle_t *h = (pilot_handle_t *)stage;
  wsc_pilot_in_t in;
  wsc_pilot_out_t out;
  int p;
  int n;

  memset(&in, 0, sizeof(in));
  wsc_cfg_reset(&in.cfg, h->symbols);
  in.rst_n                  = rst_n != 0;
  in.clear                  = clear != 0;
  in.cfg.pilot_lock_frames   = lock_frames & 7;
  in.cfg.pilot_unlock_frames = unlock_frames & 7;
  in.cfg.pilot_slip_pilots   = slip_pilots & 7;
  in.cfg.pilot_dup_frames    = dup_frames & 7;
  in.cfg.pilot_err_thresh    = err_thresh & 0xFF;
  in.cfg.pilot_phase_thresh  = phase_thresh & 0xFF;
  in.cfg.format              = format & 3;
  in.z_valid                = z_valid != 0;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < h->symbols; n++) {
      in.z[p][n].re = wsc_sign_extend((uint32_t)z_re[p * 16 + n], 12);
      in.z[p][n].im = wsc_sign_extend((uint32_t)z_im[p * 16 + n], 12);
    }
  }
  in.z_tag.format      = z_tag[0] & 3;
  in.z_tag.format_prev = z_tag[7] & 3;
  in.z_tag.format_lane = z_tag[8] & (WSC_MAX_SYMBOLS - 1);
  in.z_tag.frame_start = z_tag[1] != 0;
  in.z_tag.epoch       = z_tag[2] & (WSC_EPOCH_MODULO - 1);
  in.z_tag.frame_pos   = z_tag[3] & 0x1FF;
  in.z_tag.frame_num   = z_tag[4] & 0xFFFF;
  in.z_tag.delay       = wsc_delay_unpack(z_tag[5]);
  in.op_applied        = z_tag[6] != 0;

  wsc_pilot_step(h->stage, &in, &out);

  *zp_valid = out.zp_valid;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < WSC_MAX_SYMBOLS; n++) {
      zp_re[p * 16 + n]    = out.zp[p][n].re;
      zp_im[p * 16 + n]    = out.zp[p][n].im;
      zp_pilot[p * 16 + n] = out.zp_pilot[p][n];
    }
  }
  zp_tag[0] = out.zp_tag.format;
  zp_tag[1] = out.zp_tag.frame_start;
  zp_tag[2] = out.zp_tag.epoch;
  zp_tag[3] = out.zp_tag.frame_pos;
  zp_tag[4] = out.zp_tag.frame_num;
  zp_tag[5] = wsc_delay_pack(&out.zp_tag.delay);
  zp_tag[6] = 0;
  zp_tag[7] = out.zp_tag.format_prev;
  zp_tag[8] = out.zp_tag.format_lane;
  status[0] = out.status.lock;
  status[1] = out.status.number_valid;
  status[2] = out.status.swap;
  status[3] = out.status.quadrant[0];
  status[4] = out.status.quadrant[1];
  status[5] = out.status.position;
  status[6] = out.status.wrong_data;
  status[7] = out.status.phase_ok;
  status[8] = out.status.frame_num;
  status[9] = out.status.skew_valid;
  status[10] = out.status.skew;
  status[11] = out.status.skew_epoch;
  events[0] = out.events.lock;
  events[1] = out.events.unlock;
  events[2] = out.events.slip;
  events[3] = out.events.wrong;
  events[4] = out.events.duplicate;
  align[0]  = out.align.valid;
  align[1]  = out.align.pos_delta;
  align[2]  = out.align.num_delta;
  align[3]  = out.align.lane;
}

/* =============================================================================
 * Tap monitor
 * ============================================================================= */

void wsc_dpi_mon_taps(int taps, const int *coef_re, const int *coef_im, const int *gain,
                      int *result)
{
  wsc_cplx_t bank[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  wsc_mon_taps_t mon;
  int p;
  int q;
  int t;

  memset(bank, 0, sizeof(bank));
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < taps; t++) {
        bank[p][q][t].re = coef_re[(2 * p + q) * taps + t];
        bank[p][q][t].im = coef_im[(2 * p + q) * taps + t];
      }
    }
  }
  wsc_mon_taps(bank, taps, gain, &mon);
  result[0] = mon.valid;
  result[1] = mon.pdl;
  result[2] = mon.dgd;
  result[3] = mon.delay[0];
  result[4] = mon.delay[1];
}

/* =============================================================================
 * Singularity check
 * ============================================================================= */

void wsc_dpi_sing_terms(const int *m_re, const int *m_im, long long *terms)
{
  wsc_cplx_t m[WSC_NUM_POL][WSC_NUM_POL];
  int64_t power;
  int64_t ref;
  int p;
  int q;

  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      m[p][q].re = m_re[2 * p + q];
      m[p][q].im = m_im[2 * p + q];
    }
  }
  wsc_sing_terms(m, &power, &ref);
  terms[0] = (long long)power;
  terms[1] = (long long)ref;
}

/* =============================================================================
 * wsc_model.c: slice model top, one clock per step
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model.h"
#include "wsc_model_adapt.h"
#include "wsc_model_arith.h"
#include "wsc_model_carrier.h"
#include "wsc_model_ctrl.h"
#include "wsc_model_units.h"

struct wsc_model {
  int              symbols;
  int              taps;
  wsc_ctrl_t       ctrl;
  wsc_ingress_t   *ingress;
  wsc_butterfly_t *butterfly;
  wsc_adapt_t     *adapt;
  wsc_carrier_t   *carrier;
  wsc_demap_t     *demap;
  int              los_events[3];
};

/* =============================================================================
 * Construction
 * ============================================================================= */

static void model_reset(wsc_model_t *m)
{
  wsc_ingress_in_t ing_in;
  wsc_ingress_out_t ing_out;
  wsc_butterfly_in_t bf_in;
  wsc_butterfly_out_t bf_out;
  wsc_adapt_in_t ad_in;
  wsc_adapt_out_t ad_out;
  wsc_carrier_in_t ca_in;
  wsc_carrier_out_t ca_out;
  wsc_demap_in_t dm_in;
  wsc_demap_out_t dm_out;

  memset(&ing_in, 0, sizeof(ing_in));
  memset(&bf_in, 0, sizeof(bf_in));
  memset(&ad_in, 0, sizeof(ad_in));
  memset(&ca_in, 0, sizeof(ca_in));
  memset(&dm_in, 0, sizeof(dm_in));
  wsc_ctrl_reset(&m->ctrl);
  memset(m->los_events, 0, sizeof(m->los_events));
  wsc_ingress_step(m->ingress, &ing_in, &ing_out);
  wsc_butterfly_step(m->butterfly, &bf_in, &bf_out);
  wsc_adapt_step(m->adapt, &ad_in, &ad_out);
  wsc_carrier_step(m->carrier, &ca_in, &ca_out);
  wsc_demap_step(m->demap, &dm_in, &dm_out);
}

wsc_model_t *wsc_model_new(int symbols, int taps)
{
  wsc_model_t *m;

  if ((symbols != 16 && symbols != 4) || (taps != 11 && taps != 7)) {
    return NULL;
  }
  m = (wsc_model_t *)calloc(1, sizeof(wsc_model_t));
  if (m == NULL) {
    return NULL;
  }
  m->symbols   = symbols;
  m->taps      = taps;
  wsc_ctrl_init(&m->ctrl, symbols, taps);
  m->ingress   = wsc_ingress_new(symbols);
  m->butterfly = wsc_butterfly_new(symbols, taps);
  m->adapt     = wsc_adapt_new(symbols, taps);
  m->carrier   = wsc_carrier_new(symbols);
  m->demap     = wsc_demap_new(symbols);
  if (m->ingress == NULL || m->butterfly == NULL || m->adapt == NULL || m->carrier == NULL ||
      m->demap == NULL) {
    wsc_model_free(m);
    return NULL;
  }
  model_reset(m);
  return m;
}

void wsc_model_free(wsc_model_t *model)
{
  if (model == NULL) {
    return;
  }
  wsc_ingress_free(model->ingress);
  wsc_butterfly_free(model->butterfly);
  wsc_adapt_free(model->adapt);
  wsc_carrier_free(model->carrier);
  wsc_demap_free(model->demap);
  free(model);
}

/* =============================================================================
 * Clock
 * ============================================================================= */

static void view_of(const wsc_ingress_out_t *ing, const wsc_butterfly_out_t *bf,
                    const wsc_adapt_out_t *ad, wsc_ctrl_view_t *view)
{
  memset(view, 0, sizeof(*view));
  view->fast_loss   = ing->fast_loss;
  view->los         = ing->los;
  view->acc_epoch   = ad->acc_epoch;
  view->agc_gain[0] = ing->agc_gain[0];
  view->agc_gain[1] = ing->agc_gain[1];
  memcpy(view->bank, bf->bank, sizeof(view->bank));
  view->bank_epoch  = bf->bank_epoch;
}

void wsc_model_step(wsc_model_t *model, const wsc_pins_in_t *in, wsc_pins_out_t *out)
{
  wsc_model_t *m = model;
  wsc_ingress_out_t ing_h;
  wsc_butterfly_out_t bf_h;
  wsc_adapt_out_t ad_h;
  wsc_carrier_out_t ca_h;
  wsc_demap_out_t dm_h;
  wsc_ctrl_view_t view;
  wsc_ctrl_pins_t pins;
  wsc_ctrl_drive_t drive;
  wsc_ctrl_events_t events;
  wsc_ingress_in_t ing_in;
  wsc_ingress_out_t ing_o;
  wsc_butterfly_in_t bf_in;
  wsc_butterfly_out_t bf_o;
  wsc_adapt_in_t ad_in;
  wsc_adapt_out_t ad_o;
  wsc_carrier_in_t ca_in;
  wsc_carrier_out_t ca_o;
  wsc_demap_in_t dm_in;
  wsc_demap_out_t dm_o;
  int p;
  int k;
  int n;

  memset(out, 0, sizeof(*out));

  /* Hard reset */
  if (!in->rst_n) {
    model_reset(m);
    return;
  }

  /* Registers held in this clock */
  wsc_ingress_held(m->ingress, &ing_h);
  wsc_butterfly_held(m->butterfly, &bf_h);
  wsc_adapt_held(m->adapt, &ad_h);
  wsc_carrier_held(m->carrier, &ca_h);
  wsc_demap_held(m->demap, &dm_h);
  view_of(&ing_h, &bf_h, &ad_h, &view);

  /* Control */
  pins.psel     = in->psel;
  pins.penable  = in->penable;
  pins.pwrite   = in->pwrite;
  pins.paddr    = in->paddr;
  pins.pwdata   = in->pwdata;
  pins.pstrb    = in->pstrb;
  pins.in_valid = in->in_valid;
  wsc_ctrl_drive(&m->ctrl, &pins, &view, &drive);

  /* Ingress */
  memset(&ing_in, 0, sizeof(ing_in));
  ing_in.rst_n      = 1;
  ing_in.clear      = drive.clear;
  ing_in.cfg        = drive.cfg;
  ing_in.cfg_commit = drive.cfg_commit;
  ing_in.agc_en     = drive.agc_en;
  ing_in.in_valid   = drive.in_accept;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < 2 * m->symbols; n++) {
      ing_in.in[p][n].re = in->in_re[p][n];
      ing_in.in[p][n].im = in->in_im[p][n];
    }
  }
  ing_in.in_format      = drive.in_format;
  ing_in.in_frame_start = drive.in_frame_start;
  wsc_ingress_step(m->ingress, &ing_in, &ing_o);

  /* Butterfly */
  memset(&bf_in, 0, sizeof(bf_in));
  bf_in.rst_n         = 1;
  bf_in.clear         = drive.clear;
  bf_in.r_valid       = ing_h.r_valid;
  memcpy(bf_in.r, ing_h.r, sizeof(bf_in.r));
  bf_in.r_format      = ing_h.r_format;
  bf_in.r_frame_start = ing_h.r_frame_start;
  memcpy(bf_in.coef, ad_h.coef, sizeof(bf_in.coef));
  bf_in.coef_epoch    = ad_h.coef_epoch;
  bf_in.coef_load     = ad_h.coef_load;
  wsc_butterfly_step(m->butterfly, &bf_in, &bf_o);

  /* Blind error and gradient engine */
  memset(&ad_in, 0, sizeof(ad_in));
  ad_in.rst_n      = 1;
  ad_in.clear      = drive.clear;
  ad_in.cfg        = drive.cfg;
  ad_in.cfg_commit = drive.cfg_commit;
  ad_in.adapt      = drive.adapt;
  ad_in.freeze     = ing_h.fast_loss || ing_h.los;
  ad_in.r_valid    = ing_h.r_valid;
  memcpy(ad_in.r, ing_h.r, sizeof(ad_in.r));
  ad_in.x_valid    = bf_h.x_valid;
  memcpy(ad_in.x, bf_h.x, sizeof(ad_in.x));
  ad_in.x_tag      = bf_h.x_tag;
  ad_in.op_load    = drive.op_load;
  memcpy(ad_in.stage, drive.stage, sizeof(ad_in.stage));
  wsc_adapt_step(m->adapt, &ad_in, &ad_o);

  /* Carrier recovery */
  memset(&ca_in, 0, sizeof(ca_in));
  ca_in.rst_n    = 1;
  ca_in.clear    = drive.clear;
  ca_in.bps_half = drive.cfg.bps_half;
  ca_in.x_valid  = bf_h.x_valid;
  memcpy(ca_in.x, bf_h.x, sizeof(ca_in.x));
  ca_in.x_tag    = bf_h.x_tag;
  memcpy(ca_in.sel_slot, ad_h.sel_slot, sizeof(ca_in.sel_slot));
  wsc_carrier_step(m->carrier, &ca_in, &ca_o);

  /* Demapper */
  memset(&dm_in, 0, sizeof(dm_in));
  dm_in.rst_n        = 1;
  dm_in.clear        = drive.clear;
  dm_in.llr_scale[0] = drive.cfg.llr_scale[0];
  dm_in.llr_scale[1] = drive.cfg.llr_scale[1];
  dm_in.z_valid      = ca_h.z_valid;
  memcpy(dm_in.z, ca_h.z, sizeof(dm_in.z));
  dm_in.z_tag        = ca_h.z_tag;
  wsc_demap_step(m->demap, &dm_in, &dm_o);

  /* Control state */
  memset(&events, 0, sizeof(events));
  events.rsat         = ing_h.rsat;
  events.xsat         = bf_h.xsat;
  events.acc_sat      = ad_o.acc_sat;
  events.op_ack       = ad_o.op_ack;
  events.op_cancel    = ad_o.op_cancel;
  if (WSC_LOS_EVENT_DELAY) {
    events.ev_fast_loss = m->los_events[0];
    events.ev_los_set   = m->los_events[1];
    events.ev_los_clear = m->los_events[2];
  } else {
    events.ev_fast_loss = ing_o.ev_fast_loss;
    events.ev_los_set   = ing_o.ev_los_set;
    events.ev_los_clear = ing_o.ev_los_clear;
  }
  m->los_events[0] = ing_o.ev_fast_loss;
  m->los_events[1] = ing_o.ev_los_set;
  m->los_events[2] = ing_o.ev_los_clear;
  wsc_ctrl_tick(&m->ctrl, &pins, &view, &drive, &events);

  /* Pins */
  out->pready    = drive.pready;
  out->prdata    = drive.prdata;
  out->pslverr   = drive.pslverr;
  out->irq       = drive.irq;
  out->out_valid = dm_h.out_valid;
  if (dm_h.out_valid) {
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (k = 0; k < m->symbols; k++) {
        out->hard[p][k] = (uint8_t)dm_h.hard[p][k];
        for (n = 0; n < WSC_LLR_LANES; n++) {
          out->llr[p][k][n] = (int8_t)dm_h.llr[p][k][n];
        }
      }
    }
    out->frame_start = dm_h.frame_start;
    out->format      = dm_h.format;
  }
}

/* =============================================================================
 * Probes
 * ============================================================================= */

static int word_index_ok(const wsc_model_t *m, int idx)
{
  return idx >= 0 && idx < 4 * m->taps;
}

uint32_t wsc_model_coef_word(const wsc_model_t *model, int idx)
{
  wsc_butterfly_out_t bf;
  wsc_cplx_t c;

  if (!word_index_ok(model, idx)) {
    return 0u;
  }
  wsc_butterfly_held(model->butterfly, &bf);
  c = bf.bank[idx / (2 * model->taps)][(idx / model->taps) & 1][idx % model->taps];
  return ((uint32_t)c.re & 0xFFFu) | (((uint32_t)c.im & 0xFFFu) << 16);
}

int wsc_model_bank_epoch(const wsc_model_t *model)
{
  wsc_butterfly_out_t bf;

  wsc_butterfly_held(model->butterfly, &bf);
  return bf.bank_epoch;
}

int wsc_model_acc_epoch(const wsc_model_t *model)
{
  wsc_adapt_out_t ad;

  wsc_adapt_held(model->adapt, &ad);
  return ad.acc_epoch;
}

static wsc_cplx_t acc_of(const wsc_model_t *m, int idx)
{
  wsc_cplx_t zero = {0, 0};

  if (!word_index_ok(m, idx)) {
    return zero;
  }
  return wsc_adapt_acc(m->adapt, idx / (2 * m->taps), (idx / m->taps) & 1, idx % m->taps);
}

int32_t wsc_model_acc_re(const wsc_model_t *model, int idx)
{
  return acc_of(model, idx).re;
}

int32_t wsc_model_acc_im(const wsc_model_t *model, int idx)
{
  return acc_of(model, idx).im;
}

int wsc_model_seq_state(const wsc_model_t *model)
{
  return model->ctrl.seq_state;
}

int wsc_model_fast_loss(const wsc_model_t *model)
{
  wsc_ingress_out_t ing;

  wsc_ingress_held(model->ingress, &ing);
  return ing.fast_loss;
}

int wsc_model_los(const wsc_model_t *model)
{
  wsc_ingress_out_t ing;

  wsc_ingress_held(model->ingress, &ing);
  return ing.los;
}

uint32_t wsc_model_acc_saturations(const wsc_model_t *model)
{
  return wsc_adapt_sat_updates(model->adapt);
}

int wsc_model_agc_gain(const wsc_model_t *model, int pol)
{
  wsc_ingress_out_t ing;

  wsc_ingress_held(model->ingress, &ing);
  return ing.agc_gain[pol & 1];
}

uint32_t wsc_model_read(const wsc_model_t *model, uint32_t paddr, int *err)
{
  wsc_ingress_out_t ing;
  wsc_butterfly_out_t bf;
  wsc_adapt_out_t ad;
  wsc_ctrl_view_t view;
  uint32_t data;
  int e;

  wsc_ingress_held(model->ingress, &ing);
  wsc_butterfly_held(model->butterfly, &bf);
  wsc_adapt_held(model->adapt, &ad);
  view_of(&ing, &bf, &ad, &view);
  e = wsc_ctrl_read(&model->ctrl, &view, paddr, &data);
  if (err != NULL) {
    *err = e;
  }
  return data;
}

int wsc_model_latency(const wsc_model_t *model)
{
  return WSC_INGRESS_LAT + WSC_BUTTERFLY_LAT + wsc_carrier_latency(model->symbols) + WSC_DEMAP_LAT;
}

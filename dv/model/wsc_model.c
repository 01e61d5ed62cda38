/* =============================================================================
 * wsc_model.c: slice model top, one clock per step
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model.h"
#include "wsc_model_adapt.h"
#include "wsc_model_arith.h"
#include "wsc_model_blind.h"
#include "wsc_model_carrier.h"
#include "wsc_model_ctrl.h"
#include "wsc_model_dd.h"
#include "wsc_model_fls.h"
#include "wsc_model_freq.h"
#include "wsc_model_pilot.h"
#include "wsc_model_units.h"

#define TAG_QUEUE 64

struct wsc_model {
  int              symbols;
  int              taps;
  wsc_ctrl_t       ctrl;
  wsc_ingress_t   *ingress;
  wsc_butterfly_t *butterfly;
  wsc_blind_t     *blind;
  wsc_dd_t        *dd;
  wsc_fls_t       *fls;
  wsc_grad_t      *grad;
  wsc_freq_t      *freq;
  wsc_carrier_t   *carrier;
  wsc_pilot_t     *pilot;
  wsc_demap_t     *demap;
  int              los_events[3];
  /* Frame position and number of the accepted blocks still in flight */
  int              tag_pos[TAG_QUEUE];
  int              tag_num[TAG_QUEUE];
  int              tag_head;
  int              tag_count;
  /* Pilot flags from the pilot output register to the slice output */
  uint8_t          pilot_line[WSC_DEMAP_LAT][WSC_NUM_POL][WSC_MAX_SYMBOLS];
};

/* =============================================================================
 * Construction
 * ============================================================================= */

/* Every stage stepped once with rst_n low */
static void model_reset(wsc_model_t *m)
{
  wsc_ingress_in_t ing_in;
  wsc_ingress_out_t ing_out;
  wsc_butterfly_in_t bf_in;
  wsc_butterfly_out_t bf_out;
  wsc_blind_in_t bl_in;
  wsc_blind_out_t bl_out;
  wsc_dd_in_t dd_in;
  wsc_dd_out_t dd_out;
  wsc_fls_in_t fl_in;
  wsc_fls_out_t fl_out;
  wsc_grad_in_t gr_in;
  wsc_grad_out_t gr_out;
  wsc_freq_in_t fq_in;
  wsc_freq_out_t fq_out;
  wsc_carrier_in_t ca_in;
  wsc_carrier_out_t ca_out;
  wsc_pilot_in_t pi_in;
  wsc_pilot_out_t pi_out;
  wsc_demap_in_t dm_in;
  wsc_demap_out_t dm_out;

  memset(&ing_in, 0, sizeof(ing_in));
  memset(&bf_in, 0, sizeof(bf_in));
  memset(&bl_in, 0, sizeof(bl_in));
  memset(&dd_in, 0, sizeof(dd_in));
  memset(&fl_in, 0, sizeof(fl_in));
  memset(&gr_in, 0, sizeof(gr_in));
  memset(&fq_in, 0, sizeof(fq_in));
  memset(&ca_in, 0, sizeof(ca_in));
  memset(&pi_in, 0, sizeof(pi_in));
  memset(&dm_in, 0, sizeof(dm_in));
  wsc_ctrl_reset(&m->ctrl);
  memset(m->los_events, 0, sizeof(m->los_events));
  memset(m->pilot_line, 0, sizeof(m->pilot_line));
  m->tag_head  = 0;
  m->tag_count = 0;
  wsc_ingress_step(m->ingress, &ing_in, &ing_out);
  wsc_butterfly_step(m->butterfly, &bf_in, &bf_out);
  wsc_blind_step(m->blind, &bl_in, &bl_out);
  wsc_dd_step(m->dd, &dd_in, &dd_out);
  wsc_fls_step(m->fls, &fl_in, &fl_out);
  wsc_grad_step(m->grad, &gr_in, &gr_out);
  wsc_freq_step(m->freq, &fq_in, &fq_out);
  wsc_carrier_step(m->carrier, &ca_in, &ca_out);
  wsc_pilot_step(m->pilot, &pi_in, &pi_out);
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
  m->symbols = symbols;
  m->taps    = taps;
  wsc_ctrl_init(&m->ctrl, symbols, taps);
  m->ingress   = wsc_ingress_new(symbols);
  m->butterfly = wsc_butterfly_new(symbols, taps);
  m->blind     = wsc_blind_new(symbols);
  m->dd        = wsc_dd_new(symbols);
  m->fls       = wsc_fls_new();
  m->grad      = wsc_grad_new(symbols, taps);
  m->freq      = wsc_freq_new(symbols);
  m->carrier   = wsc_carrier_new(symbols);
  m->pilot     = wsc_pilot_new(symbols);
  m->demap     = wsc_demap_new(symbols);
  if (m->ingress == NULL || m->butterfly == NULL || m->blind == NULL || m->dd == NULL ||
      m->fls == NULL || m->grad == NULL || m->freq == NULL || m->carrier == NULL || m->pilot == NULL ||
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
  wsc_blind_free(model->blind);
  wsc_dd_free(model->dd);
  wsc_fls_free(model->fls);
  wsc_grad_free(model->grad);
  wsc_freq_free(model->freq);
  wsc_carrier_free(model->carrier);
  wsc_pilot_free(model->pilot);
  wsc_demap_free(model->demap);
  free(model);
}

/* =============================================================================
 * Clock
 * ============================================================================= */

/* Registers of every stage as held in the current clock */
typedef struct {
  wsc_ingress_out_t   ing;
  wsc_butterfly_out_t bf;
  wsc_blind_out_t     bl;
  wsc_dd_out_t        dd;
  wsc_fls_out_t       fl;
  wsc_grad_out_t      gr;
  wsc_freq_out_t      fq;
  wsc_carrier_out_t   ca;
  wsc_pilot_out_t     pi;
  wsc_demap_out_t     dm;
} held_t;

static void held_of(const wsc_model_t *m, held_t *h)
{
  wsc_ingress_held(m->ingress, &h->ing);
  wsc_butterfly_held(m->butterfly, &h->bf);
  wsc_blind_held(m->blind, &h->bl);
  wsc_dd_held(m->dd, &h->dd);
  wsc_fls_held(m->fls, &h->fl);
  wsc_grad_held(m->grad, &h->gr);
  wsc_freq_held(m->freq, &h->fq);
  wsc_carrier_held(m->carrier, &h->ca);
  wsc_pilot_held(m->pilot, &h->pi);
  wsc_demap_held(m->demap, &h->dm);
}

static void view_of(const held_t *h, wsc_ctrl_view_t *view)
{
  memset(view, 0, sizeof(*view));
  view->fast_loss   = h->ing.fast_loss;
  view->los         = h->ing.los;
  view->acc_epoch   = h->gr.acc_epoch;
  view->agc_gain[0] = h->ing.agc_gain[0];
  view->agc_gain[1] = h->ing.agc_gain[1];
  memcpy(view->bank, h->bf.bank, sizeof(view->bank));
  view->bank_epoch  = h->bf.bank_epoch;
  view->fls_busy    = h->fl.fls_busy;
  view->freq_word   = h->fq.freq_word;
  view->freq_sat    = h->fq.freq_sat;
  view->pilot       = h->pi.status;
  view->zp_valid    = h->pi.zp_valid;
  view->zp_tag      = h->pi.zp_tag;
  memcpy(view->zp, h->pi.zp, sizeof(view->zp));
}

void wsc_model_step(wsc_model_t *model, const wsc_pins_in_t *in, wsc_pins_out_t *out)
{
  wsc_model_t *m = model;
  held_t h;
  wsc_ctrl_view_t view;
  wsc_ctrl_pins_t pins;
  wsc_ctrl_drive_t drive;
  wsc_ctrl_events_t events;
  wsc_ingress_in_t ing_in;
  wsc_ingress_out_t ing_o;
  wsc_butterfly_in_t bf_in;
  wsc_butterfly_out_t bf_o;
  wsc_blind_in_t bl_in;
  wsc_blind_out_t bl_o;
  wsc_dd_in_t dd_in;
  wsc_dd_out_t dd_o;
  wsc_fls_in_t fl_in;
  wsc_fls_out_t fl_o;
  wsc_grad_in_t gr_in;
  wsc_grad_out_t gr_o;
  wsc_freq_in_t fq_in;
  wsc_freq_out_t fq_o;
  wsc_carrier_in_t ca_in;
  wsc_carrier_out_t ca_o;
  wsc_pilot_in_t pi_in;
  wsc_pilot_out_t pi_o;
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
  held_of(m, &h);
  view_of(&h, &view);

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
  ing_in.cfg.freq_word = h.fq.freq_word;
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
  ing_in.in_format_prev = drive.in_format_prev;
  ing_in.in_format_lane = drive.in_format_lane;
  ing_in.in_frame_start = drive.in_frame_start;
  wsc_ingress_step(m->ingress, &ing_in, &ing_o);

  /* Butterfly */
  memset(&bf_in, 0, sizeof(bf_in));
  bf_in.rst_n         = 1;
  bf_in.clear         = drive.clear;
  bf_in.r_valid       = h.ing.r_valid;
  memcpy(bf_in.r, h.ing.r, sizeof(bf_in.r));
  bf_in.r_format      = h.ing.r_format;
  bf_in.r_format_prev = h.ing.r_format_prev;
  bf_in.r_format_lane = h.ing.r_format_lane;
  bf_in.r_frame_start = h.ing.r_frame_start;
  memcpy(bf_in.coef, h.gr.coef, sizeof(bf_in.coef));
  bf_in.coef_epoch    = h.gr.coef_epoch;
  bf_in.coef_delay    = h.gr.coef_delay;
  bf_in.coef_load     = h.gr.coef_load;
  wsc_butterfly_step(m->butterfly, &bf_in, &bf_o);

  /* Blind error */
  memset(&bl_in, 0, sizeof(bl_in));
  bl_in.rst_n    = 1;
  bl_in.clear    = drive.clear;
  bl_in.cfg      = drive.cfg;
  bl_in.err_mode = drive.err_mode;
  bl_in.dpc_en   = drive.dpc_en;
  bl_in.x_valid  = h.bf.x_valid;
  memcpy(bl_in.x, h.bf.x, sizeof(bl_in.x));
  bl_in.x_tag    = h.bf.x_tag;
  memcpy(bl_in.sel_slot, h.gr.sel_slot, sizeof(bl_in.sel_slot));
  wsc_blind_step(m->blind, &bl_in, &bl_o);

  /* DD error */
  memset(&dd_in, 0, sizeof(dd_in));
  dd_in.rst_n       = 1;
  dd_in.clear       = drive.clear;
  dd_in.x_valid     = h.bf.x_valid;
  memcpy(dd_in.x, h.bf.x, sizeof(dd_in.x));
  dd_in.x_tag       = h.bf.x_tag;
  memcpy(dd_in.sel_slot, h.gr.sel_slot, sizeof(dd_in.sel_slot));
  dd_in.short_valid = h.ca.short_valid;
  dd_in.short_phase = h.ca.short_phase;
  memcpy(dd_in.short_dec, h.ca.short_dec, sizeof(dd_in.short_dec));
  wsc_dd_step(m->dd, &dd_in, &dd_o);

  /* False-lock search */
  memset(&fl_in, 0, sizeof(fl_in));
  fl_in.rst_n        = 1;
  fl_in.clear        = drive.clear;
  fl_in.cfg          = drive.cfg;
  fl_in.acc_epoch    = h.gr.acc_epoch;
  fl_in.hold         = drive.freeze;
  fl_in.pair_valid   = h.bl.pair_valid;
  fl_in.pair_angle   = h.bl.pair_angle;
  fl_in.pair_ring[0] = h.bl.pair_ring[0];
  fl_in.pair_ring[1] = h.bl.pair_ring[1];
  fl_in.pair_format  = h.bl.pair_format;
  fl_in.pair_epoch   = h.bl.pair_epoch;
  fl_in.fls_start    = drive.fls_start;
  wsc_fls_step(m->fls, &fl_in, &fl_o);

  /* Gradient engine and coefficient operations */
  memset(&gr_in, 0, sizeof(gr_in));
  gr_in.rst_n      = 1;
  gr_in.clear      = drive.clear;
  gr_in.cfg        = drive.cfg;
  gr_in.cfg_commit = drive.cfg_commit;
  gr_in.adapt      = drive.adapt;
  gr_in.err_mode   = drive.err_mode;
  gr_in.dpc_en     = drive.dpc_en;
  gr_in.freeze     = drive.freeze;
  gr_in.r_valid    = h.ing.r_valid;
  memcpy(gr_in.r, h.ing.r, sizeof(gr_in.r));
  gr_in.x_valid    = h.bf.x_valid;
  gr_in.e_valid    = h.bl.e_valid;
  memcpy(gr_in.e, h.bl.e, sizeof(gr_in.e));
  gr_in.e_epoch    = h.bl.e_epoch;
  gr_in.dd_valid   = h.dd.dd_valid;
  memcpy(gr_in.dd_err, h.dd.dd_err, sizeof(gr_in.dd_err));
  gr_in.dd_epoch   = h.dd.dd_epoch;
  gr_in.dpc_valid  = h.bl.dpc_valid;
  gr_in.dpc_phase  = h.bl.dpc_phase;
  gr_in.dpc_epoch  = h.bl.dpc_epoch;
  gr_in.op_load    = drive.op_load;
  memcpy(gr_in.stage, drive.stage, sizeof(gr_in.stage));
  gr_in.op_reinit  = drive.op_reinit;
  gr_in.centre_shift = drive.centre_shift;
  gr_in.op_shift   = drive.op_shift;
  gr_in.shift[0]   = drive.shift[0];
  gr_in.shift[1]   = drive.shift[1];
  gr_in.op_rotate  = drive.op_rotate;
  gr_in.rot_angle  = drive.rot_angle;
  wsc_grad_step(m->grad, &gr_in, &gr_o);

  /* Frequency estimator */
  memset(&fq_in, 0, sizeof(fq_in));
  fq_in.rst_n            = 1;
  fq_in.clear            = drive.clear;
  fq_in.freq_auto        = drive.cfg.freq_auto;
  fq_in.freq_acq_shift   = drive.cfg.freq_acq_shift;
  fq_in.freq_track_shift = drive.cfg.freq_track_shift;
  fq_in.freq_window      = drive.cfg.freq_window;
  fq_in.freq_word        = drive.cfg.freq_word;
  fq_in.cfg_commit       = drive.cfg_commit;
  fq_in.x_valid          = h.bf.x_valid;
  memcpy(fq_in.x, h.bf.x, sizeof(fq_in.x));
  fq_in.x_tag            = h.bf.x_tag;
  fq_in.phase_valid      = h.ca.z_valid;
  fq_in.phase            = h.ca.phase;
  fq_in.fine             = drive.freq_fine;
  fq_in.hold             = drive.freeze;
  wsc_freq_step(m->freq, &fq_in, &fq_o);

  /* Carrier recovery */
  memset(&ca_in, 0, sizeof(ca_in));
  ca_in.rst_n    = 1;
  ca_in.clear    = drive.clear;
  ca_in.bps_half = drive.cfg.bps_half;
  ca_in.x_valid  = h.bf.x_valid;
  memcpy(ca_in.x, h.bf.x, sizeof(ca_in.x));
  ca_in.x_tag    = h.bf.x_tag;
  memcpy(ca_in.sel_slot, h.gr.sel_slot, sizeof(ca_in.sel_slot));
  wsc_carrier_step(m->carrier, &ca_in, &ca_o);

  /* Pilot unit; the block takes the frame position and number it had at
   * the port from the queue of blocks in flight */
  memset(&pi_in, 0, sizeof(pi_in));
  pi_in.rst_n   = 1;
  pi_in.clear   = drive.clear;
  pi_in.cfg     = drive.cfg;
  pi_in.z_valid = h.ca.z_valid;
  memcpy(pi_in.z, h.ca.z, sizeof(pi_in.z));
  pi_in.z_tag   = h.ca.z_tag;
  if (h.ca.z_valid && m->tag_count > 0) {
    pi_in.z_tag.frame_pos = m->tag_pos[m->tag_head];
    pi_in.z_tag.frame_num = m->tag_num[m->tag_head];
    m->tag_head           = (m->tag_head + 1) % TAG_QUEUE;
    m->tag_count--;
  }
  if (drive.clear) {
    m->tag_count = 0;
  } else if (drive.in_accept) {
    int tail         = (m->tag_head + m->tag_count) % TAG_QUEUE;
    m->tag_pos[tail] = drive.in_frame_pos;
    m->tag_num[tail] = drive.in_frame_num;
    m->tag_count++;
  }
  pi_in.op_applied = gr_o.op_ack != WSC_OP_NONE;
  wsc_pilot_step(m->pilot, &pi_in, &pi_o);

  /* Demapper */
  memset(&dm_in, 0, sizeof(dm_in));
  dm_in.rst_n        = 1;
  dm_in.clear        = drive.clear;
  dm_in.llr_scale[0] = drive.cfg.llr_scale[0];
  dm_in.llr_scale[1] = drive.cfg.llr_scale[1];
  dm_in.z_valid      = h.pi.zp_valid;
  memcpy(dm_in.z, h.pi.zp, sizeof(dm_in.z));
  dm_in.z_tag        = h.pi.zp_tag;
  wsc_demap_step(m->demap, &dm_in, &dm_o);

  /* Control state */
  memset(&events, 0, sizeof(events));
  events.rsat      = h.ing.rsat;
  events.xsat      = h.bf.xsat;
  events.zsat      = h.ca.zsat;
  events.acc_sat   = gr_o.acc_sat;
  events.op_ack    = gr_o.op_ack;
  events.op_cancel = gr_o.op_cancel;
  events.fls_done  = h.fl.fls_done;
  events.fls_best  = h.fl.fls_best;
  events.rot_req   = h.fl.rot_req_valid;
  events.rot_angle = h.fl.rot_req_angle;
  events.rot_epoch = h.fl.rot_req_epoch;
  events.freq_sat  = h.fq.ev_freq_sat;
  events.pilot     = h.pi.events;
  events.align     = h.pi.align;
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

  /* Pilot flags travel beside the demapper */
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (k = 0; k < m->symbols; k++) {
      out->pilot[p][k] = h.dm.out_valid ? m->pilot_line[WSC_DEMAP_LAT - 1][p][k] : 0u;
    }
  }
  memmove(m->pilot_line[1], m->pilot_line[0], sizeof(m->pilot_line[0]) * (WSC_DEMAP_LAT - 1));
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (k = 0; k < WSC_MAX_SYMBOLS; k++) {
      m->pilot_line[0][p][k] = (uint8_t)((drive.clear || !h.pi.zp_valid) ? 0 : h.pi.zp_pilot[p][k]);
    }
  }

  /* Pins */
  out->pready    = drive.pready;
  out->prdata    = drive.prdata;
  out->pslverr   = drive.pslverr;
  out->irq       = drive.irq;
  out->out_valid = h.dm.out_valid;
  if (h.dm.out_valid) {
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (k = 0; k < m->symbols; k++) {
        out->hard[p][k] = (uint8_t)h.dm.hard[p][k];
        for (n = 0; n < WSC_LLR_LANES; n++) {
          out->llr[p][k][n] = (int8_t)h.dm.llr[p][k][n];
        }
      }
    }
    out->frame_start = h.dm.frame_start;
    for (k = 0; k < m->symbols; k++) {
      out->format[k] = h.dm.format[k];
    }
  }
  (void)ing_o;
  (void)bf_o;
  (void)bl_o;
  (void)dd_o;
  (void)fl_o;
  (void)fq_o;
  (void)ca_o;
  (void)pi_o;
  (void)dm_o;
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
  wsc_grad_out_t gr;

  wsc_grad_held(model->grad, &gr);
  return gr.acc_epoch;
}

static wsc_cplx_t acc_of(const wsc_model_t *m, int idx)
{
  wsc_cplx_t zero = {0, 0};

  if (!word_index_ok(m, idx)) {
    return zero;
  }
  return wsc_grad_acc(m->grad, idx / (2 * m->taps), (idx / m->taps) & 1, idx % m->taps);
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

int wsc_model_skew_engine(const wsc_model_t *model, int *split)
{
  if (split != NULL) {
    *split = model->ctrl.skew_split;
  }
  return model->ctrl.skew_busy ? model->ctrl.skew_step + 1 : 0;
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
  return wsc_grad_sat_updates(model->grad);
}

int wsc_model_agc_gain(const wsc_model_t *model, int pol)
{
  wsc_ingress_out_t ing;

  wsc_ingress_held(model->ingress, &ing);
  return ing.agc_gain[pol & 1];
}

uint32_t wsc_model_read(const wsc_model_t *model, uint32_t paddr, int *err)
{
  held_t h;
  wsc_ctrl_view_t view;
  uint32_t data;
  int e;

  held_of(model, &h);
  view_of(&h, &view);
  e = wsc_ctrl_read(&model->ctrl, &view, paddr, &data);
  if (err != NULL) {
    *err = e;
  }
  return data;
}

uint32_t wsc_model_snr_writes(const wsc_model_t *model)
{
  return model->ctrl.snr_writes;
}

int wsc_model_pilot_probe(const wsc_model_t *model, int item)
{
  return wsc_pilot_probe(model->pilot, item);
}

int wsc_model_latency(const wsc_model_t *model)
{
  return WSC_INGRESS_LAT + WSC_BUTTERFLY_LAT + wsc_carrier_latency(model->symbols) +
         WSC_PILOT_LAT + WSC_DEMAP_LAT;
}

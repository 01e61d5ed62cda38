/* =============================================================================
 * wsc_model_adapt.c: blind error and gradient engine stage model
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model_adapt.h"
#include "wsc_model_arith.h"

/* R block with the last WSC_MAX_TAPS accepted samples in front, so that
 * sample j of the block sits at index j + WSC_MAX_TAPS */
#define HIST_OFFSET WSC_MAX_TAPS
#define HIST_LEN    (WSC_MAX_TAPS + WSC_MAX_SAMPLES)

/* Clocks from the butterfly output register to the update clock */
#define UPDATE_DEPTH WSC_UPDATE_CLK

/* Clocks from the operation clock of a rotation to the clock that writes
 * its first tap; the last tap is written T - 1 clocks later */
#define ROT_FIRST_TAP_CLK 4

typedef struct {
  int        valid;
  wsc_cplx_t r[WSC_NUM_POL][HIST_LEN];
} r_record_t;

typedef struct {
  int        valid;
  int        epoch;
  int64_t    grad_re[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int64_t    grad_im[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
} update_record_t;

struct wsc_adapt {
  int             symbols;
  int             taps;

  /* Accumulators and epoch */
  wsc_cplx_t      acc[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int             acc_epoch;
  uint32_t        sat_updates;

  /* Rotation in progress: clocks since its operation clock, 0 when idle */
  int             rot_clock;
  wsc_cplx_t      rot_set[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];

  /* Slots */
  int             slot[WSC_NUM_SELECTED];

  /* R history and delay line matched to the butterfly */
  wsc_cplx_t      tail[WSC_NUM_POL][HIST_OFFSET];
  r_record_t      r_line[WSC_BUTTERFLY_LAT];

  /* Increments on their way to the update clock */
  update_record_t update_line[UPDATE_DEPTH];

  /* Coefficient output register */
  int             written_q;
  int             acc_sat_q;
  int             coef_load_q;
  int             coef_epoch_q;
  wsc_cplx_t      coef_q[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
};

/* =============================================================================
 * Arithmetic
 * ============================================================================= */

wsc_cplx_t wsc_blind_error(int format, const int *ring_power, wsc_cplx_t x)
{
  static const int ring_base[3]  = {WSC_RING_BASE_QPSK, WSC_RING_BASE_QAM16, WSC_RING_BASE_QAM64};
  static const int ring_count[3] = {1, 3, 6};
  int f = (format < 0 || format > 2) ? WSC_FMT_QAM64 : format;
  int64_t power = (int64_t)x.re * x.re + (int64_t)x.im * x.im;
  int64_t best = 0;
  int64_t best_mag = -1;
  int64_t delta;
  int h;
  wsc_cplx_t e;

  /* Ring selection */
  for (h = 0; h < ring_count[f]; h++) {
    int64_t d   = (int64_t)ring_power[ring_base[f] + h] - power;
    int64_t mag = d < 0 ? -d : d;
    if (best_mag < 0 || mag < best_mag) {
      best     = d;
      best_mag = mag;
    }
  }

  /* Error */
  delta = wsc_sat(wsc_rnd(best, 4), 12);
  e.re  = (int)wsc_sat(wsc_rnd(delta * x.re, 10), 12);
  e.im  = (int)wsc_sat(wsc_rnd(delta * x.im, 10), 12);
  return e;
}

wsc_cplx_t wsc_acc_to_coef(wsc_cplx_t acc)
{
  wsc_cplx_t c;

  c.re = (int)wsc_sat(wsc_rnd(acc.re, 14), 12);
  c.im = (int)wsc_sat(wsc_rnd(acc.im, 14), 12);
  return c;
}

/* =============================================================================
 * State
 * ============================================================================= */

static void reset_slots(wsc_adapt_t *s)
{
  wsc_cfg_t cfg;
  int i;

  wsc_cfg_reset(&cfg, s->symbols);
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    s->slot[i] = cfg.slot[i];
  }
}

static void reset_accumulators(wsc_adapt_t *s)
{
  int centre = (s->taps - 1) / 2;

  memset(s->acc, 0, sizeof(s->acc));
  s->acc[0][0][centre].re = 1 << 24;
  s->acc[1][1][centre].re = 1 << 24;
  s->acc_epoch = 0;
  s->rot_clock = 0;
  memset(s->rot_set, 0, sizeof(s->rot_set));
}

static void reset_coef_register(wsc_adapt_t *s)
{
  int p;
  int q;
  int t;

  s->written_q    = 0;
  s->acc_sat_q    = 0;
  s->coef_load_q  = 0;
  s->coef_epoch_q = 0;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < WSC_MAX_TAPS; t++) {
        s->coef_q[p][q][t] = wsc_acc_to_coef(s->acc[p][q][t]);
      }
    }
  }
}

/* Hard reset, and the soft reset at the end of a clock with clear high */
static void adapt_reset(wsc_adapt_t *s)
{
  reset_accumulators(s);
  reset_slots(s);
  memset(s->tail, 0, sizeof(s->tail));
  memset(s->r_line, 0, sizeof(s->r_line));
  memset(s->update_line, 0, sizeof(s->update_line));
  reset_coef_register(s);
}

wsc_adapt_t *wsc_adapt_new(int symbols, int taps)
{
  wsc_adapt_t *s;

  if ((symbols != 16 && symbols != 4) || (taps != 11 && taps != 7)) {
    return NULL;
  }
  s = (wsc_adapt_t *)calloc(1, sizeof(*s));
  if (s == NULL) {
    return NULL;
  }
  s->symbols = symbols;
  s->taps    = taps;
  adapt_reset(s);
  s->sat_updates = 0;
  return s;
}

void wsc_adapt_free(wsc_adapt_t *stage)
{
  free(stage);
}

wsc_cplx_t wsc_adapt_acc(const wsc_adapt_t *stage, int p, int q, int t)
{
  return stage->acc[p & 1][q & 1][(t < 0 || t >= WSC_MAX_TAPS) ? 0 : t];
}

uint32_t wsc_adapt_sat_updates(const wsc_adapt_t *stage)
{
  return stage->sat_updates;
}

/* =============================================================================
 * Coefficient operations
 * ============================================================================= */

static void apply_load(wsc_adapt_t *s, const wsc_adapt_in_t *in)
{
  int p;
  int q;
  int t;

  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < s->taps; t++) {
        s->acc[p][q][t].re = (int)(wsc_sat(in->stage[p][q][t].re, 12) * 16384);
        s->acc[p][q][t].im = (int)(wsc_sat(in->stage[p][q][t].im, 12) * 16384);
      }
    }
  }
}

static void apply_reinit(wsc_adapt_t *s)
{
  wsc_cplx_t row0[WSC_NUM_POL][WSC_MAX_TAPS];
  int T = s->taps;
  int t;

  memcpy(row0, s->acc[0], sizeof(row0));
  for (t = 0; t < T; t++) {
    s->acc[1][0][t].re = -row0[1][T - 1 - t].re;
    s->acc[1][0][t].im = row0[1][T - 1 - t].im;
    s->acc[1][1][t].re = row0[0][T - 1 - t].re;
    s->acc[1][1][t].im = -row0[0][T - 1 - t].im;
  }
}

/* Rotated set of the accumulators held in the operation clock */
static void start_rotation(wsc_adapt_t *s, int angle)
{
  wsc_cplx_t w = wsc_rotation_phasor(angle);
  int p;
  int q;
  int t;

  for (p = 0; p < WSC_NUM_POL; p++) {
    int64_t c  = w.re;
    int64_t sn = (p == 0) ? w.im : -w.im;
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < s->taps; t++) {
        int64_t re = s->acc[p][q][t].re;
        int64_t im = s->acc[p][q][t].im;
        s->rot_set[p][q][t].re = (int)wsc_sat(wsc_rnd(re * c - im * sn, 15), 26);
        s->rot_set[p][q][t].im = (int)wsc_sat(wsc_rnd(re * sn + im * c, 15), 26);
      }
    }
  }
  s->rot_clock = 1;
}

/* One clock of a rotation in progress. Tap t of every row and column is
 * written at the end of clock u + 4 + t. Returns whether the last tap was
 * written, which completes the set. */
static int step_rotation(wsc_adapt_t *s)
{
  int tap = s->rot_clock - ROT_FIRST_TAP_CLK;
  int p;
  int q;

  if (tap >= 0) {
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (q = 0; q < WSC_NUM_POL; q++) {
        s->acc[p][q][tap] = s->rot_set[p][q][tap];
      }
    }
  }
  if (tap == s->taps - 1) {
    s->rot_clock = 0;
    return 1;
  }
  s->rot_clock++;
  return 0;
}

/* =============================================================================
 * Update
 * ============================================================================= */

static int64_t leak_of(int64_t a, int l)
{
  int64_t step;

  if (l <= 0) {
    return 0;
  }
  if (l >= 40) {
    return 0;
  }
  step = (int64_t)1 << l;
  return a / step;
}

static int64_t scale_gradient(int64_t g, int mu)
{
  if (mu <= 12) {
    return g * ((int64_t)1 << (12 - mu));
  }
  return wsc_floor_pow2(g, mu - 12);
}

/* Returns whether any component saturated */
static int apply_update(wsc_adapt_t *s, const update_record_t *u, int mu, int leak)
{
  int saturated = 0;
  int p;
  int q;
  int t;

  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < s->taps; t++) {
        int64_t a_re = s->acc[p][q][t].re;
        int64_t a_im = s->acc[p][q][t].im;
        int64_t n_re = a_re - leak_of(a_re, leak) + scale_gradient(u->grad_re[p][q][t], mu);
        int64_t n_im = a_im - leak_of(a_im, leak) + scale_gradient(u->grad_im[p][q][t], mu);
        saturated |= wsc_sat_clamps(n_re, 26) | wsc_sat_clamps(n_im, 26);
        s->acc[p][q][t].re = (int)wsc_sat(n_re, 26);
        s->acc[p][q][t].im = (int)wsc_sat(n_im, 26);
      }
    }
  }
  return saturated;
}

/* Gradient of the block held in the butterfly output register */
static void block_gradient(const wsc_adapt_t *s, const wsc_adapt_in_t *in,
                           const r_record_t *r, update_record_t *u)
{
  wsc_cplx_t e[WSC_NUM_POL][WSC_NUM_SELECTED];
  int k[WSC_NUM_SELECTED];
  int i;
  int p;
  int q;
  int t;

  memset(u, 0, sizeof(*u));
  u->valid = 1;
  u->epoch = in->x_tag.epoch & (WSC_EPOCH_MODULO - 1);

  /* Blind error of the selected symbols */
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    k[i] = s->slot[i] % s->symbols;
    for (p = 0; p < WSC_NUM_POL; p++) {
      e[p][i] = wsc_blind_error(in->x_tag.format, in->cfg.ring_power, in->x[p][k[i]]);
    }
  }

  /* Error times conjugate input */
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < s->taps; t++) {
        int64_t g_re = 0;
        int64_t g_im = 0;
        for (i = 0; i < WSC_NUM_SELECTED; i++) {
          const wsc_cplx_t *x = &r->r[q][HIST_OFFSET + 2 * k[i] + 1 - t];
          g_re += (int64_t)e[p][i].re * x->re + (int64_t)e[p][i].im * x->im;
          g_im += (int64_t)e[p][i].im * x->re - (int64_t)e[p][i].re * x->im;
        }
        u->grad_re[p][q][t] = g_re;
        u->grad_im[p][q][t] = g_im;
      }
    }
  }
}

/* =============================================================================
 * Clock
 * ============================================================================= */

void wsc_adapt_held(const wsc_adapt_t *s, wsc_adapt_out_t *out)
{
  int i;

  memset(out, 0, sizeof(*out));
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    out->sel_slot[i] = s->slot[i] % s->symbols;
  }
  memcpy(out->coef, s->coef_q, sizeof(out->coef));
  out->coef_epoch = s->coef_epoch_q;
  out->coef_load  = s->coef_load_q;
  out->acc_sat    = s->acc_sat_q;
  out->acc_epoch  = s->acc_epoch;
}

void wsc_adapt_step(wsc_adapt_t *stage, const wsc_adapt_in_t *in, wsc_adapt_out_t *out)
{
  wsc_adapt_t *s = stage;
  const update_record_t *due = &s->update_line[UPDATE_DEPTH - 1];
  update_record_t fresh;
  r_record_t r_new;
  int op = WSC_OP_NONE;
  int cancel = 0;
  int updated = 0;
  int saturated = 0;
  int rotating = s->rot_clock > 0;
  int rotated = 0;
  int written;
  int p;
  int q;
  int t;
  int i;

  /* Hard reset */
  if (!in->rst_n) {
    adapt_reset(s);
    s->sat_updates = 0;
    wsc_adapt_held(s, out);
    return;
  }

  wsc_adapt_held(s, out);

  /* Operation of this clock. While a rotation writes its taps, a
   * re-initialization or rotation request stays pending. */
  if (!in->clear) {
    if (in->op_load) {
      op     = WSC_OP_LOAD;
      cancel = in->op_reinit || in->op_rotate;
    } else if (rotating) {
      op = WSC_OP_NONE;
    } else if (in->op_reinit) {
      op     = WSC_OP_REINIT;
      cancel = in->op_rotate;
    } else if (in->op_rotate) {
      op = WSC_OP_ROTATE;
    }
  }

  /* Increment of the block at the butterfly output UPDATE_DEPTH clocks ago */
  if (!in->clear && op == WSC_OP_NONE && !rotating && due->valid &&
      due->epoch == s->acc_epoch && in->adapt && !in->freeze) {
    updated = 1;
  }

  /* Gradient of the block at the butterfly output now */
  fresh.valid = 0;
  if (in->x_valid) {
    block_gradient(s, in, &s->r_line[WSC_BUTTERFLY_LAT - 1], &fresh);
  }

  /* Coefficient register, from the set held in this clock. It keeps the
   * set from before a rotation until the rotated set is complete, also in
   * the clock of a load that abandons the rotation. */
  if (rotating) {
    s->coef_load_q = 0;
  } else {
    s->coef_load_q  = s->written_q;
    s->coef_epoch_q = s->acc_epoch;
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (q = 0; q < WSC_NUM_POL; q++) {
        for (t = 0; t < WSC_MAX_TAPS; t++) {
          s->coef_q[p][q][t] = wsc_acc_to_coef(s->acc[p][q][t]);
        }
      }
    }
  }

  /* Accumulator write. A load abandons a rotation in progress. */
  if (op == WSC_OP_LOAD) {
    apply_load(s, in);
    s->rot_clock = 0;
  } else if (op == WSC_OP_REINIT) {
    apply_reinit(s);
  } else if (op == WSC_OP_ROTATE) {
    start_rotation(s, in->rot_angle);
  } else if (rotating) {
    rotated = step_rotation(s);
  } else if (updated) {
    saturated = apply_update(s, due, in->cfg.mu_cma, in->cfg.leak);
  }
  if (op != WSC_OP_NONE) {
    s->acc_epoch = (s->acc_epoch + 1) & (WSC_EPOCH_MODULO - 1);
  }
  written      = op == WSC_OP_LOAD || op == WSC_OP_REINIT || rotated || updated;
  s->written_q = written;
  if (saturated && s->sat_updates != 0xFFFFFFFFu) {
    s->sat_updates++;
  }

  out->op_ack    = op;
  out->op_cancel = cancel;
  s->acc_sat_q   = saturated;

  /* Increment line */
  memmove(&s->update_line[1], &s->update_line[0], sizeof(update_record_t) * (UPDATE_DEPTH - 1));
  if (fresh.valid) {
    s->update_line[0] = fresh;
  } else {
    memset(&s->update_line[0], 0, sizeof(update_record_t));
  }

  /* Slots */
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    if (in->cfg_commit) {
      s->slot[i] = in->cfg.slot[i] & 15;
    } else if (in->x_valid) {
      s->slot[i] = (s->slot[i] + in->cfg.slot_step) % s->symbols;
    }
  }

  /* R history */
  memset(&r_new, 0, sizeof(r_new));
  if (in->r_valid) {
    int n = 2 * s->symbols;
    r_new.valid = 1;
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (i = 0; i < HIST_OFFSET; i++) {
        r_new.r[q][i] = s->tail[q][i];
      }
      for (i = 0; i < n; i++) {
        r_new.r[q][HIST_OFFSET + i] = in->r[q][i];
      }
      for (i = 0; i < HIST_OFFSET; i++) {
        s->tail[q][i] = r_new.r[q][n + i];
      }
    }
  }
  memmove(&s->r_line[1], &s->r_line[0], sizeof(r_record_t) * (WSC_BUTTERFLY_LAT - 1));
  s->r_line[0] = r_new;

  /* Soft reset */
  if (in->clear) {
    uint32_t kept = s->sat_updates;
    adapt_reset(s);
    s->sat_updates = kept;
    for (i = 0; i < WSC_NUM_SELECTED; i++) {
      s->slot[i] = in->cfg.slot[i] & 15;
    }
  }
}

/* =============================================================================
 * wsc_model_adapt.c: gradient engine stage model
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model_adapt.h"
#include "wsc_model_arith.h"

/* R block with the last WSC_MAX_TAPS accepted samples in front, so that
 * sample j of the block sits at index j + WSC_MAX_TAPS */
#define HIST_OFFSET WSC_MAX_TAPS
#define HIST_LEN    (WSC_MAX_TAPS + WSC_MAX_SAMPLES)

/* At clock n, line entry j holds the value of clock n - 1 - j. A block in
 * the butterfly output register at clock b was in the ingress output
 * register at b - WSC_BUTTERFLY_LAT, and its errors are held at b + 8
 * (blind) or b + 9 (DD). */
#define SLOT_DEPTH  WSC_GRAD_DD_ERR_CLK
#define R_DEPTH     (WSC_GRAD_DD_ERR_CLK + WSC_BUTTERFLY_LAT)

/* Clocks from the operation clock of a rotation to the clock that writes
 * its first tap; the last tap is written T - 1 clocks later */
#define ROT_FIRST_TAP_CLK 5

/* Clocks by which the blind errors of a block lead its DD errors */
#define SOURCE_LAG (WSC_GRAD_DD_ERR_CLK - WSC_GRAD_BLIND_ERR_CLK)

enum {
  SOURCE_BLIND = 0,
  SOURCE_DD    = 1
};

typedef struct {
  int        valid;
  wsc_cplx_t r[WSC_NUM_POL][HIST_LEN];
} r_record_t;

/* One term on its way to the accumulators, one value per accumulator
 * component */
typedef struct {
  int        valid;
  int        epoch;
  int        source;
  int        shift;
  int        dphi;
  int64_t    re[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int64_t    im[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int64_t    leak_re[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int64_t    leak_im[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
} term_t;

struct wsc_grad {
  int             symbols;
  int             taps;

  /* Accumulators and epoch */
  wsc_cplx_t      acc[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int             acc_epoch;
  /* Delay report of the operations since the last registered set */
  wsc_delay_t     delay_pending;
  uint32_t        updates;
  uint32_t        sat_updates;

  /* Rotation in progress: clocks since its operation clock, 0 when idle */
  int             rot_clock;
  wsc_cplx_t      rot_set[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];

  /* Slots and their history */
  int             slot[WSC_NUM_SELECTED];
  int             slot_line[SLOT_DEPTH][WSC_NUM_SELECTED];

  /* R history and delay line */
  wsc_cplx_t      tail[WSC_NUM_POL][HIST_OFFSET];
  r_record_t      r_line[R_DEPTH];

  /* Error source selected in the previous clock, and the sources of the
   * previous two clocks */
  int             err_mode_q;
  int             source_q[2];

  /* Gradient term: Gr held at c + 1, and at c + 2 with leak(A3) and the
   * shift taken in c + 1; G at c + 3 */
  term_t          gr1_q;
  term_t          gr2_q;
  term_t          g_q;

  /* Leakage setting of the previous clock */
  int             leak_q;

  /* Leakage source: the projection of each tap row on the alternating
   * binomial weights, held twice, and the drain of every tap, held twice */
  int64_t         proj1_re[WSC_NUM_POL][WSC_NUM_POL];
  int64_t         proj1_im[WSC_NUM_POL][WSC_NUM_POL];
  int64_t         proj2_re[WSC_NUM_POL][WSC_NUM_POL];
  int64_t         proj2_im[WSC_NUM_POL][WSC_NUM_POL];
  int64_t         part_re[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int64_t         part_im[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int64_t         drain_re[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int64_t         drain_im[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];

  /* DPC term: a = floor(A3 / 2^10) held at c + 1 with MU_DPC, d at c + 2 */
  term_t          a_q;
  term_t          d_q;

  /* Increment register: both terms, each with its valid and epoch */
  term_t          inc_g_q;
  term_t          inc_d_q;

  /* Coefficient output register */
  int             written_q;
  int             acc_sat_q;
  int             coef_load_q;
  int             coef_epoch_q;
  wsc_delay_t     coef_delay_q;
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

int64_t wsc_dpc_row_term(int dphi, int64_t acc, int mu_dpc)
{
  return wsc_sat(wsc_rnd((int64_t)dphi * wsc_floor_pow2(acc, 10), mu_dpc), 26);
}

/* Weight of tap t: C(T-1, t) with the sign of (-1)^(t-c) */
static int64_t leak_weight(int taps, int t)
{
  int64_t value = 1;
  int j;

  for (j = 0; j < t; j++) {
    value = value * (taps - 1 - j) / (j + 1);
  }
  return ((t - (taps - 1) / 2) % 2) != 0 ? -value : value;
}

/* (T - 1) + ceil(log2 C(T-1, c)): 18 at T = 11, 11 at T = 7 */
static int leak_norm_shift(int taps)
{
  int64_t peak = leak_weight(taps, (taps - 1) / 2);
  int shift = taps - 1;

  while (((int64_t)1 << (shift - (taps - 1))) < peak) {
    shift++;
  }
  return shift;
}

static int64_t leak_of(int64_t a, int l)
{
  int64_t step;

  if (l <= 0 || l >= 40) {
    return 0;
  }
  step = (int64_t)1 << l;
  return a / step;
}

/* =============================================================================
 * State
 * ============================================================================= */

static void reset_slots(wsc_grad_t *s)
{
  wsc_cfg_t cfg;
  int i;

  wsc_cfg_reset(&cfg, s->symbols);
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    s->slot[i] = cfg.slot[i];
  }
}

static void reset_accumulators(wsc_grad_t *s)
{
  int centre = (s->taps - 1) / 2;

  memset(s->acc, 0, sizeof(s->acc));
  s->acc[0][0][centre].re = 1 << 24;
  s->acc[1][1][centre].re = 1 << 24;
  s->acc_epoch = 0;
  memset(&s->delay_pending, 0, sizeof(s->delay_pending));
  s->rot_clock = 0;
  memset(s->rot_set, 0, sizeof(s->rot_set));
}

static void reset_coef_register(wsc_grad_t *s)
{
  int p;
  int q;
  int t;

  s->written_q    = 0;
  s->acc_sat_q    = 0;
  s->coef_load_q  = 0;
  s->coef_epoch_q = 0;
  memset(&s->coef_delay_q, 0, sizeof(s->coef_delay_q));
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < WSC_MAX_TAPS; t++) {
        s->coef_q[p][q][t] = wsc_acc_to_coef(s->acc[p][q][t]);
      }
    }
  }
}

/* Terms in flight are discarded, and err_mode counts as selecting the
 * blind unit in the clocks of a reset, for the source of the next clock and
 * for the discard history */
static void reset_terms(wsc_grad_t *s)
{
  memset(&s->gr1_q, 0, sizeof(term_t));
  memset(&s->gr2_q, 0, sizeof(term_t));
  memset(&s->g_q, 0, sizeof(term_t));
  memset(&s->a_q, 0, sizeof(term_t));
  memset(&s->d_q, 0, sizeof(term_t));
  memset(&s->inc_g_q, 0, sizeof(term_t));
  memset(&s->inc_d_q, 0, sizeof(term_t));
  s->source_q[0] = SOURCE_BLIND;
  s->source_q[1] = SOURCE_BLIND;
  s->err_mode_q  = WSC_ADAPT_ERR_CMA;
}

/* Hard reset, and the soft reset at the end of a clock with clear high */
static void grad_reset(wsc_grad_t *s)
{
  reset_accumulators(s);
  reset_slots(s);
  memset(s->slot_line, 0, sizeof(s->slot_line));
  memset(s->tail, 0, sizeof(s->tail));
  memset(s->r_line, 0, sizeof(s->r_line));
  reset_terms(s);
  reset_coef_register(s);
}

wsc_grad_t *wsc_grad_new(int symbols, int taps)
{
  wsc_grad_t *s;

  if ((symbols != 16 && symbols != 4) || (taps != 11 && taps != 7)) {
    return NULL;
  }
  s = (wsc_grad_t *)calloc(1, sizeof(*s));
  if (s == NULL) {
    return NULL;
  }
  s->symbols = symbols;
  s->taps    = taps;
  grad_reset(s);
  s->updates     = 0;
  s->sat_updates = 0;
  return s;
}

void wsc_grad_free(wsc_grad_t *stage)
{
  free(stage);
}

wsc_cplx_t wsc_grad_acc(const wsc_grad_t *stage, int p, int q, int t)
{
  return stage->acc[p & 1][q & 1][(t < 0 || t >= WSC_MAX_TAPS) ? 0 : t];
}

uint32_t wsc_grad_updates(const wsc_grad_t *stage)
{
  return stage->updates;
}

uint32_t wsc_grad_sat_updates(const wsc_grad_t *stage)
{
  return stage->sat_updates;
}

/* =============================================================================
 * Coefficient operations
 * ============================================================================= */

static void apply_load(wsc_grad_t *s, const wsc_grad_in_t *in)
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

/* Row p moved by 2*shift taps, zero filled */
static void shift_row(wsc_grad_t *s, int p, int shift)
{
  wsc_cplx_t row[WSC_NUM_POL][WSC_MAX_TAPS];
  int T = s->taps;
  int q;
  int t;

  memcpy(row, s->acc[p], sizeof(row));
  for (q = 0; q < WSC_NUM_POL; q++) {
    for (t = 0; t < T; t++) {
      int from = t - 2 * shift;
      if (from >= 0 && from < T) {
        s->acc[p][q][t] = row[q][from];
      } else {
        s->acc[p][q][t].re = 0;
        s->acc[p][q][t].im = 0;
      }
    }
  }
}

static void apply_reinit(wsc_grad_t *s, int centre_shift)
{
  wsc_cplx_t row0[WSC_NUM_POL][WSC_MAX_TAPS];
  int T = s->taps;
  int t;

  shift_row(s, 0, centre_shift);
  memcpy(row0, s->acc[0], sizeof(row0));
  for (t = 0; t < T; t++) {
    s->acc[1][0][t].re = (int)wsc_sat(-(int64_t)row0[1][T - 1 - t].re, 26);
    s->acc[1][0][t].im = row0[1][T - 1 - t].im;
    s->acc[1][1][t].re = row0[0][T - 1 - t].re;
    s->acc[1][1][t].im = (int)wsc_sat(-(int64_t)row0[0][T - 1 - t].im, 26);
  }
}

/* Rotated set of the accumulators held in the operation clock */
static void start_rotation(wsc_grad_t *s, int angle)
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
 * written at the end of clock u + 5 + t. Returns whether the last tap was
 * written, which completes the set. */
static int step_rotation(wsc_grad_t *s)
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
 * Terms
 * ============================================================================= */

/* Source of the products of a clock for the err_mode selected before it */
static int source_of(int err_mode)
{
  return (err_mode == WSC_ADAPT_ERR_DD) ? SOURCE_DD : SOURCE_BLIND;
}

/* Gradient of the block whose errors are held in this clock */
static void block_gradient(const wsc_grad_t *s, const wsc_grad_in_t *in, int source, term_t *g)
{
  const wsc_cplx_t (*e)[WSC_NUM_SELECTED];
  const int *slot;
  const r_record_t *r;
  int valid;
  int epoch;
  int k[WSC_NUM_SELECTED];
  int i;
  int p;
  int q;
  int t;

  memset(g, 0, sizeof(*g));
  if (source == SOURCE_DD) {
    e     = (const wsc_cplx_t (*)[WSC_NUM_SELECTED])in->dd_err;
    slot  = s->slot_line[WSC_GRAD_DD_ERR_CLK - 1];
    r     = &s->r_line[WSC_GRAD_DD_ERR_CLK + WSC_BUTTERFLY_LAT - 1];
    valid = in->dd_valid;
    epoch = in->dd_epoch;
  } else {
    e     = (const wsc_cplx_t (*)[WSC_NUM_SELECTED])in->e;
    slot  = s->slot_line[WSC_GRAD_BLIND_ERR_CLK - 1];
    r     = &s->r_line[WSC_GRAD_BLIND_ERR_CLK + WSC_BUTTERFLY_LAT - 1];
    valid = in->e_valid;
    epoch = in->e_epoch;
  }
  if (!valid) {
    return;
  }
  g->valid  = 1;
  g->epoch  = epoch & (WSC_EPOCH_MODULO - 1);
  g->source = source;
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    k[i] = slot[i] % s->symbols;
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
        g->re[p][q][t] = g_re;
        g->im[p][q][t] = g_im;
      }
    }
  }
}

/* leak(D) of the drain held now, which comes from the accumulators held
 * seven clocks before the update, with the gain shift held now and the leakage
 * held a clock before */
static void take_leak(const wsc_grad_t *s, const wsc_cfg_t *cfg, const term_t *gr, term_t *g)
{
  int p;
  int q;
  int t;

  *g = *gr;
  if (!gr->valid) {
    return;
  }
  g->shift = (gr->source == SOURCE_DD) ? cfg->mu_dd : cfg->mu_cma;
  /* 64-QAM runs its blind loops one shift slower */
  if (gr->source != SOURCE_DD && cfg->format == WSC_FMT_QAM64) {
    g->shift++;
  }
  if (g->shift > 12) {
    g->shift = 12;
  }
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < s->taps; t++) {
        g->leak_re[p][q][t] = leak_of(s->drain_re[p][q][t], s->leak_q);
        g->leak_im[p][q][t] = leak_of(s->drain_im[p][q][t], s->leak_q);
      }
    }
  }
}

/* The four registers of the leakage source, from the accumulators held
 * now: D = w * floor(P / 2^N), held twice, and P = sum of w * A over the
 * taps of a row, held twice */
static void drain_step(wsc_grad_t *s)
{
  int shift = leak_norm_shift(s->taps);
  int p;
  int q;
  int t;

  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      int64_t sum_re = 0;
      int64_t sum_im = 0;
      for (t = 0; t < s->taps; t++) {
        int64_t w = leak_weight(s->taps, t);
        s->drain_re[p][q][t] = s->part_re[p][q][t];
        s->drain_im[p][q][t] = s->part_im[p][q][t];
        s->part_re[p][q][t]  = w * wsc_floor_pow2(s->proj2_re[p][q], shift);
        s->part_im[p][q][t]  = w * wsc_floor_pow2(s->proj2_im[p][q], shift);
        sum_re += w * s->acc[p][q][t].re;
        sum_im += w * s->acc[p][q][t].im;
      }
      s->proj2_re[p][q] = s->proj1_re[p][q];
      s->proj2_im[p][q] = s->proj1_im[p][q];
      s->proj1_re[p][q] = sum_re;
      s->proj1_im[p][q] = sum_im;
    }
  }
}

/* G = Gr * 2^(12 - m) - leak(D) */
static void scale_gradient(const wsc_grad_t *s, const term_t *gr, term_t *g)
{
  int p;
  int q;
  int t;

  *g = *gr;
  if (!gr->valid) {
    return;
  }
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < s->taps; t++) {
        g->re[p][q][t] = gr->re[p][q][t] * ((int64_t)1 << (12 - gr->shift)) - gr->leak_re[p][q][t];
        g->im[p][q][t] = gr->im[p][q][t] * ((int64_t)1 << (12 - gr->shift)) - gr->leak_im[p][q][t];
      }
    }
  }
}

/* a = floor(A3 / 2^10) of the accumulators held now, with dphi and the
 * MU_DPC of this clock */
static void dpc_capture(const wsc_grad_t *s, const wsc_grad_in_t *in, term_t *a)
{
  int p;
  int q;
  int t;

  memset(a, 0, sizeof(*a));
  if (!(in->dpc_valid && in->dpc_en)) {
    return;
  }
  a->valid = 1;
  a->epoch = in->dpc_epoch & (WSC_EPOCH_MODULO - 1);
  a->dphi  = (int)wsc_sign_extend((uint32_t)in->dpc_phase, 14);
  a->shift = in->cfg.mu_dpc;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < s->taps; t++) {
        a->re[p][q][t] = wsc_floor_pow2(s->acc[p][q][t].re, 10);
        a->im[p][q][t] = wsc_floor_pow2(s->acc[p][q][t].im, 10);
      }
    }
  }
}

/* Row term: row 0 turns by -j*g*dphi/2, row 1 by +j*g*dphi/2 */
static void dpc_round(const wsc_grad_t *s, const term_t *a, term_t *d)
{
  int p;
  int q;
  int t;

  *d = *a;
  if (!a->valid) {
    return;
  }
  for (p = 0; p < WSC_NUM_POL; p++) {
    int64_t sign = (p == 0) ? 1 : -1;
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < s->taps; t++) {
        int64_t d_re = wsc_sat(wsc_rnd((int64_t)a->dphi * a->re[p][q][t], a->shift), 26);
        int64_t d_im = wsc_sat(wsc_rnd((int64_t)a->dphi * a->im[p][q][t], a->shift), 26);
        d->re[p][q][t] = sign * d_im;
        d->im[p][q][t] = -sign * d_re;
      }
    }
  }
}

static int term_counts(const wsc_grad_t *s, const term_t *term)
{
  return term->valid && term->epoch == s->acc_epoch;
}

/* acc = sat(acc + sat(G + D, 27), 26) with the terms that count. Returns
 * whether any component saturated. */
static int apply_update(wsc_grad_t *s, int use_g, int use_d)
{
  int saturated = 0;
  int p;
  int q;
  int t;

  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      for (t = 0; t < s->taps; t++) {
        int64_t i_re = (use_g ? s->inc_g_q.re[p][q][t] : 0) + (use_d ? s->inc_d_q.re[p][q][t] : 0);
        int64_t i_im = (use_g ? s->inc_g_q.im[p][q][t] : 0) + (use_d ? s->inc_d_q.im[p][q][t] : 0);
        int64_t n_re = s->acc[p][q][t].re + wsc_sat(i_re, 27);
        int64_t n_im = s->acc[p][q][t].im + wsc_sat(i_im, 27);
        saturated |= wsc_sat_clamps(n_re, 26) | wsc_sat_clamps(n_im, 26);
        s->acc[p][q][t].re = (int)wsc_sat(n_re, 26);
        s->acc[p][q][t].im = (int)wsc_sat(n_im, 26);
      }
    }
  }
  return saturated;
}

/* =============================================================================
 * Clock
 * ============================================================================= */

void wsc_grad_held(const wsc_grad_t *s, wsc_grad_out_t *out)
{
  int i;

  memset(out, 0, sizeof(*out));
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    out->sel_slot[i] = s->slot[i] % s->symbols;
  }
  memcpy(out->coef, s->coef_q, sizeof(out->coef));
  out->coef_epoch = s->coef_epoch_q;
  out->coef_delay = s->coef_delay_q;
  out->coef_load  = s->coef_load_q;
  out->acc_sat    = s->acc_sat_q;
  out->acc_epoch  = s->acc_epoch;
}

void wsc_grad_step(wsc_grad_t *stage, const wsc_grad_in_t *in, wsc_grad_out_t *out)
{
  wsc_grad_t *s = stage;
  term_t gr_new;
  term_t gr_leak;
  term_t g_new;
  term_t a_new;
  term_t d_new;
  r_record_t r_new;
  int source;
  int op = WSC_OP_NONE;
  int cancel = 0;
  int use_g;
  int use_d;
  int updated = 0;
  int saturated = 0;
  int rotating = s->rot_clock > 0;
  int rotated = 0;
  int p;
  int q;
  int t;
  int i;

  /* Hard reset */
  if (!in->rst_n) {
    grad_reset(s);
    s->leak_q      = 0;
    memset(s->proj1_re, 0, sizeof(s->proj1_re));
    memset(s->proj1_im, 0, sizeof(s->proj1_im));
    memset(s->proj2_re, 0, sizeof(s->proj2_re));
    memset(s->proj2_im, 0, sizeof(s->proj2_im));
    memset(s->part_re, 0, sizeof(s->part_re));
    memset(s->part_im, 0, sizeof(s->part_im));
    memset(s->drain_re, 0, sizeof(s->drain_re));
    memset(s->drain_im, 0, sizeof(s->drain_im));
    s->updates     = 0;
    s->sat_updates = 0;
    wsc_grad_held(s, out);
    return;
  }

  wsc_grad_held(s, out);

  /* Operation of this clock. While a rotation writes its taps, a
   * re-initialization or rotation request stays pending. */
  if (!in->clear) {
    if (in->op_load) {
      op     = WSC_OP_LOAD;
      cancel = in->op_reinit || in->op_shift || in->op_rotate;
    } else if (rotating) {
      op = WSC_OP_NONE;
    } else if (in->op_reinit) {
      op     = WSC_OP_REINIT;
      cancel = in->op_shift || in->op_rotate;
    } else if (in->op_shift) {
      op     = WSC_OP_SHIFT;
      cancel = in->op_rotate;
    } else if (in->op_rotate) {
      op = WSC_OP_ROTATE;
    }
  }

  /* Update of this clock from the increment register */
  use_g = term_counts(s, &s->inc_g_q);
  use_d = term_counts(s, &s->inc_d_q);
  if (!in->clear && op == WSC_OP_NONE && !rotating && (use_g || use_d) && in->adapt &&
      !in->freeze) {
    updated = 1;
  }

  /* Terms of the next clock, from the state held in this one */
  source = source_of(s->err_mode_q);
  block_gradient(s, in, source, &gr_new);
  if (source == SOURCE_DD && (s->source_q[0] == SOURCE_BLIND ||
                             (SOURCE_LAG > 1 && s->source_q[1] == SOURCE_BLIND))) {
    gr_new.valid = 0;
  }
  take_leak(s, &in->cfg, &s->gr1_q, &gr_leak);
  drain_step(s);
  scale_gradient(s, &s->gr2_q, &g_new);
  dpc_capture(s, in, &a_new);
  dpc_round(s, &s->a_q, &d_new);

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
    apply_reinit(s, in->centre_shift);
  } else if (op == WSC_OP_SHIFT) {
    shift_row(s, 0, in->shift[0]);
    shift_row(s, 1, in->shift[1]);
  } else if (op == WSC_OP_ROTATE) {
    start_rotation(s, in->rot_angle);
  } else if (rotating) {
    rotated = step_rotation(s);
  } else if (updated) {
    saturated = apply_update(s, use_g, use_d);
  }
  if (op != WSC_OP_NONE) {
    s->acc_epoch = (s->acc_epoch + 1) & (WSC_EPOCH_MODULO - 1);
  }

  /* Delay report: handed over with a registered set, merged otherwise */
  {
    wsc_delay_t applied;
    memset(&applied, 0, sizeof(applied));
    if (op != WSC_OP_NONE) {
      applied.op      = 1;
      applied.unknown = op == WSC_OP_LOAD || op == WSC_OP_REINIT;
      if (op == WSC_OP_SHIFT) {
        applied.shift[0] = in->shift[0];
        applied.shift[1] = in->shift[1];
      }
    }
    if (!rotating && s->written_q) {
      s->coef_delay_q  = s->delay_pending;
      s->delay_pending = applied;
    } else if (op != WSC_OP_NONE) {
      s->delay_pending = wsc_delay_merge(s->delay_pending, applied);
    }
  }
  s->written_q = op == WSC_OP_LOAD || op == WSC_OP_REINIT || op == WSC_OP_SHIFT || rotated ||
                 updated;
  if (updated && s->updates != 0xFFFFFFFFu) {
    s->updates++;
  }
  if (saturated && s->sat_updates != 0xFFFFFFFFu) {
    s->sat_updates++;
  }

  out->op_ack    = op;
  out->op_cancel = cancel;
  s->acc_sat_q   = saturated;

  /* Term pipeline */
  s->inc_g_q = s->g_q;
  s->inc_d_q = s->d_q;
  s->g_q     = g_new;
  s->gr2_q   = gr_leak;
  s->gr1_q   = gr_new;
  s->d_q     = d_new;
  s->a_q     = a_new;
  s->source_q[1] = s->source_q[0];
  s->source_q[0] = source;
  s->err_mode_q  = in->err_mode & 3;

  /* Slot history and slots */
  memmove(&s->slot_line[1], &s->slot_line[0], sizeof(s->slot_line[0]) * (SLOT_DEPTH - 1));
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    s->slot_line[0][i] = s->slot[i];
  }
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
  memmove(&s->r_line[1], &s->r_line[0], sizeof(r_record_t) * (R_DEPTH - 1));
  s->r_line[0] = r_new;

  /* Soft reset */
  if (in->clear) {
    grad_reset(s);
    for (i = 0; i < WSC_NUM_SELECTED; i++) {
      s->slot[i] = in->cfg.slot[i] & 15;
    }
  }
  s->leak_q = in->cfg.leak;
}

/* =============================================================================
 * Blind error and gradient engine together
 * ============================================================================= */

typedef struct {
  int        valid;
  int        epoch;
  wsc_cplx_t e[WSC_NUM_POL][WSC_NUM_SELECTED];
} e_record_t;

struct wsc_adapt {
  wsc_grad_t *grad;
  e_record_t  e_line[WSC_GRAD_BLIND_ERR_CLK];
};

wsc_adapt_t *wsc_adapt_new(int symbols, int taps)
{
  wsc_adapt_t *a = (wsc_adapt_t *)calloc(1, sizeof(*a));

  if (a == NULL) {
    return NULL;
  }
  a->grad = wsc_grad_new(symbols, taps);
  if (a->grad == NULL) {
    free(a);
    return NULL;
  }
  return a;
}

void wsc_adapt_free(wsc_adapt_t *stage)
{
  if (stage != NULL) {
    wsc_grad_free(stage->grad);
    free(stage);
  }
}

void wsc_adapt_held(const wsc_adapt_t *stage, wsc_adapt_out_t *out)
{
  wsc_grad_held(stage->grad, out);
}

wsc_cplx_t wsc_adapt_acc(const wsc_adapt_t *stage, int p, int q, int t)
{
  return wsc_grad_acc(stage->grad, p, q, t);
}

uint32_t wsc_adapt_sat_updates(const wsc_adapt_t *stage)
{
  return wsc_grad_sat_updates(stage->grad);
}

void wsc_adapt_step(wsc_adapt_t *stage, const wsc_adapt_in_t *in, wsc_adapt_out_t *out)
{
  wsc_grad_in_t g;
  wsc_grad_out_t held;
  const e_record_t *due = &stage->e_line[WSC_GRAD_BLIND_ERR_CLK - 1];
  e_record_t fresh;
  int p;
  int i;

  memset(&fresh, 0, sizeof(fresh));
  wsc_grad_held(stage->grad, &held);
  if (in->rst_n && !in->clear && in->x_valid) {
    fresh.valid = 1;
    fresh.epoch = in->x_tag.epoch & (WSC_EPOCH_MODULO - 1);
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (i = 0; i < WSC_NUM_SELECTED; i++) {
        fresh.e[p][i] = wsc_blind_error(in->x_tag.format, in->cfg.ring_power,
                                        in->x[p][held.sel_slot[i]]);
      }
    }
  }

  memset(&g, 0, sizeof(g));
  g.rst_n      = in->rst_n;
  g.clear      = in->clear;
  g.cfg        = in->cfg;
  g.cfg_commit = in->cfg_commit;
  g.adapt      = in->adapt;
  g.err_mode   = WSC_ADAPT_ERR_CMA_QAM;
  g.freeze     = in->freeze;
  g.r_valid    = in->r_valid;
  memcpy(g.r, in->r, sizeof(g.r));
  g.x_valid    = in->x_valid;
  g.e_valid    = due->valid;
  memcpy(g.e, due->e, sizeof(g.e));
  g.e_epoch    = due->epoch;
  g.op_load    = in->op_load;
  memcpy(g.stage, in->stage, sizeof(g.stage));
  g.op_reinit  = in->op_reinit;
  g.centre_shift = in->centre_shift;
  g.op_shift   = in->op_shift;
  g.shift[0]   = in->shift[0];
  g.shift[1]   = in->shift[1];
  g.op_rotate  = in->op_rotate;
  g.rot_angle  = in->rot_angle;
  wsc_grad_step(stage->grad, &g, out);

  if (!in->rst_n || in->clear) {
    memset(stage->e_line, 0, sizeof(stage->e_line));
    return;
  }
  memmove(&stage->e_line[1], &stage->e_line[0], sizeof(e_record_t) * (WSC_GRAD_BLIND_ERR_CLK - 1));
  stage->e_line[0] = fresh;
}

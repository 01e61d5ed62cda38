/* =============================================================================
 * wsc_model_blind.c: blind error unit stage model with DPC
 * ============================================================================= */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "wsc_model_blind.h"
#include "wsc_model_arith.h"

#define LINE_DEPTH WSC_BLIND_DPC_CLK
#define NUM_CLASSES 6
#define TWO_PI      6.283185307179586

typedef struct {
  int        valid;
  int        epoch;
  int        format;
  int        dpc;
  wsc_cplx_t e[WSC_NUM_POL][WSC_NUM_SELECTED];
  int        angle;
  int        ring[WSC_NUM_POL];
  int        phase;
} block_record_t;

struct wsc_blind {
  int            symbols;
  block_record_t line[LINE_DEPTH];
};

/* =============================================================================
 * Tables
 * ============================================================================= */

static const int ring_base[3]  = {WSC_RING_BASE_QPSK, WSC_RING_BASE_QAM16, WSC_RING_BASE_QAM64};
static const int ring_count[3] = {1, 3, 6};
static const int cma_modulus[3] = {16384, 21627, 22626};
static const int cordic_step[9] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41};

typedef struct {
  int count;
  int phase[WSC_DPC_MAX_PHASES];
} phase_set_t;

static phase_set_t phase_sets[3][NUM_CLASSES][NUM_CLASSES];
static int phase_sets_built;

static int format_of(int format)
{
  return (format < 0 || format > 2) ? WSC_FMT_QAM64 : format;
}

/* Ring class of a first-quadrant point with odd levels */
static int point_class(int format, int power)
{
  if (format == WSC_FMT_QPSK) {
    return 0;
  }
  if (format == WSC_FMT_QAM16) {
    return power == 2 ? 0 : (power == 10 ? 1 : 2);
  }
  if (power == 2) {
    return 0;
  }
  if (power <= 18) {
    return 1;
  }
  if (power <= 34) {
    return 2;
  }
  if (power <= 58) {
    return 3;
  }
  return power == 74 ? 4 : 5;
}

int wsc_dpc_wrap(int v)
{
  int m = (v + 512) % 1024;

  if (m < 0) {
    m += 1024;
  }
  return m - 512;
}

static void add_phase(phase_set_t *set, int v)
{
  int i;
  int j;

  for (i = 0; i < set->count; i++) {
    if (set->phase[i] == v) {
      return;
    }
  }
  if (set->count >= WSC_DPC_MAX_PHASES) {
    return;
  }
  for (i = 0; i < set->count && set->phase[i] < v; i++) {
  }
  for (j = set->count; j > i; j--) {
    set->phase[j] = set->phase[j - 1];
  }
  set->phase[i] = v;
  set->count++;
}

/* Every wrapped difference of the angles of two classes' points */
static void build_phase_sets(void)
{
  static const int side[3] = {2, 4, 8};
  int f;
  int a1;
  int b1;
  int a2;
  int b2;

  if (phase_sets_built) {
    return;
  }
  memset(phase_sets, 0, sizeof(phase_sets));
  for (f = 0; f < 3; f++) {
    for (a1 = 1; a1 < side[f]; a1 += 2) {
      for (b1 = 1; b1 < side[f]; b1 += 2) {
        for (a2 = 1; a2 < side[f]; a2 += 2) {
          for (b2 = 1; b2 < side[f]; b2 += 2) {
            int h1 = point_class(f, a1 * a1 + b1 * b1);
            int h2 = point_class(f, a2 * a2 + b2 * b2);
            double d = atan2((double)b1, (double)a1) - atan2((double)b2, (double)a2);
            int v = wsc_dpc_wrap((int)round(4096.0 * d / TWO_PI));
            add_phase(&phase_sets[f][h1][h2], v);
          }
        }
      }
    }
  }
  phase_sets_built = 1;
}

int wsc_dpc_test_phases(int format, int h1, int h2, int *phases)
{
  const phase_set_t *set;
  int f = format_of(format);
  int i;

  build_phase_sets();
  if (h1 < 0 || h1 >= ring_count[f] || h2 < 0 || h2 >= ring_count[f]) {
    return 0;
  }
  set = &phase_sets[f][h1][h2];
  for (i = 0; i < set->count; i++) {
    phases[i] = set->phase[i];
  }
  return set->count;
}

int wsc_cma_modulus(int format)
{
  return cma_modulus[format_of(format)];
}

int wsc_dpc_cordic_step(int i)
{
  return (i < 0 || i > 8) ? 0 : cordic_step[i];
}

/* =============================================================================
 * Arithmetic
 * ============================================================================= */

wsc_cplx_t wsc_blind_symbol(int format, int err_mode, const int *ring_power,
                            const int *cma_mod, wsc_cplx_t x, int *ring)
{
  int f = format_of(format);
  int64_t power = (int64_t)x.re * x.re + (int64_t)x.im * x.im;
  int64_t best = 0;
  int64_t best_mag = -1;
  int64_t d;
  int64_t delta;
  int h;
  wsc_cplx_t e;

  /* Ring class */
  *ring = 0;
  for (h = 0; h < ring_count[f]; h++) {
    int64_t dh  = (int64_t)ring_power[ring_base[f] + h] - power;
    int64_t mag = dh < 0 ? -dh : dh;
    if (best_mag < 0 || mag < best_mag) {
      best     = dh;
      best_mag = mag;
      *ring    = h;
    }
  }

  /* Error */
  d     = (err_mode == 0) ? (int64_t)cma_mod[f] - power : best;
  delta = wsc_sat(wsc_rnd(d, 4), 12);
  e.re  = (int)wsc_sat(wsc_rnd(delta * x.re, 10), 12);
  e.im  = (int)wsc_sat(wsc_rnd(delta * x.im, 10), 12);
  return e;
}

static int64_t mod16(int64_t z)
{
  return z & 0xFFFF;
}

int wsc_dpc_cordic(wsc_cplx_t x1, wsc_cplx_t x2)
{
  int64_t u = (int64_t)x1.re * x2.re + (int64_t)x1.im * x2.im;
  int64_t w = (int64_t)x1.im * x2.re - (int64_t)x1.re * x2.im;
  int64_t x;
  int64_t y;
  int64_t z;
  int s;
  int i;

  /* Range */
  if (u >= -32768 && u < 32768 && w >= -32768 && w < 32768) {
    s = 0;
  } else if (u >= -524288 && u < 524288 && w >= -524288 && w < 524288) {
    s = 4;
  } else {
    s = 8;
  }
  u = wsc_floor_pow2(u, s);
  w = wsc_floor_pow2(w, s);

  /* Quarter-turn start */
  if (w >= 0) {
    x = w;
    y = -u - 1;
    z = 16392;
  } else {
    x = -w - 1;
    y = u;
    z = 49160;
  }

  /* Steps */
  for (i = 0; i < 8; i++) {
    int64_t xs = wsc_floor_pow2(x, i);
    int64_t ys = wsc_floor_pow2(y, i);
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
      z = mod16(z + cordic_step[i]);
    } else {
      x = x - ys;
      y = y + xs;
      z = mod16(z - cordic_step[i]);
    }
  }
  z = (y >= 0) ? mod16(z + cordic_step[8]) : mod16(z - cordic_step[8]);
  return (int)(z >> 4);
}

int wsc_dpc_select(int format, int h1, int h2, int angle)
{
  int phases[WSC_DPC_MAX_PHASES];
  int n = wsc_dpc_test_phases(format, h1, h2, phases);
  int best = 0;
  int best_mag = -1;
  int c;

  for (c = 0; c < n; c++) {
    int v   = wsc_dpc_wrap(angle - phases[c]);
    int mag = v < 0 ? -v : v;
    if (best_mag < 0 || mag < best_mag || (mag == best_mag && v > best)) {
      best     = v;
      best_mag = mag;
    }
  }
  return best;
}

int wsc_dpc_weight(int weighted, int power1, int power2)
{
  int64_t w;

  if (!weighted) {
    return 64;
  }
  w = wsc_rnd((int64_t)power1 * power2, 22);
  return (int)(w > 255 ? 255 : w);
}

/* =============================================================================
 * Clock
 * ============================================================================= */

wsc_blind_t *wsc_blind_new(int symbols)
{
  wsc_blind_t *s;

  if (symbols != 16 && symbols != 4) {
    return NULL;
  }
  s = (wsc_blind_t *)calloc(1, sizeof(*s));
  if (s == NULL) {
    return NULL;
  }
  s->symbols = symbols;
  build_phase_sets();
  return s;
}

void wsc_blind_free(wsc_blind_t *stage)
{
  free(stage);
}

void wsc_blind_held(const wsc_blind_t *s, wsc_blind_out_t *out)
{
  const block_record_t *e = &s->line[WSC_BLIND_ERR_CLK - 1];
  const block_record_t *d = &s->line[WSC_BLIND_DPC_CLK - 1];

  memset(out, 0, sizeof(*out));
  if (e->valid) {
    out->e_valid      = 1;
    memcpy(out->e, e->e, sizeof(out->e));
    out->e_epoch      = e->epoch;
    out->pair_valid   = 1;
    out->pair_angle   = e->angle;
    out->pair_ring[0] = e->ring[0];
    out->pair_ring[1] = e->ring[1];
    out->pair_format  = e->format;
    out->pair_epoch   = e->epoch;
  }
  if (d->valid && d->dpc) {
    out->dpc_valid = 1;
    out->dpc_phase = d->phase;
    out->dpc_epoch = d->epoch;
  }
}

static void block_of(const wsc_blind_t *s, const wsc_blind_in_t *in, block_record_t *b)
{
  int fs[WSC_NUM_SELECTED];
  int ring[WSC_NUM_POL][WSC_NUM_SELECTED];
  int i;
  int p;

  memset(b, 0, sizeof(*b));
  b->valid  = 1;
  b->epoch  = in->x_tag.epoch & (WSC_EPOCH_MODULO - 1);
  b->format = wsc_symbol_format(&in->x_tag, in->sel_slot[0] % s->symbols) & 3;
  b->dpc    = in->dpc_en != 0;
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    int k = in->sel_slot[i] % s->symbols;
    fs[i] = format_of(wsc_symbol_format(&in->x_tag, k));
    for (p = 0; p < WSC_NUM_POL; p++) {
      b->e[p][i] = wsc_blind_symbol(fs[i], in->err_mode & 3, in->cfg.ring_power, in->cfg.cma_modulus,
                                    in->x[p][k], &ring[p][i]);
    }
  }

  /* Phase difference of every pair, weighted and summed */
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    int k     = in->sel_slot[i] % s->symbols;
    int angle = wsc_dpc_cordic(in->x[0][k], in->x[1][k]);
    int f     = fs[i];
    int dphi  = wsc_dpc_select(f, ring[0][i], ring[1][i], angle);
    int w     = wsc_dpc_weight(in->cfg.dpc_weight, in->cfg.ring_power[ring_base[f] + ring[0][i]],
                               in->cfg.ring_power[ring_base[f] + ring[1][i]]);
    b->phase += (int)wsc_floor_pow2((int64_t)dphi * w, 6);
    if (i == 0) {
      b->angle   = angle;
      b->ring[0] = ring[0][0];
      b->ring[1] = ring[1][0];
    }
  }
}

void wsc_blind_step(wsc_blind_t *stage, const wsc_blind_in_t *in, wsc_blind_out_t *out)
{
  wsc_blind_t *s = stage;
  block_record_t fresh;

  if (!in->rst_n) {
    memset(s->line, 0, sizeof(s->line));
    wsc_blind_held(s, out);
    return;
  }
  wsc_blind_held(s, out);

  memset(&fresh, 0, sizeof(fresh));
  if (in->x_valid && !in->clear) {
    block_of(s, in, &fresh);
  }
  memmove(&s->line[1], &s->line[0], sizeof(block_record_t) * (LINE_DEPTH - 1));
  s->line[0] = fresh;
  if (in->clear) {
    memset(s->line, 0, sizeof(s->line));
  }
}

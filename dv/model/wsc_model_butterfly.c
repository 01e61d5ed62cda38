/* =============================================================================
 * wsc_model_butterfly.c: butterfly model with its coefficient bank
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model_arith.h"
#include "wsc_model_units.h"

#define HIST_OFFSET WSC_MAX_TAPS
#define X_DEPTH     WSC_BUTTERFLY_LAT

typedef struct {
  int        valid;
  wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t tag;
  int        sat;
} x_record_t;

struct wsc_butterfly {
  int        symbols;
  int        taps;

  /* Active bank */
  wsc_cplx_t bank[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int        bank_epoch;
  /* Operations taken since the last valid block */
  wsc_delay_t running;

  /* Last accepted samples, oldest first */
  wsc_cplx_t tail[WSC_NUM_POL][HIST_OFFSET];

  x_record_t x_line[X_DEPTH];
};

/* =============================================================================
 * State
 * ============================================================================= */

static void butterfly_reset(wsc_butterfly_t *s)
{
  int centre = (s->taps - 1) / 2;

  memset(s->bank, 0, sizeof(s->bank));
  s->bank[0][0][centre].re = 1024;
  s->bank[1][1][centre].re = 1024;
  s->bank_epoch = 0;
  memset(&s->running, 0, sizeof(s->running));
  memset(s->tail, 0, sizeof(s->tail));
  memset(s->x_line, 0, sizeof(s->x_line));
}

wsc_butterfly_t *wsc_butterfly_new(int symbols, int taps)
{
  wsc_butterfly_t *s = (wsc_butterfly_t *)calloc(1, sizeof(wsc_butterfly_t));

  if (s == NULL) {
    return NULL;
  }
  s->symbols = symbols;
  s->taps    = taps;
  butterfly_reset(s);
  return s;
}

void wsc_butterfly_free(wsc_butterfly_t *unit)
{
  free(unit);
}

/* =============================================================================
 * Filter
 * ============================================================================= */

static void filter(wsc_butterfly_t *s, const wsc_butterfly_in_t *in, x_record_t *rec)
{
  wsc_cplx_t ext[WSC_NUM_POL][HIST_OFFSET + WSC_MAX_SAMPLES];
  int n2 = 2 * s->symbols;
  int p;
  int q;
  int k;
  int t;
  int j;

  /* Samples with the history in front */
  for (q = 0; q < WSC_NUM_POL; q++) {
    for (j = 0; j < HIST_OFFSET; j++) {
      ext[q][j] = s->tail[q][j];
    }
    for (j = 0; j < n2; j++) {
      ext[q][HIST_OFFSET + j] = in->r[q][j];
    }
    for (j = 0; j < HIST_OFFSET; j++) {
      s->tail[q][j] = ext[q][n2 + j];
    }
  }

  /* Output symbols */
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (k = 0; k < s->symbols; k++) {
      int64_t a_re = 0;
      int64_t a_im = 0;
      for (q = 0; q < WSC_NUM_POL; q++) {
        for (t = 0; t < s->taps; t++) {
          const wsc_cplx_t *m = &s->bank[p][q][t];
          const wsc_cplx_t *r = &ext[q][HIST_OFFSET + 2 * k + 1 - t];
          a_re += (int64_t)m->re * r->re - (int64_t)m->im * r->im;
          a_im += (int64_t)m->re * r->im + (int64_t)m->im * r->re;
        }
      }
      a_re = wsc_rnd(a_re, 8);
      a_im = wsc_rnd(a_im, 8);
      rec->sat |= wsc_sat_clamps(a_re, 12) | wsc_sat_clamps(a_im, 12);
      rec->x[p][k].re = (int)wsc_sat(a_re, 12);
      rec->x[p][k].im = (int)wsc_sat(a_im, 12);
    }
  }
}

/* =============================================================================
 * Clock
 * ============================================================================= */

void wsc_butterfly_held(const wsc_butterfly_t *unit, wsc_butterfly_out_t *out)
{
  const x_record_t *held = &unit->x_line[X_DEPTH - 1];

  memset(out, 0, sizeof(*out));
  if (held->valid) {
    out->x_valid = 1;
    memcpy(out->x, held->x, sizeof(out->x));
    out->x_tag = held->tag;
    out->xsat  = held->sat;
  }
  memcpy(out->bank, unit->bank, sizeof(out->bank));
  out->bank_epoch = unit->bank_epoch;
}

void wsc_butterfly_step(wsc_butterfly_t *unit, const wsc_butterfly_in_t *in,
                        wsc_butterfly_out_t *out)
{
  wsc_butterfly_t *s = unit;
  x_record_t fresh;

  memset(out, 0, sizeof(*out));
  if (!in->rst_n) {
    butterfly_reset(s);
    memcpy(out->bank, s->bank, sizeof(out->bank));
    return;
  }

  wsc_butterfly_held(s, out);

  /* Block in the ingress output register, with the bank held now */
  memset(&fresh, 0, sizeof(fresh));
  if (in->r_valid) {
    fresh.valid           = 1;
    fresh.tag.format      = in->r_format;
    fresh.tag.format_prev = in->r_format_prev;
    fresh.tag.format_lane = in->r_format_lane;
    fresh.tag.frame_start = in->r_frame_start;
    fresh.tag.epoch       = s->bank_epoch;
    fresh.tag.delay       = s->running;
    filter(s, in, &fresh);
  }
  memmove(&s->x_line[1], &s->x_line[0], sizeof(x_record_t) * (X_DEPTH - 1));
  s->x_line[0] = fresh;

  /* Bank load and running delay report */
  if (in->r_valid) {
    memset(&s->running, 0, sizeof(s->running));
  }
  if (in->coef_load) {
    memcpy(s->bank, in->coef, sizeof(s->bank));
    s->bank_epoch = in->coef_epoch & (WSC_EPOCH_MODULO - 1);
    s->running    = wsc_delay_merge(s->running, in->coef_delay);
  }

  if (in->clear) {
    butterfly_reset(s);
  }
}

/* =============================================================================
 * wsc_model_fls.c: false-lock search stage model
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model_fls.h"
#include "wsc_model_blind.h"

#define SUM_MAX 0xFFFFFFFFu

enum {
  FLS_IDLE       = 0,
  FLS_COLLECTING = 1,
  FLS_PICKING    = 2
};

typedef struct {
  int valid;
  int format;
  int epoch;
  int q[WSC_FLS_GRID];
} pair_record_t;

struct wsc_fls {
  /* Pair pipeline, entry j held at clock p + 1 + j */
  pair_record_t line[WSC_FLS_PAIR_CLK];

  /* Search */
  int      state;
  int      pick_clock;
  uint32_t sum[WSC_FLS_GRID];
  int      count;
  int      epoch;
  int      format;
  int      pairs;
  int      margin;

  /* Outputs */
  wsc_fls_out_t out_q;
};

/* =============================================================================
 * Arithmetic
 * ============================================================================= */

int wsc_fls_offsets(int format)
{
  return format == WSC_FMT_QPSK ? 16 : (format == WSC_FMT_QAM16 ? 32 : 64);
}

int wsc_fls_square(int format, int h1, int h2, int angle, int grid)
{
  int phases[WSC_DPC_MAX_PHASES];
  int n = wsc_dpc_test_phases(format, h1, h2, phases);
  int best = -1;
  int c;

  for (c = 0; c < n; c++) {
    int v   = wsc_dpc_wrap(angle - phases[c] + 16 * grid);
    int mag = v < 0 ? -v : v;
    if (best < 0 || mag < best) {
      best = mag;
    }
  }
  if (best < 0) {
    best = 0;
  }
  return best * best;
}

/* =============================================================================
 * Clock
 * ============================================================================= */

static void fls_reset(wsc_fls_t *s)
{
  memset(s, 0, sizeof(*s));
  s->state = FLS_IDLE;
}

wsc_fls_t *wsc_fls_new(void)
{
  wsc_fls_t *s = (wsc_fls_t *)calloc(1, sizeof(*s));

  if (s != NULL) {
    fls_reset(s);
  }
  return s;
}

void wsc_fls_free(wsc_fls_t *stage)
{
  free(stage);
}

void wsc_fls_held(const wsc_fls_t *s, wsc_fls_out_t *out)
{
  *out = s->out_q;
  out->fls_busy = s->state != FLS_IDLE;
}

uint32_t wsc_fls_sum(const wsc_fls_t *stage, int f)
{
  return stage->sum[f & (WSC_FLS_GRID - 1)];
}

int wsc_fls_count(const wsc_fls_t *stage)
{
  return stage->count;
}

static void clear_sums(wsc_fls_t *s)
{
  memset(s->sum, 0, sizeof(s->sum));
  s->count = 0;
}

/* Lowest offset with the smallest sum, and whether it beats offset 0 */
static void pick(const wsc_fls_t *s, int *best, int *rotate)
{
  int F    = wsc_fls_offsets(s->format);
  int step = WSC_FLS_GRID / F;
  int b    = 0;
  int f;

  for (f = 1; f < F; f++) {
    if (s->sum[f * step] < s->sum[b * step]) {
      b = f;
    }
  }
  *best   = b;
  *rotate = (int64_t)s->sum[0] - (int64_t)s->sum[b * step] > (int64_t)s->margin * 1024;
}

void wsc_fls_step(wsc_fls_t *stage, const wsc_fls_in_t *in, wsc_fls_out_t *out)
{
  wsc_fls_t *s = stage;
  const pair_record_t *due = &s->line[WSC_FLS_PAIR_CLK - 1];
  pair_record_t fresh;
  int restart;
  int format_restart;
  int start;
  int count_held = stage->count;
  int collecting;
  int g;

  if (!in->rst_n) {
    fls_reset(s);
    wsc_fls_held(s, out);
    return;
  }
  wsc_fls_held(s, out);

  /* One-clock outputs fall unless set again below */
  s->out_q.fls_done      = 0;
  s->out_q.rot_req_valid = 0;
  s->out_q.rot_req_angle = 0;
  s->out_q.rot_req_epoch = 0;

  start      = in->fls_start;
  restart    = !start && s->state != FLS_IDLE && (in->acc_epoch & (WSC_EPOCH_MODULO - 1)) != s->epoch;

  /* The first pair of a new format restarts the sums in that format */
  format_restart = !start && s->state != FLS_IDLE && due->valid && due->format != s->format;
  restart        = restart || format_restart;
  collecting = s->state == FLS_COLLECTING;

  /* Pair of this clock, squares held now */
  if (collecting && !start && !restart && due->valid && due->epoch == s->epoch &&
      due->format == s->format && s->count < s->pairs && !in->hold) {
    for (g = 0; g < WSC_FLS_GRID; g++) {
      uint64_t v = (uint64_t)s->sum[g] + (uint64_t)due->q[g];
      s->sum[g] = v > SUM_MAX ? SUM_MAX : (uint32_t)v;
    }
    s->count++;
  }

  /* Search control */
  if (start) {
    clear_sums(s);
    s->state  = FLS_COLLECTING;
    s->epoch  = in->acc_epoch & (WSC_EPOCH_MODULO - 1);
    s->format = in->cfg.format & 3;
    s->pairs  = in->cfg.fls_pairs & 0xFFFF;
    s->margin = in->cfg.fls_margin & 0xFFFF;
  } else if (restart) {
    clear_sums(s);
    s->state = FLS_COLLECTING;
    s->epoch = in->acc_epoch & (WSC_EPOCH_MODULO - 1);
    if (format_restart) {
      s->format = due->format;
    }
  } else if (collecting && count_held >= s->pairs) {
    s->state      = FLS_PICKING;
    s->pick_clock = 1;
  } else if (s->state == FLS_PICKING) {
    if (s->pick_clock == WSC_FLS_PICK_CLK - 1) {
      int best;
      int rotate;
      pick(s, &best, &rotate);
      s->state                = FLS_IDLE;
      s->out_q.fls_done       = 1;
      s->out_q.fls_best       = best;
      s->out_q.fls_rotated    = rotate;
      if (rotate) {
        s->out_q.rot_req_valid = 1;
        s->out_q.rot_req_angle = best * 128 / wsc_fls_offsets(s->format);
        s->out_q.rot_req_epoch = s->epoch;
      }
    } else {
      s->pick_clock++;
    }
  }

  /* Pair pipeline */
  memset(&fresh, 0, sizeof(fresh));
  if (in->pair_valid) {
    fresh.valid  = 1;
    fresh.format = in->pair_format & 3;
    fresh.epoch  = in->pair_epoch & (WSC_EPOCH_MODULO - 1);
    for (g = 0; g < WSC_FLS_GRID; g++) {
      fresh.q[g] = wsc_fls_square(fresh.format, in->pair_ring[0], in->pair_ring[1],
                                  in->pair_angle & 4095, g);
    }
  }
  memmove(&s->line[1], &s->line[0], sizeof(pair_record_t) * (WSC_FLS_PAIR_CLK - 1));
  s->line[0] = fresh;

  if (in->clear) {
    fls_reset(s);
  }
}

/* =============================================================================
 * wsc_model_carrier.c: carrier recovery stage model
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model_arith.h"
#include "wsc_model_carrier.h"

#define MAX_GROUPS    (WSC_MAX_SYMBOLS / WSC_BPS_GROUP)
#define MAX_LOOKAHEAD 4

/* Clocks from the decision clock (butterfly output clock + A) to the
 * carrier output register */
#define Z_DEPTH 12

/* Butterfly output register of one clock, with its group sums */
typedef struct {
  int        valid;
  wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t tag;
  int        half;
  int32_t    group_sum[MAX_GROUPS][WSC_BPS_PHASES];
} slot_record_t;

typedef struct {
  int        valid;
  wsc_cplx_t z[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t tag;
  int        sat;
  int        phase;
} z_record_t;

typedef struct {
  int        valid;
  int        phase;
  int        dec[WSC_BPS_PHASES][WSC_NUM_POL][WSC_NUM_SELECTED];
} short_record_t;

struct wsc_carrier {
  int            symbols;
  int            groups;
  int            lookahead;

  /* Butterfly output registers of the last A + 1 clocks, newest first */
  slot_record_t  slots[MAX_LOOKAHEAD + 1];

  /* Group sums of the last HALF_MAX valid groups, newest first */
  int32_t        past[WSC_BPS_HALF_MAX][WSC_BPS_PHASES];

  /* Unwrapper */
  int            prev_estimate;
  int            quadrant;

  z_record_t     z_line[Z_DEPTH];
  short_record_t short_line[WSC_SHORT_LAT];
};

/* =============================================================================
 * Sizes
 * ============================================================================= */

int wsc_carrier_lookahead(int symbols)
{
  return (WSC_BPS_HALF_MAX * WSC_BPS_GROUP + symbols - 1) / symbols;
}

int wsc_carrier_latency(int symbols)
{
  return WSC_CARRIER_LAT_BASE + wsc_carrier_lookahead(symbols) - 1;
}

/* =============================================================================
 * State
 * ============================================================================= */

static void carrier_reset(wsc_carrier_t *s)
{
  memset(s->slots, 0, sizeof(s->slots));
  memset(s->past, 0, sizeof(s->past));
  s->prev_estimate = 16;
  s->quadrant      = 0;
  memset(s->z_line, 0, sizeof(s->z_line));
  memset(s->short_line, 0, sizeof(s->short_line));
}

wsc_carrier_t *wsc_carrier_new(int symbols)
{
  wsc_carrier_t *s;

  if (symbols != 16 && symbols != 4) {
    return NULL;
  }
  s = (wsc_carrier_t *)calloc(1, sizeof(*s));
  if (s == NULL) {
    return NULL;
  }
  s->symbols   = symbols;
  s->groups    = symbols / WSC_BPS_GROUP;
  s->lookahead = wsc_carrier_lookahead(symbols);
  carrier_reset(s);
  return s;
}

void wsc_carrier_free(wsc_carrier_t *stage)
{
  free(stage);
}

/* =============================================================================
 * Test phases
 * ============================================================================= */

static wsc_cplx_t quantize(wsc_cplx_t x)
{
  wsc_cplx_t q;

  q.re = (int)wsc_sat(wsc_rnd(x.re, 3), 8);
  q.im = (int)wsc_sat(wsc_rnd(x.im, 3), 8);
  return q;
}

static wsc_cplx_t test_rotate(wsc_cplx_t xq, int phase)
{
  wsc_cplx_t b = wsc_bps_phasor(phase);
  wsc_cplx_t y;

  y.re = (int)wsc_sat(wsc_rnd((int64_t)xq.re * b.re + (int64_t)xq.im * b.im, 6), 8);
  y.im = (int)wsc_sat(wsc_rnd((int64_t)xq.im * b.re - (int64_t)xq.re * b.im, 6), 8);
  return y;
}

/* Group sums of a block and its short estimate and decisions */
static void block_metrics(const wsc_carrier_t *s, const wsc_carrier_in_t *in,
                          slot_record_t *slot, short_record_t *shrt)
{
  int32_t block_sum[WSC_BPS_PHASES];
  int g;
  int i;
  int p;
  int k;
  int n;

  memset(block_sum, 0, sizeof(block_sum));
  for (g = 0; g < s->groups; g++) {
    for (i = 0; i < WSC_BPS_PHASES; i++) {
      int32_t sum = 0;
      for (p = 0; p < WSC_NUM_POL; p++) {
        for (k = g * WSC_BPS_GROUP; k < (g + 1) * WSC_BPS_GROUP; k++) {
          wsc_cplx_t y = test_rotate(quantize(in->x[p][k]), i);
          int format = wsc_symbol_format(&in->x_tag, k);
          sum += wsc_bps_distance(format, y.re) + wsc_bps_distance(format, y.im);
        }
      }
      slot->group_sum[g][i] = sum;
      block_sum[i] += sum;
    }
  }

  /* Short estimate */
  shrt->valid = 1;
  shrt->phase = 0;
  for (i = 1; i < WSC_BPS_PHASES; i++) {
    if (block_sum[i] < block_sum[shrt->phase]) {
      shrt->phase = i;
    }
  }
  for (i = 0; i < WSC_BPS_PHASES; i++) {
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (n = 0; n < WSC_NUM_SELECTED; n++) {
        int kk = in->sel_slot[n] % s->symbols;
        int format = wsc_symbol_format(&in->x_tag, kk);
        wsc_cplx_t y = test_rotate(quantize(in->x[p][kk]), i);
        shrt->dec[i][p][n] = (wsc_bps_level_index(format, y.im) << 3) |
                             wsc_bps_level_index(format, y.re);
      }
    }
  }
}

/* =============================================================================
 * Window, decision, unwrapping and rotation
 * ============================================================================= */

/* A rotation by a unit phasor can take a component up to sqrt(2) past the
 * range of z, so saturations are counted in *sat */
static wsc_cplx_t carrier_rotate(wsc_cplx_t x, int phase, int *sat)
{
  wsc_cplx_t w = wsc_carrier_phasor(phase);
  int64_t re = wsc_rnd((int64_t)x.re * w.re + (int64_t)x.im * w.im, 11);
  int64_t im = wsc_rnd((int64_t)x.im * w.re - (int64_t)x.re * w.im, 11);
  wsc_cplx_t z;

  z.re = (int)wsc_sat(re, 12);
  z.im = (int)wsc_sat(im, 12);
  if (z.re != re || z.im != im) {
    *sat = 1;
  }
  return z;
}

/* Decides every group of the block held A clocks ago (slots[A]) */
static void decide_block(wsc_carrier_t *s, z_record_t *zr)
{
  const slot_record_t *own = &s->slots[s->lookahead];
  int half = own->half;
  int g;
  int i;
  int p;
  int k;

  zr->valid = 1;
  zr->tag   = own->tag;
  for (g = 0; g < s->groups; g++) {
    int32_t window[WSC_BPS_PHASES];
    int estimate = 0;
    int d;
    int phase;
    int h;

    /* Group itself and its past */
    for (i = 0; i < WSC_BPS_PHASES; i++) {
      window[i] = own->group_sum[g][i];
      for (h = 0; h < half; h++) {
        window[i] += s->past[h][i];
      }
    }

    /* Look-ahead: rest of the own block, then the next A clocks up to the
     * first clock without a valid block */
    {
      int taken = 0;
      int clk;
      int gg;
      for (gg = g + 1; gg < s->groups && taken < half; gg++, taken++) {
        for (i = 0; i < WSC_BPS_PHASES; i++) {
          window[i] += own->group_sum[gg][i];
        }
      }
      for (clk = s->lookahead - 1; clk >= 0 && taken < half; clk--) {
        const slot_record_t *next = &s->slots[clk];
        if (!next->valid) {
          break;
        }
        for (gg = 0; gg < s->groups && taken < half; gg++, taken++) {
          for (i = 0; i < WSC_BPS_PHASES; i++) {
            window[i] += next->group_sum[gg][i];
          }
        }
      }
    }

    /* Decision */
    for (i = 1; i < WSC_BPS_PHASES; i++) {
      if (window[i] < window[estimate]) {
        estimate = i;
      }
    }

    /* Unwrapping */
    d = estimate - s->prev_estimate;
    if (d > 16) {
      s->quadrant = (s->quadrant + 3) & 3;
    } else if (d < -16) {
      s->quadrant = (s->quadrant + 1) & 3;
    }
    s->prev_estimate = estimate;
    phase = (estimate - 16 + 32 * s->quadrant) & 127;
    zr->phase = phase;

    /* Rotation */
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (k = g * WSC_BPS_GROUP; k < (g + 1) * WSC_BPS_GROUP; k++) {
        zr->z[p][k] = carrier_rotate(own->x[p][k], phase, &zr->sat);
      }
    }

    /* Past side of the later groups */
    memmove(&s->past[1][0], &s->past[0][0], sizeof(s->past[0]) * (WSC_BPS_HALF_MAX - 1));
    memcpy(&s->past[0][0], &own->group_sum[g][0], sizeof(s->past[0]));
  }
}

/* =============================================================================
 * Clock
 * ============================================================================= */

void wsc_carrier_held(const wsc_carrier_t *stage, wsc_carrier_out_t *out)
{
  const z_record_t *zh = &stage->z_line[Z_DEPTH - 1];
  const short_record_t *sh = &stage->short_line[WSC_SHORT_LAT - 1];

  memset(out, 0, sizeof(*out));
  if (zh->valid) {
    out->z_valid = 1;
    memcpy(out->z, zh->z, sizeof(out->z));
    out->z_tag = zh->tag;
    out->zsat  = zh->sat;
    out->phase = zh->phase;
  }
  if (sh->valid) {
    out->short_valid = 1;
    out->short_phase = sh->phase;
    memcpy(out->short_dec, sh->dec, sizeof(out->short_dec));
  }
}

void wsc_carrier_step(wsc_carrier_t *stage, const wsc_carrier_in_t *in, wsc_carrier_out_t *out)
{
  wsc_carrier_t *s = stage;
  slot_record_t fresh;
  short_record_t shrt;
  z_record_t zr;

  if (!in->rst_n) {
    carrier_reset(s);
    memset(out, 0, sizeof(*out));
    return;
  }

  wsc_carrier_held(s, out);

  /* Block at the butterfly output now */
  memset(&fresh, 0, sizeof(fresh));
  memset(&shrt, 0, sizeof(shrt));
  if (in->x_valid) {
    fresh.valid = 1;
    memcpy(fresh.x, in->x, sizeof(fresh.x));
    fresh.tag  = in->x_tag;
    fresh.half = in->bps_half > WSC_BPS_HALF_MAX ? WSC_BPS_HALF_MAX : in->bps_half;
    block_metrics(s, in, &fresh, &shrt);
  }
  memmove(&s->slots[1], &s->slots[0], sizeof(slot_record_t) * (size_t)s->lookahead);
  s->slots[0] = fresh;

  /* Block whose look-ahead is complete */
  memset(&zr, 0, sizeof(zr));
  if (s->slots[s->lookahead].valid) {
    decide_block(s, &zr);
  }

  memmove(&s->z_line[1], &s->z_line[0], sizeof(z_record_t) * (Z_DEPTH - 1));
  s->z_line[0] = zr;
  memmove(&s->short_line[1], &s->short_line[0], sizeof(short_record_t) * (WSC_SHORT_LAT - 1));
  s->short_line[0] = shrt;

  if (in->clear) {
    carrier_reset(s);
  }
}

/* =============================================================================
 * wsc_model_dd.c: decision-directed error unit stage model
 * ============================================================================= */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "wsc_model_dd.h"
#include "wsc_model_arith.h"

#define PI 3.141592653589793

typedef struct {
  int        valid;
  int        format[WSC_NUM_SELECTED];
  int        epoch;
  wsc_cplx_t x[WSC_NUM_POL][WSC_NUM_SELECTED];
} sel_record_t;

typedef struct {
  int        valid;
  int        epoch;
  wsc_cplx_t e[WSC_NUM_POL][WSC_NUM_SELECTED];
} err_record_t;

struct wsc_dd {
  int          symbols;
  /* Selected symbols, entry j held at clock 1 + j */
  sel_record_t sel_line[WSC_DD_SHORT_CLK];
  /* Errors, entry j held at clock 7 + j */
  err_record_t err_line[WSC_DD_ERR_CLK - WSC_DD_SHORT_CLK];
};

/* =============================================================================
 * Tables
 * ============================================================================= */

static int dc_tab[3][8][WSC_BPS_PHASES];
static int ds_tab[3][8][WSC_BPS_PHASES];
static int tables_built;

static void build_tables(void)
{
  static const int levels[3] = {2, 4, 8};
  static const double energy[3] = {2.0, 10.0, 42.0};
  int f;
  int n;
  int i;

  if (tables_built) {
    return;
  }
  for (f = 0; f < 3; f++) {
    for (n = 0; n < levels[f]; n++) {
      double a = 128.0 * (2 * n - levels[f] + 1) / sqrt(energy[f]);
      for (i = 0; i < WSC_BPS_PHASES; i++) {
        double phi = (i - 16) * PI / 64.0;
        dc_tab[f][n][i] = (int)round(a * cos(phi));
        ds_tab[f][n][i] = (int)round(a * sin(phi));
      }
    }
  }
  tables_built = 1;
}

static int format_of(int format)
{
  return (format < 0 || format > 2) ? WSC_FMT_QAM64 : format;
}

wsc_cplx_t wsc_dd_decision(int format, int level, int phase)
{
  wsc_cplx_t v;

  build_tables();
  v.re = dc_tab[format_of(format)][level & 7][phase & 31];
  v.im = ds_tab[format_of(format)][level & 7][phase & 31];
  return v;
}

wsc_cplx_t wsc_dd_symbol(int format, int n_re, int n_im, int phase, wsc_cplx_t x)
{
  wsc_cplx_t a = wsc_dd_decision(format, n_re, phase);
  wsc_cplx_t b = wsc_dd_decision(format, n_im, phase);
  int64_t cr = (int64_t)a.re - b.im;
  int64_t ci = (int64_t)a.im + b.re;
  wsc_cplx_t e;

  e.re = (int)wsc_sat(cr - x.re, 12);
  e.im = (int)wsc_sat(ci - x.im, 12);
  return e;
}

/* =============================================================================
 * Clock
 * ============================================================================= */

wsc_dd_t *wsc_dd_new(int symbols)
{
  wsc_dd_t *s;

  if (symbols != 16 && symbols != 4) {
    return NULL;
  }
  s = (wsc_dd_t *)calloc(1, sizeof(*s));
  if (s != NULL) {
    s->symbols = symbols;
    build_tables();
  }
  return s;
}

void wsc_dd_free(wsc_dd_t *stage)
{
  free(stage);
}

void wsc_dd_held(const wsc_dd_t *s, wsc_dd_out_t *out)
{
  const err_record_t *due = &s->err_line[WSC_DD_ERR_CLK - WSC_DD_SHORT_CLK - 1];

  memset(out, 0, sizeof(*out));
  if (due->valid) {
    out->dd_valid = 1;
    out->dd_epoch = due->epoch;
    memcpy(out->dd_err, due->e, sizeof(out->dd_err));
  }
}

void wsc_dd_step(wsc_dd_t *stage, const wsc_dd_in_t *in, wsc_dd_out_t *out)
{
  wsc_dd_t *s = stage;
  const sel_record_t *sel = &s->sel_line[WSC_DD_SHORT_CLK - 1];
  sel_record_t fresh;
  err_record_t err;
  int p;
  int i;

  if (!in->rst_n) {
    memset(s->sel_line, 0, sizeof(s->sel_line));
    memset(s->err_line, 0, sizeof(s->err_line));
    wsc_dd_held(s, out);
    return;
  }
  wsc_dd_held(s, out);

  /* Errors of the block at clock 6, with the short estimate of this clock */
  memset(&err, 0, sizeof(err));
  if (sel->valid) {
    int phase = in->short_phase & 31;
    err.valid = 1;
    err.epoch = sel->epoch;
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (i = 0; i < WSC_NUM_SELECTED; i++) {
        int dec = in->short_dec[phase][p][i];
        err.e[p][i] = wsc_dd_symbol(sel->format[i], dec & 7, (dec >> 3) & 7, phase, sel->x[p][i]);
      }
    }
  }

  /* Selected symbols of the block at clock 0 */
  memset(&fresh, 0, sizeof(fresh));
  if (in->x_valid) {
    fresh.valid  = 1;
    fresh.epoch  = in->x_tag.epoch & (WSC_EPOCH_MODULO - 1);
    for (i = 0; i < WSC_NUM_SELECTED; i++) {
      fresh.format[i] = wsc_symbol_format(&in->x_tag, in->sel_slot[i] % s->symbols) & 3;
    }
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (i = 0; i < WSC_NUM_SELECTED; i++) {
        fresh.x[p][i] = in->x[p][in->sel_slot[i] % s->symbols];
      }
    }
  }

  memmove(&s->err_line[1], &s->err_line[0],
          sizeof(err_record_t) * (WSC_DD_ERR_CLK - WSC_DD_SHORT_CLK - 1));
  s->err_line[0] = err;
  memmove(&s->sel_line[1], &s->sel_line[0], sizeof(sel_record_t) * (WSC_DD_SHORT_CLK - 1));
  s->sel_line[0] = fresh;

  if (in->clear) {
    memset(s->sel_line, 0, sizeof(s->sel_line));
    memset(s->err_line, 0, sizeof(s->err_line));
  }
}

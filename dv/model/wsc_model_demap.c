/* =============================================================================
 * wsc_model_demap.c: max-log demapper model
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model_arith.h"
#include "wsc_model_units.h"

#define OUT_DEPTH WSC_DEMAP_LAT

typedef struct {
  int valid;
  int hard[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  int llr[WSC_NUM_POL][WSC_MAX_SYMBOLS][6];
  int frame_start;
  int format[WSC_MAX_SYMBOLS];
} out_record_t;

struct wsc_demap {
  int          symbols;
  out_record_t line[OUT_DEPTH];
};

/* =============================================================================
 * Labels
 * ============================================================================= */

static const int dim_bits[3]   = {1, 2, 3};
static const int dim_levels[3] = {2, 4, 8};
static const int level_unit[3] = {91, 40, 20};

/* Label of level index j (0 at the most negative level), bit b */
static int label_bit(int format, int j, int b)
{
  static const int qam16[4] = {0x1, 0x3, 0x2, 0x0};
  static const int qam64[8] = {0x1, 0x5, 0x7, 0x3, 0x2, 0x6, 0x4, 0x0};

  if (format == WSC_FMT_QPSK) {
    return j == 0;
  }
  if (format == WSC_FMT_QAM16) {
    return (qam16[j] >> b) & 1;
  }
  return (qam64[j] >> b) & 1;
}

int wsc_demap_metrics(int format, int y, int *lambda)
{
  int f = (format < 0 || format > 2) ? WSC_FMT_QAM64 : format;
  int b;
  int j;

  for (b = 0; b < dim_bits[f]; b++) {
    int64_t best[2] = {-1, -1};
    for (j = 0; j < dim_levels[f]; j++) {
      int64_t level = (int64_t)(2 * j - (dim_levels[f] - 1)) * level_unit[f];
      int64_t d     = ((int64_t)y - level) * ((int64_t)y - level);
      int bit       = label_bit(f, j, b);
      if (best[bit] < 0 || d < best[bit]) {
        best[bit] = d;
      }
    }
    lambda[b] = (int)((best[1] - best[0]) / (4 * level_unit[f]));
  }
  return dim_bits[f];
}

int wsc_demap_llr(int lambda, int scale)
{
  return (int)wsc_sat(wsc_rnd((int64_t)lambda * scale, 8), 5);
}

/* =============================================================================
 * State
 * ============================================================================= */

wsc_demap_t *wsc_demap_new(int symbols)
{
  wsc_demap_t *s = (wsc_demap_t *)calloc(1, sizeof(wsc_demap_t));

  if (s != NULL) {
    s->symbols = symbols;
  }
  return s;
}

void wsc_demap_free(wsc_demap_t *unit)
{
  free(unit);
}

/* =============================================================================
 * Clock
 * ============================================================================= */

static void demap_block(const wsc_demap_t *s, const wsc_demap_in_t *in, out_record_t *rec)
{
  int p;
  int k;
  int d;
  int b;

  rec->valid       = 1;
  rec->frame_start = in->z_tag.frame_start;
  for (k = 0; k < s->symbols; k++) {
    rec->format[k] = wsc_symbol_format(&in->z_tag, k);
  }
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (k = 0; k < s->symbols; k++) {
      int format = rec->format[k];
      int hard   = 0;
      for (d = 0; d < 2; d++) {
        int lambda[3];
        int y    = d == 0 ? in->z[p][k].re : in->z[p][k].im;
        int bits = wsc_demap_metrics(format, y, lambda);
        for (b = 0; b < bits; b++) {
          int lane = d * bits + b;
          rec->llr[p][k][lane] = wsc_demap_llr(lambda[b], in->llr_scale[p]);
          if (lambda[b] < 0) {
            hard |= 1 << lane;
          }
        }
      }
      rec->hard[p][k] = hard;
    }
  }
}

void wsc_demap_held(const wsc_demap_t *unit, wsc_demap_out_t *out)
{
  const out_record_t *held = &unit->line[OUT_DEPTH - 1];

  memset(out, 0, sizeof(*out));
  if (held->valid) {
    out->out_valid   = 1;
    memcpy(out->hard, held->hard, sizeof(out->hard));
    memcpy(out->llr, held->llr, sizeof(out->llr));
    out->frame_start = held->frame_start;
    memcpy(out->format, held->format, sizeof(out->format));
  }
}

void wsc_demap_step(wsc_demap_t *unit, const wsc_demap_in_t *in, wsc_demap_out_t *out)
{
  wsc_demap_t *s = unit;
  out_record_t fresh;

  memset(out, 0, sizeof(*out));
  if (!in->rst_n) {
    memset(s->line, 0, sizeof(s->line));
    return;
  }

  wsc_demap_held(s, out);

  /* Block in the carrier output register */
  memset(&fresh, 0, sizeof(fresh));
  if (in->z_valid) {
    demap_block(s, in, &fresh);
  }
  memmove(&s->line[1], &s->line[0], sizeof(out_record_t) * (OUT_DEPTH - 1));
  s->line[0] = fresh;

  if (in->clear) {
    memset(s->line, 0, sizeof(s->line));
  }
}

/* =============================================================================
 * wsc_model_tables.c: constant tables of the slice
 * ============================================================================= */

#include <math.h>

#include "wsc_model_adapt.h"
#include "wsc_model_arith.h"
#include "wsc_model_carrier.h"

#define WSC_PI 3.14159265358979323846

/* =============================================================================
 * Table storage
 * ============================================================================= */

static int tables_ready;

static int ingress_cos[1024];
static int ingress_sin[1024];
static int rotation_cos[1024];
static int rotation_sin[1024];
static int bps_cos[WSC_BPS_PHASES];
static int bps_sin[WSC_BPS_PHASES];
static int carrier_cos[128];
static int carrier_sin[128];
static int bps_dist[3][255];
static int bps_index[3][255];

/* Level count per dimension and divisor of the level spacing */
static const int bps_levels[3]  = {2, 4, 8};
static const double bps_norm[3] = {2.0, 10.0, 42.0};

/* round(): half away from zero */
static int round_away(double v)
{
  return (int)(v < 0.0 ? -floor(-v + 0.5) : floor(v + 0.5));
}

static double bps_level(int format, int index)
{
  int n = 2 * index - (bps_levels[format] - 1);

  return 16.0 * (double)n / sqrt(bps_norm[format]);
}

static void tables_build(void)
{
  int i;
  int f;

  if (tables_ready) {
    return;
  }

  /* Ingress and rotation phasors */
  for (i = 0; i < 1024; i++) {
    double a = 2.0 * WSC_PI * (double)i / 1024.0;
    ingress_cos[i]  = round_away(2047.0 * cos(a));
    ingress_sin[i]  = round_away(2047.0 * sin(a));
    rotation_cos[i] = round_away(32767.0 * cos(a));
    rotation_sin[i] = round_away(32767.0 * sin(a));
  }

  /* Test phases */
  for (i = 0; i < WSC_BPS_PHASES; i++) {
    double a = (double)(i - 16) * WSC_PI / 64.0;
    bps_cos[i] = round_away(64.0 * cos(a));
    bps_sin[i] = round_away(64.0 * sin(a));
  }

  /* Carrier phasors */
  for (i = 0; i < 128; i++) {
    double a = (double)i * WSC_PI / 64.0;
    carrier_cos[i] = round_away(2047.0 * cos(a));
    carrier_sin[i] = round_away(2047.0 * sin(a));
  }

  /* Distance and nearest level per format. The only exact tie is y = 0,
   * which takes the non-negative level. */
  for (f = 0; f < 3; f++) {
    for (i = 0; i < 255; i++) {
      double y    = (double)(i - 127);
      int best    = 0;
      double dist = fabs(y - bps_level(f, 0));
      int j;
      for (j = 1; j < bps_levels[f]; j++) {
        double d = fabs(y - bps_level(f, j));
        if (d <= dist) {
          dist = d;
          best = j;
        }
      }
      bps_index[f][i] = best;
      bps_dist[f][i]  = round_away(dist * dist);
      if (bps_dist[f][i] > 255) {
        bps_dist[f][i] = 255;
      }
    }
  }

  tables_ready = 1;
}

/* =============================================================================
 * Lookups
 * ============================================================================= */

int wsc_tab_cos(int index)
{
  tables_build();
  return ingress_cos[index & 1023];
}

int wsc_tab_sin(int index)
{
  tables_build();
  return ingress_sin[index & 1023];
}

int wsc_log2(int value)
{
  int k = 0;

  while ((1 << k) < value) {
    k++;
  }
  return k;
}

wsc_cplx_t wsc_rotation_phasor(int angle)
{
  wsc_cplx_t v;

  tables_build();
  v.re = rotation_cos[angle & 1023];
  v.im = rotation_sin[angle & 1023];
  return v;
}

wsc_cplx_t wsc_bps_phasor(int phase)
{
  wsc_cplx_t v;

  tables_build();
  v.re = bps_cos[phase & (WSC_BPS_PHASES - 1)];
  v.im = bps_sin[phase & (WSC_BPS_PHASES - 1)];
  return v;
}

wsc_cplx_t wsc_carrier_phasor(int phase)
{
  wsc_cplx_t v;

  tables_build();
  v.re = carrier_cos[phase & 127];
  v.im = carrier_sin[phase & 127];
  return v;
}

static int format_clamp(int format)
{
  return (format < 0 || format > 2) ? WSC_FMT_QAM64 : format;
}

static int y_clamp(int y)
{
  return y < -127 ? 0 : (y > 127 ? 254 : y + 127);
}

int wsc_bps_distance(int format, int y)
{
  tables_build();
  return bps_dist[format_clamp(format)][y_clamp(y)];
}

int wsc_bps_level_index(int format, int y)
{
  tables_build();
  return bps_index[format_clamp(format)][y_clamp(y)];
}

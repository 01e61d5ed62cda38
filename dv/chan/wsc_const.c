/* =============================================================================
 * wsc_const.c: constellations, Gray labels and the pilot scheme
 * ============================================================================= */

#include "wsc_chan.h"

#include <math.h>

/* ============================================================================
 * Gray labels per dimension
 * ============================================================================ */

/* Code of each level from the most negative up, bit 0 the sign */
static const int dim_code_qpsk[2]  = {1, 0};
static const int dim_code_qam16[4] = {1 | 0 << 1, 1 | 1 << 1, 0 | 1 << 1, 0 | 0 << 1};
static const int dim_code_qam64[8] = {
  1 | 0 << 1 | 0 << 2, 1 | 0 << 1 | 1 << 2, 1 | 1 << 1 | 1 << 2, 1 | 1 << 1 | 0 << 2,
  0 | 1 << 1 | 0 << 2, 0 | 1 << 1 | 1 << 2, 0 | 0 << 1 | 1 << 2, 0 | 0 << 1 | 0 << 2};

static int levels_per_dim(int format) {
  return format == WSC_FMT_QPSK ? 2 : format == WSC_FMT_QAM16 ? 4 : 8;
}

static int bits_per_dim(int format) {
  return format == WSC_FMT_QPSK ? 1 : format == WSC_FMT_QAM16 ? 2 : 3;
}

static const int *dim_codes(int format) {
  return format == WSC_FMT_QPSK ? dim_code_qpsk
         : format == WSC_FMT_QAM16 ? dim_code_qam16 : dim_code_qam64;
}

static double unit_step(int format) {
  return format == WSC_FMT_QPSK ? 1.0 / sqrt(2.0)
         : format == WSC_FMT_QAM16 ? 1.0 / sqrt(10.0) : 1.0 / sqrt(42.0);
}

static int level_of_code(int format, int code) {
  const int *codes = dim_codes(format);
  int        n;
  for (n = 0; n < levels_per_dim(format); n++) {
    if (codes[n] == code) {
      return n;
    }
  }
  return 0;
}

static int nearest_level(int format, double y) {
  int    count = levels_per_dim(format);
  double v     = y / unit_step(format);
  int    n     = (int)floor((v + (double)(count - 1)) / 2.0 + 0.5);
  if (n < 0) {
    n = 0;
  }
  if (n > count - 1) {
    n = count - 1;
  }
  return n;
}

static double level_value(int format, int n) {
  return (double)(2 * n - (levels_per_dim(format) - 1)) * unit_step(format);
}

int wsc_bits_per_symbol(int format) {
  return 2 * bits_per_dim(format);
}

int wsc_label_mask(int format) {
  return (1 << wsc_bits_per_symbol(format)) - 1;
}

void wsc_map_label(int format, int label, double *re, double *im) {
  int bits = bits_per_dim(format);
  int mask = (1 << bits) - 1;
  *re      = level_value(format, level_of_code(format, label & mask));
  *im      = level_value(format, level_of_code(format, (label >> bits) & mask));
}

int wsc_demap_hard(int format, double re, double im) {
  const int *codes = dim_codes(format);
  return codes[nearest_level(format, re)] |
         codes[nearest_level(format, im)] << bits_per_dim(format);
}

int wsc_rotate_label(int format, int label, int quarter_turns) {
  double re;
  double im;
  double t;
  int    k;
  wsc_map_label(format, label, &re, &im);
  for (k = 0; k < (quarter_turns & 3); k++) {
    t  = re;
    re = -im;
    im = t;
  }
  return wsc_demap_hard(format, re, im);
}

int wsc_point_quadrant(double re, double im) {
  if (re >= 0.0) {
    return im >= 0.0 ? 0 : 3;
  }
  return im >= 0.0 ? 1 : 2;
}

int wsc_corner_label(int format, int quadrant) {
  double edge = level_value(format, levels_per_dim(format) - 1);
  double re   = (quadrant == 0 || quadrant == 3) ? edge : -edge;
  double im   = (quadrant == 0 || quadrant == 1) ? edge : -edge;
  return wsc_demap_hard(format, re, im);
}

/* ============================================================================
 * Pilot quadrant sequences
 * ============================================================================ */

/* Two bits per pilot from a PRBS9 (x^9 + x^5 + 1), a different start state
 * per polarization. */
static int fixed_quadrant(int pol, int pilot) {
  unsigned state = pol == 0 ? 0x1FFu : 0x0B5u;
  int      value = 0;
  int      k;
  int      b;
  for (k = 0; k <= pilot; k++) {
    value = 0;
    for (b = 0; b < 2; b++) {
      unsigned bit = ((state >> 8) ^ (state >> 4)) & 1u;
      state        = ((state << 1) | bit) & 0x1FFu;
      value        = (value << 1) | (int)bit;
    }
  }
  return value;
}

int wsc_pilot_quadrant(int pol, int pilot, unsigned frame_number) {
  int quadrant;
  int k;
  if (pilot < WSC_SYNC_PILOTS || pilot >= WSC_SYNC_PILOTS + WSC_NUMBER_PILOTS) {
    return fixed_quadrant(pol, pilot);
  }
  quadrant = fixed_quadrant(pol, WSC_SYNC_PILOTS - 1);
  for (k = WSC_SYNC_PILOTS; k <= pilot; k++) {
    int bit  = (int)((frame_number >> (2 * (k - WSC_SYNC_PILOTS) + pol)) & 1u);
    quadrant = (quadrant + 2 * bit) & 3;
  }
  return quadrant;
}

int wsc_frame_decode(const int *quad_x, const int *quad_y, unsigned *frame_number,
                     int *rotation_x, int *rotation_y) {
  const int *quads[2];
  int        rotation[2];
  unsigned   number = 0;
  int        pol;
  int        k;
  quads[0] = quad_x;
  quads[1] = quad_y;
  for (pol = 0; pol < 2; pol++) {
    rotation[pol] = (quads[pol][0] - fixed_quadrant(pol, 0)) & 3;
    for (k = 1; k < WSC_SYNC_PILOTS; k++) {
      if (((quads[pol][k] - fixed_quadrant(pol, k)) & 3) != rotation[pol]) {
        return -1;
      }
    }
    for (k = WSC_SYNC_PILOTS; k < WSC_SYNC_PILOTS + WSC_NUMBER_PILOTS; k++) {
      int step = (quads[pol][k] - quads[pol][k - 1]) & 3;
      if (step == 1 || step == 3) {
        return -1;
      }
      if (step == 2) {
        number |= 1u << (2 * (k - WSC_SYNC_PILOTS) + pol);
      }
    }
  }
  *frame_number = number;
  *rotation_x   = rotation[0];
  *rotation_y   = rotation[1];
  return 0;
}

/* =============================================================================
 * wsc_chan.c: transmitter, channel and upstream of the channel emulator
 * ============================================================================= */

#include "wsc_chan_core.h"

#include <math.h>
#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PI 3.14159265358979323846

enum { STREAM_DATA = 1, STREAM_NOISE, STREAM_PHASE, STREAM_MATRIX, STREAM_GAP };

/* ============================================================================
 * Settings table
 * ============================================================================ */

typedef struct {
  const char *name;
  size_t      offset;
  int         is_int;
  int         at_start;
  double      low;
  double      high;
} setting_t;

#define SET_INT(field, low, high, start) \
  { #field, offsetof(chan_settings_t, field), 1, start, low, high }
#define SET_REAL(field, low, high, start) \
  { #field, offsetof(chan_settings_t, field), 0, start, low, high }

static const setting_t settings[] = {
  SET_INT(format, 0, 2, 1),
  SET_INT(switch_frame, -1, 65535, 1),
  SET_INT(switch_format, 0, 2, 1),
  SET_INT(switch_every, 1, 32768, 1),
  SET_INT(switch_format_2, -1, 2, 1),
  SET_INT(switch_format_3, -1, 2, 1),
  SET_INT(switch_format_4, -1, 2, 1),
  SET_INT(switch_format_5, -1, 2, 1),
  SET_INT(switch_format_6, -1, 2, 1),
  SET_INT(switch_repeat, 0, 1, 1),
  SET_INT(first_frame, 0, 65535, 1),
  SET_INT(pilots, 0, 1, 1),
  SET_REAL(snr_db, -20.0, 1000.0, 0),
  SET_INT(jones, 0, 5, 0),
  SET_REAL(jones_00_re, -4.0, 4.0, 0),
  SET_REAL(jones_00_im, -4.0, 4.0, 0),
  SET_REAL(jones_01_re, -4.0, 4.0, 0),
  SET_REAL(jones_01_im, -4.0, 4.0, 0),
  SET_REAL(jones_10_re, -4.0, 4.0, 0),
  SET_REAL(jones_10_im, -4.0, 4.0, 0),
  SET_REAL(jones_11_re, -4.0, 4.0, 0),
  SET_REAL(jones_11_im, -4.0, 4.0, 0),
  SET_REAL(pdl_db, 0.0, 20.0, 0),
  SET_REAL(pdl_axis_deg, -90.0, 90.0, 0),
  SET_REAL(dgd, -4.0, 4.0, 0),
  SET_REAL(linewidth, 0.0, 0.1, 0),
  SET_REAL(freq_offset_hz, -200e6, 200e6, 0),
  SET_REAL(rotation_rad_s, -1e9, 1e9, 0),
  SET_REAL(rolloff, 0.01, 1.0, 0),
  SET_INT(span, 4, CHAN_SPAN_MAX, 0),
  SET_REAL(rms, 0.0, 1000.0, 0),
  SET_REAL(gain_db, -60.0, 40.0, 0),
  SET_INT(mute, 0, 1, 0),
  SET_INT(gap_mode, 0, 4, 0),
  SET_INT(gap_period, 1, 1000000, 0),
  SET_INT(gap_length, 1, 1000000, 0),
  SET_REAL(gap_prob, 0.0, 0.99, 0),
  SET_INT(align_after, 0, 2000000000, 0),
  SET_INT(align_window, 64, CHAN_WINDOW_MAX, 0),
  SET_REAL(align_max_ser, 0.0, 1.0, 0),
  SET_INT(delay_min, -256, 256, 0),
  SET_INT(delay_max, -256, 256, 0),
  SET_INT(count_after, 0, 2000000000, 0),
  SET_INT(count_pilots, 0, 1, 0),
  SET_INT(track_quadrant, 0, 1, 0),
};

#define NUM_SETTINGS ((int)(sizeof(settings) / sizeof(settings[0])))

void chan_fail(const char *what, const char *key) {
  fprintf(stderr, "wsc_chan: %s '%s'\n", what, key ? key : "(null)");
  exit(1);
}

/* ============================================================================
 * Pulses
 * ============================================================================ */

static double sinc(double x) {
  return fabs(x) < 1e-12 ? 1.0 : sin(PI * x) / (PI * x);
}

static double raised_cosine(double t, double beta) {
  double x = 2.0 * beta * t;
  if (fabs(fabs(x) - 1.0) < 1e-9) {
    return PI / 4.0 * sinc(1.0 / (2.0 * beta));
  }
  return sinc(t) * cos(PI * beta * t) / (1.0 - x * x);
}

static double root_raised_cosine(double t, double beta) {
  double x = 4.0 * beta * t;
  if (fabs(t) < 1e-12) {
    return 1.0 - beta + 4.0 * beta / PI;
  }
  if (fabs(fabs(x) - 1.0) < 1e-9) {
    return beta / sqrt(2.0) *
           ((1.0 + 2.0 / PI) * sin(PI / (4.0 * beta)) + (1.0 - 2.0 / PI) * cos(PI / (4.0 * beta)));
  }
  return (sin(PI * t * (1.0 - beta)) + x * cos(PI * t * (1.0 + beta))) /
         (PI * t * (1.0 - x * x));
}

/* ============================================================================
 * Derived channel state
 * ============================================================================ */

static void draw_unitary(wsc_prng_t *prng, double *draw) {
  int k;
  for (k = 0; k < 4; k++) {
    draw[k] = wsc_prng_gauss(prng);
  }
  draw[4] = 2.0 * PI * wsc_prng_uniform(prng);
}

static void unitary_from_draw(const double *draw, double u_re[2][2], double u_im[2][2]) {
  double norm = sqrt(draw[0] * draw[0] + draw[1] * draw[1] + draw[2] * draw[2] + draw[3] * draw[3]);
  double a_re = draw[0] / norm;
  double a_im = draw[1] / norm;
  double b_re = draw[2] / norm;
  double b_im = draw[3] / norm;
  double c    = cos(draw[4]);
  double s    = sin(draw[4]);
  double m_re[2][2];
  double m_im[2][2];
  int    i;
  int    j;

  /* [[a, -conj(b)], [b, conj(a)]] times exp(j*psi) */
  m_re[0][0] = a_re;
  m_im[0][0] = a_im;
  m_re[0][1] = -b_re;
  m_im[0][1] = b_im;
  m_re[1][0] = b_re;
  m_im[1][0] = b_im;
  m_re[1][1] = a_re;
  m_im[1][1] = -a_im;
  for (i = 0; i < 2; i++) {
    for (j = 0; j < 2; j++) {
      u_re[i][j] = m_re[i][j] * c - m_im[i][j] * s;
      u_im[i][j] = m_re[i][j] * s + m_im[i][j] * c;
    }
  }
}

static void build_jones(wsc_chan_t *ch) {
  double first_re[2][2];
  double first_im[2][2];
  double second_re[2][2];
  double second_im[2][2];
  double power = 0.0;
  double norm;
  int    i;
  int    j;
  int    k;

  if (ch->set.jones == 0) {
    memset(ch->jones_re, 0, sizeof(ch->jones_re));
    memset(ch->jones_im, 0, sizeof(ch->jones_im));
    ch->jones_re[0][0] = 1.0;
    ch->jones_re[1][1] = 1.0;
  } else if (ch->set.jones == 1) {
    double loss = pow(10.0, -ch->set.pdl_db / 20.0);
    unitary_from_draw(ch->unitary_draw[0], first_re, first_im);
    unitary_from_draw(ch->unitary_draw[1], second_re, second_im);
    for (i = 0; i < 2; i++) {
      for (j = 0; j < 2; j++) {
        double sum_re = 0.0;
        double sum_im = 0.0;
        for (k = 0; k < 2; k++) {
          double g = k == 0 ? 1.0 : loss;
          sum_re += g * (second_re[i][k] * first_re[k][j] - second_im[i][k] * first_im[k][j]);
          sum_im += g * (second_re[i][k] * first_im[k][j] + second_im[i][k] * first_re[k][j]);
        }
        ch->jones_re[i][j] = sum_re;
        ch->jones_im[i][j] = sum_im;
      }
    }
  } else if (ch->set.jones == 3) {
    /* Lossless axis at pdl_axis_deg from X towards Y and the loss at right
     * angles to it (along Y at 0), with no rotation */
    double loss  = pow(10.0, -ch->set.pdl_db / 20.0);
    double angle = ch->set.pdl_axis_deg * PI / 180.0;
    double c     = cos(angle);
    double s     = sin(angle);
    memset(ch->jones_im, 0, sizeof(ch->jones_im));
    ch->jones_re[0][0] = c * c + loss * s * s;
    ch->jones_re[0][1] = (1.0 - loss) * c * s;
    ch->jones_re[1][0] = (1.0 - loss) * c * s;
    ch->jones_re[1][1] = s * s + loss * c * c;
  } else if (ch->set.jones == 4) {
    /* Rotation by pdl_axis_deg, no loss */
    double angle = ch->set.pdl_axis_deg * PI / 180.0;
    memset(ch->jones_im, 0, sizeof(ch->jones_im));
    ch->jones_re[0][0] = cos(angle);
    ch->jones_re[0][1] = -sin(angle);
    ch->jones_re[1][0] = sin(angle);
    ch->jones_re[1][1] = cos(angle);
  } else if (ch->set.jones == 5) {
    ch->jones_re[0][0] = ch->set.jones_00_re;
    ch->jones_im[0][0] = ch->set.jones_00_im;
    ch->jones_re[0][1] = ch->set.jones_01_re;
    ch->jones_im[0][1] = ch->set.jones_01_im;
    ch->jones_re[1][0] = ch->set.jones_10_re;
    ch->jones_im[1][0] = ch->set.jones_10_im;
    ch->jones_re[1][1] = ch->set.jones_11_re;
    ch->jones_im[1][1] = ch->set.jones_11_im;
  } else {
    /* Example matrix (33), "Electronic Polarization Control Algorithms for
     * Coherent Optical Transmission", section IV.A */
    ch->jones_re[0][0] = 0.9808;
    ch->jones_im[0][0] = 0.1951;
    ch->jones_re[0][1] = 0.4619;
    ch->jones_im[0][1] = -0.1913;
    ch->jones_re[1][0] = -0.2079;
    ch->jones_im[1][0] = -0.1389;
    ch->jones_re[1][1] = 0.7846;
    ch->jones_im[1][1] = -0.1561;
  }

  /* unit mean power gain */
  for (i = 0; i < 2; i++) {
    for (j = 0; j < 2; j++) {
      power += ch->jones_re[i][j] * ch->jones_re[i][j] + ch->jones_im[i][j] * ch->jones_im[i][j];
    }
  }
  if (power == 0.0) {
    chan_fail("zero Jones matrix at key", "jones");
  }
  norm = sqrt(2.0 / power);
  for (i = 0; i < 2; i++) {
    for (j = 0; j < 2; j++) {
      ch->jones_re[i][j] *= norm;
      ch->jones_im[i][j] *= norm;
    }
  }
}

static void build_filters(wsc_chan_t *ch) {
  int    span = ch->set.span;
  double beta = ch->set.rolloff;
  double sum  = 0.0;
  int    pol;
  int    phase;
  int    j;

  for (pol = 0; pol < 2; pol++) {
    double delay = pol == 0 ? ch->set.dgd / 2.0 : -ch->set.dgd / 2.0;
    for (phase = 0; phase < 2; phase++) {
      for (j = -span; j <= span; j++) {
        ch->pulse[pol][phase][j + span] = raised_cosine(0.5 * phase + j - delay, beta);
      }
    }
  }

  /* The noise is white noise through a root-raised-cosine receive filter,
   * so its samples one symbol apart are uncorrelated and Es/N0 at the even
   * samples is the matched-filter value. */
  ch->noise_len = 4 * span + 1;
  for (j = 0; j < ch->noise_len; j++) {
    ch->noise_taps[j] = root_raised_cosine(0.5 * (j - 2 * span), beta);
    sum += ch->noise_taps[j] * ch->noise_taps[j];
  }
  for (j = 0; j < ch->noise_len; j++) {
    ch->noise_taps[j] /= sqrt(sum);
  }
}

static void build_scale(wsc_chan_t *ch) {
  int    span  = ch->set.span;
  double power = 0.0;
  double n0    = ch->set.snr_db >= 99.0 ? 0.0 : pow(10.0, -ch->set.snr_db / 10.0);
  int    pol;
  int    phase;
  int    j;

  for (pol = 0; pol < 2; pol++) {
    for (phase = 0; phase < 2; phase++) {
      for (j = 0; j <= 2 * span; j++) {
        power += ch->pulse[pol][phase][j] * ch->pulse[pol][phase][j];
      }
    }
  }
  power /= 4.0;

  /* Pilots are corner points, above the unit mean power of the data. The
   * scale follows the first format and stays at a format switch. */
  if (ch->set.pilots) {
    double corner_re;
    double corner_im;
    int    format = ch->set.format;
    wsc_map_label(format, wsc_corner_label(format, 0), &corner_re, &corner_im);
    power *= 1.0 + (corner_re * corner_re + corner_im * corner_im - 1.0) / WSC_PILOT_SPACING;
  }
  ch->noise_sigma = sqrt(n0 / 2.0);
  ch->scale       = ch->set.rms * pow(10.0, ch->set.gain_db / 20.0) / sqrt(power + n0);
}

static void rebuild(wsc_chan_t *ch) {
  build_jones(ch);
  build_filters(ch);
  build_scale(ch);
}

/* ============================================================================
 * Life cycle and settings
 * ============================================================================ */

wsc_chan_t *chan_create(int symbols, int seed) {
  wsc_chan_t *ch;
  double      axis[3];
  double      norm;
  int         k;

  if (symbols != 16 && symbols != 4) {
    return NULL;
  }
  ch = (wsc_chan_t *)calloc(1, sizeof(*ch));
  if (ch == NULL) {
    return NULL;
  }
  ch->magic   = CHAN_MAGIC;
  ch->symbols = symbols;
  ch->seed    = seed;

  ch->set.format         = WSC_FMT_QAM16;
  ch->set.switch_frame   = -1;
  ch->set.switch_format  = WSC_FMT_QPSK;
  ch->set.switch_every   = 1;
  ch->set.switch_format_2 = -1;
  ch->set.switch_format_3 = -1;
  ch->set.switch_format_4 = -1;
  ch->set.switch_format_5 = -1;
  ch->set.switch_format_6 = -1;
  ch->set.switch_repeat   = 0;
  ch->set.first_frame    = 0;
  ch->set.pilots         = 1;
  ch->set.snr_db         = 99.0;
  ch->set.jones          = 0;
  ch->set.jones_00_re    = 1.0;
  ch->set.jones_11_re    = 1.0;
  ch->set.rolloff        = 0.1;
  ch->set.span           = 16;
  ch->set.rms            = 32.0;
  ch->set.gap_period     = 8;
  ch->set.gap_length     = 20;
  ch->set.gap_prob       = 0.1;
  ch->set.align_after    = 16384;
  ch->set.align_window   = 1024;
  ch->set.align_max_ser  = 0.3;
  ch->set.delay_min      = -4;
  ch->set.delay_max      = 12;
  ch->set.track_quadrant = 1;

  wsc_prng_seed(&ch->data_prng, (uint64_t)(int64_t)seed, STREAM_DATA);
  wsc_prng_seed(&ch->noise_prng, (uint64_t)(int64_t)seed, STREAM_NOISE);
  wsc_prng_seed(&ch->phase_prng, (uint64_t)(int64_t)seed, STREAM_PHASE);
  wsc_prng_seed(&ch->matrix_prng, (uint64_t)(int64_t)seed, STREAM_MATRIX);
  wsc_prng_seed(&ch->gap_prng, (uint64_t)(int64_t)seed, STREAM_GAP);

  /* Two unitary matrices and the rotation axis are drawn at creation, so the
   * order of configuration calls does not change them. */
  draw_unitary(&ch->matrix_prng, ch->unitary_draw[0]);
  draw_unitary(&ch->matrix_prng, ch->unitary_draw[1]);
  for (k = 0; k < 3; k++) {
    axis[k] = wsc_prng_gauss(&ch->matrix_prng);
  }
  norm = sqrt(axis[0] * axis[0] + axis[1] * axis[1] + axis[2] * axis[2]);
  for (k = 0; k < 3; k++) {
    ch->rot_axis[k] = axis[k] / norm;
  }

  rebuild(ch);
  chan_down_reset(ch);
  return ch;
}

void chan_destroy(wsc_chan_t *ch) {
  if (ch != NULL) {
    ch->magic = 0;
    free(ch);
  }
}

void chan_set(wsc_chan_t *ch, const char *key, double value) {
  int k;
  if (key == NULL) {
    chan_fail("missing key", key);
  }
  if (!strcmp(key, "realign")) {
    if (!(value >= 0.0 && value <= 2e9) || value != floor(value)) {
      chan_fail("value out of range for key", key);
    }
    ch->config_changes++;
    chan_down_realign(ch, (int)value);
    return;
  }
  for (k = 0; k < NUM_SETTINGS; k++) {
    const setting_t *s = &settings[k];
    char            *field;
    if (strcmp(s->name, key) != 0) {
      continue;
    }
    if (!(value >= s->low && value <= s->high)) {
      chan_fail("value out of range for key", key);
    }
    if (s->is_int && value != floor(value)) {
      chan_fail("non-integer value for key", key);
    }
    if (s->at_start && ch->started) {
      chan_fail("key only legal before the first block", key);
    }
    field = (char *)&ch->set + s->offset;
    if (s->is_int) {
      *(int *)field = (int)value;
    } else {
      *(double *)field = value;
    }
    if (ch->set.delay_min > ch->set.delay_max) {
      chan_fail("delay_min above delay_max at key", key);
    }
    ch->config_changes++;
    rebuild(ch);
    return;
  }
  chan_fail("unknown key", key);
}

/* ============================================================================
 * Transmitter
 * ============================================================================ */

static void tx_symbol(wsc_chan_t *ch) {
  long long index    = ch->sym_count;
  long long frame    = index / WSC_FRAME_SYMBOLS;
  int       position = (int)(index % WSC_FRAME_SYMBOLS);
  unsigned  number   = (unsigned)((ch->set.first_frame + frame) & 0xFFFF);
  int       slot     = (int)(index & CHAN_RING_MASK);
  uint64_t  draw     = wsc_prng_next(&ch->data_prng);
  int       pilot    = 0;
  int       pol;

  if (position == 0) {
    int formats[CHAN_SWITCHES];
    int listed = 0;
    int step;
    formats[0] = ch->set.switch_format;
    formats[1] = ch->set.switch_format_2;
    formats[2] = ch->set.switch_format_3;
    formats[3] = ch->set.switch_format_4;
    formats[4] = ch->set.switch_format_5;
    formats[5] = ch->set.switch_format_6;
    while (listed < CHAN_SWITCHES && formats[listed] >= 0) {
      listed++;
    }
    if (ch->switched == 0) {
      ch->tx_format = ch->set.format;
    }
    step = (ch->set.switch_repeat && listed > 0) ? ch->switched % listed : ch->switched;
    if (ch->set.switch_frame >= 0 && step < listed &&
        number == ((unsigned)(ch->set.switch_frame + ch->switched * ch->set.switch_every) & 0xFFFFu)) {
      ch->tx_format = formats[step];
      ch->switched++;
    }
  }
  if (ch->set.pilots && position % WSC_PILOT_SPACING == WSC_PILOT_OFFSET) {
    pilot = 1;
  }
  for (pol = 0; pol < 2; pol++) {
    int label;
    if (pilot) {
      int quadrant = wsc_pilot_quadrant(pol, position / WSC_PILOT_SPACING, number);
      label        = wsc_corner_label(ch->tx_format, quadrant);
    } else {
      label = (int)((draw >> (8 * pol)) & (uint64_t)wsc_label_mask(ch->tx_format));
    }
    ch->label[pol][slot] = (uint8_t)label;
    wsc_map_label(ch->tx_format, label, &ch->point_re[pol][slot], &ch->point_im[pol][slot]);
  }
  ch->sym_format[slot] = (uint8_t)ch->tx_format;
  ch->sym_pilot[slot]  = (uint8_t)pilot;
  ch->sym_count++;
}

int chan_tx_in_ring(const wsc_chan_t *ch, long long index) {
  return index >= 0 && index < ch->sym_count && index >= ch->sym_count - CHAN_RING;
}

/* ============================================================================
 * Channel and upstream
 * ============================================================================ */

static int quantize(wsc_chan_t *ch, double x) {
  double v = floor(x * ch->scale + 0.5);
  ch->samples++;
  if (v > 127.0) {
    ch->saturated++;
    return 127;
  }
  if (v < -128.0) {
    ch->saturated++;
    return -128;
  }
  return (int)v;
}

static void channel_sample(wsc_chan_t *ch, long long n, double *out_re, double *out_im) {
  int       span  = ch->set.span;
  long long m     = n >> 1;
  int       phase = (int)(n & 1);
  double    s_re[2];
  double    s_im[2];
  double    v_re[2];
  double    v_im[2];
  double    c;
  double    s;
  int       pol;
  int       j;

  /* pulse shaping with the differential group delay of each polarization */
  for (pol = 0; pol < 2; pol++) {
    const double *taps = ch->pulse[pol][phase];
    double        sum_re = 0.0;
    double        sum_im = 0.0;
    for (j = -span; j <= span; j++) {
      long long k = m - j;
      if (k >= 0) {
        int slot = (int)(k & CHAN_RING_MASK);
        sum_re += taps[j + span] * ch->point_re[pol][slot];
        sum_im += taps[j + span] * ch->point_im[pol][slot];
      }
    }
    s_re[pol] = sum_re;
    s_im[pol] = sum_im;
  }

  /* static Jones matrix */
  for (pol = 0; pol < 2; pol++) {
    v_re[pol] = ch->jones_re[pol][0] * s_re[0] - ch->jones_im[pol][0] * s_im[0] +
                ch->jones_re[pol][1] * s_re[1] - ch->jones_im[pol][1] * s_im[1];
    v_im[pol] = ch->jones_re[pol][0] * s_im[0] + ch->jones_im[pol][0] * s_re[0] +
                ch->jones_re[pol][1] * s_im[1] + ch->jones_im[pol][1] * s_re[1];
  }

  /* endless rotation exp(-j*theta/2 * axis.sigma) */
  if (ch->set.rotation_rad_s != 0.0) {
    double        half = 0.5 * ch->rot_angle;
    double        half_cos = cos(half);
    double        half_sin = sin(half);
    const double *a    = ch->rot_axis;
    double        u_re[2][2];
    double        u_im[2][2];
    double        w_re[2];
    double        w_im[2];
    u_re[0][0] = half_cos;
    u_im[0][0] = -half_sin * a[0];
    u_re[0][1] = -half_sin * a[2];
    u_im[0][1] = -half_sin * a[1];
    u_re[1][0] = half_sin * a[2];
    u_im[1][0] = -half_sin * a[1];
    u_re[1][1] = half_cos;
    u_im[1][1] = half_sin * a[0];
    for (pol = 0; pol < 2; pol++) {
      w_re[pol] = u_re[pol][0] * v_re[0] - u_im[pol][0] * v_im[0] + u_re[pol][1] * v_re[1] -
                  u_im[pol][1] * v_im[1];
      w_im[pol] = u_re[pol][0] * v_im[0] + u_im[pol][0] * v_re[0] + u_re[pol][1] * v_im[1] +
                  u_im[pol][1] * v_re[1];
    }
    for (pol = 0; pol < 2; pol++) {
      v_re[pol] = w_re[pol];
      v_im[pol] = w_im[pol];
    }
    ch->rot_angle = fmod(ch->rot_angle + ch->set.rotation_rad_s / (2.0 * WSC_SYMBOL_RATE_HZ),
                         4.0 * PI);
  }

  /* laser phase noise and frequency offset, common to both polarizations */
  c = cos(ch->laser_phase + ch->offset_phase);
  s = sin(ch->laser_phase + ch->offset_phase);
  if (ch->set.linewidth > 0.0) {
    ch->laser_phase += sqrt(PI * ch->set.linewidth) * wsc_prng_gauss(&ch->phase_prng);
    ch->laser_phase = fmod(ch->laser_phase, 2.0 * PI);
  }
  ch->offset_phase = fmod(ch->offset_phase + PI * ch->set.freq_offset_hz / WSC_SYMBOL_RATE_HZ,
                          2.0 * PI);

  /* coloured receiver noise */
  for (pol = 0; pol < 2; pol++) {
    int    head = (int)(n & (CHAN_NOISE_RING - 1));
    double n_re = 0.0;
    double n_im = 0.0;
    ch->white_re[pol][head] = wsc_prng_gauss(&ch->noise_prng);
    ch->white_im[pol][head] = wsc_prng_gauss(&ch->noise_prng);
    if (ch->noise_sigma > 0.0) {
      for (j = 0; j < ch->noise_len; j++) {
        int slot = (head - j) & (CHAN_NOISE_RING - 1);
        n_re += ch->noise_taps[j] * ch->white_re[pol][slot];
        n_im += ch->noise_taps[j] * ch->white_im[pol][slot];
      }
    }
    out_re[pol] = v_re[pol] * c - v_im[pol] * s + ch->noise_sigma * n_re;
    out_im[pol] = v_re[pol] * s + v_im[pol] * c + ch->noise_sigma * n_im;
  }
}

static int rate_adapter_valid(wsc_chan_t *ch) {
  switch (ch->set.gap_mode) {
    case 1:
    case 2:
      if (ch->gap_idle_left > 0) {
        ch->gap_idle_left--;
        return 0;
      }
      ch->gap_run++;
      if (ch->gap_run >= ch->set.gap_period) {
        ch->gap_run       = 0;
        ch->gap_idle_left = ch->set.gap_mode == 1 ? 1 : ch->set.gap_length;
      }
      return 1;
    case 3:
      ch->gap_toggle ^= 1;
      return ch->gap_toggle;
    case 4:
      return wsc_prng_uniform(&ch->gap_prng) >= ch->set.gap_prob;
    default:
      return 1;
  }
}

void chan_next_block(wsc_chan_t *ch, int *valid, int *in_re, int *in_im) {
  int       two_s = 2 * ch->symbols;
  long long first = ch->blocks_in * ch->symbols;
  long long need  = first + ch->symbols + ch->set.span;
  int       pol;
  int       k;

  ch->started = 1;
  ch->clocks_in++;
  memset(in_re, 0, WSC_CHAN_SAMPLE_WORDS * sizeof(int));
  memset(in_im, 0, WSC_CHAN_SAMPLE_WORDS * sizeof(int));
  *valid = rate_adapter_valid(ch);
  if (!*valid) {
    return;
  }

  while (ch->sym_count < need) {
    tx_symbol(ch);
  }
  memset(ch->analog_re, 0, sizeof(ch->analog_re));
  memset(ch->analog_im, 0, sizeof(ch->analog_im));
  for (k = 0; k < two_s; k++) {
    double out_re[2];
    double out_im[2];
    channel_sample(ch, ch->blocks_in * two_s + k, out_re, out_im);
    for (pol = 0; pol < 2; pol++) {
      int index = pol * WSC_CHAN_SAMPLE_STRIDE + k;
      ch->analog_re[index] = out_re[pol];
      ch->analog_im[index] = out_im[pol];
      if (!ch->set.mute) {
        in_re[index] = quantize(ch, out_re[pol]);
        in_im[index] = quantize(ch, out_im[pol]);
      }
    }
  }

  ch->block_format       = ch->sym_format[first & CHAN_RING_MASK];
  ch->block_frame_start  = first % WSC_FRAME_SYMBOLS == 0;
  ch->block_frame_number = (unsigned)((ch->set.first_frame + first / WSC_FRAME_SYMBOLS) & 0xFFFF);
  ch->blocks_in++;
}

/* ============================================================================
 * Statistics
 * ============================================================================ */

double chan_get(wsc_chan_t *ch, const char *key) {
  const chan_down_t *d = &ch->down;
  if (key == NULL) {
    chan_fail("missing statistic", key);
  }
  if (!strcmp(key, "aligned")) return d->aligned;
  if (!strcmp(key, "swap")) return d->aligned && d->source[0] == 1;
  if (!strcmp(key, "delay_x")) return d->delay[0];
  if (!strcmp(key, "delay_y")) return d->delay[1];
  if (!strcmp(key, "quad_x")) return d->quadrant[0];
  if (!strcmp(key, "quad_y")) return d->quadrant[1];
  if (!strcmp(key, "slips")) return (double)d->slips;
  if (!strcmp(key, "bits")) return (double)d->bits;
  if (!strcmp(key, "bit_errors")) return (double)d->bit_errors;
  if (!strcmp(key, "bits_x")) return (double)d->output_bits[0];
  if (!strcmp(key, "bits_y")) return (double)d->output_bits[1];
  if (!strcmp(key, "bit_errors_x")) return (double)d->output_bit_errors[0];
  if (!strcmp(key, "bit_errors_y")) return (double)d->output_bit_errors[1];
  if (!strcmp(key, "symbols")) return (double)d->symbols;
  if (!strcmp(key, "symbol_errors")) return (double)d->symbol_errors;
  if (!strcmp(key, "llr_correct")) {
    return d->llr_count_correct ? d->llr_sum_correct / (double)d->llr_count_correct : 0.0;
  }
  if (!strcmp(key, "llr_wrong")) {
    return d->llr_count_wrong ? d->llr_sum_wrong / (double)d->llr_count_wrong : 0.0;
  }
  if (!strcmp(key, "mi")) return chan_down_mi(ch);
  if (!strcmp(key, "format_mismatch")) return (double)d->format_mismatch;
  if (!strcmp(key, "hard_llr_conflicts")) return (double)d->hard_llr_conflicts;
  if (!strcmp(key, "unused_lane_errors")) return (double)d->unused_lane_errors;
  if (!strcmp(key, "bad_format")) return (double)d->bad_format;
  if (!strcmp(key, "blocks_in")) return (double)ch->blocks_in;
  if (!strcmp(key, "blocks_out")) return (double)d->blocks;
  if (!strcmp(key, "clocks_in")) return (double)ch->clocks_in;
  if (!strcmp(key, "block_format")) return ch->block_format;
  if (!strcmp(key, "block_frame_start")) return ch->block_frame_start;
  if (!strcmp(key, "frame_number")) return ch->block_frame_number;
  if (!strcmp(key, "samples")) return (double)ch->samples;
  if (!strcmp(key, "saturated")) return (double)ch->saturated;
  if (!strcmp(key, "scale")) return ch->scale;
  if (!strcmp(key, "config_changes")) return (double)ch->config_changes;
  chan_fail("unknown statistic", key);
  return 0.0;
}

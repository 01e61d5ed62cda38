/* =============================================================================
 * wsc_algo.c: double-precision algorithm model of the slice
 * ============================================================================= */

#include "wsc_algo_core.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PI           3.14159265358979323846
#define ALGO_MAGIC   0x57534141u
#define MAX_S        WSC_ALGO_MAX_SYMBOLS
#define MAX_T        WSC_ALGO_MAX_TAPS
#define MAX_GROUPS   (MAX_S / 4)
#define PHASES       32
#define LOOK_RING    8
#define UPDATE_RING  128
#define AGC_RING     32
#define HISTORY_MAX  4
#define CMA_WINDOW   64
#define SAMPLE_STRIDE 32
#define SYMBOL_STRIDE 16
#define LANES        6
#define MAX_OFFSETS  64
#define MAX_CLASSES  6
#define MAX_TESTS    32
#define FREQ_QUEUE   16

enum { SEQ_OFF, SEQ_CMA, SEQ_QAM, SEQ_DPC, SEQ_SEARCH, SEQ_SETTLE, SEQ_TRACK, SEQ_HUNT };

typedef struct {
  double re;
  double im;
} cpx_t;

typedef struct {
  long long apply_clock;
  int       epoch;
  int       has_step;
  int       has_dpc;
  int       leak_shift;
  double    dpc_step;
  cpx_t     step[2][2][MAX_T];
} update_t;

typedef struct {
  long long apply_clock;
  double    error[2];
} agc_update_t;

typedef struct {
  int    valid;
  int    format;
  int    half;
  cpx_t  x[2][MAX_S];
  double group_sum[2][MAX_GROUPS][PHASES];
} look_t;

struct wsc_algo {
  unsigned     magic;
  int          symbols;
  int          taps;
  int          lookahead;

  /* settings */
  int          mu_shift;
  int          leak;
  int          leak_rule;
  int          leak_blind;
  int          leak_follow;
  int          slot_pattern;
  int          step;
  int          half;
  int          adapt_en;
  int          agc_en;
  int          agc_target;
  int          agc_shift;
  int          agc_window;
  double       freq_word;
  int          llr_scale[2];
  int          dist_clamp;
  long long    cma_blocks;
  int          cma_shift;
  int          mode;
  int          dpc_en;
  int          dpc_shift;
  int          dpc_weight;
  int          dd_shift;
  int          fls_pairs;
  int          fls_margin;
  int          freq_en;
  int          freq_blocks;
  int          freq_acq_shift;
  int          freq_track_shift;
  int          freq_delay;
  int          freq_start;
  int          freq_fine;
  int          seq_hunt_blocks;
  int          seq_en;
  int          seq_qam_blocks;
  int          seq_dpc_blocks;
  int          seq_settle_blocks;
  int          seq_track;
  int          update_clocks;
  int          dpc_clocks;
  int          dd_clocks;
  int          sing_en;
  int          sing_shift;
  int          sing_checks;
  int          sing_period;
  int          sing_sum;

  long long    clock;

  /* ingress */
  double       phase_acc;
  double       gain[2];
  double       agc_sum[2];
  int          agc_blocks;
  agc_update_t agc_queue[AGC_RING];
  int          agc_head;
  int          agc_count;

  /* butterfly and adaptation */
  cpx_t        tail[2][MAX_T];
  cpx_t        acc[2][2][MAX_T];
  update_t     update_queue[UPDATE_RING];
  int          update_head;
  int          update_count;
  int          slot[4];
  int          epoch;
  long long    blind_blocks;
  cpx_t        last_x[2][MAX_S];

  /* differential phase and false-lock search */
  int          test_count[3][MAX_CLASSES][MAX_CLASSES];
  double       test_phase[3][MAX_CLASSES][MAX_CLASSES][MAX_TESTS];
  double       last_dpc;
  int          fls_busy;
  int          fls_taken;
  double       fls_sum[MAX_OFFSETS];
  int          fls_best;
  long long    fls_rotations;
  long long    fls_searches;

  /* frequency estimator */
  struct {
    int       pending;
    long long clock;
    double    step;
  } freq_queue[FREQ_QUEUE];
  double       fine_sum;
  int          fine_count;
  int          fine_have_previous;
  int          fine_previous;
  cpx_t        freq_acc;
  int          freq_count;
  long long    freq_updates;

  /* singularity check */
  int          sing_run;
  long long    reinits;
  long long    shifts;

  /* sequencer */
  int          seq_state;
  long long    seq_blocks;

  /* carrier recovery */
  look_t       look[LOOK_RING];
  int          separate_carrier;
  double       history[2][HISTORY_MAX][PHASES];
  int          history_count[2];
  int          previous_index[2];
  int          quadrant[2];
  int          last_index;
  int          last_phase;

  /* statistics */
  long long    blocks;
  long long    updates;
  double       cma_window[CMA_WINDOW];
  double       ring_window[CMA_WINDOW];
  double       dd_window[CMA_WINDOW];
  int          cma_pos;
  int          cma_fill;
};

/* ============================================================================
 * Constellation constants
 * ============================================================================ */

static const int dim_code[3][8] = {
  {1, 0},
  {1, 3, 2, 0},
  {1, 5, 7, 3, 2, 6, 4, 0},
};

static const double ring_power_qpsk[1]  = {1.0};
static const double ring_power_qam16[3] = {0.2, 1.0, 1.8};
static const double ring_power_qam64[6] = {2.0 / 42.0,  38.0 / 3.0 / 42.0, 30.0 / 42.0,
                                           53.2 / 42.0, 74.0 / 42.0,       98.0 / 42.0};

/* E|c|^4 / E|c|^2 of each unit-power constellation */
static const double godard_radius[3] = {1.0, 1.32, 1.380952380952381};

static int levels_of(int format) {
  return format == 0 ? 2 : format == 1 ? 4 : 8;
}

static int dim_bits_of(int format) {
  return format == 0 ? 1 : format == 1 ? 2 : 3;
}

static double level_step_of(int format) {
  return format == 0 ? 1.0 / sqrt(2.0) : format == 1 ? 1.0 / sqrt(10.0) : 1.0 / sqrt(42.0);
}

static int ring_count_of(int format) {
  return format == 0 ? 1 : format == 1 ? 3 : 6;
}

static const double *rings_of(int format) {
  return format == 0 ? ring_power_qpsk : format == 1 ? ring_power_qam16 : ring_power_qam64;
}

/* Nearest ring class of a power, the lowest on a tie */
static int ring_class(int format, double power) {
  const double *rings = rings_of(format);
  int           best  = 0;
  int           h;
  for (h = 1; h < ring_count_of(format); h++) {
    if (fabs(rings[h] - power) < fabs(rings[best] - power)) {
      best = h;
    }
  }
  return best;
}

/* Angle folded into [-pi/4, pi/4) */
static double fold_quarter(double angle) {
  double q = PI / 2.0;
  double v = fmod(angle + PI / 4.0, q);
  if (v < 0.0) {
    v += q;
  }
  return v - PI / 4.0;
}

static cpx_t cmul(cpx_t a, cpx_t b) {
  cpx_t r;
  r.re = a.re * b.re - a.im * b.im;
  r.im = a.re * b.im + a.im * b.re;
  return r;
}

static cpx_t cmul_conj(cpx_t a, cpx_t b) {
  cpx_t r;
  r.re = a.re * b.re + a.im * b.im;
  r.im = a.im * b.re - a.re * b.im;
  return r;
}

static cpx_t rotate(cpx_t a, double angle) {
  cpx_t p;
  p.re = cos(angle);
  p.im = -sin(angle);
  return cmul(a, p);
}

/* ============================================================================
 * Life cycle and settings
 * ============================================================================ */

void algo_fail(const char *what, const char *key) {
  fprintf(stderr, "wsc_algo: %s '%s'\n", what, key ? key : "(null)");
  exit(1);
}

static void load_slots(wsc_algo_t *m) {
  int i;
  for (i = 0; i < 4; i++) {
    m->slot[i] = ((m->slot_pattern >> (4 * i)) & 0xF) % m->symbols;
  }
}

/* Differences of arg a - arg b, folded, over every point a of class h1 and b
 * of class h2: the test phases of (20) generalized to every format */
static void build_test_phases(wsc_algo_t *m) {
  int format;
  for (format = 0; format < 3; format++) {
    int    count = levels_of(format);
    double a     = level_step_of(format);
    int    i1;
    int    q1;
    int    i2;
    int    q2;
    for (i1 = 0; i1 < count; i1++) {
      for (q1 = 0; q1 < count; q1++) {
        double re1 = (2 * i1 - (count - 1)) * a;
        double im1 = (2 * q1 - (count - 1)) * a;
        int    h1  = ring_class(format, re1 * re1 + im1 * im1);
        for (i2 = 0; i2 < count; i2++) {
          for (q2 = 0; q2 < count; q2++) {
            double re2  = (2 * i2 - (count - 1)) * a;
            double im2  = (2 * q2 - (count - 1)) * a;
            int    h2   = ring_class(format, re2 * re2 + im2 * im2);
            double diff = fold_quarter(atan2(im1, re1) - atan2(im2, re2));
            int   *n    = &m->test_count[format][h1][h2];
            int    k;
            for (k = 0; k < *n; k++) {
              if (fabs(fold_quarter(m->test_phase[format][h1][h2][k] - diff)) < 1e-9) {
                break;
              }
            }
            if (k == *n) {
              if (*n == MAX_TESTS) {
                algo_fail("too many test phases", "dpc");
              }
              m->test_phase[format][h1][h2][(*n)++] = diff;
            }
          }
        }
      }
    }
  }
}

wsc_algo_t *algo_create(int symbols, int taps) {
  wsc_algo_t *m;
  int         centre;
  if ((symbols != 16 && symbols != 4) || taps < 3 || taps > MAX_T || taps % 2 == 0) {
    return NULL;
  }
  m = (wsc_algo_t *)calloc(1, sizeof(*m));
  if (m == NULL) {
    return NULL;
  }
  m->magic        = ALGO_MAGIC;
  m->symbols      = symbols;
  m->taps         = taps;
  m->lookahead    = (16 + symbols - 1) / symbols;
  m->mu_shift     = 10;
  m->slot_pattern = symbols == 16 ? 0xC840 : 0x3210;
  m->step         = symbols == 16 ? 1 : 0;
  m->half         = 2;
  m->adapt_en     = 1;
  m->agc_en       = 1;
  m->agc_target   = 1024;
  m->agc_window   = 3;
  m->llr_scale[0] = 32;
  m->llr_scale[1] = 32;
  m->gain[0]      = 1.0;
  m->gain[1]      = 1.0;
  m->previous_index[0] = 16;
  m->previous_index[1] = 16;
  m->last_index     = 16;
  m->dpc_shift        = 6;
  m->dd_shift         = 8;
  m->leak_blind       = 1;
  m->fls_pairs        = 128;
  m->fls_margin       = 256;
  m->freq_blocks      = 16;
  m->freq_acq_shift   = 2;
  m->freq_track_shift = 6;
  m->freq_delay       = 47;
  m->seq_hunt_blocks  = 400;
  m->seq_qam_blocks   = 250;
  m->seq_dpc_blocks   = 250;
  m->seq_settle_blocks = 250;
  m->seq_track        = 1;
  m->sing_shift       = 2;
  m->sing_checks      = 4;
  m->sing_period      = 16;
  m->update_clocks    = WSC_ALGO_UPDATE_CLOCKS;
  m->dpc_clocks       = WSC_ALGO_DPC_CLOCKS;
  m->dd_clocks        = WSC_ALGO_DD_CLOCKS;
  build_test_phases(m);
  centre = (taps - 1) / 2;
  m->acc[0][0][centre].re = 1.0;
  m->acc[1][1][centre].re = 1.0;
  load_slots(m);
  return m;
}

void algo_destroy(wsc_algo_t *m) {
  if (m != NULL) {
    m->magic = 0;
    free(m);
  }
}

int algo_handle_ok(const wsc_algo_t *m) {
  return m != NULL && m->magic == ALGO_MAGIC;
}

typedef struct {
  const char *name;
  int         low;
  int         high;
} algo_setting_t;

static const algo_setting_t algo_settings[] = {
  {"mu_shift", 0, 16},         {"leak", 0, 31},           {"slot", 0, 0xFFFF},
  {"leak_rule", 0, 3},         {"leak_blind", 0, 1},      {"leak_follow", 0, 1},
  {"step", 0, 15},             {"half", 0, 4},            {"adapt_en", 0, 1},
  {"agc_en", 0, 1},            {"agc_target", 0, 65535},  {"agc_shift", 0, 15},
  {"agc_window", 0, 7},        {"freq_word", -8388608, 8388607},
  {"llr_scale_x", 0, 255},     {"llr_scale_y", 0, 255},   {"dist_clamp", 0, 1},
  {"separate_carrier", 0, 1},  {"single_ring_blocks", 0, 2000000000},
  {"cma_blocks", 0, 2000000000}, {"cma_shift", 0, 16},
  {"mode", 0, 1},              {"dpc_en", 0, 1},          {"dpc_shift", 0, 16},
  {"dpc_weight", 0, 1},        {"dd_shift", 0, 16},       {"fls_start", 0, 1},
  {"fls_pairs", 1, 65535},     {"fls_margin", 0, 65535},      {"freq_en", 0, 1},
  {"freq_blocks", 1, 4096},    {"freq_acq_shift", 0, 16}, {"freq_track_shift", 0, 16},
  {"freq_delay", 1, 255}, {"freq_start", 0, 1000000}, {"freq_fine", 0, 1},
  {"seq_hunt_blocks", 0, 1000000},
  {"seq_en", 0, 1},            {"seq_qam_blocks", 0, 1000000},
  {"seq_dpc_blocks", 0, 1000000}, {"seq_settle_blocks", 0, 1000000},
  {"seq_track", 0, 1},
  {"sing_en", 0, 1},           {"sing_shift", 0, 8},      {"sing_checks", 1, 255},
  {"sing_period", 1, 65535},   {"sing_sum", 0, 1},        {"skew_align", -16, 15},
  {"update_clocks", 1, 31},    {"dpc_clocks", 1, 31},     {"dd_clocks", 1, 31},
};

/* ============================================================================
 * Row shifts for the output skew and the centring of row 0
 * ============================================================================ */

static void operation_applied(wsc_algo_t *m);

/* Row p moved by 2*s taps, zero filled; positive s delays the output */
static void shift_row(wsc_algo_t *m, int p, int s) {
  cpx_t row[2][MAX_T];
  int   q;
  int   t;
  memcpy(row, m->acc[p], sizeof(row));
  for (q = 0; q < 2; q++) {
    for (t = 0; t < m->taps; t++) {
      int from = t - 2 * s;
      if (from >= 0 && from < m->taps) {
        m->acc[p][q][t] = row[q][from];
      } else {
        m->acc[p][q][t].re = 0.0;
        m->acc[p][q][t].im = 0.0;
      }
    }
  }
}

/* Tap-energy centroid of row p, the centre tap for an empty row */
static double row_centroid(const wsc_algo_t *m, int p) {
  double energy = 0.0;
  double moment = 0.0;
  int    q;
  int    t;
  for (t = 0; t < m->taps; t++) {
    for (q = 0; q < 2; q++) {
      double e = m->acc[p][q][t].re * m->acc[p][q][t].re + m->acc[p][q][t].im * m->acc[p][q][t].im;
      energy += e;
      moment += t * e;
    }
  }
  return energy > 0.0 ? moment / energy : 0.5 * (m->taps - 1);
}

/* Even shift of row 0 that brings its centroid nearest the centre tap, the
 * lowest on a tie */
static int centring_shift(const wsc_algo_t *m) {
  int    range  = (m->taps - 1) / 4;
  double centre = 0.5 * (m->taps - 1);
  double c0     = row_centroid(m, 0);
  double best   = 1e30;
  int    pick   = 0;
  int    s;
  for (s = -range; s <= range; s++) {
    double cost = fabs(c0 + 2.0 * s - centre);
    if (cost < best) {
      best = cost;
      pick = s;
    }
  }
  return pick;
}

/* Shift for a skew of k symbols (output 1's pilots after output 0's): the
 * split with s0 - s1 = k that puts both centroids nearest the centre tap,
 * the lowest s1 on a tie. A skew beyond the range is left alone. */
static void align_skew(wsc_algo_t *m, int k) {
  int    range  = (m->taps - 1) / 4;
  double centre = 0.5 * (m->taps - 1);
  double c0     = row_centroid(m, 0);
  double c1     = row_centroid(m, 1);
  double best   = 1e30;
  int    pick   = 0;
  int    s;
  if (k == 0 || k > range || k < -range) {
    return;
  }
  for (s = -range; s <= range; s++) {
    double cost;
    if (s + k < -range || s + k > range) {
      continue;
    }
    cost = fabs(c0 + 2.0 * (s + k) - centre) + fabs(c1 + 2.0 * s - centre);
    if (cost < best) {
      best = cost;
      pick = s;
    }
  }
  shift_row(m, 0, pick + k);
  shift_row(m, 1, pick);
  m->epoch++;
  m->shifts++;
  operation_applied(m);
}

static void fls_begin(wsc_algo_t *m) {
  m->fls_busy  = 1;
  m->fls_taken = 0;
  memset(m->fls_sum, 0, sizeof(m->fls_sum));
  m->fls_searches++;
}

void algo_set(wsc_algo_t *m, const char *key, double value) {
  int k;
  int v;
  if (key == NULL) {
    algo_fail("missing key", key);
  }
  for (k = 0; k < (int)(sizeof(algo_settings) / sizeof(algo_settings[0])); k++) {
    if (strcmp(algo_settings[k].name, key) == 0) {
      break;
    }
  }
  if (k == (int)(sizeof(algo_settings) / sizeof(algo_settings[0]))) {
    algo_fail("unknown key", key);
  }
  if (!(value >= algo_settings[k].low && value <= algo_settings[k].high) ||
      value != floor(value)) {
    algo_fail("illegal value for key", key);
  }
  v = (int)value;
  if (!strcmp(key, "mu_shift")) m->mu_shift = v;
  if (!strcmp(key, "leak")) m->leak = v;
  if (!strcmp(key, "leak_rule")) m->leak_rule = v;
  if (!strcmp(key, "leak_blind")) m->leak_blind = v;
  if (!strcmp(key, "leak_follow")) m->leak_follow = v;
  if (!strcmp(key, "slot")) {
    m->slot_pattern = v;
    load_slots(m);
  }
  if (!strcmp(key, "step")) m->step = v;
  if (!strcmp(key, "half")) m->half = v;
  if (!strcmp(key, "adapt_en")) m->adapt_en = v;
  if (!strcmp(key, "agc_en")) m->agc_en = v;
  if (!strcmp(key, "agc_target")) m->agc_target = v;
  if (!strcmp(key, "agc_shift")) m->agc_shift = v;
  if (!strcmp(key, "agc_window")) m->agc_window = v;
  if (!strcmp(key, "freq_word")) m->freq_word = v;
  if (!strcmp(key, "llr_scale_x")) m->llr_scale[0] = v;
  if (!strcmp(key, "llr_scale_y")) m->llr_scale[1] = v;
  if (!strcmp(key, "dist_clamp")) m->dist_clamp = v;
  if (!strcmp(key, "separate_carrier")) m->separate_carrier = v;
  if (!strcmp(key, "single_ring_blocks") || !strcmp(key, "cma_blocks")) m->cma_blocks = v;
  if (!strcmp(key, "cma_shift")) m->cma_shift = v;
  if (!strcmp(key, "mode")) m->mode = v;
  if (!strcmp(key, "dpc_en")) m->dpc_en = v;
  if (!strcmp(key, "dpc_shift")) m->dpc_shift = v;
  if (!strcmp(key, "dpc_weight")) m->dpc_weight = v;
  if (!strcmp(key, "dd_shift")) m->dd_shift = v;
  if (!strcmp(key, "fls_start") && v) fls_begin(m);
  if (!strcmp(key, "fls_pairs")) m->fls_pairs = v;
  if (!strcmp(key, "fls_margin")) m->fls_margin = v;
  if (!strcmp(key, "freq_en")) m->freq_en = v;
  if (!strcmp(key, "freq_blocks")) m->freq_blocks = v;
  if (!strcmp(key, "freq_acq_shift")) m->freq_acq_shift = v;
  if (!strcmp(key, "freq_track_shift")) m->freq_track_shift = v;
  if (!strcmp(key, "freq_delay")) m->freq_delay = v;
  if (!strcmp(key, "freq_start")) m->freq_start = v;
  if (!strcmp(key, "freq_fine")) m->freq_fine = v;
  if (!strcmp(key, "seq_hunt_blocks")) m->seq_hunt_blocks = v;
  if (!strcmp(key, "seq_en")) {
    m->seq_en = v;
    m->seq_state = v ? SEQ_CMA : SEQ_OFF;
    m->seq_blocks = 0;
  }
  if (!strcmp(key, "seq_qam_blocks")) m->seq_qam_blocks = v;
  if (!strcmp(key, "seq_dpc_blocks")) m->seq_dpc_blocks = v;
  if (!strcmp(key, "seq_settle_blocks")) m->seq_settle_blocks = v;
  if (!strcmp(key, "seq_track")) m->seq_track = v;
  if (!strcmp(key, "sing_en")) m->sing_en = v;
  if (!strcmp(key, "sing_shift")) m->sing_shift = v;
  if (!strcmp(key, "sing_checks")) m->sing_checks = v;
  if (!strcmp(key, "sing_period")) m->sing_period = v;
  if (!strcmp(key, "sing_sum")) m->sing_sum = v;
  if (!strcmp(key, "update_clocks")) m->update_clocks = v;
  if (!strcmp(key, "dpc_clocks")) m->dpc_clocks = v;
  if (!strcmp(key, "dd_clocks")) m->dd_clocks = v;
  if (!strcmp(key, "skew_align")) align_skew(m, v);
}

void algo_set_coef(wsc_algo_t *m, int p, int q, int t, double re, double im) {
  if (p < 0 || p > 1 || q < 0 || q > 1 || t < 0 || t >= m->taps) {
    algo_fail("coefficient index out of range", "set_coef");
  }
  m->acc[p][q][t].re = re;
  m->acc[p][q][t].im = im;
  m->epoch++;
}

void algo_last_x(const wsc_algo_t *m, double *re, double *im) {
  int p;
  int k;
  for (p = 0; p < 2; p++) {
    for (k = 0; k < MAX_S; k++) {
      re[p * SYMBOL_STRIDE + k] = k < m->symbols ? m->last_x[p][k].re : 0.0;
      im[p * SYMBOL_STRIDE + k] = k < m->symbols ? m->last_x[p][k].im : 0.0;
    }
  }
}

void algo_get_coef(wsc_algo_t *m, int p, int q, int t, double *re, double *im) {
  if (p < 0 || p > 1 || q < 0 || q > 1 || t < 0 || t >= m->taps) {
    algo_fail("coefficient index out of range", "get_coef");
  }
  *re = m->acc[p][q][t].re;
  *im = m->acc[p][q][t].im;
}

double algo_get(wsc_algo_t *m, const char *key) {
  if (key == NULL) {
    algo_fail("missing statistic", key);
  }
  if (!strcmp(key, "symbols")) return m->symbols;
  if (!strcmp(key, "taps")) return m->taps;
  if (!strcmp(key, "blocks")) return (double)m->blocks;
  if (!strcmp(key, "updates")) return (double)m->updates;
  if (!strcmp(key, "gain_x")) return m->gain[0];
  if (!strcmp(key, "gain_y")) return m->gain[1];
  if (!strcmp(key, "cma_error")) {
    double sum = 0.0;
    int    k;
    for (k = 0; k < m->cma_fill; k++) {
      sum += m->cma_window[k];
    }
    return m->cma_fill ? sum / m->cma_fill : 0.0;
  }
  if (!strcmp(key, "ring_error") || !strcmp(key, "dd_error")) {
    const double *window = key[0] == 'r' ? m->ring_window : m->dd_window;
    double        sum    = 0.0;
    int           k;
    for (k = 0; k < m->cma_fill; k++) {
      sum += window[k];
    }
    return m->cma_fill ? sum / m->cma_fill : 0.0;
  }
  if (!strcmp(key, "dpc_phase")) return m->last_dpc;
  if (!strcmp(key, "mode")) return m->mode;
  if (!strcmp(key, "dpc_en")) return m->dpc_en;
  if (!strcmp(key, "epoch")) return m->epoch;
  if (!strcmp(key, "fls_busy")) return m->fls_busy;
  if (!strcmp(key, "fls_best")) return m->fls_best;
  if (!strcmp(key, "fls_rotations")) return (double)m->fls_rotations;
  if (!strcmp(key, "fls_searches")) return (double)m->fls_searches;
  if (!strcmp(key, "freq_word")) return m->freq_word;
  if (!strcmp(key, "freq_updates")) return (double)m->freq_updates;
  if (!strcmp(key, "seq_state")) return m->seq_state;
  if (!strcmp(key, "reinits")) return (double)m->reinits;
  if (!strcmp(key, "shifts")) return (double)m->shifts;
  if (!strcmp(key, "blind_blocks")) return (double)m->blind_blocks;
  if (!strcmp(key, "phase_index")) return m->last_index;
  if (!strcmp(key, "quadrant")) return m->quadrant[0];
  if (!strcmp(key, "carrier_phase")) return m->last_phase;
  algo_fail("unknown statistic", key);
  return 0.0;
}

/* ============================================================================
 * Ingress
 * ============================================================================ */

static void agc_apply_due(wsc_algo_t *m) {
  while (m->agc_count > 0 && m->agc_queue[m->agc_head].apply_clock <= m->clock) {
    const agc_update_t *u = &m->agc_queue[m->agc_head];
    int                 pol;
    if (m->agc_en) {
      for (pol = 0; pol < 2; pol++) {
        double g = m->gain[pol] + u->error[pol] / (65536.0 * pow(2.0, m->agc_shift));
        m->gain[pol] = g < 0.0 ? 0.0 : g > 1048575.0 / 65536.0 ? 1048575.0 / 65536.0 : g;
      }
    }
    m->agc_head = (m->agc_head + 1) % AGC_RING;
    m->agc_count--;
  }
}

/* Derotation and gain in sample units, then the AGC window */
static void ingress(wsc_algo_t *m, const int *in_re, const int *in_im, cpx_t r[2][2 * MAX_S]) {
  int two_s = 2 * m->symbols;
  int pol;
  int n;

  agc_apply_due(m);
  for (pol = 0; pol < 2; pol++) {
    for (n = 0; n < two_s; n++) {
      double theta = m->phase_acc + (double)n * m->freq_word;
      cpx_t     x;
      x.re = in_re[pol * SAMPLE_STRIDE + n];
      x.im = in_im[pol * SAMPLE_STRIDE + n];
      r[pol][n] = rotate(x, 2.0 * PI * theta / 16777216.0);
      r[pol][n].re *= m->gain[pol];
      r[pol][n].im *= m->gain[pol];
      m->agc_sum[pol] += r[pol][n].re * r[pol][n].re + r[pol][n].im * r[pol][n].im;
    }
  }
  m->phase_acc = fmod(m->phase_acc + (double)two_s * m->freq_word, 16777216.0);

  m->agc_blocks++;
  if (m->agc_blocks == 1 << m->agc_window) {
    agc_update_t *u = &m->agc_queue[(m->agc_head + m->agc_count) % AGC_RING];
    if (m->agc_count == AGC_RING) {
      algo_fail("AGC queue overflow", "agc_window");
    }
    for (pol = 0; pol < 2; pol++) {
      double mean  = m->agc_sum[pol] / (double)(two_s << m->agc_window);
      u->error[pol] = (double)m->agc_target - mean;
      m->agc_sum[pol] = 0.0;
    }
    u->apply_clock = m->clock + WSC_ALGO_AGC_CLOCKS;
    m->agc_count++;
    m->agc_blocks = 0;
  }
}

/* ============================================================================
 * Butterfly and CMA-QAM
 * ============================================================================ */

/* 2*a[t] - a[t-1] - a[t+1] with the end taps mirrored, zero at DC */
static void second_difference(const cpx_t *a, int taps, cpx_t *d) {
  int t;
  for (t = 0; t < taps; t++) {
    cpx_t before = t > 0 ? a[t - 1] : a[t];
    cpx_t after  = t < taps - 1 ? a[t + 1] : a[t];
    d[t].re = 2.0 * a[t].re - before.re - after.re;
    d[t].im = 2.0 * a[t].im - before.im - after.im;
  }
}

/* Leakage of one tap row at 2^-l. Rule 0, the slice's: the projection P of
 * the row on w[t] = C(T-1, t) * (-1)^(t-c), the (T-1)-th difference along t,
 * taken off as w[t] * P / 2^N with 2^N the power of two from the peak weight
 * times the sum of the weights up. Rules 1 to 3 are diagnostics: every tap,
 * the second difference and the fourth difference (mirrored ends), scaled to
 * 2^-l at the symbol rate. */
static void leak_row(const wsc_algo_t *m, const cpx_t *a, double leak, cpx_t *drain) {
  cpx_t once[MAX_T];
  cpx_t twice[MAX_T];
  int   t;
  if (m->leak_rule == 0) {
    double weight[MAX_T];
    double norm  = 1.0;
    double peak  = 0.0;
    double total = 0.0;
    cpx_t  proj  = {0.0, 0.0};
    for (t = 0; t < m->taps; t++) {
      double c = 1.0;
      int    j;
      for (j = 0; j < t; j++) {
        c = c * (double)(m->taps - 1 - j) / (double)(j + 1);
      }
      weight[t] = ((t - (m->taps - 1) / 2) % 2 ? -1.0 : 1.0) * c;
      peak      = c > peak ? c : peak;
      total += c;
      proj.re += weight[t] * a[t].re;
      proj.im += weight[t] * a[t].im;
    }
    while (norm < peak * total) {
      norm *= 2.0;
    }
    for (t = 0; t < m->taps; t++) {
      drain[t].re = leak * weight[t] * proj.re / norm;
      drain[t].im = leak * weight[t] * proj.im / norm;
    }
    return;
  }
  second_difference(a, m->taps, once);
  second_difference(once, m->taps, twice);
  for (t = 0; t < m->taps; t++) {
    const cpx_t *b     = m->leak_rule == 1 ? &a[t] : m->leak_rule == 2 ? &once[t] : &twice[t];
    double       scale = m->leak_rule == 1 ? leak : m->leak_rule == 2 ? leak / 4.0 : leak / 16.0;
    drain[t].re = scale * b->re;
    drain[t].im = scale * b->im;
  }
}

static void updates_apply_due(wsc_algo_t *m) {
  while (m->update_count > 0 &&
         m->update_queue[m->update_head].apply_clock <= m->clock) {
    const update_t *u = &m->update_queue[m->update_head];
    double          leak = u->leak_shift ? pow(2.0, -u->leak_shift) : 0.0;
    cpx_t           drain[2][2][MAX_T];
    int             p;
    int             q;
    int             t;
    for (p = 0; p < 2; p++) {
      for (q = 0; q < 2; q++) {
        leak_row(m, m->acc[p][q], leak, drain[p][q]);
      }
    }
    if (u->epoch == m->epoch) {
      for (p = 0; p < 2; p++) {
        /* DPC row term -j*g*dphi/2 on row 0 and +j*g*dphi/2 on row 1, (9) */
        double turn = u->has_dpc ? (p == 0 ? -1.0 : 1.0) * u->dpc_step : 0.0;
        for (q = 0; q < 2; q++) {
          for (t = 0; t < m->taps; t++) {
            cpx_t *a = &m->acc[p][q][t];
            cpx_t  d;
            d.re = -turn * a->im;
            d.im = turn * a->re;
            if (u->has_step) {
              d.re += u->step[p][q][t].re - drain[p][q][t].re;
              d.im += u->step[p][q][t].im - drain[p][q][t].im;
            }
            a->re += d.re;
            a->im += d.im;
          }
        }
      }
      m->updates++;
    }
    m->update_head = (m->update_head + 1) % UPDATE_RING;
    m->update_count--;
  }
}

static update_t *update_push(wsc_algo_t *m, int delay) {
  update_t *u;
  int       n;
  if (m->update_count == UPDATE_RING) {
    algo_fail("update queue overflow", "update");
  }
  /* keep the queue ordered by apply clock when the delays of the modes differ */
  n = m->update_count;
  u = &m->update_queue[(m->update_head + n) % UPDATE_RING];
  memset(u, 0, sizeof(*u));
  u->apply_clock = m->clock + delay;
  u->epoch       = m->epoch;
  while (n > 0) {
    update_t *before = &m->update_queue[(m->update_head + n - 1) % UPDATE_RING];
    if (before->apply_clock <= u->apply_clock) {
      break;
    }
    {
      update_t swap = *before;
      *before       = *u;
      *u            = swap;
    }
    u = before;
    n--;
  }
  m->update_count++;
  return u;
}

/* Rotation (23): row 0 by exp(j*phi/2), row 1 by exp(-j*phi/2). Like every
 * coefficient operation it drops the increments still in flight. */
static void rotate_rows(wsc_algo_t *m, double phi) {
  int p;
  int q;
  int t;
  for (p = 0; p < 2; p++) {
    double angle = p == 0 ? -phi / 2.0 : phi / 2.0;
    for (q = 0; q < 2; q++) {
      for (t = 0; t < m->taps; t++) {
        m->acc[p][q][t] = rotate(m->acc[p][q][t], angle);
      }
    }
  }
  m->epoch++;
  m->fls_rotations++;
}

/* A coefficient operation restarts the sums of a running search */
static void operation_applied(wsc_algo_t *m) {
  if (m->fls_busy) {
    m->fls_taken = 0;
    memset(m->fls_sum, 0, sizeof(m->fls_sum));
  }
}

static double nearest_ring(int format, double power) {
  const double *rings = format == 0 ? ring_power_qpsk : format == 1 ? ring_power_qam16
                                                                    : ring_power_qam64;
  int    count = format == 0 ? 1 : format == 1 ? 3 : 6;
  double best  = rings[0] - power;
  int    h;
  for (h = 1; h < count; h++) {
    if (fabs(rings[h] - power) < fabs(best)) {
      best = rings[h] - power;
    }
  }
  return best;
}

/* r holds samples -T..2S-1 of each polarization at offset T, in unit size */
static void butterfly(wsc_algo_t *m, cpx_t r[2][MAX_T + 2 * MAX_S], cpx_t x[2][MAX_S]) {
  int p;
  int q;
  int k;
  int t;
  for (p = 0; p < 2; p++) {
    for (k = 0; k < m->symbols; k++) {
      cpx_t sum = {0.0, 0.0};
      for (q = 0; q < 2; q++) {
        for (t = 0; t < m->taps; t++) {
          cpx_t v = cmul(m->acc[p][q][t], r[q][m->taps + 2 * k + 1 - t]);
          sum.re += v.re;
          sum.im += v.im;
        }
      }
      x[p][k] = sum;
    }
  }
}

/* Differential phase of one pair for offset phi_f, (16) to (18) */
static double pair_phase(const wsc_algo_t *m, int format, cpx_t x1, cpx_t x2, double offset,
                         int weighted) {
  double p1   = x1.re * x1.re + x1.im * x1.im;
  double p2   = x2.re * x2.re + x2.im * x2.im;
  int    h1   = ring_class(format, p1);
  int    h2   = ring_class(format, p2);
  double diff = atan2(x1.im, x1.re) - atan2(x2.im, x2.re) + offset;
  double best = 0.0;
  int    k;
  for (k = 0; k < m->test_count[format][h1][h2]; k++) {
    double d = fold_quarter(diff - m->test_phase[format][h1][h2][k]);
    if (k == 0 || fabs(d) < fabs(best) - 1e-12 ||
        (fabs(fabs(d) - fabs(best)) <= 1e-12 && d > best)) {
      best = d;
    }
  }
  if (weighted) {
    best *= rings_of(format)[h1] * rings_of(format)[h2];
  }
  return best;
}

double algo_pair_phase(const wsc_algo_t *m, int format, double x1_re, double x1_im,
                       double x2_re, double x2_im, int weighted) {
  cpx_t x1;
  cpx_t x2;
  if (format < 0 || format > 2) {
    algo_fail("bad format in", "pair_phase");
  }
  x1.re = x1_re;
  x1.im = x1_im;
  x2.re = x2_re;
  x2.im = x2_im;
  return pair_phase(m, format, x1, x2, 0.0, weighted);
}

static void record_window(double *window, int pos, double value) {
  window[pos] = value;
}

/* DPC phase of a block, the sum over the four selected pairs */
static double block_dpc(const wsc_algo_t *m, cpx_t x[2][MAX_S], int format) {
  double dpc = 0.0;
  int    i;
  for (i = 0; i < 4; i++) {
    int k = m->slot[i] % m->symbols;
    dpc += pair_phase(m, format, x[0][k], x[1][k], 0.0, m->dpc_weight);
  }
  return dpc;
}

/* CMA or CMA-QAM increment, (4) and (12) to (14) in the LMS form of the
 * butterfly, with the DPC phase of the block (last_dpc) when DPC is on */
static void blind_update(wsc_algo_t *m, cpx_t r[2][MAX_T + 2 * MAX_S], cpx_t x[2][MAX_S],
                         int format) {
  update_t *u;
  int       plain      = m->blind_blocks < m->cma_blocks;
  int       shift      = plain && m->cma_shift ? m->cma_shift : m->mu_shift;
  double    gain;
  double    error_sum  = 0.0;
  double    ring_sum   = 0.0;
  double    dpc        = m->last_dpc;
  int       i;
  int       p;
  int       q;
  int       t;

  /* 64-QAM runs its blind loops one step slower, as the slice does */
  if (format == 2 && shift < 12) {
    shift++;
  }
  gain = pow(2.0, -shift);

  u           = update_push(m, m->update_clocks);
  u->has_step = 1;
  /* the diagnostic leak_follow moves the leakage with the gain shift */
  u->leak_shift = !m->leak_blind || !m->leak ? 0 : m->leak_follow ? m->leak + shift - m->mu_shift
                                                                  : m->leak;
  for (i = 0; i < 4; i++) {
    int k = m->slot[i] % m->symbols;
    for (p = 0; p < 2; p++) {
      double power = x[p][k].re * x[p][k].re + x[p][k].im * x[p][k].im;
      double ring  = nearest_ring(format, power);
      double delta = plain ? godard_radius[format] - power : ring;
      cpx_t  e;
      e.re = delta * x[p][k].re;
      e.im = delta * x[p][k].im;
      error_sum += fabs(delta);
      ring_sum += ring * ring;
      for (q = 0; q < 2; q++) {
        for (t = 0; t < m->taps; t++) {
          cpx_t g = cmul_conj(e, r[q][m->taps + 2 * k + 1 - t]);
          u->step[p][q][t].re += gain * g.re;
          u->step[p][q][t].im += gain * g.im;
        }
      }
    }
  }
  if (m->dpc_en) {
    update_t *d = m->dpc_clocks == m->update_clocks ? u : update_push(m, m->dpc_clocks);
    d->has_dpc  = 1;
    d->dpc_step = 4.0 / PI * pow(2.0, -m->dpc_shift) * dpc / 2.0;
  }
  record_window(m->cma_window, m->cma_pos, error_sum / 8.0);
  record_window(m->ring_window, m->cma_pos, ring_sum / 8.0);
}

/* Nearest constellation point of one dimension */
static double decide_dim(int format, double y) {
  int    count = levels_of(format);
  double a     = level_step_of(format);
  int    n     = (int)floor((y / a + (double)(count - 1)) / 2.0 + 0.5);
  n = n < 0 ? 0 : n > count - 1 ? count - 1 : n;
  return (double)(2 * n - (count - 1)) * a;
}

/* MDDA increment, (31) and (32) moved into the frame of the butterfly:
 * e = c_hat * exp(j*phi_s) - X with the short estimate phi_s of the block */
static void dd_update(wsc_algo_t *m, const look_t *slot, cpx_t r[2][MAX_T + 2 * MAX_S],
                      cpx_t x[2][MAX_S], int format) {
  update_t *u;
  double    gain     = pow(2.0, -m->dd_shift);
  double    best_sum = 0.0;
  double    phi;
  double    error_sum = 0.0;
  double    ring_sum  = 0.0;
  int       best = 0;
  int       i;
  int       g;
  int       p;
  int       q;
  int       t;

  for (i = 0; i < PHASES; i++) {
    double sum = 0.0;
    for (g = 0; g < m->symbols / 4; g++) {
      sum += slot->group_sum[0][g][i] + slot->group_sum[1][g][i];
    }
    if (i == 0 || sum < best_sum) {
      best_sum = sum;
      best     = i;
    }
  }
  phi = (double)(best - 16) * PI / 64.0;

  u           = update_push(m, m->dd_clocks);
  u->has_step = 1;
  u->leak_shift = !m->leak ? 0 : m->leak_follow ? m->leak + m->dd_shift - m->mu_shift : m->leak;
  for (i = 0; i < 4; i++) {
    int k = m->slot[i] % m->symbols;
    for (p = 0; p < 2; p++) {
      cpx_t  y = rotate(x[p][k], phi);
      cpx_t  c;
      cpx_t  e;
      double power = x[p][k].re * x[p][k].re + x[p][k].im * x[p][k].im;
      double ring  = nearest_ring(format, power);
      c.re = decide_dim(format, y.re);
      c.im = decide_dim(format, y.im);
      c    = rotate(c, -phi);
      e.re = c.re - x[p][k].re;
      e.im = c.im - x[p][k].im;
      error_sum += e.re * e.re + e.im * e.im;
      ring_sum += ring * ring;
      for (q = 0; q < 2; q++) {
        for (t = 0; t < m->taps; t++) {
          cpx_t gr = cmul_conj(e, r[q][m->taps + 2 * k + 1 - t]);
          u->step[p][q][t].re += gain * gr.re;
          u->step[p][q][t].im += gain * gr.im;
        }
      }
    }
  }
  record_window(m->dd_window, m->cma_pos, error_sum / 8.0);
  record_window(m->ring_window, m->cma_pos, ring_sum / 8.0);
}

/* False-lock search, (21) to (23): one pair per block, F offsets */
static void false_lock_step(wsc_algo_t *m, cpx_t x[2][MAX_S], int format) {
  int    offsets = format == 0 ? 16 : format == 1 ? 32 : 64;
  int    k       = m->slot[0] % m->symbols;
  int    f;
  int    best = 0;
  double margin;
  for (f = 0; f < offsets; f++) {
    double phi = (double)f / (double)offsets * PI / 2.0;
    double d   = pair_phase(m, format, x[0][k], x[1][k], phi, 0);
    m->fls_sum[f] += d * d;
  }
  if (++m->fls_taken < m->fls_pairs) {
    return;
  }
  m->fls_busy = 0;
  for (f = 1; f < offsets; f++) {
    if (m->fls_sum[f] < m->fls_sum[best]) {
      best = f;
    }
  }
  m->fls_best = best;
  margin      = (double)m->fls_margin * 1024.0 * (2.0 * PI / 4096.0) * (2.0 * PI / 4096.0);
  if (best != 0 && m->fls_sum[0] - m->fls_sum[best] > margin) {
    rotate_rows(m, (double)best / (double)offsets * PI / 2.0);
  }
}

/* Frequency loop of the slice in doubles. Coarse: fourth power of the pairs
 * within a block, only symbols on the outer diagonal ring at unit modulus
 * and, for 16-QAM, the inner ring at half modulus. Fine: slope of the
 * unwrapped carrier phase. */
static double diagonal_scale(int format, double power) {
  if (format == 0) {
    return 1.0;
  }
  if (format == 1) {
    return power < 0.6 ? 0.5 / sqrt(0.2) : power >= 1.4 ? 1.0 / sqrt(1.8) : 0.0;
  }
  return power >= 86.0 / 42.0 ? sqrt(42.0 / 98.0) : 0.0;
}

static void freq_schedule(wsc_algo_t *m, long long clock, double step) {
  int k;
  for (k = 0; k < FREQ_QUEUE; k++) {
    if (!m->freq_queue[k].pending) {
      m->freq_queue[k].pending = 1;
      m->freq_queue[k].clock   = clock;
      m->freq_queue[k].step    = step;
      return;
    }
  }
  algo_fail("frequency step queue overflow", "freq_blocks");
}

static void freq_apply_due(wsc_algo_t *m) {
  double limit = 174763.0;
  int    k;
  for (k = 0; k < FREQ_QUEUE; k++) {
    if (m->freq_queue[k].pending && m->freq_queue[k].clock <= m->clock) {
      double word = m->freq_word + m->freq_queue[k].step;
      m->freq_word = word > limit ? limit : word < -limit ? -limit : word;
      m->freq_queue[k].pending = 0;
      m->freq_updates++;
    }
  }
}

static int freq_fine_now(const wsc_algo_t *m) {
  return m->freq_fine || m->seq_state == SEQ_HUNT || m->seq_state == SEQ_TRACK;
}

static void frequency_step(wsc_algo_t *m, cpx_t x[2][MAX_S], int format) {
  int p;
  int k;
  if (freq_fine_now(m)) {
    m->freq_acc.re = 0.0;
    m->freq_acc.im = 0.0;
    m->freq_count  = 0;
    return;
  }
  for (p = 0; p < 2; p++) {
    cpx_t previous = {0.0, 0.0};
    for (k = 0; k < m->symbols; k++) {
      double power = x[p][k].re * x[p][k].re + x[p][k].im * x[p][k].im;
      double scale = diagonal_scale(format, power);
      cpx_t  unit;
      unit.re = x[p][k].re * scale;
      unit.im = x[p][k].im * scale;
      if (k > 0 && scale != 0.0 && (previous.re != 0.0 || previous.im != 0.0)) {
        cpx_t d  = cmul_conj(unit, previous);
        cpx_t d2 = cmul(d, d);
        cpx_t d4 = cmul(d2, d2);
        m->freq_acc.re += d4.re;
        m->freq_acc.im += d4.im;
      }
      previous = unit;
    }
  }
  if (++m->freq_count < m->freq_blocks) {
    return;
  }
  if (m->freq_acc.re != 0.0 || m->freq_acc.im != 0.0) {
    /* four phase advances per symbol, then the word per T/2 sample */
    double omega = atan2(m->freq_acc.im, m->freq_acc.re) / 4.0;
    double step  = pow(2.0, -m->freq_acq_shift) * omega / (2.0 * PI) / 2.0 * 16777216.0;
    freq_schedule(m, m->clock + m->freq_delay + 1, step);
  }
  m->freq_acc.re = 0.0;
  m->freq_acc.im = 0.0;
  m->freq_count  = 0;
}

/* Fine path on the carrier phase of a block leaving the carrier recovery */
static void frequency_fine(wsc_algo_t *m, int phase) {
  if (!m->freq_en || !freq_fine_now(m)) {
    m->fine_have_previous = 0;
    m->fine_sum           = 0.0;
    m->fine_count         = 0;
    return;
  }
  if (m->fine_have_previous) {
    m->fine_sum += (double)(((phase - m->fine_previous + 64) & 127) - 64);
    if (++m->fine_count == m->freq_blocks) {
      double step = m->fine_sum * 65536.0 / (double)(m->symbols * m->freq_blocks) *
                    pow(2.0, -m->freq_track_shift);
      /* the carrier output of the slice is 24 clocks behind this model's */
      freq_schedule(m, m->clock + 24 + 3, step);
      m->fine_sum   = 0.0;
      m->fine_count = 0;
    }
  }
  m->fine_previous      = phase;
  m->fine_have_previous = 1;
}

/* Re-initialization: row 0 centred, row 1 its orthogonal complement, with
 * the time reversal of the taps */
static void reinitialize(wsc_algo_t *m) {
  int t;
  int last = m->taps - 1;
  shift_row(m, 0, centring_shift(m));
  for (t = 0; t < m->taps; t++) {
    m->acc[1][0][t].re = -m->acc[0][1][last - t].re;
    m->acc[1][0][t].im = m->acc[0][1][last - t].im;
    m->acc[1][1][t].re = m->acc[0][0][last - t].re;
    m->acc[1][1][t].im = -m->acc[0][0][last - t].im;
  }
  m->epoch++;
  m->reinits++;
  operation_applied(m);
}

/* |det|^2 of the centre-tap matrix against 2^-sing_shift times the product
 * of the row powers, every sing_period blocks */
static void singularity_step(wsc_algo_t *m) {
  int    c = (m->taps - 1) / 2;
  cpx_t  a = m->acc[0][0][c];
  cpx_t  b = m->acc[0][1][c];
  cpx_t  d = m->acc[1][0][c];
  cpx_t  e = m->acc[1][1][c];
  cpx_t  ae;
  cpx_t  bd;
  double det;
  double rows;
  int    t;
  /* the tap sum is the response at zero frequency, which a T/2 butterfly can
   * make singular while its centre tap alone is not */
  if (m->sing_sum) {
    memset(&a, 0, sizeof(a));
    b = d = e = a;
    for (t = 0; t < m->taps; t++) {
      a.re += m->acc[0][0][t].re;
      a.im += m->acc[0][0][t].im;
      b.re += m->acc[0][1][t].re;
      b.im += m->acc[0][1][t].im;
      d.re += m->acc[1][0][t].re;
      d.im += m->acc[1][0][t].im;
      e.re += m->acc[1][1][t].re;
      e.im += m->acc[1][1][t].im;
    }
  }
  if (m->blocks % m->sing_period != 0) {
    return;
  }
  ae   = cmul(a, e);
  bd   = cmul(b, d);
  det  = (ae.re - bd.re) * (ae.re - bd.re) + (ae.im - bd.im) * (ae.im - bd.im);
  rows = (a.re * a.re + a.im * a.im + b.re * b.re + b.im * b.im) *
         (d.re * d.re + d.im * d.im + e.re * e.re + e.im * e.im);
  if (det < rows / (double)(1 << m->sing_shift)) {
    if (++m->sing_run >= m->sing_checks) {
      reinitialize(m);
      m->sing_run = 0;
    }
  } else {
    m->sing_run = 0;
  }
}

/* Timed acquisition sequence: plain CMA, CMA-QAM, DPC, false-lock search,
 * settle, then MDDA. The pilot hunt is not modelled. */
static void sequencer_step(wsc_algo_t *m) {
  m->seq_blocks++;
  switch (m->seq_state) {
    case SEQ_CMA:
      if (m->blind_blocks >= m->cma_blocks) {
        m->seq_state  = SEQ_QAM;
        m->seq_blocks = 0;
      }
      break;
    case SEQ_QAM:
      if (m->seq_blocks >= m->seq_qam_blocks) {
        m->seq_state  = SEQ_DPC;
        m->seq_blocks = 0;
        m->dpc_en     = 1;
      }
      break;
    case SEQ_DPC:
      if (m->seq_blocks >= m->seq_dpc_blocks) {
        m->seq_state  = SEQ_SEARCH;
        m->seq_blocks = 0;
        fls_begin(m);
      }
      break;
    case SEQ_SEARCH:
      if (!m->fls_busy) {
        m->seq_state  = SEQ_SETTLE;
        m->seq_blocks = 0;
      }
      break;
    case SEQ_SETTLE:
      if (m->seq_track && m->seq_blocks >= m->seq_settle_blocks) {
        m->seq_state  = SEQ_HUNT;
        m->seq_blocks = 0;
      }
      break;
    case SEQ_HUNT:
      if (m->seq_blocks >= m->seq_hunt_blocks) {
        m->seq_state  = SEQ_TRACK;
        m->seq_blocks = 0;
        m->mode       = 1;
        m->dpc_en     = 0;
      }
      break;
    default:
      break;
  }
}

/* ============================================================================
 * Blind phase search
 * ============================================================================ */

static double dim_distance(int format, double y, int clamp) {
  int    count = levels_of(format);
  double a     = level_step_of(format);
  int    n     = (int)floor((y / a + (double)(count - 1)) / 2.0 + 0.5);
  double d;
  if (n < 0) {
    n = 0;
  }
  if (n > count - 1) {
    n = count - 1;
  }
  d = y - (double)(2 * n - (count - 1)) * a;
  d = d * d;
  if (clamp && d > 255.0 / 256.0) {
    d = 255.0 / 256.0;
  }
  return d;
}

static void group_sums(wsc_algo_t *m, look_t *slot) {
  int g;
  int i;
  int k;
  int p;
  for (g = 0; g < m->symbols / 4; g++) {
    for (i = 0; i < PHASES; i++) {
      double phi = (double)(i - 16) * PI / 64.0;
      for (p = 0; p < 2; p++) {
        double sum = 0.0;
        for (k = 4 * g; k < 4 * g + 4; k++) {
          cpx_t y = rotate(slot->x[p][k], phi);
          sum += dim_distance(slot->format, y.re, m->dist_clamp) +
                 dim_distance(slot->format, y.im, m->dist_clamp);
        }
        slot->group_sum[p][g][i] = sum;
      }
    }
  }
}

/* Group sum of estimator c: both polarizations, or polarization c alone when
 * the carriers are separate */
static void estimator_sum(const wsc_algo_t *m, const look_t *slot, int g, int c, double *sum) {
  int i;
  for (i = 0; i < PHASES; i++) {
    sum[i] = m->separate_carrier ? slot->group_sum[c][g][i]
                                 : slot->group_sum[0][g][i] + slot->group_sum[1][g][i];
  }
}

/* Window sums of group g of the block in look slot `own`, then the decision,
 * unwrapping and rotation of its symbols, for estimator c */
static void carrier_estimate(wsc_algo_t *m, int own, int g, int c, cpx_t z[2][MAX_S]) {
  look_t *block  = &m->look[own];
  int     groups = m->symbols / 4;
  int     half   = block->half;
  double  window[PHASES];
  double  sum[PHASES];
  int     taken  = 0;
  int     best   = 0;
  int     delta;
  int     phase;
  int     i;
  int     h;
  int     k;
  int     p;

  estimator_sum(m, block, g, c, window);
  for (h = 0; h < half && h < m->history_count[c]; h++) {
    for (i = 0; i < PHASES; i++) {
      window[i] += m->history[c][h][i];
    }
  }

  /* following groups: own block, then blocks of the next A clocks up to the
   * first idle clock */
  for (h = g + 1; h < groups && taken < half; h++, taken++) {
    estimator_sum(m, block, h, c, sum);
    for (i = 0; i < PHASES; i++) {
      window[i] += sum[i];
    }
  }
  for (k = 1; k <= m->lookahead && taken < half; k++) {
    look_t *next = &m->look[(own + k) % LOOK_RING];
    if (!next->valid) {
      break;
    }
    for (h = 0; h < groups && taken < half; h++, taken++) {
      estimator_sum(m, next, h, c, sum);
      for (i = 0; i < PHASES; i++) {
        window[i] += sum[i];
      }
    }
  }

  for (i = 1; i < PHASES; i++) {
    if (window[i] < window[best]) {
      best = i;
    }
  }

  /* group history, newest first */
  for (h = HISTORY_MAX - 1; h > 0; h--) {
    memcpy(m->history[c][h], m->history[c][h - 1], sizeof(m->history[c][h]));
  }
  estimator_sum(m, block, g, c, m->history[c][0]);
  if (m->history_count[c] < HISTORY_MAX) {
    m->history_count[c]++;
  }

  delta = best - m->previous_index[c];
  if (delta > 16) {
    m->quadrant[c] = (m->quadrant[c] + 3) & 3;
  } else if (delta < -16) {
    m->quadrant[c] = (m->quadrant[c] + 1) & 3;
  }
  m->previous_index[c] = best;
  phase = (best - 16 + 32 * m->quadrant[c]) & 127;
  if (c == 0) {
    m->last_index = best;
    m->last_phase = phase;
  }

  for (p = 0; p < 2; p++) {
    if (m->separate_carrier && p != c) {
      continue;
    }
    for (k = 4 * g; k < 4 * g + 4; k++) {
      z[p][k] = rotate(block->x[p][k], (double)phase * PI / 64.0);
    }
  }
}

/* ============================================================================
 * Max-log demapper
 * ============================================================================ */

static void demap_dim(int format, double y, int *code, double *lambda) {
  int    count = levels_of(format);
  int    bits  = dim_bits_of(format);
  double a     = level_step_of(format);
  int    b;
  int    n;
  *code = 0;
  for (b = 0; b < bits; b++) {
    double best[2] = {1e300, 1e300};
    for (n = 0; n < count; n++) {
      double d   = y - (double)(2 * n - (count - 1)) * a;
      int    bit = (dim_code[format][n] >> b) & 1;
      if (d * d < best[bit]) {
        best[bit] = d * d;
      }
    }
    lambda[b] = (best[1] - best[0]) / (4.0 * a);
    if (lambda[b] < 0.0) {
      *code |= 1 << b;
    }
  }
}

static void demap(wsc_algo_t *m, cpx_t z[2][MAX_S], int format, int *hard, double *llr) {
  int bits = dim_bits_of(format);
  int p;
  int k;
  int b;
  for (p = 0; p < 2; p++) {
    /* slice LLR units: Lambda in Z units (unit amplitude 128) times SCALE/256 */
    double unit = 128.0 * (double)m->llr_scale[p] / 256.0;
    for (k = 0; k < m->symbols; k++) {
      int    code_re;
      int    code_im;
      double lambda_re[3];
      double lambda_im[3];
      int    base = (p * SYMBOL_STRIDE + k) * LANES;
      demap_dim(format, z[p][k].re, &code_re, lambda_re);
      demap_dim(format, z[p][k].im, &code_im, lambda_im);
      hard[p * SYMBOL_STRIDE + k] = code_re | code_im << bits;
      for (b = 0; b < bits; b++) {
        llr[base + b]        = lambda_re[b] * unit;
        llr[base + bits + b] = lambda_im[b] * unit;
      }
    }
  }
}

/* ============================================================================
 * Clock
 * ============================================================================ */

void algo_clock(wsc_algo_t *m, int in_valid, const int *in_re, const int *in_im, int format,
                int *out_valid, int *hard, double *llr, int *out_format) {
  look_t *slot = &m->look[m->clock % LOOK_RING];
  int     own;
  int     g;

  memset(hard, 0, 2 * SYMBOL_STRIDE * sizeof(int));
  memset(llr, 0, 2 * SYMBOL_STRIDE * LANES * sizeof(double));
  *out_valid  = 0;
  *out_format = 0;

  freq_apply_due(m);
  slot->valid = in_valid != 0;
  if (in_valid) {
    cpx_t raw[2][2 * MAX_S];
    cpx_t r[2][MAX_T + 2 * MAX_S];
    int   two_s = 2 * m->symbols;
    int   pol;
    int   n;
    int   i;

    if (format < 0 || format > 2) {
      algo_fail("illegal block format", "format");
    }
    ingress(m, in_re, in_im, raw);
    for (pol = 0; pol < 2; pol++) {
      for (n = 0; n < m->taps; n++) {
        r[pol][n] = m->tail[pol][n];
      }
      for (n = 0; n < two_s; n++) {
        r[pol][m->taps + n].re = raw[pol][n].re / 32.0;
        r[pol][m->taps + n].im = raw[pol][n].im / 32.0;
      }
      for (n = 0; n < m->taps; n++) {
        m->tail[pol][n] = r[pol][two_s + n];
      }
    }

    updates_apply_due(m);
    butterfly(m, r, slot->x);
    memcpy(m->last_x, slot->x, sizeof(m->last_x));
    slot->format = format;
    slot->half   = m->half;
    group_sums(m, slot);
    m->last_dpc = block_dpc(m, slot->x, format);
    if (m->adapt_en) {
      if (m->mode == 1) {
        dd_update(m, slot, r, slot->x, format);
      } else {
        blind_update(m, r, slot->x, format);
      }
      m->cma_pos = (m->cma_pos + 1) % CMA_WINDOW;
      if (m->cma_fill < CMA_WINDOW) {
        m->cma_fill++;
      }
    }
    if (m->fls_busy) {
      false_lock_step(m, slot->x, format);
    }
    if (m->sing_en) {
      singularity_step(m);
    }
    if (m->freq_en && m->blocks >= m->freq_start) {
      frequency_step(m, slot->x, format);
    }
    if (m->mode == 0) {
      m->blind_blocks++;
    }
    if (m->seq_en) {
      sequencer_step(m);
    }
    for (i = 0; i < 4; i++) {
      m->slot[i] = (m->slot[i] + m->step) % m->symbols;
    }
    m->blocks++;
  } else {
    updates_apply_due(m);
    agc_apply_due(m);
  }

  /* carrier recovery and demapping of the block of A clocks ago */
  own = (int)((m->clock + LOOK_RING - m->lookahead) % LOOK_RING);
  if (m->clock >= m->lookahead && m->look[own].valid) {
    cpx_t z[2][MAX_S];
    for (g = 0; g < m->symbols / 4; g++) {
      carrier_estimate(m, own, g, 0, z);
      if (m->separate_carrier) {
        carrier_estimate(m, own, g, 1, z);
      }
    }
    demap(m, z, m->look[own].format, hard, llr);
    frequency_fine(m, m->last_phase);
    *out_valid  = 1;
    *out_format = m->look[own].format;
  }
  m->clock++;
}

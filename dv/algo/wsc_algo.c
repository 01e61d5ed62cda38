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
#define UPDATE_RING  32
#define AGC_RING     32
#define HISTORY_MAX  4
#define CMA_WINDOW   64
#define SAMPLE_STRIDE 32
#define SYMBOL_STRIDE 16
#define LANES        6

typedef struct {
  double re;
  double im;
} cpx_t;

typedef struct {
  long long apply_clock;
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
  int          slot_pattern;
  int          step;
  int          half;
  int          adapt_en;
  int          agc_en;
  int          agc_target;
  int          agc_shift;
  int          agc_window;
  int          freq_word;
  int          llr_scale[2];
  int          dist_clamp;
  long long    single_ring_blocks;

  long long    clock;

  /* ingress */
  long long    phase_acc;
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
  {"mu_shift", 0, 16},        {"leak", 0, 31},          {"slot", 0, 0xFFFF},
  {"step", 0, 15},            {"half", 0, 4},           {"adapt_en", 0, 1},
  {"agc_en", 0, 1},           {"agc_target", 0, 65535}, {"agc_shift", 0, 15},
  {"agc_window", 0, 7},       {"freq_word", -8388608, 8388607},
  {"llr_scale_x", 0, 255},    {"llr_scale_y", 0, 255},  {"dist_clamp", 0, 1},
  {"separate_carrier", 0, 1}, {"single_ring_blocks", 0, 2000000000},
};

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
  if (!strcmp(key, "single_ring_blocks")) m->single_ring_blocks = v;
}

void algo_set_coef(wsc_algo_t *m, int p, int q, int t, double re, double im) {
  if (p < 0 || p > 1 || q < 0 || q > 1 || t < 0 || t >= m->taps) {
    algo_fail("coefficient index out of range", "set_coef");
  }
  m->acc[p][q][t].re = re;
  m->acc[p][q][t].im = im;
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
      long long theta = (m->phase_acc + (long long)n * m->freq_word) & 0xFFFFFF;
      cpx_t     x;
      x.re = in_re[pol * SAMPLE_STRIDE + n];
      x.im = in_im[pol * SAMPLE_STRIDE + n];
      r[pol][n] = rotate(x, 2.0 * PI * (double)theta / 16777216.0);
      r[pol][n].re *= m->gain[pol];
      r[pol][n].im *= m->gain[pol];
      m->agc_sum[pol] += r[pol][n].re * r[pol][n].re + r[pol][n].im * r[pol][n].im;
    }
  }
  m->phase_acc = (m->phase_acc + (long long)two_s * m->freq_word) & 0xFFFFFF;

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

static void updates_apply_due(wsc_algo_t *m) {
  while (m->update_count > 0 &&
         m->update_queue[m->update_head].apply_clock <= m->clock) {
    const update_t *u = &m->update_queue[m->update_head];
    double          leak = m->leak ? pow(2.0, -m->leak) : 0.0;
    int             p;
    int             q;
    int             t;
    for (p = 0; p < 2; p++) {
      for (q = 0; q < 2; q++) {
        for (t = 0; t < m->taps; t++) {
          cpx_t *a = &m->acc[p][q][t];
          a->re += u->step[p][q][t].re - leak * a->re;
          a->im += u->step[p][q][t].im - leak * a->im;
        }
      }
    }
    m->update_head = (m->update_head + 1) % UPDATE_RING;
    m->update_count--;
    m->updates++;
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

static void cma_update(wsc_algo_t *m, cpx_t r[2][MAX_T + 2 * MAX_S], cpx_t x[2][MAX_S],
                       int format) {
  update_t *u;
  double    gain = pow(2.0, -m->mu_shift);
  double    error_sum = 0.0;
  int       i;
  int       p;
  int       q;
  int       t;

  if (m->update_count == UPDATE_RING) {
    algo_fail("update queue overflow", "cma");
  }
  u = &m->update_queue[(m->update_head + m->update_count) % UPDATE_RING];
  memset(u->step, 0, sizeof(u->step));
  for (i = 0; i < 4; i++) {
    int k = m->slot[i] % m->symbols;
    for (p = 0; p < 2; p++) {
      double power = x[p][k].re * x[p][k].re + x[p][k].im * x[p][k].im;
      double delta = m->blocks < m->single_ring_blocks ? godard_radius[format] - power
                                                       : nearest_ring(format, power);
      cpx_t  e;
      e.re = delta * x[p][k].re;
      e.im = delta * x[p][k].im;
      error_sum += fabs(delta);
      for (q = 0; q < 2; q++) {
        for (t = 0; t < m->taps; t++) {
          cpx_t g = cmul_conj(e, r[q][m->taps + 2 * k + 1 - t]);
          u->step[p][q][t].re += gain * g.re;
          u->step[p][q][t].im += gain * g.im;
        }
      }
    }
  }
  u->apply_clock = m->clock + WSC_ALGO_UPDATE_CLOCKS;
  m->update_count++;

  m->cma_window[m->cma_pos] = error_sum / 8.0;
  m->cma_pos = (m->cma_pos + 1) % CMA_WINDOW;
  if (m->cma_fill < CMA_WINDOW) {
    m->cma_fill++;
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
    if (m->adapt_en) {
      cma_update(m, r, slot->x, format);
    }
    for (i = 0; i < 4; i++) {
      m->slot[i] = (m->slot[i] + m->step) % m->symbols;
    }
    slot->format = format;
    slot->half   = m->half;
    group_sums(m, slot);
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
    *out_valid  = 1;
    *out_format = m->look[own].format;
  }
  m->clock++;
}

/* =============================================================================
 * wsc_model_freq.c: frequency estimator stage model
 * ============================================================================= */

#include "wsc_model_freq.h"

#include "wsc_model_arith.h"

#include <stdlib.h>
#include <string.h>

#define PIPE_DEPTH      WSC_FREQ_B_LAT
#define ENGINE_BUSY     14
#define ENGINE_DONE     16
#define CORDIC_STEPS    14
#define ENGINE_SLOTS    2

typedef struct {
  int     valid;
  int64_t re;
  int64_t im;
} block_sum_t;

struct wsc_freq {
  int         symbols;
  int         log_symbols;
  long long   clock;

  /* coarse path */
  block_sum_t pipe[PIPE_DEPTH];
  int         coarse_count;
  int64_t     coarse_re;
  int64_t     coarse_im;
  int         result_valid;
  int64_t     result_re;
  int64_t     result_im;
  /* The engine is a pipeline: a result accepted 15 or 16 clocks after the
   * last one enters while that one is still in flight */
  int         engine_active[ENGINE_SLOTS];
  long long   engine_start[ENGINE_SLOTS];
  int         engine_angle[ENGINE_SLOTS];
  long long   last_accept;
  int         step_coarse_valid;
  int32_t     step_coarse;

  /* fine path */
  int         fine_have_previous;
  int         fine_previous;
  int         fine_count;
  int32_t     fine_sum;
  int         fine_result_valid;
  int32_t     fine_result;
  int         fine_result_window;
  int         step_fine_valid;
  int32_t     step_fine;

  /* loop */
  int32_t     word;
  int         sat;
  int         sat_previous;

  long long   steps_applied;
  long long   results_dropped;
};

static const int atan_table[CORDIC_STEPS] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                             81,   41,   20,   10,   5,   3,    1};

/* ============================================================================
 * Arithmetic
 * ============================================================================ */

static int64_t floor_shift(int64_t v, int k) {
  if (k <= 0) {
    return v * ((int64_t)1 << -k);
  }
  return v >= 0 ? v >> k : -((-v + ((int64_t)1 << k) - 1) >> k);
}

int wsc_freq_atan(int i) {
  return i >= 0 && i < CORDIC_STEPS ? atan_table[i] : 0;
}

/* Ring gate of a reduced symbol power: G, or 0 when the symbol does not
 * qualify. The inner 16-QAM ring is scaled to half modulus, so its larger
 * phase noise weighs less. */
static int ring_gain(int format, int64_t power) {
  if (format == WSC_FMT_QPSK) {
    return 64;
  }
  if (format == WSC_FMT_QAM16) {
    return power < 614 ? 72 : power >= 1434 ? 48 : 0;
  }
  return power >= 2097 ? 42 : 0;
}

static void square_step(int64_t in_re, int64_t in_im, int64_t *out_re, int64_t *out_im) {
  *out_re = wsc_sat(wsc_rnd(in_re * in_re - in_im * in_im, 7), 12);
  *out_im = wsc_sat(wsc_rnd(2 * in_re * in_im, 7), 12);
}

void wsc_freq_block_sum(int format, int symbols, const wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS],
                        int64_t *sum_re, int64_t *sum_im) {
  wsc_xtag_t tag;
  memset(&tag, 0, sizeof(tag));
  tag.format      = format;
  tag.format_prev = format;
  wsc_freq_block_sum_tag(&tag, symbols, x, sum_re, sum_im);
}

void wsc_freq_block_sum_tag(const wsc_xtag_t *tag, int symbols,
                            const wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS], int64_t *sum_re,
                            int64_t *sum_im) {
  int p;
  int k;
  *sum_re = 0;
  *sum_im = 0;
  for (p = 0; p < WSC_NUM_POL; p++) {
    int64_t w_re[WSC_MAX_SYMBOLS];
    int64_t w_im[WSC_MAX_SYMBOLS];
    int     qualified[WSC_MAX_SYMBOLS];
    for (k = 0; k < symbols; k++) {
      int64_t v_re  = wsc_sat(wsc_rnd(x[p][k].re, 2), 8);
      int64_t v_im  = wsc_sat(wsc_rnd(x[p][k].im, 2), 8);
      int     gain  = ring_gain(wsc_symbol_format(tag, k), v_re * v_re + v_im * v_im);
      qualified[k] = gain != 0;
      w_re[k]      = wsc_sat(wsc_rnd(v_re * gain, 5), 9);
      w_im[k]      = wsc_sat(wsc_rnd(v_im * gain, 5), 9);
    }
    for (k = 1; k < symbols; k++) {
      int64_t u_re = w_re[k] * w_re[k - 1] + w_im[k] * w_im[k - 1];
      int64_t u_im = w_im[k] * w_re[k - 1] - w_re[k] * w_im[k - 1];
      int64_t u1_re = wsc_sat(wsc_rnd(u_re, 5), 12);
      int64_t u1_im = wsc_sat(wsc_rnd(u_im, 5), 12);
      int64_t u2_re;
      int64_t u2_im;
      int64_t u4_re;
      int64_t u4_im;
      square_step(u1_re, u1_im, &u2_re, &u2_im);
      square_step(u2_re, u2_im, &u4_re, &u4_im);
      if (qualified[k] && qualified[k - 1]) {
        *sum_re += u4_re;
        *sum_im += u4_im;
      }
    }
  }
}

int wsc_freq_angle(int64_t c_re, int64_t c_im) {
  int64_t x;
  int64_t y;
  int64_t z;
  int     k;
  int     i;
  for (k = -15;; k++) {
    x = floor_shift(c_re, k);
    y = floor_shift(c_im, k);
    if (x >= -32768 && x <= 32767 && y >= -32768 && y <= 32767) {
      break;
    }
  }
  if (x < 0) {
    x = -x;
    y = -y;
    z = 32768;
  } else {
    z = 0;
  }
  for (i = 0; i < CORDIC_STEPS; i++) {
    int64_t nx;
    int64_t ny;
    if (y >= 0) {
      nx = x + floor_shift(y, i);
      ny = y - floor_shift(x, i);
      z += atan_table[i];
    } else {
      nx = x - floor_shift(y, i);
      ny = y + floor_shift(x, i);
      z -= atan_table[i];
    }
    x = nx;
    y = ny;
    z &= 0xFFFF;
  }
  return z >= 32768 ? (int)(z - 65536) : (int)z;
}

/* ============================================================================
 * Life cycle
 * ============================================================================ */

static void reset_stage(wsc_freq_t *s) {
  int symbols = s->symbols;
  int log_symbols = s->log_symbols;
  memset(s, 0, sizeof(*s));
  s->symbols     = symbols;
  s->log_symbols = log_symbols;
  s->last_accept = -1000;
}

wsc_freq_t *wsc_freq_new(int symbols) {
  wsc_freq_t *s;
  if (symbols != 16 && symbols != 4) {
    return NULL;
  }
  s = (wsc_freq_t *)calloc(1, sizeof(*s));
  if (s == NULL) {
    return NULL;
  }
  s->symbols     = symbols;
  s->log_symbols = symbols == 16 ? 4 : 2;
  reset_stage(s);
  return s;
}

void wsc_freq_free(wsc_freq_t *stage) {
  free(stage);
}

void wsc_freq_held(const wsc_freq_t *s, wsc_freq_out_t *out) {
  out->freq_word   = s->word;
  out->freq_sat    = s->sat;
  out->ev_freq_sat = s->sat && !s->sat_previous;
}

void wsc_freq_state(const wsc_freq_t *s, wsc_freq_state_t *state) {
  memset(state, 0, sizeof(*state));
  state->coarse_count       = s->coarse_count;
  state->coarse_re          = s->coarse_re;
  state->coarse_im          = s->coarse_im;
  state->result_valid       = s->result_valid;
  state->result_re          = s->result_valid ? s->result_re : 0;
  state->result_im          = s->result_valid ? s->result_im : 0;
  state->step_coarse_valid  = s->step_coarse_valid;
  state->step_coarse        = s->step_coarse_valid ? s->step_coarse : 0;
  state->fine_count         = s->fine_count;
  state->fine_sum           = s->fine_sum;
  state->fine_have_previous = s->fine_have_previous;
  state->step_fine_valid    = s->step_fine_valid;
  state->step_fine          = s->step_fine_valid ? s->step_fine : 0;
  state->steps_applied      = s->steps_applied;
  state->results_dropped    = s->results_dropped;
}

/* ============================================================================
 * Clock
 * ============================================================================ */

void wsc_freq_step(wsc_freq_t *s, const wsc_freq_in_t *in, wsc_freq_out_t *out) {
  long long   t       = s->clock;
  int         restart = in->hold || in->cfg_commit || in->clear;
  int         window  = 1 << in->freq_window;
  block_sum_t entry;
  int32_t     word_next;
  int         sat_next;
  int         result_valid_next = 0;
  int64_t     result_re_next    = 0;
  int64_t     result_im_next    = 0;
  int         step_coarse_valid_next = 0;
  int32_t     step_coarse_next       = 0;
  int         step_fine_valid_next   = 0;
  int32_t     step_fine_next         = 0;
  int         fine_result_valid_next = 0;
  int         k;

  if (!in->rst_n) {
    reset_stage(s);
    wsc_freq_held(s, out);
    return;
  }
  wsc_freq_held(s, out);

  /* loop register */
  word_next = s->word;
  sat_next  = s->sat;
  if (in->clear) {
    word_next = 0;
    sat_next  = 0;
  } else if (!in->freq_auto) {
    word_next = in->freq_word;
    sat_next  = 0;
  } else {
    int     valid = in->fine ? s->step_fine_valid : s->step_coarse_valid;
    int32_t step  = in->fine ? s->step_fine : s->step_coarse;
    if (valid && !in->hold) {
      int64_t sum = (int64_t)s->word + step;
      sat_next  = sum > WSC_FREQ_LIMIT || sum < -WSC_FREQ_LIMIT;
      word_next = (int32_t)(sum > WSC_FREQ_LIMIT ? WSC_FREQ_LIMIT
                            : sum < -WSC_FREQ_LIMIT ? -WSC_FREQ_LIMIT : sum);
      s->steps_applied++;
    }
  }

  /* coarse window, block sum held at clock 18 of its block */
  entry = s->pipe[PIPE_DEPTH - 1];
  if (restart) {
    s->coarse_count = 0;
    s->coarse_re    = 0;
    s->coarse_im    = 0;
  } else if (entry.valid) {
    s->coarse_re += entry.re;
    s->coarse_im += entry.im;
    if (++s->coarse_count == window) {
      result_valid_next = 1;
      result_re_next    = s->coarse_re;
      result_im_next    = s->coarse_im;
      s->coarse_count   = 0;
      s->coarse_re      = 0;
      s->coarse_im      = 0;
    }
  }

  /* angle engine */
  for (k = 0; k < ENGINE_SLOTS; k++) {
    if (s->engine_active[k] && t == s->engine_start[k] + ENGINE_DONE) {
      step_coarse_valid_next = 1;
      step_coarse_next = (int32_t)wsc_rnd((int64_t)s->engine_angle[k] * 32, in->freq_acq_shift);
      s->engine_active[k] = 0;
    }
  }
  if (s->result_valid) {
    if ((s->result_re != 0 || s->result_im != 0) && t - s->last_accept > ENGINE_BUSY) {
      k = 0;
      while (k < ENGINE_SLOTS - 1 && s->engine_active[k]) {
        k++;
      }
      s->engine_active[k] = 1;
      s->engine_start[k]  = t;
      s->engine_angle[k]  = wsc_freq_angle(s->result_re, s->result_im);
      s->last_accept      = t;
    } else {
      s->results_dropped++;
    }
  }

  /* fine path */
  if (s->fine_result_valid) {
    step_fine_valid_next = 1;
    step_fine_next = (int32_t)wsc_rnd((int64_t)s->fine_result << (16 - s->log_symbols),
                                      s->fine_result_window + in->freq_track_shift);
  }
  if (restart) {
    s->fine_count         = 0;
    s->fine_sum           = 0;
    s->fine_have_previous = 0;
  } else if (in->phase_valid) {
    if (s->fine_have_previous) {
      int d = ((in->phase - s->fine_previous + 64) & 127) - 64;
      s->fine_sum += d;
      if (++s->fine_count == window) {
        fine_result_valid_next = 1;
        s->fine_result         = s->fine_sum;
        s->fine_result_window  = in->freq_window;
        s->fine_count          = 0;
        s->fine_sum            = 0;
      }
    }
    s->fine_previous      = in->phase & 127;
    s->fine_have_previous = 1;
  }

  /* block sum pipeline */
  for (k = PIPE_DEPTH - 1; k > 0; k--) {
    s->pipe[k] = s->pipe[k - 1];
  }
  memset(&s->pipe[0], 0, sizeof(s->pipe[0]));
  if (in->x_valid) {
    s->pipe[0].valid = 1;
    wsc_freq_block_sum_tag(&in->x_tag, s->symbols, in->x, &s->pipe[0].re, &s->pipe[0].im);
  }

  /* registers */
  s->sat_previous      = s->sat;
  s->word              = word_next;
  s->sat               = sat_next;
  s->result_valid      = result_valid_next;
  s->result_re         = result_re_next;
  s->result_im         = result_im_next;
  s->step_coarse_valid = step_coarse_valid_next;
  s->step_coarse       = step_coarse_next;
  s->step_fine_valid   = step_fine_valid_next;
  s->step_fine         = step_fine_next;
  s->fine_result_valid = fine_result_valid_next;

  /* soft reset empties the pipelines and the angle engine */
  if (in->clear) {
    memset(s->pipe, 0, sizeof(s->pipe));
    s->result_valid      = 0;
    memset(s->engine_active, 0, sizeof(s->engine_active));
    s->last_accept       = -1000;
    s->step_coarse_valid = 0;
    s->step_fine_valid   = 0;
    s->fine_result_valid = 0;
  }
  s->clock++;
}

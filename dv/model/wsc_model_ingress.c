/* =============================================================================
 * wsc_model_ingress.c: ingress model with AGC and loss of signal
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model_arith.h"
#include "wsc_model_units.h"

/* Clocks from the input register (c + 1) to the ingress output (c + 6) */
#define R_DEPTH   (WSC_INGRESS_LAT - 1)
/* Clocks from the input register to the AGC update clock (c + 10) */
#define AGC_DEPTH (WSC_AGC_LAT - 1)
/* Clocks from the input port (c) to the detector step (c + 3) */
#define LOS_DEPTH WSC_LOS_STEP_LAT

#define GAIN_ACC_MAX ((1 << 20) - 1)
#define GAIN_UNITY   65536
#define COUNT_MAX    65535

typedef struct {
  int        valid;
  wsc_cplx_t r[WSC_NUM_POL][WSC_MAX_SAMPLES];
  int        format;
  int        format_prev;
  int        format_lane;
  int        frame_start;
  int        sat;
} r_record_t;

typedef struct {
  int        done;
  int64_t    mean[WSC_NUM_POL];
  int        target;
  int        shift;
} agc_record_t;

typedef struct {
  int        valid;
  int64_t    power;
} los_record_t;

struct wsc_ingress {
  int          symbols;

  /* Input register */
  int          in_valid;
  wsc_cplx_t   in[WSC_NUM_POL][WSC_MAX_SAMPLES];
  int          in_format;
  int          in_format_prev;
  int          in_format_lane;
  int          in_frame_start;

  /* Oscillator and gain */
  uint32_t     phase;
  int32_t      gain_acc[WSC_NUM_POL];

  /* AGC window */
  int          window_count;
  int64_t      window_sum[WSC_NUM_POL];

  /* Loss-of-signal detector */
  int          idle;
  int          run;
  int          fast;
  int          debounce;
  int          los;
  int          good;

  r_record_t   r_line[R_DEPTH];
  agc_record_t agc_line[AGC_DEPTH];
  los_record_t los_line[LOS_DEPTH];
};

/* =============================================================================
 * State
 * ============================================================================= */

static void ingress_reset(wsc_ingress_t *s)
{
  s->in_valid       = 0;
  memset(s->in, 0, sizeof(s->in));
  s->in_format      = 0;
  s->in_format_prev = 0;
  s->in_format_lane = 0;
  s->in_frame_start = 0;
  s->phase          = 0;
  s->gain_acc[0]    = GAIN_UNITY;
  s->gain_acc[1]    = GAIN_UNITY;
  s->window_count   = 0;
  s->window_sum[0]  = 0;
  s->window_sum[1]  = 0;
  s->idle           = 0;
  s->run            = 0;
  s->fast           = 0;
  s->debounce       = 0;
  s->los            = 0;
  s->good           = 0;
  memset(s->r_line, 0, sizeof(s->r_line));
  memset(s->agc_line, 0, sizeof(s->agc_line));
  memset(s->los_line, 0, sizeof(s->los_line));
}

wsc_ingress_t *wsc_ingress_new(int symbols)
{
  wsc_ingress_t *s = (wsc_ingress_t *)calloc(1, sizeof(wsc_ingress_t));

  if (s == NULL) {
    return NULL;
  }
  s->symbols = symbols;
  ingress_reset(s);
  return s;
}

void wsc_ingress_free(wsc_ingress_t *unit)
{
  free(unit);
}

/* =============================================================================
 * Loss-of-signal step
 * ============================================================================= */

static void los_step(wsc_ingress_t *s, const wsc_cfg_t *cfg, const los_record_t *port,
                     wsc_ingress_out_t *out)
{
  int v    = port->valid;
  int lo   = v && port->power < (int64_t)cfg->los_thresh * 4 * s->symbols;
  int fire;

  /* Idle and run counts */
  if (v) {
    s->idle = 0;
    s->run  = lo ? (s->run + 1 > 2 ? 2 : s->run + 1) : 0;
  } else {
    s->idle = s->idle + 1 > COUNT_MAX ? COUNT_MAX : s->idle + 1;
  }

  fire = (v && lo && s->run >= (cfg->fast_two ? 2 : 1)) ||
         (!v && cfg->gap_limit != 0 && s->idle == cfg->gap_limit);

  if (!s->los) {
    /* Fast loss and debounce */
    if (fire && !s->fast) {
      s->fast           = 1;
      out->ev_fast_loss = 1;
    } else if (v && !lo) {
      s->fast = 0;
    }
    s->debounce = s->fast ? (s->debounce + 1 > COUNT_MAX ? COUNT_MAX : s->debounce + 1) : 0;
    if (s->fast && s->debounce >= cfg->los_debounce) {
      s->los          = 1;
      s->good         = 0;
      out->ev_los_set = 1;
    }
  } else {
    /* Resume */
    if (v) {
      s->good = lo ? 0 : (s->good + 1 > COUNT_MAX ? COUNT_MAX : s->good + 1);
    }
    if (s->good >= cfg->resume_blocks) {
      s->los            = 0;
      s->fast           = 0;
      s->debounce       = 0;
      out->ev_los_clear = 1;
    }
  }
}

/* =============================================================================
 * Derotation and gain
 * ============================================================================= */

static void derotate(const wsc_ingress_t *s, const wsc_cfg_t *cfg, r_record_t *rec, int64_t *power)
{
  int n2 = 2 * s->symbols;
  int p;
  int n;

  for (p = 0; p < WSC_NUM_POL; p++) {
    int64_t gain = s->gain_acc[p] >> 8;
    power[p] = 0;
    for (n = 0; n < n2; n++) {
      uint32_t theta = (s->phase + (uint32_t)n * (uint32_t)cfg->freq_word) & 0xFFFFFFu;
      int index      = (int)(wsc_rnd((int64_t)theta, 14) & 1023);
      int64_t c_re   = wsc_rnd(gain * wsc_tab_cos(index), 8);
      int64_t c_im   = wsc_rnd(-gain * wsc_tab_sin(index), 8);
      int64_t x_re   = s->in[p][n].re;
      int64_t x_im   = s->in[p][n].im;
      int64_t p_re   = wsc_rnd(x_re * c_re - x_im * c_im, 11);
      int64_t p_im   = wsc_rnd(x_re * c_im + x_im * c_re, 11);
      rec->sat |= wsc_sat_clamps(p_re, 8) | wsc_sat_clamps(p_im, 8);
      rec->r[p][n].re = (int)wsc_sat(p_re, 8);
      rec->r[p][n].im = (int)wsc_sat(p_im, 8);
      power[p] += (int64_t)rec->r[p][n].re * rec->r[p][n].re +
                  (int64_t)rec->r[p][n].im * rec->r[p][n].im;
    }
  }
}

/* =============================================================================
 * Clock
 * ============================================================================= */

void wsc_ingress_held(const wsc_ingress_t *unit, wsc_ingress_out_t *out)
{
  const r_record_t *held = &unit->r_line[R_DEPTH - 1];

  memset(out, 0, sizeof(*out));
  if (held->valid) {
    out->r_valid       = 1;
    memcpy(out->r, held->r, sizeof(out->r));
    out->r_format      = held->format;
    out->r_format_prev = held->format_prev;
    out->r_format_lane = held->format_lane;
    out->r_frame_start = held->frame_start;
    out->rsat          = held->sat;
  }
  out->fast_loss   = unit->fast;
  out->los         = unit->los;
  out->agc_gain[0] = unit->gain_acc[0] >> 8;
  out->agc_gain[1] = unit->gain_acc[1] >> 8;
}

void wsc_ingress_step(wsc_ingress_t *unit, const wsc_ingress_in_t *in, wsc_ingress_out_t *out)
{
  wsc_ingress_t *s = unit;
  const agc_record_t *due = &s->agc_line[AGC_DEPTH - 1];
  const wsc_cfg_t *cfg = &in->cfg;
  r_record_t r_new;
  agc_record_t agc_new;
  los_record_t los_new;
  int fast_held;
  int p;
  int n;

  memset(out, 0, sizeof(*out));
  if (!in->rst_n) {
    ingress_reset(s);
    out->agc_gain[0] = GAIN_UNITY >> 8;
    out->agc_gain[1] = GAIN_UNITY >> 8;
    return;
  }

  wsc_ingress_held(s, out);
  fast_held        = s->fast;

  /* Block in the input register: R with the values held now */
  memset(&r_new, 0, sizeof(r_new));
  memset(&agc_new, 0, sizeof(agc_new));
  if (s->in_valid) {
    int64_t power[WSC_NUM_POL];
    int window_log = cfg->agc_window;

    r_new.valid       = 1;
    r_new.format      = s->in_format;
    r_new.format_prev = s->in_format_prev;
    r_new.format_lane = s->in_format_lane;
    r_new.frame_start = s->in_frame_start;
    derotate(s, cfg, &r_new, power);
    s->phase = (s->phase + (uint32_t)(2 * s->symbols) * (uint32_t)cfg->freq_word) & 0xFFFFFFu;

    /* AGC window membership */
    if (in->cfg_commit) {
      s->window_count  = 0;
      s->window_sum[0] = 0;
      s->window_sum[1] = 0;
    }
    s->window_sum[0] += power[0];
    s->window_sum[1] += power[1];
    s->window_count++;
    if (s->window_count >= (1 << window_log)) {
      int shift = wsc_log2(2 * s->symbols) + window_log;
      agc_new.done   = 1;
      agc_new.target = cfg->agc_target;
      agc_new.shift  = cfg->agc_shift;
      for (p = 0; p < WSC_NUM_POL; p++) {
        agc_new.mean[p]  = s->window_sum[p] >> shift;
        s->window_sum[p] = 0;
      }
      s->window_count = 0;
    }
  }

  /* AGC update of the window whose last block entered AGC_LAT clocks ago */
  if (due->done && in->agc_en && !fast_held) {
    for (p = 0; p < WSC_NUM_POL; p++) {
      int64_t error = (int64_t)due->target - due->mean[p];
      int64_t next  = (int64_t)s->gain_acc[p] + wsc_floor_pow2(error, due->shift);
      if (next < 0) {
        next = 0;
      }
      if (next > GAIN_ACC_MAX) {
        next = GAIN_ACC_MAX;
      }
      s->gain_acc[p] = (int32_t)next;
    }
  }

  /* Loss-of-signal step of the port LOS_DEPTH clocks ago. The detector is
   * held in reset while clear is high, so it neither steps nor signals. */
  if (!in->clear) {
    los_step(s, cfg, &s->los_line[LOS_DEPTH - 1], out);
  }

  /* Lines */
  memmove(&s->r_line[1], &s->r_line[0], sizeof(r_record_t) * (R_DEPTH - 1));
  s->r_line[0] = r_new;
  memmove(&s->agc_line[1], &s->agc_line[0], sizeof(agc_record_t) * (AGC_DEPTH - 1));
  s->agc_line[0] = agc_new;

  memset(&los_new, 0, sizeof(los_new));
  if (in->in_valid) {
    los_new.valid = 1;
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (n = 0; n < 2 * s->symbols; n++) {
        los_new.power += (int64_t)in->in[p][n].re * in->in[p][n].re +
                         (int64_t)in->in[p][n].im * in->in[p][n].im;
      }
    }
  }
  memmove(&s->los_line[1], &s->los_line[0], sizeof(los_record_t) * (LOS_DEPTH - 1));
  s->los_line[0] = los_new;

  /* Input register */
  s->in_valid = in->in_valid;
  if (in->in_valid) {
    memcpy(s->in, in->in, sizeof(s->in));
    s->in_format      = in->in_format;
    s->in_format_prev = in->in_format_prev;
    s->in_format_lane = in->in_format_lane;
    s->in_frame_start = in->in_frame_start;
  }

  if (in->clear) {
    ingress_reset(s);
  }
}

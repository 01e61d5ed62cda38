/* =============================================================================
 * test_freq.c: self-checks of the frequency estimator stage model
 * ============================================================================= */

#include "wsc_model_freq.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PI 3.14159265358979323846

static int failures;
static int checks;

#define CHECK(cond, ...)                 \
  do {                                   \
    checks++;                            \
    if (!(cond)) {                       \
      failures++;                        \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);               \
      printf("\n");                      \
    }                                    \
  } while (0)

/* ============================================================================
 * Closed-loop harness
 * ============================================================================ */

/* Emulated path: a block enters the ingress with the word held in that
 * clock and reaches the butterfly output X_DELAY clocks later. QPSK or 16-QAM
 * symbols at unity 128, noise free. */
#define X_DELAY (WSC_INGRESS_LAT + WSC_BUTTERFLY_LAT)

typedef struct {
  wsc_freq_t    *stage;
  wsc_freq_in_t  in;
  wsc_freq_out_t out;
  int            symbols;
  double         offset;     /* cycles per symbol */
  double         phase;      /* cycles */
  int            delay_valid[X_DELAY];
  double         delay_phase[X_DELAY];
  int            format;
  unsigned       seed;
} loop_t;

static double uniform(unsigned *seed) {
  *seed = *seed * 1103515245u + 12345u;
  return (double)((*seed >> 8) & 0xFFFFFF) / 16777216.0;
}

static void loop_init(loop_t *l, int symbols, double offset_hz, int format) {
  memset(l, 0, sizeof(*l));
  l->stage   = wsc_freq_new(symbols);
  l->symbols = symbols;
  l->offset  = offset_hz / 9.6e9;
  l->format  = format;
  l->seed    = 7;
  l->in.rst_n = 0;
  l->in.freq_auto = 1;
  l->in.freq_acq_shift = 2;
  l->in.freq_track_shift = 6;
  l->in.freq_window = 4;
  wsc_freq_step(l->stage, &l->in, &l->out);
  l->in.rst_n = 1;
}

/* One clock; valid says whether a block enters the ingress */
static void loop_clock(loop_t *l, int valid) {
  int    k;
  int    p;
  double start = l->phase;
  wsc_freq_held(l->stage, &l->out);
  if (valid) {
    /* residual advance per symbol: offset minus the derotation of two samples */
    l->phase += l->symbols * (l->offset - 2.0 * (double)l->out.freq_word / 16777216.0);
  }
  l->in.x_valid = l->delay_valid[X_DELAY - 1];
  for (p = 0; p < 2; p++) {
    for (k = 0; k < l->symbols; k++) {
      double level = l->format == 0 ? 128.0 / sqrt(2.0) : 128.0 / sqrt(10.0);
      int    li = l->format == 0 ? 1 : (uniform(&l->seed) < 0.5 ? 1 : 3);
      int    lq = l->format == 0 ? 1 : (uniform(&l->seed) < 0.5 ? 1 : 3);
      double re = (uniform(&l->seed) < 0.5 ? -li : li) * level;
      double im = (uniform(&l->seed) < 0.5 ? -lq : lq) * level;
      l->in.x[p][k].re = 0;
      l->in.x[p][k].im = 0;
      if (l->in.x_valid) {
        double step = (l->offset - 2.0 * (double)l->out.freq_word / 16777216.0);
        double ang  = 2.0 * PI * (l->delay_phase[X_DELAY - 1] + (double)k * step);
        l->in.x[p][k].re = (int)lround(re * cos(ang) - im * sin(ang));
        l->in.x[p][k].im = (int)lround(re * sin(ang) + im * cos(ang));
      }
    }
  }
  l->in.x_tag.format = l->format;
  for (k = X_DELAY - 1; k > 0; k--) {
    l->delay_valid[k] = l->delay_valid[k - 1];
    l->delay_phase[k] = l->delay_phase[k - 1];
  }
  l->delay_valid[0] = valid;
  l->delay_phase[0] = start;
  wsc_freq_step(l->stage, &l->in, &l->out);
}

static double residual_hz(const loop_t *l) {
  wsc_freq_out_t out;
  wsc_freq_held(l->stage, &out);
  return (l->offset - 2.0 * (double)out.freq_word / 16777216.0) * 9.6e9;
}

/* ============================================================================
 * Checks
 * ============================================================================ */

static void test_angle(void) {
  unsigned seed = 11;
  int      n;
  int      worst = 0;
  for (n = 0; n < 20000; n++) {
    double  mag = pow(2.0, 1.0 + 29.0 * uniform(&seed));
    double  ang = 2.0 * PI * uniform(&seed);
    int64_t re  = (int64_t)llround(mag * cos(ang));
    int64_t im  = (int64_t)llround(mag * sin(ang));
    int     a;
    double  exact;
    int     error;
    if (re == 0 && im == 0) {
      continue;
    }
    a     = wsc_freq_angle(re, im);
    exact = atan2((double)im, (double)re) / (2.0 * PI) * 65536.0;
    error = (int)lround(fmod(a - exact + 65536.0 * 1.5, 65536.0) - 32768.0);
    if (abs(error) > worst) {
      worst = abs(error);
    }
  }
  /* small vectors lose bits after normalization only for |C| < 2^15 */
  CHECK(worst <= 8, "CORDIC angle error %d units of 2^-16 turn", worst);
  CHECK(abs(abs(wsc_freq_angle(-5, 0)) - 32768) <= 2, "angle of a negative real %d",
        wsc_freq_angle(-5, 0));
  CHECK(wsc_freq_angle(0, 1000) == 16384 || abs(wsc_freq_angle(0, 1000) - 16384) <= 2,
        "angle of +j %d", wsc_freq_angle(0, 1000));
  CHECK(wsc_freq_atan(0) == 8192 && wsc_freq_atan(13) == 1, "arctangent table");
}

static void test_block_sum(void) {
  wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  int64_t    re;
  int64_t    im;
  int        k;
  int        p;
  double     advance = 0.01;

  /* QPSK at a phase advance: every pair contributes at 4 * advance */
  for (p = 0; p < 2; p++) {
    for (k = 0; k < 16; k++) {
      double a = 2.0 * PI * (advance * k + 0.125 + 0.25 * ((k * 7 + p) % 4));
      x[p][k].re = (int)lround(128.0 * cos(a));
      x[p][k].im = (int)lround(128.0 * sin(a));
    }
  }
  wsc_freq_block_sum(WSC_FMT_QPSK, 16, x, &re, &im);
  CHECK(fabs(atan2((double)im, (double)re) / (2.0 * PI) - 4.0 * advance) < 0.002,
        "QPSK block sum angle %.4f turn", atan2((double)im, (double)re) / (2.0 * PI));
  CHECK(fabs(sqrt((double)re * re + (double)im * im) - 30.0 * 128.0) < 30.0 * 4.0,
        "QPSK block sum magnitude %.1f", sqrt((double)re * re + (double)im * im));

  /* 16-QAM middle ring (3+j) never qualifies, nor any 64-QAM ring but the
   * outer one */
  for (p = 0; p < 2; p++) {
    for (k = 0; k < 16; k++) {
      x[p][k].re = (int)lround(128.0 * 3.0 / sqrt(10.0));
      x[p][k].im = (int)lround(128.0 * 1.0 / sqrt(10.0));
    }
  }
  wsc_freq_block_sum(WSC_FMT_QAM16, 16, x, &re, &im);
  CHECK(re == 0 && im == 0, "16-QAM middle ring contributed %lld %lld", (long long)re,
        (long long)im);
  for (p = 0; p < 2; p++) {
    for (k = 0; k < 16; k++) {
      x[p][k].re = (int)lround(128.0 * 3.0 / sqrt(42.0));
      x[p][k].im = (int)lround(128.0 * 3.0 / sqrt(42.0));
    }
  }
  wsc_freq_block_sum(WSC_FMT_QAM64, 16, x, &re, &im);
  CHECK(re == 0 && im == 0, "64-QAM ring 18/42 contributed %lld %lld", (long long)re,
        (long long)im);

  /* 16-QAM inner ring at half modulus and outer ring at unit modulus: each
   * pair gives 128/16 = 8 */
  for (p = 0; p < 2; p++) {
    for (k = 0; k < 16; k++) {
      double r = (k & 1) ? 3.0 : 1.0;
      x[p][k].re = (int)lround(128.0 * r / sqrt(10.0));
      x[p][k].im = (int)lround(128.0 * r / sqrt(10.0));
    }
  }
  wsc_freq_block_sum(WSC_FMT_QAM16, 16, x, &re, &im);
  CHECK(re >= 30 * 6 && re <= 30 * 10 && labs((long)im) < 30, "16-QAM diagonal rings %lld %lld",
        (long long)re, (long long)im);
}

/* Timing: a window of 16 back-to-back blocks; the word changes 37 clocks
 * after the last block in the butterfly output register */
static void test_timing(void) {
  wsc_freq_t    *s = wsc_freq_new(16);
  wsc_freq_in_t  in;
  wsc_freq_out_t out;
  int            t;
  int            changed = -1;
  int            k;
  memset(&in, 0, sizeof(in));
  wsc_freq_step(s, &in, &out);
  in.rst_n = 1;
  in.freq_auto = 1;
  in.freq_acq_shift = 2;
  in.freq_window = 4;
  for (t = 0; t < 80; t++) {
    in.x_valid = t < 16;
    for (k = 0; k < 16; k++) {
      double a = 2.0 * PI * (0.01 * (16 * t + k) + 0.125);
      in.x[0][k].re = in.x[1][k].re = (int)lround(128.0 * cos(a));
      in.x[0][k].im = in.x[1][k].im = (int)lround(128.0 * sin(a));
    }
    wsc_freq_step(s, &in, &out);
    if (out.freq_word != 0 && changed < 0) {
      changed = t;
    }
  }
  CHECK(changed == 15 + 37, "first word change at clock %d, expected %d", changed, 52);
  wsc_freq_held(s, &out);
  /* A = 4*0.01 turn = 2621 units, STEP_C = rnd(2621*32, 2); the 8-bit
   * reduction of X moves the angle by up to 2 % */
  CHECK(abs(out.freq_word - 20972) < 420, "first coarse step %d, expected near 20972",
        out.freq_word);
  wsc_freq_free(s);
}

static void test_pull_in(double offset_hz, int format, int expect_sat) {
  loop_t l;
  int    t;
  int    sat_events = 0;
  loop_init(&l, 16, offset_hz, format);
  /* the 16-QAM estimate carries the quantization noise of the half-modulus
   * inner ring, so it takes a longer window for the same residual */
  if (format == 1) {
    l.in.freq_window = 6;
  }
  for (t = 0; t < 2000; t++) {
    loop_clock(&l, 1);
    sat_events += l.out.ev_freq_sat;
  }
  if (expect_sat) {
    wsc_freq_out_t out;
    wsc_freq_held(l.stage, &out);
    CHECK(out.freq_sat && abs(out.freq_word) == WSC_FREQ_LIMIT && sat_events >= 1,
          "offset %.0f MHz: word %d sat %d events %d", offset_hz / 1e6, out.freq_word,
          out.freq_sat, sat_events);
    CHECK((offset_hz > 0) == (out.freq_word > 0), "offset %.0f MHz wrapped to %d",
          offset_hz / 1e6, out.freq_word);
  } else {
    CHECK(fabs(residual_hz(&l)) < 2e6, "offset %.0f MHz format %d: residual %.2f MHz",
          offset_hz / 1e6, format, residual_hz(&l) / 1e6);
  }
  wsc_freq_free(l.stage);
}

static void test_hold_manual_clear(void) {
  loop_t         l;
  wsc_freq_out_t out;
  int32_t        before;
  int            t;
  loop_init(&l, 16, 100e6, 0);
  for (t = 0; t < 120; t++) {
    loop_clock(&l, 1);
  }
  wsc_freq_held(l.stage, &out);
  before = out.freq_word;
  l.in.hold = 1;
  for (t = 0; t < 300; t++) {
    loop_clock(&l, 1);
    CHECK(l.out.freq_word == before, "word moved during hold at clock %d", t);
    if (l.out.freq_word != before) {
      break;
    }
  }
  l.in.hold = 0;
  for (t = 0; t < 2000; t++) {
    loop_clock(&l, 1);
  }
  CHECK(fabs(residual_hz(&l)) < 2e6, "after hold residual %.2f MHz", residual_hz(&l) / 1e6);

  l.in.freq_auto = 0;
  l.in.freq_word = -1234;
  loop_clock(&l, 1);
  wsc_freq_held(l.stage, &out);
  CHECK(out.freq_word == -1234 && !out.freq_sat, "manual word %d", out.freq_word);
  l.in.freq_word = 300000;
  loop_clock(&l, 1);
  wsc_freq_held(l.stage, &out);
  CHECK(out.freq_word == 300000, "manual word is not limited: %d", out.freq_word);
  l.in.freq_auto = 1;
  l.in.clear = 1;
  loop_clock(&l, 1);
  l.in.clear = 0;
  wsc_freq_held(l.stage, &out);
  CHECK(out.freq_word == 0 && !out.freq_sat, "soft reset word %d", out.freq_word);
  wsc_freq_free(l.stage);
}

static void test_fine(void) {
  wsc_freq_t      *s = wsc_freq_new(16);
  wsc_freq_in_t    in;
  wsc_freq_out_t   out;
  wsc_freq_state_t st;
  int              t;
  memset(&in, 0, sizeof(in));
  wsc_freq_step(s, &in, &out);
  in.rst_n = 1;
  in.freq_auto = 1;
  in.freq_track_shift = 0;
  in.freq_window = 4;
  in.fine = 1;
  /* phase advancing 3 units of pi/64 per block: 17 blocks give one window */
  for (t = 0; t < 17; t++) {
    in.phase_valid = 1;
    in.phase = (3 * t) & 127;
    wsc_freq_step(s, &in, &out);
  }
  in.phase_valid = 0;
  wsc_freq_state(s, &st);
  CHECK(st.fine_count == 0 && !st.step_fine_valid, "fine window not complete");
  wsc_freq_step(s, &in, &out);
  wsc_freq_state(s, &st);
  /* D = 48, STEP_F = rnd(48 * 2^12, 4) */
  CHECK(st.step_fine_valid && st.step_fine == 12288, "fine step %d valid %d", st.step_fine,
        st.step_fine_valid);
  wsc_freq_step(s, &in, &out);
  wsc_freq_held(s, &out);
  CHECK(out.freq_word == 12288, "fine step applied %d", out.freq_word);
  wsc_freq_free(s);
}

int main(void) {
  test_angle();
  test_block_sum();
  test_timing();
  test_pull_in(0.0, 0, 0);
  test_pull_in(50e6, 0, 0);
  test_pull_in(-50e6, 1, 0);
  test_pull_in(200e6, 0, 0);
  test_pull_in(-200e6, 1, 0);
  test_pull_in(260e6, 0, 1);
  test_pull_in(-260e6, 0, 1);
  test_hold_manual_clear();
  test_fine();
  printf("test_freq: %d checks, %d failures\n", checks, failures);
  if (failures == 0) {
    printf("PASS test_freq\n");
  }
  return failures ? 1 : 0;
}

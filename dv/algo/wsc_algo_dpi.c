/* =============================================================================
 * wsc_algo_dpi.c: entry points of the algorithm model for C and DPI-C
 * ============================================================================= */

#include "wsc_algo_core.h"

#include <math.h>
#include <stddef.h>

static wsc_algo_t *checked(wsc_algo_t *model, const char *call) {
  if (!algo_handle_ok(model)) {
    algo_fail("invalid handle in", call);
  }
  return model;
}

static int rounded(double v) {
  double r = floor(v + 0.5);
  return r > 2147483647.0 ? 2147483647 : r < -2147483647.0 ? -2147483647 : (int)r;
}

wsc_algo_t *wsc_algo_new(int symbols, int taps) {
  return algo_create(symbols, taps);
}

void wsc_algo_free(wsc_algo_t *model) {
  algo_destroy(checked(model, "wsc_algo_free"));
}

void wsc_algo_config(wsc_algo_t *model, const char *key, double value) {
  algo_set(checked(model, "wsc_algo_config"), key, value);
}

void wsc_algo_set_coef(wsc_algo_t *model, int p, int q, int t, double re, double im) {
  algo_set_coef(checked(model, "wsc_algo_set_coef"), p, q, t, re, im);
}

void wsc_algo_get_coef(wsc_algo_t *model, int p, int q, int t, double *re, double *im) {
  algo_get_coef(checked(model, "wsc_algo_get_coef"), p, q, t, re, im);
}

void wsc_algo_last_x(wsc_algo_t *model, double *re, double *im) {
  algo_last_x(checked(model, "wsc_algo_last_x"), re, im);
}

double wsc_algo_pair_phase(wsc_algo_t *model, int format, double x1_re, double x1_im,
                           double x2_re, double x2_im, int weighted) {
  return algo_pair_phase(checked(model, "wsc_algo_pair_phase"), format, x1_re, x1_im, x2_re,
                         x2_im, weighted);
}

void wsc_algo_clock_real(wsc_algo_t *model, int in_valid, const int *in_re,
                         const int *in_im, int format, int *out_valid, int *hard,
                         double *llr, int *out_format) {
  algo_clock(checked(model, "wsc_algo_clock_real"), in_valid, in_re, in_im, format, out_valid,
             hard, llr, out_format);
}

void wsc_algo_clock(wsc_algo_t *model, int in_valid, const int *in_re, const int *in_im,
                    int format, int *out_valid, int *hard, int *llr, int *out_format) {
  double real_llr[2 * WSC_ALGO_MAX_SYMBOLS * 6];
  int    k;
  algo_clock(checked(model, "wsc_algo_clock"), in_valid, in_re, in_im, format, out_valid, hard,
             real_llr, out_format);
  for (k = 0; k < 2 * WSC_ALGO_MAX_SYMBOLS * 6; k++) {
    llr[k] = rounded(real_llr[k] * (double)(1 << WSC_ALGO_LLR_FRAC));
  }
}

void wsc_algo_coef(wsc_algo_t *model, int *coef_re, int *coef_im) {
  int taps;
  int p;
  int q;
  int t;
  checked(model, "wsc_algo_coef");
  for (t = 0; t < WSC_ALGO_COEF_WORDS; t++) {
    coef_re[t] = 0;
    coef_im[t] = 0;
  }
  taps = (int)wsc_algo_stat(model, "taps");
  for (p = 0; p < 2; p++) {
    for (q = 0; q < 2; q++) {
      for (t = 0; t < taps; t++) {
        double re;
        double im;
        algo_get_coef(model, p, q, t, &re, &im);
        coef_re[(2 * p + q) * taps + t] = rounded(re * 1024.0);
        coef_im[(2 * p + q) * taps + t] = rounded(im * 1024.0);
      }
    }
  }
}

double wsc_algo_stat(wsc_algo_t *model, const char *key) {
  return algo_get(checked(model, "wsc_algo_stat"), key);
}

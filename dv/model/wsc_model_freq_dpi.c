/* =============================================================================
 * wsc_model_freq_dpi.c: DPI-C entry points of the frequency estimator model
 * ============================================================================= */

#include "wsc_model_freq.h"

#include <string.h>

void *wsc_dpi_freq_new(int symbols) {
  return wsc_freq_new(symbols);
}

void wsc_dpi_freq_free(void *stage) {
  wsc_freq_free((wsc_freq_t *)stage);
}

/* x arrays are indexed pol * 16 + symbol */
void wsc_dpi_freq_step(void *stage, int rst_n, int clear, int freq_auto, int acq_shift,
                       int track_shift, int window, int freq_word, int cfg_commit, int x_valid,
                       const int *x_re, const int *x_im, int format, int phase_valid, int phase,
                       int fine, int hold, int *word_out, int *sat_out, int *ev_sat_out) {
  wsc_freq_in_t  in;
  wsc_freq_out_t out;
  int            p;
  int            k;
  memset(&in, 0, sizeof(in));
  in.rst_n            = rst_n;
  in.clear            = clear;
  in.freq_auto        = freq_auto;
  in.freq_acq_shift   = acq_shift;
  in.freq_track_shift = track_shift;
  in.freq_window      = window;
  in.freq_word        = freq_word;
  in.cfg_commit       = cfg_commit;
  in.x_valid          = x_valid;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (k = 0; k < WSC_MAX_SYMBOLS; k++) {
      in.x[p][k].re = x_re[p * WSC_MAX_SYMBOLS + k];
      in.x[p][k].im = x_im[p * WSC_MAX_SYMBOLS + k];
    }
  }
  in.x_tag.format      = format;
  in.x_tag.format_prev = format;
  in.phase_valid  = phase_valid;
  in.phase        = phase;
  in.fine         = fine;
  in.hold         = hold;
  wsc_freq_step((wsc_freq_t *)stage, &in, &out);
  *word_out   = out.freq_word;
  *sat_out    = out.freq_sat;
  *ev_sat_out = out.ev_freq_sat;
}

/* Internal registers for bench traces: coarse count, result valid and
 * components, coarse step valid and value, fine count, fine step valid and
 * value, results dropped */
void wsc_dpi_freq_state(void *stage, int *state) {
  wsc_freq_state_t s;
  wsc_freq_state((const wsc_freq_t *)stage, &s);
  state[0] = s.coarse_count;
  state[1] = s.result_valid;
  state[2] = (int)s.result_re;
  state[3] = (int)s.result_im;
  state[4] = s.step_coarse_valid;
  state[5] = s.step_coarse;
  state[6] = s.fine_count;
  state[7] = s.step_fine_valid;
  state[8] = s.step_fine;
  state[9] = (int)s.results_dropped;
}

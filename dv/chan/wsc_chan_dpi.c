/* =============================================================================
 * wsc_chan_dpi.c: entry points of the channel emulator for C and DPI-C
 * ============================================================================= */

#include "wsc_chan_core.h"

#include <stddef.h>

static wsc_chan_t *checked(wsc_chan_t *ch, const char *call) {
  if (ch == NULL || ch->magic != CHAN_MAGIC) {
    chan_fail("invalid handle in", call);
  }
  return ch;
}

wsc_chan_t *wsc_chan_new(int symbols, int seed) {
  return chan_create(symbols, seed);
}

void wsc_chan_free(wsc_chan_t *ch) {
  chan_destroy(checked(ch, "wsc_chan_free"));
}

void wsc_chan_config(wsc_chan_t *ch, const char *key, double value) {
  chan_set(checked(ch, "wsc_chan_config"), key, value);
}

void wsc_chan_block(wsc_chan_t *ch, int *valid, int *in_re, int *in_im) {
  chan_next_block(checked(ch, "wsc_chan_block"), valid, in_re, in_im);
}

void wsc_chan_observe(wsc_chan_t *ch, int out_valid, const int *hard, const int *llr,
                      const int *format) {
  checked(ch, "wsc_chan_observe");
  if (out_valid) {
    chan_down_observe(ch, hard, llr, format);
  }
}

double wsc_chan_ber(wsc_chan_t *ch) {
  return chan_down_ber(checked(ch, "wsc_chan_ber"));
}

void wsc_chan_restart_count(wsc_chan_t *ch) {
  chan_down_restart(checked(ch, "wsc_chan_restart_count"));
}

double wsc_chan_stat(wsc_chan_t *ch, const char *key) {
  return chan_get(checked(ch, "wsc_chan_stat"), key);
}

int wsc_chan_tx_label(wsc_chan_t *ch, int pol, int index) {
  checked(ch, "wsc_chan_tx_label");
  if (pol < 0 || pol > 1 || !chan_tx_in_ring(ch, index)) {
    return -1;
  }
  return ch->label[pol][index & CHAN_RING_MASK];
}

int wsc_chan_tx_format(wsc_chan_t *ch, int index) {
  checked(ch, "wsc_chan_tx_format");
  return chan_tx_in_ring(ch, index) ? ch->sym_format[index & CHAN_RING_MASK] : -1;
}

int wsc_chan_tx_pilot(wsc_chan_t *ch, int index) {
  checked(ch, "wsc_chan_tx_pilot");
  return chan_tx_in_ring(ch, index) ? ch->sym_pilot[index & CHAN_RING_MASK] : -1;
}

void wsc_chan_force_align(wsc_chan_t *ch, int swap, int delay_x, int delay_y, int quad_x,
                          int quad_y) {
  chan_down_force(checked(ch, "wsc_chan_force_align"), swap, delay_x, delay_y, quad_x, quad_y);
}

void wsc_chan_tx_point(wsc_chan_t *ch, int pol, int index, double *re, double *im) {
  checked(ch, "wsc_chan_tx_point");
  if (pol < 0 || pol > 1 || !chan_tx_in_ring(ch, index)) {
    *re = 0.0;
    *im = 0.0;
    return;
  }
  *re = ch->point_re[pol][index & CHAN_RING_MASK];
  *im = ch->point_im[pol][index & CHAN_RING_MASK];
}

void wsc_chan_last_analog(wsc_chan_t *ch, double *re, double *im) {
  int k;
  checked(ch, "wsc_chan_last_analog");
  for (k = 0; k < WSC_CHAN_SAMPLE_WORDS; k++) {
    re[k] = ch->analog_re[k];
    im[k] = ch->analog_im[k];
  }
}

/* =============================================================================
 * wsc_chan_core.h: channel emulator state shared by its source files
 * ============================================================================= */

#ifndef WSC_CHAN_CORE_H
#define WSC_CHAN_CORE_H

#include <stdint.h>

#include "wsc_chan.h"
#include "wsc_prng.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CHAN_MAGIC        0x57534348u
#define CHAN_RING         65536
#define CHAN_RING_MASK    (CHAN_RING - 1)
#define CHAN_SPAN_MAX     64
#define CHAN_PULSE_TAPS   (2 * CHAN_SPAN_MAX + 1)
#define CHAN_NOISE_TAPS   (4 * CHAN_SPAN_MAX + 1)
#define CHAN_NOISE_RING   512
#define CHAN_WINDOW_MAX   8192
#define CHAN_LLR_BINS     32
#define CHAN_SWITCHES     6

/* ============================================================================
 * Settings
 * ============================================================================ */

typedef struct {
  int    format;
  int    switch_frame;
  int    switch_format;
  int    switch_every;
  int    switch_format_2;
  int    switch_format_3;
  int    switch_format_4;
  int    switch_format_5;
  int    switch_format_6;
  int    switch_repeat;
  int    first_frame;
  int    pilots;
  double snr_db;
  int    jones;
  double jones_00_re;
  double jones_00_im;
  double jones_01_re;
  double jones_01_im;
  double jones_10_re;
  double jones_10_im;
  double jones_11_re;
  double jones_11_im;
  double pdl_db;
  double pdl_axis_deg;
  double dgd;
  double linewidth;
  double freq_offset_hz;
  double rotation_rad_s;
  double rolloff;
  int    span;
  double rms;
  double gain_db;
  int    mute;
  int    gap_mode;
  int    gap_period;
  int    gap_length;
  double gap_prob;
  int    align_after;
  int    align_window;
  double align_max_ser;
  int    delay_min;
  int    delay_max;
  int    count_after;
  int    count_pilots;
  int    track_quadrant;
} chan_settings_t;

/* ============================================================================
 * Downstream state
 * ============================================================================ */

typedef struct {
  long long blocks;
  long long symbols_seen;
  uint8_t   hard[2][CHAN_RING];
  uint8_t   format[CHAN_RING];

  int       aligned;
  long long trial_start;
  int       source[2];
  int       delay[2];
  int       quadrant[2];
  long long window_start;
  long long window_symbols[2];
  long long window_errors[2];
  long long slips;

  long long bits;
  long long bit_errors;
  long long output_bits[2];
  long long output_bit_errors[2];
  long long symbols;
  long long symbol_errors;
  double    llr_sum_correct;
  long long llr_count_correct;
  double    llr_sum_wrong;
  long long llr_count_wrong;
  long long llr_hist[2][CHAN_LLR_BINS];
  long long format_mismatch;
  long long hard_llr_conflicts;
  long long unused_lane_errors;
  long long bad_format;
} chan_down_t;

/* ============================================================================
 * Emulator
 * ============================================================================ */

struct wsc_chan {
  uint32_t        magic;
  int             symbols;
  int             seed;
  int             started;
  chan_settings_t set;
  long long       config_changes;

  wsc_prng_t      data_prng;
  wsc_prng_t      noise_prng;
  wsc_prng_t      phase_prng;
  wsc_prng_t      matrix_prng;
  wsc_prng_t      gap_prng;

  /* transmitter */
  long long       sym_count;
  int             tx_format;
  int             switched;
  uint8_t         label[2][CHAN_RING];
  uint8_t         sym_format[CHAN_RING];
  uint8_t         sym_pilot[CHAN_RING];
  double          point_re[2][CHAN_RING];
  double          point_im[2][CHAN_RING];

  /* channel and upstream */
  long long       sample_count;
  double          pulse[2][2][CHAN_PULSE_TAPS];
  double          noise_taps[CHAN_NOISE_TAPS];
  int             noise_len;
  double          white_re[2][CHAN_NOISE_RING];
  double          white_im[2][CHAN_NOISE_RING];
  double          jones_re[2][2];
  double          jones_im[2][2];
  double          unitary_draw[2][5];
  double          rot_axis[3];
  double          rot_angle;
  double          laser_phase;
  double          offset_phase;
  double          noise_sigma;
  double          scale;
  double          analog_re[WSC_CHAN_SAMPLE_WORDS];
  double          analog_im[WSC_CHAN_SAMPLE_WORDS];

  /* rate adapter */
  int             gap_run;
  int             gap_idle_left;
  int             gap_toggle;

  /* upstream statistics */
  long long       clocks_in;
  long long       blocks_in;
  long long       samples;
  long long       saturated;
  int             block_format;
  int             block_frame_start;
  unsigned        block_frame_number;

  chan_down_t     down;
};

/* ============================================================================
 * Core functions
 * ============================================================================ */

wsc_chan_t *chan_create(int symbols, int seed);
void        chan_destroy(wsc_chan_t *ch);
void        chan_set(wsc_chan_t *ch, const char *key, double value);
double      chan_get(wsc_chan_t *ch, const char *key);
void        chan_next_block(wsc_chan_t *ch, int *valid, int *in_re, int *in_im);
int         chan_tx_in_ring(const wsc_chan_t *ch, long long index);

void        chan_down_reset(wsc_chan_t *ch);
void        chan_down_observe(wsc_chan_t *ch, const int *hard, const int *llr, const int *format);
void        chan_down_restart(wsc_chan_t *ch);
void        chan_down_realign(wsc_chan_t *ch, int after);
void        chan_down_force(wsc_chan_t *ch, int swap, int delay_x, int delay_y, int quad_x,
                            int quad_y);
double      chan_down_ber(const wsc_chan_t *ch);
double      chan_down_mi(const wsc_chan_t *ch);

void        chan_fail(const char *what, const char *key);

#ifdef __cplusplus
}
#endif

#endif

/* =============================================================================
 * wsc_chan_down.c: downstream alignment, BER and LLR figures
 * ============================================================================= */

#include "wsc_chan_core.h"

#include <math.h>
#include <string.h>

static int rotation_table[3][4][64];
static int rotation_table_ready;

static void build_rotation_table(void) {
  int format;
  int turns;
  int label;
  if (rotation_table_ready) {
    return;
  }
  for (format = 0; format < 3; format++) {
    for (turns = 0; turns < 4; turns++) {
      for (label = 0; label < 64; label++) {
        rotation_table[format][turns][label] =
            label <= wsc_label_mask(format) ? wsc_rotate_label(format, label, turns) : 0;
      }
    }
  }
  rotation_table_ready = 1;
}

static int popcount6(int v) {
  int count = 0;
  int b;
  for (b = 0; b < 6; b++) {
    count += (v >> b) & 1;
  }
  return count;
}

void chan_down_reset(wsc_chan_t *ch) {
  build_rotation_table();
  memset(&ch->down, 0, sizeof(ch->down));
  ch->down.trial_start = -1;
  ch->down.source[1]   = 1;
}

/* ============================================================================
 * Alignment
 * ============================================================================ */

/* Symbol errors of one output polarization against one candidate over
 * [start, end); returns the number of compared symbols. */
static long long candidate_errors(const wsc_chan_t *ch, int pol, int source, int delay,
                                  int quadrant, long long start, long long end,
                                  long long *errors) {
  const chan_down_t *d        = &ch->down;
  long long          compared = 0;
  long long          j;
  *errors = 0;
  for (j = start; j < end; j++) {
    long long i      = j - delay;
    int       slot   = (int)(j & CHAN_RING_MASK);
    int       format = d->format[slot];
    int       expected;
    if (!chan_tx_in_ring(ch, i) || ch->sym_format[i & CHAN_RING_MASK] != format) {
      continue;
    }
    expected = rotation_table[format][quadrant][ch->label[source][i & CHAN_RING_MASK]];
    compared++;
    if (((d->hard[pol][slot] ^ expected) & wsc_label_mask(format)) != 0) {
      (*errors)++;
    }
  }
  return compared;
}

static double best_candidate(const wsc_chan_t *ch, int pol, int fixed, long long start,
                             long long end, int *source, int *delay, int *quadrant) {
  double best = 2.0;
  int    s;
  int    dl;
  int    q;
  for (s = 0; s < 2; s++) {
    for (dl = ch->set.delay_min; dl <= ch->set.delay_max; dl++) {
      if (fixed && (s != *source || dl != *delay)) {
        continue;
      }
      for (q = 0; q < 4; q++) {
        long long errors;
        long long compared = candidate_errors(ch, pol, s, dl, q, start, end, &errors);
        double    ser;
        if (compared * 2 < end - start) {
          continue;
        }
        ser = (double)errors / (double)compared;
        if (ser < best) {
          best = ser;
          if (!fixed) {
            *source = s;
            *delay  = dl;
          }
          *quadrant = q;
        }
      }
    }
  }
  return best;
}

static void try_align(wsc_chan_t *ch) {
  chan_down_t *d = &ch->down;
  int          source[2];
  int          delay[2];
  int          quadrant[2];
  double       ser[2];
  int          pol;
  for (pol = 0; pol < 2; pol++) {
    source[pol]   = pol;
    delay[pol]    = 0;
    quadrant[pol] = 0;
    ser[pol] = best_candidate(ch, pol, 0, d->trial_start, d->symbols_seen, &source[pol],
                              &delay[pol], &quadrant[pol]);
  }
  if (ser[0] <= ch->set.align_max_ser && ser[1] <= ch->set.align_max_ser &&
      source[0] != source[1]) {
    for (pol = 0; pol < 2; pol++) {
      d->source[pol]   = source[pol];
      d->delay[pol]    = delay[pol];
      d->quadrant[pol] = quadrant[pol];
    }
    d->aligned      = 1;
    d->window_start = d->symbols_seen;
  } else {
    d->trial_start = d->symbols_seen;
  }
}

static void check_window(wsc_chan_t *ch) {
  chan_down_t *d = &ch->down;
  int          pol;
  for (pol = 0; pol < 2; pol++) {
    double ser;
    if (d->window_symbols[pol] == 0) {
      continue;
    }
    ser = (double)d->window_errors[pol] / (double)d->window_symbols[pol];
    if (ser > ch->set.align_max_ser && ch->set.track_quadrant) {
      int source   = d->source[pol];
      int delay    = d->delay[pol];
      int quadrant = d->quadrant[pol];
      double best  = best_candidate(ch, pol, 1, d->window_start, d->symbols_seen, &source,
                                    &delay, &quadrant);
      if (best <= ch->set.align_max_ser && quadrant != d->quadrant[pol]) {
        d->quadrant[pol] = quadrant;
        d->slips++;
      }
    }
    d->window_symbols[pol] = 0;
    d->window_errors[pol]  = 0;
  }
  d->window_start = d->symbols_seen;
}

/* ============================================================================
 * Counting
 * ============================================================================ */

static void count_symbol(wsc_chan_t *ch, long long j, const int *llr_block, int k) {
  chan_down_t *d    = &ch->down;
  int          slot = (int)(j & CHAN_RING_MASK);
  int          format = d->format[slot];
  int          bits   = wsc_bits_per_symbol(format);
  int          pol;
  int          b;

  for (pol = 0; pol < 2; pol++) {
    long long i = j - d->delay[pol];
    int       tx_slot;
    int       expected;
    int       wrong;
    if (!chan_tx_in_ring(ch, i)) {
      continue;
    }
    tx_slot = (int)(i & CHAN_RING_MASK);
    if (ch->sym_format[tx_slot] != format) {
      d->format_mismatch++;
      continue;
    }
    expected = rotation_table[format][d->quadrant[pol]][ch->label[d->source[pol]][tx_slot]];
    wrong    = (d->hard[pol][slot] ^ expected) & wsc_label_mask(format);
    d->window_symbols[pol]++;
    d->window_errors[pol] += wrong != 0;

    if (j < ch->set.count_after || (ch->sym_pilot[tx_slot] && !ch->set.count_pilots)) {
      continue;
    }
    d->symbols++;
    d->symbol_errors += wrong != 0;
    d->bits += bits;
    d->bit_errors += popcount6(wrong);
    d->output_bits[pol] += bits;
    d->output_bit_errors[pol] += popcount6(wrong);
    for (b = 0; b < bits; b++) {
      int value = llr_block[(pol * WSC_CHAN_SYMBOL_STRIDE + k) * WSC_CHAN_LANES + b];
      int bin   = value < -16 ? 0 : value > 15 ? CHAN_LLR_BINS - 1 : value + 16;
      int tx    = (expected >> b) & 1;
      d->llr_hist[tx][bin]++;
      if ((wrong >> b) & 1) {
        d->llr_sum_wrong += fabs((double)value);
        d->llr_count_wrong++;
      } else {
        d->llr_sum_correct += fabs((double)value);
        d->llr_count_correct++;
      }
    }
  }
}

void chan_down_observe(wsc_chan_t *ch, const int *hard, const int *llr, const int *format) {
  chan_down_t *d   = &ch->down;
  int          s   = ch->symbols;
  int          bad = 0;
  int          pol;
  int          k;
  int          b;

  for (k = 0; k < s; k++) {
    long long j    = d->symbols_seen + k;
    int       slot = (int)(j & CHAN_RING_MASK);
    int       f    = format[k];
    int       bits;
    if (f < 0 || f > 2) {
      bad = 1;
      f   = 0;
    }
    bits = wsc_bits_per_symbol(f);
    d->format[slot] = (uint8_t)f;
    for (pol = 0; pol < 2; pol++) {
      int label = hard[pol * WSC_CHAN_SYMBOL_STRIDE + k];
      d->hard[pol][slot] = (uint8_t)(label & 0x3F);
      if ((label & ~0x3F) != 0) {
        d->unused_lane_errors++;
      }
      for (b = 0; b < WSC_CHAN_LANES; b++) {
        int value = llr[(pol * WSC_CHAN_SYMBOL_STRIDE + k) * WSC_CHAN_LANES + b];
        int bit   = (label >> b) & 1;
        if (b >= bits) {
          if (bit || value) {
            d->unused_lane_errors++;
          }
        } else if ((bit && value > 0) || (!bit && value < 0)) {
          d->hard_llr_conflicts++;
        }
      }
    }
  }
  d->bad_format += bad;

  if (d->aligned) {
    for (k = 0; k < s; k++) {
      count_symbol(ch, d->symbols_seen + k, llr, k);
    }
  }
  d->symbols_seen += s;
  d->blocks++;

  if (!d->aligned) {
    if (d->trial_start < 0) {
      if (d->symbols_seen >= ch->set.align_after) {
        d->trial_start = d->symbols_seen;
      }
    } else if (d->symbols_seen - d->trial_start >= ch->set.align_window) {
      try_align(ch);
    }
  } else if (d->symbols_seen - d->window_start >= ch->set.align_window) {
    check_window(ch);
  }
}

/* ============================================================================
 * Figures
 * ============================================================================ */

void chan_down_restart(wsc_chan_t *ch) {
  chan_down_t *d = &ch->down;
  d->bits              = 0;
  d->bit_errors        = 0;
  memset(d->output_bits, 0, sizeof(d->output_bits));
  memset(d->output_bit_errors, 0, sizeof(d->output_bit_errors));
  d->symbols           = 0;
  d->symbol_errors     = 0;
  d->llr_sum_correct   = 0.0;
  d->llr_count_correct = 0;
  d->llr_sum_wrong     = 0.0;
  d->llr_count_wrong   = 0;
  memset(d->llr_hist, 0, sizeof(d->llr_hist));
}

/* The figures run on; only the source, delay and quadrant are searched again */
void chan_down_realign(wsc_chan_t *ch, int after) {
  chan_down_t *d = &ch->down;
  d->aligned           = 0;
  d->trial_start       = -1;
  d->window_symbols[0] = 0;
  d->window_symbols[1] = 0;
  d->window_errors[0]  = 0;
  d->window_errors[1]  = 0;
  ch->set.align_after  = (int)(d->symbols_seen + after > 2000000000 ? 2000000000
                                                                     : d->symbols_seen + after);
}

void chan_down_force(wsc_chan_t *ch, int swap, int delay_x, int delay_y, int quad_x,
                     int quad_y) {
  chan_down_t *d = &ch->down;
  d->aligned      = 1;
  d->source[0]    = swap ? 1 : 0;
  d->source[1]    = swap ? 0 : 1;
  d->delay[0]     = delay_x;
  d->delay[1]     = delay_y;
  d->quadrant[0]  = quad_x & 3;
  d->quadrant[1]  = quad_y & 3;
  d->window_start = d->symbols_seen;
}

double chan_down_ber(const wsc_chan_t *ch) {
  const chan_down_t *d = &ch->down;
  if (!d->aligned || d->bits == 0) {
    return 1.0;
  }
  return (double)d->bit_errors / (double)d->bits;
}

/* Mutual information between the sent bit and the LLR value, from the
 * joint histogram */
double chan_down_mi(const wsc_chan_t *ch) {
  const chan_down_t *d     = &ch->down;
  double             total = 0.0;
  double             bit_total[2];
  double             mi = 0.0;
  int                tx;
  int                bin;
  bit_total[0] = 0.0;
  bit_total[1] = 0.0;
  for (tx = 0; tx < 2; tx++) {
    for (bin = 0; bin < CHAN_LLR_BINS; bin++) {
      bit_total[tx] += (double)d->llr_hist[tx][bin];
    }
    total += bit_total[tx];
  }
  if (total == 0.0) {
    return 0.0;
  }
  for (bin = 0; bin < CHAN_LLR_BINS; bin++) {
    double value_total = (double)(d->llr_hist[0][bin] + d->llr_hist[1][bin]);
    for (tx = 0; tx < 2; tx++) {
      double joint = (double)d->llr_hist[tx][bin];
      if (joint > 0.0) {
        mi += joint / total * log2(joint * total / (bit_total[tx] * value_total));
      }
    }
  }
  return mi;
}

/* =============================================================================
 * run_algo.c: BER of the double-precision model on the channel emulator
 * ============================================================================= */

#include "../chan/wsc_chan.h"
#include "../chan/wsc_prng.h"
#include "wsc_algo.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef struct {
  int    format;
  double snr_db;
  int    seed;
  long   symbols;
  int    symbols_per_clock;
  int    taps;
  int    mu_shift;
  int    half;
  int    jones;
  double pdl_db;
  double dgd;
  double linewidth;
  double freq_offset_hz;
  double rotation_rad_s;
  long   rotation_start;
  int    gap_mode;
  int    separate_carrier;
  long   single_ring_blocks;
  long   count_after;
  long   budget;
  int    trace;
  long   window;
  double sweep_low;
  double sweep_high;
  double sweep_step;
  long   cma_blocks;
  int    mode;
  int    dpc;
  int    dpc_shift;
  int    dd_shift;
  int    seq;
  int    freq;
  long   monitor;
  double iso_db;
  int    quiet;
  int    sing;
  int    cma_shift;
  long   freq_start;
  int    freq_window;
  int    freq_acq;
  int    freq_track;
  int    sets;
  char   set_key[16][32];
  double set_value[16];
  double curve_low;
  double curve_high;
  double curve_step;
  int    trials;
  int    weight;
  int    staged;
  double stage_turn;
  double held_low;
  double held_high;
  double held_step;
  long   settle;
  long   average;
} options_t;

typedef struct {
  double ber;
  double bits;
  double mi;
  int    aligned;
  int    swap;
  int    delay[2];
  int    quadrant[2];
  double slips;
  double cma_error;
  double iso_db[2];
  int    source[2];
  long   converged;
  double ring_error;
  double dd_error;
  double worst_iso_after;
  double gain_db[2];
  double freq_word;
  double shifts;
  double band_rest;
  double band_rest_budget;
  double band_rest_deadline;
  long   band_settled;
  double centre_det;
  double centre_least;
  int    main_tap[2];
  double row_delay[2];
} result_t;

/* =============================================================================
 * Demultiplexing monitor
 * =============================================================================
 *
 * Correlates the butterfly output with the transmitted symbols of both
 * polarizations at every delay, so the measure needs no carrier recovery:
 * h_pq(d) = E[X_p(n) conj(c_q(n - d))]. The isolation of output p is the power
 * of its strongest (q, d) over the power of the other source within two
 * symbols of that delay.
 */
#define MON_DELAYS 48
#define SKEW_SYMBOLS 512

typedef struct {
  double c_re[2][2][MON_DELAYS];
  double c_im[2][2][MON_DELAYS];
  long   count;
} monitor_t;

static void monitor_take(monitor_t *mon, wsc_chan_t *ch, const double *x_re,
                         const double *x_im, long block, int symbols) {
  int k;
  int p;
  int q;
  int d;
  for (k = 0; k < symbols; k++) {
    long n = block * symbols + k;
    if (n < MON_DELAYS) {
      continue;
    }
    for (q = 0; q < 2; q++) {
      for (d = 0; d < MON_DELAYS; d++) {
        double c_re;
        double c_im;
        wsc_chan_tx_point(ch, q, (int)(n - d), &c_re, &c_im);
        for (p = 0; p < 2; p++) {
          double xr = x_re[p * 16 + k];
          double xi = x_im[p * 16 + k];
          mon->c_re[p][q][d] += xr * c_re + xi * c_im;
          mon->c_im[p][q][d] += xi * c_re - xr * c_im;
        }
      }
    }
    mon->count++;
  }
}

static void monitor_result(const monitor_t *mon, double *iso_db, int *source, int *delay,
                           double *gain) {
  int p;
  for (p = 0; p < 2; p++) {
    double best = -1.0;
    double other = 0.0;
    int    bq = 0;
    int    bd = 0;
    int    q;
    int    d;
    for (q = 0; q < 2; q++) {
      for (d = 0; d < MON_DELAYS; d++) {
        double v = mon->c_re[p][q][d] * mon->c_re[p][q][d] + mon->c_im[p][q][d] * mon->c_im[p][q][d];
        if (v > best) {
          best = v;
          bq   = q;
          bd   = d;
        }
      }
    }
    for (d = bd - 2; d <= bd + 2; d++) {
      if (d >= 0 && d < MON_DELAYS) {
        other += mon->c_re[p][1 - bq][d] * mon->c_re[p][1 - bq][d] +
                 mon->c_im[p][1 - bq][d] * mon->c_im[p][1 - bq][d];
      }
    }
    iso_db[p] = 10.0 * log10((best + 1e-30) / (other + 1e-30));
    source[p] = bq;
    delay[p]  = bd;
    gain[p]   = mon->count ? best / ((double)mon->count * (double)mon->count) : 0.0;
  }
}

/* =============================================================================
 * Tap measures
 * =============================================================================
 *
 * The T/2 taps respond at the symbol rate with Hpi = sum of (-1)^(t-c) M[t],
 * outside the signal band, where the centre-tap start gets no gradient. The
 * rest of the start is |Hpi|^2 over |H0|^2 (Frobenius norms), 1 at the
 * start. The centre-tap ratio is |det M[c]|^2 over the product of its row
 * powers.
 */
#define BAND_SETTLED 0.1

static void tap_measures(wsc_algo_t *model, int taps, double *band_rest, double *centre_det) {
  double h0_re[4] = {0.0};
  double h0_im[4] = {0.0};
  double hpi_re[4] = {0.0};
  double hpi_im[4] = {0.0};
  double c_re[4];
  double c_im[4];
  double h0_norm = 0.0;
  double hpi_norm = 0.0;
  double det_re;
  double det_im;
  double row0;
  double row1;
  int    centre = (taps - 1) / 2;
  int    i;
  int    t;
  for (i = 0; i < 4; i++) {
    for (t = 0; t < taps; t++) {
      double re;
      double im;
      double sign = ((t - centre) & 1) ? -1.0 : 1.0;
      wsc_algo_get_coef(model, i / 2, i % 2, t, &re, &im);
      h0_re[i] += re;
      h0_im[i] += im;
      hpi_re[i] += sign * re;
      hpi_im[i] += sign * im;
      if (t == centre) {
        c_re[i] = re;
        c_im[i] = im;
      }
    }
    h0_norm += h0_re[i] * h0_re[i] + h0_im[i] * h0_im[i];
    hpi_norm += hpi_re[i] * hpi_re[i] + hpi_im[i] * hpi_im[i];
  }
  *band_rest = h0_norm > 0.0 ? hpi_norm / h0_norm : 1.0;
  det_re = c_re[0] * c_re[3] - c_im[0] * c_im[3] - c_re[1] * c_re[2] + c_im[1] * c_im[2];
  det_im = c_re[0] * c_im[3] + c_im[0] * c_re[3] - c_re[1] * c_im[2] - c_im[1] * c_re[2];
  row0 = c_re[0] * c_re[0] + c_im[0] * c_im[0] + c_re[1] * c_re[1] + c_im[1] * c_im[1];
  row1 = c_re[2] * c_re[2] + c_im[2] * c_im[2] + c_re[3] * c_re[3] + c_im[3] * c_im[3];
  *centre_det = row0 * row1 > 0.0 ? (det_re * det_re + det_im * det_im) / (row0 * row1) : 0.0;
}

/* =============================================================================
 * Static differential phase
 * =============================================================================
 *
 * A staged start turns row 1 by stage_turn degrees against row 0, and the
 * turn of the centre taps, arg M00 - arg M11, is printed every window
 * symbols with the mean pair phase of DPC over the window. On an identity
 * channel the centre taps carry the whole differential phase.
 */
#define PI_ALGO      3.14159265358979323846
#define CURVE_POINTS 16

static double row_difference(wsc_algo_t *model, int taps) {
  double a_re;
  double a_im;
  double b_re;
  double b_im;
  wsc_algo_get_coef(model, 0, 0, (taps - 1) / 2, &a_re, &a_im);
  wsc_algo_get_coef(model, 1, 1, (taps - 1) / 2, &b_re, &b_im);
  return atan2(a_im * b_re - a_re * b_im, a_re * b_re + a_im * b_im) * 180.0 / PI_ALGO;
}

/* Mean pair phase of DPC in the model against a static differential phase:
 * after settle blocks of CMA-QAM and DPC from the identity, adaptation
 * stops, and row 1 of the settled taps is turned so that the centre taps
 * differ by each phase in turn, over average blocks each. */
typedef struct {
  int    point;
  int    points;
  long   blocks;
  double sum;
  double base_re[2][WSC_ALGO_MAX_TAPS];
  double base_im[2][WSC_ALGO_MAX_TAPS];
  double base_turn;
} held_t;

static void held_turn(wsc_algo_t *model, const options_t *opt, held_t *held, double degrees) {
  double turn = (degrees - held->base_turn) * PI_ALGO / 180.0;
  int    q;
  int    t;
  for (q = 0; q < 2; q++) {
    for (t = 0; t < opt->taps; t++) {
      double re = held->base_re[q][t];
      double im = held->base_im[q][t];
      wsc_algo_set_coef(model, 1, q, t, re * cos(turn) + im * sin(turn),
                        im * cos(turn) - re * sin(turn));
    }
  }
}

/* One valid block of the held curve; 1 when the last point is done */
static int held_block(wsc_algo_t *model, const options_t *opt, held_t *held, long block) {
  int q;
  int t;
  if (block < opt->settle) {
    return 0;
  }
  if (block == opt->settle) {
    wsc_algo_config(model, "adapt_en", 0);
    for (q = 0; q < 2; q++) {
      for (t = 0; t < opt->taps; t++) {
        wsc_algo_get_coef(model, 1, q, t, &held->base_re[q][t], &held->base_im[q][t]);
      }
    }
    held->base_turn = row_difference(model, opt->taps);
    held->points    = (int)floor((opt->held_high - opt->held_low) / opt->held_step + 0.5) + 1;
    printf("settled at %.3f degrees\n%10s %12s\n", held->base_turn, "phase_deg", "error_deg");
    held_turn(model, opt, held, opt->held_low);
    return 0;
  }
  held->sum += wsc_algo_stat(model, "dpc_phase");
  held->blocks++;
  if (held->blocks < opt->average) {
    return 0;
  }
  printf("%10.3f %12.5f\n", row_difference(model, opt->taps),
         held->sum / (4.0 * (double)held->blocks) * 180.0 / PI_ALGO);
  held->sum    = 0.0;
  held->blocks = 0;
  held->point++;
  if (held->point == held->points) {
    return 1;
  }
  held_turn(model, opt, held, opt->held_low + held->point * opt->held_step);
  return 0;
}

/* Mean pair phase of DPC against a static differential phase phi, with
 * X1 = c1 exp(j phi) + n1 and X2 = c2 + n2 over every pair of first-quadrant
 * points c1, c2 and trials noise draws each. The first quadrant covers every
 * pair, because the pair phase is taken modulo a quarter turn and the noise
 * is circular. Every phase takes the same draws, so the curve is smooth in
 * phi and its zero crossings are sharp. */
static void dpc_curve(const options_t *opt) {
  wsc_algo_t *model = wsc_algo_new(opt->symbols_per_clock, opt->taps);
  double      point_re[CURVE_POINTS];
  double      point_im[CURVE_POINTS];
  int         points = 0;
  double      sigma  = opt->snr_db >= 99.0 ? 0.0 : sqrt(pow(10.0, -opt->snr_db / 10.0) / 2.0);
  int         trials = sigma > 0.0 ? opt->trials : 1;
  int         steps  = (int)floor((opt->curve_high - opt->curve_low) / opt->curve_step + 0.5);
  int         label;
  int         n;

  for (label = 0; label <= wsc_label_mask(opt->format); label++) {
    double re;
    double im;
    wsc_map_label(opt->format, label, &re, &im);
    if (re > 0.0 && im > 0.0) {
      point_re[points] = re;
      point_im[points] = im;
      points++;
    }
  }
  printf("format %d snr_db %.2f trials %d weight %d pairs %d\n", opt->format, opt->snr_db, trials,
         opt->weight, points * points);
  printf("%10s %12s %12s\n", "phase_deg", "error_deg", "error_se_deg");
  for (n = 0; n <= steps; n++) {
    double     phi = (opt->curve_low + n * opt->curve_step) * PI_ALGO / 180.0;
    double     sum    = 0.0;
    double     square = 0.0;
    double     mean;
    long       count = (long)points * points * trials;
    wsc_prng_t prng;
    int        a;
    int        b;
    int        t;
    wsc_prng_seed(&prng, (uint64_t)opt->seed, 1);
    for (a = 0; a < points; a++) {
      double c1_re = point_re[a] * cos(phi) - point_im[a] * sin(phi);
      double c1_im = point_re[a] * sin(phi) + point_im[a] * cos(phi);
      for (b = 0; b < points; b++) {
        for (t = 0; t < trials; t++) {
          double n1_re = sigma > 0.0 ? sigma * wsc_prng_gauss(&prng) : 0.0;
          double n1_im = sigma > 0.0 ? sigma * wsc_prng_gauss(&prng) : 0.0;
          double n2_re = sigma > 0.0 ? sigma * wsc_prng_gauss(&prng) : 0.0;
          double n2_im = sigma > 0.0 ? sigma * wsc_prng_gauss(&prng) : 0.0;
          double v = wsc_algo_pair_phase(model, opt->format, c1_re + n1_re, c1_im + n1_im,
                                         point_re[b] + n2_re, point_im[b] + n2_im, opt->weight);
          sum += v;
          square += v * v;
        }
      }
    }
    mean = sum / (double)count;
    printf("%10.3f %12.5f %12.5f\n", phi * 180.0 / PI_ALGO, mean * 180.0 / PI_ALGO,
           sqrt(fmax(square / (double)count - mean * mean, 0.0) / (double)count) * 180.0 / PI_ALGO);
  }
  wsc_algo_free(model);
}

static void usage(void) {
  fprintf(stderr,
          "usage: run_algo [--format qpsk|16qam|64qam] [--snr dB] [--seed N]\n"
          "                [--symbols N] [--S 16|4] [--taps T] [--mu m] [--half h]\n"
          "                [--jones 0|1|2] [--pdl dB] [--dgd symbols] [--linewidth dfT]\n"
          "                [--foffset Hz] [--rotation rad/s] [--rotation-start N] [--gaps mode]\n"
          "                [--count-after N] [--budget N] [--separate-carrier 0|1]\n"
          "                [--single-ring-blocks N] [--trace] [--window N]\n"
          "                [--sweep low:high:step] [--cma-blocks N] [--mode 0|1]\n"
          "                [--dpc 0|1] [--dpc-mu m] [--dd-mu m] [--seq 0|1|2] [--freq 0|1]\n"
          "                [--monitor N] [--iso dB] [--quiet 0|1] [--sing 0|1|2]\n                [--cma-mu m] [--freq-start N]\n                [--freq-window w] [--freq-acq s] [--freq-track s]\n"
          "                [--dpc-curve low:high:step] [--trials N] [--weight 0|1]\n"
          "                [--stage-turn degrees] [--held-curve low:high:step]\n"
          "                [--settle blocks] [--average blocks]\n");
  exit(2);
}

static int parse_format(const char *text) {
  if (!strcmp(text, "qpsk") || !strcmp(text, "0")) return WSC_FMT_QPSK;
  if (!strcmp(text, "16qam") || !strcmp(text, "1")) return WSC_FMT_QAM16;
  if (!strcmp(text, "64qam") || !strcmp(text, "2")) return WSC_FMT_QAM64;
  usage();
  return 0;
}

static int clamp_llr(double v) {
  double r = floor(v + 0.5);
  return r > 15.0 ? 15 : r < -15.0 ? -15 : (int)r;
}

/* One run. With force set the alignment of result is imposed from the start
 * and the BER of every window is printed. */
static void run(const options_t *opt, double snr_db, const result_t *force, result_t *result) {
  wsc_chan_t *ch    = wsc_chan_new(opt->symbols_per_clock, opt->seed);
  wsc_algo_t *model = wsc_algo_new(opt->symbols_per_clock, opt->taps);
  int         in_re[WSC_CHAN_SAMPLE_WORDS];
  int         in_im[WSC_CHAN_SAMPLE_WORDS];
  int         hard[WSC_CHAN_HARD_WORDS];
  int         llr[WSC_CHAN_LLR_WORDS];
  double      real_llr[WSC_CHAN_LLR_WORDS];
  long        window      = opt->window;
  double      last_bits   = 0.0;
  double      last_errors = 0.0;
  long        next_window = window;
  monitor_t   mon;
  long        model_blocks = 0;
  int         skew_done    = 0;
  monitor_t   skew_mon;
  double      x_re[32];
  double      x_im[32];
  int         set;
  int         k;
  double      dpc_sum    = 0.0;
  long        dpc_blocks = 0;
  held_t      held;
  int         held_done = 0;

  if (ch == NULL || model == NULL) {
    fprintf(stderr, "run_algo: bad build sizes\n");
    exit(2);
  }
  wsc_chan_config(ch, "format", opt->format);
  wsc_chan_config(ch, "snr_db", snr_db);
  wsc_chan_config(ch, "jones", opt->jones);
  wsc_chan_config(ch, "pdl_db", opt->pdl_db);
  wsc_chan_config(ch, "dgd", opt->dgd);
  wsc_chan_config(ch, "linewidth", opt->linewidth);
  wsc_chan_config(ch, "freq_offset_hz", opt->freq_offset_hz);
  wsc_chan_config(ch, "rotation_rad_s", opt->rotation_start > 0 ? 0.0 : opt->rotation_rad_s);
  wsc_chan_config(ch, "gap_mode", opt->gap_mode);
  wsc_chan_config(ch, "align_after", (double)(opt->count_after / 2));
  wsc_chan_config(ch, "count_after", force ? 0.0 : (double)opt->count_after);
  wsc_algo_config(model, "mu_shift", opt->mu_shift);
  wsc_algo_config(model, "half", opt->half);
  wsc_algo_config(model, "separate_carrier", opt->separate_carrier);
  wsc_algo_config(model, "cma_blocks", (double)(opt->cma_blocks > opt->single_ring_blocks
                                                    ? opt->cma_blocks
                                                    : opt->single_ring_blocks));
  wsc_algo_config(model, "cma_shift", opt->cma_shift);
  wsc_algo_config(model, "mode", opt->mode);
  wsc_algo_config(model, "dpc_en", opt->dpc);
  wsc_algo_config(model, "dpc_shift", opt->dpc_shift);
  wsc_algo_config(model, "dd_shift", opt->dd_shift);
  wsc_algo_config(model, "freq_en", opt->freq);
  wsc_algo_config(model, "freq_start", (double)opt->freq_start);
  wsc_algo_config(model, "freq_blocks", (double)(1 << opt->freq_window));
  wsc_algo_config(model, "freq_acq_shift", opt->freq_acq);
  wsc_algo_config(model, "freq_track_shift", opt->freq_track);
  wsc_algo_config(model, "sing_en", opt->sing != 0);
  wsc_algo_config(model, "sing_sum", opt->sing == 2);
  for (set = 0; set < opt->sets; set++) {
    wsc_algo_config(model, opt->set_key[set], opt->set_value[set]);
  }
  if (opt->staged) {
    double turn = opt->stage_turn * PI_ALGO / 180.0;
    wsc_algo_config(model, "dpc_weight", opt->weight);
    wsc_algo_set_coef(model, 1, 1, (opt->taps - 1) / 2, cos(turn), sin(turn));
    printf("%10s %10s %10s\n", "symbol", "turn_deg", "dpc_deg");
  }
  if (opt->seq) {
    wsc_algo_config(model, "seq_track", opt->seq == 1);
    wsc_algo_config(model, "seq_en", 1);
  }
  if (force) {
    wsc_chan_force_align(ch, force->swap, force->delay[0], force->delay[1], force->quadrant[0],
                         force->quadrant[1]);
    wsc_chan_config(ch, "track_quadrant", 0);
    printf("%10s %12s %12s\n", "symbol", "window_ber", "cma_error");
  }

  memset(&held, 0, sizeof(held));
  memset(&mon, 0, sizeof(mon));
  memset(&skew_mon, 0, sizeof(skew_mon));
  memset(result, 0, sizeof(*result));
  result->converged       = -1;
  result->worst_iso_after = 99.0;
  result->band_settled    = -1;
  result->centre_least    = 1.0;
  while (opt->held_step > 0.0
             ? !held_done
             : wsc_chan_stat(ch, "blocks_out") * opt->symbols_per_clock < opt->symbols) {
    int valid;
    int out_valid;
    int out_format;
    int out_formats[16];
    int k;
    if (opt->rotation_start > 0 &&
        (long)wsc_chan_stat(ch, "blocks_out") * opt->symbols_per_clock >= opt->rotation_start) {
      wsc_chan_config(ch, "rotation_rad_s", opt->rotation_rad_s);
    }
    wsc_chan_block(ch, &valid, in_re, in_im);
    wsc_algo_clock_real(model, valid, in_re, in_im, (int)wsc_chan_stat(ch, "block_format"),
                        &out_valid, hard, real_llr, &out_format);
    for (k = 0; k < WSC_CHAN_LLR_WORDS; k++) {
      llr[k] = clamp_llr(real_llr[k]);
    }
    if (valid && opt->monitor > 0) {
      wsc_algo_last_x(model, x_re, x_im);
      monitor_take(&mon, ch, x_re, x_im, model_blocks, opt->symbols_per_clock);
      if (mon.count >= opt->monitor) {
        double iso[2];
        int    source[2];
        int    delay[2];
        double gain[2];
        int    good;
        monitor_result(&mon, iso, source, delay, gain);
        /* the dominant gain must stay within 1.5 dB of unity, since CMA-QAM can
         * also settle with every symbol on the inner ring */
        good = iso[0] >= opt->iso_db && iso[1] >= opt->iso_db && source[0] != source[1] &&
               fabs(10.0 * log10(gain[0] + 1e-30)) <= 1.5 &&
               fabs(10.0 * log10(gain[1] + 1e-30)) <= 1.5;
        if (good && result->converged < 0) {
          result->converged = (model_blocks + 1) * opt->symbols_per_clock;
        }
        if (!good) {
          result->converged = -1;
        }
        if (!opt->quiet) {
          printf("mon %8ld iso %6.2f %6.2f gain %5.2f %5.2f src %d %d del %d %d reinit %.0f ring %.4f dd %.4f dpc %7.3f seq %d "
                 "fw %.0f\n",
                 (model_blocks + 1) * opt->symbols_per_clock, iso[0], iso[1], gain[0], gain[1],
                 source[0],
                 source[1], delay[0], delay[1], wsc_algo_stat(model, "reinits"), wsc_algo_stat(model, "ring_error"),
                 wsc_algo_stat(model, "dd_error"), wsc_algo_stat(model, "dpc_phase"),
                 (int)wsc_algo_stat(model, "seq_state"), wsc_algo_stat(model, "freq_word"));
        }
        result->gain_db[0] = 10.0 * log10(gain[0] + 1e-30);
        result->gain_db[1] = 10.0 * log10(gain[1] + 1e-30);
        result->iso_db[0] = iso[0];
        result->iso_db[1] = iso[1];
        result->source[0] = source[0];
        result->source[1] = source[1];
        memset(&mon, 0, sizeof(mon));
      }
    }
    /* The pilot hunt is not modelled: in the hunt, the delays of the
     * outputs are measured over SKEW_SYMBOLS, and outputs on different
     * sources whose delays differ are aligned once, as the slice does from
     * its skew report */
    if (valid && !skew_done && (int)wsc_algo_stat(model, "seq_state") == 7) {
      wsc_algo_last_x(model, x_re, x_im);
      monitor_take(&skew_mon, ch, x_re, x_im, model_blocks, opt->symbols_per_clock);
      if (skew_mon.count >= SKEW_SYMBOLS) {
        double iso[2];
        int    source[2];
        int    delay[2];
        double gain[2];
        monitor_result(&skew_mon, iso, source, delay, gain);
        if (source[0] != source[1] && delay[0] != delay[1] &&
            abs(delay[1] - delay[0]) <= (opt->taps - 1) / 4) {
          wsc_algo_config(model, "skew_align", (double)(delay[1] - delay[0]));
        }
        skew_done = 1;
      }
    }
    if (valid) {
      double band_rest;
      double centre_det;
      tap_measures(model, opt->taps, &band_rest, &centre_det);
      if ((model_blocks + 1) * opt->symbols_per_clock == opt->budget ||
          (model_blocks * opt->symbols_per_clock < opt->budget &&
           (model_blocks + 1) * opt->symbols_per_clock > opt->budget)) {
        result->band_rest_budget = band_rest;
      }
      if ((model_blocks + 1) * opt->symbols_per_clock == opt->count_after ||
          (model_blocks * opt->symbols_per_clock < opt->count_after &&
           (model_blocks + 1) * opt->symbols_per_clock > opt->count_after)) {
        result->band_rest_deadline = band_rest;
      }
      if (band_rest < BAND_SETTLED && result->band_settled < 0) {
        result->band_settled = (model_blocks + 1) * opt->symbols_per_clock;
      }
      if ((int)wsc_algo_stat(model, "seq_state") == 6 && centre_det < result->centre_least) {
        result->centre_least = centre_det;
      }
      model_blocks++;
    }
    if (valid && opt->held_step > 0.0) {
      held_done = held_block(model, opt, &held, model_blocks - 1);
    }
    if (valid && opt->staged) {
      dpc_sum += wsc_algo_stat(model, "dpc_phase");
      dpc_blocks++;
      if (model_blocks * opt->symbols_per_clock >= next_window) {
        printf("%10ld %10.3f %10.4f\n", next_window, row_difference(model, opt->taps),
               dpc_sum / (4.0 * (double)dpc_blocks) * 180.0 / PI_ALGO);
        dpc_sum    = 0.0;
        dpc_blocks = 0;
        next_window += window;
      }
    }
    for (k = 0; k < 16; k++) {
      out_formats[k] = out_format;
    }
    wsc_chan_observe(ch, out_valid, hard, llr, out_formats);
    if (force && wsc_chan_stat(ch, "blocks_out") * opt->symbols_per_clock >= next_window) {
      double bits   = wsc_chan_stat(ch, "bits");
      double errors = wsc_chan_stat(ch, "bit_errors");
      printf("%10ld %12.3e %12.4f\n", next_window,
             bits > last_bits ? (errors - last_errors) / (bits - last_bits) : 1.0,
             wsc_algo_stat(model, "cma_error"));
      last_bits   = bits;
      last_errors = errors;
      next_window += window;
    }
  }

  result->ber         = wsc_chan_ber(ch);
  result->bits        = wsc_chan_stat(ch, "bits");
  result->mi          = wsc_chan_stat(ch, "mi");
  result->aligned     = (int)wsc_chan_stat(ch, "aligned");
  result->swap        = (int)wsc_chan_stat(ch, "swap");
  result->delay[0]    = (int)wsc_chan_stat(ch, "delay_x");
  result->delay[1]    = (int)wsc_chan_stat(ch, "delay_y");
  result->quadrant[0] = (int)wsc_chan_stat(ch, "quad_x");
  result->quadrant[1] = (int)wsc_chan_stat(ch, "quad_y");
  result->slips       = wsc_chan_stat(ch, "slips");
  result->cma_error   = wsc_algo_stat(model, "cma_error");
  result->ring_error  = wsc_algo_stat(model, "ring_error");
  result->dd_error    = wsc_algo_stat(model, "dd_error");
  result->freq_word   = wsc_algo_stat(model, "freq_word");
  result->shifts      = wsc_algo_stat(model, "shifts");
  tap_measures(model, opt->taps, &result->band_rest, &result->centre_det);
  for (k = 0; k < 2; k++) {
    double best = -1.0;
    double h0[2][2];
    double h1[2][2];
    double n = 0.0;
    double r = 0.0;
    int    t;
    int    q;
    for (q = 0; q < 2; q++) {
      h0[q][0] = h0[q][1] = h1[q][0] = h1[q][1] = 0.0;
      for (t = 0; t < opt->taps; t++) {
        double re;
        double im;
        wsc_algo_get_coef(model, k, q, t, &re, &im);
        h0[q][0] += re;
        h0[q][1] += im;
        h1[q][0] += (t - (opt->taps - 1) / 2) * re;
        h1[q][1] += (t - (opt->taps - 1) / 2) * im;
      }
      n += h1[q][0] * h0[q][0] + h1[q][1] * h0[q][1];
      r += h0[q][0] * h0[q][0] + h0[q][1] * h0[q][1];
    }
    result->row_delay[k] = r > 0.0 ? n / r : 0.0;
    for (t = 0; t < opt->taps; t++) {
      double energy = 0.0;
      int    q;
      for (q = 0; q < 2; q++) {
        double re;
        double im;
        wsc_algo_get_coef(model, k, q, t, &re, &im);
        energy += re * re + im * im;
      }
      if (energy > best) {
        best                 = energy;
        result->main_tap[k] = t;
      }
    }
  }
  wsc_algo_free(model);
  wsc_chan_free(ch);
}

static void print_result(double snr_db, const result_t *r) {
  printf("snr_db %6.2f ber %.4e bits %.0f mi %.4f aligned %d swap %d delay %d %d "
         "quad %d %d slips %.0f cma_error %.4f ring_error %.4f dd_error %.4f "
         "iso %.2f %.2f gain_db %.2f %.2f src %d %d converged %ld freq_word %.0f shifts %.0f "
         "band_rest %.4f band_rest_budget %.4f band_rest_deadline %.4f band_settled %ld "
         "centre_det %.4f centre_least %.4f main_tap %d %d row_delay %.2f %.2f\n",
         snr_db, r->ber, r->bits, r->mi, r->aligned, r->swap, r->delay[0], r->delay[1],
         r->quadrant[0], r->quadrant[1], r->slips, r->cma_error, r->ring_error, r->dd_error,
         r->iso_db[0], r->iso_db[1], r->gain_db[0], r->gain_db[1], r->source[0], r->source[1],
         r->converged, r->freq_word, r->shifts, r->band_rest, r->band_rest_budget,
         r->band_rest_deadline, r->band_settled, r->centre_det,
         r->centre_least, r->main_tap[0], r->main_tap[1], r->row_delay[0], r->row_delay[1]);
}

int main(int argc, char **argv) {
  options_t opt;
  result_t  result;
  int       a;

  memset(&opt, 0, sizeof(opt));
  opt.format            = WSC_FMT_QAM16;
  opt.snr_db            = 16.0;
  opt.seed              = 1;
  opt.symbols           = 400000;
  opt.symbols_per_clock = 16;
  opt.taps              = 11;
  opt.mu_shift          = 10;
  opt.half              = 2;
  opt.jones             = 1;
  opt.count_after       = 100000;
  opt.budget            = 29600;
  opt.window            = 8192;
  opt.dpc_shift         = 5;
  opt.dd_shift          = 8;
  opt.iso_db            = 20.0;
  opt.freq_window       = 4;
  opt.freq_acq          = 2;
  opt.freq_track        = 6;
  opt.trials            = 400;
  opt.settle            = 2000;
  opt.average           = 4000;

  for (a = 1; a < argc; a++) {
    const char *arg   = argv[a];
    const char *value = a + 1 < argc ? argv[a + 1] : NULL;
    if (!strcmp(arg, "--trace")) {
      opt.trace = 1;
      continue;
    }
    if (value == NULL) {
      usage();
    }
    a++;
    if (!strcmp(arg, "--format")) opt.format = parse_format(value);
    else if (!strcmp(arg, "--snr")) opt.snr_db = atof(value);
    else if (!strcmp(arg, "--seed")) opt.seed = atoi(value);
    else if (!strcmp(arg, "--symbols")) opt.symbols = atol(value);
    else if (!strcmp(arg, "--S")) opt.symbols_per_clock = atoi(value);
    else if (!strcmp(arg, "--taps")) opt.taps = atoi(value);
    else if (!strcmp(arg, "--mu")) opt.mu_shift = atoi(value);
    else if (!strcmp(arg, "--half")) opt.half = atoi(value);
    else if (!strcmp(arg, "--jones")) opt.jones = atoi(value);
    else if (!strcmp(arg, "--pdl")) opt.pdl_db = atof(value);
    else if (!strcmp(arg, "--dgd")) opt.dgd = atof(value);
    else if (!strcmp(arg, "--linewidth")) opt.linewidth = atof(value);
    else if (!strcmp(arg, "--foffset")) opt.freq_offset_hz = atof(value);
    else if (!strcmp(arg, "--rotation")) opt.rotation_rad_s = atof(value);
    else if (!strcmp(arg, "--rotation-start")) opt.rotation_start = atol(value);
    else if (!strcmp(arg, "--gaps")) opt.gap_mode = atoi(value);
    else if (!strcmp(arg, "--separate-carrier")) opt.separate_carrier = atoi(value);
    else if (!strcmp(arg, "--single-ring-blocks")) opt.single_ring_blocks = atol(value);
    else if (!strcmp(arg, "--count-after")) opt.count_after = atol(value);
    else if (!strcmp(arg, "--budget")) opt.budget = atol(value);
    else if (!strcmp(arg, "--window")) opt.window = atol(value);
    else if (!strcmp(arg, "--cma-blocks")) opt.cma_blocks = atol(value);
    else if (!strcmp(arg, "--mode")) opt.mode = atoi(value);
    else if (!strcmp(arg, "--dpc")) opt.dpc = atoi(value);
    else if (!strcmp(arg, "--dpc-mu")) opt.dpc_shift = atoi(value);
    else if (!strcmp(arg, "--dd-mu")) opt.dd_shift = atoi(value);
    else if (!strcmp(arg, "--seq")) opt.seq = atoi(value);
    else if (!strcmp(arg, "--freq")) opt.freq = atoi(value);
    else if (!strcmp(arg, "--monitor")) opt.monitor = atol(value);
    else if (!strcmp(arg, "--iso")) opt.iso_db = atof(value);
    else if (!strcmp(arg, "--quiet")) opt.quiet = atoi(value);
    else if (!strcmp(arg, "--sing")) opt.sing = atoi(value);
    else if (!strcmp(arg, "--cma-mu")) opt.cma_shift = atoi(value);
    else if (!strcmp(arg, "--freq-start")) opt.freq_start = atol(value);
    else if (!strcmp(arg, "--set")) {
      if (opt.sets == 16 || sscanf(value, "%31[a-z_]=%lf", opt.set_key[opt.sets],
                                   &opt.set_value[opt.sets]) != 2) {
        usage();
      }
      opt.sets++;
    }
    else if (!strcmp(arg, "--freq-window")) opt.freq_window = atoi(value);
    else if (!strcmp(arg, "--freq-acq")) opt.freq_acq = atoi(value);
    else if (!strcmp(arg, "--freq-track")) opt.freq_track = atoi(value);
    else if (!strcmp(arg, "--trials")) opt.trials = atoi(value);
    else if (!strcmp(arg, "--weight")) opt.weight = atoi(value);
    else if (!strcmp(arg, "--stage-turn")) {
      opt.staged     = 1;
      opt.stage_turn = atof(value);
    }
    else if (!strcmp(arg, "--settle")) opt.settle = atol(value);
    else if (!strcmp(arg, "--average")) opt.average = atol(value);
    else if (!strcmp(arg, "--held-curve")) {
      if (sscanf(value, "%lf:%lf:%lf", &opt.held_low, &opt.held_high, &opt.held_step) != 3 ||
          opt.held_step <= 0.0) {
        usage();
      }
    }
    else if (!strcmp(arg, "--dpc-curve")) {
      if (sscanf(value, "%lf:%lf:%lf", &opt.curve_low, &opt.curve_high, &opt.curve_step) != 3 ||
          opt.curve_step <= 0.0) {
        usage();
      }
    }
    else if (!strcmp(arg, "--sweep")) {
      if (sscanf(value, "%lf:%lf:%lf", &opt.sweep_low, &opt.sweep_high, &opt.sweep_step) != 3 ||
          opt.sweep_step <= 0.0) {
        usage();
      }
    } else {
      usage();
    }
  }

  if (opt.window < 16 || opt.trials < 1) {
    usage();
  }
  if (opt.curve_step > 0.0) {
    dpc_curve(&opt);
    return 0;
  }

  /* SNR sweep with the SNR at BER 1e-3 interpolated in log BER */
  if (opt.sweep_step > 0.0) {
    double previous_snr = 0.0;
    double previous_ber = 0.0;
    double required     = -1.0;
    double snr;
    int    first = 1;
    for (snr = opt.sweep_low; snr <= opt.sweep_high + 1e-9; snr += opt.sweep_step) {
      run(&opt, snr, NULL, &result);
      print_result(snr, &result);
      if (!first && required < 0.0 && previous_ber > 1e-3 && result.ber <= 1e-3 &&
          result.ber > 0.0) {
        double f = (log10(previous_ber) + 3.0) / (log10(previous_ber) - log10(result.ber));
        required = previous_snr + f * (snr - previous_snr);
      }
      previous_snr = snr;
      previous_ber = result.ber;
      first        = 0;
    }
    if (required < 0.0) {
      printf("required_snr_db none (BER 1e-3 not bracketed)\n");
      return 1;
    }
    printf("required_snr_db %.2f\n", required);
    return 0;
  }

  run(&opt, opt.snr_db, NULL, &result);
  print_result(opt.snr_db, &result);
  if (opt.staged || opt.held_step > 0.0) {
    return 0;
  }
  if (opt.trace && result.aligned) {
    result_t traced;
    run(&opt, opt.snr_db, &result, &traced);
  }
  return result.aligned ? 0 : 1;
}

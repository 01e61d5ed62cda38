/* =============================================================================
 * run_algo.c: BER of the double-precision model on the channel emulator
 * ============================================================================= */

#include "../chan/wsc_chan.h"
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
  int    gap_mode;
  int    separate_carrier;
  long   single_ring_blocks;
  long   count_after;
  int    trace;
  long   window;
  double sweep_low;
  double sweep_high;
  double sweep_step;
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
} result_t;

static void usage(void) {
  fprintf(stderr,
          "usage: run_algo [--format qpsk|16qam|64qam] [--snr dB] [--seed N]\n"
          "                [--symbols N] [--S 16|4] [--taps T] [--mu m] [--half h]\n"
          "                [--jones 0|1|2] [--pdl dB] [--dgd symbols] [--linewidth dfT]\n"
          "                [--foffset Hz] [--rotation rad/s] [--gaps mode]\n"
          "                [--count-after N] [--separate-carrier 0|1]\n"
          "                [--single-ring-blocks N] [--trace] [--window N]\n"
          "                [--sweep low:high:step]\n");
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
  wsc_chan_config(ch, "rotation_rad_s", opt->rotation_rad_s);
  wsc_chan_config(ch, "gap_mode", opt->gap_mode);
  wsc_chan_config(ch, "align_after", (double)(opt->count_after / 2));
  wsc_chan_config(ch, "count_after", force ? 0.0 : (double)opt->count_after);
  wsc_algo_config(model, "mu_shift", opt->mu_shift);
  wsc_algo_config(model, "half", opt->half);
  wsc_algo_config(model, "separate_carrier", opt->separate_carrier);
  wsc_algo_config(model, "single_ring_blocks", (double)opt->single_ring_blocks);
  if (force) {
    wsc_chan_force_align(ch, force->swap, force->delay[0], force->delay[1], force->quadrant[0],
                         force->quadrant[1]);
    wsc_chan_config(ch, "track_quadrant", 0);
    printf("%10s %12s %12s\n", "symbol", "window_ber", "cma_error");
  }

  while (wsc_chan_stat(ch, "blocks_out") * opt->symbols_per_clock < opt->symbols) {
    int valid;
    int out_valid;
    int out_format;
    int k;
    wsc_chan_block(ch, &valid, in_re, in_im);
    wsc_algo_clock_real(model, valid, in_re, in_im, (int)wsc_chan_stat(ch, "block_format"),
                        &out_valid, hard, real_llr, &out_format);
    for (k = 0; k < WSC_CHAN_LLR_WORDS; k++) {
      llr[k] = clamp_llr(real_llr[k]);
    }
    wsc_chan_observe(ch, out_valid, hard, llr, out_format);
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
  wsc_algo_free(model);
  wsc_chan_free(ch);
}

static void print_result(double snr_db, const result_t *r) {
  printf("snr_db %6.2f ber %.4e bits %.0f mi %.4f aligned %d swap %d delay %d %d "
         "quad %d %d slips %.0f cma_error %.4f\n",
         snr_db, r->ber, r->bits, r->mi, r->aligned, r->swap, r->delay[0], r->delay[1],
         r->quadrant[0], r->quadrant[1], r->slips, r->cma_error);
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
  opt.window            = 8192;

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
    else if (!strcmp(arg, "--gaps")) opt.gap_mode = atoi(value);
    else if (!strcmp(arg, "--separate-carrier")) opt.separate_carrier = atoi(value);
    else if (!strcmp(arg, "--single-ring-blocks")) opt.single_ring_blocks = atol(value);
    else if (!strcmp(arg, "--count-after")) opt.count_after = atol(value);
    else if (!strcmp(arg, "--window")) opt.window = atol(value);
    else if (!strcmp(arg, "--sweep")) {
      if (sscanf(value, "%lf:%lf:%lf", &opt.sweep_low, &opt.sweep_high, &opt.sweep_step) != 3 ||
          opt.sweep_step <= 0.0) {
        usage();
      }
    } else {
      usage();
    }
  }

  /* SNR sweep with the SNR at BER 1e-3 interpolated in log BER */
  if (opt.window < 16) {
    usage();
  }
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
  if (opt.trace && result.aligned) {
    result_t traced;
    run(&opt, opt.snr_db, &result, &traced);
  }
  return result.aligned ? 0 : 1;
}

/* =============================================================================
 * test_chan.c: self-test of the channel emulator
 * ============================================================================= */

#include "wsc_chan.h"
#include "wsc_prng.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int failures;

static void check(int ok, const char *what, double got, double want) {
  printf("%-4s %-58s got %-12.6g want %.6g\n", ok ? "ok" : "FAIL", what, got, want);
  if (!ok) {
    failures++;
  }
}

static double q_function(double x) {
  return 0.5 * erfc(x / sqrt(2.0));
}

static double theory_ber(int format, double snr_db) {
  double es_n0 = pow(10.0, snr_db / 10.0);
  if (format == WSC_FMT_QPSK) {
    return q_function(sqrt(es_n0));
  }
  /* Gray 16-QAM, exact */
  {
    double x = sqrt(es_n0 / 5.0);
    return 0.75 * q_function(x) + 0.5 * q_function(3.0 * x) - 0.25 * q_function(5.0 * x);
  }
}

/* ============================================================================
 * Ideal receiver: even samples, nearest point, optional swap and rotation
 * ============================================================================ */

static double ideal_ber(int format, double snr_db, int seed, long blocks, int swap, int turns_y,
                        int *aligned_swap, int *quad_y) {
  wsc_chan_t *ch = wsc_chan_new(16, seed);
  int         in_re[WSC_CHAN_SAMPLE_WORDS];
  int         in_im[WSC_CHAN_SAMPLE_WORDS];
  int         hard[WSC_CHAN_HARD_WORDS];
  int         llr[WSC_CHAN_LLR_WORDS];
  int         formats[16];
  double      ber;
  long        b;

  wsc_chan_config(ch, "format", format);
  wsc_chan_config(ch, "snr_db", snr_db);
  wsc_chan_config(ch, "align_after", 2048);
  for (b = 0; b < blocks; b++) {
    int    valid;
    double scale;
    int    pol;
    int    k;
    wsc_chan_block(ch, &valid, in_re, in_im);
    scale = wsc_chan_stat(ch, "scale");
    memset(hard, 0, sizeof(hard));
    memset(llr, 0, sizeof(llr));
    for (pol = 0; pol < 2; pol++) {
      int source = swap ? 1 - pol : pol;
      for (k = 0; k < 16; k++) {
        double re = in_re[source * WSC_CHAN_SAMPLE_STRIDE + 2 * k] / scale;
        double im = in_im[source * WSC_CHAN_SAMPLE_STRIDE + 2 * k] / scale;
        int    label;
        int    bit;
        int    t;
        if (pol == 1) {
          for (t = 0; t < turns_y; t++) {
            double v = re;
            re       = -im;
            im       = v;
          }
        }
        label                 = wsc_demap_hard(format, re, im);
        hard[pol * 16 + k]    = label;
        for (bit = 0; bit < wsc_bits_per_symbol(format); bit++) {
          llr[(pol * 16 + k) * 6 + bit] = ((label >> bit) & 1) ? -3 : 3;
        }
      }
    }
    for (k = 0; k < 16; k++) {
      formats[k] = format;
    }
    wsc_chan_observe(ch, valid, hard, llr, formats);
  }
  ber           = wsc_chan_ber(ch);
  *aligned_swap = (int)wsc_chan_stat(ch, "swap");
  *quad_y       = (int)wsc_chan_stat(ch, "quad_y");
  check(wsc_chan_stat(ch, "hard_llr_conflicts") == 0, "no hard/LLR conflicts",
        wsc_chan_stat(ch, "hard_llr_conflicts"), 0);
  check(wsc_chan_stat(ch, "delay_x") == 0 && wsc_chan_stat(ch, "delay_y") == 0,
        "ideal receiver delay is zero", wsc_chan_stat(ch, "delay_x"), 0);
  wsc_chan_free(ch);
  return ber;
}

static void test_ber(void) {
  static const struct {
    int    format;
    double snr_db;
  } cases[] = {{0, 6.0}, {0, 9.8}, {1, 12.0}, {1, 16.5}};
  int c;
  for (c = 0; c < 4; c++) {
    int    swap;
    int    quad;
    double want = theory_ber(cases[c].format, cases[c].snr_db);
    double got  = ideal_ber(cases[c].format, cases[c].snr_db, 11 + c, 60000, 0, 0, &swap, &quad);
    char   what[96];
    snprintf(what, sizeof(what), "ideal BER %s at %.1f dB within 10%% of theory",
             cases[c].format ? "16-QAM" : "QPSK", cases[c].snr_db);
    check(fabs(got / want - 1.0) < 0.10, what, got, want);
  }

  /* swapped and rotated outputs are found and cost nothing */
  {
    int    swap;
    int    quad;
    double want = theory_ber(1, 14.0);
    double got  = ideal_ber(1, 14.0, 21, 30000, 1, 1, &swap, &quad);
    check(swap == 1, "swap found", swap, 1);
    check(quad == 1, "quadrant of Y found", quad, 1);
    check(fabs(got / want - 1.0) < 0.15, "BER with swap and rotation near theory", got, want);
  }
}

/* ============================================================================
 * Figures per output and realignment
 * ============================================================================ */

/* Ideal receiver on 16-QAM with output X at the gain given, or with the
 * outputs exchanged */
static void receive_blocks(wsc_chan_t *ch, long blocks, double gain_x, int swap) {
  int  in_re[WSC_CHAN_SAMPLE_WORDS];
  int  in_im[WSC_CHAN_SAMPLE_WORDS];
  int  hard[WSC_CHAN_HARD_WORDS];
  int  llr[WSC_CHAN_LLR_WORDS];
  int  formats[16];
  long b;
  int  k;
  for (k = 0; k < 16; k++) {
    formats[k] = WSC_FMT_QAM16;
  }
  for (b = 0; b < blocks; b++) {
    int    valid;
    double scale;
    int    pol;
    wsc_chan_block(ch, &valid, in_re, in_im);
    scale = wsc_chan_stat(ch, "scale");
    memset(hard, 0, sizeof(hard));
    memset(llr, 0, sizeof(llr));
    for (pol = 0; pol < 2; pol++) {
      int    source = swap ? 1 - pol : pol;
      double gain   = pol == 0 ? gain_x : 1.0;
      for (k = 0; k < 16; k++) {
        double re    = gain * in_re[source * WSC_CHAN_SAMPLE_STRIDE + 2 * k] / scale;
        double im    = gain * in_im[source * WSC_CHAN_SAMPLE_STRIDE + 2 * k] / scale;
        int    label = wsc_demap_hard(WSC_FMT_QAM16, re, im);
        int    bit;
        hard[pol * 16 + k] = label;
        for (bit = 0; bit < 4; bit++) {
          llr[(pol * 16 + k) * 6 + bit] = ((label >> bit) & 1) ? -3 : 3;
        }
      }
    }
    wsc_chan_observe(ch, valid, hard, llr, formats);
  }
}

static void test_outputs(void) {
  wsc_chan_t *ch   = wsc_chan_new(16, 31);
  double      want = theory_ber(1, 16.5);
  double      ber_x;
  double      ber_y;

  /* At 0.59 of the nominal gain the outer levels of X decide as inner ones,
   * about 0.22 of its bits wrong, and the symbol error rate of 0.75 needs a
   * wider acceptance than the default */
  wsc_chan_config(ch, "format", WSC_FMT_QAM16);
  wsc_chan_config(ch, "snr_db", 16.5);
  wsc_chan_config(ch, "align_after", 2048);
  wsc_chan_config(ch, "align_max_ser", 0.85);
  receive_blocks(ch, 4000, 0.59, 0);
  ber_x = wsc_chan_stat(ch, "bit_errors_x") / wsc_chan_stat(ch, "bits_x");
  ber_y = wsc_chan_stat(ch, "bit_errors_y") / wsc_chan_stat(ch, "bits_y");
  check(wsc_chan_stat(ch, "aligned") == 1 && wsc_chan_stat(ch, "swap") == 0,
        "aligned with output X at a wrong gain", wsc_chan_stat(ch, "aligned"), 1);
  check(wsc_chan_stat(ch, "bits_x") + wsc_chan_stat(ch, "bits_y") == wsc_chan_stat(ch, "bits") &&
            wsc_chan_stat(ch, "bit_errors_x") + wsc_chan_stat(ch, "bit_errors_y") ==
                wsc_chan_stat(ch, "bit_errors"),
        "figures per output add up to the totals", wsc_chan_stat(ch, "bits_x"),
        wsc_chan_stat(ch, "bits") / 2.0);
  check(ber_x > 0.18 && ber_x < 0.26, "BER of output X at 0.59 of the gain", ber_x, 0.22);
  check(fabs(ber_y / want - 1.0) < 0.25, "BER of output Y near theory", ber_y, want);

  /* The outputs exchanged: the kept alignment fails, a new one finds them */
  wsc_chan_config(ch, "realign", 0);
  check(wsc_chan_stat(ch, "aligned") == 0, "realign drops the alignment",
        wsc_chan_stat(ch, "aligned"), 0);
  receive_blocks(ch, 200, 1.0, 1);
  wsc_chan_restart_count(ch);
  receive_blocks(ch, 4000, 1.0, 1);
  ber_x = wsc_chan_stat(ch, "bit_errors_x") / wsc_chan_stat(ch, "bits_x");
  check(wsc_chan_stat(ch, "aligned") == 1 && wsc_chan_stat(ch, "swap") == 1,
        "exchanged outputs found after realign", wsc_chan_stat(ch, "swap"), 1);
  check(fabs(ber_x / want - 1.0) < 0.25, "BER of output X after realign near theory", ber_x, want);
  wsc_chan_free(ch);
}

/* ============================================================================
 * Labels, power and ISI
 * ============================================================================ */

static void test_labels(void) {
  static const int qam64_dim[8] = {1, 5, 7, 3, 2, 6, 4, 0};
  int              format;
  int              ok = 1;
  int              n;

  /* 64-QAM dimension labels from -7A up: 100 101 111 110 010 011 001 000 */
  for (n = 0; n < 8; n++) {
    double re;
    double im;
    wsc_map_label(WSC_FMT_QAM64, qam64_dim[n], &re, &im);
    ok &= fabs(re * sqrt(42.0) - (2 * n - 7)) < 1e-9;
  }
  check(ok, "64-QAM Gray labels of the I dimension", ok, 1);

  for (format = 0; format < 3; format++) {
    int    count = 1 << wsc_bits_per_symbol(format);
    double power = 0.0;
    int    label;
    int    gray  = 1;
    ok = 1;
    for (label = 0; label < count; label++) {
      double re;
      double im;
      int    other;
      wsc_map_label(format, label, &re, &im);
      power += re * re + im * im;
      ok &= wsc_demap_hard(format, re, im) == label;
      ok &= wsc_rotate_label(format, wsc_rotate_label(format, label, 1), 3) == label;
      for (other = 0; other < count; other++) {
        double re2;
        double im2;
        double dist;
        wsc_map_label(format, other, &re2, &im2);
        dist = hypot(re - re2, im - im2);
        if (other != label && dist < 2.0 * (format == 0 ? 1.0 / sqrt(2.0)
                                             : format == 1 ? 1.0 / sqrt(10.0)
                                                           : 1.0 / sqrt(42.0)) + 1e-9) {
          int diff = label ^ other;
          gray &= diff != 0 && (diff & (diff - 1)) == 0;
        }
      }
    }
    check(ok, "map, demap and rotation round trip", ok, 1);
    check(gray, "nearest neighbours differ in one bit", gray, 1);
    check(fabs(power / count - 1.0) < 1e-12, "unit mean power of the constellation",
          power / count, 1.0);
  }
}

static void test_samples(void) {
  wsc_chan_t *ch = wsc_chan_new(16, 5);
  int         in_re[WSC_CHAN_SAMPLE_WORDS];
  int         in_im[WSC_CHAN_SAMPLE_WORDS];
  double      analog_re[WSC_CHAN_SAMPLE_WORDS];
  double      analog_im[WSC_CHAN_SAMPLE_WORDS];
  double      worst  = 0.0;
  double      power  = 0.0;
  double      energy = 0.0;
  long        count  = 0;
  long        data   = 0;
  long        b;

  wsc_chan_config(ch, "format", WSC_FMT_QAM64);
  for (b = 0; b < 20000; b++) {
    int valid;
    int pol;
    int k;
    wsc_chan_block(ch, &valid, in_re, in_im);
    wsc_chan_last_analog(ch, analog_re, analog_im);
    for (pol = 0; pol < 2; pol++) {
      for (k = 0; k < 16; k++) {
        int    index = (int)(b * 16 + k);
        double re;
        double im;
        wsc_chan_tx_point(ch, pol, index, &re, &im);
        if (b > 2) {
          double e = hypot(analog_re[pol * 32 + 2 * k] - re, analog_im[pol * 32 + 2 * k] - im);
          worst = e > worst ? e : worst;
        }
        if (!wsc_chan_tx_pilot(ch, index)) {
          energy += re * re + im * im;
          data++;
        }
      }
      for (k = 0; k < 32; k++) {
        double v = in_re[pol * 32 + k];
        double w = in_im[pol * 32 + k];
        power += v * v + w * w;
        count++;
      }
    }
  }
  check(worst < 1e-9, "even samples equal the sent points (no ISI)", worst, 0);
  check(fabs(energy / data - 1.0) < 0.01, "unit mean power of sent 64-QAM data", energy / data,
        1.0);
  check(fabs(power / count / 1024.0 - 1.0) < 0.05, "mean |sample|^2 per polarization",
        power / count, 1024.0);
  check(wsc_chan_stat(ch, "saturated") / wsc_chan_stat(ch, "samples") < 1e-4,
        "8-bit saturation rate, 64-QAM without noise",
        wsc_chan_stat(ch, "saturated") / wsc_chan_stat(ch, "samples"), 1e-4);
  wsc_chan_free(ch);

  ch = wsc_chan_new(16, 6);
  wsc_chan_config(ch, "format", WSC_FMT_QAM16);
  wsc_chan_config(ch, "snr_db", 10.0);
  wsc_chan_config(ch, "jones", 1);
  wsc_chan_config(ch, "pdl_db", 3.0);
  power = 0.0;
  count = 0;
  for (b = 0; b < 20000; b++) {
    int valid;
    int k;
    wsc_chan_block(ch, &valid, in_re, in_im);
    for (k = 0; k < 64; k++) {
      power += (double)in_re[k] * in_re[k] + (double)in_im[k] * in_im[k];
    }
    count += 64;
  }
  check(fabs(power / count / 1024.0 - 1.0) < 0.05, "mean |sample|^2 with noise and PDL",
        power / count, 1024.0);
  check(wsc_chan_stat(ch, "saturated") / wsc_chan_stat(ch, "samples") < 1e-4,
        "8-bit saturation rate, 16-QAM at 10 dB with 3 dB PDL",
        wsc_chan_stat(ch, "saturated") / wsc_chan_stat(ch, "samples"), 1e-4);
  wsc_chan_free(ch);
}

/* ============================================================================
 * Pilots, frame numbers and the format switch
 * ============================================================================ */

static void test_pilots(void) {
  wsc_chan_t *ch = wsc_chan_new(16, 9);
  int         in_re[WSC_CHAN_SAMPLE_WORDS];
  int         in_im[WSC_CHAN_SAMPLE_WORDS];
  int         quad[2][WSC_FRAME_PILOTS];
  int         positions_ok = 1;
  int         corners_ok   = 1;
  int         decoded_ok   = 1;
  int         frames       = 0;
  long        b;
  unsigned    expected     = 0xFFFE;

  wsc_chan_config(ch, "format", WSC_FMT_QAM16);
  wsc_chan_config(ch, "first_frame", 0xFFFE);
  wsc_chan_config(ch, "switch_frame", 0x0000);
  wsc_chan_config(ch, "switch_format", WSC_FMT_QAM64);
  wsc_chan_config(ch, "snr_db", 18.0);
  wsc_chan_config(ch, "jones", 2);

  for (b = 0; b < 4 * WSC_FRAME_SYMBOLS / 16; b++) {
    int    valid;
    double scale;
    int    k;
    wsc_chan_block(ch, &valid, in_re, in_im);
    scale = wsc_chan_stat(ch, "scale");
    for (k = 0; k < 16; k++) {
      int index    = (int)(b * 16 + k);
      int position = index % WSC_FRAME_SYMBOLS;
      int pilot    = wsc_chan_tx_pilot(ch, index);
      int pol;
      positions_ok &= pilot == (position % WSC_PILOT_SPACING == WSC_PILOT_OFFSET);
      if (!pilot) {
        continue;
      }
      for (pol = 0; pol < 2; pol++) {
        int format = wsc_chan_tx_format(ch, index);
        int label  = wsc_chan_tx_label(ch, pol, index);
        int corner = 0;
        int q;
        for (q = 0; q < 4; q++) {
          corner |= label == wsc_corner_label(format, q);
        }
        corners_ok &= corner;
      }
    }
    /* pilot quadrants from the received samples through the inverse channel */
    for (k = 0; k < 16; k++) {
      int index    = (int)(b * 16 + k);
      int position = index % WSC_FRAME_SYMBOLS;
      if (wsc_chan_tx_pilot(ch, index) && position / WSC_PILOT_SPACING < 16) {
        /* example matrix scaled to unit mean power gain */
        static const double j_re[2][2] = {{0.9808, 0.4619}, {-0.2079, 0.7846}};
        static const double j_im[2][2] = {{0.1951, -0.1913}, {-0.1389, -0.1561}};
        double norm = 0.0;
        double det_re;
        double det_im;
        double r_re[2];
        double r_im[2];
        double c_re[2];
        double c_im[2];
        int    p;
        int    q;
        for (p = 0; p < 2; p++) {
          for (q = 0; q < 2; q++) {
            norm += j_re[p][q] * j_re[p][q] + j_im[p][q] * j_im[p][q];
          }
        }
        norm = sqrt(2.0 / norm);
        for (p = 0; p < 2; p++) {
          r_re[p] = in_re[p * 32 + 2 * k] / scale / norm;
          r_im[p] = in_im[p * 32 + 2 * k] / scale / norm;
        }
        /* c = J^-1 r */
        det_re = j_re[0][0] * j_re[1][1] - j_im[0][0] * j_im[1][1] -
                 (j_re[0][1] * j_re[1][0] - j_im[0][1] * j_im[1][0]);
        det_im = j_re[0][0] * j_im[1][1] + j_im[0][0] * j_re[1][1] -
                 (j_re[0][1] * j_im[1][0] + j_im[0][1] * j_re[1][0]);
        for (p = 0; p < 2; p++) {
          double a_re = p == 0 ? j_re[1][1] : -j_re[1][0];
          double a_im = p == 0 ? j_im[1][1] : -j_im[1][0];
          double b_re = p == 0 ? -j_re[0][1] : j_re[0][0];
          double b_im = p == 0 ? -j_im[0][1] : j_im[0][0];
          double n_re = a_re * r_re[0] - a_im * r_im[0] + b_re * r_re[1] - b_im * r_im[1];
          double n_im = a_re * r_im[0] + a_im * r_re[0] + b_re * r_im[1] + b_im * r_re[1];
          double d2   = det_re * det_re + det_im * det_im;
          c_re[p]     = (n_re * det_re + n_im * det_im) / d2;
          c_im[p]     = (n_im * det_re - n_re * det_im) / d2;
        }
        /* rotate X by pi/2 and Y by pi, as a receiver without pilots may */
        quad[0][position / WSC_PILOT_SPACING] = (wsc_point_quadrant(c_re[0], c_im[0]) + 1) & 3;
        quad[1][position / WSC_PILOT_SPACING] = (wsc_point_quadrant(c_re[1], c_im[1]) + 2) & 3;
      }
    }
    if ((b * 16 + 16) % WSC_FRAME_SYMBOLS == 16 * WSC_PILOT_SPACING) {
      unsigned number;
      int      rotation_x;
      int      rotation_y;
      int      status = wsc_frame_decode(quad[0], quad[1], &number, &rotation_x, &rotation_y);
      decoded_ok &= status == 0 && number == expected && rotation_x == 1 && rotation_y == 2;
      printf("     frame %04X decoded %04X rotations %d %d status %d\n", expected, number,
             rotation_x, rotation_y, status);
      expected = (expected + 1) & 0xFFFF;
      frames++;
    }
  }
  check(positions_ok, "one pilot in 32 symbols at the fixed position", positions_ok, 1);
  check(corners_ok, "pilots are corner points of the active format", corners_ok, 1);
  check(decoded_ok && frames == 4, "frame numbers decoded through wrap with rotations", frames,
        4);
  check(wsc_chan_tx_format(ch, 2 * WSC_FRAME_SYMBOLS - 1) == WSC_FMT_QAM16 &&
            wsc_chan_tx_format(ch, 2 * WSC_FRAME_SYMBOLS) == WSC_FMT_QAM64,
        "format switches at frame 0000", wsc_chan_tx_format(ch, 2 * WSC_FRAME_SYMBOLS),
        WSC_FMT_QAM64);
  {
    int x_differs = 0;
    int k;
    for (k = 0; k < WSC_SYNC_PILOTS; k++) {
      x_differs |= wsc_pilot_quadrant(0, k, 0) != wsc_pilot_quadrant(1, k, 0);
    }
    check(x_differs, "X and Y sync words differ", x_differs, 1);
  }
  wsc_chan_free(ch);
}

/* ============================================================================
 * Reproducibility and rate adapter
 * ============================================================================ */

/* Four switches at frames 3, 5, 7 and 9 from QPSK: 16-QAM, 64-QAM, 16-QAM,
 * QPSK, each from the first symbol of its frame */
static void test_switches(void) {
  static const int expected[12] = {0, 0, 0, 1, 1, 2, 2, 1, 1, 0, 0, 0};
  wsc_chan_t *ch = wsc_chan_new(16, 3);
  int         in_re[WSC_CHAN_SAMPLE_WORDS];
  int         in_im[WSC_CHAN_SAMPLE_WORDS];
  int         ok = 1;
  long        b;

  wsc_chan_config(ch, "format", WSC_FMT_QPSK);
  wsc_chan_config(ch, "first_frame", 0xFFFE);
  wsc_chan_config(ch, "switch_frame", 1);
  wsc_chan_config(ch, "switch_every", 2);
  wsc_chan_config(ch, "switch_format", WSC_FMT_QAM16);
  wsc_chan_config(ch, "switch_format_2", WSC_FMT_QAM64);
  wsc_chan_config(ch, "switch_format_3", WSC_FMT_QAM16);
  wsc_chan_config(ch, "switch_format_4", WSC_FMT_QPSK);
  for (b = 0; b < 12 * WSC_FRAME_SYMBOLS / 16; b++) {
    int valid;
    int k;
    wsc_chan_block(ch, &valid, in_re, in_im);
    for (k = 0; k < 16; k++) {
      int index = (int)(b * 16 + k);
      ok &= wsc_chan_tx_format(ch, index) == expected[index / WSC_FRAME_SYMBOLS];
    }
  }
  check(ok, "scheduled format switches at the first symbol of their frames", ok, 1);
  wsc_chan_free(ch);
}

static unsigned long long stream_hash(int seed, int gap_mode, long clocks, long *valid_count) {
  wsc_chan_t        *ch   = wsc_chan_new(16, seed);
  unsigned long long hash = 1469598103934665603ull;
  int                in_re[WSC_CHAN_SAMPLE_WORDS];
  int                in_im[WSC_CHAN_SAMPLE_WORDS];
  long               c;
  wsc_chan_config(ch, "snr_db", 12.0);
  wsc_chan_config(ch, "linewidth", 1e-4);
  wsc_chan_config(ch, "jones", 1);
  wsc_chan_config(ch, "gap_mode", gap_mode);
  *valid_count = 0;
  for (c = 0; c < clocks; c++) {
    int valid;
    int k;
    wsc_chan_block(ch, &valid, in_re, in_im);
    if (!valid) {
      continue;
    }
    (*valid_count)++;
    if (*valid_count > 2000) {
      continue;
    }
    for (k = 0; k < 64; k++) {
      hash = (hash ^ (unsigned)(in_re[k] & 0xFF)) * 1099511628211ull;
      hash = (hash ^ (unsigned)(in_im[k] & 0xFF)) * 1099511628211ull;
    }
  }
  wsc_chan_free(ch);
  return hash;
}

static void test_reproducible(void) {
  long               valid[6];
  unsigned long long a = stream_hash(3, 0, 20000, &valid[0]);
  unsigned long long b = stream_hash(3, 0, 20000, &valid[0]);
  unsigned long long c = stream_hash(4, 0, 20000, &valid[0]);
  unsigned long long d = stream_hash(3, 4, 20000, &valid[4]);
  wsc_prng_t         p1;
  wsc_prng_t         p2;
  int                same = 1;
  int                k;

  wsc_prng_seed(&p1, 77, 1);
  wsc_prng_seed(&p2, 77, 1);
  for (k = 0; k < 1000; k++) {
    same &= wsc_prng_next(&p1) == wsc_prng_next(&p2);
  }
  check(same, "PRNG repeats from its seed", same, 1);
  check(a == b, "same seed gives the same samples", (double)(a == b), 1);
  check(a != c, "another seed gives other samples", (double)(a != c), 1);
  check(a == d, "gaps leave the sample stream unchanged", (double)(a == d), 1);

  stream_hash(3, 1, 90000, &valid[1]);
  stream_hash(3, 2, 28000, &valid[2]);
  stream_hash(3, 3, 20000, &valid[3]);
  check(valid[0] == 20000, "gap mode 0 valid every clock", valid[0], 20000);
  check(valid[1] == 80000, "gap mode 1 valid fraction 8/9", valid[1], 80000);
  check(valid[2] == 8000, "gap mode 2 valid fraction 8/28", valid[2], 8000);
  check(valid[3] == 10000, "gap mode 3 valid fraction 1/2", valid[3], 10000);
  check(fabs(valid[4] / 20000.0 - 0.9) < 0.01, "gap mode 4 valid fraction 0.9",
        valid[4] / 20000.0, 0.9);
}

/* ============================================================================
 * Fixed Jones matrix
 * ============================================================================ */

/* Blocks of two channels of one seed with every sample equal */
static long equal_blocks(wsc_chan_t *a, wsc_chan_t *b, long blocks) {
  int  a_re[WSC_CHAN_SAMPLE_WORDS];
  int  a_im[WSC_CHAN_SAMPLE_WORDS];
  int  b_re[WSC_CHAN_SAMPLE_WORDS];
  int  b_im[WSC_CHAN_SAMPLE_WORDS];
  long equal = 0;
  long n;
  for (n = 0; n < blocks; n++) {
    int valid;
    wsc_chan_block(a, &valid, a_re, a_im);
    wsc_chan_block(b, &valid, b_re, b_im);
    if (!memcmp(a_re, b_re, sizeof(a_re)) && !memcmp(a_im, b_im, sizeof(a_im))) {
      equal++;
    }
  }
  return equal;
}

static void test_fixed_jones(void) {
  double      angle = 30.0 * 3.14159265358979323846 / 180.0;
  wsc_chan_t *fixed = wsc_chan_new(16, 9);
  wsc_chan_t *other = wsc_chan_new(16, 9);
  long        equal;

  wsc_chan_config(fixed, "snr_db", 20.0);
  wsc_chan_config(other, "snr_db", 20.0);
  wsc_chan_config(fixed, "jones", 5);
  equal = equal_blocks(fixed, other, 2000);
  check(equal == 2000, "fixed matrix at its default equals the identity", equal, 2000);
  wsc_chan_free(fixed);
  wsc_chan_free(other);

  fixed = wsc_chan_new(16, 9);
  other = wsc_chan_new(16, 9);
  wsc_chan_config(fixed, "snr_db", 20.0);
  wsc_chan_config(other, "snr_db", 20.0);
  wsc_chan_config(fixed, "jones", 5);
  wsc_chan_config(fixed, "jones_00_re", cos(angle));
  wsc_chan_config(fixed, "jones_01_re", -sin(angle));
  wsc_chan_config(fixed, "jones_10_re", sin(angle));
  wsc_chan_config(fixed, "jones_11_re", cos(angle));
  wsc_chan_config(other, "jones", 4);
  wsc_chan_config(other, "pdl_axis_deg", 30.0);
  equal = equal_blocks(fixed, other, 2000);
  check(equal == 2000, "fixed matrix of a rotation equals jones 4", equal, 2000);
  wsc_chan_free(fixed);
  wsc_chan_free(other);
}

int main(void) {
  test_labels();
  test_samples();
  test_pilots();
  test_switches();
  test_reproducible();
  test_fixed_jones();
  test_ber();
  test_outputs();
  printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}

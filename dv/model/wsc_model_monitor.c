/* =============================================================================
 * wsc_model_monitor.c: singularity test and monitor arithmetic model
 * ============================================================================= */

#include <math.h>
#include <stdint.h>

#include "wsc_model_arith.h"
#include "wsc_model_ctrl.h"

/* =============================================================================
 * Logarithm in 1/64 octave
 * ============================================================================= */

static int msb64(uint64_t x)
{
  int n = -1;

  while (x != 0u) {
    x >>= 1;
    n++;
  }
  return n;
}

static int log_table(int m)
{
  return (int)lround(64.0 * log2(1.0 + (double)m / 64.0));
}

int wsc_mon_log(uint64_t x)
{
  int n;
  int m;

  if (x == 0u) {
    return 0;
  }
  n = msb64(x);
  if (n >= 6) {
    m = (int)((x >> (n - 6)) & 63u);
  } else {
    m = (int)((x << (6 - n)) & 63u);
  }
  return 64 * n + log_table(m);
}

/* =============================================================================
 * SNR and automatic LLR scale
 * ============================================================================= */

int wsc_mon_snr_code(int64_t power, int64_t error)
{
  int64_t v;

  if (error == 0) {
    return 255;
  }
  v = wsc_rnd(385 * (int64_t)(wsc_mon_log((uint64_t)power) - wsc_mon_log((uint64_t)error)), 11);
  if (v < 0) {
    v = 0;
  }
  if (v > 255) {
    v = 255;
  }
  return (int)v;
}

int wsc_mon_llr_scale(int format, int snr_code)
{
  static const double levels[3] = {91.0, 40.0, 20.0};
  static const double points[3] = {4.0, 16.0, 64.0};
  int f = (format < 0 || format > 2) ? 0 : format;
  double k = 1536.0 / (levels[f] * (points[f] - 1.0));
  long v = lround(k * pow(10.0, (double)snr_code / 40.0));

  return v > 255 ? 255 : (int)v;
}

/* =============================================================================
 * Singularity test
 * ============================================================================= */

static int64_t abs64(int64_t v)
{
  return v < 0 ? -v : v;
}

/* x * 2^-d for d <= 0; sign(x) * floor(|x| / 2^d) for d > 0 */
static int64_t scale_down(int64_t x, int d)
{
  if (d <= 0) {
    return x * ((int64_t)1 << -d);
  }
  return x < 0 ? -((-x) >> d) : x >> d;
}

void wsc_sing_terms(const wsc_cplx_t m[WSC_NUM_POL][WSC_NUM_POL], int64_t *power, int64_t *ref)
{
  uint64_t w = 0u;
  int64_t n[2][2][2];
  int64_t det_re;
  int64_t det_im;
  int64_t p0;
  int64_t p1;
  int64_t dr_re;
  int64_t dr_im;
  int d;
  int p;
  int q;

  /* Normalization */
  for (p = 0; p < 2; p++) {
    for (q = 0; q < 2; q++) {
      w |= (uint64_t)abs64(m[p][q].re) | (uint64_t)abs64(m[p][q].im);
    }
  }
  d = w == 0u ? 0 : msb64(w) - 10;
  for (p = 0; p < 2; p++) {
    for (q = 0; q < 2; q++) {
      n[p][q][0] = scale_down(m[p][q].re, d);
      n[p][q][1] = scale_down(m[p][q].im, d);
    }
  }

  /* Determinant and row powers */
  det_re = (n[0][0][0] * n[1][1][0] - n[0][0][1] * n[1][1][1]) -
           (n[0][1][0] * n[1][0][0] - n[0][1][1] * n[1][0][1]);
  det_im = (n[0][0][0] * n[1][1][1] + n[0][0][1] * n[1][1][0]) -
           (n[0][1][0] * n[1][0][1] + n[0][1][1] * n[1][0][0]);
  p0 = n[0][0][0] * n[0][0][0] + n[0][0][1] * n[0][0][1] + n[0][1][0] * n[0][1][0] +
       n[0][1][1] * n[0][1][1];
  p1 = n[1][0][0] * n[1][0][0] + n[1][0][1] * n[1][0][1] + n[1][1][0] * n[1][1][0] +
       n[1][1][1] * n[1][1][1];

  /* Rounding and squares */
  dr_re  = wsc_rnd(det_re, 8);
  dr_im  = wsc_rnd(det_im, 8);
  p0     = wsc_rnd(p0, 9);
  p1     = wsc_rnd(p1, 9);
  *power = dr_re * dr_re + dr_im * dr_im;
  *ref   = wsc_rnd(p0 * p1, 15);
}

/* =============================================================================
 * PDL and DGD
 * ============================================================================= */

int wsc_mon_pdl_code(int v)
{
  double g;
  long code;

  if (v < 0 || v == 0) {
    return 255;
  }
  if (v > 1023) {
    v = 1023;
  }
  g    = pow(2.0, -(double)v / 128.0);
  code = lround(100.0 * log10((1.0 + g) / (1.0 - g)));
  return code > 255 ? 255 : (int)code;
}

int wsc_mon_dgd_code(int u)
{
  int64_t e;
  int octave;
  int64_t v;

  if (u < 0) {
    return 0;
  }
  e      = (int64_t)lround(1024.0 * pow(2.0, (double)(u % 128) / 128.0));
  octave = u / 128;
  if (octave > 20) {
    return 4095;
  }
  v = (e << octave) / 1024;
  return v > 4095 ? 4095 : (int)v;
}

/* Cut of a set at bit b: the shift k = max(0, msb(V) - b) with V the OR of
 * the magnitudes, 0 for an all-zero set */
static int cut_shift(const int64_t *values, int count, int bit)
{
  uint64_t all = 0u;
  int k;
  int i;

  for (i = 0; i < count; i++) {
    all |= (uint64_t)abs64(values[i]);
  }
  k = all == 0u ? 0 : msb64(all) - bit;
  return k < 0 ? 0 : k;
}

static int cut(int64_t *values, int count, int bit)
{
  int k = cut_shift(values, count, bit);
  int i;

  for (i = 0; i < count; i++) {
    values[i] = wsc_floor_pow2(values[i], k);
  }
  return k;
}

/* In-band delay of a row in quarter taps, floor(4n/r) in [-4C, 4C], by
 * counting */
static int row_delay(int64_t n, int64_t r, int centre)
{
  int delay = -4 * centre;
  int x;

  if (r == 0) {
    return 0;
  }
  for (x = -4 * centre + 1; x <= 4 * centre; x++) {
    if ((int64_t)x * r <= 4 * n) {
      delay++;
    }
  }
  return delay;
}

/* Component index of entry (p, q): re at 2(2p + q), im one above */
#define RE(p, q) (2 * (2 * (p) + (q)))
#define IM(p, q) (2 * (2 * (p) + (q)) + 1)

int wsc_mon_taps(const wsc_cplx_t bank[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS], int taps,
                 const int gain[WSC_NUM_POL], wsc_mon_taps_t *result)
{
  int64_t sums[16];
  int64_t h[16];
  int64_t *h0 = h;
  int64_t *h1 = h + 8;
  int64_t gram[4];
  int64_t bmat[6];
  int64_t dv[2];
  int64_t det[2];
  int64_t b00[2];
  int64_t b11[2];
  int64_t z;
  int64_t y;
  int64_t s2;
  int64_t r2;
  int centre = (taps - 1) / 2;
  int k3;
  int k4;
  int k5;
  int p;
  int q;
  int t;

  result->valid = 0;
  result->pdl   = 0;
  result->dgd   = 0;
  result->delay[0] = 0;
  result->delay[1] = 0;

  /* Response at the carrier and its slope, cut together at bit 14 */
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      int64_t s_re = 0;
      int64_t s_im = 0;
      int64_t w_re = 0;
      int64_t w_im = 0;
      for (t = 0; t < taps; t++) {
        s_re += bank[p][q][t].re;
        s_im += bank[p][q][t].im;
        w_re += (int64_t)(t - centre) * bank[p][q][t].re;
        w_im += (int64_t)(t - centre) * bank[p][q][t].im;
      }
      sums[RE(p, q)]     = s_re;
      sums[IM(p, q)]     = s_im;
      sums[8 + RE(p, q)] = w_re;
      sums[8 + IM(p, q)] = w_im;
    }
  }
  cut(sums, 16, 14);

  /* Column gains, then h0 and h1 cut together at bit 14 */
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (q = 0; q < WSC_NUM_POL; q++) {
      int64_t g = gain[q] & 0xFFF;
      h0[RE(p, q)] = sums[RE(p, q)] * g;
      h0[IM(p, q)] = sums[IM(p, q)] * g;
      h1[RE(p, q)] = sums[8 + RE(p, q)] * g;
      h1[IM(p, q)] = sums[8 + IM(p, q)] * g;
    }
  }
  cut(h, 16, 14);

  /* Gram sums a, b and e */
  gram[0] = h0[RE(0, 0)] * h0[RE(0, 0)] + h0[IM(0, 0)] * h0[IM(0, 0)] +
            h0[RE(1, 0)] * h0[RE(1, 0)] + h0[IM(1, 0)] * h0[IM(1, 0)];
  gram[1] = h0[RE(0, 1)] * h0[RE(0, 1)] + h0[IM(0, 1)] * h0[IM(0, 1)] +
            h0[RE(1, 1)] * h0[RE(1, 1)] + h0[IM(1, 1)] * h0[IM(1, 1)];
  gram[2] = h0[RE(0, 0)] * h0[RE(0, 1)] + h0[IM(0, 0)] * h0[IM(0, 1)] +
            h0[RE(1, 0)] * h0[RE(1, 1)] + h0[IM(1, 0)] * h0[IM(1, 1)];
  gram[3] = h0[RE(0, 0)] * h0[IM(0, 1)] - h0[IM(0, 0)] * h0[RE(0, 1)] +
            h0[RE(1, 0)] * h0[IM(1, 1)] - h0[IM(1, 0)] * h0[RE(1, 1)];

  /* Row sums and in-band delays */
  for (p = 0; p < WSC_NUM_POL; p++) {
    int64_t n = 0;
    int64_t r = 0;
    for (q = 0; q < WSC_NUM_POL; q++) {
      n += h1[RE(p, q)] * h0[RE(p, q)] + h1[IM(p, q)] * h0[IM(p, q)];
      r += h0[RE(p, q)] * h0[RE(p, q)] + h0[IM(p, q)] * h0[IM(p, q)];
    }
    result->delay[p] = row_delay(n, r, centre);
  }

  /* Determinant and B = adj(h0)*h1 */
  {
    int64_t a_re = h0[RE(0, 0)], a_im = h0[IM(0, 0)];
    int64_t b_re = h0[RE(0, 1)], b_im = h0[IM(0, 1)];
    int64_t c_re = h0[RE(1, 0)], c_im = h0[IM(1, 0)];
    int64_t d_re = h0[RE(1, 1)], d_im = h0[IM(1, 1)];
    int64_t e_re = h1[RE(0, 0)], e_im = h1[IM(0, 0)];
    int64_t f_re = h1[RE(0, 1)], f_im = h1[IM(0, 1)];
    int64_t g_re = h1[RE(1, 0)], g_im = h1[IM(1, 0)];
    int64_t i_re = h1[RE(1, 1)], i_im = h1[IM(1, 1)];

    det[0] = (a_re * d_re - a_im * d_im) - (b_re * c_re - b_im * c_im);
    det[1] = (a_re * d_im + a_im * d_re) - (b_re * c_im + b_im * c_re);
    b00[0] = (d_re * e_re - d_im * e_im) - (b_re * g_re - b_im * g_im);
    b00[1] = (d_re * e_im + d_im * e_re) - (b_re * g_im + b_im * g_re);
    bmat[2] = (d_re * f_re - d_im * f_im) - (b_re * i_re - b_im * i_im);
    bmat[3] = (d_re * f_im + d_im * f_re) - (b_re * i_im + b_im * i_re);
    bmat[4] = (a_re * g_re - a_im * g_im) - (c_re * e_re - c_im * e_im);
    bmat[5] = (a_re * g_im + a_im * g_re) - (c_re * e_im + c_im * e_re);
    b11[0] = (a_re * i_re - a_im * i_im) - (c_re * f_re - c_im * f_im);
    b11[1] = (a_re * i_im + a_im * i_re) - (c_re * f_im + c_im * f_re);
  }
  bmat[0] = b00[0] - b11[0];
  bmat[1] = b00[1] - b11[1];

  /* D = f^2 + 4*B01*B10 on the cut values */
  k3 = cut(bmat, 6, 13);
  dv[0] = bmat[0] * bmat[0] - bmat[1] * bmat[1] +
          4 * (bmat[2] * bmat[4] - bmat[3] * bmat[5]);
  dv[1] = 2 * bmat[0] * bmat[1] + 4 * (bmat[2] * bmat[5] + bmat[3] * bmat[4]);
  k4 = cut(dv, 2, 14);
  k5 = cut(det, 2, 14);
  z  = dv[0] * dv[0] + dv[1] * dv[1];
  y  = det[0] * det[0] + det[1] * det[1];

  /* Eigenvalue sum and difference of h0^H*h0 */
  cut(gram, 4, 13);
  s2 = gram[0] + gram[1];
  r2 = (gram[0] - gram[1]) * (gram[0] - gram[1]) + (2 * gram[2]) * (2 * gram[2]) +
       (2 * gram[3]) * (2 * gram[3]);

  if (s2 == 0) {
    return 0;
  }
  result->valid = 1;
  if (r2 != 0) {
    result->pdl = wsc_mon_pdl_code(2 * wsc_mon_log((uint64_t)s2) - wsc_mon_log((uint64_t)r2));
  }
  if (y == 0) {
    result->dgd = 4095;
  } else if (z != 0) {
    int64_t u = wsc_floor_pow2(1792 + wsc_mon_log((uint64_t)z) - 2 * wsc_mon_log((uint64_t)y) +
                                   256 * (k3 - k5) + 128 * k4,
                               1);
    result->dgd = wsc_mon_dgd_code((int)u);
  }
  return 1;
}

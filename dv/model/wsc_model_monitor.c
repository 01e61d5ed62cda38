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

typedef struct {
  int64_t a;
  int64_t b;
  int64_t h_re;
  int64_t h_im;
} herm_t;

static int herm_shift(const herm_t *s, int bits)
{
  uint64_t all = (uint64_t)abs64(s->a) | (uint64_t)abs64(s->b) | (uint64_t)abs64(s->h_re) |
                 (uint64_t)abs64(s->h_im);
  int k = all == 0u ? 0 : msb64(all) - (bits - 1);

  return k < 0 ? 0 : k;
}

/* Entry (q, r) scaled by g_q*g_r, after the sums are cut to 16 bits */
static void herm_scale(const herm_t *s, const int64_t weight[3], int *k, herm_t *out)
{
  *k          = herm_shift(s, 15);
  out->a      = wsc_floor_pow2(s->a, *k) * weight[0];
  out->b      = wsc_floor_pow2(s->b, *k) * weight[1];
  out->h_re   = wsc_floor_pow2(s->h_re, *k) * weight[2];
  out->h_im   = wsc_floor_pow2(s->h_im, *k) * weight[2];
}

static void herm_norm(const herm_t *s, int *k, int64_t *s2, int64_t *r2)
{
  int64_t as;
  int64_t bs;
  int64_t cr;
  int64_t ci;

  *k  = herm_shift(s, 14);
  as  = wsc_floor_pow2(s->a, *k);
  bs  = wsc_floor_pow2(s->b, *k);
  cr  = wsc_floor_pow2(s->h_re, *k);
  ci  = wsc_floor_pow2(s->h_im, *k);
  *s2 = as + bs;
  *r2 = (as - bs) * (as - bs) + (2 * cr) * (2 * cr) + (2 * ci) * (2 * ci);
}

int wsc_mon_taps(const wsc_cplx_t bank[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS], int taps,
                 const int gain[WSC_NUM_POL], int *pdl, int *dgd)
{
  herm_t plain  = {0, 0, 0, 0};
  herm_t weight = {0, 0, 0, 0};
  herm_t scaled;
  herm_t scaled_w;
  int64_t product[3];
  int64_t factor[3];
  int64_t s2;
  int64_t r2;
  int64_t s2w;
  int64_t r2w;
  int k;
  int kw;
  int pre;
  int prew;
  int shift;
  int centre = (taps - 1) / 2;
  int p;
  int t;

  for (p = 0; p < WSC_NUM_POL; p++) {
    for (t = 0; t < taps; t++) {
      wsc_cplx_t x = bank[p][0][t];
      wsc_cplx_t y = bank[p][1][t];
      int64_t aa   = (int64_t)x.re * x.re + (int64_t)x.im * x.im;
      int64_t bb   = (int64_t)y.re * y.re + (int64_t)y.im * y.im;
      int64_t hr   = (int64_t)x.re * y.re + (int64_t)x.im * y.im;
      int64_t hi   = (int64_t)x.re * y.im - (int64_t)x.im * y.re;
      plain.a += aa;
      plain.b += bb;
      plain.h_re += hr;
      plain.h_im += hi;
      weight.a += (t - centre) * aa;
      weight.b += (t - centre) * bb;
      weight.h_re += (t - centre) * hr;
      weight.h_im += (t - centre) * hi;
    }
  }

  /* Gain products g0^2, g1^2 and g0*g1 cut to 15 bits together */
  product[0] = (int64_t)(gain[0] & 0xFFF) * (gain[0] & 0xFFF);
  product[1] = (int64_t)(gain[1] & 0xFFF) * (gain[1] & 0xFFF);
  product[2] = (int64_t)(gain[0] & 0xFFF) * (gain[1] & 0xFFF);
  {
    uint64_t all = (uint64_t)(product[0] | product[1] | product[2]);
    shift = all == 0u ? 0 : msb64(all) - 14;
    if (shift < 0) {
      shift = 0;
    }
  }
  for (p = 0; p < 3; p++) {
    factor[p] = product[p] >> shift;
  }

  herm_scale(&plain, factor, &pre, &scaled);
  herm_scale(&weight, factor, &prew, &scaled_w);
  herm_norm(&scaled, &k, &s2, &r2);
  herm_norm(&scaled_w, &kw, &s2w, &r2w);
  k += pre;
  kw += prew;
  *pdl = 0;
  *dgd = 0;
  if (s2 == 0) {
    return 0;
  }
  if (r2 != 0) {
    *pdl = wsc_mon_pdl_code(2 * wsc_mon_log((uint64_t)s2) - wsc_mon_log((uint64_t)r2));
  }
  if (r2w != 0) {
    *dgd = wsc_mon_dgd_code(wsc_mon_log((uint64_t)r2w) + 128 * kw -
                            2 * wsc_mon_log((uint64_t)s2) - 128 * k + 1024);
  }
  return 1;
}

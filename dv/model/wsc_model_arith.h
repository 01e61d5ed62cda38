/* =============================================================================
 * wsc_model_arith.h: rounding, saturation and tables of the model
 * ============================================================================= */

#ifndef WSC_MODEL_ARITH_H
#define WSC_MODEL_ARITH_H

#include <stdint.h>

#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Operators
 * ============================================================================= */

/* floor(v / 2^k) without relying on the shift of a negative value */
static inline int64_t wsc_floor_pow2(int64_t v, int k)
{
  int64_t step;

  if (k <= 0) {
    return v;
  }
  step = (int64_t)1 << k;
  if (v >= 0) {
    return v / step;
  }
  return -((-v + step - 1) / step);
}

/* rnd(v, k) = floor((v + 2^(k-1)) / 2^k), rnd(v, 0) = v */
static inline int64_t wsc_rnd(int64_t v, int k)
{
  if (k <= 0) {
    return v;
  }
  return wsc_floor_pow2(v + ((int64_t)1 << (k - 1)), k);
}

/* sat(v, n): symmetric clamp to [-(2^(n-1)-1), 2^(n-1)-1] */
static inline int64_t wsc_sat(int64_t v, int n)
{
  int64_t top = ((int64_t)1 << (n - 1)) - 1;

  if (v > top) {
    return top;
  }
  if (v < -top) {
    return -top;
  }
  return v;
}

/* Whether sat(v, n) clamps */
static inline int wsc_sat_clamps(int64_t v, int n)
{
  int64_t top = ((int64_t)1 << (n - 1)) - 1;

  return v > top || v < -top;
}

/* Two's-complement value of the low n bits of v */
static inline int32_t wsc_sign_extend(uint32_t v, int n)
{
  uint32_t mask = (n >= 32) ? 0xFFFFFFFFu : ((1u << n) - 1u);
  uint32_t sign = 1u << (n - 1);

  v &= mask;
  return (int32_t)((v ^ sign) - sign);
}

/* =============================================================================
 * Constant tables
 * ============================================================================= */

/* Ingress phasor tables, 1024 entries, amplitude 2047 */
int wsc_tab_cos(int index);
int wsc_tab_sin(int index);

/* Ceiling of log2 for a power of two */
int wsc_log2(int value);

#ifdef __cplusplus
}
#endif

#endif

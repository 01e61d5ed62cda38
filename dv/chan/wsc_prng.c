/* =============================================================================
 * wsc_prng.c: seeded random streams for the channel emulator
 * ============================================================================= */

#include "wsc_prng.h"

#include <math.h>

uint64_t wsc_splitmix64(uint64_t *state) {
  uint64_t z;
  *state += 0x9E3779B97F4A7C15ull;
  z = *state;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

/* Each stream of one seed starts from its own splitmix state, so streams of
 * the same seed do not overlap in practice. */
void wsc_prng_seed(wsc_prng_t *prng, uint64_t seed, uint64_t stream) {
  uint64_t state = seed * 0xD1B54A32D192ED03ull + stream * 0x8CB92BA72F3D8DD7ull;
  int      i;
  for (i = 0; i < 4; i++) {
    prng->s[i] = wsc_splitmix64(&state);
  }
  prng->has_spare = 0;
  prng->spare     = 0.0;
}

static uint64_t rotl(uint64_t x, int k) {
  return (x << k) | (x >> (64 - k));
}

uint64_t wsc_prng_next(wsc_prng_t *prng) {
  uint64_t *s      = prng->s;
  uint64_t  result = rotl(s[1] * 5, 7) * 9;
  uint64_t  t      = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

/* Uniform in [0, 1) with 53 bits */
double wsc_prng_uniform(wsc_prng_t *prng) {
  return (double)(wsc_prng_next(prng) >> 11) * (1.0 / 9007199254740992.0);
}

/* Uniform integer in [0, bound) without modulo bias */
uint32_t wsc_prng_below(wsc_prng_t *prng, uint32_t bound) {
  uint64_t m = (wsc_prng_next(prng) >> 32) * (uint64_t)bound;
  uint32_t l = (uint32_t)m;
  if (l < bound) {
    uint32_t threshold = (uint32_t)(-bound) % bound;
    while (l < threshold) {
      m = (wsc_prng_next(prng) >> 32) * (uint64_t)bound;
      l = (uint32_t)m;
    }
  }
  return (uint32_t)(m >> 32);
}

/* Standard normal, polar Box-Muller */
double wsc_prng_gauss(wsc_prng_t *prng) {
  double u;
  double v;
  double r;
  double f;
  if (prng->has_spare) {
    prng->has_spare = 0;
    return prng->spare;
  }
  do {
    u = 2.0 * wsc_prng_uniform(prng) - 1.0;
    v = 2.0 * wsc_prng_uniform(prng) - 1.0;
    r = u * u + v * v;
  } while (r >= 1.0 || r == 0.0);
  f               = sqrt(-2.0 * log(r) / r);
  prng->spare     = v * f;
  prng->has_spare = 1;
  return u * f;
}

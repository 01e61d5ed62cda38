/* =============================================================================
 * wsc_prng.h: seeded random streams for the channel emulator
 * ============================================================================= */

#ifndef WSC_PRNG_H
#define WSC_PRNG_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* xoshiro256** seeded through splitmix64 */
typedef struct {
  uint64_t s[4];
  int      has_spare;
  double   spare;
} wsc_prng_t;

uint64_t wsc_splitmix64(uint64_t *state);
void     wsc_prng_seed(wsc_prng_t *prng, uint64_t seed, uint64_t stream);
uint64_t wsc_prng_next(wsc_prng_t *prng);
double   wsc_prng_uniform(wsc_prng_t *prng);
uint32_t wsc_prng_below(wsc_prng_t *prng, uint32_t bound);
double   wsc_prng_gauss(wsc_prng_t *prng);

#ifdef __cplusplus
}
#endif

#endif

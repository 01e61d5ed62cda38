/* =============================================================================
 * wsc_algo.h: double-precision algorithm model of the slice
 * ============================================================================= */

#ifndef WSC_ALGO_H
#define WSC_ALGO_H

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Conventions
 * =============================================================================
 *
 * The model takes the same input port as the slice, one call per clock, with
 * the same fixed-size arrays as the channel emulator: samples at
 * pol * 32 + sample, symbols at pol * 16 + symbol, lanes at
 * (pol * 16 + symbol) * 6 + lane. It computes AGC, derotation, butterfly,
 * CMA-QAM, blind phase search and max-log demapping in double precision
 * without rounding or saturation, with the timing of the slice wherever the
 * timing changes a result:
 *
 *   - the increment of a block is first used by the block that enters
 *     WSC_ALGO_UPDATE_CLOCKS input clocks after it (12 clocks from the
 *     butterfly output register to the ingress output register, plus the 5
 *     clocks of the butterfly), counted in clocks, so gaps shorten the loop
 *     in blocks exactly as in the slice;
 *   - an AGC gain is first used by the block that enters 10 clocks after
 *     the last block of its window;
 *   - the carrier-recovery look-ahead covers the blocks of the next A clocks
 *     up to the first idle clock, A = ceil(16 / S).
 *
 * A block that enters at call c leaves at call c + A, so out_valid equals
 * in_valid of A calls earlier. Not modelled: loss of signal and fast loss,
 * the sequencer, commits (the caller gives the format of each block) and
 * coefficient operations other than wsc_algo_set_coef.
 *
 * Internal units follow the slice scaled to unit size: R/32 for the ingress
 * output, coefficients with unity 1, X/128 and Z/128. The CMA-QAM update is
 * M += 2^-m * sum over the four selected symbols of
 * (Phat - |X|^2) * X * conj(R), which is the slice update expressed in these
 * units.
 */

#define WSC_ALGO_MAX_SYMBOLS  16
#define WSC_ALGO_MAX_TAPS     11
#define WSC_ALGO_COEF_WORDS   44
#define WSC_ALGO_UPDATE_CLOCKS 17
#define WSC_ALGO_AGC_CLOCKS   10
#define WSC_ALGO_LLR_FRAC     16

typedef struct wsc_algo wsc_algo_t;

/* symbols S is 16 or 4, taps T odd, 3 to 11. NULL on a bad argument. */
wsc_algo_t *wsc_algo_new(int symbols, int taps);
void        wsc_algo_free(wsc_algo_t *model);

/* =============================================================================
 * Configuration
 * =============================================================================
 *
 * Same handling of unknown keys and illegal values as wsc_chan_config. All
 * keys may change at any time and apply from the next call; register-valued
 * keys take the register encoding.
 *
 *   key           default  meaning
 *   ------------  -------  ---------------------------------------------------
 *   mu_shift      10       CMA-QAM gain 2^-mu_shift, 0 to 16 (ADAPT.MU_CMA)
 *   leak          0        leakage 2^-leak, 0 none (ADAPT.LEAK)
 *   slot          0xC840   four 4-bit slot indices (PATTERN.SLOT); for S = 4
 *                          the default is 0x3210
 *   step          1        slot advance per block (PATTERN.STEP); 0 for S = 4
 *   half          2        blind phase search window 2*half+1 groups, 0 to 4
 *   adapt_en      1        1 adapts the coefficients
 *   agc_en        1        1 runs the AGC loop
 *   agc_target    1024     mean power of R per sample, in sample units
 *   agc_shift     0        AGC loop gain 2^-agc_shift
 *   agc_window    3        AGC window 2^agc_window blocks
 *   freq_word     0        oscillator phase step per sample, 2^24 per turn
 *   llr_scale_x   32       LLR scale of X (LLR_SCALE.SCALE_X)
 *   llr_scale_y   32       LLR scale of Y
 *   dist_clamp    0        1 clamps each blind-phase-search distance like the
 *                          slice table, min(255/256, d) in unit amplitude
 *   separate_carrier 0     1 runs one blind phase search per polarization
 *                          instead of the common one of the slice; a
 *                          diagnostic that is not the slice algorithm
 *   single_ring_blocks 0   valid blocks after creation whose CMA error uses
 *                          one ring at the Godard radius E|c|^4/E|c|^2 of
 *                          the format (the standard CMA, (4) of "Electronic
 *                          Polarization Control Algorithms for Coherent
 *                          Optical Transmission", with that radius) before
 *                          CMA-QAM; a diagnostic that is not the slice
 *                          algorithm
 */
void wsc_algo_config(wsc_algo_t *model, const char *key, double value);

/* Sets coefficient M_pq[t] (unity 1.0) of the accumulators. */
void wsc_algo_set_coef(wsc_algo_t *model, int p, int q, int t, double re, double im);
void wsc_algo_get_coef(wsc_algo_t *model, int p, int q, int t, double *re, double *im);

/* =============================================================================
 * Data path
 * =============================================================================
 *
 * One clock. format is the format of the block on the input port, ignored
 * when in_valid is low. hard receives 6-bit labels, llr the max-log LLR in
 * the units of the slice output (Lambda * SCALE / 256) times 2^16, rounded,
 * not saturated, and out_format the format of the output block. Outputs are
 * zero when out_valid is low.
 */
void wsc_algo_clock(wsc_algo_t *model, int in_valid, const int *in_re, const int *in_im,
                    int format, int *out_valid, int *hard, int *llr, int *out_format);

/* The same clock for C callers, with the LLRs as doubles in slice LLR units. */
void wsc_algo_clock_real(wsc_algo_t *model, int in_valid, const int *in_re,
                         const int *in_im, int format, int *out_valid, int *hard,
                         double *llr, int *out_format);

/* Coefficients as 12-bit style integers, unity 1024, rounded, index
 * (2p + q) * T + t; entries past 4T are zero. */
void wsc_algo_coef(wsc_algo_t *model, int *coef_re, int *coef_im);

/* =============================================================================
 * Statistics
 * =============================================================================
 *
 *   key              meaning
 *   ---------------  -------------------------------------------------------
 *   symbols, taps    build sizes S and T
 *   blocks           valid blocks taken
 *   updates          coefficient updates applied
 *   gain_x, gain_y   AGC gain, unity 1.0
 *   cma_error        mean of |dP| over the selected symbols of the last 64
 *                    updates, unit power 1.0
 *   phase_index      last blind phase search estimate i_g, 0..31
 *   quadrant         unwrapper quadrant count q, 0..3
 *   carrier_phase    last carrier phase Phi in units of pi/64, 0..127
 *
 * An unknown key ends the process.
 */
double wsc_algo_stat(wsc_algo_t *model, const char *key);

/* =============================================================================
 * SystemVerilog imports
 * =============================================================================
 *
 *   import "DPI-C" function chandle wsc_algo_new(input int symbols, input int taps);
 *   import "DPI-C" function void    wsc_algo_free(input chandle m);
 *   import "DPI-C" function void    wsc_algo_config(input chandle m, input string key,
 *                                                   input real value);
 *   import "DPI-C" function void    wsc_algo_clock(input chandle m, input int in_valid,
 *                                                  input int in_re[64], input int in_im[64],
 *                                                  input int format, output int out_valid,
 *                                                  output int hard[32], output int llr[192],
 *                                                  output int out_format);
 *   import "DPI-C" function void    wsc_algo_coef(input chandle m, output int coef_re[44],
 *                                                 output int coef_im[44]);
 *   import "DPI-C" function real    wsc_algo_stat(input chandle m, input string key);
 *
 * The entry points live in wsc_algo_dpi.c and take the arrays as const int *
 * and int *.
 */

#ifdef __cplusplus
}
#endif

#endif

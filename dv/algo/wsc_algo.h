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
 *     WSC_ALGO_UPDATE_CLOCKS input clocks after it (15 clocks from the
 *     butterfly output register to the ingress output register, plus the 6
 *     clocks of the butterfly), counted in clocks, so gaps shorten the loop
 *     in blocks exactly as in the slice; the DPC term and the MDDA
 *     increment take one clock more;
 *   - an AGC gain is first used by the block that enters 13 clocks after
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
#define WSC_ALGO_UPDATE_CLOCKS 21
#define WSC_ALGO_DPC_CLOCKS   22
#define WSC_ALGO_DD_CLOCKS    22
#define WSC_ALGO_AGC_CLOCKS   13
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
 *   mu_shift      10       CMA-QAM gain 2^-mu_shift, 0 to 16 (ADAPT.MU_CMA);
 *                          64-QAM blocks take one more shift up to 12, as
 *                          in the slice
 *   leak          0        leakage 2^-leak, 0 none (ADAPT.LEAK): each tap row
 *                          loses 2^-leak * w[t] * P / 2^N per update, with P
 *                          the sum of w[t] times the taps, w[t] =
 *                          C(T-1, t) * (-1)^(t-c) and 2^N the power of two
 *                          at or above C(T-1, c) * 2^(T-1), so that only the
 *                          mode near the symbol rate decays
 *   leak_rule     0        0 the rule above; diagnostics: 1 2^-leak of every
 *                          tap, 2 the second and 3 the fourth difference
 *                          along t with mirrored ends, each 2^-leak at the
 *                          symbol rate
 *   leak_blind    1        0 leaks in MDDA only (diagnostic)
 *   leak_follow   0        1 moves the leakage shift with the gain shift of
 *                          the mode against MU_CMA (diagnostic)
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
 *   cma_blocks    0        blind-mode blocks whose error uses one ring at
 *                          the Godard radius E|c|^4/E|c|^2 of the format
 *                          (plain CMA, (4) of "Electronic Polarization
 *                          Control Algorithms for Coherent Optical
 *                          Transmission", with that radius) before CMA-QAM
 *                          ring selection; single_ring_blocks is the same key
 *   cma_shift     0        gain shift of the plain CMA blocks, 0: mu_shift,
 *                          with the same step for 64-QAM
 *   mode          0        0 blind error (CMA, CMA-QAM), 1 MDDA
 *   dpc_en        0        1 adds the DPC row term of (8) and (9)
 *   dpc_shift     6        DPC shift m (GAINS.MU_DPC): row term -+j*g*dphi/2
 *                          with g = 4/pi * 2^-m on the block sum dphi of the
 *                          four pair phases, in radians
 *   dpc_weight    0        1 weights each pair phase by Phat1*Phat2, (18)
 *   dd_shift      8        MDDA gain 2^-dd_shift
 *   fls_start     -        writing 1 starts a false-lock search
 *   fls_pairs     128      pairs K summed per search, one per block
 *   fls_margin    256      the best offset must beat W_0 by more than
 *                          fls_margin * 1024 squared binary angles of 4096 per
 *                          turn (FLS.MARGIN); a coefficient operation during a
 *                          search restarts its sums
 *   freq_en       0        1 runs the frequency loop, which then drives the
 *                          oscillator word: the fourth power of the pairs
 *                          within each block on the diagonal rings over
 *                          freq_blocks blocks (coarse), or the slope of the
 *                          carrier phase over as many blocks once the
 *                          sequence reaches its fine states (fine); steps
 *                          apply freq_delay input clocks after the last block
 *                          of the window, and the word is limited to 200 MHz
 *   freq_blocks   16       blocks per window (2^FREQ.WINDOW)
 *   freq_acq_shift   2     coarse loop gain 2^-freq_acq_shift
 *   freq_track_shift 6     fine loop gain 2^-freq_track_shift
 *   freq_delay    47       input clocks from the last block of a coarse
 *                          window to the first block that uses its step
 *   freq_fine     0        1 forces the fine path
 *   freq_start    0        valid blocks after creation before the coarse path
 *                          starts
 *   seq_en        0        1 runs the timed acquisition sequence from the
 *                          current block: plain CMA until cma_blocks, then
 *                          CMA-QAM for seq_qam_blocks, DPC for
 *                          seq_dpc_blocks, the false-lock search, DPC for
 *                          seq_settle_blocks, DPC with the fine frequency
 *                          path for seq_hunt_blocks (the pilot hunt is not
 *                          modelled), then MDDA with DPC off
 *   seq_hunt_blocks 400 *   seq_track     1        0 stays in DPC after the search instead of MDDA
 *   skew_align    -        writing k shifts the rows for outputs whose
 *                          pilots lie k symbols apart (output 1 later): the
 *                          split s0 - s1 = k of even tap moves within
 *                          (T-1)/4 symbols that puts both tap-energy
 *                          centroids nearest the centre tap, the lowest s1
 *                          on a tie; nothing for k = 0 or beyond the range.
 *                          A re-initialization first centres row 0 by the
 *                          same rule.
 *   update_clocks 19       loop delay of the CMA and CMA-QAM increment, input
 *                          clocks from the block to the first block it
 *                          filters (see above)
 *   dpc_clocks    20       loop delay of the DPC term
 *   dd_clocks     21       loop delay of the MDDA increment
 *
 * The model differs from the slice where the slice is not specified yet: the
 * pilot hunt of the sequencer is not modelled, the frequency estimator works
 * on doubles and the false-lock rotation is exact. The leakage is taken from
 * the accumulators of the update itself, not of seven clocks before.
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

/* Butterfly output X of the last valid block, unit symbol power, index
 * pol * 16 + symbol (C only). */
void wsc_algo_last_x(wsc_algo_t *model, double *re, double *im);

/* Phase difference of one DPC pair X1, X2 (unit symbol power) in a format,
 * in radians, as the block sum takes it: the nearest test phase of the ring
 * classes removed, times Phat1*Phat2 when weighted (C only). */
double wsc_algo_pair_phase(wsc_algo_t *model, int format, double x1_re, double x1_im,
                           double x2_re, double x2_im, int weighted);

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
 *   ring_error       mean dP_min^2 over the selected symbols of the last 64
 *                    updates, unit power 1.0
 *   dd_error         mean |e|^2 of the MDDA error over the last 64 updates
 *   dpc_phase        block sum of the four pair phases of the last block, rad
 *   mode, dpc_en     current error mode and DPC enable
 *   epoch            coefficient operations applied
 *   shifts           skew shifts applied
 *   fls_busy, fls_best, fls_rotations, fls_searches
 *   freq_word        oscillator word per sample, 2^24 per turn
 *   freq_updates     frequency estimates taken
 *   seq_state        1 CMA, 2 CMA-QAM, 3 DPC, 4 search, 5 settle, 6 MDDA,
 *                    7 hunt
 *   blind_blocks     valid blocks taken in blind mode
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

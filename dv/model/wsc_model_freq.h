/* =============================================================================
 * wsc_model_freq.h: frequency estimator stage model
 * ============================================================================= */

#ifndef WSC_MODEL_FREQ_H
#define WSC_MODEL_FREQ_H

#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Stage pins
 * ============================================================================= */

#define WSC_FREQ_LIMIT        174763
#define WSC_FREQ_B_LAT        18
#define WSC_FREQ_ANGLE_LAT    17

/* One clock of wsc_freq_est, as driven during the clock. The configuration
 * fields are those of the active configuration; format is the format in
 * x_tag. x[p][symbol] uses S symbols, unity 128. phase is Phi of the block
 * in the carrier output register, 0..127. */
typedef struct {
  int        rst_n;
  int        clear;
  int        freq_auto;
  int        freq_acq_shift;
  int        freq_track_shift;
  int        freq_window;
  int32_t    freq_word;
  int        cfg_commit;
  int        x_valid;
  wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t x_tag;
  int        phase_valid;
  int        phase;
  int        fine;
  int        hold;
} wsc_freq_in_t;

/* Outputs seen during the clock */
typedef struct {
  int32_t freq_word;
  int     freq_sat;
  int     ev_freq_sat;
} wsc_freq_out_t;

/* Internal registers held in the current clock, for unit benches and
 * self-checks. Every field is zero while its valid is low. */
typedef struct {
  int       coarse_count;
  int64_t   coarse_re;
  int64_t   coarse_im;
  int       result_valid;
  int64_t   result_re;
  int64_t   result_im;
  int       step_coarse_valid;
  int32_t   step_coarse;
  int       fine_count;
  int32_t   fine_sum;
  int       fine_have_previous;
  int       step_fine_valid;
  int32_t   step_fine;
  long long steps_applied;
  long long results_dropped;
} wsc_freq_state_t;

typedef struct wsc_freq wsc_freq_t;

/* =============================================================================
 * Stage API
 * ============================================================================= */

/* A new stage starts in hard reset state. symbols is S, 16 or 4. */
wsc_freq_t *wsc_freq_new(int symbols);
void        wsc_freq_free(wsc_freq_t *stage);

/* One clock: the outputs seen during the clock for these inputs, then the
 * state after the rising edge that ends it. rst_n low resets the stage
 * asynchronously and gives reset outputs; clear high is a soft reset at the
 * end of the clock. */
void wsc_freq_step(wsc_freq_t *stage, const wsc_freq_in_t *in, wsc_freq_out_t *out);

/* Outputs held in the current clock, without stepping */
void wsc_freq_held(const wsc_freq_t *stage, wsc_freq_out_t *out);

/* Internal registers held in the current clock */
void wsc_freq_state(const wsc_freq_t *stage, wsc_freq_state_t *state);

/* =============================================================================
 * Arithmetic of the stage, for direct checks
 * ============================================================================= */

/* Block sum B of the coarse path for one block of S symbols per polarization */
void wsc_freq_block_sum(int format, int symbols, const wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS],
                        int64_t *sum_re, int64_t *sum_im);

/* The same with the format of each symbol from the tag */
void wsc_freq_block_sum_tag(const wsc_xtag_t *tag, int symbols,
                            const wsc_cplx_t x[WSC_NUM_POL][WSC_MAX_SYMBOLS], int64_t *sum_re,
                            int64_t *sum_im);

/* Angle A of a window result, 2^-16 turn, by normalization and CORDIC */
int wsc_freq_angle(int64_t c_re, int64_t c_im);

/* Arctangent table AT[i], i = 0..13 */
int wsc_freq_atan(int i);

#ifdef __cplusplus
}
#endif

#endif

/* =============================================================================
 * wsc_model_fls.h: false-lock search stage model
 * ============================================================================= */

#ifndef WSC_MODEL_FLS_H
#define WSC_MODEL_FLS_H

#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

#define WSC_FLS_GRID       64
#define WSC_FLS_PAIR_CLK   5
#define WSC_FLS_PICK_CLK   8

/* =============================================================================
 * Stage pins
 * ============================================================================= */

/* One clock of wsc_false_lock. The configuration fields read are format,
 * fls_pairs and fls_margin. */
typedef struct {
  int       rst_n;
  int       clear;
  wsc_cfg_t cfg;
  int       acc_epoch;
  int       hold;
  int       pair_valid;
  int       pair_angle;
  int       pair_ring[WSC_NUM_POL];
  int       pair_format;
  int       pair_epoch;
  int       fls_start;
} wsc_fls_in_t;

/* Registered outputs of the clock. rot_req_angle and rot_req_epoch are zero
 * while rot_req_valid is low. */
typedef struct {
  int fls_busy;
  int fls_done;
  int fls_best;
  int fls_rotated;
  int rot_req_valid;
  int rot_req_angle;
  int rot_req_epoch;
} wsc_fls_out_t;

typedef struct wsc_fls wsc_fls_t;

/* =============================================================================
 * Stage API
 * ============================================================================= */

wsc_fls_t *wsc_fls_new(void);
void       wsc_fls_free(wsc_fls_t *stage);
void       wsc_fls_step(wsc_fls_t *stage, const wsc_fls_in_t *in, wsc_fls_out_t *out);
void       wsc_fls_held(const wsc_fls_t *stage, wsc_fls_out_t *out);

/* Sum W_f and pair count n held in the current clock */
uint32_t wsc_fls_sum(const wsc_fls_t *stage, int f);
int      wsc_fls_count(const wsc_fls_t *stage);

/* =============================================================================
 * Arithmetic of the stage, for direct checks
 * ============================================================================= */

/* Number of offsets F of a format: 16, 32 or 64 */
int wsc_fls_offsets(int format);

/* q at grid point g for a pair: min over the test phases of
 * |wrap(A - T_c + 16g)|, squared */
int wsc_fls_square(int format, int h1, int h2, int angle, int grid);

#ifdef __cplusplus
}
#endif

#endif

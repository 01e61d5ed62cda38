/* =============================================================================
 * wsc_model_pilot.h: pilot unit stage model
 * ============================================================================= */

#ifndef WSC_MODEL_PILOT_H
#define WSC_MODEL_PILOT_H

#include "wsc_model_ctrl.h"
#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* One clock of wsc_pilot, as driven during the clock. z_tag carries the
 * frame position and number that the block had at the input port. */
typedef struct {
  int        rst_n;
  int        clear;
  wsc_cfg_t  cfg;
  int        z_valid;
  wsc_cplx_t z[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t z_tag;
  /* The gradient engine applies a coefficient operation in the clock */
  int        op_applied;
} wsc_pilot_in_t;

/* Outputs seen during the clock. zp is the corrected block in the pilot
 * output register; the status is held state, the events last one clock. */
typedef struct {
  int                zp_valid;
  wsc_cplx_t         zp[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_xtag_t         zp_tag;
  int                zp_pilot[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_pilot_status_t status;
  wsc_pilot_events_t events;
  wsc_frame_align_t  align;
} wsc_pilot_out_t;

typedef struct wsc_pilot wsc_pilot_t;

wsc_pilot_t *wsc_pilot_new(int symbols);
void         wsc_pilot_free(wsc_pilot_t *stage);
void         wsc_pilot_held(const wsc_pilot_t *stage, wsc_pilot_out_t *out);
void         wsc_pilot_step(wsc_pilot_t *stage, const wsc_pilot_in_t *in, wsc_pilot_out_t *out);

/* Known pilot quadrant PQ_p[j] and sync word SW_p */
int          wsc_pilot_quadrant_of(int pol, int pilot);

/* Hunt state for test stimulus: the received symbol index of the next block,
 * the tracked pilot 7 index and frame count of each raw lane, and the
 * received symbol index of the last block worked in P whose delay report
 * holds a known shift (-1 before the first) */
enum {
  WSC_PILOT_PROBE_R       = 0,
  WSC_PILOT_PROBE_TRACK_0 = 1,
  WSC_PILOT_PROBE_TRACK_1 = 2,
  WSC_PILOT_PROBE_COUNT_0 = 3,
  WSC_PILOT_PROBE_COUNT_1 = 4,
  WSC_PILOT_PROBE_MOVED   = 5
};
int          wsc_pilot_probe(const wsc_pilot_t *stage, int item);
int          wsc_pilot_sync_word(int pol);

#ifdef __cplusplus
}
#endif

#endif

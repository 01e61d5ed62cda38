/* =============================================================================
 * wsc_model_ctrl.h: registers, frames, commits and sequencer model
 * ============================================================================= */

#ifndef WSC_MODEL_CTRL_H
#define WSC_MODEL_CTRL_H

#include <stdint.h>

#include "wsc_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Register map
 * ============================================================================= */

#define WSC_REG_ID          0x000u
#define WSC_REG_BUILD       0x004u
#define WSC_REG_CTRL        0x008u
#define WSC_REG_STATUS      0x00Cu
#define WSC_REG_COMMIT      0x010u
#define WSC_REG_FRAME       0x014u
#define WSC_REG_COEF_CMD    0x018u
#define WSC_REG_EVENT       0x01Cu
#define WSC_REG_EVENT_MASK  0x020u
#define WSC_REG_AGC_GAIN    0x024u
#define WSC_REG_FORMAT      0x040u
#define WSC_REG_ADAPT       0x044u
#define WSC_REG_PATTERN     0x048u
#define WSC_REG_BPS         0x04Cu
#define WSC_REG_LLR_SCALE   0x050u
#define WSC_REG_RING_QPSK   0x054u
#define WSC_REG_RING16_A    0x058u
#define WSC_REG_RING16_B    0x05Cu
#define WSC_REG_RING64_A    0x060u
#define WSC_REG_RING64_B    0x064u
#define WSC_REG_RING64_C    0x068u
#define WSC_REG_AGC         0x06Cu
#define WSC_REG_LOS         0x070u
#define WSC_REG_GAP_LIMIT   0x074u
#define WSC_REG_LOS_TIME    0x078u
#define WSC_REG_FREQ_WORD   0x07Cu
#define WSC_REG_CNT_RSAT    0x080u
#define WSC_REG_CNT_ACCSAT  0x0A0u
#define WSC_ACTIVE_OFFSET   0x100u
#define WSC_REG_COEF_STAGE  0x400u
#define WSC_REG_COEF_SNAP   0x600u
#define WSC_COEF_WINDOW     0x200u

#define WSC_ID_VALUE        0x57534350u
#define WSC_VERSION         0x01u

#define WSC_SHADOW_REGS     16
#define WSC_COUNTERS        9

/* Event flag bits */
enum {
  WSC_EV_RSAT       = 0,
  WSC_EV_XSAT       = 1,
  WSC_EV_COMMIT     = 2,
  WSC_EV_LOAD       = 3,
  WSC_EV_CANCEL     = 4,
  WSC_EV_FAST_LOSS  = 5,
  WSC_EV_LOS_SET    = 6,
  WSC_EV_LOS_CLEAR  = 7,
  WSC_EV_GAIN_RANGE = 8,
  WSC_EV_SEQ        = 9,
  WSC_EV_ACC_SAT    = 10,
  WSC_EV_COUNT      = 11
};

/* =============================================================================
 * Build options
 * ============================================================================= */

/* A soft reset that moves the sequencer back to SEQ_IDLE counts as a SEQ
 * event (every change of state is one). */
#ifndef WSC_SEQ_EVENT_ON_CLEAR
#define WSC_SEQ_EVENT_ON_CLEAR 1
#endif

/* GAIN_RANGE fires when a commit moves the CMA gain shift from inside the
 * stable range to outside it (1), or at every commit that leaves it
 * outside (0). */
#ifndef WSC_GAIN_RANGE_ON_LEAVE
#define WSC_GAIN_RANGE_ON_LEAVE 1
#endif

/* STATUS.EPOCH reads the accumulators' epoch, which advances at the end of
 * the operation clock (0), or the epoch of the butterfly's active bank (1). */
#ifndef WSC_STATUS_EPOCH_OF_BANK
#define WSC_STATUS_EPOCH_OF_BANK 1
#endif

/* Clocks from the loss-of-signal step to the clock in which its events
 * count: 0 sets EVENT together with the STATUS flags. */
#ifndef WSC_LOS_EVENT_DELAY
#define WSC_LOS_EVENT_DELAY 1
#endif

/* =============================================================================
 * Control unit
 * ============================================================================= */

/* State of other units held in the clock, seen by reads and snapshots */
typedef struct {
  int        fast_loss;
  int        los;
  int        acc_epoch;
  int        agc_gain[WSC_NUM_POL];
  wsc_cplx_t bank[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int        bank_epoch;
} wsc_ctrl_view_t;

/* APB and input port of the clock */
typedef struct {
  int      psel;
  int      penable;
  int      pwrite;
  uint32_t paddr;
  uint32_t pwdata;
  uint32_t pstrb;
  int      in_valid;
} wsc_ctrl_pins_t;

/* Signals that the control unit drives during the clock */
typedef struct {
  int        clear;
  int        in_accept;
  int        in_format;
  int        in_frame_start;
  int        commit_now;
  wsc_cfg_t  cfg;
  int        cfg_commit;
  int        agc_en;
  int        adapt;
  int        op_load;
  wsc_cplx_t stage[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int        pready;
  uint32_t   prdata;
  int        pslverr;
  int        irq;
} wsc_ctrl_drive_t;

/* Events and responses of the other units in the clock */
typedef struct {
  int rsat;
  int xsat;
  int acc_sat;
  int op_ack;
  int op_cancel;
  int ev_fast_loss;
  int ev_los_set;
  int ev_los_clear;
} wsc_ctrl_events_t;

typedef struct {
  int      symbols;
  int      taps;

  /* Software registers */
  uint32_t ctrl;
  uint32_t shadow[WSC_SHADOW_REGS];
  uint32_t active[WSC_SHADOW_REGS];
  uint32_t stage[WSC_COEF_WORDS_MAX];
  uint32_t snap[WSC_COEF_WORDS_MAX];
  int      snap_epoch;
  uint32_t event_flags;
  uint32_t event_mask;
  uint32_t counters[WSC_COUNTERS];

  /* Commit */
  int      commit_pending;
  int      commit_at_frame;
  uint32_t commit_target;
  int      cfg_commit;

  /* Load */
  int      load_pending;

  /* Frame counter */
  uint32_t frame_number;
  uint32_t frame_position;

  /* Sequencer */
  int      seq_state;
} wsc_ctrl_t;

void wsc_ctrl_init(wsc_ctrl_t *ctrl, int symbols, int taps);
void wsc_ctrl_reset(wsc_ctrl_t *ctrl);

/* Signals driven in the clock, from the held state and the pins */
void wsc_ctrl_drive(const wsc_ctrl_t *ctrl, const wsc_ctrl_pins_t *pins,
                    const wsc_ctrl_view_t *view, wsc_ctrl_drive_t *drive);

/* State after the rising edge that ends the clock */
void wsc_ctrl_tick(wsc_ctrl_t *ctrl, const wsc_ctrl_pins_t *pins, const wsc_ctrl_view_t *view,
                   const wsc_ctrl_drive_t *drive, const wsc_ctrl_events_t *events);

/* Register read at a byte address; returns 1 for an error, with zero data */
int wsc_ctrl_read(const wsc_ctrl_t *ctrl, const wsc_ctrl_view_t *view, uint32_t addr,
                  uint32_t *data);

/* Configuration of a set of shadowed register words */
void wsc_ctrl_decode(const uint32_t *words, wsc_cfg_t *cfg);

#ifdef __cplusplus
}
#endif

#endif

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
#define WSC_REG_FLS_CMD     0x028u
#define WSC_REG_PILOT_STAT  0x02Cu
#define WSC_REG_FREQ_EST    0x030u
#define WSC_REG_SNR         0x034u
#define WSC_REG_PDL         0x038u
#define WSC_REG_DGD         0x03Cu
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
#define WSC_REG_CNT_XSAT    0x084u
#define WSC_REG_CNT_COMMIT  0x088u
#define WSC_REG_CNT_LOAD    0x08Cu
#define WSC_REG_CNT_CANCEL  0x090u
#define WSC_REG_CNT_FLOSS   0x094u
#define WSC_REG_CNT_LOS     0x098u
#define WSC_REG_CNT_SEQ     0x09Cu
#define WSC_REG_CNT_ACCSAT  0x0A0u
#define WSC_REG_CNT_ROTATE  0x0A4u
#define WSC_REG_CNT_REINIT  0x0A8u
#define WSC_REG_CNT_SING    0x0ACu
#define WSC_REG_CNT_SLIP    0x0B0u
#define WSC_REG_CNT_UNLOCK  0x0B4u
#define WSC_REG_CNT_WRONG   0x0B8u
#define WSC_REG_CNT_ZSAT    0x0BCu
#define WSC_REG_GAINS       0x0C0u
#define WSC_REG_ACQ_CMA     0x0C4u
#define WSC_REG_ACQ_DPC     0x0C8u
#define WSC_REG_ACQ_HUNT    0x0CCu
#define WSC_REG_FLS         0x0D0u
#define WSC_REG_FREQ        0x0D4u
#define WSC_REG_PILOT       0x0D8u
#define WSC_REG_SING        0x0DCu
#define WSC_REG_MON         0x0E0u
#define WSC_REG_CMA_MOD_A   0x0E4u
#define WSC_REG_CMA_MOD_B   0x0E8u
#define WSC_REG_SKEW        0x0F0u
#define WSC_REG_CNT_SHIFT   0x0F4u
#define WSC_ACTIVE_OFFSET   0x100u
#define WSC_REG_COEF_STAGE  0x400u
#define WSC_REG_COEF_SNAP   0x600u
#define WSC_COEF_WINDOW     0x200u

#define WSC_ID_VALUE        0x57534350u
#define WSC_VERSION         0x03u

/* Shadowed registers: 0x040 to 0x07C, then 0x0C0 to 0x0E8 */
#define WSC_SHADOW_LOW      16
#define WSC_SHADOW_REGS     27
#define WSC_COUNTERS        16
#define WSC_EVENT_BITS      21
#define WSC_EVENT_MASK_ALL  0x001FFFFFu

/* Clocks from the accumulation of the last block of an SNR window to the
 * clock that holds its result */
#define WSC_SNR_RESULT_DELAY 6

/* Clocks from the input register of the SNR monitor to the window sums */
#define WSC_SNR_ADD_DELAY 6

/* Clocks after the copy, beyond T, at which the tap monitor writes */
#define WSC_TAP_WRITE 116

/* Clocks after the copy at which the singularity check takes SING.FRACTION
 * and decides */
#define WSC_SING_FRACTION 28
#define WSC_SING_DECIDE   32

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
  WSC_EV_ZSAT       = 11,
  WSC_EV_ROTATE     = 12,
  WSC_EV_REINIT     = 13,
  WSC_EV_SINGULAR   = 14,
  WSC_EV_SLIP       = 15,
  WSC_EV_LOCK       = 16,
  WSC_EV_UNLOCK     = 17,
  WSC_EV_WRONG      = 18,
  WSC_EV_FREQ_SAT   = 19,
  WSC_EV_FLS_DONE   = 20,
  WSC_EV_COUNT      = 21
};

/* Counter of an event flag bit, -1 for none */
int wsc_ctrl_counter_of(int event);

/* =============================================================================
 * Build options
 * ============================================================================= */

/* Clocks from the loss-of-signal step to the clock in which its events
 * count: 0 sets EVENT together with the STATUS flags. */
#ifndef WSC_LOS_EVENT_DELAY
#define WSC_LOS_EVENT_DELAY 1
#endif

/* =============================================================================
 * Control unit
 * ============================================================================= */

/* Pilot unit state (pilot_status_t) */
typedef struct {
  int lock;
  int number_valid;
  int swap;
  int quadrant[WSC_NUM_POL];
  int position;
  int wrong_data;
  int phase_ok;
  int frame_num;
  int skew_valid;
  int skew;
  int skew_epoch;
} wsc_pilot_status_t;

/* One-clock pilot events (pilot_events_t) */
typedef struct {
  int lock;
  int unlock;
  int slip;
  int wrong;
  int duplicate;
} wsc_pilot_events_t;

/* Received frame of a block against the counter (frame_align_t) */
typedef struct {
  int valid;
  int pos_delta;
  int num_delta;
  int lane;
} wsc_frame_align_t;

/* State of other units held in the clock, seen by reads and snapshots */
typedef struct {
  int                fast_loss;
  int                los;
  int                acc_epoch;
  int                agc_gain[WSC_NUM_POL];
  wsc_cplx_t         bank[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int                bank_epoch;
  int32_t            freq_word;
  int                freq_sat;
  int                fls_busy;
  wsc_pilot_status_t pilot;
  /* Block in the pilot output register, read by the SNR monitor */
  int                zp_valid;
  wsc_xtag_t         zp_tag;
  wsc_cplx_t         zp[WSC_NUM_POL][WSC_MAX_SYMBOLS];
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
  int        in_format_prev;
  int        in_format_lane;
  int        in_frame_start;
  int        in_frame_pos;
  int        in_frame_num;
  int        commit_now;
  wsc_cfg_t  cfg;
  int        cfg_commit;
  int        agc_en;
  int        adapt;
  int        err_mode;
  int        dpc_en;
  int        freq_fine;
  int        freeze;
  int        fls_start;
  int        op_load;
  int        op_reinit;
  int        centre_shift;
  int        op_shift;
  int        shift[WSC_NUM_POL];
  int        op_rotate;
  int        rot_angle;
  wsc_cplx_t stage[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS];
  int        pready;
  uint32_t   prdata;
  int        pslverr;
  int        irq;
} wsc_ctrl_drive_t;

/* Events and responses of the other units in the clock */
typedef struct {
  int                rsat;
  int                xsat;
  int                zsat;
  int                acc_sat;
  int                op_ack;
  int                op_cancel;
  int                ev_fast_loss;
  int                ev_los_set;
  int                ev_los_clear;
  int                freq_sat;
  int                fls_done;
  int                fls_best;
  int                rot_req;
  int                rot_angle;
  int                rot_epoch;
  wsc_pilot_events_t pilot;
  wsc_frame_align_t  align;
} wsc_ctrl_events_t;

/* Results of one evaluation of the tap monitor */
typedef struct {
  int valid;
  int pdl;
  int dgd;
  int delay[WSC_NUM_POL];
} wsc_mon_taps_t;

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

  /* Coefficient operations */
  int      load_pending;
  int      load_identity;
  int      reinit_pending;
  int      rotate_pending;
  int      rotate_angle;
  int      centred;
  int      centre_shift;
  int      shift_pending;
  int      shift_value[WSC_NUM_POL];
  int      last_shift[WSC_NUM_POL];

  /* Skew alignment engine: the job waits for the evaluation of the tap
   * monitor with the number skew_eval and decides in its write clock */
  int      skew_busy;
  int      skew_split;
  uint32_t skew_eval;
  int      skew_age;
  int      skew_k;
  int      skew_centre;
  int      skew_shift[WSC_NUM_POL];
  int      shifted;
  uint32_t shift_count;

  /* False-lock search status */
  int      fls_start;
  int      fls_best;
  int      fls_rotated;
  int      fls_cancelled;

  /* Frame counter */
  uint32_t frame_number;
  uint32_t frame_position;
  int      frame_aligned;
  int      frame_stale;
  int      frame_lane;
  /* Commits wait from frame lock to the realignment, and from a loss of
   * signal to the confirmation of lock */
  int      lock_hold;
  int      loss_hold;

  /* Sequencer */
  int      seq_state;
  uint32_t seq_dwell;
  uint32_t seq_hunts;
  uint32_t seq_boundaries;
  int      los_before;

  /* Singularity check */
  int      sing_busy;
  int      sing_age;
  int      sing_epoch;
  int      sing_low_count;
  int      sing_prev_epoch;
  int64_t  sing_power;
  int64_t  sing_ref;
  int      sing_fraction;

  /* SNR monitor: block powers by clock of arrival, window sums, result
   * stage */
  int      snr_rec_valid[WSC_SNR_ADD_DELAY];
  int      snr_rec_format[WSC_SNR_ADD_DELAY];
  int      snr_last_format;
  int64_t  snr_rec_err[WSC_SNR_ADD_DELAY][WSC_NUM_POL];
  int64_t  snr_rec_pow[WSC_SNR_ADD_DELAY][WSC_NUM_POL];
  int64_t  snr_err[WSC_NUM_POL];
  int64_t  snr_pow[WSC_NUM_POL];
  uint32_t snr_count;
  /* window results on their way to SNR, [0] newest */
  int      snr_result_valid[WSC_SNR_RESULT_DELAY];
  int64_t  snr_result_err[WSC_SNR_RESULT_DELAY][WSC_NUM_POL];
  int64_t  snr_result_pow[WSC_SNR_RESULT_DELAY][WSC_NUM_POL];
  int      snr_value[WSC_NUM_POL];
  int      snr_valid;
  uint32_t snr_writes;

  /* PDL and DGD monitor: the evaluation in progress, its number, and the
   * row delays it wrote */
  int      tap_busy;
  int      tap_age;
  int      tap_epoch;
  uint32_t tap_eval;
  wsc_mon_taps_t tap_next;
  int      tap_delay[WSC_NUM_POL];
  int      pdl;
  int      dgd;
  int      tap_result_epoch;
  int      tap_valid;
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

/* Shadow index of a byte address (either copy), -1 outside the shadowed
 * registers; *active is set for the active copy */
int wsc_ctrl_shadow_index(uint32_t addr, int *active);

/* Field mask, reset value and legality of a shadowed register */
uint32_t wsc_ctrl_shadow_mask(int index);
uint32_t wsc_ctrl_shadow_reset(int index, int symbols);
int      wsc_ctrl_shadow_illegal(int index, uint32_t value);

/* Monitor arithmetic (section 14 of the microarchitecture) */
int      wsc_mon_log(uint64_t x);
int      wsc_mon_snr_code(int64_t power, int64_t error);
int      wsc_mon_llr_scale(int format, int snr_code);
int      wsc_mon_pdl_code(int v);
int      wsc_mon_dgd_code(int u);
/* Singularity test of the copied 2x2 matrix m[p][q] (tap sum or centre
 * tap): the terms D and q of step 4 */
void     wsc_sing_terms(const wsc_cplx_t m[WSC_NUM_POL][WSC_NUM_POL], int64_t *power,
                        int64_t *ref);
/* PDL and DGD codes and the in-band row delays in quarter taps of a
 * coefficient set behind the AGC gains (unity 256); returns valid */
int      wsc_mon_taps(const wsc_cplx_t bank[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS], int taps,
                      const int gain[WSC_NUM_POL], wsc_mon_taps_t *result);

/* Configuration of a set of shadowed register words */
void wsc_ctrl_decode(const uint32_t *words, wsc_cfg_t *cfg);

#ifdef __cplusplus
}
#endif

#endif

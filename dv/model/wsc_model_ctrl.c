/* =============================================================================
 * wsc_model_ctrl.c: registers, frames, commits and sequencer model
 * ============================================================================= */

#include <string.h>

#include "wsc_model_arith.h"
#include "wsc_model_carrier.h"
#include "wsc_model_ctrl.h"

/* =============================================================================
 * Shadowed registers
 * ============================================================================= */

/* Field masks of the shadowed registers, in index order */
static const uint32_t shadow_mask[WSC_SHADOW_REGS] = {
  0x00000003u, 0x00001F0Fu, 0x000FFFFFu, 0x00000007u,
  0x0000FFFFu, 0x0000FFFFu, 0xFFFFFFFFu, 0x0000FFFFu,
  0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x007FFFFFu,
  0x0001FFFFu, 0x0000FFFFu, 0xFFFFFFFFu, 0x00FFFFFFu,
  0x00010F0Fu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x00FFFFFFu,
  0xFFFFFFFFu, 0x0000FFF1u, 0xFFFF7777u, 0x00001FFFu,
  0x0000001Fu, 0xFFFFFFFFu, 0x0000FFFFu
};

static const int event_counter[WSC_EV_COUNT] = {
  0, 1, 2, 3, 4, 5, 6, -1, -1, 7, 8, 15, 9, 10, 11, 12, -1, 13, 14, -1, -1
};

int wsc_ctrl_counter_of(int event)
{
  if (event < 0 || event >= WSC_EV_COUNT) {
    return -1;
  }
  return event_counter[event];
}

int wsc_ctrl_shadow_index(uint32_t addr, int *active)
{
  uint32_t base;

  addr &= 0xFFFu;
  *active = addr >= WSC_ACTIVE_OFFSET && addr < 2u * WSC_ACTIVE_OFFSET;
  base    = *active ? addr - WSC_ACTIVE_OFFSET : addr;
  if ((base & 3u) != 0u) {
    return -1;
  }
  if (base >= WSC_REG_FORMAT && base <= WSC_REG_FREQ_WORD) {
    return (int)((base - WSC_REG_FORMAT) / 4u);
  }
  if (base >= WSC_REG_GAINS && base <= WSC_REG_CMA_MOD_B) {
    return WSC_SHADOW_LOW + (int)((base - WSC_REG_GAINS) / 4u);
  }
  return -1;
}

uint32_t wsc_ctrl_shadow_mask(int index)
{
  return shadow_mask[index];
}

uint32_t wsc_ctrl_shadow_reset(int index, int symbols)
{
  uint32_t s = (uint32_t)symbols;

  switch (index) {
    case 0:  return 1u;
    case 1:  return 9u | (10u << 8);
    case 2:  return symbols == 16 ? 0x1C840u : 0x03210u;
    case 3:  return 2u;
    case 4:  return 32u | (32u << 8);
    case 5:  return 16384u;
    case 6:  return 3277u | (16384u << 16);
    case 7:  return 29491u;
    case 8:  return 780u | (4941u << 16);
    case 9:  return 11703u | (20753u << 16);
    case 10: return 28867u | (38229u << 16);
    case 11: return 1024u | (0u << 16) | (3u << 20);
    case 12: return 64u | (1u << 16);
    case 13: return 4096u;
    case 14: return 256u | (64u << 16);
    case 15: return 0u;
    case 16: return 8u | (6u << 8);
    case 17: return (16384u / s) | ((4096u / s) << 16);
    case 18: return (4096u / s) | ((1024u / s) << 16);
    case 19: return (8192u / s) | (2u << 16) | (4u << 20);
    case 20: return 128u | (256u << 16);
    case 21: return 1u | (4u << 4) | (6u << 8) | (4u << 12);
    case 22: return 3u | (3u << 4) | (2u << 8) | (2u << 12) | (16u << 16) | (22u << 24);
    case 23: return 32u | (4u << 8) | (1u << 12);
    case 24: return 8u;
    case 25: return 16384u | (21627u << 16);
    case 26: return 22626u;
    default: return 0u;
  }
}

static int gain_illegal(uint32_t shift)
{
  return shift < 2u || shift > 12u;
}

int wsc_ctrl_shadow_illegal(int index, uint32_t value)
{
  switch (index) {
    case 0:  return (value & 3u) == 3u;
    case 1:  return gain_illegal(value & 15u);
    case 3:  return (value & 7u) > 4u;
    case 16: return gain_illegal(value & 15u) || gain_illegal((value >> 8) & 15u);
    case 19: return ((value >> 20) & 15u) == 0u;
    case 24: return (value & 15u) > 12u;
    default: return 0;
  }
}

void wsc_ctrl_decode(const uint32_t *w, wsc_cfg_t *cfg)
{
  int i;

  memset(cfg, 0, sizeof(*cfg));
  cfg->format    = (int)(w[0] & 3u);
  cfg->mu_cma    = (int)(w[1] & 15u);
  cfg->leak      = (int)((w[1] >> 8) & 31u);
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    cfg->slot[i] = (int)((w[2] >> (4 * i)) & 15u);
  }
  cfg->slot_step     = (int)((w[2] >> 16) & 15u);
  cfg->bps_half      = (int)(w[3] & 7u);
  cfg->llr_scale[0]  = (int)(w[4] & 0xFFu);
  cfg->llr_scale[1]  = (int)((w[4] >> 8) & 0xFFu);
  cfg->ring_power[0] = (int)(w[5] & 0xFFFFu);
  cfg->ring_power[1] = (int)(w[6] & 0xFFFFu);
  cfg->ring_power[2] = (int)(w[6] >> 16);
  cfg->ring_power[3] = (int)(w[7] & 0xFFFFu);
  cfg->ring_power[4] = (int)(w[8] & 0xFFFFu);
  cfg->ring_power[5] = (int)(w[8] >> 16);
  cfg->ring_power[6] = (int)(w[9] & 0xFFFFu);
  cfg->ring_power[7] = (int)(w[9] >> 16);
  cfg->ring_power[8] = (int)(w[10] & 0xFFFFu);
  cfg->ring_power[9] = (int)(w[10] >> 16);
  cfg->agc_target    = (int)(w[11] & 0xFFFFu);
  cfg->agc_shift     = (int)((w[11] >> 16) & 15u);
  cfg->agc_window    = (int)((w[11] >> 20) & 7u);
  cfg->los_thresh    = (int)(w[12] & 0xFFFFu);
  cfg->fast_two      = (int)((w[12] >> 16) & 1u);
  cfg->gap_limit     = (int)(w[13] & 0xFFFFu);
  cfg->los_debounce  = (int)(w[14] & 0xFFFFu);
  cfg->resume_blocks = (int)(w[14] >> 16);
  cfg->freq_word     = wsc_sign_extend(w[15], 24);

  cfg->mu_dd               = (int)(w[16] & 15u);
  cfg->mu_dpc              = (int)((w[16] >> 8) & 15u);
  cfg->dpc_weight          = (int)((w[16] >> 16) & 1u);
  cfg->cma_blocks          = (int)(w[17] & 0xFFFFu);
  cfg->qam_blocks          = (int)(w[17] >> 16);
  cfg->dpc_blocks          = (int)(w[18] & 0xFFFFu);
  cfg->settle_blocks       = (int)(w[18] >> 16);
  cfg->hunt_blocks         = (int)(w[19] & 0xFFFFu);
  cfg->retries             = (int)((w[19] >> 16) & 15u);
  cfg->confirm_frames      = (int)((w[19] >> 20) & 15u);
  cfg->fls_pairs           = (int)(w[20] & 0xFFFFu);
  cfg->fls_margin          = (int)(w[20] >> 16);
  cfg->freq_auto           = (int)(w[21] & 1u);
  cfg->freq_acq_shift      = (int)((w[21] >> 4) & 15u);
  cfg->freq_track_shift    = (int)((w[21] >> 8) & 15u);
  cfg->freq_window         = (int)((w[21] >> 12) & 15u);
  cfg->pilot_lock_frames   = (int)(w[22] & 7u);
  cfg->pilot_unlock_frames = (int)((w[22] >> 4) & 7u);
  cfg->pilot_slip_pilots   = (int)((w[22] >> 8) & 7u);
  cfg->pilot_dup_frames    = (int)((w[22] >> 12) & 7u);
  cfg->pilot_err_thresh    = (int)((w[22] >> 16) & 0xFFu);
  cfg->pilot_phase_thresh  = (int)(w[22] >> 24);
  cfg->sing_fraction       = (int)(w[23] & 0xFFu);
  cfg->sing_checks         = (int)((w[23] >> 8) & 15u);
  cfg->sing_tap_sum        = (int)((w[23] >> 12) & 1u);
  cfg->snr_window          = (int)(w[24] & 15u);
  cfg->llr_auto            = (int)((w[24] >> 4) & 1u);
  cfg->cma_modulus[0]      = (int)(w[25] & 0xFFFFu);
  cfg->cma_modulus[1]      = (int)(w[25] >> 16);
  cfg->cma_modulus[2]      = (int)(w[26] & 0xFFFFu);
}

/* =============================================================================
 * Configuration words
 * ============================================================================= */

void wsc_cfg_reset(wsc_cfg_t *cfg, int symbols)
{
  uint32_t w[WSC_SHADOW_REGS];
  int i;

  for (i = 0; i < WSC_SHADOW_REGS; i++) {
    w[i] = wsc_ctrl_shadow_reset(i, symbols);
  }
  wsc_ctrl_decode(w, cfg);
}

void wsc_cfg_from_words(wsc_cfg_t *cfg, const int *words)
{
  int i;

  memset(cfg, 0, sizeof(*cfg));
  cfg->format    = words[WSC_CFG_FORMAT];
  cfg->mu_cma    = words[WSC_CFG_MU_CMA];
  cfg->leak      = words[WSC_CFG_LEAK];
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    cfg->slot[i] = words[WSC_CFG_SLOT0 + i];
  }
  cfg->slot_step = words[WSC_CFG_SLOT_STEP];
  cfg->bps_half  = words[WSC_CFG_BPS_HALF];
  for (i = 0; i < WSC_NUM_POL; i++) {
    cfg->llr_scale[i] = words[WSC_CFG_LLR_SCALE0 + i];
  }
  for (i = 0; i < WSC_RINGS_TOTAL; i++) {
    cfg->ring_power[i] = words[WSC_CFG_RING_POWER0 + i];
  }
  cfg->agc_target    = words[WSC_CFG_AGC_TARGET];
  cfg->agc_shift     = words[WSC_CFG_AGC_SHIFT];
  cfg->agc_window    = words[WSC_CFG_AGC_WINDOW];
  cfg->los_thresh    = words[WSC_CFG_LOS_THRESH];
  cfg->fast_two      = words[WSC_CFG_FAST_TWO];
  cfg->gap_limit     = words[WSC_CFG_GAP_LIMIT];
  cfg->los_debounce  = words[WSC_CFG_LOS_DEBOUNCE];
  cfg->resume_blocks = words[WSC_CFG_RESUME_BLOCKS];
  cfg->freq_word     = wsc_sign_extend((uint32_t)words[WSC_CFG_FREQ_WORD], 24);
  cfg->mu_dd               = words[WSC_CFG_MU_DD];
  cfg->mu_dpc              = words[WSC_CFG_MU_DPC];
  cfg->dpc_weight          = words[WSC_CFG_DPC_WEIGHT];
  cfg->cma_blocks          = words[WSC_CFG_CMA_BLOCKS];
  cfg->qam_blocks          = words[WSC_CFG_QAM_BLOCKS];
  cfg->dpc_blocks          = words[WSC_CFG_DPC_BLOCKS];
  cfg->settle_blocks       = words[WSC_CFG_SETTLE_BLOCKS];
  cfg->hunt_blocks         = words[WSC_CFG_HUNT_BLOCKS];
  cfg->retries             = words[WSC_CFG_RETRIES];
  cfg->confirm_frames      = words[WSC_CFG_CONFIRM_FRAMES];
  cfg->fls_pairs           = words[WSC_CFG_FLS_PAIRS];
  cfg->fls_margin          = words[WSC_CFG_FLS_MARGIN];
  cfg->freq_auto           = words[WSC_CFG_FREQ_AUTO];
  cfg->freq_acq_shift      = words[WSC_CFG_FREQ_ACQ_SHIFT];
  cfg->freq_track_shift    = words[WSC_CFG_FREQ_TRACK_SHIFT];
  cfg->freq_window         = words[WSC_CFG_FREQ_WINDOW];
  cfg->pilot_lock_frames   = words[WSC_CFG_PILOT_LOCK];
  cfg->pilot_unlock_frames = words[WSC_CFG_PILOT_UNLOCK];
  cfg->pilot_slip_pilots   = words[WSC_CFG_PILOT_SLIP];
  cfg->pilot_dup_frames    = words[WSC_CFG_PILOT_DUP];
  cfg->pilot_err_thresh    = words[WSC_CFG_PILOT_ERR];
  cfg->pilot_phase_thresh  = words[WSC_CFG_PILOT_PHASE];
  cfg->sing_fraction       = words[WSC_CFG_SING_FRACTION];
  cfg->sing_checks         = words[WSC_CFG_SING_CHECKS];
  cfg->sing_tap_sum        = words[WSC_CFG_SING_TAP_SUM];
  cfg->snr_window          = words[WSC_CFG_SNR_WINDOW];
  cfg->llr_auto            = words[WSC_CFG_LLR_AUTO];
  cfg->cma_modulus[0]      = words[WSC_CFG_CMA_MOD_QPSK];
  cfg->cma_modulus[1]      = words[WSC_CFG_CMA_MOD_QAM16];
  cfg->cma_modulus[2]      = words[WSC_CFG_CMA_MOD_QAM64];
}

void wsc_cfg_to_words(const wsc_cfg_t *cfg, int *words)
{
  int i;

  memset(words, 0, sizeof(int) * WSC_CFG_WORDS);
  words[WSC_CFG_FORMAT] = cfg->format;
  words[WSC_CFG_MU_CMA] = cfg->mu_cma;
  words[WSC_CFG_LEAK]   = cfg->leak;
  for (i = 0; i < WSC_NUM_SELECTED; i++) {
    words[WSC_CFG_SLOT0 + i] = cfg->slot[i];
  }
  words[WSC_CFG_SLOT_STEP] = cfg->slot_step;
  words[WSC_CFG_BPS_HALF]  = cfg->bps_half;
  for (i = 0; i < WSC_NUM_POL; i++) {
    words[WSC_CFG_LLR_SCALE0 + i] = cfg->llr_scale[i];
  }
  for (i = 0; i < WSC_RINGS_TOTAL; i++) {
    words[WSC_CFG_RING_POWER0 + i] = cfg->ring_power[i];
  }
  words[WSC_CFG_AGC_TARGET]       = cfg->agc_target;
  words[WSC_CFG_AGC_SHIFT]        = cfg->agc_shift;
  words[WSC_CFG_AGC_WINDOW]       = cfg->agc_window;
  words[WSC_CFG_LOS_THRESH]       = cfg->los_thresh;
  words[WSC_CFG_FAST_TWO]         = cfg->fast_two;
  words[WSC_CFG_GAP_LIMIT]        = cfg->gap_limit;
  words[WSC_CFG_LOS_DEBOUNCE]     = cfg->los_debounce;
  words[WSC_CFG_RESUME_BLOCKS]    = cfg->resume_blocks;
  words[WSC_CFG_FREQ_WORD]        = cfg->freq_word;
  words[WSC_CFG_MU_DD]            = cfg->mu_dd;
  words[WSC_CFG_MU_DPC]           = cfg->mu_dpc;
  words[WSC_CFG_DPC_WEIGHT]       = cfg->dpc_weight;
  words[WSC_CFG_CMA_BLOCKS]       = cfg->cma_blocks;
  words[WSC_CFG_QAM_BLOCKS]       = cfg->qam_blocks;
  words[WSC_CFG_DPC_BLOCKS]       = cfg->dpc_blocks;
  words[WSC_CFG_SETTLE_BLOCKS]    = cfg->settle_blocks;
  words[WSC_CFG_HUNT_BLOCKS]      = cfg->hunt_blocks;
  words[WSC_CFG_RETRIES]          = cfg->retries;
  words[WSC_CFG_CONFIRM_FRAMES]   = cfg->confirm_frames;
  words[WSC_CFG_FLS_PAIRS]        = cfg->fls_pairs;
  words[WSC_CFG_FLS_MARGIN]       = cfg->fls_margin;
  words[WSC_CFG_FREQ_AUTO]        = cfg->freq_auto;
  words[WSC_CFG_FREQ_ACQ_SHIFT]   = cfg->freq_acq_shift;
  words[WSC_CFG_FREQ_TRACK_SHIFT] = cfg->freq_track_shift;
  words[WSC_CFG_FREQ_WINDOW]      = cfg->freq_window;
  words[WSC_CFG_PILOT_LOCK]       = cfg->pilot_lock_frames;
  words[WSC_CFG_PILOT_UNLOCK]     = cfg->pilot_unlock_frames;
  words[WSC_CFG_PILOT_SLIP]       = cfg->pilot_slip_pilots;
  words[WSC_CFG_PILOT_DUP]        = cfg->pilot_dup_frames;
  words[WSC_CFG_PILOT_ERR]        = cfg->pilot_err_thresh;
  words[WSC_CFG_PILOT_PHASE]      = cfg->pilot_phase_thresh;
  words[WSC_CFG_SING_FRACTION]    = cfg->sing_fraction;
  words[WSC_CFG_SING_CHECKS]      = cfg->sing_checks;
  words[WSC_CFG_SING_TAP_SUM]     = cfg->sing_tap_sum;
  words[WSC_CFG_SNR_WINDOW]       = cfg->snr_window;
  words[WSC_CFG_LLR_AUTO]         = cfg->llr_auto;
  words[WSC_CFG_CMA_MOD_QPSK]     = cfg->cma_modulus[0];
  words[WSC_CFG_CMA_MOD_QAM16]    = cfg->cma_modulus[1];
  words[WSC_CFG_CMA_MOD_QAM64]    = cfg->cma_modulus[2];
}

/* =============================================================================
 * State
 * ============================================================================= */

static uint32_t coef_word(wsc_cplx_t c)
{
  return ((uint32_t)c.re & 0xFFFu) | (((uint32_t)c.im & 0xFFFu) << 16);
}

static uint32_t identity_word(const wsc_ctrl_t *c, int index)
{
  int T      = c->taps;
  int centre = (T - 1) / 2;

  if (index == centre || index == 3 * T + centre) {
    return 1024u;
  }
  return 0u;
}

void wsc_ctrl_init(wsc_ctrl_t *ctrl, int symbols, int taps)
{
  memset(ctrl, 0, sizeof(*ctrl));
  ctrl->symbols = symbols;
  ctrl->taps    = taps;
  wsc_ctrl_reset(ctrl);
}

static void seq_reset(wsc_ctrl_t *c)
{
  c->seq_state      = WSC_SEQ_IDLE;
  c->seq_dwell      = 0u;
  c->seq_hunts      = 0u;
  c->seq_boundaries = 0u;
  c->los_before     = 0;
}

/* State that a hard or a soft reset clears */
static void datapath_reset(wsc_ctrl_t *c)
{
  int i;

  c->reinit_pending  = 0;
  c->rotate_pending  = 0;
  c->rotate_angle    = 0;
  c->centred         = 0;
  c->shift_pending   = 0;
  c->skew_busy       = 0;
  c->skew_age        = 0;
  c->shifted         = 0;
  c->frame_number    = 0u;
  c->frame_position  = 0u;
  c->frame_aligned   = 0;
  c->frame_stale     = 0;
  c->frame_lane      = 0;
  c->lock_hold       = 0;
  c->loss_hold       = 0;
  c->sing_busy       = 0;
  c->sing_age        = 0;
  c->sing_epoch      = 0;
  c->sing_low_count  = 0;
  c->sing_prev_epoch = 0;
  c->sing_power      = 0;
  c->sing_ref        = 0;
  c->sing_fraction   = 0;
  for (i = 0; i < WSC_SNR_ADD_DELAY; i++) {
    c->snr_rec_valid[i] = 0;
  }
  for (i = 0; i < WSC_NUM_POL; i++) {
    c->snr_err[i]   = 0;
    c->snr_pow[i]   = 0;
    c->snr_value[i] = 0;
  }
  c->snr_count        = 0u;
  c->snr_last_format  = WSC_FMT_QAM16;
  for (i = 0; i < WSC_SNR_RESULT_DELAY; i++) {
    c->snr_result_valid[i] = 0;
  }
  c->snr_valid        = 0;
  c->tap_busy         = 0;
  c->tap_age          = 0;
  c->tap_delay[0]     = 0;
  c->tap_delay[1]     = 0;
  c->pdl              = 0;
  c->dgd              = 0;
  c->tap_result_epoch = 0;
  c->tap_valid        = 0;
}

void wsc_ctrl_reset(wsc_ctrl_t *ctrl)
{
  int i;

  ctrl->ctrl = 0x6u;
  for (i = 0; i < WSC_SHADOW_REGS; i++) {
    ctrl->shadow[i] = wsc_ctrl_shadow_reset(i, ctrl->symbols);
    ctrl->active[i] = ctrl->shadow[i];
  }
  for (i = 0; i < WSC_COEF_WORDS_MAX; i++) {
    ctrl->stage[i] = identity_word(ctrl, i);
    ctrl->snap[i]  = 0u;
  }
  ctrl->snap_epoch      = 0;
  ctrl->event_flags     = 0u;
  ctrl->event_mask      = 0u;
  memset(ctrl->counters, 0, sizeof(ctrl->counters));
  ctrl->commit_pending  = 0;
  ctrl->commit_at_frame = 0;
  ctrl->commit_target   = 0u;
  ctrl->cfg_commit      = 0;
  ctrl->load_pending    = 0;
  ctrl->load_identity   = 0;
  ctrl->fls_start       = 0;
  ctrl->fls_best        = 0;
  ctrl->fls_rotated     = 0;
  ctrl->fls_cancelled   = 0;
  ctrl->centre_shift    = 0;
  ctrl->shift_value[0]  = 0;
  ctrl->shift_value[1]  = 0;
  ctrl->last_shift[0]   = 0;
  ctrl->last_shift[1]   = 0;
  ctrl->shift_count     = 0u;
  datapath_reset(ctrl);
  seq_reset(ctrl);
}

/* =============================================================================
 * Register access
 * ============================================================================= */

static int latency_of(int symbols)
{
  return WSC_INGRESS_LAT + WSC_BUTTERFLY_LAT + wsc_carrier_latency(symbols) + WSC_PILOT_LAT +
         WSC_DEMAP_LAT;
}

static uint32_t strobe_mask(uint32_t pstrb)
{
  uint32_t mask = 0u;
  int i;

  for (i = 0; i < 4; i++) {
    if ((pstrb >> i) & 1u) {
      mask |= 0xFFu << (8 * i);
    }
  }
  return mask;
}

/* An active adaptation gain outside its stable range */
static int gains_outside(const uint32_t *active)
{
  uint32_t mu_cma = active[1] & 15u;
  uint32_t mu_dd  = active[16] & 15u;
  uint32_t mu_dpc = (active[16] >> 8) & 15u;

  return mu_cma < 9u || mu_dpc < 5u || mu_dd < 8u;
}

static int seq_err_mode(int state);
static int seq_dpc(int state);
static int seq_fine(int state);

static uint32_t status_word(const wsc_ctrl_t *c, const wsc_ctrl_view_t *view)
{
  return (uint32_t)(view->fast_loss & 1) | ((uint32_t)(view->los & 1) << 1) |
         ((uint32_t)c->commit_pending << 2) | ((uint32_t)c->load_pending << 3) |
         ((uint32_t)gains_outside(c->active) << 4) | ((uint32_t)(view->pilot.lock & 1) << 5) |
         ((uint32_t)c->frame_stale << 6) | ((uint32_t)c->reinit_pending << 7) |
         ((uint32_t)(view->bank_epoch & 15) << 8) | ((uint32_t)(c->seq_state & 15) << 12) |
         ((c->active[0] & 3u) << 16) | ((uint32_t)seq_err_mode(c->seq_state) << 18) |
         ((uint32_t)seq_dpc(c->seq_state) << 20) | ((uint32_t)c->rotate_pending << 21) |
         ((uint32_t)seq_fine(c->seq_state) << 22) | ((uint32_t)c->shift_pending << 23) |
         ((uint32_t)(c->lock_hold || c->loss_hold) << 24);
}

static uint32_t pilot_word(const wsc_pilot_status_t *p)
{
  return (uint32_t)(p->lock & 1) | ((uint32_t)(p->number_valid & 1) << 1) |
         ((uint32_t)(p->swap & 1) << 2) | ((uint32_t)(p->quadrant[0] & 3) << 4) |
         ((uint32_t)(p->quadrant[1] & 3) << 6) | ((uint32_t)(p->position & 31) << 8) |
         ((uint32_t)(p->wrong_data & 1) << 13) | ((uint32_t)(p->phase_ok & 1) << 14) |
         ((uint32_t)(p->frame_num & 0xFFFF) << 16);
}

int wsc_ctrl_read(const wsc_ctrl_t *c, const wsc_ctrl_view_t *view, uint32_t addr, uint32_t *data)
{
  uint32_t words = (uint32_t)(4 * c->taps);
  int index;
  int active;

  *data = 0u;
  addr &= 0xFFFu;
  if ((addr & 3u) != 0u) {
    return 1;
  }

  /* Coefficient windows */
  if (addr >= WSC_REG_COEF_STAGE && addr < WSC_REG_COEF_STAGE + WSC_COEF_WINDOW) {
    uint32_t i = (addr - WSC_REG_COEF_STAGE) / 4u;
    if (i >= words) {
      return 1;
    }
    *data = c->stage[i];
    return 0;
  }
  if (addr >= WSC_REG_COEF_SNAP && addr < WSC_REG_COEF_SNAP + WSC_COEF_WINDOW) {
    uint32_t i = (addr - WSC_REG_COEF_SNAP) / 4u;
    if (i >= words) {
      return 1;
    }
    *data = c->snap[i];
    return 0;
  }

  /* Shadows, active copies and counters */
  index = wsc_ctrl_shadow_index(addr, &active);
  if (index >= 0) {
    *data = active ? c->active[index] : c->shadow[index];
    return 0;
  }
  if (addr >= WSC_REG_CNT_RSAT && addr <= WSC_REG_CNT_ZSAT) {
    *data = c->counters[(addr - WSC_REG_CNT_RSAT) / 4u];
    return 0;
  }

  switch (addr) {
    case WSC_REG_ID:
      *data = WSC_ID_VALUE;
      return 0;
    case WSC_REG_BUILD:
      *data = (uint32_t)c->symbols | ((uint32_t)c->taps << 8) |
              ((uint32_t)latency_of(c->symbols) << 16) | (WSC_VERSION << 24);
      return 0;
    case WSC_REG_CTRL:
      *data = c->ctrl;
      return 0;
    case WSC_REG_STATUS:
      *data = status_word(c, view);
      return 0;
    case WSC_REG_COMMIT:
      *data = (uint32_t)c->commit_pending | ((uint32_t)c->commit_at_frame << 1) |
              ((c->commit_target & 0xFFFFu) << 16);
      return 0;
    case WSC_REG_FRAME:
      *data = (c->frame_number & 0xFFFFu) | ((c->frame_position & 0x1FFu) << 16);
      return 0;
    case WSC_REG_COEF_CMD:
      *data = (uint32_t)c->load_pending | ((uint32_t)(c->snap_epoch & 15) << 8);
      return 0;
    case WSC_REG_EVENT:
      *data = c->event_flags;
      return 0;
    case WSC_REG_EVENT_MASK:
      *data = c->event_mask;
      return 0;
    case WSC_REG_AGC_GAIN:
      *data = ((uint32_t)view->agc_gain[0] & 0xFFFu) | (((uint32_t)view->agc_gain[1] & 0xFFFu) << 16);
      return 0;
    case WSC_REG_FLS_CMD:
      *data = (uint32_t)(view->fls_busy & 1) | ((uint32_t)(c->fls_best & 63) << 16) |
              ((uint32_t)(c->fls_rotated & 1) << 24) | ((uint32_t)(c->fls_cancelled & 1) << 25);
      return 0;
    case WSC_REG_PILOT_STAT:
      *data = pilot_word(&view->pilot);
      return 0;
    case WSC_REG_FREQ_EST:
      *data = ((uint32_t)view->freq_word & 0xFFFFFFu) | ((uint32_t)(view->freq_sat & 1) << 31);
      return 0;
    case WSC_REG_SNR:
      *data = ((uint32_t)c->snr_value[0] & 0xFFu) | (((uint32_t)c->snr_value[1] & 0xFFu) << 8) |
              ((uint32_t)c->snr_valid << 31);
      return 0;
    case WSC_REG_PDL:
      *data = ((uint32_t)c->pdl & 0xFFu) | (((uint32_t)c->tap_result_epoch & 15u) << 8) |
              ((uint32_t)c->tap_valid << 31);
      return 0;
    case WSC_REG_DGD:
      *data = ((uint32_t)c->dgd & 0xFFFu) | (((uint32_t)c->tap_result_epoch & 15u) << 16) |
              ((uint32_t)c->tap_valid << 31);
      return 0;
    case WSC_REG_SKEW:
      *data = ((uint32_t)view->pilot.skew & 0x3Fu) | ((uint32_t)(view->pilot.skew_valid & 1) << 6) |
              (((uint32_t)view->pilot.skew_epoch & 15u) << 8) |
              (((uint32_t)c->last_shift[0] & 7u) << 16) | (((uint32_t)c->last_shift[1] & 7u) << 20);
      return 0;
    case WSC_REG_CNT_SHIFT:
      *data = c->shift_count;
      return 0;
    default:
      return 1;
  }
}

static int read_only(const wsc_ctrl_t *c, uint32_t addr)
{
  uint32_t words = (uint32_t)(4 * c->taps);
  int active;

  switch (addr) {
    case WSC_REG_ID:
    case WSC_REG_BUILD:
    case WSC_REG_STATUS:
    case WSC_REG_FRAME:
    case WSC_REG_AGC_GAIN:
    case WSC_REG_PILOT_STAT:
    case WSC_REG_FREQ_EST:
    case WSC_REG_SNR:
    case WSC_REG_PDL:
    case WSC_REG_DGD:
    case WSC_REG_SKEW:
      return 1;
    default:
      break;
  }
  if (wsc_ctrl_shadow_index(addr, &active) >= 0 && active) {
    return 1;
  }
  return addr >= WSC_REG_COEF_SNAP && addr < WSC_REG_COEF_SNAP + 4u * words;
}

/* Whether a write is refused; reads the register map only */
static int write_error(const wsc_ctrl_t *c, uint32_t addr, uint32_t wdata, uint32_t pstrb)
{
  uint32_t dummy;
  wsc_ctrl_view_t view;
  int index;
  int active;

  addr &= 0xFFFu;
  memset(&view, 0, sizeof(view));
  if (wsc_ctrl_read(c, &view, addr, &dummy) || read_only(c, addr)) {
    return 1;
  }

  /* Legal ranges of the shadowed fields */
  index = wsc_ctrl_shadow_index(addr, &active);
  if (index >= 0) {
    uint32_t mask  = strobe_mask(pstrb);
    uint32_t value = ((c->shadow[index] & ~mask) | (wdata & mask)) & shadow_mask[index];
    return wsc_ctrl_shadow_illegal(index, value);
  }
  return 0;
}

/* =============================================================================
 * Sequencer outputs
 * ============================================================================= */

static int seq_adapts(int state)
{
  return state != WSC_SEQ_IDLE && state != WSC_SEQ_INIT && state != WSC_SEQ_RESTART;
}

static int seq_err_mode(int state)
{
  switch (state) {
    case WSC_SEQ_IDLE:
    case WSC_SEQ_INIT:
    case WSC_SEQ_CMA:
    case WSC_SEQ_RESTART:
      return WSC_ERR_CMA;
    case WSC_SEQ_TRACK:
    case WSC_SEQ_RESUME:
      return WSC_ERR_DD;
    default:
      return WSC_ERR_CMA_QAM;
  }
}

static int seq_dpc(int state)
{
  return state == WSC_SEQ_DPC || state == WSC_SEQ_SEARCH || state == WSC_SEQ_SETTLE ||
         state == WSC_SEQ_HUNT;
}

static int seq_fine(int state)
{
  return state == WSC_SEQ_HUNT || state == WSC_SEQ_TRACK || state == WSC_SEQ_RESUME;
}

/* =============================================================================
 * Clock
 * ============================================================================= */

static void identity_set(const wsc_ctrl_t *c, wsc_cplx_t set[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_TAPS])
{
  int i;

  for (i = 0; i < 4 * c->taps; i++) {
    int p = i / (2 * c->taps);
    int q = (i / c->taps) & 1;
    int t = i % c->taps;
    set[p][q][t].re = (int)identity_word(c, i);
    set[p][q][t].im = 0;
  }
}

void wsc_ctrl_drive(const wsc_ctrl_t *c, const wsc_ctrl_pins_t *pins,
                    const wsc_ctrl_view_t *view, wsc_ctrl_drive_t *drive)
{
  int access = pins->psel && pins->penable;
  int stale_block;
  int p;
  int i;

  memset(drive, 0, sizeof(*drive));

  /* Input port and commit */
  drive->clear          = (int)(c->ctrl & 1u);
  drive->in_accept      = pins->in_valid && !drive->clear;
  drive->in_frame_start = drive->in_accept && c->frame_position == 0u;
  drive->in_frame_pos   = (int)c->frame_position;
  drive->in_frame_num   = (int)c->frame_number;
  stale_block           = c->commit_at_frame && c->frame_stale;
  drive->commit_now     = drive->in_frame_start && c->commit_pending && !stale_block &&
                      !c->lock_hold && !c->loss_hold &&
                      (!c->commit_at_frame ||
                       ((c->frame_number - c->commit_target) & 0xFFFFu) < 0x8000u);
  drive->in_format      = (int)((drive->commit_now ? c->shadow[0] : c->active[0]) & 3u);
  drive->in_format_prev = drive->in_format;
  drive->in_format_lane = 0;
  if (drive->commit_now && c->frame_lane != 0 && drive->in_format != (int)(c->active[0] & 3u)) {
    drive->in_format_prev = (int)(c->active[0] & 3u);
    drive->in_format_lane = c->frame_lane;
  }

  /* Configuration; the SNR monitor may set the LLR scale, by the format of
   * the block in the pilot output register */
  wsc_ctrl_decode(c->active, &drive->cfg);
  if (drive->cfg.llr_auto && c->snr_valid) {
    int f = view->zp_tag.format < 0 || view->zp_tag.format > 2 ? 0 : view->zp_tag.format;
    for (p = 0; p < WSC_NUM_POL; p++) {
      drive->cfg.llr_scale[p] = wsc_mon_llr_scale(f, c->snr_value[p]);
    }
  }
  drive->cfg_commit = c->cfg_commit;

  /* Sequencer outputs */
  drive->agc_en    = (int)((c->ctrl >> 2) & 1u);
  drive->adapt     = (int)((c->ctrl >> 1) & 1u) && seq_adapts(c->seq_state);
  drive->err_mode  = seq_err_mode(c->seq_state);
  drive->dpc_en    = seq_dpc(c->seq_state);
  drive->freq_fine = seq_fine(c->seq_state);
  drive->freeze    = view->fast_loss || view->los;
  drive->fls_start = c->fls_start;

  /* Coefficient operations */
  drive->op_load   = c->load_pending;
  drive->op_reinit    = c->reinit_pending && c->centred;
  drive->centre_shift = c->centre_shift;
  drive->op_shift     = c->shift_pending && !c->reinit_pending;
  drive->shift[0]     = c->shift_value[0];
  drive->shift[1]     = c->shift_value[1];
  drive->op_rotate    = c->rotate_pending && !c->reinit_pending;
  drive->rot_angle = c->rotate_angle;
  if (c->load_identity) {
    identity_set(c, drive->stage);
  } else {
    for (i = 0; i < 4 * c->taps; i++) {
      int pp = i / (2 * c->taps);
      int q  = (i / c->taps) & 1;
      int t  = i % c->taps;
      drive->stage[pp][q][t].re = wsc_sign_extend(c->stage[i] & 0xFFFu, 12);
      drive->stage[pp][q][t].im = wsc_sign_extend((c->stage[i] >> 16) & 0xFFFu, 12);
    }
  }

  /* APB */
  drive->pready = 1;
  if (access && !pins->pwrite) {
    drive->pslverr = wsc_ctrl_read(c, view, pins->paddr, &drive->prdata);
  } else if (access) {
    drive->pslverr = write_error(c, pins->paddr, pins->pwdata, pins->pstrb);
  }
  drive->irq = (c->event_flags & c->event_mask) != 0u;
}

/* =============================================================================
 * Skew alignment (section 14.4)
 * ============================================================================= */

static int shift_max(const wsc_ctrl_t *c)
{
  return (c->taps - 1) / 4;
}

static int skew_current(const wsc_ctrl_t *c, const wsc_ctrl_view_t *view)
{
  (void)c;
  return view->pilot.skew_valid && (view->pilot.skew_epoch & (WSC_EPOCH_MODULO - 1)) == (view->acc_epoch & (WSC_EPOCH_MODULO - 1));
}

static int skew_magnitude(const wsc_ctrl_view_t *view)
{
  int k = wsc_sign_extend((uint32_t)view->pilot.skew & 0x3Fu, 6);
  return k < 0 ? -k : k;
}

static int skew_restart(const wsc_ctrl_t *c, const wsc_ctrl_view_t *view)
{
  return c->seq_state == WSC_SEQ_HUNT && skew_current(c, view) &&
         (skew_magnitude(view) > shift_max(c) || c->shifted);
}

static int skew_act(const wsc_ctrl_t *c, const wsc_ctrl_view_t *view)
{
  return c->seq_state == WSC_SEQ_HUNT && skew_current(c, view) &&
         skew_magnitude(view) <= shift_max(c) && !c->shifted && !c->shift_pending &&
         !c->reinit_pending && !view->fast_loss && !view->los;
}

static int delay_distance(int delay, int shift)
{
  int d = delay + 8 * shift;
  return d < 0 ? -d : d;
}

/* Centring shift of row 0 and the split for the skew k from the in-band
 * row delays, first smallest cost in ascending order */
static void skew_choose(wsc_ctrl_t *c, const int delay[WSC_NUM_POL], int k)
{
  int r = shift_max(c);
  int best = -1;
  int s;

  c->skew_centre = 0;
  for (s = -r; s <= r; s++) {
    int cost = delay_distance(delay[0], s);
    if (best < 0 || cost < best) {
      best           = cost;
      c->skew_centre = s;
    }
  }
  best = -1;
  c->skew_shift[0] = 0;
  c->skew_shift[1] = 0;
  for (s = -r; s <= r; s++) {
    int other = s + k;
    if (other >= -r && other <= r) {
      int cost = delay_distance(delay[0], other) + delay_distance(delay[1], s);
      if (best < 0 || cost < best) {
        best             = cost;
        c->skew_shift[0] = other;
        c->skew_shift[1] = s;
      }
    }
  }
}

/* Engine of one clock: start, drop or the decision. A job decides in the
 * write clock of the tap-monitor evaluation it waits for; tap_written is
 * set when the monitor wrote in this clock, with its number in tap_eval.
 * monitor_idle is the monitor's state held in the clock. Raises the
 * centring result or the shift request of the clock. */
static void skew_step(wsc_ctrl_t *c, const wsc_ctrl_view_t *view, const wsc_ctrl_drive_t *drive,
                      int applied, int monitor_idle, int tap_written, int *centre_done,
                      int *shift_req)
{
  *centre_done = 0;
  *shift_req   = 0;
  if (c->skew_busy) {
    int last   = tap_written && c->tap_eval == c->skew_eval;
    int freeze = view->fast_loss || view->los;
    int drop   = drive->clear || (c->skew_split && (c->reinit_pending || freeze)) ||
               (applied && !last);
    if (last && !drop) {
      skew_choose(c, c->tap_delay, c->skew_k);
    }
    if (last) {
      *centre_done = !c->skew_split && !drive->clear;
      *shift_req   = c->skew_split && !c->reinit_pending && !freeze && !drive->clear;
    }
    if (drop || last) {
      c->skew_busy = 0;
    } else {
      c->skew_age++;
    }
    return;
  }
  if (!drive->clear && !applied && (view->bank_epoch & (WSC_EPOCH_MODULO - 1)) == (view->acc_epoch & (WSC_EPOCH_MODULO - 1)) &&
      ((c->reinit_pending && !c->centred) || skew_act(c, view))) {
    c->skew_split = !(c->reinit_pending && !c->centred);
    c->skew_k     = wsc_sign_extend((uint32_t)view->pilot.skew & 0x3Fu, 6);
    c->skew_busy  = 1;
    c->skew_age   = 0;
    /* The monitor starts an evaluation in this clock when it is idle, and
     * otherwise in the clock after its write */
    c->skew_eval  = monitor_idle ? c->tap_eval : c->tap_eval + 1u;
  }
}

/* Next sequencer state by the rules of section 8.1, in priority order */
static int seq_next(const wsc_ctrl_t *c, const wsc_ctrl_view_t *view, const wsc_ctrl_drive_t *drive,
                    const wsc_ctrl_events_t *events, uint32_t dwell_next, uint32_t bounds_next)
{
  const wsc_cfg_t *cfg = &drive->cfg;
  int s                = c->seq_state;
  int first            = cfg->cma_blocks != 0 ? WSC_SEQ_CMA : WSC_SEQ_CMA_QAM;
  int pilots_ok = view->pilot.lock && view->pilot.phase_ok && !view->pilot.wrong_data;
  int boundary  = drive->in_frame_start;

  if (drive->clear) {
    return WSC_SEQ_IDLE;
  }
  if (view->los) {
    return s;
  }
  if ((s == WSC_SEQ_SETTLE || s == WSC_SEQ_HUNT || s == WSC_SEQ_TRACK || s == WSC_SEQ_RESUME) &&
      events->op_ack == WSC_OP_REINIT) {
    return WSC_SEQ_SEARCH;
  }
  switch (s) {
    case WSC_SEQ_IDLE:
      return ((c->ctrl >> 3) & 1u) ? WSC_SEQ_INIT : first;
    case WSC_SEQ_INIT:
    case WSC_SEQ_RESTART:
      if (events->op_ack == WSC_OP_LOAD || !c->load_pending) {
        return first;
      }
      return s;
    case WSC_SEQ_CMA:
      return dwell_next >= (uint32_t)cfg->cma_blocks ? WSC_SEQ_CMA_QAM : s;
    case WSC_SEQ_CMA_QAM:
      return dwell_next >= (uint32_t)cfg->qam_blocks ? WSC_SEQ_DPC : s;
    case WSC_SEQ_DPC:
      return dwell_next >= (uint32_t)cfg->dpc_blocks ? WSC_SEQ_SEARCH : s;
    case WSC_SEQ_SEARCH:
      return events->fls_done ? WSC_SEQ_SETTLE : s;
    case WSC_SEQ_SETTLE:
      return dwell_next >= (uint32_t)cfg->settle_blocks ? WSC_SEQ_HUNT : s;
    case WSC_SEQ_HUNT:
      if (pilots_ok) {
        return WSC_SEQ_TRACK;
      }
      if (skew_restart(c, view)) {
        return WSC_SEQ_RESTART;
      }
      if (dwell_next >= (uint32_t)cfg->hunt_blocks) {
        return c->seq_hunts + 1u <= (uint32_t)cfg->retries ? WSC_SEQ_SEARCH : WSC_SEQ_RESTART;
      }
      return s;
    case WSC_SEQ_TRACK:
      if (c->los_before) {
        return WSC_SEQ_RESUME;
      }
      if (events->pilot.unlock || events->pilot.wrong) {
        return WSC_SEQ_DPC;
      }
      return s;
    case WSC_SEQ_RESUME:
      if (boundary && bounds_next >= 2u && pilots_ok) {
        return WSC_SEQ_TRACK;
      }
      if (boundary && bounds_next > (uint32_t)cfg->confirm_frames) {
        return WSC_SEQ_RESTART;
      }
      return s;
    default:
      return s;
  }
}

/* Singularity check, one clock; returns 1 at a declaration */
static int sing_step(wsc_ctrl_t *c, const wsc_ctrl_view_t *view, const wsc_ctrl_drive_t *drive)
{
  int sing_en  = drive->adapt && !view->fast_loss && !view->los && !drive->clear;
  int epoch    = view->acc_epoch & (WSC_EPOCH_MODULO - 1);
  int decided  = 0;
  int low      = 0;
  int declared = 0;

  if (c->sing_busy) {
    c->sing_age++;
    if (!sing_en || epoch != c->sing_epoch) {
      c->sing_busy = 0;
    } else if (c->sing_age == WSC_SING_DECIDE) {
      decided      = 1;
      low          = c->sing_power <= (int64_t)c->sing_fraction * c->sing_ref * 512;
      c->sing_busy = 0;
    } else if (c->sing_age == WSC_SING_FRACTION) {
      c->sing_fraction = drive->cfg.sing_fraction;
    }
  } else if (sing_en && (view->bank_epoch & (WSC_EPOCH_MODULO - 1)) == epoch) {
    wsc_cplx_t m[WSC_NUM_POL][WSC_NUM_POL];
    int centre = (c->taps - 1) / 2;
    int p;
    int q;
    int t;
    for (p = 0; p < WSC_NUM_POL; p++) {
      for (q = 0; q < WSC_NUM_POL; q++) {
        if (drive->cfg.sing_tap_sum) {
          m[p][q].re = 0;
          m[p][q].im = 0;
          for (t = 0; t < c->taps; t++) {
            m[p][q].re += view->bank[p][q][t].re;
            m[p][q].im += view->bank[p][q][t].im;
          }
        } else {
          m[p][q] = view->bank[p][q][centre];
        }
      }
    }
    wsc_sing_terms(m, &c->sing_power, &c->sing_ref);
    c->sing_busy  = 1;
    c->sing_age   = 0;
    c->sing_epoch = view->bank_epoch & (WSC_EPOCH_MODULO - 1);
  }

  /* Low count */
  if (drive->clear || !sing_en || epoch != c->sing_prev_epoch) {
    c->sing_low_count = 0;
  }
  if (decided && low) {
    if (c->sing_low_count + 1 >= drive->cfg.sing_checks) {
      declared          = 1;
      c->sing_low_count = 0;
    } else {
      c->sing_low_count++;
    }
  } else if (decided) {
    c->sing_low_count = 0;
  }
  c->sing_prev_epoch = epoch;
  if (drive->clear) {
    c->sing_busy = 0;
  }
  return declared;
}

/* SNR monitor, one clock */
static void snr_step(wsc_ctrl_t *c, const wsc_ctrl_view_t *view, const wsc_ctrl_drive_t *drive)
{
  static const int unit[3]    = {91, 40, 20};
  static const int largest[3] = {1, 3, 7};
  int p;
  int i;

  if (drive->clear) {
    for (i = 0; i < WSC_SNR_ADD_DELAY; i++) {
      c->snr_rec_valid[i] = 0;
    }
    for (p = 0; p < WSC_NUM_POL; p++) {
      c->snr_err[p]   = 0;
      c->snr_pow[p]   = 0;
      c->snr_value[p] = 0;
    }
    c->snr_count      = 0u;
    c->snr_last_format = WSC_FMT_QAM16;
    for (i = 0; i < WSC_SNR_RESULT_DELAY; i++) {
      c->snr_result_valid[i] = 0;
    }
    c->snr_valid      = 0;
    return;
  }

  /* Result of the window that ended WSC_SNR_RESULT_DELAY clocks ago */
  {
    int last = WSC_SNR_RESULT_DELAY - 1;
    if (c->snr_result_valid[last]) {
      for (p = 0; p < WSC_NUM_POL; p++) {
        c->snr_value[p] = wsc_mon_snr_code(c->snr_result_pow[last][p], c->snr_result_err[last][p]);
      }
      c->snr_valid = 1;
      c->snr_writes++;
    }
    for (i = last; i > 0; i--) {
      c->snr_result_valid[i]  = c->snr_result_valid[i - 1];
      for (p = 0; p < WSC_NUM_POL; p++) {
        c->snr_result_err[i][p] = c->snr_result_err[i - 1][p];
        c->snr_result_pow[i][p] = c->snr_result_pow[i - 1][p];
      }
    }
    c->snr_result_valid[0] = 0;
  }

  /* The record of the block held WSC_SNR_ADD_DELAY clocks ago is added
   * now; the first block of a new format restarts the window */
  if (c->snr_rec_valid[WSC_SNR_ADD_DELAY - 1]) {
    if (c->snr_rec_format[WSC_SNR_ADD_DELAY - 1] != c->snr_last_format) {
      for (p = 0; p < WSC_NUM_POL; p++) {
        c->snr_err[p] = 0;
        c->snr_pow[p] = 0;
      }
      c->snr_count = 0u;
    }
    c->snr_last_format = c->snr_rec_format[WSC_SNR_ADD_DELAY - 1];
    for (p = 0; p < WSC_NUM_POL; p++) {
      c->snr_err[p] += c->snr_rec_err[WSC_SNR_ADD_DELAY - 1][p];
      c->snr_pow[p] += c->snr_rec_pow[WSC_SNR_ADD_DELAY - 1][p];
    }
    c->snr_count++;
    if (c->snr_count >= (1u << drive->cfg.snr_window)) {
      for (p = 0; p < WSC_NUM_POL; p++) {
        c->snr_result_err[0][p] = c->snr_err[p];
        c->snr_result_pow[0][p] = c->snr_pow[p];
        c->snr_err[p]           = 0;
        c->snr_pow[p]           = 0;
      }
      c->snr_result_valid[0]  = 1;
      c->snr_count         = 0u;
    }
  }
  for (i = WSC_SNR_ADD_DELAY - 1; i > 0; i--) {
    c->snr_rec_valid[i]  = c->snr_rec_valid[i - 1];
    c->snr_rec_format[i] = c->snr_rec_format[i - 1];
    for (p = 0; p < WSC_NUM_POL; p++) {
      c->snr_rec_err[i][p] = c->snr_rec_err[i - 1][p];
      c->snr_rec_pow[i][p] = c->snr_rec_pow[i - 1][p];
    }
  }

  /* Powers of the block held in the pilot output register */
  c->snr_rec_valid[0] = view->zp_valid;
  if (view->zp_valid) {
    int f = view->zp_tag.format < 0 || view->zp_tag.format > 2 ? 0 : view->zp_tag.format;
    for (p = 0; p < WSC_NUM_POL; p++) {
      int64_t err = 0;
      int64_t pow = 0;
      int k;
      for (k = 0; k < 4; k++) {
        wsc_cplx_t z = view->zp[p][k * c->symbols / 4];
        int fk = wsc_symbol_format(&view->zp_tag, k * c->symbols / 4);
        int y[2];
        int d;
        /* Symbols of the previous format add nothing */
        if (k * c->symbols / 4 < view->zp_tag.format_lane) {
          continue;
        }
        fk = fk < 0 || fk > 2 ? 0 : fk;
        y[0] = z.re;
        y[1] = z.im;
        for (d = 0; d < 2; d++) {
          int u = y[d] < 0 ? -y[d] : y[d];
          int n = 2 * (u / (2 * unit[fk])) + 1;
          int l;
          if (n > largest[fk]) {
            n = largest[fk];
          }
          l = (y[d] >= 0 ? n : -n) * unit[fk];
          err += (int64_t)(y[d] - l) * (y[d] - l);
          pow += (int64_t)l * l;
        }
      }
      c->snr_rec_err[0][p] = err;
      c->snr_rec_pow[0][p] = pow;
    }
    c->snr_rec_format[0] = f;
  }
}

/* PDL and DGD monitor, one clock; returns 1 in the clock that writes the
 * results */
static int tap_step(wsc_ctrl_t *c, const wsc_ctrl_view_t *view, const wsc_ctrl_drive_t *drive)
{
  if (drive->clear) {
    c->tap_busy  = 0;
    c->tap_valid = 0;
    c->pdl       = 0;
    c->dgd       = 0;
    c->tap_result_epoch = 0;
    return 0;
  }
  if (c->tap_busy) {
    c->tap_age++;
    if (c->tap_age == c->taps + WSC_TAP_WRITE) {
      c->tap_busy         = 0;
      c->tap_valid        = c->tap_next.valid;
      c->pdl              = c->tap_next.pdl;
      c->dgd              = c->tap_next.dgd;
      c->tap_delay[0]     = c->tap_next.delay[0];
      c->tap_delay[1]     = c->tap_next.delay[1];
      c->tap_result_epoch = c->tap_epoch;
      return 1;
    }
    return 0;
  }
  wsc_mon_taps(view->bank, c->taps, view->agc_gain, &c->tap_next);
  c->tap_epoch = view->bank_epoch & 15;
  c->tap_busy  = 1;
  c->tap_age   = 0;
  c->tap_eval++;
  return 0;
}

void wsc_ctrl_tick(wsc_ctrl_t *c, const wsc_ctrl_pins_t *pins, const wsc_ctrl_view_t *view,
                   const wsc_ctrl_drive_t *drive, const wsc_ctrl_events_t *events)
{
  int write       = pins->psel && pins->penable && pins->pwrite && !drive->pslverr;
  uint32_t addr   = pins->paddr & 0xFFFu;
  uint32_t wdata  = pins->pwdata;
  uint32_t mask   = strobe_mask(pins->pstrb);
  int byte0       = (int)(pins->pstrb & 1u);
  int applied     = events->op_ack != WSC_OP_NONE;
  int counts      = drive->in_accept && !view->fast_loss && !view->los;
  uint32_t event  = 0u;
  int request     = 0;
  int cancel      = 0;
  int load        = 0;
  int snapshot    = 0;
  int fls_write   = 0;
  int cancelled   = 0;
  int singular;
  int reinit_raise;
  int rot_raise;
  int centre_done;
  int monitor_idle;
  int tap_written;
  int shift_raise;
  uint32_t dwell_next;
  uint32_t bounds_next;
  int next_seq;
  int index;
  int active;
  int i;

  /* Commit at the end of the boundary block's port clock */
  if (drive->commit_now) {
    int outside_before = gains_outside(c->active);
    memcpy(c->active, c->shadow, sizeof(c->active));
    event |= 1u << WSC_EV_COMMIT;
    if (gains_outside(c->active) && !outside_before) {
      event |= 1u << WSC_EV_GAIN_RANGE;
    }
  }
  c->cfg_commit = drive->commit_now;

  /* Events of the units */
  if (events->rsat) {
    event |= 1u << WSC_EV_RSAT;
  }
  if (events->xsat) {
    event |= 1u << WSC_EV_XSAT;
  }
  if (events->zsat) {
    event |= 1u << WSC_EV_ZSAT;
  }
  if (events->op_ack == WSC_OP_LOAD) {
    event |= 1u << WSC_EV_LOAD;
  }
  if (events->op_ack == WSC_OP_ROTATE) {
    event |= 1u << WSC_EV_ROTATE;
  }
  if (events->op_ack == WSC_OP_REINIT) {
    event |= 1u << WSC_EV_REINIT;
  }
  if (events->ev_fast_loss) {
    event |= 1u << WSC_EV_FAST_LOSS;
  }
  if (events->ev_los_set) {
    event |= 1u << WSC_EV_LOS_SET;
  }
  if (events->ev_los_clear) {
    event |= 1u << WSC_EV_LOS_CLEAR;
  }
  if (events->acc_sat) {
    event |= 1u << WSC_EV_ACC_SAT;
  }
  if (events->pilot.slip) {
    event |= 1u << WSC_EV_SLIP;
  }
  if (events->pilot.lock) {
    event |= 1u << WSC_EV_LOCK;
  }
  if (events->pilot.unlock) {
    event |= 1u << WSC_EV_UNLOCK;
  }
  if (events->pilot.wrong) {
    event |= 1u << WSC_EV_WRONG;
  }
  if (events->freq_sat) {
    event |= 1u << WSC_EV_FREQ_SAT;
  }
  if (events->fls_done) {
    event |= 1u << WSC_EV_FLS_DONE;
  }

  /* Singularity check and the duplicate report */
  singular     = sing_step(c, view, drive);
  if (singular || events->pilot.duplicate) {
    event |= 1u << WSC_EV_SINGULAR;
  }
  reinit_raise = !drive->clear && (singular || events->pilot.duplicate);

  /* Monitors and the skew engine, from the state held in the clock */
  snr_step(c, view, drive);
  monitor_idle = !c->tap_busy;
  tap_written  = tap_step(c, view, drive);
  skew_step(c, view, drive, applied, monitor_idle, tap_written, &centre_done, &shift_raise);

  /* Sequencer */
  dwell_next  = c->seq_dwell + (counts ? 1u : 0u);
  bounds_next = c->seq_boundaries + (drive->in_frame_start ? 1u : 0u);
  next_seq    = seq_next(c, view, drive, events, dwell_next, bounds_next);
  if (!drive->clear && !view->los && c->seq_state == WSC_SEQ_HUNT && next_seq != WSC_SEQ_TRACK &&
      next_seq != c->seq_state && events->op_ack != WSC_OP_REINIT) {
    c->seq_hunts++;
  }
  if (next_seq != c->seq_state) {
    event |= 1u << WSC_EV_SEQ;
    c->seq_dwell = 0u;
    if (next_seq == WSC_SEQ_IDLE || next_seq == WSC_SEQ_RESTART || next_seq == WSC_SEQ_TRACK) {
      c->seq_hunts = 0u;
    }
    if (next_seq == WSC_SEQ_RESUME) {
      c->seq_boundaries = 0u;
    }
  } else {
    c->seq_dwell = dwell_next;
    if (c->seq_state == WSC_SEQ_RESUME) {
      c->seq_boundaries = bounds_next;
    }
  }
  if (view->los) {
    c->seq_boundaries = 0u;
  }
  c->los_before = view->los;

  /* Register writes */
  if (write) {
    index = wsc_ctrl_shadow_index(addr, &active);
    if (addr == WSC_REG_CTRL) {
      c->ctrl = ((c->ctrl & ~mask) | (wdata & mask)) & 0xFu;
    } else if (addr == WSC_REG_COMMIT) {
      if (byte0) {
        request = (int)(wdata & 1u);
        cancel  = (int)((wdata >> 2) & 1u);
      }
      if (request) {
        c->commit_at_frame = (int)((wdata >> 1) & 1u);
        c->commit_target   = ((((c->commit_target << 16) & ~mask) | (wdata & mask)) >> 16) & 0xFFFFu;
      }
    } else if (addr == WSC_REG_COEF_CMD) {
      if (byte0) {
        load     = (int)(wdata & 1u);
        snapshot = (int)((wdata >> 1) & 1u);
      }
    } else if (addr == WSC_REG_FLS_CMD) {
      if (byte0) {
        fls_write = (int)(wdata & 1u);
      }
    } else if (addr == WSC_REG_EVENT) {
      c->event_flags &= ~(wdata & mask);
    } else if (addr == WSC_REG_EVENT_MASK) {
      c->event_mask = ((c->event_mask & ~mask) | (wdata & mask)) & WSC_EVENT_MASK_ALL;
    } else if (index >= 0 && !active) {
      c->shadow[index] = ((c->shadow[index] & ~mask) | (wdata & mask)) & shadow_mask[index];
    } else if (addr >= WSC_REG_COEF_STAGE && addr < WSC_REG_COEF_STAGE + WSC_COEF_WINDOW) {
      index = (int)((addr - WSC_REG_COEF_STAGE) / 4u);
      c->stage[index] = ((c->stage[index] & ~mask) | (wdata & mask)) & 0x0FFF0FFFu;
    }
  }

  /* Commit request */
  if (cancel) {
    c->commit_pending = 0;
  } else if (request) {
    c->commit_pending = 1;
  } else if (drive->commit_now) {
    c->commit_pending = 0;
  }

  /* Load requests. The moves to SEQ_INIT and SEQ_RESTART request a load like
   * a COEF_CMD.LOAD write and merge with one already pending. */
  {
    int enter_init    = next_seq == WSC_SEQ_INIT && c->seq_state != WSC_SEQ_INIT;
    int enter_restart = next_seq == WSC_SEQ_RESTART && c->seq_state != WSC_SEQ_RESTART;
    int staged        = (int)((c->ctrl >> 3) & 1u);

    if (load || enter_init || enter_restart) {
      /* The move to SEQ_RESTART makes the pending load an identity load; a
       * LOAD write or the move to SEQ_INIT makes it a staging load */
      c->load_identity = enter_restart && !staged && !load;
      c->load_pending  = 1;
    } else if (events->op_ack == WSC_OP_LOAD) {
      c->load_pending  = 0;
      c->load_identity = 0;
    }
  }
  if (snapshot) {
    for (i = 0; i < 4 * c->taps; i++) {
      int p = i / (2 * c->taps);
      int q = (i / c->taps) & 1;
      int t = i % c->taps;
      c->snap[i] = coef_word(view->bank[p][q][t]);
    }
    c->snap_epoch = view->bank_epoch & (WSC_EPOCH_MODULO - 1);
  }

  /* Re-initialization, shift and rotation requests. The centring shift is
   * known from the clock after the engine's last step while the
   * re-initialization stays pending. */
  c->centred = !drive->clear && !applied && (c->reinit_pending || reinit_raise) &&
               (c->centred || centre_done);
  if (centre_done) {
    c->centre_shift = c->skew_centre;
  }
  if (events->op_ack == WSC_OP_SHIFT) {
    c->last_shift[0]  = c->shift_value[0];
    c->last_shift[1]  = c->shift_value[1];
    c->shift_pending  = 0;
  }
  if (shift_raise) {
    c->shift_value[0] = c->skew_shift[0];
    c->shift_value[1] = c->skew_shift[1];
  }
  if (!drive->clear && applied) {
    c->shifted = events->op_ack == WSC_OP_SHIFT;
  }
  if (write && addr == WSC_REG_CNT_SHIFT) {
    c->shift_count = events->op_ack == WSC_OP_SHIFT ? 1u : 0u;
  } else if (events->op_ack == WSC_OP_SHIFT && c->shift_count != 0xFFFFFFFFu) {
    c->shift_count++;
  }
  if (events->op_ack == WSC_OP_REINIT) {
    c->reinit_pending = 0;
  }
  if (events->op_ack == WSC_OP_ROTATE) {
    c->rotate_pending = 0;
  }
  /* A rotation computed on another coefficient epoch is dropped */
  rot_raise = events->rot_req && !drive->clear;
  if (rot_raise && (events->rot_epoch & (WSC_EPOCH_MODULO - 1)) != (view->acc_epoch & (WSC_EPOCH_MODULO - 1))) {
    rot_raise        = 0;
    cancelled        = 1;
    c->fls_cancelled = 1;
  }
  if (applied) {
    if (c->reinit_pending || reinit_raise || c->shift_pending || shift_raise) {
      cancelled = 1;
    }
    if (c->rotate_pending || rot_raise) {
      cancelled        = 1;
      c->fls_cancelled = 1;
    }
    c->reinit_pending = 0;
    c->rotate_pending = 0;
    c->shift_pending  = 0;
  } else {
    if (reinit_raise) {
      c->reinit_pending = 1;
    }
    if (shift_raise) {
      c->shift_pending = 1;
    }
    if (rot_raise) {
      c->rotate_pending = 1;
      c->rotate_angle   = events->rot_angle & 1023;
    }
  }
  if (cancelled || events->op_cancel) {
    event |= 1u << WSC_EV_CANCEL;
  }

  /* False-lock search command and result */
  if (events->fls_done) {
    c->fls_best      = events->fls_best & 63;
    c->fls_rotated   = events->rot_req != 0;
    c->fls_cancelled = events->rot_req && (applied || !rot_raise);
  }
  c->fls_start = fls_write ||
                 (next_seq == WSC_SEQ_SEARCH && c->seq_state != WSC_SEQ_SEARCH) ||
                 (events->op_ack == WSC_OP_REINIT && c->seq_state == WSC_SEQ_SEARCH && !view->los &&
                  !drive->clear);

  /* Flags and counters */
  c->event_flags |= event;
  for (i = 0; i < WSC_EV_COUNT; i++) {
    int n = event_counter[i];
    if (n < 0) {
      continue;
    }
    if (write && addr == WSC_REG_CNT_RSAT + 4u * (uint32_t)n) {
      c->counters[n] = (event >> i) & 1u;
    } else if (((event >> i) & 1u) && c->counters[n] != 0xFFFFFFFFu) {
      c->counters[n]++;
    }
  }

  /* Hold flags of the commit, from the state held in this clock */
  if (drive->clear) {
    c->lock_hold = 0;
    c->loss_hold = 0;
  } else {
    int loss_set  = events->ev_los_set && view->pilot.lock;
    int confirmed = next_seq == WSC_SEQ_TRACK && c->seq_state != WSC_SEQ_TRACK;
    int waiting   = c->seq_state == WSC_SEQ_HUNT || c->seq_state == WSC_SEQ_TRACK ||
                    c->seq_state == WSC_SEQ_RESUME;
    /* A loss of lock in the loss hold passes it to the lock hold */
    if (events->pilot.lock || (c->loss_hold && !view->pilot.lock)) {
      c->lock_hold = 1;
    } else if (events->align.valid) {
      c->lock_hold = 0;
    }
    if (loss_set) {
      c->loss_hold = 1;
    } else if (!view->pilot.lock || confirmed || (events->align.valid && !view->los && !waiting)) {
      c->loss_hold = 0;
    }
  }

  /* Frame counter: the ordinary step, then the realignment */
  if (drive->clear) {
    c->frame_number   = 0u;
    c->frame_position = 0u;
    c->frame_aligned  = 0;
    c->frame_stale    = 0;
    c->frame_lane     = 0;
  } else {
    uint32_t blocks = (uint32_t)(WSC_FRAME_SYMBOLS / c->symbols);
    if (drive->in_accept) {
      c->frame_position++;
      if (c->frame_position >= blocks) {
        c->frame_position = 0u;
        c->frame_number   = (c->frame_number + 1u) & 0xFFFFu;
      }
    }
    if (c->frame_aligned && (events->pilot.unlock || events->ev_los_set)) {
      c->frame_stale = 1;
    }
    if (events->align.valid) {
      uint32_t pos   = c->frame_position + ((uint32_t)events->align.pos_delta & 0x1FFu);
      uint32_t carry = 0u;
      if (pos >= blocks) {
        pos -= blocks;
        carry = 1u;
      }
      c->frame_position = pos;
      c->frame_number   = (c->frame_number + ((uint32_t)events->align.num_delta & 0xFFFFu) + carry) &
                        0xFFFFu;
      c->frame_aligned  = 1;
      c->frame_stale    = 0;
      c->frame_lane     = events->align.lane;
    }
  }

  /* Soft reset clears the pending operations and the sequencer */
  if (drive->clear) {
    c->reinit_pending = 0;
    c->rotate_pending = 0;
    c->shift_pending  = 0;
    c->centred        = 0;
    c->shifted        = 0;
    seq_reset(c);
  }
  c->seq_state = drive->clear ? WSC_SEQ_IDLE : next_seq;
}

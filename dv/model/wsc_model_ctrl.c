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

/* Field masks of the shadowed registers, in address order */
static const uint32_t shadow_mask[WSC_SHADOW_REGS] = {
  0x00000003u, 0x00001F0Fu, 0x000FFFFFu, 0x00000007u,
  0x0000FFFFu, 0x0000FFFFu, 0xFFFFFFFFu, 0x0000FFFFu,
  0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x007FFFFFu,
  0x0001FFFFu, 0x0000FFFFu, 0xFFFFFFFFu, 0x00FFFFFFu
};

static uint32_t shadow_reset(int index, int symbols)
{
  switch (index) {
    case 0:  return 1u;
    case 1:  return 10u;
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
    default: return 0u;
  }
}

/* Whether a shadow value holds a field outside its legal range */
static int shadow_illegal(int index, uint32_t value)
{
  if (index == 0) {
    return (value & 3u) == 3u;
  }
  if (index == 1) {
    uint32_t mu = value & 15u;
    return mu < 2u || mu > 12u;
  }
  if (index == 3) {
    return (value & 7u) > 4u;
  }
  return 0;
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
}

/* =============================================================================
 * Configuration words
 * ============================================================================= */

void wsc_cfg_reset(wsc_cfg_t *cfg, int symbols)
{
  uint32_t w[WSC_SHADOW_REGS];
  int i;

  for (i = 0; i < WSC_SHADOW_REGS; i++) {
    w[i] = shadow_reset(i, symbols);
  }
  wsc_ctrl_decode(w, cfg);
}

void wsc_cfg_from_words(wsc_cfg_t *cfg, const int *words)
{
  int i;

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
  words[WSC_CFG_AGC_TARGET]    = cfg->agc_target;
  words[WSC_CFG_AGC_SHIFT]     = cfg->agc_shift;
  words[WSC_CFG_AGC_WINDOW]    = cfg->agc_window;
  words[WSC_CFG_LOS_THRESH]    = cfg->los_thresh;
  words[WSC_CFG_FAST_TWO]      = cfg->fast_two;
  words[WSC_CFG_GAP_LIMIT]     = cfg->gap_limit;
  words[WSC_CFG_LOS_DEBOUNCE]  = cfg->los_debounce;
  words[WSC_CFG_RESUME_BLOCKS] = cfg->resume_blocks;
  words[WSC_CFG_FREQ_WORD]     = cfg->freq_word;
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

void wsc_ctrl_reset(wsc_ctrl_t *ctrl)
{
  int i;

  ctrl->ctrl = 0x6u;
  for (i = 0; i < WSC_SHADOW_REGS; i++) {
    ctrl->shadow[i] = shadow_reset(i, ctrl->symbols);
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
  ctrl->frame_number    = 0u;
  ctrl->frame_position  = 0u;
  ctrl->seq_state       = WSC_SEQ_IDLE;
}

/* =============================================================================
 * Register access
 * ============================================================================= */

static int latency_of(int symbols)
{
  return WSC_INGRESS_LAT + WSC_BUTTERFLY_LAT + wsc_carrier_latency(symbols) + WSC_DEMAP_LAT;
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

static int load_pending_read(const wsc_ctrl_t *c)
{
  return c->load_pending;
}

int wsc_ctrl_read(const wsc_ctrl_t *c, const wsc_ctrl_view_t *view, uint32_t addr, uint32_t *data)
{
  uint32_t words = (uint32_t)(4 * c->taps);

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
  if (addr >= WSC_REG_FORMAT && addr <= WSC_REG_FREQ_WORD) {
    *data = c->shadow[(addr - WSC_REG_FORMAT) / 4u];
    return 0;
  }
  if (addr >= WSC_REG_FORMAT + WSC_ACTIVE_OFFSET && addr <= WSC_REG_FREQ_WORD + WSC_ACTIVE_OFFSET) {
    *data = c->active[(addr - WSC_REG_FORMAT - WSC_ACTIVE_OFFSET) / 4u];
    return 0;
  }
  if (addr >= WSC_REG_CNT_RSAT && addr <= WSC_REG_CNT_ACCSAT) {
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
      *data = (uint32_t)(view->fast_loss & 1) | ((uint32_t)(view->los & 1) << 1) |
              ((uint32_t)c->commit_pending << 2) | ((uint32_t)load_pending_read(c) << 3) |
              ((uint32_t)((c->active[1] & 15u) < 8u) << 4) |
              ((uint32_t)((WSC_STATUS_EPOCH_OF_BANK ? view->bank_epoch : view->acc_epoch) & 15) << 8) | ((uint32_t)(c->seq_state & 15) << 12) |
              ((c->active[0] & 3u) << 16);
      return 0;
    case WSC_REG_COMMIT:
      *data = (uint32_t)c->commit_pending | ((uint32_t)c->commit_at_frame << 1) |
              ((c->commit_target & 0xFFFFu) << 16);
      return 0;
    case WSC_REG_FRAME:
      *data = (c->frame_number & 0xFFFFu) | ((c->frame_position & 0x1FFu) << 16);
      return 0;
    case WSC_REG_COEF_CMD:
      *data = (uint32_t)load_pending_read(c) | ((uint32_t)(c->snap_epoch & 15) << 8);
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
    default:
      return 1;
  }
}

/* Whether a write is refused; reads the register map only */
static int write_error(const wsc_ctrl_t *c, uint32_t addr, uint32_t wdata, uint32_t pstrb)
{
  uint32_t words = (uint32_t)(4 * c->taps);
  uint32_t dummy;
  wsc_ctrl_view_t view;

  addr &= 0xFFFu;
  memset(&view, 0, sizeof(view));
  if (wsc_ctrl_read(c, &view, addr, &dummy)) {
    return 1;
  }

  /* Read-only registers */
  if (addr == WSC_REG_ID || addr == WSC_REG_BUILD || addr == WSC_REG_STATUS ||
      addr == WSC_REG_FRAME || addr == WSC_REG_AGC_GAIN) {
    return 1;
  }
  if (addr >= WSC_REG_FORMAT + WSC_ACTIVE_OFFSET && addr <= WSC_REG_FREQ_WORD + WSC_ACTIVE_OFFSET) {
    return 1;
  }
  if (addr >= WSC_REG_COEF_SNAP && addr < WSC_REG_COEF_SNAP + 4u * words) {
    return 1;
  }

  /* Legal ranges of the shadowed fields */
  if (addr >= WSC_REG_FORMAT && addr <= WSC_REG_FREQ_WORD) {
    int index      = (int)((addr - WSC_REG_FORMAT) / 4u);
    uint32_t mask  = strobe_mask(pstrb);
    uint32_t value = ((c->shadow[index] & ~mask) | (wdata & mask)) & shadow_mask[index];
    return shadow_illegal(index, value);
  }
  return 0;
}

/* =============================================================================
 * Clock
 * ============================================================================= */

void wsc_ctrl_drive(const wsc_ctrl_t *c, const wsc_ctrl_pins_t *pins,
                    const wsc_ctrl_view_t *view, wsc_ctrl_drive_t *drive)
{
  int access = pins->psel && pins->penable;
  int i;

  memset(drive, 0, sizeof(*drive));

  /* Input port and commit */
  drive->clear     = (int)(c->ctrl & 1u);
  drive->in_accept = pins->in_valid && !drive->clear;
  drive->in_frame_start = drive->in_accept && c->frame_position == 0u;
  drive->commit_now = drive->in_frame_start && c->commit_pending &&
                      (!c->commit_at_frame ||
                       ((c->frame_number - c->commit_target) & 0xFFFFu) < 0x8000u);
  drive->in_format = (int)((drive->commit_now ? c->shadow[0] : c->active[0]) & 3u);

  /* Configuration and requests */
  wsc_ctrl_decode(c->active, &drive->cfg);
  drive->cfg_commit = c->cfg_commit;
  drive->agc_en     = (int)((c->ctrl >> 2) & 1u);
  drive->adapt      = (int)((c->ctrl >> 1) & 1u) && c->seq_state == WSC_SEQ_BLIND;
  drive->op_load    = c->load_pending;
  for (i = 0; i < 4 * c->taps; i++) {
    int p = i / (2 * c->taps);
    int q = (i / c->taps) & 1;
    int t = i % c->taps;
    drive->stage[p][q][t].re = wsc_sign_extend(c->stage[i] & 0xFFFu, 12);
    drive->stage[p][q][t].im = wsc_sign_extend((c->stage[i] >> 16) & 0xFFFu, 12);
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

void wsc_ctrl_tick(wsc_ctrl_t *c, const wsc_ctrl_pins_t *pins, const wsc_ctrl_view_t *view,
                   const wsc_ctrl_drive_t *drive, const wsc_ctrl_events_t *events)
{
  static const int counter_of[WSC_EV_COUNT] = {0, 1, 2, 3, 4, 5, 6, -1, -1, 7, 8};
  int write       = pins->psel && pins->penable && pins->pwrite && !drive->pslverr;
  uint32_t addr   = pins->paddr & 0xFFFu;
  uint32_t wdata  = pins->pwdata;
  uint32_t mask   = strobe_mask(pins->pstrb);
  int byte0       = (int)(pins->pstrb & 1u);
  uint32_t event  = 0u;
  int request     = 0;
  int cancel      = 0;
  int load        = 0;
  int snapshot    = 0;
  int enter_init;
  int next_seq;
  int i;

  /* Commit at the end of the boundary block's port clock */
  if (drive->commit_now) {
    uint32_t old_mu = c->active[1] & 15u;
    uint32_t new_mu = c->shadow[1] & 15u;
    memcpy(c->active, c->shadow, sizeof(c->active));
    event |= 1u << WSC_EV_COMMIT;
    if (new_mu < 8u && (!WSC_GAIN_RANGE_ON_LEAVE || old_mu >= 8u)) {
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
  if (events->op_ack == WSC_OP_LOAD) {
    event |= 1u << WSC_EV_LOAD;
  }
  if (events->op_cancel) {
    event |= 1u << WSC_EV_CANCEL;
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

  /* Sequencer */
  next_seq = c->seq_state;
  if (drive->clear) {
    next_seq = WSC_SEQ_IDLE;
  } else if (!view->los) {
    if (c->seq_state == WSC_SEQ_IDLE) {
      next_seq = ((c->ctrl >> 3) & 1u) ? WSC_SEQ_INIT : WSC_SEQ_BLIND;
    } else if (c->seq_state == WSC_SEQ_INIT &&
               (events->op_ack == WSC_OP_LOAD || !c->load_pending)) {
      next_seq = WSC_SEQ_BLIND;
    }
  }
  enter_init = c->seq_state == WSC_SEQ_IDLE && next_seq == WSC_SEQ_INIT;
  if (next_seq != c->seq_state && (!drive->clear || WSC_SEQ_EVENT_ON_CLEAR)) {
    event |= 1u << WSC_EV_SEQ;
  }
  c->seq_state = next_seq;

  /* Register writes */
  if (write) {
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
    } else if (addr == WSC_REG_EVENT) {
      c->event_flags &= ~(wdata & mask);
    } else if (addr == WSC_REG_EVENT_MASK) {
      c->event_mask = ((c->event_mask & ~mask) | (wdata & mask)) & 0x7FFu;
    } else if (addr >= WSC_REG_FORMAT && addr <= WSC_REG_FREQ_WORD) {
      int index = (int)((addr - WSC_REG_FORMAT) / 4u);
      c->shadow[index] = ((c->shadow[index] & ~mask) | (wdata & mask)) & shadow_mask[index];
    } else if (addr >= WSC_REG_COEF_STAGE && addr < WSC_REG_COEF_STAGE + WSC_COEF_WINDOW) {
      int index = (int)((addr - WSC_REG_COEF_STAGE) / 4u);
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

  /* Load request and snapshot. The move to SEQ_INIT requests a load like a
   * COEF_CMD.LOAD write and merges with one already pending. */
  if (load || enter_init) {
    c->load_pending = 1;
  } else if (events->op_ack == WSC_OP_LOAD) {
    c->load_pending = 0;
  }
  if (snapshot) {
    for (i = 0; i < 4 * c->taps; i++) {
      int p = i / (2 * c->taps);
      int q = (i / c->taps) & 1;
      int t = i % c->taps;
      c->snap[i] = coef_word(view->bank[p][q][t]);
    }
    c->snap_epoch = view->bank_epoch & 15;
  }

  /* Flags and counters */
  c->event_flags |= event;
  for (i = 0; i < WSC_EV_COUNT; i++) {
    int n = counter_of[i];
    if (n < 0) {
      continue;
    }
    if (write && addr == WSC_REG_CNT_RSAT + 4u * (uint32_t)n) {
      c->counters[n] = (event >> i) & 1u;
    } else if (((event >> i) & 1u) && c->counters[n] != 0xFFFFFFFFu) {
      c->counters[n]++;
    }
  }

  /* Frame counter */
  if (drive->clear) {
    c->frame_number   = 0u;
    c->frame_position = 0u;
  } else if (drive->in_accept) {
    c->frame_position++;
    if (c->frame_position >= (uint32_t)(WSC_FRAME_SYMBOLS / c->symbols)) {
      c->frame_position = 0u;
      c->frame_number   = (c->frame_number + 1u) & 0xFFFFu;
    }
  }
}

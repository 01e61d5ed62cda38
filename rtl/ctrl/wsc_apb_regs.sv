// =============================================================================
// wsc_apb_regs.sv: APB decode, register file and shadow copies
// =============================================================================

`include "wsc_assert.svh"

module wsc_apb_regs
  import wsc_pkg::*;
#(
    parameter  int unsigned S              = SYMBOLS_PRODUCT,
    parameter  int unsigned T              = TAPS_PRODUCT,
    localparam int unsigned NUM_COUNTERS   = (32'(REG_CNT_ZSAT) - 32'(REG_CNT_RSAT)) / 4 + 1,
    localparam int unsigned WINDOW_INDEX_W = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // CTRL
    output logic soft_reset_o,
    output logic adapt_en_o,
    output logic agc_en_o,
    output logic init_staged_o,

    // Shadow and active configuration
    input  logic                     commit_apply_i,
    output format_e                  shadow_format_o,
    output logic                     shadow_gain_outside_o,
    output logic                     active_gain_outside_o,
    output cfg_t                     active_cfg_o,

    // FLS_CMD
    output logic                    fls_start_write_o,
    input  logic                    fls_busy_i,
    input  logic [FLS_OFFSET_W-1:0] fls_best_i,
    input  logic                    fls_rotated_i,
    input  logic                    fls_cancelled_i,

    // COMMIT
    output logic                   commit_request_o,
    output logic                   commit_cancel_o,
    output logic                   commit_at_frame_o,
    output logic [FRAME_NUM_W-1:0] commit_target_o,
    input  logic                   commit_pending_i,
    input  logic                   commit_at_frame_i,
    input  logic [FRAME_NUM_W-1:0] commit_target_i,

    // FRAME
    input logic [FRAME_NUM_W-1:0] frame_number_i,
    input logic [FRAME_POS_W-1:0] frame_position_i,

    // Coefficient command and windows
    output logic                      load_write_o,
    output logic                      snapshot_write_o,
    output logic                      stage_write_o,
    output logic [WINDOW_INDEX_W-1:0] coef_index_o,
    output logic [    APB_DATA_W-1:0] write_data_o,
    output logic [    APB_STRB_W-1:0] write_strobe_o,
    input  logic [    APB_DATA_W-1:0] stage_word_i,
    input  logic [    APB_DATA_W-1:0] snap_word_i,
    input  logic                      load_pending_i,
    input  logic [       EPOCH_W-1:0] snap_epoch_i,

    // Events and counters
    output logic                                 mask_write_o,
    output logic [     EVENT_W-1:0]              event_clear_o,
    output logic [NUM_COUNTERS-1:0]              counter_clear_o,
    output logic                                 shift_count_clear_o,
    input  logic [     EVENT_W-1:0]              event_flags_i,
    input  logic [     EVENT_W-1:0]              event_mask_i,
    input  logic [NUM_COUNTERS-1:0][COUNT_W-1:0] counters_i,

    // Status
    input logic                                 fast_loss_i,
    input logic                                 los_i,
    input seq_state_e                           seq_state_i,
    input err_mode_e                            err_mode_i,
    input logic                                 dpc_en_i,
    input logic                                 freq_fine_i,
    input logic                                 frame_stale_i,
    input logic                                 frame_hold_i,
    input logic                                 reinit_pending_i,
    input logic                                 rotate_pending_i,
    input logic                                 shift_pending_i,
    input logic signed [NUM_POL-1:0][SHIFT_W-1:0] last_shift_i,
    input logic       [COUNT_W-1:0]             shift_count_i,
    input logic       [EPOCH_W-1:0]             active_epoch_i,
    input logic       [NUM_POL-1:0][GAIN_W-1:0] agc_gain_i,
    input pilot_status_t                        pilot_status_i,
    input logic signed [PHASE_W-1:0]            freq_word_i,
    input logic                                 freq_sat_i,
    input logic       [APB_DATA_W-1:0]          snr_word_i,
    input logic       [APB_DATA_W-1:0]          pdl_word_i,
    input logic       [APB_DATA_W-1:0]          dgd_word_i
);

  // ===========================================================================
  // Register layout
  // ===========================================================================

  localparam int unsigned NUM_SHADOW = (32'(REG_FREQ_WORD) - 32'(REG_FORMAT)) / 4 + 1;
  localparam int unsigned NUM_SHADOW2 = (32'(REG_CMA_MOD_B) - 32'(REG_GAINS)) / 4 + 1;
  localparam int unsigned COEF_WORDS = NUM_POL * NUM_POL * T;
  localparam int unsigned LATENCY = slice_lat(S);

  localparam logic [APB_ADDR_W-1:0] REG_ACTIVE = REG_FORMAT + ACTIVE_OFFSET;
  localparam logic [APB_ADDR_W-1:0] REG_ACTIVE2 = REG_GAINS + ACTIVE_OFFSET;

  // Shadow word indices
  localparam int unsigned W_FORMAT = (32'(REG_FORMAT) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_ADAPT = (32'(REG_ADAPT) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_PATTERN = (32'(REG_PATTERN) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_BPS = (32'(REG_BPS) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_LLR_SCALE = (32'(REG_LLR_SCALE) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_RING_QPSK = (32'(REG_RING_QPSK) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_RING16_A = (32'(REG_RING16_A) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_RING16_B = (32'(REG_RING16_B) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_RING64_A = (32'(REG_RING64_A) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_RING64_B = (32'(REG_RING64_B) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_RING64_C = (32'(REG_RING64_C) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_AGC = (32'(REG_AGC) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_LOS = (32'(REG_LOS) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_GAP_LIMIT = (32'(REG_GAP_LIMIT) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_LOS_TIME = (32'(REG_LOS_TIME) - 32'(REG_FORMAT)) / 4;
  localparam int unsigned W_FREQ_WORD = (32'(REG_FREQ_WORD) - 32'(REG_FORMAT)) / 4;

  // Second shadow block
  localparam int unsigned W_GAINS = (32'(REG_GAINS) - 32'(REG_GAINS)) / 4;
  localparam int unsigned W_ACQ_CMA = (32'(REG_ACQ_CMA) - 32'(REG_GAINS)) / 4;
  localparam int unsigned W_ACQ_DPC = (32'(REG_ACQ_DPC) - 32'(REG_GAINS)) / 4;
  localparam int unsigned W_ACQ_HUNT = (32'(REG_ACQ_HUNT) - 32'(REG_GAINS)) / 4;
  localparam int unsigned W_FLS = (32'(REG_FLS) - 32'(REG_GAINS)) / 4;
  localparam int unsigned W_FREQ = (32'(REG_FREQ) - 32'(REG_GAINS)) / 4;
  localparam int unsigned W_PILOT = (32'(REG_PILOT) - 32'(REG_GAINS)) / 4;
  localparam int unsigned W_SING = (32'(REG_SING) - 32'(REG_GAINS)) / 4;
  localparam int unsigned W_MON = (32'(REG_MON) - 32'(REG_GAINS)) / 4;
  localparam int unsigned W_CMA_MOD_A = (32'(REG_CMA_MOD_A) - 32'(REG_GAINS)) / 4;
  localparam int unsigned W_CMA_MOD_B = (32'(REG_CMA_MOD_B) - 32'(REG_GAINS)) / 4;

  // CTRL fields
  localparam int unsigned CTRL_SOFT_RESET = 0;
  localparam int unsigned CTRL_ADAPT_EN = 1;
  localparam int unsigned CTRL_AGC_EN = 2;
  localparam int unsigned CTRL_INIT_STAGED = 3;
  localparam int unsigned CTRL_W = 4;
  localparam logic [CTRL_W-1:0] CTRL_RESET = 4'b0110;

  // STATUS fields
  localparam int unsigned STATUS_FAST_LOSS = 0;
  localparam int unsigned STATUS_LOS = 1;
  localparam int unsigned STATUS_COMMIT_PEND = 2;
  localparam int unsigned STATUS_LOAD_PEND = 3;
  localparam int unsigned STATUS_GAIN_RANGE = 4;
  localparam int unsigned STATUS_FRAME_LOCK = 5;
  localparam int unsigned STATUS_FRAME_STALE = 6;
  localparam int unsigned STATUS_REINIT_PEND = 7;
  localparam int unsigned STATUS_EPOCH = 8;
  localparam int unsigned STATUS_SEQ_STATE = 12;
  localparam int unsigned STATUS_FORMAT = 16;
  localparam int unsigned STATUS_ERR_MODE = 18;
  localparam int unsigned STATUS_DPC_EN = 20;
  localparam int unsigned STATUS_ROTATE_PEND = 21;
  localparam int unsigned STATUS_FREQ_FINE = 22;
  localparam int unsigned STATUS_SHIFT_PEND = 23;
  localparam int unsigned STATUS_FRAME_HOLD = 24;
  localparam int unsigned SKEW_SKEW = 0;
  localparam int unsigned SKEW_VALID = 6;
  localparam int unsigned SKEW_EPOCH = 8;
  localparam int unsigned SKEW_SHIFT_X = 16;
  localparam int unsigned SKEW_SHIFT_Y = 20;

  // FLS_CMD, PILOT_STATUS and FREQ_EST fields
  localparam int unsigned FLS_START = 0;
  localparam int unsigned FLS_BEST = 16;
  localparam int unsigned FLS_ROTATED = 24;
  localparam int unsigned FLS_CANCELLED = 25;
  localparam int unsigned PILOT_LOCK = 0;
  localparam int unsigned PILOT_NUMBER_VALID = 1;
  localparam int unsigned PILOT_SWAP = 2;
  localparam int unsigned PILOT_QUAD_X = 4;
  localparam int unsigned PILOT_QUAD_Y = 6;
  localparam int unsigned PILOT_POSITION = 8;
  localparam int unsigned PILOT_WRONG_DATA = 13;
  localparam int unsigned PILOT_PHASE_OK = 14;
  localparam int unsigned PILOT_FRAME_NUMBER = 16;
  localparam int unsigned FREQ_EST_SATURATED = 31;

  // Largest SNR window, in powers of two of blocks
  localparam int unsigned SNR_WINDOW_MAX = 12;

  // COMMIT, FRAME, COEF_CMD and AGC_GAIN fields
  localparam int unsigned COMMIT_REQUEST = 0;
  localparam int unsigned COMMIT_AT_FRAME = 1;
  localparam int unsigned COMMIT_CANCEL = 2;
  localparam int unsigned COMMIT_TARGET = 16;
  localparam int unsigned FRAME_NUMBER = 0;
  localparam int unsigned FRAME_POSITION = 16;
  localparam int unsigned COEF_CMD_LOAD = 0;
  localparam int unsigned COEF_CMD_SNAPSHOT = 1;
  localparam int unsigned COEF_CMD_SNAP_EPOCH = 8;
  localparam int unsigned AGC_GAIN_X = 0;
  localparam int unsigned AGC_GAIN_Y = 16;

  // Single registers, decoded one-hot
  localparam int unsigned NUM_SINGLE = 18;
  localparam int unsigned I_ID = 0;
  localparam int unsigned I_BUILD = 1;
  localparam int unsigned I_CTRL = 2;
  localparam int unsigned I_STATUS = 3;
  localparam int unsigned I_COMMIT = 4;
  localparam int unsigned I_FRAME = 5;
  localparam int unsigned I_COEF_CMD = 6;
  localparam int unsigned I_EVENT = 7;
  localparam int unsigned I_EVENT_MASK = 8;
  localparam int unsigned I_AGC_GAIN = 9;
  localparam int unsigned I_FLS_CMD = 10;
  localparam int unsigned I_PILOT_STAT = 11;
  localparam int unsigned I_FREQ_EST = 12;
  localparam int unsigned I_SNR = 13;
  localparam int unsigned I_PDL = 14;
  localparam int unsigned I_DGD = 15;
  localparam int unsigned I_SKEW = 16;
  localparam int unsigned I_CNT_SHIFT = 17;

  localparam logic [NUM_SINGLE-1:0][APB_ADDR_W-1:0] SINGLE_ADDR = {
    REG_CNT_SHIFT,
    REG_SKEW,
    REG_DGD,
    REG_PDL,
    REG_SNR,
    REG_FREQ_EST,
    REG_PILOT_STAT,
    REG_FLS_CMD,
    REG_AGC_GAIN,
    REG_EVENT_MASK,
    REG_EVENT,
    REG_COEF_CMD,
    REG_FRAME,
    REG_COMMIT,
    REG_STATUS,
    REG_CTRL,
    REG_BUILD,
    REG_ID
  };
  localparam logic [NUM_SINGLE-1:0] SINGLE_READ_ONLY = NUM_SINGLE'(
      (1 << I_ID) | (1 << I_BUILD) | (1 << I_STATUS) | (1 << I_FRAME) | (1 << I_AGC_GAIN)
    | (1 << I_PILOT_STAT) | (1 << I_FREQ_EST) | (1 << I_SNR) | (1 << I_PDL) | (1 << I_DGD)
    | (1 << I_SKEW));

  // PATTERN reset spreads the four slots evenly over the block
  localparam logic [3:0] SLOT_STEP_RESET = (S > NUM_SELECTED) ? 4'd1 : 4'd0;
  localparam logic [15:0] SLOT_RESET = {
    4'(3 * S / NUM_SELECTED), 4'(2 * S / NUM_SELECTED), 4'(S / NUM_SELECTED), 4'd0
  };

  // Acquisition durations scale with the block size
  localparam logic [15:0] BLOCKS_4096 = 16'(4096 / S);
  localparam logic [15:0] BLOCKS_1024 = 16'(1024 / S);
  localparam logic [15:0] BLOCKS_8192 = 16'(8192 / S);
  localparam logic [15:0] BLOCKS_16384 = 16'(16384 / S);

  typedef logic [NUM_SHADOW-1:0][APB_DATA_W-1:0] shadow_words_t;
  typedef logic [NUM_SHADOW2-1:0][APB_DATA_W-1:0] shadow2_words_t;
  typedef logic [NUM_SINGLE-1:0][APB_DATA_W-1:0] single_words_t;

  function automatic logic [APB_DATA_W-1:0] shadow_mask(int unsigned index);
    unique case (index)
      W_FORMAT:    return 32'h0000_0003;
      W_ADAPT:     return 32'h0000_1F0F;
      W_PATTERN:   return 32'h000F_FFFF;
      W_BPS:       return 32'h0000_0007;
      W_LLR_SCALE: return 32'h0000_FFFF;
      W_RING_QPSK: return 32'h0000_FFFF;
      W_RING16_A:  return 32'hFFFF_FFFF;
      W_RING16_B:  return 32'h0000_FFFF;
      W_RING64_A:  return 32'hFFFF_FFFF;
      W_RING64_B:  return 32'hFFFF_FFFF;
      W_RING64_C:  return 32'hFFFF_FFFF;
      W_AGC:       return 32'h007F_FFFF;
      W_LOS:       return 32'h0001_FFFF;
      W_GAP_LIMIT: return 32'h0000_FFFF;
      W_LOS_TIME:  return 32'hFFFF_FFFF;
      W_FREQ_WORD: return 32'h00FF_FFFF;
      default:     return '0;
    endcase
  endfunction

  function automatic logic [APB_DATA_W-1:0] shadow_reset(int unsigned index);
    unique case (index)
      W_FORMAT:    return 32'h0000_0001;
      W_ADAPT:     return 32'h0000_0A09;
      W_PATTERN:   return {12'h000, SLOT_STEP_RESET, SLOT_RESET};
      W_BPS:       return 32'h0000_0002;
      W_LLR_SCALE: return 32'h0000_2020;
      W_RING_QPSK: return 32'h0000_4000;
      W_RING16_A:  return 32'h4000_0CCD;
      W_RING16_B:  return 32'h0000_7333;
      W_RING64_A:  return 32'h134D_030C;
      W_RING64_B:  return 32'h5111_2DB7;
      W_RING64_C:  return 32'h9555_70C3;
      W_AGC:       return 32'h0030_0400;
      W_LOS:       return 32'h0001_0040;
      W_GAP_LIMIT: return 32'h0000_1000;
      W_LOS_TIME:  return 32'h0040_0100;
      W_FREQ_WORD: return 32'h0000_0000;
      default:     return '0;
    endcase
  endfunction

  function automatic logic [APB_DATA_W-1:0] shadow2_mask(int unsigned index);
    unique case (index)
      W_GAINS:    return 32'h0001_0F0F;
      W_ACQ_CMA:  return 32'hFFFF_FFFF;
      W_ACQ_DPC:  return 32'hFFFF_FFFF;
      W_ACQ_HUNT: return 32'h00FF_FFFF;
      W_FLS:      return 32'hFFFF_FFFF;
      W_FREQ:     return 32'h0000_FFF1;
      W_PILOT:    return 32'hFFFF_7777;
      W_SING:     return 32'h0000_1FFF;
      W_MON:       return 32'h0000_001F;
      W_CMA_MOD_A: return 32'hFFFF_FFFF;
      W_CMA_MOD_B: return 32'h0000_FFFF;
      default:    return '0;
    endcase
  endfunction

  function automatic logic [APB_DATA_W-1:0] shadow2_reset(int unsigned index);
    unique case (index)
      W_GAINS:    return 32'h0000_0608;
      W_ACQ_CMA:  return {BLOCKS_4096, BLOCKS_16384};
      W_ACQ_DPC:  return {BLOCKS_1024, BLOCKS_4096};
      W_ACQ_HUNT: return {8'h00, 4'd4, 4'd2, BLOCKS_8192};
      W_FLS:      return 32'h0100_0080;
      W_FREQ:     return 32'h0000_4641;
      W_PILOT:    return 32'h1610_2233;
      W_SING:     return 32'h0000_1420;
      W_MON:       return 32'h0000_0008;
      W_CMA_MOD_A: return {16'd21627, 16'd16384};
      W_CMA_MOD_B: return {16'd0, 16'd22626};
      default:    return '0;
    endcase
  endfunction

  function automatic shadow2_words_t shadow2_reset_words();
    shadow2_words_t words;
    for (int unsigned i = 0; i < NUM_SHADOW2; i++) begin
      words[i] = shadow2_reset(i);
    end
    return words;
  endfunction

  function automatic shadow_words_t shadow_reset_words();
    shadow_words_t words;
    for (int unsigned i = 0; i < NUM_SHADOW; i++) begin
      words[i] = shadow_reset(i);
    end
    return words;
  endfunction

  function automatic cfg_t unpack_cfg(shadow_words_t words, shadow2_words_t words2);
    cfg_t cfg;
    cfg = '0;
    cfg.format        = format_e'(words[W_FORMAT][1:0]);
    cfg.mu_cma        = words[W_ADAPT][3:0];
    cfg.leak          = words[W_ADAPT][12:8];
    cfg.slot          = words[W_PATTERN][15:0];
    cfg.slot_step     = words[W_PATTERN][19:16];
    cfg.bps_half      = words[W_BPS][2:0];
    cfg.llr_scale[0]  = words[W_LLR_SCALE][7:0];
    cfg.llr_scale[1]  = words[W_LLR_SCALE][15:8];
    cfg.ring_power[0] = words[W_RING_QPSK][15:0];
    cfg.ring_power[1] = words[W_RING16_A][15:0];
    cfg.ring_power[2] = words[W_RING16_A][31:16];
    cfg.ring_power[3] = words[W_RING16_B][15:0];
    cfg.ring_power[4] = words[W_RING64_A][15:0];
    cfg.ring_power[5] = words[W_RING64_A][31:16];
    cfg.ring_power[6] = words[W_RING64_B][15:0];
    cfg.ring_power[7] = words[W_RING64_B][31:16];
    cfg.ring_power[8] = words[W_RING64_C][15:0];
    cfg.ring_power[9] = words[W_RING64_C][31:16];
    cfg.agc_target    = words[W_AGC][15:0];
    cfg.agc_shift     = words[W_AGC][19:16];
    cfg.agc_window    = words[W_AGC][22:20];
    cfg.los_thresh    = words[W_LOS][15:0];
    cfg.fast_two      = words[W_LOS][16];
    cfg.gap_limit     = words[W_GAP_LIMIT][15:0];
    cfg.los_debounce  = words[W_LOS_TIME][15:0];
    cfg.resume_blocks = words[W_LOS_TIME][31:16];
    cfg.freq_word     = words[W_FREQ_WORD][23:0];

    cfg.mu_dd               = words2[W_GAINS][3:0];
    cfg.mu_dpc              = words2[W_GAINS][11:8];
    cfg.dpc_weight          = words2[W_GAINS][16];
    cfg.cma_blocks          = words2[W_ACQ_CMA][15:0];
    cfg.qam_blocks          = words2[W_ACQ_CMA][31:16];
    cfg.dpc_blocks          = words2[W_ACQ_DPC][15:0];
    cfg.settle_blocks       = words2[W_ACQ_DPC][31:16];
    cfg.hunt_blocks         = words2[W_ACQ_HUNT][15:0];
    cfg.retries             = words2[W_ACQ_HUNT][19:16];
    cfg.confirm_frames      = words2[W_ACQ_HUNT][23:20];
    cfg.fls_pairs           = words2[W_FLS][15:0];
    cfg.fls_margin          = words2[W_FLS][31:16];
    cfg.freq_auto           = words2[W_FREQ][0];
    cfg.freq_acq_shift      = words2[W_FREQ][7:4];
    cfg.freq_track_shift    = words2[W_FREQ][11:8];
    cfg.freq_window         = words2[W_FREQ][15:12];
    cfg.pilot_lock_frames   = words2[W_PILOT][2:0];
    cfg.pilot_unlock_frames = words2[W_PILOT][6:4];
    cfg.pilot_slip_pilots   = words2[W_PILOT][10:8];
    cfg.pilot_dup_frames    = words2[W_PILOT][14:12];
    cfg.pilot_err_thresh    = words2[W_PILOT][23:16];
    cfg.pilot_phase_thresh  = words2[W_PILOT][31:24];
    cfg.sing_fraction       = words2[W_SING][7:0];
    cfg.sing_checks         = words2[W_SING][11:8];
    cfg.sing_tap_sum        = words2[W_SING][12];
    cfg.snr_window          = words2[W_MON][3:0];
    cfg.llr_auto            = words2[W_MON][4];
    cfg.cma_modulus[FMT_QPSK]  = words2[W_CMA_MOD_A][15:0];
    cfg.cma_modulus[FMT_QAM16] = words2[W_CMA_MOD_A][31:16];
    cfg.cma_modulus[FMT_QAM64] = words2[W_CMA_MOD_B][15:0];
    return cfg;
  endfunction

  function automatic logic gain_outside(logic [MU_SHIFT_W-1:0] mu_cma,
                                        logic [MU_SHIFT_W-1:0] mu_dpc,
                                        logic [MU_SHIFT_W-1:0] mu_dd);
    return (32'(mu_cma) < CMA_MU_SHIFT_STABLE_MIN) || (32'(mu_dpc) < DPC_MU_SHIFT_STABLE_MIN)
        || (32'(mu_dd) < DD_MU_SHIFT_STABLE_MIN);
  endfunction

  function automatic logic [APB_DATA_W-1:0] merge_bytes(
      logic [APB_DATA_W-1:0] old_word, logic [APB_DATA_W-1:0] data, logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    merged = old_word;
    for (int unsigned b = 0; b < APB_STRB_W; b++) begin
      if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
    end
    return merged;
  endfunction

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic                      access;
  logic                      aligned;
  logic                      shadow_hit;
  logic                      active_hit;
  logic                      shadow2_hit;
  logic                      active2_hit;
  logic                      counter_hit;
  logic                      stage_hit;
  logic                      snap_hit;
  logic [               3:0] shadow_index;
  logic [               3:0] counter_index;
  logic [WINDOW_INDEX_W-1:0] window_index;
  logic [    NUM_SINGLE-1:0] single_hit;
  logic                      mapped;
  logic                      read_only;
  logic                      range_error;
  logic                      error;
  logic                      write_ok;
  logic                      write_access;
  logic [    APB_DATA_W-1:0] shadow_written;
  logic [    APB_DATA_W-1:0] shadow_merged;
  logic [    APB_DATA_W-1:0] shadow2_written;
  logic [    APB_DATA_W-1:0] shadow2_merged;

  assign access = psel_i & penable_i;
  assign aligned = (paddr_i[1:0] == 2'b00);
  assign shadow_index = paddr_i[5:2];
  assign counter_index = paddr_i[5:2];
  assign window_index = paddr_i[8:2];

  always_comb begin
    for (int unsigned i = 0; i < NUM_SINGLE; i++) begin
      single_hit[i] = (paddr_i == SINGLE_ADDR[i]);
    end
  end

  assign shadow_hit = (paddr_i[APB_ADDR_W-1:6] == REG_FORMAT[APB_ADDR_W-1:6]);
  assign active_hit = (paddr_i[APB_ADDR_W-1:6] == REG_ACTIVE[APB_ADDR_W-1:6]);
  assign shadow2_hit   = (paddr_i[APB_ADDR_W-1:6] == REG_GAINS[APB_ADDR_W-1:6])
                       && (32'(shadow_index) < NUM_SHADOW2);
  assign active2_hit   = (paddr_i[APB_ADDR_W-1:6] == REG_ACTIVE2[APB_ADDR_W-1:6])
                       && (32'(shadow_index) < NUM_SHADOW2);
  assign counter_hit   = (paddr_i[APB_ADDR_W-1:6] == REG_CNT_RSAT[APB_ADDR_W-1:6])
                       && (32'(counter_index) < NUM_COUNTERS);
  assign stage_hit     = (paddr_i[APB_ADDR_W-1:9] == REG_COEF_STAGE[APB_ADDR_W-1:9])
                       && (32'(window_index) < COEF_WORDS);
  assign snap_hit      = (paddr_i[APB_ADDR_W-1:9] == REG_COEF_SNAP[APB_ADDR_W-1:9])
                       && (32'(window_index) < COEF_WORDS);

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic          [CTRL_W-1:0] ctrl_d;
  logic          [CTRL_W-1:0] ctrl_q;
  shadow_words_t              shadow_d;
  shadow_words_t              shadow_q;
  shadow_words_t              active_d;
  shadow_words_t              active_q;
  shadow2_words_t             shadow2_d;
  shadow2_words_t             shadow2_q;
  shadow2_words_t             active2_d;
  shadow2_words_t             active2_q;
  logic           [      3:0] shadow2_index;

  // Indices past the block are not decoded, so any value reads a real word
  assign shadow2_index = (32'(shadow_index) < NUM_SHADOW2) ? shadow_index : '0;

  function automatic logic [APB_DATA_W-1:0] pick2(shadow2_words_t words, logic [3:0] index);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < NUM_SHADOW2; i++) begin
      word = word | ({APB_DATA_W{32'(index) == i}} & words[i]);
    end
    return word;
  endfunction

  assign shadow_written = merge_bytes(shadow_q[shadow_index], pwdata_i, pstrb_i);
  assign shadow_merged = shadow_written & shadow_mask(32'(shadow_index));
  assign shadow2_written = merge_bytes(pick2(shadow2_q, shadow2_index), pwdata_i, pstrb_i);
  assign shadow2_merged = shadow2_written & shadow2_mask(32'(shadow2_index));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q    <= CTRL_RESET;
      shadow_q  <= shadow_reset_words();
      active_q  <= shadow_reset_words();
      shadow2_q <= shadow2_reset_words();
      active2_q <= shadow2_reset_words();
    end else begin
      ctrl_q    <= ctrl_d;
      shadow_q  <= shadow_d;
      active_q  <= active_d;
      shadow2_q <= shadow2_d;
      active2_q <= active2_d;
    end
  end

  // ===========================================================================
  // Access checks
  // ===========================================================================

  // Word selects of the blocks
  logic [NUM_SHADOW-1:0]   shadow_select;
  logic [NUM_SHADOW-1:0]   active_select;
  logic [NUM_SHADOW2-1:0]  shadow2_select;
  logic [NUM_SHADOW2-1:0]  active2_select;
  logic [NUM_COUNTERS-1:0] counter_select;

  always_comb begin
    for (int unsigned i = 0; i < NUM_SHADOW; i++) begin
      shadow_select[i] = shadow_hit && (32'(shadow_index) == i);
      active_select[i] = active_hit && (32'(shadow_index) == i);
    end
    for (int unsigned i = 0; i < NUM_SHADOW2; i++) begin
      shadow2_select[i] = shadow2_hit && (32'(shadow_index) == i);
      active2_select[i] = active2_hit && (32'(shadow_index) == i);
    end
    for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
      counter_select[k] = counter_hit && (32'(counter_index) == k);
    end
  end

  assign mapped = (|single_hit) || shadow_hit || active_hit || shadow2_hit || active2_hit
               || counter_hit || stage_hit || snap_hit;
  assign read_only = (|(single_hit & SINGLE_READ_ONLY)) || active_hit || active2_hit || snap_hit;

  // Range checks
  function automatic logic shift_illegal(logic [MU_SHIFT_W-1:0] value);
    return (32'(value) < MU_SHIFT_MIN) || (32'(value) > MU_SHIFT_MAX);
  endfunction

  // A field in a byte without its strobe keeps its held value, which is
  // legal, so each check looks at the write data of strobed bytes only and
  // runs beside the decode rather than after the byte merge.
  logic format_illegal;
  logic adapt_illegal;
  logic bps_illegal;
  logic gains_illegal;
  logic hunt_illegal;
  logic window_illegal;

  assign format_illegal = pstrb_i[0] && (pwdata_i[1:0] == 2'd3);
  assign adapt_illegal = pstrb_i[0] && shift_illegal(pwdata_i[3:0]);
  assign bps_illegal = pstrb_i[0] && (32'(pwdata_i[2:0]) > BPS_HALF_MAX);
  assign gains_illegal = (pstrb_i[0] && shift_illegal(pwdata_i[3:0]))
                      || (pstrb_i[1] && shift_illegal(pwdata_i[11:8]));
  assign hunt_illegal = pstrb_i[2] && (pwdata_i[23:20] == 4'd0);
  assign window_illegal = pstrb_i[0] && (32'(pwdata_i[3:0]) > SNR_WINDOW_MAX);

  assign range_error = ((paddr_i == REG_FORMAT) && format_illegal)
                    || ((paddr_i == REG_ADAPT) && adapt_illegal)
                    || ((paddr_i == REG_BPS) && bps_illegal)
                    || ((paddr_i == REG_GAINS) && gains_illegal)
                    || ((paddr_i == REG_ACQ_HUNT) && hunt_illegal)
                    || ((paddr_i == REG_MON) && window_illegal);

  assign error     = !aligned || !mapped || (pwrite_i && (read_only || range_error));
  assign write_ok  = access && pwrite_i && !error;

  // The hit of a writable single register is an exact, aligned address with
  // no range check, so a write to it cannot fail and skips the error term
  assign write_access = access && pwrite_i;

  // ===========================================================================
  // Read words
  // ===========================================================================

  // Held fields change only by a write of this slave, which never falls in
  // the clock before an access phase, or by a commit, whose next value is
  // known here. Live fields may change at the end of any clock.
  function automatic single_words_t held_fields(
      logic [CTRL_W-1:0] ctrl, shadow_words_t active, shadow2_words_t active2);
    single_words_t words;
    words = '0;
    words[I_ID] = ID_VALUE;
    words[I_BUILD] = {VERSION, 8'(LATENCY), 8'(T), 8'(S)};
    words[I_CTRL][CTRL_W-1:0] = ctrl;
    words[I_STATUS][STATUS_GAIN_RANGE] = gain_outside(
        active[W_ADAPT][3:0], active2[W_GAINS][11:8], active2[W_GAINS][3:0]);
    words[I_STATUS][STATUS_FORMAT+:$bits(format_e)] = active[W_FORMAT][1:0];
    return words;
  endfunction

  single_words_t held_unit;
  single_words_t held_single_d;
  single_words_t held_single_q;
  single_words_t live_single;

  // Held fields of the other blocks of the unit
  always_comb begin
    held_unit = '0;
    held_unit[I_COMMIT][COMMIT_AT_FRAME] = commit_at_frame_i;
    held_unit[I_COMMIT][COMMIT_TARGET+:FRAME_NUM_W] = commit_target_i;
    held_unit[I_COEF_CMD][COEF_CMD_SNAP_EPOCH+:REG_EPOCH_W] = snap_epoch_i[REG_EPOCH_W-1:0];
    held_unit[I_EVENT_MASK][EVENT_W-1:0] = event_mask_i;
  end

  assign held_single_d = held_fields(ctrl_d, active_d, active2_d) | held_unit;
  assign held_single_q = held_fields(ctrl_q, active_q, active2_q) | held_unit;

  always_comb begin
    live_single = '0;

    live_single[I_STATUS][STATUS_FAST_LOSS] = fast_loss_i;
    live_single[I_STATUS][STATUS_LOS] = los_i;
    live_single[I_STATUS][STATUS_COMMIT_PEND] = commit_pending_i;
    live_single[I_STATUS][STATUS_LOAD_PEND] = load_pending_i;
    live_single[I_STATUS][STATUS_FRAME_LOCK] = pilot_status_i.lock;
    live_single[I_STATUS][STATUS_FRAME_STALE] = frame_stale_i;
    live_single[I_STATUS][STATUS_REINIT_PEND] = reinit_pending_i;
    live_single[I_STATUS][STATUS_ERR_MODE+:$bits(err_mode_e)] = err_mode_i;
    live_single[I_STATUS][STATUS_DPC_EN] = dpc_en_i;
    live_single[I_STATUS][STATUS_ROTATE_PEND] = rotate_pending_i;
    live_single[I_STATUS][STATUS_FREQ_FINE] = freq_fine_i;
    live_single[I_STATUS][STATUS_SHIFT_PEND] = shift_pending_i;
    live_single[I_STATUS][STATUS_FRAME_HOLD] = frame_hold_i;
    live_single[I_STATUS][STATUS_EPOCH+:REG_EPOCH_W] = active_epoch_i[REG_EPOCH_W-1:0];
    live_single[I_STATUS][STATUS_SEQ_STATE+:$bits(seq_state_e)] = seq_state_i;

    live_single[I_COMMIT][COMMIT_REQUEST] = commit_pending_i;

    live_single[I_FRAME][FRAME_NUMBER+:FRAME_NUM_W] = frame_number_i;
    live_single[I_FRAME][FRAME_POSITION+:FRAME_POS_W] = frame_position_i;

    live_single[I_COEF_CMD][COEF_CMD_LOAD] = load_pending_i;

    live_single[I_EVENT][EVENT_W-1:0] = event_flags_i;

    live_single[I_AGC_GAIN][AGC_GAIN_X+:GAIN_W] = agc_gain_i[0];
    live_single[I_AGC_GAIN][AGC_GAIN_Y+:GAIN_W] = agc_gain_i[1];

    live_single[I_FLS_CMD][FLS_START] = fls_busy_i;
    live_single[I_FLS_CMD][FLS_BEST+:FLS_OFFSET_W] = fls_best_i;
    live_single[I_FLS_CMD][FLS_ROTATED] = fls_rotated_i;
    live_single[I_FLS_CMD][FLS_CANCELLED] = fls_cancelled_i;

    live_single[I_PILOT_STAT][PILOT_LOCK] = pilot_status_i.lock;
    live_single[I_PILOT_STAT][PILOT_NUMBER_VALID] = pilot_status_i.number_valid;
    live_single[I_PILOT_STAT][PILOT_SWAP] = pilot_status_i.swap;
    live_single[I_PILOT_STAT][PILOT_QUAD_X+:2] = pilot_status_i.quadrant[0];
    live_single[I_PILOT_STAT][PILOT_QUAD_Y+:2] = pilot_status_i.quadrant[1];
    live_single[I_PILOT_STAT][PILOT_POSITION+:PILOT_POS_W] = pilot_status_i.position;
    live_single[I_PILOT_STAT][PILOT_WRONG_DATA] = pilot_status_i.wrong_data;
    live_single[I_PILOT_STAT][PILOT_PHASE_OK] = pilot_status_i.phase_ok;
    live_single[I_PILOT_STAT][PILOT_FRAME_NUMBER+:FRAME_NUM_W] = pilot_status_i.frame_num;

    live_single[I_FREQ_EST][PHASE_W-1:0] = freq_word_i;
    live_single[I_FREQ_EST][FREQ_EST_SATURATED] = freq_sat_i;

    live_single[I_SNR] = snr_word_i;
    live_single[I_PDL] = pdl_word_i;
    live_single[I_DGD] = dgd_word_i;

    live_single[I_SKEW][SKEW_SKEW+:SKEW_W] = pilot_status_i.skew;
    live_single[I_SKEW][SKEW_VALID] = pilot_status_i.skew_valid;
    live_single[I_SKEW][SKEW_EPOCH+:REG_EPOCH_W] = pilot_status_i.skew_epoch[REG_EPOCH_W-1:0];
    live_single[I_SKEW][SKEW_SHIFT_X+:SHIFT_W] = last_shift_i[0];
    live_single[I_SKEW][SKEW_SHIFT_Y+:SHIFT_W] = last_shift_i[1];

    live_single[I_CNT_SHIFT] = shift_count_i;
  end

  // Held words, in the order of their selects
  localparam int unsigned NUM_HELD = NUM_SINGLE + 2 * NUM_SHADOW + 2 * NUM_SHADOW2 + 2;
  localparam int unsigned NUM_LIVE = NUM_SINGLE + NUM_COUNTERS;

  logic [NUM_HELD-1:0]                 held_select;
  logic [NUM_HELD-1:0][APB_DATA_W-1:0] held_next;
  logic [NUM_HELD-1:0][APB_DATA_W-1:0] held_now;
  logic [NUM_LIVE-1:0]                 live_select;
  logic [NUM_LIVE-1:0][APB_DATA_W-1:0] live_now;

  assign held_select = {single_hit, shadow_select, active_select, shadow2_select, active2_select,
                        stage_hit, snap_hit};
  assign held_next = {held_single_d, shadow_d, active_d, shadow2_d, active2_d, stage_word_i,
                      snap_word_i};
  assign held_now = {held_single_q, shadow_q, active_q, shadow2_q, active2_q, stage_word_i,
                     snap_word_i};
  assign live_select = {single_hit, counter_select};
  assign live_now = {live_single, counters_i};

  function automatic logic [APB_DATA_W-1:0] held_pick(
      logic [NUM_HELD-1:0] select, logic [NUM_HELD-1:0][APB_DATA_W-1:0] words);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < NUM_HELD; i++) begin
      word = word | ({APB_DATA_W{select[i]}} & words[i]);
    end
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] live_pick(
      logic [NUM_LIVE-1:0] select, logic [NUM_LIVE-1:0][APB_DATA_W-1:0] words);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < NUM_LIVE; i++) begin
      word = word | ({APB_DATA_W{select[i]}} & words[i]);
    end
    return word;
  endfunction

  // ===========================================================================
  // Response, decoded a clock ahead
  // ===========================================================================

  // An access phase follows a setup phase, and in hard reset it is held by
  // pready_o low (rst_ni at the slice) and followed by another one. The
  // address, direction, write data and strobes hold until it ends, so the
  // response is decoded in the clock before it.
  logic next_access;
  logic next_read;

  assign next_access = psel_i && (!penable_i || !rst_ni);
  assign next_read   = next_access && !pwrite_i && aligned && mapped;

  // These registers have no reset because an access whose setup phase falls
  // in the last clock of hard reset completes in the first clock after it.
  // They are loaded in every clock, so rst_ni gates the response to zero
  // from its fall on.
  logic                  pslverr_q;
  logic [APB_DATA_W-1:0] fetch_q;
  logic [  NUM_LIVE-1:0] live_select_q;

  always_ff @(posedge clk_i) begin
    pslverr_q     <= next_access && error;
    fetch_q       <= next_read ? held_pick(held_select, held_next) : '0;
    live_select_q <= {NUM_LIVE{next_read}} & live_select;
  end

  // Fields of other units and live fields of this unit are read in the
  // access phase, because they may change at the end of the setup phase.
  assign pslverr_o = rst_ni && pslverr_q;
  assign prdata_o  = {APB_DATA_W{rst_ni}} & (fetch_q | live_pick(live_select_q, live_now));

  // ===========================================================================
  // Register writes
  // ===========================================================================

  always_comb begin
    ctrl_d    = ctrl_q;
    shadow_d  = shadow_q;
    active_d  = active_q;
    shadow2_d = shadow2_q;
    active2_d = active2_q;

    if (write_access && single_hit[I_CTRL] && pstrb_i[0]) begin
      ctrl_d = pwdata_i[CTRL_W-1:0];
    end

    // The commit copies the shadows as held in this clock, so a write in the
    // same clock waits for the next commit.
    if (commit_apply_i) begin
      active_d  = shadow_q;
      active2_d = shadow2_q;
    end
    if (write_ok && shadow_hit) begin
      shadow_d[shadow_index] = shadow_merged;
    end
    if (write_ok && shadow2_hit) begin
      shadow2_d[shadow2_index] = shadow2_merged;
    end
  end

  assign soft_reset_o    = ctrl_q[CTRL_SOFT_RESET];
  assign adapt_en_o      = ctrl_q[CTRL_ADAPT_EN];
  assign agc_en_o        = ctrl_q[CTRL_AGC_EN];
  assign init_staged_o   = ctrl_q[CTRL_INIT_STAGED];

  assign shadow_format_o = format_e'(shadow_q[W_FORMAT][1:0]);
  assign shadow_gain_outside_o = gain_outside(
      shadow_q[W_ADAPT][3:0], shadow2_q[W_GAINS][11:8], shadow2_q[W_GAINS][3:0]);
  assign active_gain_outside_o = gain_outside(
      active_cfg_o.mu_cma, active_cfg_o.mu_dpc, active_cfg_o.mu_dd);
  assign active_cfg_o    = unpack_cfg(active_q, active2_q);

  // ===========================================================================
  // Commands and write strobes to the other blocks
  // ===========================================================================

  logic commit_write;
  logic coef_cmd_write;

  assign commit_write = write_access && single_hit[I_COMMIT] && pstrb_i[0];
  assign commit_request_o = commit_write && pwdata_i[COMMIT_REQUEST];
  assign commit_cancel_o = commit_write && pwdata_i[COMMIT_CANCEL];
  assign commit_at_frame_o = pwdata_i[COMMIT_AT_FRAME];
  assign commit_target_o = {
    pstrb_i[3] ? pwdata_i[COMMIT_TARGET+8+:8] : commit_target_i[15:8],
    pstrb_i[2] ? pwdata_i[COMMIT_TARGET+:8] : commit_target_i[7:0]
  };

  assign coef_cmd_write = write_access && single_hit[I_COEF_CMD] && pstrb_i[0];
  assign load_write_o = coef_cmd_write && pwdata_i[COEF_CMD_LOAD];
  assign snapshot_write_o = coef_cmd_write && pwdata_i[COEF_CMD_SNAPSHOT];

  assign fls_start_write_o = write_access && single_hit[I_FLS_CMD] && pstrb_i[0]
                           && pwdata_i[FLS_START];

  assign stage_write_o = write_ok && stage_hit;
  assign coef_index_o = window_index;
  assign write_data_o = pwdata_i;
  assign write_strobe_o = pstrb_i;

  assign mask_write_o = write_access && single_hit[I_EVENT_MASK];
  assign shift_count_clear_o = write_access && single_hit[I_CNT_SHIFT];
  always_comb begin
    event_clear_o = '0;
    for (int unsigned b = 0; b < EVENT_W; b++) begin
      event_clear_o[b] = write_access && single_hit[I_EVENT] && pstrb_i[b/8] && pwdata_i[b];
    end
  end

  // Any write clears a counter, whatever its data and strobes
  always_comb begin
    for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
      counter_clear_o[k] = write_ok && counter_select[k];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(window_fits_check, COEF_WORDS <= 2 ** WINDOW_INDEX_W)
  `WSC_ASSERT_STATIC(build_fields_check, (S < 256) && (T < 256) && (LATENCY < 256))
  `WSC_ASSERT_STATIC(shadow_block_check, NUM_SHADOW == 16)
  `WSC_ASSERT_STATIC(shadow2_block_check, NUM_SHADOW2 <= 16)
  `WSC_ASSERT_STATIC(counter_block_check, NUM_COUNTERS == 16)

  `WSC_ASSERT_KNOWN(psel_known_a, psel_i, clk_i, rst_ni)
  `WSC_ASSERT(access_known_a, psel_i && penable_i |-> !$isunknown({pwrite_i, paddr_i}), clk_i,
              rst_ni)

  // APB4 phases: every access phase follows a setup phase or an access phase
  // held in hard reset, every setup phase is followed by an access phase, and
  // the request holds across both.
  `WSC_ASSERT(apb_access_after_setup_a,
              psel_i && penable_i |-> $past(psel_i && (!penable_i || !rst_ni)), clk_i, rst_ni)
  `WSC_ASSERT(apb_setup_to_access_a, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `WSC_ASSERT(apb_stable_a, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                            && (!pwrite_i || ($stable(pwdata_i) && $stable(pstrb_i))), clk_i,
              rst_ni)

  `WSC_ASSERT(pslverr_in_access_a, pslverr_o |-> access, clk_i, rst_ni)
  `WSC_ASSERT(read_data_in_read_a, (prdata_o != '0) |-> access && !pwrite_i, clk_i, rst_ni)

  // The response decoded ahead equals the one decoded in the access phase
  `WSC_ASSERT(error_ahead_a, pslverr_o == (access && error), clk_i, rst_ni)
  `WSC_ASSERT(read_ahead_a, prdata_o == ((access && !pwrite_i && aligned && mapped)
              ? (held_pick(held_select, held_now) | live_pick(live_select, live_now)) : '0),
              clk_i, rst_ni)

  // Range-checked fields never hold an illegal value
  `WSC_ASSERT(shadow_format_legal_a, shadow_q[W_FORMAT][1:0] != 2'd3, clk_i, rst_ni)
  `WSC_ASSERT(
      shadow_mu_legal_a,
      (32'(shadow_q[W_ADAPT][3:0]) >= MU_SHIFT_MIN) && (32'(shadow_q[W_ADAPT][3:0]) <= MU_SHIFT_MAX),
      clk_i, rst_ni)
  `WSC_ASSERT(shadow_half_legal_a, 32'(shadow_q[W_BPS][2:0]) <= BPS_HALF_MAX, clk_i, rst_ni)
  `WSC_ASSERT(shadow_gains_legal_a,
              (32'(shadow2_q[W_GAINS][3:0]) >= MU_SHIFT_MIN)
              && (32'(shadow2_q[W_GAINS][3:0]) <= MU_SHIFT_MAX)
              && (32'(shadow2_q[W_GAINS][11:8]) >= MU_SHIFT_MIN)
              && (32'(shadow2_q[W_GAINS][11:8]) <= MU_SHIFT_MAX), clk_i, rst_ni)
  `WSC_ASSERT(shadow_confirm_legal_a, shadow2_q[W_ACQ_HUNT][23:20] != 4'd0, clk_i, rst_ni)
  `WSC_ASSERT(shadow_window_legal_a, 32'(shadow2_q[W_MON][3:0]) <= SNR_WINDOW_MAX, clk_i, rst_ni)

endmodule

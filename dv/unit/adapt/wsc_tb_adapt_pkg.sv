// =============================================================================
// wsc_tb_adapt_pkg.sv: adaptation unit bench model, arithmetic and helpers
// =============================================================================

package wsc_tb_adapt_pkg;

  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;

  // ===========================================================================
  // Stage model
  // ===========================================================================

  localparam int unsigned CFG_WORDS     = 64;
  localparam int unsigned SAMPLE_STRIDE = 32;
  localparam int unsigned SYMBOL_STRIDE = 16;
  localparam int unsigned SAMPLE_WORDS  = 64;
  localparam int unsigned SYMBOL_WORDS  = 32;
  localparam int unsigned COEF_WORDS    = 44;
  localparam int unsigned ERR_WORDS     = NUM_POL * NUM_SELECTED;
  localparam int unsigned SHORT_WORDS   = BPS_PHASES * NUM_POL * NUM_SELECTED;

  import "DPI-C" function chandle wsc_dpi_grad_new(
    input int symbols,
    input int taps
  );
  import "DPI-C" function void wsc_dpi_grad_step(
    input  chandle stage,
    input  int     rst_n,
    input  int     clear,
    input  int     cfg        [CFG_WORDS],
    input  int     mu_dd,
    input  int     mu_dpc,
    input  int     cfg_commit,
    input  int     adapt,
    input  int     err_mode,
    input  int     dpc_en,
    input  int     freeze,
    input  int     r_valid,
    input  int     r_re       [SAMPLE_WORDS],
    input  int     r_im       [SAMPLE_WORDS],
    input  int     x_valid,
    input  int     e_valid,
    input  int     e_re       [ERR_WORDS],
    input  int     e_im       [ERR_WORDS],
    input  int     e_epoch,
    input  int     dd_valid,
    input  int     dd_re      [ERR_WORDS],
    input  int     dd_im      [ERR_WORDS],
    input  int     dd_epoch,
    input  int     dpc_valid,
    input  int     dpc_phase,
    input  int     dpc_epoch,
    input  int     op_load,
    input  int     stage_re   [COEF_WORDS],
    input  int     stage_im   [COEF_WORDS],
    input  int     op_reinit,
    input  int     centre_shift,
    input  int     op_shift,
    input  int     shift_0,
    input  int     shift_1,
    input  int     op_rotate,
    input  int     rot_angle,
    output int     sel_slot   [NUM_SELECTED],
    output int     op_ack,
    output int     op_cancel,
    output int     acc_sat,
    output int     coef_re    [COEF_WORDS],
    output int     coef_im    [COEF_WORDS],
    output int     coef_epoch,
    output int     coef_delay,
    output int     coef_load,
    output int     acc_epoch
  );

  import "DPI-C" function chandle wsc_dpi_blind_new(input int symbols);
  import "DPI-C" function void wsc_dpi_blind_step(
    input  chandle stage,
    input  int     rst_n,
    input  int     clear,
    input  int     cfg        [CFG_WORDS],
    input  int     dpc_weight,
    input  int     err_mode,
    input  int     dpc_en,
    input  int     x_valid,
    input  int     x_re       [SYMBOL_WORDS],
    input  int     x_im       [SYMBOL_WORDS],
    input  int     x_format,
    input  int     x_epoch,
    input  int     sel_slot   [NUM_SELECTED],
    output int     e_valid,
    output int     e_re       [ERR_WORDS],
    output int     e_im       [ERR_WORDS],
    output int     e_epoch,
    output int     pair_valid,
    output int     pair_angle,
    output int     pair_ring0,
    output int     pair_ring1,
    output int     pair_format,
    output int     pair_epoch,
    output int     dpc_valid,
    output int     dpc_phase,
    output int     dpc_epoch
  );

  import "DPI-C" function chandle wsc_dpi_fls_new();
  import "DPI-C" function void wsc_dpi_fls_step(
    input  chandle stage,
    input  int     rst_n,
    input  int     clear,
    input  int     format,
    input  int     fls_pairs,
    input  int     fls_margin,
    input  int     acc_epoch,
    input  int     hold,
    input  int     pair_valid,
    input  int     pair_angle,
    input  int     pair_ring0,
    input  int     pair_ring1,
    input  int     pair_format,
    input  int     pair_epoch,
    input  int     fls_start,
    output int     fls_busy,
    output int     fls_done,
    output int     fls_best,
    output int     fls_rotated,
    output int     rot_req_valid,
    output int     rot_req_angle,
    output int     rot_req_epoch
  );

  import "DPI-C" function chandle wsc_dpi_dd_new(input int symbols);
  import "DPI-C" function void wsc_dpi_dd_step(
    input  chandle stage,
    input  int     rst_n,
    input  int     clear,
    input  int     x_valid,
    input  int     x_re       [SYMBOL_WORDS],
    input  int     x_im       [SYMBOL_WORDS],
    input  int     x_format,
    input  int     x_epoch,
    input  int     sel_slot   [NUM_SELECTED],
    input  int     short_valid,
    input  int     short_phase,
    input  int     short_dec  [SHORT_WORDS],
    output int     dd_valid,
    output int     dd_re      [ERR_WORDS],
    output int     dd_im      [ERR_WORDS],
    output int     dd_epoch
  );

  // The carrier recovery stage gives the short estimate that drives the DD
  // error unit
  import "DPI-C" function chandle wsc_dpi_carrier_new(input int symbols);
  import "DPI-C" function void wsc_dpi_carrier_step(
    input  chandle stage,
    input  int     rst_n,
    input  int     clear,
    input  int     bps_half,
    input  int     x_valid,
    input  int     x_re       [SYMBOL_WORDS],
    input  int     x_im       [SYMBOL_WORDS],
    input  int     x_format,
    input  int     x_frame_start,
    input  int     x_epoch,
    input  int     sel_slot   [NUM_SELECTED],
    output int     z_valid,
    output int     z_re       [SYMBOL_WORDS],
    output int     z_im       [SYMBOL_WORDS],
    output int     z_format,
    output int     z_frame_start,
    output int     z_epoch,
    output int     phase,
    output int     short_valid,
    output int     short_phase,
    output int     short_dec  [SHORT_WORDS]
  );

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  // rnd(v, k) = floor((v + 2^(k-1)) / 2^k)
  function automatic longint rnd(longint v, int k);
    if (k <= 0) return v;
    return (v + (longint'(1) <<< (k - 1))) >>> k;
  endfunction

  // Symmetric clamp to [-(2^(n-1)-1), 2^(n-1)-1]
  function automatic longint sat(longint v, int n);
    longint top = (longint'(1) <<< (n - 1)) - 1;
    if (v > top) return top;
    if (v < -top) return -top;
    return v;
  endfunction

  function automatic bit clamps(longint v, int n);
    longint top = (longint'(1) <<< (n - 1)) - 1;
    return (v > top) || (v < -top);
  endfunction

  // Leakage source of tap t of a row of taps accumulators: the weight
  // C(taps-1, t) * (-1)^(t-c) times floor(P / 2^N), with P the sum of the
  // weights times the row and 2^N the power of two at or above
  // C(taps-1, c) * 2^(taps-1)
  function automatic longint leak_weight(int taps, int t);
    longint value = 1;
    for (int j = 0; j < t; j++) value = value * (taps - 1 - j) / (j + 1);
    return ((t - (taps - 1) / 2) % 2 != 0) ? -value : value;
  endfunction

  function automatic longint drain_of(longint row[], int taps, int t);
    longint proj = 0;
    longint peak = leak_weight(taps, (taps - 1) / 2);
    int shift = taps - 1;
    while ((longint'(1) <<< (shift - (taps - 1))) < peak) shift++;
    for (int k = 0; k < taps; k++) proj += leak_weight(taps, k) * row[k];
    return leak_weight(taps, t) * (proj >>> shift);
  endfunction

  // a / 2^l truncated toward zero, zero for l = 0
  function automatic longint leak_of(longint a, int l);
    longint step;
    if (l == 0) return 0;
    if (l >= 40) return 0;
    step = longint'(1) <<< l;
    return a / step;
  endfunction

  function automatic int ring_base(int format);
    case (format)
      0:       return RING_BASE_QPSK;
      1:       return RING_BASE_QAM16;
      default: return RING_BASE_QAM64;
    endcase
  endfunction

  function automatic int ring_count(int format);
    case (format)
      0:       return RINGS_QPSK;
      1:       return RINGS_QAM16;
      default: return RINGS_QAM64;
    endcase
  endfunction

  // Blind error of one symbol
  function automatic err_t blind_error(int format, cfg_t cfg, xsym_t x);
    longint power = longint'(x.re) * longint'(x.re) + longint'(x.im) * longint'(x.im);
    longint best = 0;
    longint best_mag = -1;
    longint delta;
    err_t   e;
    for (int h = 0; h < ring_count(format); h++) begin
      longint d = longint'(cfg.ring_power[ring_base(format) + h]) - power;
      longint mag = (d < 0) ? -d : d;
      if (best_mag < 0 || mag < best_mag) begin
        best = d;
        best_mag = mag;
      end
    end
    delta = sat(rnd(best, 4), DELTA_P_W);
    e.re = ERR_W'(sat(rnd(delta * longint'(x.re), DELTA_P_FRAC), ERR_W));
    e.im = ERR_W'(sat(rnd(delta * longint'(x.im), DELTA_P_FRAC), ERR_W));
    return e;
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // Active configuration after reset, from the register field table
  function automatic cfg_t cfg_reset(int unsigned symbols);
    cfg_t cfg;
    cfg = '0;
    cfg.format = FMT_QAM16;
    cfg.mu_cma = MU_SHIFT_W'(9);
    cfg.leak = '0;
    if (symbols == 4) begin
      cfg.slot = {4'd3, 4'd2, 4'd1, 4'd0};
      cfg.slot_step = 4'd0;
    end else begin
      cfg.slot = {4'hC, 4'h8, 4'h4, 4'h0};
      cfg.slot_step = 4'd1;
    end
    cfg.bps_half = BPS_HALF_W'(2);
    cfg.llr_scale = {8'd32, 8'd32};
    cfg.ring_power[0] = 16'd16384;
    cfg.ring_power[1] = 16'd3277;
    cfg.ring_power[2] = 16'd16384;
    cfg.ring_power[3] = 16'd29491;
    cfg.ring_power[4] = 16'd780;
    cfg.ring_power[5] = 16'd4941;
    cfg.ring_power[6] = 16'd11703;
    cfg.ring_power[7] = 16'd20753;
    cfg.ring_power[8] = 16'd28867;
    cfg.ring_power[9] = 16'd38229;
    cfg.agc_target = 16'd1024;
    cfg.agc_shift = 4'd0;
    cfg.agc_window = 3'd3;
    cfg.los_thresh = 16'd64;
    cfg.fast_two = 1'b1;
    cfg.gap_limit = 16'd4096;
    cfg.los_debounce = 16'd256;
    cfg.resume_blocks = 16'd64;
    cfg.freq_word = '0;
    cfg.mu_dd = MU_SHIFT_W'(8);
    cfg.mu_dpc = MU_SHIFT_W'(6);
    cfg.dpc_weight = 1'b0;
    cfg.fls_pairs = 16'd128;
    cfg.fls_margin = 16'd256;
    cfg.cma_modulus[FMT_QPSK] = 16'd16384;
    cfg.cma_modulus[FMT_QAM16] = 16'd21627;
    cfg.cma_modulus[FMT_QAM64] = 16'd22626;
    return cfg;
  endfunction

  // Flat words of the model (WSC_CFG_* layout)
  function automatic void cfg_to_words(cfg_t cfg, output int words[CFG_WORDS]);
    for (int i = 0; i < CFG_WORDS; i++) words[i] = 0;
    words[0] = int'(cfg.format);
    words[1] = int'(cfg.mu_cma);
    words[2] = int'(cfg.leak);
    for (int i = 0; i < NUM_SELECTED; i++) words[3+i] = int'(cfg.slot[i]);
    words[7] = int'(cfg.slot_step);
    words[8] = int'(cfg.bps_half);
    words[9] = int'(cfg.llr_scale[0]);
    words[10] = int'(cfg.llr_scale[1]);
    for (int h = 0; h < RINGS_TOTAL; h++) words[11+h] = int'(cfg.ring_power[h]);
    words[21] = int'(cfg.agc_target);
    words[22] = int'(cfg.agc_shift);
    words[23] = int'(cfg.agc_window);
    words[24] = int'(cfg.los_thresh);
    words[25] = int'(cfg.fast_two);
    words[26] = int'(cfg.gap_limit);
    words[27] = int'(cfg.los_debounce);
    words[28] = int'(cfg.resume_blocks);
    words[29] = int'(cfg.freq_word);
    words[32] = int'(cfg.mu_dd);
    words[33] = int'(cfg.mu_dpc);
    words[34] = int'(cfg.dpc_weight);
    words[42] = int'(cfg.fls_pairs);
    words[43] = int'(cfg.fls_margin);
    for (int f = 0; f < 3; f++) words[59+f] = int'(cfg.cma_modulus[f]);
  endfunction

endpackage

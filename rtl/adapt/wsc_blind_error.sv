// =============================================================================
// wsc_blind_error.sv: CMA, CMA-QAM and DPC errors of the selected symbols
// =============================================================================

`include "wsc_assert.svh"

module wsc_blind_error
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
  import wsc_dpc_pkg::*;
  import wsc_dpc_tables_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    // Only the ring powers and DPC_WEIGHT are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  err_mode_e                                        err_mode_i,
    input  logic                                             dpc_en_i,
    input  logic                                             x_valid_i,
    input  xsym_t       [     NUM_POL-1:0][           S-1:0] x_sym_i,
    input  xtag_t                                            x_tag_i,
    input  logic        [NUM_SELECTED-1:0][             3:0] sel_slot_i,
    // Errors, held at clock 7
    output logic                                             e_valid_o,
    output err_t        [     NUM_POL-1:0][NUM_SELECTED-1:0] e_o,
    output logic        [     EPOCH_W-1:0]                   e_epoch_o,
    // Selected pair 0 for the false-lock search, held at clock 7
    output logic                                             pair_valid_o,
    output pair_t                                            pair_o,
    output format_e                                          pair_format_o,
    output logic        [     EPOCH_W-1:0]                   pair_epoch_o,
    // Phase difference of the block, held at clock 9
    output logic                                             dpc_valid_o,
    output logic signed [   DPC_SUM_W-1:0]                   dpc_phase_o,
    output logic        [     EPOCH_W-1:0]                   dpc_epoch_o
);

  localparam int unsigned SLOT_W = $clog2(S);
  localparam logic signed [DELTA_RND_W-1:0] DELTA_MAX = DELTA_RND_W'((1 << (DELTA_P_W - 1)) - 1);
  localparam logic signed [DELTA_RND_W-1:0] DELTA_MIN = -DELTA_MAX;
  localparam logic signed [ERR_RND_W-1:0] ERR_MAX = ERR_RND_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [ERR_RND_W-1:0] ERR_MIN = -ERR_MAX;
  localparam logic [X_W-1:0] X_WRAP = {1'b1, (X_W - 1)'(0)};
  localparam logic [DELTA_P_W-1:0] DELTA_WRAP = {1'b1, (DELTA_P_W - 1)'(0)};
  localparam logic [ERR_W-1:0] ERR_WRAP = {1'b1, (ERR_W - 1)'(0)};
  localparam int unsigned WEIGHT_RND_W = DPC_POWER_PROD_W - DPC_WEIGHT_SHIFT + 1;
  localparam logic [DPC_WEIGHT_W-1:0] WEIGHT_MAX = '1;
  localparam logic [DPC_WEIGHT_W-1:0] WEIGHT_ONE = DPC_WEIGHT_W'(DPC_WEIGHT_ONE);
  localparam int unsigned TERM_SUM_W = DPC_TERM_W - DPC_WEIGHT_FRAC + 2;
  localparam int unsigned X_LOW_W = X_W / 2;
  localparam int unsigned DOT_PART_W = X_W + X_LOW_W + 2;

  typedef xsym_t [NUM_POL-1:0][NUM_SELECTED-1:0] pick_t;
  typedef logic [RING_MAX-1:0][RING_W-1:0] rings_t;
  typedef logic [NUM_POL-1:0][NUM_SELECTED-1:0][RING_IDX_W-1:0] classes_t;

  // Stage n is held at clock n after the butterfly output clock
  logic [BLIND_DPC_LAT:1] valid_q;
  logic [BLIND_DPC_LAT:1][EPOCH_W-1:0] epoch_q;
  logic [3:1][1:0][RING_MAX-1:0] ring_en_q;
  logic [4:1] cma_q;
  logic [BLIND_DPC_LAT:1] dpc_en_q;
  logic [6:1] weight_en_q;
  format_e format_q[BLIND_PAIR_LAT:1];
  format_e format_prev_q[BLIND_PAIR_LAT:1];
  logic [BLIND_PAIR_LAT:1][NUM_SELECTED-1:0] prev_q;

  // Ring set 0 is that of the block's format and set 1 that of the previous
  // format, which the selected symbols before the format lane use.
  pick_t pick;
  rings_t rings[2];
  logic [1:0][RING_MAX-1:0] ring_en;
  logic [RING_W-1:0] modulus[2];
  logic [NUM_SELECTED-1:0] prev;

  pick_t pick_1_q, pick_2_q, pick_3_q, pick_4_q, pick_5_q;
  rings_t rings_1_q[2], rings_2_q[2], rings_3_q[2], rings_4_q[2];
  logic [RING_W-1:0] modulus_1_q[2], modulus_2_q[2];

  logic [NUM_POL-1:0][NUM_SELECTED-1:0][SQUARE_W-1:0] square_re_q, square_im_q;

  logic signed [DIFF_W-1:0] diff_d[NUM_POL][NUM_SELECTED][RING_MAX];
  logic signed [DIFF_W-1:0] diff_q[NUM_POL][NUM_SELECTED][RING_MAX];
  logic [MAG_W-1:0] mag_d[NUM_POL][NUM_SELECTED][RING_MAX];
  logic [MAG_W-1:0] mag_q[NUM_POL][NUM_SELECTED][RING_MAX];
  logic signed [DIFF_W-1:0] cma_diff_d[NUM_POL][NUM_SELECTED];
  logic signed [DIFF_W-1:0] cma_diff_q[NUM_POL][NUM_SELECTED];

  logic signed [DELTA_P_W-1:0] cand_d[NUM_POL][NUM_SELECTED][RING_MAX];
  logic signed [DELTA_P_W-1:0] cand_q[NUM_POL][NUM_SELECTED][RING_MAX];
  logic signed [DELTA_P_W-1:0] cma_cand_d[NUM_POL][NUM_SELECTED];
  logic signed [DELTA_P_W-1:0] cma_cand_q[NUM_POL][NUM_SELECTED];
  logic [NUM_POL-1:0][NUM_SELECTED-1:0][RING_MAX-1:0] win_d, win_q;

  logic signed [ DELTA_P_W-1:0] delta_d  [NUM_POL][NUM_SELECTED];
  logic signed [ DELTA_P_W-1:0] delta_q  [NUM_POL][NUM_SELECTED];

  logic signed [ERR_PROD_W-1:0] prod_re_q[NUM_POL][NUM_SELECTED];
  logic signed [ERR_PROD_W-1:0] prod_im_q[NUM_POL][NUM_SELECTED];

  err_t [NUM_POL-1:0][NUM_SELECTED-1:0] err_d, err_q;

  classes_t class_d, class_5_q, class_6_q;
  logic [NUM_POL-1:0][NUM_SELECTED-1:0][RING_W-1:0] power_d, power_q;

  logic [NUM_SELECTED-1:0][DPC_ANGLE_W-1:0] angle;
  logic signed [DPC_DIFF_W-1:0] dphi[NUM_SELECTED];
  logic [DPC_POWER_PROD_W-1:0] power_prod_q[NUM_SELECTED];
  logic [DPC_WEIGHT_W-1:0] weight_d[NUM_SELECTED];
  logic [DPC_WEIGHT_W-1:0] weight_q[NUM_SELECTED];
  logic signed [DPC_TERM_W-1:0] term_q[NUM_SELECTED];
  logic signed [DPC_SUM_W-1:0] dpc_sum_d, dpc_sum_q;

  pair_t pair_q;

  // Dot products of X1*conj(X2) of every slot, in parts by the upper and
  // lower bits of X2, and the slot of each pair as one-hot copies, one for
  // each part
  logic signed [DOT_PART_W-1:0] slot_re_high_q[S];
  logic signed [DOT_PART_W-1:0] slot_re_low_q[S];
  logic signed [DOT_PART_W-1:0] slot_im_high_q[S];
  logic signed [DOT_PART_W-1:0] slot_im_low_q[S];
  (* keep *) logic [NUM_SELECTED-1:0][3:0][S-1:0] slot_hot_q;
  logic signed [CORDIC_DOT_W-1:0] dot_re[NUM_SELECTED];
  logic signed [CORDIC_DOT_W-1:0] dot_im[NUM_SELECTED];

  // ===========================================================================
  // Valid and epoch pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      epoch_q   <= '0;
      ring_en_q <= '0;
    end else begin
      valid_q   <= clear_i ? '0 : {valid_q[BLIND_DPC_LAT-1:1], x_valid_i};
      epoch_q   <= {epoch_q[BLIND_DPC_LAT-1:1], x_tag_i.epoch};
      ring_en_q <= {ring_en_q[2:1], ring_en};
    end
  end

  // Modes of the block, taken at its butterfly output clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cma_q       <= '0;
      dpc_en_q    <= '0;
      weight_en_q <= '0;
      prev_q      <= '0;
      for (int n = 1; n <= BLIND_PAIR_LAT; n++) begin
        format_q[n]      <= FMT_QPSK;
        format_prev_q[n] <= FMT_QPSK;
      end
    end else begin
      cma_q            <= {cma_q[3:1], err_mode_i == ERR_CMA};
      dpc_en_q         <= {dpc_en_q[BLIND_DPC_LAT-1:1], dpc_en_i};
      weight_en_q      <= {weight_en_q[5:1], cfg_i.dpc_weight};
      prev_q           <= {prev_q[BLIND_PAIR_LAT-1:1], prev};
      format_q[1]      <= x_tag_i.tag.format;
      format_prev_q[1] <= x_tag_i.tag.format_prev;
      for (int n = 2; n <= BLIND_PAIR_LAT; n++) begin
        format_q[n]      <= format_q[n-1];
        format_prev_q[n] <= format_prev_q[n-1];
      end
    end
  end

  format_e [NUM_SELECTED-1:0] select_format;

  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      select_format[i] = prev_q[5][i] ? format_prev_q[5] : format_q[5];
    end
  end

  // ===========================================================================
  // Clock 0: symbol and ring selection
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        pick[p][i] = x_sym_i[p][sel_slot_i[i][SLOT_W-1:0]];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      prev[i] = sel_slot_i[i][SLOT_W-1:0] < SLOT_W'(x_tag_i.tag.format_lane);
    end
  end

  // Ring h of the format in slot h, unused slots disabled
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      format_e format;
      format     = (s == 0) ? x_tag_i.tag.format : x_tag_i.tag.format_prev;
      rings[s]   = '0;
      ring_en[s] = '0;
      modulus[s] = cfg_i.cma_modulus[FMT_QPSK];
      unique case (format)
        FMT_QAM16: begin
          for (int h = 0; h < RINGS_QAM16; h++) begin
            rings[s][h]   = cfg_i.ring_power[RING_BASE_QAM16+h];
            ring_en[s][h] = 1'b1;
          end
          modulus[s] = cfg_i.cma_modulus[FMT_QAM16];
        end
        FMT_QAM64: begin
          for (int h = 0; h < RINGS_QAM64; h++) begin
            rings[s][h]   = cfg_i.ring_power[RING_BASE_QAM64+h];
            ring_en[s][h] = 1'b1;
          end
          modulus[s] = cfg_i.cma_modulus[FMT_QAM64];
        end
        default: begin
          rings[s][0]   = cfg_i.ring_power[RING_BASE_QPSK];
          ring_en[s][0] = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    pick_1_q    <= pick;
    rings_1_q   <= rings;
    modulus_1_q <= modulus;
  end

  // ===========================================================================
  // Clock 1: squares
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        square_re_q[p][i] <= SQUARE_W'(pick_1_q[p][i].re * pick_1_q[p][i].re);
        square_im_q[p][i] <= SQUARE_W'(pick_1_q[p][i].im * pick_1_q[p][i].im);
      end
    end
    pick_2_q    <= pick_1_q;
    rings_2_q   <= rings_1_q;
    modulus_2_q <= modulus_1_q;
  end

  // ===========================================================================
  // Clock 2: ring differences and their magnitudes
  // ===========================================================================

  // Both signs of the difference are formed in parallel, so the magnitude
  // costs one adder level.
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        logic signed [DIFF_W-1:0] square_re;
        logic signed [DIFF_W-1:0] square_im;
        square_re = DIFF_W'(square_re_q[p][i]);
        square_im = DIFF_W'(square_im_q[p][i]);
        for (int h = 0; h < RING_MAX; h++) begin
          logic signed [DIFF_W-1:0] ring;
          ring = DIFF_W'(rings_2_q[prev_q[2][i]][h]);
          diff_d[p][i][h] = ring - square_re - square_im;
          mag_d[p][i][h] = diff_d[p][i][h][DIFF_W-1] ? MAG_W'(square_re + square_im - ring) :
              MAG_W'(diff_d[p][i][h]);
        end
        cma_diff_d[p][i] = DIFF_W'(modulus_2_q[prev_q[2][i]]) - square_re - square_im;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    diff_q     <= diff_d;
    mag_q      <= mag_d;
    cma_diff_q <= cma_diff_d;
    pick_3_q   <= pick_2_q;
    rings_3_q  <= rings_2_q;
  end

  // ===========================================================================
  // Clock 3: nearest ring and rounded candidates
  // ===========================================================================

  function automatic logic signed [DELTA_P_W-1:0] round_delta(logic signed [DIFF_W-1:0] diff);
    logic signed [DELTA_RND_W-1:0] rounded;
    rounded = DELTA_RND_W'((DIFF_W + 1)'(diff) + (DIFF_W + 1)'(1 << (DELTA_RND_SHIFT - 1)) >>>
                           DELTA_RND_SHIFT);
    if (rounded > DELTA_MAX) begin
      return DELTA_MAX[DELTA_P_W-1:0];
    end
    if (rounded < DELTA_MIN) begin
      return DELTA_MIN[DELTA_P_W-1:0];
    end
    return rounded[DELTA_P_W-1:0];
  endfunction

  // Ring h wins when it is strictly nearer than every lower ring and no
  // farther than every higher ring, which gives the lowest ring on a tie.
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        for (int h = 0; h < RING_MAX; h++) begin
          logic win;
          logic [RING_MAX-1:0] enabled;
          enabled = ring_en_q[3][prev_q[3][i]];
          win = enabled[h];
          for (int j = 0; j < RING_MAX; j++) begin
            if (j < h && enabled[j] && mag_q[p][i][j] <= mag_q[p][i][h]) begin
              win = 1'b0;
            end
            if (j > h && enabled[j] && mag_q[p][i][j] < mag_q[p][i][h]) begin
              win = 1'b0;
            end
          end
          win_d[p][i][h]  = win;
          cand_d[p][i][h] = round_delta(diff_q[p][i][h]);
        end
        cma_cand_d[p][i] = round_delta(cma_diff_q[p][i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    win_q      <= win_d;
    cand_q     <= cand_d;
    cma_cand_q <= cma_cand_d;
    pick_4_q   <= pick_3_q;
    rings_4_q  <= rings_3_q;
  end

  // ===========================================================================
  // Clock 4: dP of the mode, ring classes and their powers
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        delta_d[p][i] = '0;
        class_d[p][i] = '0;
        power_d[p][i] = '0;
        for (int h = 0; h < RING_MAX; h++) begin
          delta_d[p][i] |= win_q[p][i][h] ? cand_q[p][i][h] : '0;
          class_d[p][i] |= win_q[p][i][h] ? RING_IDX_W'(h) : '0;
          power_d[p][i] |= win_q[p][i][h] ? rings_4_q[prev_q[4][i]][h] : '0;
        end
        if (cma_q[4]) begin
          delta_d[p][i] = cma_cand_q[p][i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    delta_q   <= delta_d;
    pick_5_q  <= pick_4_q;
    class_5_q <= class_d;
    power_q   <= power_d;
  end

  // ===========================================================================
  // Clock 5: dP * X
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        prod_re_q[p][i] <= delta_q[p][i] * pick_5_q[p][i].re;
        prod_im_q[p][i] <= delta_q[p][i] * pick_5_q[p][i].im;
      end
    end
  end

  // ===========================================================================
  // Clock 6: rounding and saturation of e
  // ===========================================================================

  function automatic logic signed [ERR_W-1:0] round_err(logic signed [ERR_PROD_W-1:0] product);
    logic signed [ERR_RND_W-1:0] rounded;
    rounded = ERR_RND_W'((ERR_PROD_W + 1)'(product) + (ERR_PROD_W + 1)'(1 << (ERR_SHIFT - 1)) >>>
                         ERR_SHIFT);
    if (rounded > ERR_MAX) begin
      return ERR_MAX[ERR_W-1:0];
    end
    if (rounded < ERR_MIN) begin
      return ERR_MIN[ERR_W-1:0];
    end
    return rounded[ERR_W-1:0];
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        err_d[p][i].re = round_err(prod_re_q[p][i]);
        err_d[p][i].im = round_err(prod_im_q[p][i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= err_d;
  end

  assign e_valid_o = valid_q[BLIND_LAT];
  assign e_o       = err_q;
  assign e_epoch_o = epoch_q[BLIND_LAT];

  // ===========================================================================
  // DPC: angle of each pair, clocks 0 to 5
  // ===========================================================================

  // The dot products are formed for every slot, ahead of the slot select,
  // because the select and a product do not fit one clock together. Each
  // is split at bit X_LOW_W of X2, and the parts are added after the select.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < S; s++) begin
      logic signed [X_W-X_LOW_W-1:0] re_high, im_high;
      logic signed [X_LOW_W:0] re_low, im_low;
      re_high = x_sym_i[1][s].re[X_W-1:X_LOW_W];
      im_high = x_sym_i[1][s].im[X_W-1:X_LOW_W];
      re_low  = {1'b0, x_sym_i[1][s].re[X_LOW_W-1:0]};
      im_low  = {1'b0, x_sym_i[1][s].im[X_LOW_W-1:0]};
      slot_re_high_q[s] <= x_sym_i[0][s].re * re_high + x_sym_i[0][s].im * im_high;
      slot_re_low_q[s]  <= x_sym_i[0][s].re * re_low + x_sym_i[0][s].im * im_low;
      slot_im_high_q[s] <= x_sym_i[0][s].im * re_high - x_sym_i[0][s].re * im_high;
      slot_im_low_q[s]  <= x_sym_i[0][s].im * re_low - x_sym_i[0][s].re * im_low;
    end
    for (int i = 0; i < NUM_SELECTED; i++) begin
      for (int c = 0; c < 4; c++) begin
        slot_hot_q[i][c] <= S'(1) << sel_slot_i[i][SLOT_W-1:0];
      end
    end
  end

  // Clock 1: dot products of the selected slots
  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      logic signed [DOT_PART_W-1:0] re_high, re_low, im_high, im_low;
      re_high = '0;
      re_low  = '0;
      im_high = '0;
      im_low  = '0;
      for (int s = 0; s < S; s++) begin
        re_high |= slot_hot_q[i][0][s] ? slot_re_high_q[s] : '0;
        re_low |= slot_hot_q[i][1][s] ? slot_re_low_q[s] : '0;
        im_high |= slot_hot_q[i][2][s] ? slot_im_high_q[s] : '0;
        im_low |= slot_hot_q[i][3][s] ? slot_im_low_q[s] : '0;
      end
      dot_re[i] = (CORDIC_DOT_W'(re_high) <<< X_LOW_W) + CORDIC_DOT_W'(re_low);
      dot_im[i] = (CORDIC_DOT_W'(im_high) <<< X_LOW_W) + CORDIC_DOT_W'(im_low);
    end
  end

  for (genvar i = 0; i < NUM_SELECTED; i++) begin : g_pair
    wsc_dpc_cordic u_cordic (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (x_valid_i),
        .dot_re_i(dot_re[i]),
        .dot_im_i(dot_im[i]),
        .angle_o (angle[i])
    );

    wsc_dpc_select u_select (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[5]),
        .format_i (select_format[i]),
        .class_1_i(class_5_q[0][i]),
        .class_2_i(class_5_q[1][i]),
        .angle_i  (angle[i][DPC_DIFF_W-1:0]),
        .diff_o   (dphi[i])
    );
  end

  // ===========================================================================
  // DPC: weights, clocks 5 and 6
  // ===========================================================================

  function automatic logic [DPC_WEIGHT_W-1:0] round_weight(logic [DPC_POWER_PROD_W-1:0] product);
    logic [WEIGHT_RND_W-1:0] rounded;
    rounded = WEIGHT_RND_W'(((DPC_POWER_PROD_W + 1)'(product) +
                             (DPC_POWER_PROD_W + 1)'(1 << (DPC_WEIGHT_SHIFT - 1))) >>
                            DPC_WEIGHT_SHIFT);
    if (rounded > WEIGHT_RND_W'(WEIGHT_MAX)) begin
      return WEIGHT_MAX;
    end
    return rounded[DPC_WEIGHT_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      power_prod_q[i] <= power_q[0][i] * power_q[1][i];
    end
    class_6_q <= class_5_q;
  end

  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      weight_d[i] = weight_en_q[6] ? round_weight(power_prod_q[i]) : WEIGHT_ONE;
    end
  end

  always_ff @(posedge clk_i) begin
    weight_q <= weight_d;
  end

  // ===========================================================================
  // DPC: weighted differences and their sum, clocks 7 and 8
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      term_q[i] <= dphi[i] * $signed({1'b0, weight_q[i]});
    end
  end

  // floor(term / 64) is a bit slice of the product
  always_comb begin
    logic signed [TERM_SUM_W-1:0] total;
    total = '0;
    for (int i = 0; i < NUM_SELECTED; i++) begin
      total += TERM_SUM_W'(term_q[i] >>> DPC_WEIGHT_FRAC);
    end
    dpc_sum_d = DPC_SUM_W'(total);
  end

  always_ff @(posedge clk_i) begin
    dpc_sum_q <= dpc_sum_d;
  end

  assign dpc_valid_o = valid_q[BLIND_DPC_LAT] && dpc_en_q[BLIND_DPC_LAT];
  assign dpc_phase_o = dpc_sum_q;
  assign dpc_epoch_o = epoch_q[BLIND_DPC_LAT];

  // ===========================================================================
  // Pair export, clock 6
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    pair_q.angle   <= angle[0];
    pair_q.ring[0] <= class_6_q[0][0];
    pair_q.ring[1] <= class_6_q[1][0];
  end

  assign pair_valid_o = valid_q[BLIND_PAIR_LAT];
  assign pair_o = pair_q;
  assign pair_format_o = prev_q[BLIND_PAIR_LAT][0] ? format_prev_q[BLIND_PAIR_LAT] :
                                                     format_q[BLIND_PAIR_LAT];
  assign pair_epoch_o = epoch_q[BLIND_PAIR_LAT];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_symbols_pow2, S >= NUM_SELECTED && S <= 16 && (1 << SLOT_W) == S)
  `WSC_ASSERT_STATIC(g_pair_lat, BLIND_PAIR_LAT == BLIND_LAT)
  `WSC_ASSERT_STATIC(g_sum_width, DPC_SUM_W >= TERM_SUM_W - 1)
  `WSC_ASSERT_STATIC(g_dot_parts, 2 * X_LOW_W == X_W && DOT_PART_W >= X_W + X_LOW_W + 2)

`ifndef SYNTHESIS
  logic [BLIND_DPC_LAT:1] clear_seen_q;
  logic [BLIND_DPC_LAT:1] x_valid_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_seen_q   <= '1;
      x_valid_seen_q <= '0;
    end else begin
      clear_seen_q   <= {clear_seen_q[BLIND_DPC_LAT-1:1], clear_i};
      x_valid_seen_q <= {x_valid_seen_q[BLIND_DPC_LAT-1:1], x_valid_i};
    end
  end

  // The sum of four weighted differences fits DPC_SUM_W without saturation
  localparam int signed DPC_BOUND = NUM_SELECTED * ((1 << (DPC_DIFF_W - 1)) *
                                    ((1 << DPC_WEIGHT_W) - 1) >> DPC_WEIGHT_FRAC);

  `WSC_ASSERT(a_e_valid_latency,
              (clear_seen_q[BLIND_LAT:1] == '0) |-> (e_valid_o == x_valid_seen_q[BLIND_LAT]),
              clk_i, rst_ni)
  `WSC_ASSERT(a_e_valid_origin, e_valid_o |-> x_valid_seen_q[BLIND_LAT], clk_i, rst_ni)
  `WSC_ASSERT(
      a_dpc_valid_latency,
      (clear_seen_q == '0 && dpc_en_q[BLIND_DPC_LAT]) |-> (dpc_valid_o == x_valid_seen_q[BLIND_DPC_LAT]),
      clk_i, rst_ni)
  `WSC_ASSERT(a_dpc_valid_origin, dpc_valid_o |-> x_valid_seen_q[BLIND_DPC_LAT], clk_i, rst_ni)
  `WSC_ASSERT(a_pair_with_errors, pair_valid_o == e_valid_o, clk_i, rst_ni)
  `WSC_ASSERT(a_dpc_no_wrap,
              dpc_valid_o |-> (int'(dpc_phase_o) <= DPC_BOUND && int'(dpc_phase_o) >= -DPC_BOUND),
              clk_i, rst_ni)
  `WSC_ASSERT(
      a_slot_in_range,
      x_valid_i |-> (int'(sel_slot_i[0]) < S && int'(sel_slot_i[1]) < S && int'(sel_slot_i[2]) < S && int'(sel_slot_i[3]) < S),
      clk_i, rst_ni)
  `WSC_ASSERT(a_format_legal,
              x_valid_i |-> (x_tag_i.tag.format inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}), clk_i,
              rst_ni)
  `WSC_ASSERT(a_format_prev_legal,
              x_valid_i |-> (x_tag_i.tag.format_prev inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}),
              clk_i, rst_ni)
  `WSC_ASSERT(a_err_mode_legal, x_valid_i |-> (err_mode_i inside {ERR_CMA, ERR_CMA_QAM, ERR_DD}),
              clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_e_valid_known, e_valid_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_pair_valid_known, pair_valid_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_dpc_valid_known, dpc_valid_o, clk_i, rst_ni)

  // Symmetric saturation of X, dP and e: the most negative code never appears
  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol_check
    for (genvar i = 0; i < NUM_SELECTED; i++) begin : g_sel_check
      `WSC_ASSERT(a_x_symmetric,
                  valid_q[1] |-> (pick_1_q[p][i].re != X_WRAP && pick_1_q[p][i].im != X_WRAP),
                  clk_i, rst_ni)
      `WSC_ASSERT(a_one_ring, valid_q[4] |-> $onehot(win_q[p][i]), clk_i, rst_ni)
      `WSC_ASSERT(a_delta_no_wrap, valid_q[5] |-> (delta_q[p][i] != DELTA_WRAP), clk_i, rst_ni)
      `WSC_ASSERT(a_err_no_wrap,
                  e_valid_o |-> (err_q[p][i].re != ERR_WRAP && err_q[p][i].im != ERR_WRAP), clk_i,
                  rst_ni)
    end
  end
  `WSC_COVER(cma_block_c, valid_q[4] && cma_q[4], clk_i, rst_ni)
  `WSC_COVER(dpc_weighted_c, valid_q[6] && dpc_en_q[6] && weight_en_q[6], clk_i, rst_ni)
  `WSC_COVER(dpc_extreme_c, dpc_valid_o && (dpc_phase_o > 6000 || dpc_phase_o < -6000), clk_i,
             rst_ni)
`endif

endmodule

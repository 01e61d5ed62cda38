// =============================================================================
// wsc_blind_error.sv: CMA, CMA-QAM and DPC errors of the selected symbols
// =============================================================================

`include "wsc_assert.svh"

module wsc_blind_error
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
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
    // Errors, held at clock 8
    output logic                                             e_valid_o,
    output err_t        [     NUM_POL-1:0][NUM_SELECTED-1:0] e_o,
    output logic        [     EPOCH_W-1:0]                   e_epoch_o,
    // Selected pair 0 for the false-lock search, held at clock 8
    output logic                                             pair_valid_o,
    output pair_t                                            pair_o,
    output format_e                                          pair_format_o,
    output logic        [     EPOCH_W-1:0]                   pair_epoch_o,
    // Phase difference of the block, held at clock 10
    output logic                                             dpc_valid_o,
    output logic signed [   DPC_SUM_W-1:0]                   dpc_phase_o,
    output logic        [     EPOCH_W-1:0]                   dpc_epoch_o
);

  localparam int unsigned SLOT_W = $clog2(S);
  localparam logic [X_W-1:0] X_WRAP = {1'b1, (X_W - 1)'(0)};
  localparam logic [DELTA_P_W-1:0] DELTA_WRAP = {1'b1, (DELTA_P_W - 1)'(0)};
  localparam logic [ERR_W-1:0] ERR_WRAP = {1'b1, (ERR_W - 1)'(0)};
  localparam int unsigned WEIGHT_RND_W = DPC_POWER_PROD_W - DPC_WEIGHT_SHIFT + 1;
  localparam logic [DPC_WEIGHT_W-1:0] WEIGHT_MAX = '1;
  localparam logic [DPC_WEIGHT_W-1:0] WEIGHT_ONE = DPC_WEIGHT_W'(DPC_WEIGHT_ONE);
  localparam int unsigned TERM_SUM_W = DPC_TERM_W - DPC_WEIGHT_FRAC + 2;
  // One width for every sum and product of the unit, which holds the
  // rounding of a product of two ring powers
  localparam int unsigned SUM_W = DPC_POWER_PROD_W + 2;
  localparam int unsigned SELECT_LOW_W = 13;
  localparam int unsigned PRODUCT_ROWS = 2 * X_W + 1;

  typedef wsc_carry_save#(SUM_W, PRODUCT_ROWS)::rows_t rows_t;
  typedef wsc_carry_save#(SUM_W, PRODUCT_ROWS)::save_t save_t;

  typedef xsym_t [NUM_POL-1:0][NUM_SELECTED-1:0] pick_t;
  typedef logic [RING_MAX-1:0][RING_W-1:0] rings_t;
  typedef logic [NUM_POL-1:0][NUM_SELECTED-1:0][RING_IDX_W-1:0] classes_t;

  // Stage n is held at clock n after the butterfly output clock
  logic [BLIND_DPC_LAT:1] valid_q;
  logic [BLIND_DPC_LAT:1][EPOCH_W-1:0] epoch_q;
  logic [4:1][1:0][RING_MAX-1:0] ring_en_q;
  logic [5:1] cma_q;
  logic [BLIND_DPC_LAT:1] dpc_en_q;
  logic [7:1] weight_en_q;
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

  pick_t pick_1_q, pick_2_q, pick_3_q, pick_4_q, pick_5_q, pick_6_q;
  rings_t rings_1_q[2], rings_2_q[2], rings_3_q[2], rings_4_q[2], rings_5_q[2];
  logic [RING_W-1:0] modulus_1_q[2], modulus_2_q[2];

  // Ring powers and modulus of each selected symbol's format
  rings_t ring_3_q[NUM_SELECTED];
  logic [RING_W-1:0] modulus_3_q[NUM_SELECTED];

  // Products are held as sum and carry, [0] and [1], and added in the
  // clock that reads them
  logic [NUM_POL-1:0][NUM_SELECTED-1:0][1:0][POWER_W-1:0] power_save_q;
  logic [NUM_POL-1:0][NUM_SELECTED-1:0][POWER_W-1:0] power_x_q;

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

  logic signed [DELTA_P_W-1:0] delta_d[NUM_POL][NUM_SELECTED];
  logic signed [DELTA_P_W-1:0] delta_q[NUM_POL][NUM_SELECTED];

  logic [1:0][ERR_PROD_W:0] prod_re_q[NUM_POL][NUM_SELECTED];
  logic [1:0][ERR_PROD_W:0] prod_im_q[NUM_POL][NUM_SELECTED];

  err_t [NUM_POL-1:0][NUM_SELECTED-1:0] err_d, err_q;

  classes_t class_d, class_6_q, class_7_q;
  logic [NUM_POL-1:0][NUM_SELECTED-1:0][RING_W-1:0] power_d, power_q;

  logic [NUM_SELECTED-1:0][DPC_ANGLE_W-1:0] angle;
  logic signed [DPC_DIFF_W-1:0] dphi[NUM_SELECTED];
  logic [1:0][DPC_POWER_PROD_W:0] power_prod_q[NUM_SELECTED];
  logic [DPC_WEIGHT_W-1:0] weight_d[NUM_SELECTED];
  logic [DPC_WEIGHT_W-1:0] weight_q[NUM_SELECTED];
  logic signed [DPC_TERM_W-1:0] term_q[NUM_SELECTED];
  logic signed [DPC_SUM_W-1:0] dpc_sum_d, dpc_sum_q;

  pair_t pair_q;
  format_e pair_format_q;
  logic dpc_valid_q;

  // Selected symbols for the products of X1*conj(X2), a copy for each part,
  // then the real and imaginary parts of each pair
  (* keep *) pick_t pair_1_q[2];
  logic [1:0][CORDIC_DOT_W-1:0] dot_re_q[NUM_SELECTED];
  logic [1:0][CORDIC_DOT_W-1:0] dot_im_q[NUM_SELECTED];
  logic signed [CORDIC_DOT_W-1:0] dot_re[NUM_SELECTED];
  logic signed [CORDIC_DOT_W-1:0] dot_im[NUM_SELECTED];

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  // Products are summed as rows in carry-save form and end in one
  // parallel-prefix carry chain, in the clock after the rows, because
  // synthesis ends a product or a sum in a ripple-carry adder that misses
  // the clock. The ring differences and their compares take carry-select
  // adders. Every call takes the one width SUM_W, which the formal tools'
  // reader needs.
  function automatic logic [SUM_W-1:0] add(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b);
    return wsc_adder#(SUM_W)::prefix_add(a, b);
  endfunction

  // The one of the negation enters as a carry into a bit below the operands
  function automatic logic [SUM_W-2:0] subtract(logic [SUM_W-2:0] a, logic [SUM_W-2:0] b);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = wsc_adder#(SUM_W, SELECT_LOW_W)::select_add({a, 1'b1}, {~b, 1'b1});
    return total[SUM_W-1:1];
  endfunction

  // a <= b is the sign of a - b - 1
  function automatic logic at_most(logic [MAG_W-1:0] a, logic [MAG_W-1:0] b);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = wsc_adder#(SUM_W, SELECT_LOW_W)::select_add(SUM_W'({1'b0, a}), SUM_W'({1'b1, ~b}));
    return total[MAG_W];
  endfunction

  // Rows of a*b from row first on, the other rows zero. The row of the top
  // bit of b weighs negative, or every other row does for a subtracted
  // product, and such a row enters as ~row + 1, with its one added by
  // product_ones.
  function automatic rows_t product_rows(logic signed [X_W-1:0] a, logic signed [X_W-1:0] b,
                                         logic negate, int unsigned first);
    rows_t rows;
    rows = '0;
    for (int j = 0; j < X_W; j++) begin
      logic [SUM_W-1:0] row;
      row = b[j] ? SUM_W'(a) << j : '0;
      if ((j == X_W - 1) != negate) begin
        row = ~row;
      end
      rows[first+j] = row;
    end
    return rows;
  endfunction

  function automatic logic [SUM_W-1:0] product_ones(logic negate);
    return negate ? SUM_W'(X_W - 1) : SUM_W'(1);
  endfunction

  function automatic save_t multiply(logic signed [X_W-1:0] a, logic signed [X_W-1:0] b);
    rows_t rows;
    rows      = product_rows(a, b, 1'b0, 0);
    rows[X_W] = product_ones(1'b0);
    return wsc_carry_save#(SUM_W, PRODUCT_ROWS)::tree(rows, X_W + 1);
  endfunction

  // a*b + c*d, or a*b - c*d
  function automatic save_t dot(logic signed [X_W-1:0] a, logic signed [X_W-1:0] b,
                                logic signed [X_W-1:0] c, logic signed [X_W-1:0] d,
                                logic difference);
    rows_t rows;
    rows = product_rows(a, b, 1'b0, 0) | product_rows(c, d, difference, X_W);
    rows[2*X_W] = product_ones(1'b0) + product_ones(difference);
    return wsc_carry_save#(SUM_W, PRODUCT_ROWS)::tree(rows, PRODUCT_ROWS);
  endfunction

  // Product of two unsigned ring powers
  function automatic save_t power_product(logic [RING_W-1:0] a, logic [RING_W-1:0] b);
    rows_t rows;
    rows = '0;
    for (int j = 0; j < RING_W; j++) begin
      rows[j] = b[j] ? SUM_W'(a) << j : '0;
    end
    return wsc_carry_save#(SUM_W, PRODUCT_ROWS)::tree(rows, RING_W);
  endfunction

  // A product held as sum and carry, rounded at bit shift with the half
  // added in, as the bits from shift up to width
  function automatic logic [SUM_W-1:0] round_save(logic [SUM_W-1:0] sum, logic [SUM_W-1:0] carry,
                                                  int unsigned shift);
    save_t biased;
    biased = wsc_carry_save#(SUM_W, PRODUCT_ROWS)::compress(sum, carry, SUM_W'(1) << (shift - 1));
    return add(biased.sum, biased.carry) >> shift;
  endfunction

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
      ring_en_q <= {ring_en_q[3:1], ring_en};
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
      cma_q            <= {cma_q[4:1], err_mode_i == ERR_CMA};
      dpc_en_q         <= {dpc_en_q[BLIND_DPC_LAT-1:1], dpc_en_i};
      weight_en_q      <= {weight_en_q[6:1], cfg_i.dpc_weight};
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
    pair_1_q    <= '{pick, pick};
    rings_1_q   <= rings;
    modulus_1_q <= modulus;
  end

  // ===========================================================================
  // Clock 1: sum of the squares
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        save_t square;
        square =
            dot(pick_1_q[p][i].re, pick_1_q[p][i].re, pick_1_q[p][i].im, pick_1_q[p][i].im, 1'b0);
        power_save_q[p][i] <= {POWER_W'(square.carry), POWER_W'(square.sum)};
      end
    end
    pick_2_q    <= pick_1_q;
    rings_2_q   <= rings_1_q;
    modulus_2_q <= modulus_1_q;
  end

  // ===========================================================================
  // Clock 2: power of the symbol, ring powers of its format
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        power_x_q[p][i] <=
            POWER_W'(add(SUM_W'(power_save_q[p][i][0]), SUM_W'(power_save_q[p][i][1])));
      end
    end
    pick_3_q  <= pick_2_q;
    rings_3_q <= rings_2_q;
  end

  // The format of each selected symbol picks its rings a clock ahead of
  // the differences
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      ring_3_q[i]    <= rings_2_q[prev_q[2][i]];
      modulus_3_q[i] <= modulus_2_q[prev_q[2][i]];
    end
  end

  // ===========================================================================
  // Clock 3: ring differences and their magnitudes
  // ===========================================================================

  // Both signs of the difference are formed in parallel, so the magnitude
  // costs one adder level.
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        logic [SUM_W-2:0] power;
        power = (SUM_W - 1)'(power_x_q[p][i]);
        for (int h = 0; h < RING_MAX; h++) begin
          logic [SUM_W-2:0] ring;
          ring = (SUM_W - 1)'(ring_3_q[i][h]);
          diff_d[p][i][h] = DIFF_W'(subtract(ring, power));
          mag_d[p][i][h] = diff_d[p][i][h][DIFF_W-1] ? MAG_W'(subtract(power, ring)) :
              MAG_W'(diff_d[p][i][h]);
        end
        cma_diff_d[p][i] = DIFF_W'(subtract((SUM_W - 1)'(modulus_3_q[i]), power));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    diff_q     <= diff_d;
    mag_q      <= mag_d;
    cma_diff_q <= cma_diff_d;
    pick_4_q   <= pick_3_q;
    rings_4_q  <= rings_3_q;
  end

  // ===========================================================================
  // Clock 4: nearest ring and rounded candidates
  // ===========================================================================

  function automatic logic signed [DELTA_P_W-1:0] round_delta(logic signed [DIFF_W-1:0] diff);
    logic signed [DELTA_RND_W-1:0] rounded;
    rounded = DELTA_RND_W'((DIFF_W + 1)'(diff) + (DIFF_W + 1)'(1 << (DELTA_RND_SHIFT - 1)) >>>
                           DELTA_RND_SHIFT);
    return wsc_saturate#(DELTA_RND_W, DELTA_P_W)::clip(rounded);
  endfunction

  // Ring h wins when it is strictly nearer than every lower ring and no
  // farther than every higher ring, which gives the lowest ring on a tie.
  // One compare serves each pair of rings.
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        logic [RING_MAX-1:0] enabled;
        logic [RING_MAX-1:0][RING_MAX-1:0] no_farther;
        enabled    = ring_en_q[4][prev_q[4][i]];
        no_farther = '0;
        for (int j = 0; j < RING_MAX; j++) begin
          for (int h = j + 1; h < RING_MAX; h++) begin
            no_farther[j][h] = at_most(mag_q[p][i][j], mag_q[p][i][h]);
          end
        end
        for (int h = 0; h < RING_MAX; h++) begin
          logic win;
          win = enabled[h];
          for (int j = 0; j < RING_MAX; j++) begin
            if (j < h && enabled[j] && no_farther[j][h]) begin
              win = 1'b0;
            end
            if (j > h && enabled[j] && !no_farther[h][j]) begin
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
    pick_5_q   <= pick_4_q;
    rings_5_q  <= rings_4_q;
  end

  // ===========================================================================
  // Clock 5: dP of the mode, ring classes and their powers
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
          power_d[p][i] |= win_q[p][i][h] ? rings_5_q[prev_q[5][i]][h] : '0;
        end
        if (cma_q[5]) begin
          delta_d[p][i] = cma_cand_q[p][i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    delta_q   <= delta_d;
    pick_6_q  <= pick_5_q;
    class_6_q <= class_d;
    power_q   <= power_d;
  end

  // ===========================================================================
  // Clock 6: dP * X
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        save_t product_re, product_im;
        product_re = multiply(pick_6_q[p][i].re, delta_q[p][i]);
        product_im = multiply(pick_6_q[p][i].im, delta_q[p][i]);
        prod_re_q[p][i] <= {(ERR_PROD_W + 1)'(product_re.carry), (ERR_PROD_W + 1)'(product_re.sum)};
        prod_im_q[p][i] <= {(ERR_PROD_W + 1)'(product_im.carry), (ERR_PROD_W + 1)'(product_im.sum)};
      end
    end
  end

  // ===========================================================================
  // Clock 7: rounding and saturation of e
  // ===========================================================================

  // The product of ERR_PROD_W bits is exact in the ERR_PROD_W + 1 bits of
  // sum and carry, which also hold its rounding
  function automatic logic signed [ERR_W-1:0] round_err(logic [1:0][ERR_PROD_W:0] product);
    logic signed [ERR_RND_W-1:0] rounded;
    rounded = ERR_RND_W'(round_save(SUM_W'(product[0]), SUM_W'(product[1]), ERR_SHIFT));
    return wsc_saturate#(ERR_RND_W, ERR_W)::clip(rounded);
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
  // DPC: angle of each pair, clocks 1 to 6
  // ===========================================================================

  // Clock 1: X1*conj(X2) of each pair, from the selected symbols of both
  // polarizations, added in clock 2
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      save_t re, im;
      re = dot(pair_1_q[0][0][i].re, pair_1_q[0][1][i].re, pair_1_q[0][0][i].im,
               pair_1_q[0][1][i].im, 1'b0);
      im = dot(pair_1_q[1][0][i].im, pair_1_q[1][1][i].re, pair_1_q[1][0][i].re,
               pair_1_q[1][1][i].im, 1'b1);
      dot_re_q[i] <= {CORDIC_DOT_W'(re.carry), CORDIC_DOT_W'(re.sum)};
      dot_im_q[i] <= {CORDIC_DOT_W'(im.carry), CORDIC_DOT_W'(im.sum)};
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      dot_re[i] = CORDIC_DOT_W'(add(SUM_W'(dot_re_q[i][0]), SUM_W'(dot_re_q[i][1])));
      dot_im[i] = CORDIC_DOT_W'(add(SUM_W'(dot_im_q[i][0]), SUM_W'(dot_im_q[i][1])));
    end
  end

  // The test phases are addressed by the classes of clock 5, a clock ahead
  // of their read
  for (genvar i = 0; i < NUM_SELECTED; i++) begin : g_pair
    wsc_dpc_cordic u_cordic (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_q[1]),
        .dot_re_i(dot_re[i]),
        .dot_im_i(dot_im[i]),
        .angle_o (angle[i])
    );

    wsc_dpc_select u_select (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[5]),
        .format_i (select_format[i]),
        .class_1_i(class_d[0][i]),
        .class_2_i(class_d[1][i]),
        .angle_i  (angle[i][DPC_DIFF_W-1:0]),
        .diff_o   (dphi[i])
    );
  end

  // ===========================================================================
  // DPC: weights, clocks 6 and 7
  // ===========================================================================

  // The product of two ring powers and its rounding fit the
  // DPC_POWER_PROD_W + 1 bits of sum and carry
  function automatic logic [DPC_WEIGHT_W-1:0] round_weight(logic [1:0][DPC_POWER_PROD_W:0] product);
    logic [WEIGHT_RND_W-1:0] rounded;
    rounded = WEIGHT_RND_W'(round_save(SUM_W'(product[0]), SUM_W'(product[1]), DPC_WEIGHT_SHIFT));
    if (rounded > WEIGHT_RND_W'(WEIGHT_MAX)) begin
      return WEIGHT_MAX;
    end
    return rounded[DPC_WEIGHT_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      save_t product;
      product = power_product(power_q[0][i], power_q[1][i]);
      power_prod_q[i] <= {
        (DPC_POWER_PROD_W + 1)'(product.carry), (DPC_POWER_PROD_W + 1)'(product.sum)
      };
    end
    class_7_q <= class_6_q;
  end

  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      weight_d[i] = weight_en_q[7] ? round_weight(power_prod_q[i]) : WEIGHT_ONE;
    end
  end

  always_ff @(posedge clk_i) begin
    weight_q <= weight_d;
  end

  // ===========================================================================
  // DPC: weighted differences and their sum, clocks 8 and 9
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

  // The valid leaves from a register of its own, loaded from the stage before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dpc_valid_q <= 1'b0;
    end else begin
      dpc_valid_q <= !clear_i && valid_q[BLIND_DPC_LAT-1] && dpc_en_q[BLIND_DPC_LAT-1];
    end
  end

  assign dpc_valid_o = dpc_valid_q;
  assign dpc_phase_o = dpc_sum_q;
  assign dpc_epoch_o = epoch_q[BLIND_DPC_LAT];

  // ===========================================================================
  // Pair export, clock 7
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    pair_q.angle   <= angle[0];
    pair_q.ring[0] <= class_7_q[0][0];
    pair_q.ring[1] <= class_7_q[1][0];
  end

  // Format of slot k_0, selected a clock ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_format_q <= FMT_QPSK;
    end else begin
      pair_format_q <= prev_q[BLIND_PAIR_LAT-1][0] ? format_prev_q[BLIND_PAIR_LAT-1] :
                                                     format_q[BLIND_PAIR_LAT-1];
    end
  end

  assign pair_valid_o = valid_q[BLIND_PAIR_LAT];
  assign pair_o = pair_q;
  assign pair_format_o = pair_format_q;
  assign pair_epoch_o = epoch_q[BLIND_PAIR_LAT];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_symbols_pow2, S >= NUM_SELECTED && S <= 16 && (1 << SLOT_W) == S)
  `WSC_ASSERT_STATIC(g_pair_lat, BLIND_PAIR_LAT == BLIND_LAT)
  `WSC_ASSERT_STATIC(g_sum_width, DPC_SUM_W >= TERM_SUM_W - 1)
  `WSC_ASSERT_STATIC(g_sum_fits,
                     DPC_POWER_PROD_W + 1 < SUM_W && ERR_PROD_W + 1 < SUM_W && DIFF_W < SUM_W - 1)
  `WSC_ASSERT_STATIC(g_product_operands, DELTA_P_W == X_W && 2 * RING_W <= SUM_W)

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
  `WSC_ASSERT(a_dpc_valid_ahead, dpc_valid_o == (valid_q[BLIND_DPC_LAT] && dpc_en_q[BLIND_DPC_LAT]),
              clk_i, rst_ni)
  `WSC_ASSERT(a_pair_format_ahead,
              pair_format_o == (prev_q[BLIND_PAIR_LAT][0] ? format_prev_q[BLIND_PAIR_LAT] :
                                                            format_q[BLIND_PAIR_LAT]), clk_i, rst_ni)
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
      `WSC_ASSERT(a_one_ring, valid_q[5] |-> $onehot(win_q[p][i]), clk_i, rst_ni)
      `WSC_ASSERT(a_delta_no_wrap, valid_q[6] |-> (delta_q[p][i] != DELTA_WRAP), clk_i, rst_ni)
      `WSC_ASSERT(a_err_no_wrap,
                  e_valid_o |-> (err_q[p][i].re != ERR_WRAP && err_q[p][i].im != ERR_WRAP), clk_i,
                  rst_ni)
    end
  end
  `WSC_COVER(cma_block_c, valid_q[5] && cma_q[5], clk_i, rst_ni)
  `WSC_COVER(dpc_weighted_c, valid_q[7] && dpc_en_q[7] && weight_en_q[7], clk_i, rst_ni)
  `WSC_COVER(dpc_extreme_c, dpc_valid_o && (dpc_phase_o > 6000 || dpc_phase_o < -6000), clk_i,
             rst_ni)
`endif

endmodule

// =============================================================================
// wsc_freq_fourth.sv: fourth-power differential sum of one block
// =============================================================================

`include "wsc_assert.svh"

module wsc_freq_fourth
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
#(
    parameter int unsigned S       = SYMBOLS_PRODUCT,
    parameter int unsigned BLOCK_W = 17
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    // Clock 0: butterfly output
    input  logic                             x_valid_i,
    input  xsym_t       [NUM_POL-1:0][S-1:0] x_sym_i,
    input  format_e                          format_i,
    input  format_e                          format_prev_i,
    input  logic        [ LANE_W-1:0]        format_lane_i,
    // Clock 18: sum of the pair terms of the block
    output logic                             block_valid_o,
    output logic signed [BLOCK_W-1:0]        block_re_o,
    output logic signed [BLOCK_W-1:0]        block_im_o
);

  localparam int unsigned SYMBOLS = NUM_POL * S;
  localparam int unsigned PAIRS = NUM_POL * (S - 1);
  localparam int unsigned LAT = 18;

  localparam int unsigned V_W = 8;
  localparam int unsigned V_SHIFT = 2;
  localparam int unsigned SQUARE_W = 2 * V_W;
  localparam int unsigned POWER_W = SQUARE_W;
  localparam int unsigned RING_SCALE_W = 8;
  localparam int unsigned SCALED_W = V_W + RING_SCALE_W;
  localparam int unsigned W_W = 9;
  localparam int unsigned W_SHIFT = 5;
  localparam int unsigned PAIR_SUM_W = 2 * W_W + 1;
  localparam int unsigned U_W = 12;
  localparam int unsigned MAG_W = U_W - 1;
  localparam int unsigned U1_SHIFT = 5;
  localparam int unsigned POWER_SHIFT = 7;
  localparam int unsigned PROD_SUM_W = 2 * U_W + 1;
  // Rows of two squares of u and the constant row, which also hold two
  // products of W
  localparam int unsigned DOT_ROWS = 2 * MAG_W + 1;

  // Clocks of the pair stages
  localparam int unsigned CLK_PAIR = 7;
  localparam int unsigned CLK_TERM = 15;

  // Adder tree: groups of four terms, three levels
  localparam int unsigned GROUP = 4;
  localparam int unsigned SUMS_1 = (PAIRS + GROUP - 1) / GROUP;
  localparam int unsigned SUMS_2 = (SUMS_1 + GROUP - 1) / GROUP;
  localparam int unsigned SUM_1_W = U_W + 2;
  localparam int unsigned SUM_2_W = BLOCK_W;

  // Ring intervals of P (unity 1024) and scales round(64/sqrt(p)). The inner
  // 16-QAM ring is scaled to half modulus, because its phase noise would
  // dominate the sum at full weight.
  localparam logic [POWER_W-1:0] QAM16_INNER_BELOW = 16'd614;
  localparam logic [POWER_W-1:0] QAM16_OUTER_FROM = 16'd1434;
  localparam logic [POWER_W-1:0] QAM64_OUTER_FROM = 16'd2097;
  localparam logic signed [RING_SCALE_W-1:0] SCALE_QPSK = 8'sd64;
  localparam logic signed [RING_SCALE_W-1:0] SCALE_QAM16_INNER = 8'sd72;
  localparam logic signed [RING_SCALE_W-1:0] SCALE_QAM16_OUTER = 8'sd48;
  localparam logic signed [RING_SCALE_W-1:0] SCALE_QAM64_OUTER = 8'sd42;

  typedef logic signed [V_W-1:0] v_t;
  typedef logic signed [W_W-1:0] w_t;
  typedef logic signed [U_W-1:0] u_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic signed [PROD_SUM_W-1:0] prod_sum_t;
  typedef logic [W_W-1:0][PROD_SUM_W-1:0] product_rows_t;
  typedef logic [MAG_W-1:0][PROD_SUM_W-1:0] square_rows_t;
  typedef wsc_carry_save#(PROD_SUM_W, DOT_ROWS)::rows_t dot_rows_t;
  typedef wsc_carry_save#(PROD_SUM_W, DOT_ROWS)::save_t dot_save_t;

  logic [LAT:1] valid_q;
  format_e [3:1] format_q;
  format_e [3:1] format_prev_q;
  logic [3:1][LANE_W-1:0] format_lane_q;

  v_t v_re_d[SYMBOLS], v_im_d[SYMBOLS];
  v_t v_re_q[4][SYMBOLS], v_im_q[4][SYMBOLS];
  logic signed [SQUARE_W-1:0] square_re_q[SYMBOLS], square_im_q[SYMBOLS];
  logic [POWER_W-1:0] power_q[SYMBOLS];
  logic [SYMBOLS-1:0] qualify_d;
  logic [6:4][SYMBOLS-1:0] qualify_q;
  logic signed [RING_SCALE_W-1:0] scale_d[SYMBOLS], scale_q[SYMBOLS];
  logic signed [SCALED_W-1:0] scaled_re_q[SYMBOLS], scaled_im_q[SYMBOLS];
  w_t w_re_d[SYMBOLS], w_im_d[SYMBOLS], w_re_q[SYMBOLS], w_im_q[SYMBOLS];

  logic [PAIRS-1:0] pair_ok_d;
  logic [CLK_TERM-1:CLK_PAIR][PAIRS-1:0] pair_ok_q;
  dot_save_t u_re_d[PAIRS], u_im_d[PAIRS], u_re_save_q[PAIRS], u_im_save_q[PAIRS];
  logic signed [PAIR_SUM_W-1:0] u_re_q[PAIRS], u_im_q[PAIRS];
  mag_t u1_re_mag_d[PAIRS], u1_im_mag_d[PAIRS], u1_re_mag_q[PAIRS], u1_im_mag_q[PAIRS];
  u_t u1_folded_d[PAIRS], u1_folded_q[PAIRS];
  dot_save_t u2_re_save_d[PAIRS], u2_im_save_d[PAIRS];
  dot_save_t u2_re_save_q[PAIRS], u2_im_save_q[PAIRS];
  prod_sum_t u1_sq_re_q[PAIRS], u1_sq_im_q[PAIRS];
  mag_t u2_re_mag_d[PAIRS], u2_im_mag_d[PAIRS], u2_re_mag_q[PAIRS], u2_im_mag_q[PAIRS];
  u_t u2_folded_d[PAIRS], u2_folded_q[PAIRS];
  dot_save_t u4_re_save_d[PAIRS], u4_im_save_d[PAIRS];
  dot_save_t u4_re_save_q[PAIRS], u4_im_save_q[PAIRS];
  prod_sum_t u2_sq_re_q[PAIRS], u2_sq_im_q[PAIRS];
  u_t term_re_d[PAIRS], term_im_d[PAIRS], term_re_q[PAIRS], term_im_q[PAIRS];

  logic signed [SUM_1_W-1:0] sum_1_re_d[SUMS_1], sum_1_im_d[SUMS_1];
  logic signed [SUM_1_W-1:0] sum_1_re_q[SUMS_1], sum_1_im_q[SUMS_1];
  logic signed [SUM_2_W-1:0] sum_2_re_d[SUMS_2], sum_2_im_d[SUMS_2];
  logic signed [SUM_2_W-1:0] sum_2_re_q[SUMS_2], sum_2_im_q[SUMS_2];
  logic signed [BLOCK_W-1:0] block_re_d, block_im_d, block_re_q, block_im_q;

  // ===========================================================================
  // Rounding helpers
  // ===========================================================================

  function automatic v_t reduce(logic signed [X_W-1:0] x);
    logic signed [X_W-V_SHIFT:0] rounded;
    rounded = (X_W - V_SHIFT + 1)'(((X_W + 1)'(x) + (X_W + 1)'(1 << (V_SHIFT - 1))) >>> V_SHIFT);
    if (rounded > (X_W - V_SHIFT + 1)'((1 << (V_W - 1)) - 1)) begin
      return v_t'((1 << (V_W - 1)) - 1);
    end
    if (rounded < -(X_W - V_SHIFT + 1)'((1 << (V_W - 1)) - 1)) begin
      return -v_t'((1 << (V_W - 1)) - 1);
    end
    return rounded[V_W-1:0];
  endfunction

  function automatic w_t round_w(logic signed [SCALED_W-1:0] value);
    logic signed [SCALED_W-W_SHIFT:0] rounded;
    rounded = (SCALED_W - W_SHIFT + 1)'(((SCALED_W + 1)'(value) +
                                         (SCALED_W + 1)'(1 << (W_SHIFT - 1))) >>> W_SHIFT);
    if (rounded > (SCALED_W - W_SHIFT + 1)'((1 << (W_W - 1)) - 1)) begin
      return w_t'((1 << (W_W - 1)) - 1);
    end
    if (rounded < -(SCALED_W - W_SHIFT + 1)'((1 << (W_W - 1)) - 1)) begin
      return -w_t'((1 << (W_W - 1)) - 1);
    end
    return rounded[W_W-1:0];
  endfunction

  // sat(value >>> shift, U_W) of a sum that already holds its rounding bias
  function automatic u_t saturate_u(prod_sum_t biased, int unsigned shift);
    prod_sum_t rounded;
    rounded = biased >>> shift;
    if (rounded > prod_sum_t'((1 << (U_W - 1)) - 1)) begin
      return u_t'((1 << (U_W - 1)) - 1);
    end
    if (rounded < -prod_sum_t'((1 << (U_W - 1)) - 1)) begin
      return -u_t'((1 << (U_W - 1)) - 1);
    end
    return rounded[U_W-1:0];
  endfunction

  // |re|, |im| and sgn(re)*im of a saturated u, which the squaring takes
  // in place of u because the square of a magnitude needs half the rows
  function automatic void split_u(u_t re, u_t im, output mag_t re_mag, output mag_t im_mag,
                                  output u_t im_folded);
    re_mag = re < 0 ? MAG_W'(-re) : MAG_W'(re);
    im_mag = im < 0 ? MAG_W'(-im) : MAG_W'(im);
    im_folded = re < 0 ? -im : im;
  endfunction

  // ===========================================================================
  // Products in carry-save form
  // ===========================================================================

  // Every row is a set of bits of one sign, and a negative row is inverted.
  // A signed operand keeps its sign bit inverted instead of extended. The
  // constant row makes up for both, so no row needs a +1 of its own.

  // Rows of a*b, or of -a*b, for signed W_W-bit operands
  function automatic product_rows_t product_rows(w_t a, w_t b, logic negate);
    product_rows_t rows;
    logic [W_W-1:0] part;
    for (int j = 0; j < W_W; j++) begin
      part = b[j] ? a : '0;
      if ((j == W_W - 1) != negate) begin
        part = ~part;
      end
      part[W_W-1] = ~part[W_W-1];
      rows[j]     = PROD_SUM_W'(part) << j;
    end
    return rows;
  endfunction

  function automatic prod_sum_t product_constant(logic negate);
    prod_sum_t constant;
    constant = '0;
    for (int j = 0; j < W_W; j++) begin
      if ((j == W_W - 1) != negate) begin
        constant += prod_sum_t'(1) << j;
      end
      constant -= prod_sum_t'(1) << (W_W - 1 + j);
    end
    return constant;
  endfunction

  // Rows of m^2, or of -m^2: the diagonal bits m[i]*2^(2i) in row 0, and
  // the cross bits m[i]*m[j]*2^(i+j+1), j > i, in row i + 1
  function automatic square_rows_t square_rows(mag_t m, logic negate);
    square_rows_t rows;
    mag_t part;
    rows = '0;
    for (int i = 0; i < MAG_W; i++) begin
      rows[0][2*i] = m[i] ^ negate;
    end
    for (int i = 0; i < MAG_W - 1; i++) begin
      part = m[i] ? m >> (i + 1) : '0;
      if (negate) begin
        part = ~part & ((MAG_W'(1) << (MAG_W - 1 - i)) - MAG_W'(1));
      end
      rows[i+1] = PROD_SUM_W'(part) << (2 * i + 2);
    end
    return rows;
  endfunction

  function automatic prod_sum_t square_constant(logic negate);
    prod_sum_t constant;
    constant = '0;
    if (negate) begin
      for (int i = 0; i < MAG_W; i++) begin
        constant -= prod_sum_t'(1) << (2 * i);
      end
      for (int i = 0; i < MAG_W - 1; i++) begin
        constant -= (prod_sum_t'(1) << (MAG_W + i + 1)) - (prod_sum_t'(1) << (2 * i + 2));
      end
    end
    return constant;
  endfunction

  // Rows of 2*m*c for an unsigned m and a signed c
  function automatic square_rows_t cross_rows(mag_t m, u_t c);
    square_rows_t rows;
    logic [U_W-1:0] part;
    for (int j = 0; j < MAG_W; j++) begin
      part        = m[j] ? c : '0;
      part[U_W-1] = ~part[U_W-1];
      rows[j]     = PROD_SUM_W'(part) << (j + 1);
    end
    return rows;
  endfunction

  function automatic prod_sum_t cross_constant();
    prod_sum_t constant;
    constant = '0;
    for (int j = 0; j < MAG_W; j++) begin
      constant -= prod_sum_t'(1) << (U_W + j);
    end
    return constant;
  endfunction

  function automatic dot_save_t sum_rows(dot_rows_t rows, int unsigned count);
    return wsc_carry_save#(PROD_SUM_W, DOT_ROWS)::tree(rows, count);
  endfunction

  // a*b + c*d, or a*b - c*d, plus the rounding bias of u1
  function automatic dot_save_t pair_dot(w_t a, w_t b, w_t c, w_t d, logic negate_cd);
    dot_rows_t rows;
    product_rows_t first, second;
    first  = product_rows(a, b, 1'b0);
    second = product_rows(c, d, negate_cd);
    rows   = '0;
    for (int j = 0; j < W_W; j++) begin
      rows[j]     = first[j];
      rows[W_W+j] = second[j];
    end
    rows[2*W_W] = product_constant(1'b0) + product_constant(negate_cd) +
        (prod_sum_t'(1) << (U1_SHIFT - 1));
    return sum_rows(rows, 2 * W_W + 1);
  endfunction

  // re^2 - im^2 of u, plus the rounding bias of the power
  function automatic dot_save_t power_re(mag_t re_mag, mag_t im_mag);
    dot_rows_t rows;
    square_rows_t first, second;
    first  = square_rows(re_mag, 1'b0);
    second = square_rows(im_mag, 1'b1);
    rows   = '0;
    for (int j = 0; j < MAG_W; j++) begin
      rows[j]       = first[j];
      rows[MAG_W+j] = second[j];
    end
    rows[2*MAG_W] = square_constant(1'b0) + square_constant(1'b1) +
        (prod_sum_t'(1) << (POWER_SHIFT - 1));
    return sum_rows(rows, 2 * MAG_W + 1);
  endfunction

  // 2*re*im of u, plus the rounding bias of the power
  function automatic dot_save_t power_im(mag_t re_mag, u_t im_folded);
    dot_rows_t rows;
    square_rows_t first;
    first = cross_rows(re_mag, im_folded);
    rows  = '0;
    for (int j = 0; j < MAG_W; j++) begin
      rows[j] = first[j];
    end
    rows[MAG_W] = cross_constant() + (prod_sum_t'(1) << (POWER_SHIFT - 1));
    return sum_rows(rows, MAG_W + 1);
  endfunction

  function automatic prod_sum_t resolve(dot_save_t save);
    return wsc_adder#(PROD_SUM_W)::select_add(save.sum, save.carry);
  endfunction

  // ===========================================================================
  // Valid and format pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= clear_i ? '0 : {valid_q[LAT-1:1], x_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    format_q      <= {format_q[2:1], format_i};
    format_prev_q <= {format_prev_q[2:1], format_prev_i};
    format_lane_q <= {format_lane_q[2:1], format_lane_i};
  end

  // ===========================================================================
  // Clock 0: reduced symbols
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < S; k++) begin
        v_re_d[p*S+k] = reduce(x_sym_i[p][k].re);
        v_im_d[p*S+k] = reduce(x_sym_i[p][k].im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    v_re_q[0] <= v_re_d;
    v_im_q[0] <= v_im_d;
    for (int c = 1; c < 4; c++) begin
      v_re_q[c] <= v_re_q[c-1];
      v_im_q[c] <= v_im_q[c-1];
    end
  end

  // ===========================================================================
  // Clocks 1 and 2: power
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < SYMBOLS; n++) begin
      square_re_q[n] <= v_re_q[0][n] * v_re_q[0][n];
      square_im_q[n] <= v_im_q[0][n] * v_im_q[0][n];
      power_q[n]     <= POWER_W'(square_re_q[n]) + POWER_W'(square_im_q[n]);
    end
  end

  // ===========================================================================
  // Clock 3: ring interval and scale
  // ===========================================================================

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      format_e format;
      format       = (n % S < 32'(format_lane_q[3])) ? format_prev_q[3] : format_q[3];
      qualify_d[n] = 1'b0;
      scale_d[n]   = '0;
      unique case (format)
        FMT_QPSK: begin
          qualify_d[n] = 1'b1;
          scale_d[n]   = SCALE_QPSK;
        end
        FMT_QAM64: begin
          if (power_q[n] >= QAM64_OUTER_FROM) begin
            qualify_d[n] = 1'b1;
            scale_d[n]   = SCALE_QAM64_OUTER;
          end
        end
        default: begin
          if (power_q[n] < QAM16_INNER_BELOW) begin
            qualify_d[n] = 1'b1;
            scale_d[n]   = SCALE_QAM16_INNER;
          end else if (power_q[n] >= QAM16_OUTER_FROM) begin
            qualify_d[n] = 1'b1;
            scale_d[n]   = SCALE_QAM16_OUTER;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    qualify_q[4] <= qualify_d;
    qualify_q[5] <= qualify_q[4];
    qualify_q[6] <= qualify_q[5];
    scale_q      <= scale_d;
  end

  // ===========================================================================
  // Clocks 4 and 5: unit-modulus symbols
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < SYMBOLS; n++) begin
      scaled_re_q[n] <= v_re_q[3][n] * scale_q[n];
      scaled_im_q[n] <= v_im_q[3][n] * scale_q[n];
    end
  end

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      w_re_d[n] = round_w(scaled_re_q[n]);
      w_im_d[n] = round_w(scaled_im_q[n]);
    end
  end

  always_ff @(posedge clk_i) begin
    w_re_q <= w_re_d;
    w_im_q <= w_im_d;
  end

  // ===========================================================================
  // Clocks 6 to 8: u1 = W[k]*conj(W[k-1])
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 1; k < S; k++) begin
        pair_ok_d[p*(S-1)+k-1] = qualify_q[6][p*S+k] & qualify_q[6][p*S+k-1];
        u_re_d[p*(S-1)+k-1] =
            pair_dot(w_re_q[p*S+k], w_re_q[p*S+k-1], w_im_q[p*S+k], w_im_q[p*S+k-1], 1'b0);
        u_im_d[p*(S-1)+k-1] =
            pair_dot(w_im_q[p*S+k], w_re_q[p*S+k-1], w_re_q[p*S+k], w_im_q[p*S+k-1], 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    u_re_save_q         <= u_re_d;
    u_im_save_q         <= u_im_d;
    pair_ok_q[CLK_PAIR] <= pair_ok_d;
    for (int c = CLK_PAIR + 1; c < CLK_TERM; c++) begin
      pair_ok_q[c] <= pair_ok_q[c-1];
    end
  end

  // The sums hold the rounding bias from here on
  always_ff @(posedge clk_i) begin
    for (int n = 0; n < PAIRS; n++) begin
      u_re_q[n] <= PAIR_SUM_W'(resolve(u_re_save_q[n]));
      u_im_q[n] <= PAIR_SUM_W'(resolve(u_im_save_q[n]));
    end
  end

  always_comb begin
    for (int n = 0; n < PAIRS; n++) begin
      split_u(saturate_u(PROD_SUM_W'(u_re_q[n]), U1_SHIFT), saturate_u(
              PROD_SUM_W'(u_im_q[n]), U1_SHIFT), u1_re_mag_d[n], u1_im_mag_d[n], u1_folded_d[n]);
    end
  end

  always_ff @(posedge clk_i) begin
    u1_re_mag_q <= u1_re_mag_d;
    u1_im_mag_q <= u1_im_mag_d;
    u1_folded_q <= u1_folded_d;
  end

  // ===========================================================================
  // Clocks 9 to 11: u2 = u1^2
  // ===========================================================================

  always_comb begin
    for (int n = 0; n < PAIRS; n++) begin
      u2_re_save_d[n] = power_re(u1_re_mag_q[n], u1_im_mag_q[n]);
      u2_im_save_d[n] = power_im(u1_re_mag_q[n], u1_folded_q[n]);
    end
  end

  always_ff @(posedge clk_i) begin
    u2_re_save_q <= u2_re_save_d;
    u2_im_save_q <= u2_im_save_d;
    for (int n = 0; n < PAIRS; n++) begin
      u1_sq_re_q[n] <= resolve(u2_re_save_q[n]);
      u1_sq_im_q[n] <= resolve(u2_im_save_q[n]);
    end
  end

  always_comb begin
    for (int n = 0; n < PAIRS; n++) begin
      split_u(saturate_u(u1_sq_re_q[n], POWER_SHIFT), saturate_u(u1_sq_im_q[n], POWER_SHIFT),
              u2_re_mag_d[n], u2_im_mag_d[n], u2_folded_d[n]);
    end
  end

  always_ff @(posedge clk_i) begin
    u2_re_mag_q <= u2_re_mag_d;
    u2_im_mag_q <= u2_im_mag_d;
    u2_folded_q <= u2_folded_d;
  end

  // ===========================================================================
  // Clocks 12 to 14: u4 = u2^2, kept only for a qualifying pair
  // ===========================================================================

  always_comb begin
    for (int n = 0; n < PAIRS; n++) begin
      u4_re_save_d[n] = power_re(u2_re_mag_q[n], u2_im_mag_q[n]);
      u4_im_save_d[n] = power_im(u2_re_mag_q[n], u2_folded_q[n]);
    end
  end

  always_ff @(posedge clk_i) begin
    u4_re_save_q <= u4_re_save_d;
    u4_im_save_q <= u4_im_save_d;
    for (int n = 0; n < PAIRS; n++) begin
      u2_sq_re_q[n] <= resolve(u4_re_save_q[n]);
      u2_sq_im_q[n] <= resolve(u4_im_save_q[n]);
    end
  end

  always_comb begin
    for (int n = 0; n < PAIRS; n++) begin
      term_re_d[n] = '0;
      term_im_d[n] = '0;
      if (pair_ok_q[CLK_TERM-1][n]) begin
        term_re_d[n] = saturate_u(u2_sq_re_q[n], POWER_SHIFT);
        term_im_d[n] = saturate_u(u2_sq_im_q[n], POWER_SHIFT);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_re_q <= term_re_d;
    term_im_q <= term_im_d;
  end

  // ===========================================================================
  // Clocks 15 to 17: block sum
  // ===========================================================================

  always_comb begin
    for (int g = 0; g < SUMS_1; g++) begin
      sum_1_re_d[g] = '0;
      sum_1_im_d[g] = '0;
      for (int j = 0; j < GROUP; j++) begin
        if (g * GROUP + j < PAIRS) begin
          sum_1_re_d[g] += SUM_1_W'(term_re_q[g*GROUP+j]);
          sum_1_im_d[g] += SUM_1_W'(term_im_q[g*GROUP+j]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_1_re_q <= sum_1_re_d;
    sum_1_im_q <= sum_1_im_d;
  end

  always_comb begin
    for (int g = 0; g < SUMS_2; g++) begin
      sum_2_re_d[g] = '0;
      sum_2_im_d[g] = '0;
      for (int j = 0; j < GROUP; j++) begin
        if (g * GROUP + j < SUMS_1) begin
          sum_2_re_d[g] += SUM_2_W'(sum_1_re_q[g*GROUP+j]);
          sum_2_im_d[g] += SUM_2_W'(sum_1_im_q[g*GROUP+j]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_2_re_q <= sum_2_re_d;
    sum_2_im_q <= sum_2_im_d;
  end

  always_comb begin
    block_re_d = '0;
    block_im_d = '0;
    for (int g = 0; g < SUMS_2; g++) begin
      block_re_d += BLOCK_W'(sum_2_re_q[g]);
      block_im_d += BLOCK_W'(sum_2_im_q[g]);
    end
  end

  always_ff @(posedge clk_i) begin
    block_re_q <= block_re_d;
    block_im_q <= block_im_d;
  end

  assign block_valid_o = valid_q[LAT];
  assign block_re_o    = block_re_q;
  assign block_im_o    = block_im_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_tree_depth, SUMS_2 <= GROUP)
  `WSC_ASSERT_STATIC(s_block_width, (PAIRS * ((1 << (U_W - 1)) - 1)) < (1 << (BLOCK_W - 1)))
  `WSC_ASSERT_STATIC(s_sum_widths, SUM_1_W <= SUM_2_W && SUM_2_W <= BLOCK_W)
  `WSC_ASSERT_STATIC(s_pair_sum_fits, PAIR_SUM_W <= PROD_SUM_W)
  `WSC_ASSERT_STATIC(s_dot_rows, 2 * W_W + 1 <= DOT_ROWS)
  `WSC_ASSERT_STATIC(s_power_fits,
                     (1 << (2 * U_W - 1)) < (1 << (PROD_SUM_W - 1)) - (1 << POWER_SHIFT))

  `WSC_ASSERT_KNOWN(a_valid_known, block_valid_o, clk_i, rst_ni)
  `WSC_ASSERT(a_block_known, block_valid_o |-> !$isunknown({block_re_o, block_im_o}), clk_i, rst_ni)
  `WSC_ASSERT(a_format_prev_legal,
              x_valid_i |-> (format_prev_i inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}), clk_i, rst_ni)
  `WSC_ASSERT(a_format_legal, x_valid_i |-> (format_i inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}),
              clk_i, rst_ni)

`ifndef SYNTHESIS
  for (genvar n = 0; n < PAIRS; n++) begin : g_pair_check
    `WSC_ASSERT(a_u1_no_wrap, valid_q[9] |-> (u1_folded_q[n] != u_t'(1 << (U_W - 1))), clk_i,
                rst_ni)
    `WSC_ASSERT(a_term_masked,
                valid_q[CLK_TERM] && !$past(
                    pair_ok_q[CLK_TERM-1][n]
                ) |-> (term_re_q[n] == '0 && term_im_q[n] == '0),
                clk_i, rst_ni)
  end
`endif

endmodule

// =============================================================================
// wsc_freq_fourth.sv: fourth-power differential sum of one block
// =============================================================================

`include "wsc_assert.svh"

module wsc_freq_fourth
  import wsc_pkg::*;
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
    // Clock 14: sum of the pair terms of the block
    output logic                             block_valid_o,
    output logic signed [BLOCK_W-1:0]        block_re_o,
    output logic signed [BLOCK_W-1:0]        block_im_o
);

  localparam int unsigned SYMBOLS = NUM_POL * S;
  localparam int unsigned PAIRS = NUM_POL * (S - 1);
  localparam int unsigned LAT = 14;

  localparam int unsigned V_W = 8;
  localparam int unsigned V_SHIFT = 2;
  localparam int unsigned SQUARE_W = 2 * V_W;
  localparam int unsigned POWER_W = SQUARE_W;
  localparam int unsigned RING_SCALE_W = 10;
  localparam int unsigned SCALED_W = V_W + RING_SCALE_W;
  localparam int unsigned W_W = 9;
  localparam int unsigned W_SHIFT = 5;
  localparam int unsigned PAIR_W = 2 * W_W + 1;
  localparam int unsigned U_W = 12;
  localparam int unsigned U1_SHIFT = 5;
  localparam int unsigned POWER_SHIFT = 7;
  localparam int unsigned PROD_W = 2 * U_W + 1;

  // Adder tree: groups of four terms, three levels
  localparam int unsigned GROUP = 4;
  localparam int unsigned SUMS_1 = (PAIRS + GROUP - 1) / GROUP;
  localparam int unsigned SUMS_2 = (SUMS_1 + GROUP - 1) / GROUP;
  localparam int unsigned SUM_1_W = U_W + 2;
  localparam int unsigned SUM_2_W = BLOCK_W;

  // Ring intervals of P (unity 1024) and scales round(64/sqrt(p))
  localparam logic [POWER_W-1:0] QAM16_INNER_BELOW = 16'd614;
  localparam logic [POWER_W-1:0] QAM16_OUTER_FROM = 16'd1434;
  localparam logic [POWER_W-1:0] QAM64_RING2_BELOW = 16'd146;
  localparam logic [POWER_W-1:0] QAM64_RING18_FROM = 16'd341;
  localparam logic [POWER_W-1:0] QAM64_RING18_BELOW = 16'd536;
  localparam logic [POWER_W-1:0] QAM64_RING98_FROM = 16'd2097;
  localparam logic signed [RING_SCALE_W-1:0] SCALE_QPSK = 10'sd64;
  localparam logic signed [RING_SCALE_W-1:0] SCALE_QAM16_INNER = 10'sd143;
  localparam logic signed [RING_SCALE_W-1:0] SCALE_QAM16_OUTER = 10'sd48;
  localparam logic signed [RING_SCALE_W-1:0] SCALE_QAM64_RING2 = 10'sd293;
  localparam logic signed [RING_SCALE_W-1:0] SCALE_QAM64_RING18 = 10'sd98;
  localparam logic signed [RING_SCALE_W-1:0] SCALE_QAM64_RING98 = 10'sd42;

  typedef logic signed [V_W-1:0] v_t;
  typedef logic signed [W_W-1:0] w_t;
  typedef logic signed [U_W-1:0] u_t;

  logic [LAT:1] valid_q;
  format_e [2:1] format_q;

  v_t v_re_d[SYMBOLS], v_im_d[SYMBOLS];
  v_t v_re_q[3][SYMBOLS], v_im_q[3][SYMBOLS];
  logic signed [SQUARE_W-1:0] square_re_q[SYMBOLS], square_im_q[SYMBOLS];
  logic [SYMBOLS-1:0] qualify_d;
  logic [5:3][SYMBOLS-1:0] qualify_q;
  logic signed [RING_SCALE_W-1:0] scale_d[SYMBOLS], scale_q[SYMBOLS];
  logic signed [SCALED_W-1:0] scaled_re_q[SYMBOLS], scaled_im_q[SYMBOLS];
  w_t w_re_d[SYMBOLS], w_im_d[SYMBOLS], w_re_q[SYMBOLS], w_im_q[SYMBOLS];

  logic [PAIRS-1:0] pair_ok_d;
  logic [11:6][PAIRS-1:0] pair_ok_q;
  logic signed [PAIR_W-1:0] rr_q[PAIRS], ii_q[PAIRS], ir_q[PAIRS], ri_q[PAIRS];
  u_t u1_re_d[PAIRS], u1_im_d[PAIRS], u1_re_q[PAIRS], u1_im_q[PAIRS];
  logic signed [PROD_W-1:0] u1_rr_q[PAIRS], u1_ii_q[PAIRS], u1_ri_q[PAIRS];
  u_t u2_re_d[PAIRS], u2_im_d[PAIRS], u2_re_q[PAIRS], u2_im_q[PAIRS];
  logic signed [PROD_W-1:0] u2_rr_q[PAIRS], u2_ii_q[PAIRS], u2_ri_q[PAIRS];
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

  // sat(rnd(value, shift), U_W) of a sum of two products
  function automatic u_t round_u(logic signed [PROD_W:0] value, int unsigned shift);
    logic signed [PROD_W+1:0] rounded;
    rounded = ((PROD_W + 2)'(value) + ((PROD_W + 2)'(1) <<< (shift - 1))) >>> shift;
    if (rounded > (PROD_W + 2)'((1 << (U_W - 1)) - 1)) begin
      return u_t'((1 << (U_W - 1)) - 1);
    end
    if (rounded < -(PROD_W + 2)'((1 << (U_W - 1)) - 1)) begin
      return -u_t'((1 << (U_W - 1)) - 1);
    end
    return rounded[U_W-1:0];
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
    format_q <= {format_q[1], format_i};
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
    v_re_q[1] <= v_re_q[0];
    v_im_q[1] <= v_im_q[0];
    v_re_q[2] <= v_re_q[1];
    v_im_q[2] <= v_im_q[1];
  end

  // ===========================================================================
  // Clock 1: squares
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < SYMBOLS; n++) begin
      square_re_q[n] <= v_re_q[0][n] * v_re_q[0][n];
      square_im_q[n] <= v_im_q[0][n] * v_im_q[0][n];
    end
  end

  // ===========================================================================
  // Clock 2: ring interval and scale
  // ===========================================================================

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      logic [POWER_W-1:0] power;
      power        = POWER_W'(square_re_q[n]) + POWER_W'(square_im_q[n]);
      qualify_d[n] = 1'b0;
      scale_d[n]   = '0;
      unique case (format_q[2])
        FMT_QPSK: begin
          qualify_d[n] = 1'b1;
          scale_d[n]   = SCALE_QPSK;
        end
        FMT_QAM64: begin
          if (power < QAM64_RING2_BELOW) begin
            qualify_d[n] = 1'b1;
            scale_d[n]   = SCALE_QAM64_RING2;
          end else if (power >= QAM64_RING18_FROM && power < QAM64_RING18_BELOW) begin
            qualify_d[n] = 1'b1;
            scale_d[n]   = SCALE_QAM64_RING18;
          end else if (power >= QAM64_RING98_FROM) begin
            qualify_d[n] = 1'b1;
            scale_d[n]   = SCALE_QAM64_RING98;
          end
        end
        default: begin
          if (power < QAM16_INNER_BELOW) begin
            qualify_d[n] = 1'b1;
            scale_d[n]   = SCALE_QAM16_INNER;
          end else if (power >= QAM16_OUTER_FROM) begin
            qualify_d[n] = 1'b1;
            scale_d[n]   = SCALE_QAM16_OUTER;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    qualify_q[3] <= qualify_d;
    qualify_q[4] <= qualify_q[3];
    qualify_q[5] <= qualify_q[4];
    scale_q      <= scale_d;
  end

  // ===========================================================================
  // Clock 3: scale products
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < SYMBOLS; n++) begin
      scaled_re_q[n] <= v_re_q[2][n] * scale_q[n];
      scaled_im_q[n] <= v_im_q[2][n] * scale_q[n];
    end
  end

  // ===========================================================================
  // Clock 4: unit-modulus symbols
  // ===========================================================================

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
  // Clock 5: differential products W[k]*conj(W[k-1])
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 1; k < S; k++) begin
        pair_ok_d[p*(S-1)+k-1] = qualify_q[5][p*S+k] & qualify_q[5][p*S+k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 1; k < S; k++) begin
        rr_q[p*(S-1)+k-1] <= w_re_q[p*S+k] * w_re_q[p*S+k-1];
        ii_q[p*(S-1)+k-1] <= w_im_q[p*S+k] * w_im_q[p*S+k-1];
        ir_q[p*(S-1)+k-1] <= w_im_q[p*S+k] * w_re_q[p*S+k-1];
        ri_q[p*(S-1)+k-1] <= w_re_q[p*S+k] * w_im_q[p*S+k-1];
      end
    end
    pair_ok_q[6] <= pair_ok_d;
    for (int c = 7; c <= 11; c++) begin
      pair_ok_q[c] <= pair_ok_q[c-1];
    end
  end

  // ===========================================================================
  // Clock 6: u1
  // ===========================================================================

  always_comb begin
    for (int n = 0; n < PAIRS; n++) begin
      u1_re_d[n] = round_u((PROD_W + 1)'(rr_q[n]) + (PROD_W + 1)'(ii_q[n]), U1_SHIFT);
      u1_im_d[n] = round_u((PROD_W + 1)'(ir_q[n]) - (PROD_W + 1)'(ri_q[n]), U1_SHIFT);
    end
  end

  always_ff @(posedge clk_i) begin
    u1_re_q <= u1_re_d;
    u1_im_q <= u1_im_d;
  end

  // ===========================================================================
  // Clock 7: products of u1
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < PAIRS; n++) begin
      u1_rr_q[n] <= u1_re_q[n] * u1_re_q[n];
      u1_ii_q[n] <= u1_im_q[n] * u1_im_q[n];
      u1_ri_q[n] <= u1_re_q[n] * u1_im_q[n];
    end
  end

  // ===========================================================================
  // Clock 8: u2 = u1^2
  // ===========================================================================

  always_comb begin
    for (int n = 0; n < PAIRS; n++) begin
      u2_re_d[n] = round_u((PROD_W + 1)'(u1_rr_q[n]) - (PROD_W + 1)'(u1_ii_q[n]), POWER_SHIFT);
      u2_im_d[n] = round_u((PROD_W + 1)'(u1_ri_q[n]) <<< 1, POWER_SHIFT);
    end
  end

  always_ff @(posedge clk_i) begin
    u2_re_q <= u2_re_d;
    u2_im_q <= u2_im_d;
  end

  // ===========================================================================
  // Clock 9: products of u2
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < PAIRS; n++) begin
      u2_rr_q[n] <= u2_re_q[n] * u2_re_q[n];
      u2_ii_q[n] <= u2_im_q[n] * u2_im_q[n];
      u2_ri_q[n] <= u2_re_q[n] * u2_im_q[n];
    end
  end

  // ===========================================================================
  // Clock 10: u4 = u2^2, kept only for a qualifying pair
  // ===========================================================================

  always_comb begin
    for (int n = 0; n < PAIRS; n++) begin
      term_re_d[n] = '0;
      term_im_d[n] = '0;
      if (pair_ok_q[10][n]) begin
        term_re_d[n] = round_u((PROD_W + 1)'(u2_rr_q[n]) - (PROD_W + 1)'(u2_ii_q[n]), POWER_SHIFT);
        term_im_d[n] = round_u((PROD_W + 1)'(u2_ri_q[n]) <<< 1, POWER_SHIFT);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_re_q <= term_re_d;
    term_im_q <= term_im_d;
  end

  // ===========================================================================
  // Clocks 11 to 13: block sum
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

  `WSC_ASSERT_KNOWN(a_valid_known, block_valid_o, clk_i, rst_ni)
  `WSC_ASSERT(a_block_known, block_valid_o |-> !$isunknown({block_re_o, block_im_o}), clk_i, rst_ni)
  `WSC_ASSERT(a_format_legal, x_valid_i |-> (format_i inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}),
              clk_i, rst_ni)

`ifndef SYNTHESIS
  for (genvar n = 0; n < PAIRS; n++) begin : g_pair_check
    `WSC_ASSERT(
        a_u1_no_wrap,
        valid_q[7] |-> (u1_re_q[n] != u_t'(1 << (U_W - 1)) && u1_im_q[n] != u_t'(1 << (U_W - 1))),
        clk_i, rst_ni)
    `WSC_ASSERT(a_term_masked,
                valid_q[11] && !pair_ok_q[11][n] |-> (term_re_q[n] == '0 && term_im_q[n] == '0),
                clk_i, rst_ni)
  end
`endif

endmodule

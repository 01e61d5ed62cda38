// =============================================================================
// wsc_bps_rotate.sv: test-phase rotations of one symbol
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_rotate
  import wsc_pkg::*;
  import wsc_carrier_tables_pkg::*;
(
    input  logic                      clk_i,
    input  xsym_t                     x_i,
    output logic signed [BPS_Q_W-1:0] y_re_o[BPS_PHASES],
    output logic signed [BPS_Q_W-1:0] y_im_o[BPS_PHASES]
);

  localparam int unsigned Q_ROUNDED_W = X_W - BPS_Q_SHIFT + 1;
  localparam int unsigned PRODUCT_W = BPS_Q_W + BPS_PHASOR_FRAC;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned Y_ROUNDED_W = SUM_W - BPS_PHASOR_FRAC;
  localparam logic signed [BPS_Q_W-1:0] Q_MAX = BPS_Q_W'((1 << (BPS_Q_W - 1)) - 1);

  logic signed [BPS_Q_W-1:0] xq_re;
  logic signed [BPS_Q_W-1:0] xq_im;

  // Xq part times test phasor part, per phase magnitude
  logic signed [PRODUCT_W-1:0] re_cos_d[BPS_MAGNITUDES], re_cos_q[BPS_MAGNITUDES];
  logic signed [PRODUCT_W-1:0] im_cos_d[BPS_MAGNITUDES], im_cos_q[BPS_MAGNITUDES];
  logic signed [PRODUCT_W-1:0] re_sin_d[BPS_MAGNITUDES], re_sin_q[BPS_MAGNITUDES];
  logic signed [PRODUCT_W-1:0] im_sin_d[BPS_MAGNITUDES], im_sin_q[BPS_MAGNITUDES];

  function automatic logic signed [BPS_Q_W-1:0] quantize(logic signed [X_W-1:0] value);
    logic signed [X_W:0] biased;
    logic signed [Q_ROUNDED_W-1:0] rounded;
    biased  = (X_W + 1)'(value) + (X_W + 1)'(1 << (BPS_Q_SHIFT - 1));
    rounded = Q_ROUNDED_W'(biased >>> BPS_Q_SHIFT);
    if (rounded > Q_ROUNDED_W'(Q_MAX)) return Q_MAX;
    if (rounded < -Q_ROUNDED_W'(Q_MAX)) return -Q_MAX;
    return BPS_Q_W'(rounded);
  endfunction

  function automatic logic signed [BPS_Q_W-1:0] round_sat(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] biased;
    logic signed [Y_ROUNDED_W-1:0] rounded;
    biased  = sum + SUM_W'(1 << (BPS_PHASOR_FRAC - 1));
    rounded = Y_ROUNDED_W'(biased >>> BPS_PHASOR_FRAC);
    if (rounded > Y_ROUNDED_W'(Q_MAX)) return Q_MAX;
    if (rounded < -Y_ROUNDED_W'(Q_MAX)) return -Q_MAX;
    return BPS_Q_W'(rounded);
  endfunction

  function automatic int phasor_sum_max();
    int sum_max = 0;
    for (int m = 0; m < BPS_MAGNITUDES; m++) begin
      if (int'(BPS_COS[m]) + int'(BPS_SIN[m]) > sum_max) begin
        sum_max = int'(BPS_COS[m]) + int'(BPS_SIN[m]);
      end
    end
    return sum_max;
  endfunction

  // ===========================================================================
  // Reduction and constant products
  // ===========================================================================

  // Xq is not registered. Its rounding is a 9-bit increment ahead of
  // shift-and-add products of at most four terms, which fits one stage.
  assign xq_re = quantize(x_i.re);
  assign xq_im = quantize(x_i.im);

  always_comb begin
    for (int m = 0; m < BPS_MAGNITUDES; m++) begin
      re_cos_d[m] = PRODUCT_W'(xq_re) * PRODUCT_W'(BPS_COS[m]);
      im_cos_d[m] = PRODUCT_W'(xq_im) * PRODUCT_W'(BPS_COS[m]);
      re_sin_d[m] = PRODUCT_W'(xq_re) * PRODUCT_W'(BPS_SIN[m]);
      im_sin_d[m] = PRODUCT_W'(xq_im) * PRODUCT_W'(BPS_SIN[m]);
    end
  end

  always_ff @(posedge clk_i) begin
    re_cos_q <= re_cos_d;
    im_cos_q <= im_cos_d;
    re_sin_q <= re_sin_d;
    im_sin_q <= im_sin_d;
  end

  // ===========================================================================
  // Rotated symbols
  // ===========================================================================

  // Phases +phi and -phi share the four products of their magnitude
  always_comb begin
    for (int i = 0; i < BPS_PHASES; i++) begin
      if (i >= BPS_CENTRE) begin
        y_re_o[i] = round_sat(SUM_W'(re_cos_q[i-BPS_CENTRE]) + SUM_W'(im_sin_q[i-BPS_CENTRE]));
        y_im_o[i] = round_sat(SUM_W'(im_cos_q[i-BPS_CENTRE]) - SUM_W'(re_sin_q[i-BPS_CENTRE]));
      end else begin
        y_re_o[i] = round_sat(SUM_W'(re_cos_q[BPS_CENTRE-i]) - SUM_W'(im_sin_q[BPS_CENTRE-i]));
        y_im_o[i] = round_sat(SUM_W'(im_cos_q[BPS_CENTRE-i]) + SUM_W'(re_sin_q[BPS_CENTRE-i]));
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_magnitudes, BPS_MAGNITUDES == BPS_CENTRE + 1)
  `WSC_ASSERT_STATIC(s_phases, BPS_PHASES == 2 * BPS_CENTRE)
  `WSC_ASSERT_STATIC(s_product_width, (1 << BPS_PHASOR_FRAC) * int'(Q_MAX) < (1 << (PRODUCT_W - 1)))
  `WSC_ASSERT_STATIC(s_sum_width,
                     phasor_sum_max() * int'(Q_MAX) + (1 << BPS_PHASOR_FRAC) < (1 << (SUM_W - 1)))

endmodule

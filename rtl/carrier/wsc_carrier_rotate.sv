// =============================================================================
// wsc_carrier_rotate.sv: data rotation by the unwrapped carrier phase
// =============================================================================

`include "wsc_assert.svh"

module wsc_carrier_rotate
  import wsc_pkg::*;
  import wsc_carrier_tables_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                               clk_i,
    // Phase of each group, one clock ahead of its symbols on x_i
    input  logic  [CARRIER_PHASE_W-1:0]        phase_i[S/BPS_GROUP],
    input  xsym_t [        NUM_POL-1:0][S-1:0] x_i,
    output xsym_t [        NUM_POL-1:0][S-1:0] z_o
);

  localparam int unsigned GROUPS = S / BPS_GROUP;
  localparam int unsigned ROT_SHIFT = ROT_W - 1;
  localparam int unsigned PRODUCT_W = X_W + ROT_W - 1;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROUNDED_W = SUM_W - ROT_SHIFT;
  localparam logic signed [Z_W-1:0] Z_MAX = Z_W'((1 << (Z_W - 1)) - 1);

  logic signed [ROT_W-1:0] cos_q[GROUPS];
  logic signed [ROT_W-1:0] sin_q[GROUPS];
  logic signed [PRODUCT_W-1:0] re_cos_d[NUM_POL][S], re_cos_q[NUM_POL][S];
  logic signed [PRODUCT_W-1:0] im_cos_d[NUM_POL][S], im_cos_q[NUM_POL][S];
  logic signed [PRODUCT_W-1:0] re_sin_d[NUM_POL][S], re_sin_q[NUM_POL][S];
  logic signed [PRODUCT_W-1:0] im_sin_d[NUM_POL][S], im_sin_q[NUM_POL][S];
  xsym_t [NUM_POL-1:0][S-1:0] z_d, z_q;

  function automatic logic signed [Z_W-1:0] round_sat(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] biased;
    logic signed [ROUNDED_W-1:0] rounded;
    biased  = sum + SUM_W'(1 << (ROT_SHIFT - 1));
    rounded = ROUNDED_W'(biased >>> ROT_SHIFT);
    if (rounded > ROUNDED_W'(Z_MAX)) return Z_MAX;
    if (rounded < -ROUNDED_W'(Z_MAX)) return -Z_MAX;
    return Z_W'(rounded);
  endfunction

  // ===========================================================================
  // Phasor lookup
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GROUPS; g++) begin
      cos_q[g] <= ROT_COS[phase_i[g]];
      sin_q[g] <= ROT_SIN[phase_i[g]];
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < S; s++) begin
        re_cos_d[p][s] = PRODUCT_W'(x_i[p][s].re) * PRODUCT_W'(cos_q[s/BPS_GROUP]);
        im_cos_d[p][s] = PRODUCT_W'(x_i[p][s].im) * PRODUCT_W'(cos_q[s/BPS_GROUP]);
        re_sin_d[p][s] = PRODUCT_W'(x_i[p][s].re) * PRODUCT_W'(sin_q[s/BPS_GROUP]);
        im_sin_d[p][s] = PRODUCT_W'(x_i[p][s].im) * PRODUCT_W'(sin_q[s/BPS_GROUP]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    re_cos_q <= re_cos_d;
    im_cos_q <= im_cos_d;
    re_sin_q <= re_sin_d;
    im_sin_q <= im_sin_d;
  end

  // ===========================================================================
  // Rounding and saturation
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < S; s++) begin
        z_d[p][s].re = round_sat(SUM_W'(re_cos_q[p][s]) + SUM_W'(im_sin_q[p][s]));
        z_d[p][s].im = round_sat(SUM_W'(im_cos_q[p][s]) - SUM_W'(re_sin_q[p][s]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    z_q <= z_d;
  end

  assign z_o = z_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_whole_groups, S % BPS_GROUP == 0)
  `WSC_ASSERT_STATIC(s_output_width, Z_W == X_W)
  `WSC_ASSERT_STATIC(s_product_width,
                     (1 << (X_W - 1)) * ((1 << ROT_SHIFT) - 1) < (1 << (PRODUCT_W - 1)))

endmodule

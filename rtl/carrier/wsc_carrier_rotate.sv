// =============================================================================
// wsc_carrier_rotate.sv: data rotation by the unwrapped carrier phase
// =============================================================================

`include "wsc_assert.svh"

module wsc_carrier_rotate
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_carrier_tables_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                               clk_i,
    // Phase of each group, one clock ahead of its symbols on x_i
    input  logic  [CARRIER_PHASE_W-1:0]        phase_i[S/BPS_GROUP],
    input  xsym_t [        NUM_POL-1:0][S-1:0] x_i,
    output xsym_t [        NUM_POL-1:0][S-1:0] z_o,
    // A component of the block entering z_o saturates
    output logic                               sat_next_o
);

  localparam int unsigned ROT_SHIFT = ROT_W - 1;
  localparam int unsigned PRODUCT_W = X_W + ROT_W - 1;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROUNDED_W = SUM_W - ROT_SHIFT;

  typedef wsc_carry_save#(SUM_W, ROT_W)::save_t save_t;
  typedef wsc_carry_save#(SUM_W, ROT_W)::rows_t rows_t;

  (* keep *)logic signed [ROT_W-1:0] cos_q[NUM_POL][S];
  (* keep *)logic signed [ROT_W-1:0] sin_q[NUM_POL][S];
  save_t re_cos_d[NUM_POL][S], re_cos_q[NUM_POL][S];
  save_t im_cos_d[NUM_POL][S], im_cos_q[NUM_POL][S];
  save_t re_sin_d[NUM_POL][S], re_sin_q[NUM_POL][S];
  save_t im_sin_d[NUM_POL][S], im_sin_q[NUM_POL][S];
  xsym_t [NUM_POL-1:0][S-1:0] z_d, z_q;
  logic [NUM_POL-1:0][S-1:0] sat_d;

  // Signed product by rows of AND gates, reduced by levels of full adders
  // to carry-save form. The row of the phasor sign bit is the complement of
  // its shifted symbol part, and its missing one sits in the free lowest bit
  // of the second row.
  function automatic save_t product(logic signed [X_W-1:0] value, logic signed [ROT_W-1:0] phasor);
    rows_t rows;
    for (int k = 0; k < ROT_W - 1; k++) begin
      rows[k] = phasor[k] ? SUM_W'(value) << k : '0;
    end
    rows[ROT_W-1] = phasor[ROT_W-1] ? ~(SUM_W'(value) << (ROT_W - 1)) : '0;
    rows[1][0]    = phasor[ROT_W-1];
    return wsc_carry_save#(SUM_W, ROT_W)::tree(rows, ROT_W);
  endfunction

  // The sum of two carry-save products, or their difference, with the
  // rounding bias, in full adders ahead of one parallel-prefix carry chain.
  // Synthesis makes a ripple-carry adder of a plus sign, and the OR of the
  // flags of the block behind it would miss the clock.
  function automatic logic signed [ROUNDED_W-1:0] round_sum(save_t first, save_t second,
                                                            logic subtract);
    rows_t term;
    save_t partial;
    logic signed [SUM_W-1:0] biased;
    term    = '0;
    term[0] = first.sum;
    term[1] = first.carry;
    term[2] = second.sum;
    term[3] = second.carry;
    term[4] = SUM_W'(1 << (ROT_SHIFT - 1));
    if (subtract) begin
      term[2] = ~second.sum;
      term[3] = ~second.carry;
      term[4] = SUM_W'(2 + (1 << (ROT_SHIFT - 1)));
    end
    partial = wsc_carry_save#(SUM_W, ROT_W)::tree(term, 5);
    biased  = wsc_adder#(SUM_W)::prefix_add(partial.sum, partial.carry);
    return ROUNDED_W'(biased >>> ROT_SHIFT);
  endfunction

  // ===========================================================================
  // Phasor lookup
  // ===========================================================================

  // Every symbol and polarization reads a copy of its group's phasor, which
  // keeps the fanout of the phasor off the multipliers. The copies are kept,
  // as synthesis would otherwise join equal registers.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < S; s++) begin
        cos_q[p][s] <= ROT_COS[phase_i[s/BPS_GROUP]];
        sin_q[p][s] <= ROT_SIN[phase_i[s/BPS_GROUP]];
      end
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < S; s++) begin
        re_cos_d[p][s] = product(x_i[p][s].re, cos_q[p][s]);
        im_cos_d[p][s] = product(x_i[p][s].im, cos_q[p][s]);
        re_sin_d[p][s] = product(x_i[p][s].re, sin_q[p][s]);
        im_sin_d[p][s] = product(x_i[p][s].im, sin_q[p][s]);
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

  // A rotation by a unit phasor can take a component up to sqrt(2) past the
  // range of Z, so the saturations are flagged
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < S; s++) begin
        logic signed [ROUNDED_W-1:0] rounded_re, rounded_im;
        rounded_re   = round_sum(re_cos_q[p][s], im_sin_q[p][s], 1'b0);
        rounded_im   = round_sum(im_cos_q[p][s], re_sin_q[p][s], 1'b1);
        z_d[p][s].re = wsc_saturate#(ROUNDED_W, Z_W)::clip(rounded_re);
        z_d[p][s].im = wsc_saturate#(ROUNDED_W, Z_W)::clip(rounded_im);
        sat_d[p][s]  = wsc_saturate#(ROUNDED_W, Z_W)::outside(rounded_re) ||
            wsc_saturate#(ROUNDED_W, Z_W)::outside(rounded_im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    z_q <= z_d;
  end

  assign z_o        = z_q;
  assign sat_next_o = |sat_d;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_whole_groups, S % BPS_GROUP == 0)
  `WSC_ASSERT_STATIC(s_output_width, Z_W == X_W)
  `WSC_ASSERT_STATIC(s_product_width,
                     (1 << (X_W - 1)) * ((1 << ROT_SHIFT) - 1) < (1 << (PRODUCT_W - 1)))

endmodule

// =============================================================================
// wsc_ingress_derot.sv: gain and derotation of the input samples
// =============================================================================

`include "wsc_assert.svh"

module wsc_ingress_derot
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  sample_t [ NUM_POL-1:0][    2*S-1:0]               sample_i,
    input  logic    [ NUM_POL-1:0][ GAIN_W-1:0]               gain_i,
    input  logic    [ NUM_POL-1:0][    2*S-1:0][PHASOR_W-2:0] cos_magnitude_i,
    input  logic    [ NUM_POL-1:0][    2*S-1:0]               cos_negative_i,
    input  logic    [ NUM_POL-1:0][    2*S-1:0][PHASOR_W-2:0] neg_sin_magnitude_i,
    input  logic    [ NUM_POL-1:0][    2*S-1:0]               neg_sin_negative_i,
    output sample_t [ NUM_POL-1:0][    2*S-1:0]               r_sample_o,
    output sample_t [R_COPIES-1:0][NUM_POL-1:0][     2*S-1:0] r_copy_o,
    // A component of the block entering r_sample_o saturates
    output logic                                              sat_next_o
);

  localparam int unsigned GAIN_SHIFT = 8;
  localparam int unsigned SAMPLE_SHIFT = 11;
  localparam int unsigned MAGNITUDE_W = PHASOR_W - 1;
  localparam int unsigned SCALE_PRODUCT_W = GAIN_W + MAGNITUDE_W;
  localparam int unsigned MAGNITUDE_LOW_W = MAGNITUDE_W / 2 + 1;
  localparam int unsigned MAGNITUDE_HIGH_W = MAGNITUDE_W - MAGNITUDE_LOW_W;
  localparam int unsigned SCALE_MAGNITUDE_W = SCALE_W - 1;
  localparam int unsigned SIGNED_SAMPLE_W = SAMPLE_W + 1;
  localparam int unsigned PRODUCT_W = SAMPLE_W + SCALE_W;
  localparam int unsigned PART_SCALE_W = SCALE_W / 2;
  localparam int unsigned PART_W = SIGNED_SAMPLE_W + PART_SCALE_W - 1;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROUNDED_W = SUM_W - SAMPLE_SHIFT;
  // Rows of the widest product part, one for each scale bit
  localparam int unsigned MAX_ROWS = PART_SCALE_W;
  localparam logic [SCALE_PRODUCT_W-1:0] GAIN_HALF = 1 << (GAIN_SHIFT - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_HALF = 1 << (SAMPLE_SHIFT - 1);

  typedef logic signed [SAMPLE_W-1:0] sample_part_t;

  // Magnitude of C, whose sign goes with the sample
  typedef struct packed {
    logic [SCALE_MAGNITUDE_W-1:0] re;
    logic [SCALE_MAGNITUDE_W-1:0] im;
  } scale_t;

  // The sample with the sign of the part of C that it meets, one copy for
  // each real product
  typedef struct packed {
    logic signed [SIGNED_SAMPLE_W-1:0] re_re;
    logic signed [SIGNED_SAMPLE_W-1:0] im_im;
    logic signed [SIGNED_SAMPLE_W-1:0] re_im;
    logic signed [SIGNED_SAMPLE_W-1:0] im_re;
  } signed_sample_t;

  // x*C as x*C_high*2^8 + x*C_low, from the bytes of |C| and x with the
  // sign of C
  typedef struct packed {
    logic signed [PART_W-1:0] high;
    logic signed [PART_W-1:0] low;
  } part_product_t;

  // G times the upper and lower part of |P|, joined and rounded in the next
  // clock
  typedef struct packed {
    logic [GAIN_W+MAGNITUDE_HIGH_W-1:0] high;
    logic [GAIN_W+MAGNITUDE_LOW_W-1:0]  low;
  } scale_part_t;

  typedef struct packed {
    scale_part_t re;
    scale_part_t im;
  } scale_product_t;

  typedef struct packed {
    part_product_t re_re;
    part_product_t im_im;
    part_product_t re_im;
    part_product_t im_re;
  } product_t;

  sample_t [NUM_POL-1:0][2*S-1:0] sample_step_q, sample_index_q, sample_part_q, sample_fold_q;
  sample_t [NUM_POL-1:0][2*S-1:0] sample_scale_q;
  signed_sample_t [NUM_POL-1:0][2*S-1:0] sample_mult_d;
  (* keep *) signed_sample_t [NUM_POL-1:0][2*S-1:0] sample_mult_q;
  logic [NUM_POL-1:0][GAIN_W-1:0] gain_step_q, gain_index_q, gain_part_q;
  (* keep *) logic [NUM_POL-1:0][2*S-1:0][GAIN_W-1:0] gain_cos_q;
  (* keep *) logic [NUM_POL-1:0][2*S-1:0][GAIN_W-1:0] gain_sin_q;
  scale_product_t [NUM_POL-1:0][2*S-1:0] scale_product_d, scale_product_q;
  logic [NUM_POL-1:0][2*S-1:0] cos_negative_q, neg_sin_negative_q;
  scale_t [NUM_POL-1:0][2*S-1:0] scale_d;
  (* keep *) scale_t [NUM_POL-1:0][2*S-1:0] scale_real_q;
  (* keep *) scale_t [NUM_POL-1:0][2*S-1:0] scale_imag_q;
  product_t [NUM_POL-1:0][2*S-1:0] product_d, product_q;
  sample_t [NUM_POL-1:0][2*S-1:0] r_sample_d, r_sample_q;
  (* keep *) sample_t [R_COPIES-1:0][NUM_POL-1:0][2*S-1:0] r_copy_q;
  logic sat_d;

  // ===========================================================================
  // Row sums
  // ===========================================================================

  typedef wsc_carry_save#(SUM_W, MAX_ROWS)::save_t save_t;
  typedef wsc_carry_save#(SUM_W, MAX_ROWS)::rows_t rows_t;

  // Shifted rows of a product summed in a tree of 3:2 compressors and one
  // carry chain, as synthesis ends each product in a ripple-carry adder
  // that misses the clock. Rows past the count are zero.
  function automatic logic [SUM_W-1:0] row_sum(rows_t row, int unsigned rows);
    save_t partial;
    partial = wsc_carry_save#(SUM_W, MAX_ROWS)::tree(row, rows);
    return wsc_adder#(SUM_W)::prefix_add(partial.sum, partial.carry);
  endfunction

  // ===========================================================================
  // Wait for the phasors
  // ===========================================================================

  // The gain of each polarization is copied for every scale product a clock
  // ahead, to keep its fanout off the multipliers. The copies are kept, as
  // synthesis would otherwise join equal registers.
  always_ff @(posedge clk_i) begin
    sample_step_q  <= sample_i;
    gain_step_q    <= gain_i;
    sample_index_q <= sample_step_q;
    gain_index_q   <= gain_step_q;
    sample_part_q  <= sample_index_q;
    gain_part_q    <= gain_index_q;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        gain_cos_q[p][n] <= gain_part_q[p];
        gain_sin_q[p][n] <= gain_part_q[p];
      end
    end
    sample_fold_q  <= sample_part_q;
    sample_scale_q <= sample_fold_q;
  end

  // ===========================================================================
  // Sample with the sign of C
  // ===========================================================================

  function automatic logic signed [SIGNED_SAMPLE_W-1:0] with_sign(sample_part_t value,
                                                                  logic negative);
    return negative ? -SIGNED_SAMPLE_W'(value) : SIGNED_SAMPLE_W'(value);
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        sample_mult_d[p][n].re_re = with_sign(sample_scale_q[p][n].re, cos_negative_q[p][n]);
        sample_mult_d[p][n].im_im = with_sign(sample_scale_q[p][n].im, neg_sin_negative_q[p][n]);
        sample_mult_d[p][n].re_im = with_sign(sample_scale_q[p][n].re, neg_sin_negative_q[p][n]);
        sample_mult_d[p][n].im_re = with_sign(sample_scale_q[p][n].im, cos_negative_q[p][n]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sample_mult_q <= sample_mult_d;
  end

  // ===========================================================================
  // Complex scale C = G times phasor
  // ===========================================================================

  function automatic scale_part_t scale_multiply(logic [GAIN_W-1:0] gain,
                                                 logic [MAGNITUDE_W-1:0] magnitude);
    rows_t high_row, low_row;
    scale_part_t product;
    high_row = '0;
    low_row  = '0;
    for (int j = 0; j < MAGNITUDE_LOW_W; j++) begin
      low_row[j] = magnitude[j] ? SUM_W'(gain) << j : '0;
    end
    for (int j = 0; j < MAGNITUDE_HIGH_W; j++) begin
      high_row[j] = magnitude[MAGNITUDE_LOW_W+j] ? SUM_W'(gain) << j : '0;
    end
    product.high = (GAIN_W + MAGNITUDE_HIGH_W)'(row_sum(high_row, MAGNITUDE_HIGH_W));
    product.low  = (GAIN_W + MAGNITUDE_LOW_W)'(row_sum(low_row, MAGNITUDE_LOW_W));
    return product;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        scale_product_d[p][n].re = scale_multiply(gain_cos_q[p][n], cos_magnitude_i[p][n]);
        scale_product_d[p][n].im = scale_multiply(gain_sin_q[p][n], neg_sin_magnitude_i[p][n]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scale_product_q    <= scale_product_d;
    cos_negative_q     <= cos_negative_i;
    neg_sin_negative_q <= neg_sin_negative_i;
  end

  // The magnitude of rnd(G*P, 8) for a negative phasor P is
  // floor((G*|P| + 127) / 256), as the rounding takes the half downwards.
  // The half joins the parts in carry-save form ahead of one carry chain.
  function automatic logic [SCALE_MAGNITUDE_W-1:0] scale_round(scale_part_t product,
                                                               logic negative);
    logic [SCALE_PRODUCT_W-1:0] high, low, half;
    save_t partial;
    high    = SCALE_PRODUCT_W'(product.high) << MAGNITUDE_LOW_W;
    low     = SCALE_PRODUCT_W'(product.low);
    half    = GAIN_HALF - SCALE_PRODUCT_W'(negative);
    partial = wsc_carry_save#(SUM_W, MAX_ROWS)::compress(SUM_W'(high), SUM_W'(low), SUM_W'(half));
    return SCALE_MAGNITUDE_W'(wsc_adder#(SUM_W)::prefix_add(
        SUM_W'(partial.sum[SCALE_PRODUCT_W-1:0]), SUM_W'(partial.carry[SCALE_PRODUCT_W-1:0])) >>
                              GAIN_SHIFT);
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        scale_d[p][n].re = scale_round(scale_product_q[p][n].re, cos_negative_q[p][n]);
        scale_d[p][n].im = scale_round(scale_product_q[p][n].im, neg_sin_negative_q[p][n]);
      end
    end
  end

  // The scale is held twice, one copy for the products of each part of the
  // result, so that a register bit drives the multipliers of one product
  // only
  always_ff @(posedge clk_i) begin
    scale_real_q <= scale_d;
    scale_imag_q <= scale_d;
  end

  // ===========================================================================
  // Products x times C
  // ===========================================================================

  // Each product is taken by the two bytes of the scale, and the rounding
  // adder joins the parts, so that the carries of a whole 8 x 16 product
  // stay out of this clock
  function automatic part_product_t multiply(logic signed [SIGNED_SAMPLE_W-1:0] sample,
                                             logic [SCALE_MAGNITUDE_W-1:0] scale);
    rows_t high_row, low_row;
    part_product_t product;
    high_row = '0;
    low_row  = '0;
    for (int j = 0; j < PART_SCALE_W; j++) begin
      low_row[j] = scale[j] ? SUM_W'(sample) << j : '0;
    end
    for (int j = 0; j < SCALE_MAGNITUDE_W - PART_SCALE_W; j++) begin
      high_row[j] = scale[PART_SCALE_W+j] ? SUM_W'(sample) << j : '0;
    end
    product.high = PART_W'(row_sum(high_row, SCALE_MAGNITUDE_W - PART_SCALE_W));
    product.low  = PART_W'(row_sum(low_row, PART_SCALE_W));
    return product;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        product_d[p][n].re_re = multiply(sample_mult_q[p][n].re_re, scale_real_q[p][n].re);
        product_d[p][n].im_im = multiply(sample_mult_q[p][n].im_im, scale_real_q[p][n].im);
        product_d[p][n].re_im = multiply(sample_mult_q[p][n].re_im, scale_imag_q[p][n].im);
        product_d[p][n].im_re = multiply(sample_mult_q[p][n].im_re, scale_imag_q[p][n].re);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    product_q <= product_d;
  end

  // ===========================================================================
  // Round and saturate
  // ===========================================================================

  // Carry-save form of a + b - c - d + half, with -v taken as ~v + 1, so
  // that a single carry chain ends the sum
  function automatic logic signed [SUM_W-1:0] round_sum(part_product_t plus,
                                                        part_product_t minus, logic negate);
    rows_t term;
    save_t partial;
    term    = '0;
    term[0] = SUM_W'(plus.high) << PART_SCALE_W;
    term[1] = SUM_W'(plus.low);
    term[2] = SUM_W'(minus.high) << PART_SCALE_W;
    term[3] = SUM_W'(minus.low);
    term[4] = SAMPLE_HALF;
    if (negate) begin
      term[2] = ~term[2];
      term[3] = ~term[3];
      term[4] = SAMPLE_HALF + SUM_W'(2);
    end
    partial = wsc_carry_save#(SUM_W, MAX_ROWS)::chain(term, 5);
    return wsc_adder#(SUM_W)::prefix_add(partial.sum, partial.carry);
  endfunction

  always_comb begin
    sat_d = 1'b0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        logic signed [ROUNDED_W-1:0] rounded_re, rounded_im;
        rounded_re = ROUNDED_W'(round_sum(product_q[p][n].re_re, product_q[p][n].im_im, 1'b1) >>>
                                SAMPLE_SHIFT);
        rounded_im = ROUNDED_W'(round_sum(product_q[p][n].re_im, product_q[p][n].im_re, 1'b0) >>>
                                SAMPLE_SHIFT);
        r_sample_d[p][n].re = wsc_saturate#(ROUNDED_W, SAMPLE_W)::clip(rounded_re);
        r_sample_d[p][n].im = wsc_saturate#(ROUNDED_W, SAMPLE_W)::clip(rounded_im);
        if (wsc_saturate#(ROUNDED_W, SAMPLE_W)::outside(rounded_re)
            || wsc_saturate#(ROUNDED_W, SAMPLE_W)::outside(rounded_im))
        begin
          sat_d = 1'b1;
        end
      end
    end
  end

  // Copies of the output for the butterfly rows and coefficient parts
  always_ff @(posedge clk_i) begin
    r_sample_q <= r_sample_d;
    for (int c = 0; c < R_COPIES; c++) begin
      r_copy_q[c] <= r_sample_d;
    end
  end

  assign r_sample_o = r_sample_q;
  assign r_copy_o   = r_copy_q;
  assign sat_next_o = sat_d;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic r_in_range;

  always_comb begin
    r_in_range = 1'b1;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        if (r_sample_q[p][n].re == -(1 << (SAMPLE_W - 1)) ||
            r_sample_q[p][n].im == -(1 << (SAMPLE_W - 1))) begin
          r_in_range = 1'b0;
        end
      end
    end
  end

  `WSC_ASSERT(a_symmetric_sat, !$isunknown(r_sample_q) |-> r_in_range, clk_i, rst_ni)
`endif

  // The scale fits SCALE_W bits: |G*cos| + 128 stays below 2^23
  `WSC_ASSERT_STATIC(g_scale_fits, SCALE_MAGNITUDE_W + GAIN_SHIFT >= GAIN_W + MAGNITUDE_W)
  `WSC_ASSERT_STATIC(g_scale_bytes, SCALE_W % 2 == 0)
  `WSC_ASSERT_STATIC(g_rows, MAX_ROWS >= MAGNITUDE_LOW_W && MAX_ROWS >= 5)

endmodule

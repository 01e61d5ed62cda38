// =============================================================================
// wsc_bf_product.sv: registered complex products of one output symbol
// =============================================================================

`include "wsc_assert.svh"

module wsc_bf_product
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
#(
    parameter int unsigned NUM_TERMS = NUM_POL * TAPS_PRODUCT,
    parameter int unsigned PART_W    = SAMPLE_W + COEF_W / 2
) (
    input  logic                                    clk_i,
    input  coef_t       [NUM_TERMS-1:0]             coef_i,
    input  sample_t     [NUM_TERMS-1:0]             coef_re_sample_i,
    input  sample_t     [NUM_TERMS-1:0]             coef_im_sample_i,
    output logic signed [          1:0][PART_W-1:0] re_re_o         [NUM_TERMS],
    output logic signed [          1:0][PART_W-1:0] im_im_o         [NUM_TERMS],
    output logic signed [          1:0][PART_W-1:0] re_im_o         [NUM_TERMS],
    output logic signed [          1:0][PART_W-1:0] im_re_o         [NUM_TERMS]
);

  localparam int unsigned LOW_W = COEF_W / 2;
  // Rows of a half product and the one of the negated row
  localparam int unsigned ROWS = LOW_W + 1;

  typedef wsc_carry_save#(PART_W, ROWS)::save_t row_save_t;

  // Coefficient part times sample part, as named
  logic signed [1:0][PART_W-1:0] re_re_d[NUM_TERMS], re_re_q[NUM_TERMS];
  logic signed [1:0][PART_W-1:0] im_im_d[NUM_TERMS], im_im_q[NUM_TERMS];
  logic signed [1:0][PART_W-1:0] re_im_d[NUM_TERMS], re_im_q[NUM_TERMS];
  logic signed [1:0][PART_W-1:0] im_re_d[NUM_TERMS], im_re_q[NUM_TERMS];

  // ===========================================================================
  // Real products
  // ===========================================================================

  // Sample times the bits of a coefficient half, as shifted rows summed
  // in carry-save form and one parallel-prefix carry chain. Synthesis
  // would end each product in a ripple-carry adder that misses the clock.
  // The top row of the signed upper half has negative weight and enters
  // as ~row + 1.
  function automatic logic signed [PART_W-1:0] row_product(logic signed [SAMPLE_W-1:0] sample,
                                                           logic [LOW_W-1:0] bits,
                                                           logic top_negative);
    logic [ROWS-1:0][PART_W-1:0] row;
    row_save_t partial;
    for (int j = 0; j < LOW_W; j++) begin
      row[j] = bits[j] ? PART_W'(sample) << j : '0;
    end
    row[LOW_W] = '0;
    if (top_negative) begin
      row[LOW_W-1] = ~row[LOW_W-1];
      row[LOW_W]   = PART_W'(1);
    end
    partial = wsc_carry_save#(PART_W, ROWS)::chain(row, ROWS);
    return wsc_adder#(PART_W)::prefix_add(partial.sum, partial.carry);
  endfunction

  // Each product is taken by the upper and the lower half of the
  // coefficient, and the term sums join the halves
  function automatic logic signed [1:0][PART_W-1:0] multiply(logic signed [COEF_W-1:0] coef,
                                                             logic signed [SAMPLE_W-1:0] sample);
    logic signed [PART_W-1:0] high, low;
    high = row_product(sample, coef[COEF_W-1:LOW_W], 1'b1);
    low  = row_product(sample, coef[LOW_W-1:0], 1'b0);
    return {high, low};
  endfunction

  always_comb begin
    for (int i = 0; i < NUM_TERMS; i++) begin
      re_re_d[i] = multiply(coef_i[i].re, coef_re_sample_i[i].re);
      im_im_d[i] = multiply(coef_i[i].im, coef_im_sample_i[i].im);
      re_im_d[i] = multiply(coef_i[i].re, coef_re_sample_i[i].im);
      im_re_d[i] = multiply(coef_i[i].im, coef_im_sample_i[i].re);
    end
  end

  always_ff @(posedge clk_i) begin
    re_re_q <= re_re_d;
    im_im_q <= im_im_d;
    re_im_q <= re_im_d;
    im_re_q <= im_re_d;
  end

  assign re_re_o = re_re_q;
  assign im_im_o = im_im_q;
  assign re_im_o = re_im_q;
  assign im_re_o = im_re_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_part_width, PART_W >= SAMPLE_W + COEF_W - LOW_W)
  `WSC_ASSERT_STATIC(s_even_halves, COEF_W == 2 * LOW_W && ROWS >= 3)

endmodule

// =============================================================================
// wsc_bf_product.sv: registered complex products of one output symbol
// =============================================================================

`include "wsc_assert.svh"

module wsc_bf_product
  import wsc_pkg::*;
#(
    parameter int unsigned NUM_TERMS = NUM_POL * TAPS_PRODUCT,
    parameter int unsigned PRODUCT_W = COEF_W + SAMPLE_W - 1
) (
    input  logic                        clk_i,
    input  coef_t       [NUM_TERMS-1:0] coef_i,
    input  sample_t     [NUM_TERMS-1:0] sample_i,
    output logic signed [PRODUCT_W-1:0] re_re_o [NUM_TERMS],
    output logic signed [PRODUCT_W-1:0] im_im_o [NUM_TERMS],
    output logic signed [PRODUCT_W-1:0] re_im_o [NUM_TERMS],
    output logic signed [PRODUCT_W-1:0] im_re_o [NUM_TERMS]
);

  // Coefficient part times sample part, as named
  logic signed [PRODUCT_W-1:0] re_re_d[NUM_TERMS], re_re_q[NUM_TERMS];
  logic signed [PRODUCT_W-1:0] im_im_d[NUM_TERMS], im_im_q[NUM_TERMS];
  logic signed [PRODUCT_W-1:0] re_im_d[NUM_TERMS], re_im_q[NUM_TERMS];
  logic signed [PRODUCT_W-1:0] im_re_d[NUM_TERMS], im_re_q[NUM_TERMS];

  // ===========================================================================
  // Real products
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < NUM_TERMS; i++) begin
      re_re_d[i] = PRODUCT_W'(coef_i[i].re) * PRODUCT_W'(sample_i[i].re);
      im_im_d[i] = PRODUCT_W'(coef_i[i].im) * PRODUCT_W'(sample_i[i].im);
      re_im_d[i] = PRODUCT_W'(coef_i[i].re) * PRODUCT_W'(sample_i[i].im);
      im_re_d[i] = PRODUCT_W'(coef_i[i].im) * PRODUCT_W'(sample_i[i].re);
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

  `WSC_ASSERT_STATIC(s_product_width, PRODUCT_W >= COEF_W + SAMPLE_W - 1)

endmodule

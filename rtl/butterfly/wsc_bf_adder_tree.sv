// =============================================================================
// wsc_bf_adder_tree.sv: pipelined sum and rounding of one output symbol
// =============================================================================

`include "wsc_assert.svh"

module wsc_bf_adder_tree
  import wsc_pkg::*;
#(
    parameter int unsigned NUM_TERMS = NUM_POL * TAPS_PRODUCT,
    parameter int unsigned PRODUCT_W = COEF_W + SAMPLE_W - 1,
    parameter int unsigned PART_W    = SAMPLE_W + COEF_W / 2,
    parameter int unsigned SHIFT     = BF_SHIFT,
    parameter int unsigned SUM_W     = PRODUCT_W + 6,
    parameter int unsigned ROUNDED_W = SUM_W - SHIFT
) (
    input  logic                                    clk_i,
    input  logic signed [          1:0][PART_W-1:0] re_re_i     [NUM_TERMS],
    input  logic signed [          1:0][PART_W-1:0] im_im_i     [NUM_TERMS],
    input  logic signed [          1:0][PART_W-1:0] re_im_i     [NUM_TERMS],
    input  logic signed [          1:0][PART_W-1:0] im_re_i     [NUM_TERMS],
    output logic signed [ROUNDED_W-1:0]             rounded_re_o,
    output logic signed [ROUNDED_W-1:0]             rounded_im_o
);

  // verilog_format: off
  // Four inputs per adder, which is two adder levels per stage
  localparam int unsigned FANIN     = 4;
  localparam int unsigned NUM_PAIRS = NUM_TERMS / 2;
  localparam int unsigned NUM_QUADS = (NUM_PAIRS + FANIN - 1) / FANIN;
  localparam int unsigned PAIR_W    = PRODUCT_W + 2;
  localparam int unsigned QUAD_W    = PAIR_W + 2;
  // verilog_format: on

  localparam int unsigned LOW_W = COEF_W / 2;

  localparam logic signed [SUM_W-1:0] ROUND_OFFSET = SUM_W'(1 << (SHIFT - 1));

  logic signed [PAIR_W-1:0] pair_re_d[NUM_PAIRS], pair_re_q[NUM_PAIRS];
  logic signed [PAIR_W-1:0] pair_im_d[NUM_PAIRS], pair_im_q[NUM_PAIRS];
  logic signed [PAIR_W-1:0] pair_re_padded[NUM_QUADS*FANIN];
  logic signed [PAIR_W-1:0] pair_im_padded[NUM_QUADS*FANIN];
  logic signed [QUAD_W-1:0] quad_re_d[NUM_QUADS], quad_re_q[NUM_QUADS];
  logic signed [QUAD_W-1:0] quad_im_d[NUM_QUADS], quad_im_q[NUM_QUADS];
  logic signed [SUM_W-1:0] sum_re, sum_im;
  logic signed [ROUNDED_W-1:0] rounded_re_d, rounded_re_q;
  logic signed [ROUNDED_W-1:0] rounded_im_d, rounded_im_q;

  // ===========================================================================
  // Pair sums: two complex products per adder
  // ===========================================================================

  // Upper half of a product at 2^LOW_W
  function automatic logic signed [PAIR_W-1:0] join_halves(logic signed [1:0][PART_W-1:0] halves);
    return (PAIR_W'($signed(halves[1])) <<< LOW_W) + PAIR_W'($signed(halves[0]));
  endfunction

  always_comb begin
    for (int g = 0; g < NUM_PAIRS; g++) begin
      pair_re_d[g] = join_halves(re_re_i[2*g]) - join_halves(im_im_i[2*g])
                   + join_halves(re_re_i[2*g+1]) - join_halves(im_im_i[2*g+1]);
      pair_im_d[g] = join_halves(re_im_i[2*g]) + join_halves(im_re_i[2*g])
                   + join_halves(re_im_i[2*g+1]) + join_halves(im_re_i[2*g+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    pair_re_q <= pair_re_d;
    pair_im_q <= pair_im_d;
  end

  // ===========================================================================
  // Quad sums: four pair sums per adder
  // ===========================================================================

  for (genvar i = 0; i < NUM_QUADS * FANIN; i++) begin : g_pad
    if (i < NUM_PAIRS) begin : g_pair
      assign pair_re_padded[i] = pair_re_q[i];
      assign pair_im_padded[i] = pair_im_q[i];
    end else begin : g_zero
      assign pair_re_padded[i] = '0;
      assign pair_im_padded[i] = '0;
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_QUADS; g++) begin
      quad_re_d[g] = '0;
      quad_im_d[g] = '0;
      for (int m = 0; m < FANIN; m++) begin
        quad_re_d[g] = quad_re_d[g] + QUAD_W'(pair_re_padded[FANIN*g+m]);
        quad_im_d[g] = quad_im_d[g] + QUAD_W'(pair_im_padded[FANIN*g+m]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    quad_re_q <= quad_re_d;
    quad_im_q <= quad_im_d;
  end

  // ===========================================================================
  // Total and rounding
  // ===========================================================================

  // The rounding offset joins the last adder so that the output stage holds
  // only the saturation. The register keeps the bits above the shift.
  always_comb begin
    sum_re = ROUND_OFFSET;
    sum_im = ROUND_OFFSET;
    for (int g = 0; g < NUM_QUADS; g++) begin
      sum_re = sum_re + SUM_W'(quad_re_q[g]);
      sum_im = sum_im + SUM_W'(quad_im_q[g]);
    end
    rounded_re_d = sum_re[SUM_W-1:SHIFT];
    rounded_im_d = sum_im[SUM_W-1:SHIFT];
  end

  always_ff @(posedge clk_i) begin
    rounded_re_q <= rounded_re_d;
    rounded_im_q <= rounded_im_d;
  end

  assign rounded_re_o = rounded_re_q;
  assign rounded_im_o = rounded_im_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_terms_even, NUM_TERMS % 2 == 0)
  `WSC_ASSERT_STATIC(s_tree_depth, NUM_QUADS >= 1 && NUM_QUADS <= FANIN)
  `WSC_ASSERT_STATIC(s_shift, SHIFT >= 1 && SHIFT < SUM_W)
  `WSC_ASSERT_STATIC(s_sum_width, SUM_W >= QUAD_W + 2 && ROUNDED_W == SUM_W - SHIFT)

endmodule

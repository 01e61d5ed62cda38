// =============================================================================
// wsc_bf_adder_tree.sv: pipelined sum and rounding of one output symbol
// =============================================================================

`include "wsc_assert.svh"

module wsc_bf_adder_tree
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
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
  localparam int unsigned TERM_W    = PRODUCT_W + 1;
  localparam int unsigned PAIR_W    = PRODUCT_W + 2;
  localparam int unsigned QUAD_W    = PAIR_W + 2;
  // verilog_format: on

  localparam int unsigned LOW_W = COEF_W / 2;
  localparam int unsigned OPERANDS = FANIN + 1;
  localparam int unsigned SPLIT_W = PAIR_W / 2;

  localparam logic signed [SUM_W-1:0] ROUND_OFFSET = SUM_W'(1 << (SHIFT - 1));
  // The real part takes two negated product halves in every term, as
  // ~v + 1, and their ones join the rounding offset
  localparam logic signed [SUM_W-1:0] ROUND_OFFSET_RE = ROUND_OFFSET + SUM_W'(2 * NUM_TERMS);

  typedef wsc_carry_save#(SUM_W, OPERANDS)::save_t term_save_t;

  logic signed [TERM_W-1:0] term_re_d[NUM_TERMS], term_re_q[NUM_TERMS];
  logic signed [TERM_W-1:0] term_im_d[NUM_TERMS], term_im_q[NUM_TERMS];
  logic signed [PAIR_W-1:0] pair_re_d[NUM_PAIRS], pair_re_q[NUM_PAIRS];
  logic signed [PAIR_W-1:0] pair_im_d[NUM_PAIRS], pair_im_q[NUM_PAIRS];
  logic signed [PAIR_W-1:0] pair_re_padded[NUM_QUADS*FANIN];
  logic signed [PAIR_W-1:0] pair_im_padded[NUM_QUADS*FANIN];
  logic signed [QUAD_W-1:0] quad_re_d[NUM_QUADS], quad_re_q[NUM_QUADS];
  logic signed [QUAD_W-1:0] quad_im_d[NUM_QUADS], quad_im_q[NUM_QUADS];
  logic signed [ROUNDED_W-1:0] rounded_re_d, rounded_re_q;
  logic signed [ROUNDED_W-1:0] rounded_im_d, rounded_im_q;

  // ===========================================================================
  // Carry-save sums
  // ===========================================================================

  // A sum of up to five terms as 3:2 compressor levels and one carry
  // chain. Unused terms are zero and fold away.
  function automatic logic [SUM_W-1:0] carry_save_sum(logic [OPERANDS-1:0][SUM_W-1:0] term);
    term_save_t partial;
    partial = wsc_carry_save#(SUM_W, OPERANDS)::chain(term, OPERANDS);
    return wsc_adder#(SUM_W)::prefix_add(partial.sum, partial.carry);
  endfunction

  // ===========================================================================
  // Term sums: one complex product per adder
  // ===========================================================================

  // Upper half of a product at 2^LOW_W. The real part is kept two below
  // its value, as the ones of the negations are added with the rounding.
  always_comb begin
    for (int i = 0; i < NUM_TERMS; i++) begin
      logic [OPERANDS-1:0][SUM_W-1:0] re_terms, im_terms;
      re_terms    = '0;
      im_terms    = '0;
      re_terms[0] = SUM_W'($signed(re_re_i[i][1])) << LOW_W;
      re_terms[1] = SUM_W'($signed(re_re_i[i][0]));
      re_terms[2] = ~(SUM_W'($signed(im_im_i[i][1])) << LOW_W);
      re_terms[3] = ~SUM_W'($signed(im_im_i[i][0]));
      im_terms[0] = SUM_W'($signed(re_im_i[i][1])) << LOW_W;
      im_terms[1] = SUM_W'($signed(re_im_i[i][0]));
      im_terms[2] = SUM_W'($signed(im_re_i[i][1])) << LOW_W;
      im_terms[3] = SUM_W'($signed(im_re_i[i][0]));
      term_re_d[i] = TERM_W'(carry_save_sum(re_terms));
      term_im_d[i] = TERM_W'(carry_save_sum(im_terms));
    end
  end

  always_ff @(posedge clk_i) begin
    term_re_q <= term_re_d;
    term_im_q <= term_im_d;
  end

  // ===========================================================================
  // Pair sums: two terms per adder
  // ===========================================================================

  // Carry select, as synthesis builds a single ripple-carry adder here
  // otherwise
  always_comb begin
    for (int g = 0; g < NUM_PAIRS; g++) begin
      pair_re_d[g] = wsc_adder#(PAIR_W, SPLIT_W)::select_add(PAIR_W'(term_re_q[2*g]),
                                                             PAIR_W'(term_re_q[2*g+1]));
      pair_im_d[g] = wsc_adder#(PAIR_W, SPLIT_W)::select_add(PAIR_W'(term_im_q[2*g]),
                                                             PAIR_W'(term_im_q[2*g+1]));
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
      logic [OPERANDS-1:0][SUM_W-1:0] quad_re_terms, quad_im_terms;
      quad_re_terms = '0;
      quad_im_terms = '0;
      for (int m = 0; m < FANIN; m++) begin
        quad_re_terms[m] = SUM_W'(pair_re_padded[FANIN*g+m]);
        quad_im_terms[m] = SUM_W'(pair_im_padded[FANIN*g+m]);
      end
      quad_re_d[g] = QUAD_W'(carry_save_sum(quad_re_terms));
      quad_im_d[g] = QUAD_W'(carry_save_sum(quad_im_terms));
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
    logic [OPERANDS-1:0][SUM_W-1:0] total_re_terms, total_im_terms;
    total_re_terms = '0;
    total_im_terms = '0;
    total_re_terms[OPERANDS-1] = ROUND_OFFSET_RE;
    total_im_terms[OPERANDS-1] = ROUND_OFFSET;
    for (int g = 0; g < NUM_QUADS; g++) begin
      total_re_terms[g] = SUM_W'(quad_re_q[g]);
      total_im_terms[g] = SUM_W'(quad_im_q[g]);
    end
    rounded_re_d = ROUNDED_W'(carry_save_sum(total_re_terms) >> SHIFT);
    rounded_im_d = ROUNDED_W'(carry_save_sum(total_im_terms) >> SHIFT);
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

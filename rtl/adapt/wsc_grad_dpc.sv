// =============================================================================
// wsc_grad_dpc.sv: DPC row term of the accumulator update
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_dpc
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                clear_i,
    input  logic                                                dpc_valid_i,
    input  logic signed [   DPC_SUM_W-1:0]                      dpc_phase_i,
    input  logic        [     EPOCH_W-1:0]                      dpc_epoch_i,
    input  dpc_acc_t    [     NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_top_i,
    input  logic        [  MU_SHIFT_W-1:0]                      mu_i,
    output logic                                                term_valid_o,
    output logic        [     EPOCH_W-1:0]                      term_epoch_o,
    output acc_t        [     NUM_POL-1:0][NUM_POL-1:0][T-1:0] term_o
);

  // The accumulator bits are recoded from their register while the late
  // phase difference is on its way. The product, its sign extensions and
  // its rounding offset are summed in carry-save form at the width of the
  // rounding, and the next clock ends the sum.
  localparam int unsigned PRODUCT_ROWS = booth_rows(DPC_A_W);
  localparam int unsigned SUM_ROWS = PRODUCT_ROWS + 1;

  typedef wsc_booth#(DPC_A_W, DPC_SUM_W, DPC_RND_W)::digits_t digits_t;
  typedef wsc_carry_save#(DPC_RND_W, SUM_ROWS)::rows_t rows_t;
  typedef wsc_carry_save#(DPC_RND_W, SUM_ROWS)::save_t save_t;
  typedef logic signed [DPC_RND_W-1:0] offset_t;

  localparam offset_t EXTENSIONS = wsc_booth#(DPC_A_W, DPC_SUM_W, DPC_RND_W)::offset(1);

  typedef struct packed {
    save_t re;
    save_t im;
  } part_t;

  typedef part_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] part_set_t;
  typedef acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] term_set_t;

  // A term after the upper half of its rounding shift and its sign, with
  // the clamps of the whole term decided ahead from the rows of its sum.
  // The lower bits of the shift and both clamps are copied for each group
  // of the bits that they move.
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_W = (ACC_W + GROUPS - 1) / GROUPS;

  typedef struct packed {
    offset_t           value;
    logic [GROUPS-1:0] above;
    logic [GROUPS-1:0] below;
  } rounded_t;

  typedef struct packed {
    rounded_t re;
    rounded_t im;
  } rounded_pair_t;

  typedef rounded_pair_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] rounded_set_t;

  localparam int unsigned FINE_W = 2;
  localparam logic [MU_SHIFT_W-1:0] COARSE_MASK = ~MU_SHIFT_W'((1 << FINE_W) - 1);

  logic prod_valid_q;
  logic [EPOCH_W-1:0] prod_epoch_q;
  offset_t offset_plain;
  offset_t offset_negated;
  part_set_t part_d, part_q;

  // MU_DPC of the clock of the products, copied for every term and for the
  // limits and each group of the bits of its shift
  (* keep *) logic [NUM_POL-1:0][NUM_POL-1:0][T-1:0][1:0][GROUPS:0][MU_SHIFT_W-1:0] mu_q;

  logic term_valid_q;
  logic [EPOCH_W-1:0] term_epoch_q;
  rounded_set_t term_d;
  // Kept whole, so that the copies of the clamps stay apart
  (* keep *) rounded_set_t term_q;
  // Lower bits of MU_DPC, for the rest of the shift in the next clock
  (* keep *) logic [NUM_POL-1:0][NUM_POL-1:0][T-1:0][1:0][GROUPS-1:0][FINE_W-1:0] fine_q;
  term_set_t term;

  // ===========================================================================
  // Products of dphi and floor(A / 2^10)
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      term_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= dpc_valid_i && !clear_i;
      term_valid_q <= prod_valid_q && !clear_i;
    end
  end

  // rnd(v, m) = (v + h) >> m and -rnd(v, m) = (h' - v) >> m, with
  // h = 2^(m-1) and h' = 2^(m-1) - 1, both zero for m = 0. The negated term
  // is ~((v + ~h') >> m), so both offsets are known from MU_DPC alone and
  // join the rows of the product.
  always_comb begin
    offset_plain   = EXTENSIONS;
    offset_negated = EXTENSIONS - offset_t'(1);
    if (mu_i != '0) begin
      offset_plain   = EXTENSIONS + (offset_t'(1) <<< (mu_i - 1'b1));
      offset_negated = EXTENSIONS - (offset_t'(1) <<< (mu_i - 1'b1));
    end
  end

  function automatic save_t product_of(logic signed [DPC_A_W-1:0] top, offset_t offset);
    digits_t digits;
    rows_t rows;
    digits = wsc_booth#(DPC_A_W, DPC_SUM_W, DPC_RND_W)::recode(top);
    rows = {offset, wsc_booth#(DPC_A_W, DPC_SUM_W, DPC_RND_W)::rows(digits, dpc_phase_i)};
    return wsc_carry_save#(DPC_RND_W, SUM_ROWS)::tree(rows, SUM_ROWS);
  endfunction

  // Row 0 takes d(A.im) and -d(A.re), row 1 -d(A.im) and d(A.re)
  always_comb begin
    for (int q = 0; q < NUM_POL; q++) begin
      for (int t = 0; t < T; t++) begin
        part_d[0][q][t].im = product_of(acc_top_i[0][q][t].im, offset_plain);
        part_d[0][q][t].re = product_of(acc_top_i[0][q][t].re, offset_negated);
        part_d[1][q][t].im = product_of(acc_top_i[1][q][t].im, offset_negated);
        part_d[1][q][t].re = product_of(acc_top_i[1][q][t].re, offset_plain);
      end
    end
  end

  // Taken in every clock and read only when valid
  always_ff @(posedge clk_i) begin
    prod_epoch_q <= dpc_epoch_i;
    part_q       <= part_d;
  end

  // ===========================================================================
  // Rounding by MU_DPC and the row signs
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mu_q <= '0;
    end else begin
      mu_q <= {(NUM_POL * NUM_POL * T * 2 * (GROUPS + 1)) {mu_i}};
    end
  end

  // With v + h (or v + ~h') as s, the term is s >> mu (or ~(s >> mu)), and
  // sat(., 26) clamps it above when s reaches 2^(25+mu) (or falls below
  // -2^(25+mu)) and below when s falls below (1 - 2^25) * 2^mu (or reaches
  // (2^25 - 1) * 2^mu). The limits are compared in carry-save form beside
  // the sum. No term saturates from mu = 4 on, where |s| < 2^29, so the
  // limits of mu = 4 serve for every larger mu and stay in range.
  localparam int unsigned CLAMP_SHIFT_MAX = 4;

  function automatic offset_t limit_of(offset_t base, logic [MU_SHIFT_W-1:0] shift);
    int unsigned scale;
    scale = (shift > MU_SHIFT_W'(CLAMP_SHIFT_MAX)) ? CLAMP_SHIFT_MAX : int'(shift);
    return base <<< scale;
  endfunction

  function automatic logic at_least(save_t part, offset_t limit);
    save_t rows;
    offset_t difference;
    rows = wsc_carry_save#(DPC_RND_W, SUM_ROWS)::compress(part.sum, part.carry, -limit);
    difference = wsc_adder#(DPC_RND_W)::prefix_add(rows.sum, rows.carry);
    return !difference[DPC_RND_W-1];
  endfunction

  function automatic rounded_t round_term(save_t part, logic negate,
                                         logic [GROUPS:0][MU_SHIFT_W-1:0] shift);
    localparam offset_t HIGH = offset_t'(1) <<< (ACC_W - 1);
    localparam int unsigned VALUE_GROUP_W = (DPC_RND_W + GROUPS - 1) / GROUPS;
    offset_t sum;
    // Each copy gives its own group of the bits of a whole shift
    /* verilator lint_off UNUSEDSIGNAL */
    offset_t coarse;
    /* verilator lint_on UNUSEDSIGNAL */
    offset_t coarse_bits;
    rounded_t rounded;
    logic above;
    logic below;
    sum = wsc_adder#(DPC_RND_W)::prefix_add(part.sum, part.carry);
    for (int g = 0; g < GROUPS; g++) begin
      coarse = sum >>> (shift[g] & COARSE_MASK);
      for (int b = 0; b < VALUE_GROUP_W; b++) begin
        if (g * VALUE_GROUP_W + b < DPC_RND_W) begin
          coarse_bits[g*VALUE_GROUP_W+b] = coarse[g*VALUE_GROUP_W+b];
        end
      end
    end
    if (negate) begin
      rounded.value = ~coarse_bits;
      above = !at_least(part, limit_of(-HIGH, shift[GROUPS]));
      below = at_least(part, limit_of(HIGH - offset_t'(1), shift[GROUPS]));
    end else begin
      rounded.value = coarse_bits;
      above = at_least(part, limit_of(HIGH, shift[GROUPS]));
      below = !at_least(part, limit_of(offset_t'(1) - HIGH, shift[GROUPS]));
    end
    rounded.above = {GROUPS{above}};
    rounded.below = {GROUPS{below}};
    return rounded;
  endfunction

  // Row 0 turns by -j*g*dphi/2 and row 1 by +j*g*dphi/2
  always_comb begin
    for (int q = 0; q < NUM_POL; q++) begin
      for (int t = 0; t < T; t++) begin
        term_d[0][q][t].re = round_term(part_q[0][q][t].im, 1'b0, mu_q[0][q][t][0]);
        term_d[0][q][t].im = round_term(part_q[0][q][t].re, 1'b1, mu_q[0][q][t][1]);
        term_d[1][q][t].re = round_term(part_q[1][q][t].im, 1'b1, mu_q[1][q][t][0]);
        term_d[1][q][t].im = round_term(part_q[1][q][t].re, 1'b0, mu_q[1][q][t][1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_epoch_q <= prod_epoch_q;
    term_q       <= term_d;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          for (int c = 0; c < 2; c++) begin
            fine_q[p][q][t][c] <= {GROUPS{mu_q[p][q][t][c][GROUPS][FINE_W-1:0]}};
          end
        end
      end
    end
  end

  // ===========================================================================
  // Rest of the shift, sign and clamp, in the clock of the increment
  // ===========================================================================

  // ~(s >> m) is (~s) >> m, so the sign taken ahead holds for the rest of
  // the shift
  function automatic logic signed [ACC_W-1:0] term_of(rounded_t rounded,
                                                      logic [GROUPS-1:0][FINE_W-1:0] shift);
    // Each copy gives its own group of the bits of a whole shift
    /* verilator lint_off UNUSEDSIGNAL */
    offset_t shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [ACC_W-1:0] term_bits;
    for (int g = 0; g < GROUPS; g++) begin
      shifted = rounded.value >>> shift[g];
      for (int b = 0; b < GROUP_W; b++) begin
        if (g * GROUP_W + b < ACC_W) begin
          if (rounded.above[g]) begin
            term_bits[g*GROUP_W+b] = ACC_MAX[g*GROUP_W+b];
          end else if (rounded.below[g]) begin
            term_bits[g*GROUP_W+b] = ACC_MIN[g*GROUP_W+b];
          end else begin
            term_bits[g*GROUP_W+b] = shifted[g*GROUP_W+b];
          end
        end
      end
    end
    return term_bits;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          term[p][q][t].re = term_of(term_q[p][q][t].re, fine_q[p][q][t][0]);
          term[p][q][t].im = term_of(term_q[p][q][t].im, fine_q[p][q][t][1]);
        end
      end
    end
  end

  assign term_valid_o = term_valid_q;
  assign term_epoch_o = term_epoch_q;
  assign term_o       = term;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_multiplier_size, DPC_SUM_W <= 16 && DPC_A_W <= 16)
  `WSC_ASSERT_STATIC(g_offset_fits, DPC_RND_W > DPC_PROD_W && (1 << MU_SHIFT_W) <= DPC_RND_W)

  // Rounded terms are saturated symmetrically, so their negations are exact
  for (genvar p = 0; p < NUM_POL; p++) begin : g_row_check
    for (genvar q = 0; q < NUM_POL; q++) begin : g_col_check
      for (genvar t = 0; t < T; t++) begin : g_tap_check
        `WSC_ASSERT(a_term_no_wrap,
                    term_valid_q |-> (term[p][q][t].re != ACC_WRAP &&
                                      term[p][q][t].im != ACC_WRAP), clk_i, rst_ni)
      end
    end
  end

  `WSC_ASSERT_KNOWN(a_term_valid_known, term_valid_o, clk_i, rst_ni)

endmodule

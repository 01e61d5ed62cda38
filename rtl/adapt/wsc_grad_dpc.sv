// =============================================================================
// wsc_grad_dpc.sv: DPC row term of the accumulator update
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_dpc
  import wsc_pkg::*;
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

  // The product is formed as two partial products, one for each half of the
  // accumulator bits, so that the late phase difference meets a short
  // multiplier; the halves are joined in the rounding adder
  localparam int unsigned LOW_W = DPC_A_W / 2;
  localparam int unsigned HIGH_W = DPC_A_W - LOW_W;
  localparam int unsigned HIGH_PROD_W = DPC_SUM_W + HIGH_W;
  localparam int unsigned LOW_PROD_W = DPC_SUM_W + LOW_W + 1;

  typedef struct packed {
    logic signed [HIGH_PROD_W-1:0] re_high;
    logic signed [LOW_PROD_W-1:0]  re_low;
    logic signed [HIGH_PROD_W-1:0] im_high;
    logic signed [LOW_PROD_W-1:0]  im_low;
  } part_t;

  typedef part_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] part_set_t;
  typedef acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] term_set_t;
  typedef logic signed [DPC_RND_W-1:0] offset_t;

  logic prod_valid_q;
  logic [EPOCH_W-1:0] prod_epoch_q;
  part_set_t part_q;

  // Rounding of MU_DPC, decoded in the clock of the products and copied
  // for every row and column
  (* keep *) logic [NUM_POL-1:0][NUM_POL-1:0][MU_SHIFT_W-1:0] mu_q;
  (* keep *) offset_t [NUM_POL-1:0][NUM_POL-1:0] half_q;
  (* keep *) offset_t [NUM_POL-1:0][NUM_POL-1:0] half_neg_q;

  logic term_valid_q;
  logic [EPOCH_W-1:0] term_epoch_q;
  term_set_t term_d, term_q;

  // ===========================================================================
  // Partial products of dphi and floor(A / 2^10)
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

  // Taken in every clock and read only when valid
  always_ff @(posedge clk_i) begin
    prod_epoch_q <= dpc_epoch_i;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          part_q[p][q][t].re_high <=
              dpc_phase_i * $signed(acc_top_i[p][q][t].re[DPC_A_W-1-:HIGH_W]);
          part_q[p][q][t].re_low <=
              dpc_phase_i * $signed({1'b0, acc_top_i[p][q][t].re[LOW_W-1:0]});
          part_q[p][q][t].im_high <=
              dpc_phase_i * $signed(acc_top_i[p][q][t].im[DPC_A_W-1-:HIGH_W]);
          part_q[p][q][t].im_low <=
              dpc_phase_i * $signed({1'b0, acc_top_i[p][q][t].im[LOW_W-1:0]});
        end
      end
    end
  end

  // ===========================================================================
  // Rounding by MU_DPC and the row signs
  // ===========================================================================

  // rnd(v, m) = (v + h) >> m and -rnd(v, m) = (h' - v) >> m, with
  // h = 2^(m-1) and h' = 2^(m-1) - 1, both zero for m = 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mu_q       <= '0;
      half_q     <= '0;
      half_neg_q <= '0;
    end else begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          mu_q[p][q]       <= mu_i;
          half_q[p][q]     <= (mu_i == '0) ? '0 : offset_t'(1) <<< (mu_i - 1'b1);
          half_neg_q[p][q] <= (mu_i == '0) ? '0 : (offset_t'(1) <<< (mu_i - 1'b1)) - 1'b1;
        end
      end
    end
  end

  // sat(+-rnd(v, mu), 26) of v = high * 2^LOW_W + low
  function automatic logic signed [ACC_W-1:0] round_term(
      logic signed [HIGH_PROD_W-1:0] high, logic signed [LOW_PROD_W-1:0] low, logic negate,
      offset_t half, offset_t half_neg, logic [MU_SHIFT_W-1:0] shift);
    offset_t value;
    offset_t sum;
    value = (offset_t'(high) <<< LOW_W) + offset_t'(low);
    sum = negate ? half_neg - value : value + half;
    return sat_dpc(sum >>> shift);
  endfunction

  // Row 0 turns by -j*g*dphi/2 and row 1 by +j*g*dphi/2
  always_comb begin
    for (int q = 0; q < NUM_POL; q++) begin
      for (int t = 0; t < T; t++) begin
        term_d[0][q][t].re = round_term(part_q[0][q][t].im_high, part_q[0][q][t].im_low, 1'b0,
                                        half_q[0][q], half_neg_q[0][q], mu_q[0][q]);
        term_d[0][q][t].im = round_term(part_q[0][q][t].re_high, part_q[0][q][t].re_low, 1'b1,
                                        half_q[0][q], half_neg_q[0][q], mu_q[0][q]);
        term_d[1][q][t].re = round_term(part_q[1][q][t].im_high, part_q[1][q][t].im_low, 1'b1,
                                        half_q[1][q], half_neg_q[1][q], mu_q[1][q]);
        term_d[1][q][t].im = round_term(part_q[1][q][t].re_high, part_q[1][q][t].re_low, 1'b0,
                                        half_q[1][q], half_neg_q[1][q], mu_q[1][q]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_epoch_q <= prod_epoch_q;
    term_q       <= term_d;
  end

  assign term_valid_o = term_valid_q;
  assign term_epoch_o = term_epoch_q;
  assign term_o       = term_q;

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
                    prod_valid_q |-> (term_d[p][q][t].re != ACC_WRAP &&
                                      term_d[p][q][t].im != ACC_WRAP), clk_i, rst_ni)
      end
    end
  end

  `WSC_ASSERT_KNOWN(a_term_valid_known, term_valid_o, clk_i, rst_ni)

endmodule

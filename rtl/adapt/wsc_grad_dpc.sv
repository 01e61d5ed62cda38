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
    input  acc_t        [     NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_i,
    input  logic        [  MU_SHIFT_W-1:0]                      mu_i,
    output logic                                                term_valid_o,
    output logic        [     EPOCH_W-1:0]                      term_epoch_o,
    output acc_t        [     NUM_POL-1:0][NUM_POL-1:0][T-1:0] term_o
);

  typedef dpc_prod_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] prod_set_t;
  typedef acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] term_set_t;

  logic prod_valid_q;
  logic [EPOCH_W-1:0] prod_epoch_q;
  prod_set_t prod_q;

  logic term_valid_q;
  logic [EPOCH_W-1:0] term_epoch_q;
  term_set_t term_d, term_q;

  // ===========================================================================
  // Products dphi * floor(A / 2^10)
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

  always_ff @(posedge clk_i) begin
    if (dpc_valid_i) begin
      prod_epoch_q <= dpc_epoch_i;
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          for (int t = 0; t < T; t++) begin
            prod_q[p][q][t].re <= dpc_phase_i * $signed(acc_i[p][q][t].re[ACC_W-1:DPC_A_SHIFT]);
            prod_q[p][q][t].im <= dpc_phase_i * $signed(acc_i[p][q][t].im[ACC_W-1:DPC_A_SHIFT]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Rounding by MU_DPC and the row signs
  // ===========================================================================

  // sat(rnd(v, mu), 26)
  function automatic logic signed [ACC_W-1:0] round_term(logic signed [DPC_PROD_W-1:0] value,
                                                         logic [MU_SHIFT_W-1:0] shift);
    logic signed [DPC_RND_W-1:0] half;
    logic signed [DPC_RND_W-1:0] rounded;
    half = (shift == '0) ? '0 : DPC_RND_W'(1) <<< (shift - 1'b1);
    rounded = (DPC_RND_W'(value) + half) >>> shift;
    return sat_dpc(rounded);
  endfunction

  // Row 0 turns by -j*g*dphi/2 and row 1 by +j*g*dphi/2
  always_comb begin
    for (int q = 0; q < NUM_POL; q++) begin
      for (int t = 0; t < T; t++) begin
        logic signed [ACC_W-1:0] of_re;
        logic signed [ACC_W-1:0] of_im;
        of_re = round_term(prod_q[0][q][t].re, mu_i);
        of_im = round_term(prod_q[0][q][t].im, mu_i);
        term_d[0][q][t].re = of_im;
        term_d[0][q][t].im = -of_re;
        of_re = round_term(prod_q[1][q][t].re, mu_i);
        of_im = round_term(prod_q[1][q][t].im, mu_i);
        term_d[1][q][t].re = -of_im;
        term_d[1][q][t].im = of_re;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      term_epoch_q <= prod_epoch_q;
      term_q       <= term_d;
    end
  end

  assign term_valid_o = term_valid_q;
  assign term_epoch_o = term_epoch_q;
  assign term_o       = term_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_multiplier_size, DPC_SUM_W <= 16 && DPC_A_W <= 16)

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

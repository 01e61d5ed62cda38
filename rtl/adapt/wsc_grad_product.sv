// =============================================================================
// wsc_grad_product.sv: gradient products and sum over selected symbols
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_product
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    input  logic                                                                   clear_i,
    input  logic                                                                   e_valid_i,
    input  err_t    [NUM_POL-1:0][     NUM_POL-1:0][      T-1:0][NUM_SELECTED-1:0] e_i,
    input  logic    [EPOCH_W-1:0]                                                  e_epoch_i,
    input  logic                                                                   e_dd_i,
    input  logic                                                                   window_valid_i,
    input  sample_t [NUM_POL-1:0][NUM_SELECTED-1:0][NUM_POL-1:0][           T-1:0] window_i,
    output logic                                                                   grad_valid_o,
    output logic    [EPOCH_W-1:0]                                                  grad_epoch_o,
    output logic                                                                   sum_dd_o,
    output grad_t   [NUM_POL-1:0][     NUM_POL-1:0][      T-1:0]                   grad_o
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][EPOCH_W-1:0] epoch_q;
  logic sum_dd_q;

  grad_prod_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0][NUM_SELECTED-1:0] prod_q;
  grad_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] grad_d, grad_q;

  // ===========================================================================
  // Valid, epoch and source
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      epoch_q  <= '0;
      sum_dd_q <= 1'b0;
    end else begin
      valid_q  <= clear_i ? '0 : {valid_q[STAGES-2:0], e_valid_i};
      epoch_q  <= {epoch_q[STAGES-2:0], e_epoch_i};
      sum_dd_q <= e_dd_i;
    end
  end

  // ===========================================================================
  // Products e_p[k_i] * conj(R_q[2k_i + 1 - t])
  // ===========================================================================

  // Taken in every clock and read only when valid, so that the late error
  // valid does not enable every product register
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          for (int i = 0; i < NUM_SELECTED; i++) begin
            prod_q[p][q][t][i].re_re <= e_i[p][q][t][i].re * window_i[p][i][q][t].re;
            prod_q[p][q][t][i].im_im <= e_i[p][q][t][i].im * window_i[p][i][q][t].im;
            prod_q[p][q][t][i].im_re <= e_i[p][q][t][i].im * window_i[p][i][q][t].re;
            prod_q[p][q][t][i].re_im <= e_i[p][q][t][i].re * window_i[p][i][q][t].im;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Sum over the selected symbols
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          grad_d[p][q][t] = '0;
          for (int i = 0; i < NUM_SELECTED; i++) begin
            grad_d[p][q][t].re += GRAD_W'(prod_q[p][q][t][i].re_re) +
                GRAD_W'(prod_q[p][q][t][i].im_im);
            grad_d[p][q][t].im += GRAD_W'(prod_q[p][q][t][i].im_re) -
                GRAD_W'(prod_q[p][q][t][i].re_im);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    grad_q <= grad_d;
  end

  assign grad_valid_o = valid_q[STAGES-1];
  assign grad_epoch_o = epoch_q[STAGES-1];
  assign sum_dd_o     = sum_dd_q;
  assign grad_o       = grad_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT(a_window_with_error, e_valid_i |-> window_valid_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_grad_valid_known, grad_valid_o, clk_i, rst_ni)

endmodule

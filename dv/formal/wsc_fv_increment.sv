// =============================================================================
// wsc_fv_increment.sv: formal bench of the gain shift and increment
// =============================================================================

module wsc_fv_increment
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned T = 3
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   clear,
    input logic [MU_SHIFT_W-1:0]                  mu_cma,
    input logic [MU_SHIFT_W-1:0]                  mu_dd,
    input logic [    LEAK_W-1:0]                  leak,
    input logic                                   grad_valid,
    input logic [   EPOCH_W-1:0]                  grad_epoch,
    input logic                                   sum_dd,
    input grad_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] grad,
    input logic                                   dpc_valid,
    input logic [   EPOCH_W-1:0]                  dpc_epoch,
    input acc_t  [NUM_POL-1:0][NUM_POL-1:0][T-1:0] dpc_term,
    input acc_t  [NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc,
    input logic [   EPOCH_W-1:0]                  epoch,
    input logic                                   epoch_step
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Accumulators and DPC terms come saturated from their units
  always_comb begin
    if (first_q) assume (!rst_ni);
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          assume (acc[p][q][t].re != ACC_WRAP && acc[p][q][t].im != ACC_WRAP);
          assume (dpc_term[p][q][t].re != ACC_WRAP && dpc_term[p][q][t].im != ACC_WRAP);
        end
      end
    end
  end

  wsc_grad_increment #(
      .T(T)
  ) u_increment (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .mu_cma_i    (mu_cma),
      .mu_dd_i     (mu_dd),
      .leak_i      (leak),
      .grad_valid_i(grad_valid),
      .grad_epoch_i(grad_epoch),
      .sum_dd_i    (sum_dd),
      .grad_i      (grad),
      .dpc_valid_i (dpc_valid),
      .dpc_epoch_i (dpc_epoch),
      .dpc_term_i  (dpc_term),
      .acc_i       (acc),
      .epoch_i     (epoch),
      .epoch_step_i(epoch_step),
      .inc_valid_o (),
      .inc_o       ()
  );

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Saturated gain shifts and leakage of either sign
      shift_high_c: cover (grad_valid && (u_increment.shifted[0][0][0].re == GS_MAX));
      shift_low_c: cover (grad_valid && (u_increment.shifted[0][0][0].im == -GS_MAX));
      leak_up_c: cover ((u_increment.leak_shift_q[0][0][0][0][0] != '0)
                        && (acc[0][0][0].re < 0) && (u_increment.leak_d[0][0][0].re != '0));
      leak_down_c: cover ((u_increment.leak_shift_q[0][0][0][1][0] != '0)
                          && (acc[0][0][0].im > 0) && (u_increment.leak_d[0][0][0].im != '0));

      // Saturated increments and the epoch of each term
      both_high_c: cover (u_increment.grad_counts && u_increment.dpc_counts
                          && (u_increment.inc_d[0][0][0].re == INC_MAX));
      both_low_c: cover (u_increment.grad_counts && u_increment.dpc_counts
                         && (u_increment.inc_d[0][0][0].im == -INC_MAX));
      gradient_stepped_c: cover (u_increment.grad_counts && epoch_step && !clear);
      gradient_stale_c: cover (u_increment.shift_valid_q && !u_increment.grad_counts && !clear);
      dpc_only_c: cover (u_increment.inc_valid_d && !u_increment.grad_counts);
    end
  end

endmodule

bind wsc_grad_increment wsc_increment_sat_checker #(.T(T)) u_increment_sat_checker (.*);

// =============================================================================
// wsc_grad_increment.sv: gain shift, leakage and increment of an update
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_increment
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic     [MU_SHIFT_W-1:0]                        mu_cma_i,
    input  logic     [MU_SHIFT_W-1:0]                        mu_dd_i,
    input  logic     [    LEAK_W-1:0]                        leak_i,
    input  logic                                             grad_valid_i,
    input  logic     [   EPOCH_W-1:0]                        grad_epoch_i,
    input  logic                                             grad_dd_i,
    input  grad_t    [   NUM_POL-1:0][NUM_POL-1:0][T-1:0]    grad_i,
    input  logic                                             dpc_valid_i,
    input  logic     [   EPOCH_W-1:0]                        dpc_epoch_i,
    input  acc_t     [   NUM_POL-1:0][NUM_POL-1:0][T-1:0]    dpc_term_i,
    input  acc_t     [   NUM_POL-1:0][NUM_POL-1:0][T-1:0]    acc_i,
    input  logic     [   EPOCH_W-1:0]                        epoch_next_i,
    output logic                                             inc_valid_o,
    output inc_t     [   NUM_POL-1:0][NUM_POL-1:0][T-1:0]    inc_o
);

  typedef shifted_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] shifted_set_t;
  typedef net_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] net_set_t;
  typedef acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_set_t;
  typedef inc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] inc_set_t;

  logic [wsc_adapt_pkg::SHIFT_W-1:0] shift_cma_q, shift_dd_q;
  logic [wsc_adapt_pkg::SHIFT_W-1:0] shift;

  acc_set_t leak_d, leak_q;

  logic shift_valid_q;
  logic [EPOCH_W-1:0] shift_epoch_q;
  shifted_set_t shifted;
  net_set_t net_d, net_q;

  logic grad_counts;
  logic dpc_counts;
  logic inc_valid_d, inc_valid_q;
  inc_set_t inc_d, inc_q;

  // ===========================================================================
  // Leakage, from the accumulators of the clock that sums the products
  // ===========================================================================

  // a / 2^l truncated toward zero
  function automatic logic signed [ACC_W-1:0] leak_of(logic signed [ACC_W-1:0] value,
                                                      logic [LEAK_W-1:0] leak_shift);
    logic signed [ACC_W-1:0] floor_part;
    logic [ACC_W-1:0] mask;
    logic toward_zero;
    floor_part = value >>> leak_shift;
    mask = ~({ACC_W{1'b1}} << leak_shift);
    toward_zero = value[ACC_W-1] && ((value & mask) != '0);
    return (leak_shift == '0) ? '0 : floor_part + ACC_W'(toward_zero);
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          leak_d[p][q][t].re = leak_of(acc_i[p][q][t].re, leak_i);
          leak_d[p][q][t].im = leak_of(acc_i[p][q][t].im, leak_i);
        end
      end
    end
  end

  // Taken in every clock, so that it is ready beside the gradient sum
  always_ff @(posedge clk_i) begin
    leak_q <= leak_d;
  end

  // ===========================================================================
  // Gain shift less the leakage, a clock ahead of the increment
  // ===========================================================================

  function automatic logic [wsc_adapt_pkg::SHIFT_W-1:0] shift_of(logic [MU_SHIFT_W-1:0] mu);
    return (mu >= MU_SHIFT_W'(GRAD_SHIFT_BASE)) ? '0 :
        wsc_adapt_pkg::SHIFT_W'(GRAD_SHIFT_BASE - int'(mu));
  endfunction

  // Shifts of both sources, taken with the leakage a clock ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_cma_q <= '0;
      shift_dd_q  <= '0;
    end else begin
      shift_cma_q <= shift_of(mu_cma_i);
      shift_dd_q  <= shift_of(mu_dd_i);
    end
  end

  assign shift = grad_dd_i ? shift_dd_q : shift_cma_q;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          shifted[p][q][t].re = sat_shifted(SHIFTED_W'(grad_i[p][q][t].re) <<< shift);
          shifted[p][q][t].im = sat_shifted(SHIFTED_W'(grad_i[p][q][t].im) <<< shift);
          net_d[p][q][t].re = NET_W'(shifted[p][q][t].re) - NET_W'(leak_q[p][q][t].re);
          net_d[p][q][t].im = NET_W'(shifted[p][q][t].im) - NET_W'(leak_q[p][q][t].im);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_valid_q <= 1'b0;
    end else begin
      shift_valid_q <= grad_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grad_valid_i) begin
      shift_epoch_q <= grad_epoch_i;
      net_q        <= net_d;
    end
  end

  // ===========================================================================
  // Increment: each term counts if its epoch is the one it will be written in
  // ===========================================================================

  assign grad_counts = shift_valid_q && (shift_epoch_q == epoch_next_i);
  assign dpc_counts  = dpc_valid_i && (dpc_epoch_i == epoch_next_i);
  assign inc_valid_d = (grad_counts || dpc_counts) && !clear_i;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          logic signed [INC_SUM_W-1:0] sum_re;
          logic signed [INC_SUM_W-1:0] sum_im;
          logic signed [INC_SUM_W-1:0] grad_re;
          logic signed [INC_SUM_W-1:0] grad_im;
          logic signed [INC_SUM_W-1:0] dpc_re;
          logic signed [INC_SUM_W-1:0] dpc_im;
          grad_re = grad_counts ? INC_SUM_W'(net_q[p][q][t].re) : '0;
          grad_im = grad_counts ? INC_SUM_W'(net_q[p][q][t].im) : '0;
          dpc_re  = dpc_counts ? INC_SUM_W'(dpc_term_i[p][q][t].re) : '0;
          dpc_im  = dpc_counts ? INC_SUM_W'(dpc_term_i[p][q][t].im) : '0;
          sum_re  = grad_re + dpc_re;
          sum_im  = grad_im + dpc_im;
          inc_d[p][q][t].re = sat_increment(sum_re);
          inc_d[p][q][t].im = sat_increment(sum_im);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_valid_q <= 1'b0;
    end else begin
      inc_valid_q <= inc_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inc_valid_d) begin
      inc_q <= inc_d;
    end
  end

  assign inc_valid_o = inc_valid_q;
  assign inc_o       = inc_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_shift_fits, SHIFTED_W >= GRAD_W + GRAD_SHIFT_BASE)
  `WSC_ASSERT_STATIC(g_sum_fits, INC_SUM_W > NET_W && NET_W > GS_W && GS_W > ACC_W)

  // No wrap at the gain shift, the leakage and the increment
  for (genvar p = 0; p < NUM_POL; p++) begin : g_row_check
    for (genvar q = 0; q < NUM_POL; q++) begin : g_col_check
      for (genvar t = 0; t < T; t++) begin : g_tap_check
        `WSC_ASSERT(a_shift_no_wrap,
                    grad_valid_i |-> (shifted[p][q][t].re != GS_WRAP &&
                                      shifted[p][q][t].im != GS_WRAP), clk_i, rst_ni)
        `WSC_ASSERT(a_leak_no_wrap,
                    leak_d[p][q][t].re != ACC_WRAP && leak_d[p][q][t].im != ACC_WRAP, clk_i,
                    rst_ni)
        `WSC_ASSERT(a_inc_no_wrap,
                    inc_valid_d |-> (inc_d[p][q][t].re != INC_WRAP &&
                                     inc_d[p][q][t].im != INC_WRAP), clk_i, rst_ni)
      end
    end
  end

  `WSC_ASSERT_KNOWN(a_inc_valid_known, inc_valid_o, clk_i, rst_ni)

endmodule

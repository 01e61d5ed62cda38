// =============================================================================
// wsc_accum_sat_checker.sv: accumulator and coefficient saturation
// =============================================================================

`include "wsc_assert.svh"

module wsc_accum_sat_checker
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       clear_i,
    input coef_op_e                                   op_apply,
    input logic                                       update_en,
    input inc_t  [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    inc_i,
    input acc_t  [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    acc_q,
    input acc_t  [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    acc_d,
    input acc_t  [NUM_POL-1:0][T-1:0]                 centred,
    input acc_t  [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    updated,
    input logic                                       coef_take,
    input coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    coef_q
);

  // Exact arithmetic is done this wide
  localparam int unsigned WIDE_W = 48;

  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic wide_t clamp(wide_t value, wide_t limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // Saturated sum, and the coefficient as sat(rnd(acc, 14), 12)
  function automatic wide_t exact_sum(logic signed [ACC_W-1:0] acc, logic signed [INC_W-1:0] inc);
    return clamp(WIDE_W'(acc) + WIDE_W'(inc), WIDE_W'(ACC_MAX));
  endfunction

  function automatic wide_t exact_coef(logic signed [ACC_W-1:0] acc);
    return clamp((WIDE_W'(acc) + (WIDE_W'(1) <<< (ACC_TO_COEF - 1))) >>> ACC_TO_COEF,
                 WIDE_W'(COEF_MAX));
  endfunction

  // ===========================================================================
  // Previous clock
  // ===========================================================================

  logic                                         checked_q;
  logic                                         take_q;
  acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]       acc_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q  <= 1'b0;
      take_q     <= 1'b0;
      acc_prev_q <= '0;
    end else begin
      checked_q  <= 1'b1;
      take_q     <= coef_take && !clear_i;
      acc_prev_q <= acc_q;
    end
  end

  // ===========================================================================
  // Terms
  // ===========================================================================

  logic acc_no_wrap;
  logic coef_no_wrap;
  logic sum_exact;
  logic negate_exact;
  logic coef_exact;

  always_comb begin
    acc_no_wrap  = 1'b1;
    coef_no_wrap = 1'b1;
    sum_exact    = 1'b1;
    coef_exact   = 1'b1;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          acc_no_wrap &= (acc_q[p][q][t].re != ACC_WRAP) && (acc_q[p][q][t].im != ACC_WRAP);
          coef_no_wrap &= (coef_q[p][q][t].re != COEF_W'(1 << (COEF_W - 1)))
                        && (coef_q[p][q][t].im != COEF_W'(1 << (COEF_W - 1)));
          sum_exact &= (WIDE_W'(updated[p][q][t].re) == exact_sum(acc_q[p][q][t].re,
                                                                    inc_i[p][q][t].re))
                    && (WIDE_W'(updated[p][q][t].im) == exact_sum(acc_q[p][q][t].im,
                                                                    inc_i[p][q][t].im));
          if (checked_q && take_q) begin
            coef_exact &= (WIDE_W'(coef_q[p][q][t].re) == exact_coef(acc_prev_q[p][q][t].re))
                       && (WIDE_W'(coef_q[p][q][t].im) == exact_coef(acc_prev_q[p][q][t].im));
          end
        end
      end
    end
  end

  // Row 1 of a re-initialization negates parts of the centred row 0 without
  // saturating
  always_comb begin
    negate_exact = 1'b1;
    if (op_apply == OP_REINIT) begin
      for (int t = 0; t < T; t++) begin
        negate_exact &= (WIDE_W'(acc_d[1][0][t].re) == -WIDE_W'(centred[1][T-1-t].re))
                     && (WIDE_W'(acc_d[1][1][t].im) == -WIDE_W'(centred[0][T-1-t].im));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      acc_no_wrap_a: assert (acc_no_wrap);
      coef_no_wrap_a: assert (coef_no_wrap);
      if (update_en) sum_exact_a: assert (sum_exact);
      negate_exact_a: assert (negate_exact);
      coef_exact_a: assert (coef_exact);
    end
  end
`else
  `WSC_ASSERT(acc_no_wrap_a, acc_no_wrap, clk_i, rst_ni)
  `WSC_ASSERT(coef_no_wrap_a, coef_no_wrap, clk_i, rst_ni)
  `WSC_ASSERT(sum_exact_a, update_en |-> sum_exact, clk_i, rst_ni)
  `WSC_ASSERT(negate_exact_a, op_apply == OP_REINIT |-> negate_exact, clk_i, rst_ni)
  `WSC_ASSERT(coef_exact_a, coef_exact, clk_i, rst_ni)
`endif

endmodule

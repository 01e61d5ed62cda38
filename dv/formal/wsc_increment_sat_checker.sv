// =============================================================================
// wsc_increment_sat_checker.sv: gain shift, leakage and increment saturation
// =============================================================================

`include "wsc_assert.svh"

module wsc_increment_sat_checker
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic     [NUM_POL-1:0][NUM_POL-1:0][T-1:0][1:0][3:0][LEAK_W-1:0] leak_shift_q,
    input logic                                          grad_valid_i,
    input grad_t    [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    grad_i,
    input acc_t     [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    acc_i,
    input acc_t     [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    dpc_term_i,
    input logic     [NUM_POL-1:0][NUM_POL-1:0][T-1:0][1:0][3:0][wsc_adapt_pkg::SHIFT_W-1:0] shift_q,
    input shifted_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    shifted,
    input acc_t     [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    leak_d,
    input acc_t     [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    leak_floor_q,
    input logic     [NUM_POL-1:0][NUM_POL-1:0][T-1:0][1:0] leak_step_q,
    input acc_t     [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    leak_neg_d,
    input shifted_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    shifted_q,
    input acc_t     [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    leak_neg_q,
    input logic                                          grad_counts,
    input logic                                          dpc_counts,
    input logic                                          inc_valid_d,
    input inc_t     [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    inc_d
);

  // Exact arithmetic is done this wide
  localparam int unsigned WIDE_W = 64;

  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic wide_t clamp(wide_t value, wide_t limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // a / 2^l truncated toward zero, and zero for l = 0
  function automatic wide_t leaked(wide_t value, logic [LEAK_W-1:0] leak);
    if (leak == '0) return '0;
    if (value < 0) return -((-value) >>> leak);
    return value >>> leak;
  endfunction

  // ===========================================================================
  // Terms
  // ===========================================================================

  logic shift_range;
  logic shift_exact;
  logic leak_exact;
  logic net_exact;
  logic inc_exact;

  always_comb begin
    shift_range = 1'b1;
    shift_exact = 1'b1;
    leak_exact  = 1'b1;
    net_exact   = 1'b1;
    inc_exact   = 1'b1;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          // Every copy of a setting holds the same value
          for (int g = 1; g < 4; g++) begin
            shift_range &= (shift_q[p][q][t][0][g] == shift_q[p][q][t][0][0])
                        && (shift_q[p][q][t][1][g] == shift_q[p][q][t][1][0])
                        && (leak_shift_q[p][q][t][0][g] == leak_shift_q[p][q][t][0][0])
                        && (leak_shift_q[p][q][t][1][g] == leak_shift_q[p][q][t][1][0]);
          end
          shift_range &= (32'(shift_q[p][q][t][0][0]) <= GRAD_SHIFT_BASE)
                      && (32'(shift_q[p][q][t][1][0]) <= GRAD_SHIFT_BASE);
          shift_exact &= (WIDE_W'(shifted[p][q][t].re)
                          == clamp(WIDE_W'(grad_i[p][q][t].re) <<< shift_q[p][q][t][0][0], WIDE_W'(GS_MAX)))
                      && (WIDE_W'(shifted[p][q][t].im)
                          == clamp(WIDE_W'(grad_i[p][q][t].im) <<< shift_q[p][q][t][1][0], WIDE_W'(GS_MAX)));
          leak_exact &= (WIDE_W'(leak_d[p][q][t].re)
                         == leaked(WIDE_W'(acc_i[p][q][t].re), leak_shift_q[p][q][t][0][0]))
                     && (WIDE_W'(leak_d[p][q][t].im)
                         == leaked(WIDE_W'(acc_i[p][q][t].im), leak_shift_q[p][q][t][1][0]));
          net_exact &= (WIDE_W'(leak_neg_d[p][q][t].re)
                        == -WIDE_W'(leak_floor_q[p][q][t].re) - WIDE_W'(leak_step_q[p][q][t][0]))
                    && (WIDE_W'(leak_neg_d[p][q][t].im)
                        == -WIDE_W'(leak_floor_q[p][q][t].im) - WIDE_W'(leak_step_q[p][q][t][1]));
          inc_exact &= (WIDE_W'(inc_d[p][q][t].re)
                        == clamp((grad_counts ? WIDE_W'(shifted_q[p][q][t].re)
                                                + WIDE_W'(leak_neg_q[p][q][t].re) : '0)
                                 + (dpc_counts ? WIDE_W'(dpc_term_i[p][q][t].re) : '0),
                                 WIDE_W'(INC_MAX)))
                    && (WIDE_W'(inc_d[p][q][t].im)
                        == clamp((grad_counts ? WIDE_W'(shifted_q[p][q][t].im)
                                                + WIDE_W'(leak_neg_q[p][q][t].im) : '0)
                                 + (dpc_counts ? WIDE_W'(dpc_term_i[p][q][t].im) : '0),
                                 WIDE_W'(INC_MAX)));
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      shift_range_a: assert (shift_range);
      if (grad_valid_i) shift_exact_a: assert (shift_exact);
      leak_exact_a: assert (leak_exact);
      net_exact_a: assert (net_exact);
      if (inc_valid_d) inc_exact_a: assert (inc_exact);
    end
  end
`else
  `WSC_ASSERT(shift_range_a, shift_range, clk_i, rst_ni)
  `WSC_ASSERT(shift_exact_a, grad_valid_i |-> shift_exact, clk_i, rst_ni)
  `WSC_ASSERT(leak_exact_a, leak_exact, clk_i, rst_ni)
  `WSC_ASSERT(net_exact_a, net_exact, clk_i, rst_ni)
  `WSC_ASSERT(inc_exact_a, inc_valid_d |-> inc_exact, clk_i, rst_ni)
`endif

endmodule

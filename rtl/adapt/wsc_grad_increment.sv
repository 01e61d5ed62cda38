// =============================================================================
// wsc_grad_increment.sv: gain shift, leakage and increment of an update
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_increment
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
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
    input  logic                                             sum_dd_i,
    input  grad_t    [   NUM_POL-1:0][NUM_POL-1:0][T-1:0]    grad_i,
    input  logic                                             dpc_valid_i,
    input  logic     [   EPOCH_W-1:0]                        dpc_epoch_i,
    input  acc_t     [   NUM_POL-1:0][NUM_POL-1:0][T-1:0]    dpc_term_i,
    input  acc_t     [   NUM_POL-1:0][NUM_POL-1:0][T-1:0]    acc_i,
    input  logic     [   EPOCH_W-1:0]                        epoch_i,
    input  logic                                             epoch_step_i,
    output logic                                             inc_valid_o,
    output inc_t     [   NUM_POL-1:0][NUM_POL-1:0][T-1:0]    inc_o
);

  typedef shifted_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] shifted_set_t;
  typedef acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_set_t;
  typedef inc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] inc_set_t;

  typedef logic [wsc_adapt_pkg::SHIFT_W-1:0] gain_shift_t;

  // Copies of the gain shift and the leakage for every accumulator, one for
  // each group of the bits that they move, so that no copy drives a whole
  // shifter
  localparam int unsigned GROUPS = 4;

  typedef gain_shift_t [GROUPS-1:0] shift_copies_t;
  typedef logic [GROUPS-1:0][LEAK_W-1:0] leak_copies_t;

  (* keep *) shift_copies_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0][1:0] shift_q;
  (* keep *) leak_copies_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0][1:0] leak_shift_q;

  // The leakage is held as its floor and the step toward zero, which the
  // negation of the next clock takes as its carry
  acc_set_t leak_floor_d, leak_floor_q;
  logic [NUM_POL-1:0][NUM_POL-1:0][T-1:0][1:0] leak_step_d, leak_step_q;
  acc_set_t leak_d;

  logic shift_valid_q;
  logic [EPOCH_W-1:0] shift_epoch_q;
  shifted_set_t shifted, shifted_q;
  acc_set_t leak_neg_d, leak_neg_q;

  logic [EPOCH_W-1:0] epoch_after;
  logic grad_counts;
  logic dpc_counts;
  logic inc_valid_d, inc_valid_q;
  inc_set_t inc_d, inc_q;

  // Every sum of this unit is formed in carry-save form at one width
  typedef wsc_carry_save#(INC_SUM_W, 3)::save_t save_t;
  typedef wsc_carry_save#(INC_SUM_W, 3)::clamp_t clamp_t;
  typedef logic [INC_SUM_W-1:0] sum_word_t;

  function automatic sum_word_t sum_of(sum_word_t a, sum_word_t b, sum_word_t c);
    save_t rows;
    rows = wsc_carry_save#(INC_SUM_W, 3)::compress(a, b, c);
    return wsc_adder#(INC_SUM_W)::prefix_add(rows.sum, rows.carry);
  endfunction

  // ===========================================================================
  // Leakage, from the accumulators of the clock that sums the products
  // ===========================================================================

  // The leakage setting is taken a clock ahead of the accumulators it
  // scales, so that the port does not drive every shifter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_shift_q <= '0;
    end else begin
      leak_shift_q <= {(NUM_POL * NUM_POL * T * 2 * GROUPS) {leak_i}};
    end
  end

  // a / 2^l truncated toward zero is floor(a / 2^l) plus one step for a
  // negative a with a remainder, and zero for l = 0
  localparam int unsigned LEAK_GROUP_W = (ACC_W + GROUPS - 1) / GROUPS;

  function automatic logic signed [ACC_W-1:0] leak_floor(logic signed [ACC_W-1:0] value,
                                                         leak_copies_t leak_shift);
    // Each copy gives its own group of the bits of a whole shift
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [ACC_W-1:0] floor_part;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [ACC_W-1:0] floor_bits;
    for (int g = 0; g < GROUPS; g++) begin
      floor_part = value >>> leak_shift[g];
      if (leak_shift[g] == '0) begin
        floor_part = '0;
      end
      for (int b = 0; b < LEAK_GROUP_W; b++) begin
        if (g * LEAK_GROUP_W + b < ACC_W) begin
          floor_bits[g*LEAK_GROUP_W+b] = floor_part[g*LEAK_GROUP_W+b];
        end
      end
    end
    return floor_bits;
  endfunction

  function automatic logic leak_step(logic signed [ACC_W-1:0] value,
                                     logic [LEAK_W-1:0] leak_shift);
    logic [ACC_W-1:0] mask;
    mask = ~({ACC_W{1'b1}} << leak_shift);
    return value[ACC_W-1] && ((value & mask) != '0);
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          leak_floor_d[p][q][t].re = leak_floor(acc_i[p][q][t].re, leak_shift_q[p][q][t][0]);
          leak_floor_d[p][q][t].im = leak_floor(acc_i[p][q][t].im, leak_shift_q[p][q][t][1]);
          leak_step_d[p][q][t][0] = leak_step(acc_i[p][q][t].re, leak_shift_q[p][q][t][0][0]);
          leak_step_d[p][q][t][1] = leak_step(acc_i[p][q][t].im, leak_shift_q[p][q][t][1][0]);
          leak_d[p][q][t].re = leak_floor_d[p][q][t].re + ACC_W'(leak_step_d[p][q][t][0]);
          leak_d[p][q][t].im = leak_floor_d[p][q][t].im + ACC_W'(leak_step_d[p][q][t][1]);
        end
      end
    end
  end

  // Taken in every clock, so that it is ready beside the gradient sum
  always_ff @(posedge clk_i) begin
    leak_floor_q <= leak_floor_d;
    leak_step_q  <= leak_step_d;
  end

  // ===========================================================================
  // Gain shift, and the leakage negated, a clock ahead of the increment
  // ===========================================================================

  function automatic logic [wsc_adapt_pkg::SHIFT_W-1:0] shift_of(logic [MU_SHIFT_W-1:0] mu);
    return (mu >= MU_SHIFT_W'(GRAD_SHIFT_BASE)) ? '0 :
        wsc_adapt_pkg::SHIFT_W'(GRAD_SHIFT_BASE - int'(mu));
  endfunction

  // Shift of the source of the sum being formed, taken with the leakage a
  // clock ahead and copied for every accumulator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
    end else begin
      shift_q <= {(NUM_POL * NUM_POL * T * 2 * GROUPS) {
                  sum_dd_i ? shift_of(mu_dd_i) : shift_of(mu_cma_i)}};
    end
  end

  // sat(Gr * 2^shift, GS_W), with the limits read from the bits that the
  // shift moves past GS_W
  localparam int unsigned SHIFT_GROUP_W = (SHIFTED_W + GROUPS - 1) / GROUPS;

  function automatic logic signed [GS_W-1:0] shifted_of(logic signed [GRAD_W-1:0] grad,
                                                      shift_copies_t shift);
    // Each copy gives its own group of the bits of a whole shift
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [SHIFTED_W-1:0] part;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [SHIFTED_W-1:0] wide;
    logic beyond;
    for (int g = 0; g < GROUPS; g++) begin
      part = SHIFTED_W'(grad) <<< shift[g];
      for (int b = 0; b < SHIFT_GROUP_W; b++) begin
        if (g * SHIFT_GROUP_W + b < SHIFTED_W) begin
          wide[g*SHIFT_GROUP_W+b] = part[g*SHIFT_GROUP_W+b];
        end
      end
    end
    beyond = (wide[SHIFTED_W-1:GS_W-1] != {(SHIFTED_W - GS_W + 1) {wide[SHIFTED_W-1]}}) ||
        (wide[SHIFTED_W-1] && wide[GS_W-2:0] == '0);
    if (beyond) begin
      return wide[SHIFTED_W-1] ? -GS_MAX : GS_MAX;
    end
    return wide[GS_W-1:0];
  endfunction

  // With ~f = -f - 1, -(f + step) is ~f + !step
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          shifted[p][q][t].re = shifted_of(grad_i[p][q][t].re, shift_q[p][q][t][0]);
          shifted[p][q][t].im = shifted_of(grad_i[p][q][t].im, shift_q[p][q][t][1]);
          leak_neg_d[p][q][t].re = ACC_W'(sum_of(~INC_SUM_W'(leak_floor_q[p][q][t].re),
                                                 INC_SUM_W'(!leak_step_q[p][q][t][0]), '0));
          leak_neg_d[p][q][t].im = ACC_W'(sum_of(~INC_SUM_W'(leak_floor_q[p][q][t].im),
                                                 INC_SUM_W'(!leak_step_q[p][q][t][1]), '0));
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

  // Taken in every clock and read only when valid
  always_ff @(posedge clk_i) begin
    shift_epoch_q <= grad_epoch_i;
    shifted_q     <= shifted;
    leak_neg_q    <= leak_neg_d;
  end

  // ===========================================================================
  // Increment: each term counts if its epoch is the one it will be written in
  // ===========================================================================

  // Both epochs are compared ahead, and the operation of this clock picks
  // one last, because it arrives late from the ports
  assign epoch_after = epoch_i + 1'b1;
  assign grad_counts = shift_valid_q &&
      (epoch_step_i ? (shift_epoch_q == epoch_after) : (shift_epoch_q == epoch_i));
  assign dpc_counts = dpc_valid_i &&
      (epoch_step_i ? (dpc_epoch_i == epoch_after) : (dpc_epoch_i == epoch_i));
  assign inc_valid_d = (grad_counts || dpc_counts) && !clear_i;

  // sat(G + D, INC_W) and sat(G, INC_W), with G = S - leak(A3), summed in
  // carry-save form and clamped from that form
  function automatic logic signed [INC_W-1:0] increment_of(logic signed [GS_W-1:0] shifted_part,
                                                         logic signed [ACC_W-1:0] leak_neg,
                                                         logic signed [ACC_W-1:0] dpc);
    save_t rows;
    // The value alone is taken, since its clamp flags are not counted
    /* verilator lint_off UNUSEDSIGNAL */
    clamp_t sum;
    /* verilator lint_on UNUSEDSIGNAL */
    rows = wsc_carry_save#(INC_SUM_W, 3)::compress(INC_SUM_W'(shifted_part), INC_SUM_W'(leak_neg),
                                                    INC_SUM_W'(dpc));
    sum = wsc_carry_save#(INC_SUM_W, 3)::clamp(rows.sum, rows.carry, INC_SUM_W'(INC_MAX));
    return sum.value[INC_W-1:0];
  endfunction

  // The sum of both terms and each term alone are formed ahead, and the
  // late counts select one of them
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          inc_t both;
          inc_t grad_only;
          inc_t dpc_only;
          both.re = increment_of(shifted_q[p][q][t].re, leak_neg_q[p][q][t].re,
                                 dpc_term_i[p][q][t].re);
          both.im = increment_of(shifted_q[p][q][t].im, leak_neg_q[p][q][t].im,
                                 dpc_term_i[p][q][t].im);
          grad_only.re = increment_of(shifted_q[p][q][t].re, leak_neg_q[p][q][t].re, '0);
          grad_only.im = increment_of(shifted_q[p][q][t].im, leak_neg_q[p][q][t].im, '0);
          dpc_only.re = INC_W'(dpc_term_i[p][q][t].re);
          dpc_only.im = INC_W'(dpc_term_i[p][q][t].im);
          inc_d[p][q][t] = !grad_counts ? dpc_only : dpc_counts ? both : grad_only;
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

  // Taken in every clock and read only when valid
  always_ff @(posedge clk_i) begin
    inc_q <= inc_d;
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

// =============================================================================
// wsc_dpc_cordic.sv: angle of X1*conj(X2) by a vectoring CORDIC
// =============================================================================

`include "wsc_assert.svh"

module wsc_dpc_cordic
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_dpc_pkg::*;
  import wsc_dpc_tables_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Block valid at clock 1, for the range checks only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                           valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Real and imaginary parts of X1*conj(X2), held at clock 2
    input  logic signed [CORDIC_DOT_W-1:0] dot_re_i,
    input  logic signed [CORDIC_DOT_W-1:0] dot_im_i,
    // Held at clock 7
    output logic        [ DPC_ANGLE_W-1:0] angle_o
);

  typedef logic signed [CORDIC_W-1:0] state_t;
  typedef logic [CORDIC_ANGLE_W-1:0] zangle_t;

  localparam zangle_t Z_START_POS = zangle_t'((1 << (CORDIC_ANGLE_W - 2)) + CORDIC_ROUND);
  localparam zangle_t Z_START_NEG = zangle_t'((3 << (CORDIC_ANGLE_W - 2)) + CORDIC_ROUND);

  logic signed [CORDIC_IN_W-1:0] in_re, in_im;
  state_t x0_d, y0_d, x0_q, y0_q;
  logic upper_d, upper_q;

  state_t x2_q, y2_q, x4_q, y4_q, x6_q, y6_q;
  zangle_t z2_q, z4_q, z6_q;
  state_t x2_d, y2_d, x4_d, y4_d, x6_d, y6_d;
  zangle_t z2_d, z4_d, z6_d;
  // The fraction bits of the last angle are dropped, the rounding being in z_0
  /* verilator lint_off UNUSEDSIGNAL */
  zangle_t z9;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DPC_ANGLE_W-1:0] angle_q;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // a + b or a - b by a parallel-prefix carry chain, with the one of the
  // negation as the carry into a bit below the operands. Synthesis builds
  // a ripple-carry adder for a plus sign, and two steps of those miss the
  // clock.
  function automatic state_t add_sub(state_t a, state_t b, logic subtract);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CORDIC_W:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = wsc_adder#(CORDIC_W + 1)::prefix_add({a, 1'b1}, {subtract ? ~b : b, subtract});
    return total[CORDIC_W:1];
  endfunction

  // One vectoring step: rotate toward y = 0
  function automatic void step(input state_t x, input state_t y, input int unsigned i,
                               output state_t x_next, output state_t y_next, output logic up);
    up     = !y[CORDIC_W-1];
    x_next = add_sub(x, y >>> i, !up);
    y_next = add_sub(y, x >>> i, up);
  endfunction

  // The second step of a clock starts from sums that are still settling,
  // so both of its directions are summed and the sign of y picks one
  function automatic void late_step(input state_t x, input state_t y, input int unsigned i,
                                    output state_t x_next, output state_t y_next, output logic up);
    state_t x_up, y_up, x_down, y_down;
    x_up   = add_sub(x, y >>> i, 1'b0);
    y_up   = add_sub(y, x >>> i, 1'b1);
    x_down = add_sub(x, y >>> i, 1'b1);
    y_down = add_sub(y, x >>> i, 1'b0);
    up     = !y[CORDIC_W-1];
    x_next = up ? x_up : x_down;
    y_next = up ? y_up : y_down;
  endfunction

  // v lies in [-2^(bits-1), 2^(bits-1)) when its bits from bits-1 up agree
  function automatic logic fits(logic signed [CORDIC_DOT_W-1:0] v, int unsigned bits);
    logic signed [CORDIC_DOT_W-1:0] top;
    top = v >>> (bits - 1);
    return top == '0 || top == '1;
  endfunction

  // Sum of +-AT_i over the steps first..first+count-1, by direction bits
  function automatic zangle_t turn(input int unsigned first, input int unsigned count,
                                   input logic [2:0] dirs);
    zangle_t total;
    total = '0;
    for (int unsigned k = 0; k < count; k++) begin
      total = dirs[k] ? total + CORDIC_ATAN[first+k] : total - CORDIC_ATAN[first+k];
    end
    return total;
  endfunction

  // The angle path adds one of the constant turns of a clock to the angle,
  // with every candidate formed in parallel with the x/y steps. The last
  // direction settles last, so it picks last.
  function automatic zangle_t advance(input zangle_t z, input int unsigned first,
                                      input int unsigned count, input logic [2:0] dirs);
    zangle_t candidate[8];
    zangle_t early[2];
    for (int unsigned c = 0; c < 8; c++) begin
      candidate[c] = z + turn(first, count, 3'(c));
    end
    for (int unsigned last = 0; last < 2; last++) begin
      logic [2:0] index;
      index = dirs;
      index[count-1] = last[0];
      early[last] = candidate[index];
    end
    return early[dirs[count-1]];
  endfunction

  // ===========================================================================
  // Clock 2: range shift and quarter-turn start
  // ===========================================================================

  always_comb begin
    logic narrow, middle;
    narrow = fits(dot_re_i, CORDIC_IN_W) && fits(dot_im_i, CORDIC_IN_W);
    middle = fits(dot_re_i, CORDIC_IN_W + CORDIC_SHIFT_1) &&
        fits(dot_im_i, CORDIC_IN_W + CORDIC_SHIFT_1);
    if (narrow) begin
      in_re = dot_re_i[CORDIC_IN_W-1:0];
      in_im = dot_im_i[CORDIC_IN_W-1:0];
    end else if (middle) begin
      in_re = dot_re_i[CORDIC_IN_W+CORDIC_SHIFT_1-1:CORDIC_SHIFT_1];
      in_im = dot_im_i[CORDIC_IN_W+CORDIC_SHIFT_1-1:CORDIC_SHIFT_1];
    end else begin
      in_re = dot_re_i[CORDIC_IN_W+CORDIC_SHIFT_2-1:CORDIC_SHIFT_2];
      in_im = dot_im_i[CORDIC_IN_W+CORDIC_SHIFT_2-1:CORDIC_SHIFT_2];
    end

    // Quarter turn by inversion, which is -v - 1 and needs no adder
    upper_d = !in_im[CORDIC_IN_W-1];
    if (upper_d) begin
      x0_d = CORDIC_W'(in_im);
      y0_d = ~CORDIC_W'(in_re);
    end else begin
      x0_d = ~CORDIC_W'(in_im);
      y0_d = CORDIC_W'(in_re);
    end
  end

  always_ff @(posedge clk_i) begin
    x0_q    <= x0_d;
    y0_q    <= y0_d;
    upper_q <= upper_d;
  end

  // ===========================================================================
  // Clocks 3 to 5: two steps a clock
  // ===========================================================================

  always_comb begin
    state_t x_mid, y_mid;
    logic [2:0] dirs;
    zangle_t z0;

    z0   = upper_q ? Z_START_POS : Z_START_NEG;
    dirs = '0;
    step(x0_q, y0_q, 0, x_mid, y_mid, dirs[0]);
    late_step(x_mid, y_mid, 1, x2_d, y2_d, dirs[1]);
    z2_d = advance(z0, 0, 2, dirs);

    dirs = '0;
    step(x2_q, y2_q, 2, x_mid, y_mid, dirs[0]);
    late_step(x_mid, y_mid, 3, x4_d, y4_d, dirs[1]);
    z4_d = advance(z2_q, 2, 2, dirs);

    dirs = '0;
    step(x4_q, y4_q, 4, x_mid, y_mid, dirs[0]);
    late_step(x_mid, y_mid, 5, x6_d, y6_d, dirs[1]);
    z6_d = advance(z4_q, 4, 2, dirs);
  end

  always_ff @(posedge clk_i) begin
    x2_q <= x2_d;
    y2_q <= y2_d;
    z2_q <= z2_d;
    x4_q <= x4_d;
    y4_q <= y4_d;
    z4_q <= z4_d;
    x6_q <= x6_d;
    y6_q <= y6_d;
    z6_q <= z6_d;
  end

  // ===========================================================================
  // Clock 6: steps 6 and 7, last direction and the 12-bit angle
  // ===========================================================================

  always_comb begin
    state_t x_mid, y_mid, y_up, y_down;
    logic [2:0] dirs;

    // Only the sign of the last y is needed, for both directions of step 7
    dirs = '0;
    step(x6_q, y6_q, 6, x_mid, y_mid, dirs[0]);
    dirs[1] = !y_mid[CORDIC_W-1];
    y_up    = add_sub(y_mid, x_mid >>> 7, 1'b1);
    y_down  = add_sub(y_mid, x_mid >>> 7, 1'b0);
    dirs[2] = dirs[1] ? !y_up[CORDIC_W-1] : !y_down[CORDIC_W-1];
    z9      = advance(z6_q, 6, 3, dirs);
  end

  always_ff @(posedge clk_i) begin
    angle_q <= z9[CORDIC_ANGLE_W-1:CORDIC_FRAC];
  end

  assign angle_o = angle_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_angle_bits, CORDIC_ANGLE_W - CORDIC_FRAC == DPC_ANGLE_W)
  `WSC_ASSERT_STATIC(g_steps, CORDIC_STEPS == 9)

`ifndef SYNTHESIS
  // x only grows from a non-negative start and bounds |y|, and it stays
  // below 2^17 by the step gain, so a wrap would show as a negative x
  logic [BLIND_ANGLE_CLK-1:2] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[BLIND_ANGLE_CLK-2:2], valid_i};
    end
  end

  `WSC_ASSERT(a_x0_positive, valid_q[3] |-> !x0_q[CORDIC_W-1], clk_i, rst_ni)
  `WSC_ASSERT(
      a_x_no_wrap,
      (!valid_q[4] || !x2_q[CORDIC_W-1]) && (!valid_q[5] || !x4_q[CORDIC_W-1]) && (!valid_q[6] || !x6_q[CORDIC_W-1]),
      clk_i, rst_ni)
`endif

endmodule

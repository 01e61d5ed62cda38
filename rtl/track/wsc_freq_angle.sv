// =============================================================================
// wsc_freq_angle.sv: sequential CORDIC angle of a window sum
// =============================================================================

`include "wsc_assert.svh"

module wsc_freq_angle
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_track_tables_pkg::*;
#(
    parameter int unsigned SUM_W = 32
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    // Clock E: window result
    input  logic                           start_i,
    input  logic signed [       SUM_W-1:0] sum_re_i,
    input  logic signed [       SUM_W-1:0] sum_im_i,
    // Clock E + 16: angle, 2^16 per turn
    output logic                           angle_valid_o,
    output logic signed [FREQ_ANGLE_W-1:0] angle_o
);

  localparam int unsigned NORM_W = 16;
  localparam int unsigned XY_W = NORM_W + 2;
  localparam int unsigned ITER_W = $clog2(CORDIC_ITERATIONS);
  localparam int unsigned GAP = CORDIC_ITERATIONS + 1;
  localparam int unsigned GAP_W = $clog2(GAP + 1);
  localparam int unsigned SHIFT_W = $clog2(SUM_W) + 2;
  localparam int unsigned SIGN_BITS = SUM_W - 1;
  // Copies of the iteration and direction registers, one for the update of
  // each of x, y and z
  localparam int unsigned COPIES = 3;
  localparam int unsigned FOR_X = 0;
  localparam int unsigned FOR_Y = 1;
  localparam int unsigned FOR_Z = 2;
  localparam logic signed [SHIFT_W-1:0] SHIFT_MIN = -SHIFT_W'(signed'(NORM_W - 1));
  localparam logic signed [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(signed'(SUM_W - NORM_W));
  localparam logic [FREQ_ANGLE_W-1:0] HALF_TURN = {1'b1, (FREQ_ANGLE_W - 1)'(0)};

  typedef logic signed [XY_W-1:0] xy_t;
  typedef wsc_carry_save#(XY_W, 3)::save_t xy_save_t;

  logic [GAP_W-1:0] gap_d, gap_q;
  logic accept;

  logic [SIGN_BITS-1:0] same_sign;
  logic [SIGN_BITS:0] select_d, select_q;
  logic norm_valid_q;
  logic signed [SUM_W-1:0] sum_re_q, sum_im_q;
  logic signed [NORM_W-1:0] norm_re, norm_im;

  xy_t x_d, x_q, y_d, y_q;
  logic [FREQ_ANGLE_W-1:0] z_d, z_q;
  logic [ITER_W-1:0] iter_d, iter_q;
  logic [CORDIC_ITERATIONS-1:0] step_d;
  logic [COPIES-1:0][CORDIC_ITERATIONS-1:0] step_q;
  xy_t x_shifted, y_shifted;
  xy_t x_plus, x_minus, y_plus, y_minus;
  logic [FREQ_ANGLE_W-1:0] z_plus, z_minus;
  logic [FREQ_ANGLE_W-1:0] atan;
  logic half_turn;
  logic y_negative_d;
  logic [COPIES-1:0] y_negative_q;
  logic half_d, half_q;
  logic run_d, run_q;
  logic done_d, done_q;

  // ===========================================================================
  // Clock E: acceptance and normalization shift
  // ===========================================================================

  assign accept = start_i && (sum_re_i != '0 || sum_im_i != '0) && gap_q >= GAP_W'(GAP);

  always_comb begin
    gap_d = gap_q;
    if (clear_i) begin
      gap_d = GAP_W'(GAP);
    end else if (accept) begin
      gap_d = GAP_W'(1);
    end else if (gap_q < GAP_W'(GAP)) begin
      gap_d = gap_q + GAP_W'(1);
    end
  end

  // The shift is the index of the highest bit that differs from the sign
  // in either component, plus 2, less the normalized width. The one-hot of
  // that bit, with a last bit for none, selects the normalized vector
  // directly, because a shifter on a count builds nets of high fan-out.
  always_comb begin
    logic [SIGN_BITS-1:0] differ, above;
    for (int j = 0; j < SIGN_BITS; j++) begin
      same_sign[j] = (sum_re_i[j] == sum_re_i[SUM_W-1]) && (sum_im_i[j] == sum_im_i[SUM_W-1]);
    end
    differ = ~same_sign;

    // Any differing bit at j or above
    above  = differ;
    for (int span = 1; span < SIGN_BITS; span = 2 * span) begin
      for (int j = 0; j < SIGN_BITS; j++) begin
        if (j + span < SIGN_BITS) begin
          above[j] = above[j] | above[j+span];
        end
      end
    end

    for (int j = 0; j < SIGN_BITS; j++) begin
      select_d[j] = differ[j] && (j + 1 == SIGN_BITS || !above[j+1]);
    end
    select_d[SIGN_BITS] = !above[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q        <= GAP_W'(GAP);
      norm_valid_q <= 1'b0;
    end else begin
      gap_q        <= gap_d;
      norm_valid_q <= accept && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    select_q <= select_d;
    sum_re_q <= sum_re_i;
    sum_im_q <= sum_im_i;
  end

  // ===========================================================================
  // Clock E + 1: normalization and half turn
  // ===========================================================================

  always_comb begin
    norm_re = '0;
    norm_im = '0;
    for (int j = 0; j <= SIGN_BITS; j++) begin
      int shift;
      shift = j < SIGN_BITS ? j + 2 - NORM_W : 1 - NORM_W;
      if (select_q[j]) begin
        if (shift >= 0) begin
          norm_re |= NORM_W'(sum_re_q >>> shift);
          norm_im |= NORM_W'(sum_im_q >>> shift);
        end else begin
          norm_re |= NORM_W'(sum_re_q <<< (-shift));
          norm_im |= NORM_W'(sum_im_q <<< (-shift));
        end
      end
    end
  end

  // Normalization keeps the sign of each component
  assign half_turn = sum_re_q < 0;

  // ===========================================================================
  // Clocks E + 2 to E + 15: iterations
  // ===========================================================================

  // a + b + extra, or a - b as a + ~b + 1, through one row of full adders
  // and the prefix adder
  function automatic xy_t add_xy(xy_t a, xy_t b, logic subtract, logic [1:0] extra);
    xy_save_t partial;
    partial = wsc_carry_save#(XY_W, 3)::compress(a, subtract ? ~b : b,
                                                 subtract ? XY_W'(1) : XY_W'(extra));
    return wsc_adder#(XY_W)::prefix_add(partial.sum, partial.carry);
  endfunction

  // The iteration is also held one-hot, in one copy for each update, so that
  // the shifts and the table are AND-OR selects of low fan-out instead of
  // multiplexers on the count
  always_comb begin
    x_shifted = '0;
    y_shifted = '0;
    atan      = '0;
    for (int i = 0; i < CORDIC_ITERATIONS; i++) begin
      if (step_q[FOR_Y][i]) begin
        x_shifted |= x_q >>> i;
      end
      if (step_q[FOR_X][i]) begin
        y_shifted |= y_q >>> i;
      end
      if (step_q[FOR_Z][i]) begin
        atan |= CORDIC_ATAN[i];
      end
    end
  end

  // The half turn inverts the vector and leaves the +1 of each negation
  // pending, so that no adder follows the normalization shift. Iteration 0
  // adds it back: the two +1 cancel in the difference and come to +2 in the
  // sum. The sign of the true y is kept in a register of its own, because
  // an inverted zero reads as negative, and because the direction of every
  // iteration then comes from a register of low fan-out.

  // Both directions are summed, and the direction selects at the end, so
  // that its register drives no adder input
  assign x_plus  = add_xy(x_q, y_shifted, 1'b0, {half_q, 1'b0});
  assign x_minus = add_xy(x_q, y_shifted, 1'b1, 2'd0);
  assign y_plus  = add_xy(y_q, x_shifted, 1'b0, {half_q, 1'b0});
  assign y_minus = add_xy(y_q, x_shifted, 1'b1, 2'd0);
  assign z_plus  = FREQ_ANGLE_W'(add_xy(XY_W'(z_q), XY_W'(atan), 1'b0, 2'd0));
  assign z_minus = FREQ_ANGLE_W'(add_xy(XY_W'(z_q), XY_W'(atan), 1'b1, 2'd0));

  always_comb begin
    x_d          = x_q;
    y_d          = y_q;
    z_d          = z_q;
    y_negative_d = y_negative_q[FOR_Y];
    half_d       = half_q;
    iter_d       = iter_q;
    step_d       = step_q[FOR_Z];
    run_d        = run_q;
    done_d       = 1'b0;
    if (norm_valid_q) begin
      iter_d = '0;
      step_d = CORDIC_ITERATIONS'(1);
      run_d  = 1'b1;
      half_d = half_turn;
      if (half_turn) begin
        x_d          = XY_W'(~norm_re);
        y_d          = XY_W'(~norm_im);
        z_d          = HALF_TURN;
        y_negative_d = sum_im_q >= 0 && norm_im != '0;
      end else begin
        x_d          = XY_W'(norm_re);
        y_d          = XY_W'(norm_im);
        z_d          = '0;
        y_negative_d = sum_im_q < 0;
      end
    end else if (run_q) begin
      x_d          = y_negative_q[FOR_X] ? x_minus : x_plus;
      y_d          = y_negative_q[FOR_Y] ? y_plus : y_minus;
      z_d          = y_negative_q[FOR_Z] ? z_minus : z_plus;
      half_d       = 1'b0;
      y_negative_d = y_d < 0;
      iter_d       = iter_q + ITER_W'(1);
      step_d       = step_q[FOR_Z] << 1;
      if (iter_q == ITER_W'(CORDIC_ITERATIONS - 1)) begin
        run_d  = 1'b0;
        done_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      done_q <= 1'b0;
      iter_q <= '0;
      step_q <= '0;
      half_q <= 1'b0;
    end else if (clear_i) begin
      run_q  <= 1'b0;
      done_q <= 1'b0;
      iter_q <= '0;
      step_q <= '0;
      half_q <= 1'b0;
    end else begin
      run_q  <= run_d;
      done_q <= done_d;
      iter_q <= iter_d;
      step_q <= {COPIES{step_d}};
      half_q <= half_d;
    end
  end

  always_ff @(posedge clk_i) begin
    x_q          <= x_d;
    y_q          <= y_d;
    z_q          <= z_d;
    y_negative_q <= {COPIES{y_negative_d}};
  end

  assign angle_valid_o = done_q;
  assign angle_o       = z_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_sum_width, SUM_W > NORM_W && SUM_W <= 48)
  `WSC_ASSERT_STATIC(s_iterations, CORDIC_ITERATIONS <= (1 << ITER_W) && GAP < (1 << GAP_W))

  `WSC_COVER(c_result_dropped, start_i && !accept && (sum_re_i != '0 || sum_im_i != '0), clk_i,
             rst_ni)
  `WSC_COVER(c_half_turn, norm_valid_q && norm_re < 0, clk_i, rst_ni)

  `WSC_ASSERT_KNOWN(a_angle_valid_known, angle_valid_o, clk_i, rst_ni)
  `WSC_ASSERT(a_start_known, start_i |-> !$isunknown({sum_re_i, sum_im_i}), clk_i, rst_ni)
  `WSC_ASSERT(a_angle_known, angle_valid_o |-> !$isunknown(angle_o), clk_i, rst_ni)
  `WSC_ASSERT(a_no_overlap, !(norm_valid_q && run_q), clk_i, rst_ni)
  `WSC_ASSERT(a_direction, run_q && !half_q |-> y_negative_q == {COPIES{y_q < 0}}, clk_i, rst_ni)
  `WSC_ASSERT(a_pending_first, half_q |-> run_q && iter_q == '0, clk_i, rst_ni)
  `WSC_ASSERT(a_step_one_hot, run_q |-> step_q == {COPIES{CORDIC_ITERATIONS'(1) << iter_q}}, clk_i,
              rst_ni)
  `WSC_ASSERT(a_select_one_hot, norm_valid_q |-> $onehot(select_q), clk_i, rst_ni)
  `WSC_ASSERT(a_sign_kept,
              norm_valid_q |-> (norm_re < 0) == (sum_re_q < 0) && (norm_im < 0) == (sum_im_q < 0),
              clk_i, rst_ni)

`ifndef SYNTHESIS
  // Reference shift: the sum width less the redundant sign bits of the
  // worse component, less the normalized width
  logic signed [SHIFT_W-1:0] check_shift_d, check_shift_q;

  always_comb begin
    int unsigned redundant;
    logic found;
    redundant = 0;
    found     = 1'b0;
    for (int j = SUM_W - 2; j >= 0; j--) begin
      if (!found && same_sign[j]) begin
        redundant++;
      end else begin
        found = 1'b1;
      end
    end
    check_shift_d = SHIFT_W'(SUM_W - NORM_W) - SHIFT_W'(redundant);
  end

  always_ff @(posedge clk_i) begin
    check_shift_q <= check_shift_d;
  end

  `WSC_ASSERT(a_shift_range,
              norm_valid_q |-> (check_shift_q >= SHIFT_MIN && check_shift_q <= SHIFT_MAX), clk_i,
              rst_ni)
  `WSC_ASSERT(
      a_select_matches,
      norm_valid_q |-> select_q == (check_shift_q == SHIFT_MIN ? (SIGN_BITS + 1)'(1) << SIGN_BITS : (SIGN_BITS + 1)'(1) << (check_shift_q + SHIFT_W'(NORM_W - 2))),
      clk_i, rst_ni)
  // The normalized vector fills the width without losing its top bits
  `WSC_ASSERT(
      a_norm_fits,
      norm_valid_q |-> (SUM_W'(norm_re) == (check_shift_q >= 0 ? sum_re_q >>> check_shift_q : sum_re_q <<< (-check_shift_q)) && SUM_W'(norm_im) == (check_shift_q >= 0 ? sum_im_q >>> check_shift_q : sum_im_q <<< (-check_shift_q))),
      clk_i, rst_ni)
  `WSC_ASSERT(a_xy_bounded, run_q |-> (x_q >= 0 && x_q < xy_t'(1 << (XY_W - 1)) - xy_t'(1024)),
              clk_i, rst_ni)
`endif

endmodule

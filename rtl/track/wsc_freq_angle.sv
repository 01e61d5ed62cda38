// =============================================================================
// wsc_freq_angle.sv: sequential CORDIC angle of a window sum
// =============================================================================

`include "wsc_assert.svh"

module wsc_freq_angle
  import wsc_pkg::*;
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
  localparam logic signed [SHIFT_W-1:0] SHIFT_MIN = -SHIFT_W'(signed'(NORM_W - 1));
  localparam logic signed [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(signed'(SUM_W - NORM_W));
  localparam logic [FREQ_ANGLE_W-1:0] HALF_TURN = {1'b1, (FREQ_ANGLE_W - 1)'(0)};

  typedef logic signed [XY_W-1:0] xy_t;

  logic [GAP_W-1:0] gap_d, gap_q;
  logic accept;

  logic [SUM_W-2:0] same_sign;
  logic signed [SHIFT_W-1:0] shift_d, shift_q;
  logic norm_valid_q;
  logic signed [SUM_W-1:0] sum_re_q, sum_im_q;
  logic signed [NORM_W-1:0] norm_re, norm_im;

  xy_t x_d, x_q, y_d, y_q;
  logic [FREQ_ANGLE_W-1:0] z_d, z_q;
  logic [ITER_W-1:0] iter_d, iter_q;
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

  // The shift is the sum width less the redundant sign bits of the worse
  // component, less the normalized width.
  always_comb begin
    int unsigned redundant;
    logic found;
    for (int j = 0; j < SUM_W - 1; j++) begin
      same_sign[j] = (sum_re_i[j] == sum_re_i[SUM_W-1]) && (sum_im_i[j] == sum_im_i[SUM_W-1]);
    end
    redundant = 0;
    found     = 1'b0;
    for (int j = SUM_W - 2; j >= 0; j--) begin
      if (!found && same_sign[j]) begin
        redundant++;
      end else begin
        found = 1'b1;
      end
    end
    shift_d = SHIFT_W'(SUM_W - NORM_W) - SHIFT_W'(redundant);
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
    shift_q  <= shift_d;
    sum_re_q <= sum_re_i;
    sum_im_q <= sum_im_i;
  end

  // ===========================================================================
  // Clock E + 1: normalization and half turn
  // ===========================================================================

  always_comb begin
    if (shift_q >= 0) begin
      norm_re = NORM_W'(sum_re_q >>> shift_q);
      norm_im = NORM_W'(sum_im_q >>> shift_q);
    end else begin
      norm_re = NORM_W'(sum_re_q <<< (-shift_q));
      norm_im = NORM_W'(sum_im_q <<< (-shift_q));
    end
  end

  // ===========================================================================
  // Clocks E + 2 to E + 15: iterations
  // ===========================================================================

  always_comb begin
    x_d    = x_q;
    y_d    = y_q;
    z_d    = z_q;
    iter_d = iter_q;
    run_d  = run_q;
    done_d = 1'b0;
    if (norm_valid_q) begin
      iter_d = '0;
      run_d  = 1'b1;
      if (norm_re < 0) begin
        x_d = -XY_W'(norm_re);
        y_d = -XY_W'(norm_im);
        z_d = HALF_TURN;
      end else begin
        x_d = XY_W'(norm_re);
        y_d = XY_W'(norm_im);
        z_d = '0;
      end
    end else if (run_q) begin
      if (y_q >= 0) begin
        x_d = x_q + (y_q >>> iter_q);
        y_d = y_q - (x_q >>> iter_q);
        z_d = z_q + CORDIC_ATAN[iter_q];
      end else begin
        x_d = x_q - (y_q >>> iter_q);
        y_d = y_q + (x_q >>> iter_q);
        z_d = z_q - CORDIC_ATAN[iter_q];
      end
      iter_d = iter_q + ITER_W'(1);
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
    end else if (clear_i) begin
      run_q  <= 1'b0;
      done_q <= 1'b0;
      iter_q <= '0;
    end else begin
      run_q  <= run_d;
      done_q <= done_d;
      iter_q <= iter_d;
    end
  end

  always_ff @(posedge clk_i) begin
    x_q <= x_d;
    y_q <= y_d;
    z_q <= z_d;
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
  `WSC_ASSERT(a_shift_range, norm_valid_q |-> (shift_q >= SHIFT_MIN && shift_q <= SHIFT_MAX),
              clk_i, rst_ni)

`ifndef SYNTHESIS
  // The normalized vector fills the width without losing its top bits
  `WSC_ASSERT(
      a_norm_fits,
      norm_valid_q |-> (SUM_W'(norm_re) == (shift_q >= 0 ? sum_re_q >>> shift_q : sum_re_q <<< (-shift_q)) && SUM_W'(norm_im) == (shift_q >= 0 ? sum_im_q >>> shift_q : sum_im_q <<< (-shift_q))),
      clk_i, rst_ni)
  `WSC_ASSERT(a_xy_bounded, run_q |-> (x_q >= 0 && x_q < xy_t'(1 << (XY_W - 1)) - xy_t'(1024)),
              clk_i, rst_ni)
`endif

endmodule

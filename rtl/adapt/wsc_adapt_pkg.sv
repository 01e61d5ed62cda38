// =============================================================================
// wsc_adapt_pkg.sv: widths, timing and helpers of the adaptation loop
// =============================================================================

// Each unit of the loop uses its own subset of these constants
/* verilator lint_off UNUSEDPARAM */
package wsc_adapt_pkg;

  import wsc_pkg::*;

  // ===========================================================================
  // Timing, in clocks after the butterfly output clock of a block
  // ===========================================================================

  // Errors of the block are held in the blind error output register
  localparam int unsigned BLIND_LAT = 7;
  // Gradient products, then the sum over the selected symbols
  localparam int unsigned PRODUCT_CLK = BLIND_LAT;
  localparam int unsigned SUM_CLK = PRODUCT_CLK + 1;

  // ===========================================================================
  // Blind error widths
  // ===========================================================================

  localparam int unsigned RING_MAX = RINGS_QAM64;
  localparam int unsigned SQUARE_W = 2 * X_W - 1;
  localparam int unsigned POWER_W = SQUARE_W + 1;
  localparam int unsigned DIFF_W = POWER_W + 1;
  localparam int unsigned MAG_W = POWER_W;
  localparam int unsigned DELTA_RND_SHIFT = RING_FRAC - DELTA_P_FRAC;
  localparam int unsigned DELTA_RND_W = DIFF_W - DELTA_RND_SHIFT + 1;
  localparam int unsigned ERR_PROD_W = DELTA_P_W + X_W;
  localparam int unsigned ERR_SHIFT = DELTA_P_FRAC;
  localparam int unsigned ERR_RND_W = ERR_PROD_W - ERR_SHIFT + 1;

  // ===========================================================================
  // Gradient widths
  // ===========================================================================

  localparam int unsigned GRAD_PROD_W = ERR_W + SAMPLE_W;
  localparam int unsigned GRAD_W = GRAD_PROD_W + 3;
  localparam int unsigned UPDATE_W = GRAD_W + GRAD_SHIFT_BASE + 2;
  localparam int unsigned COEF_RND_W = ACC_W - ACC_TO_COEF + 1;

  // Rotation: 16-bit phasor with unity at 2^ROT_FRAC
  localparam int unsigned ROT_FRAC = 15;
  localparam int unsigned ROT_PROD_W = ACC_W + ROT_PHASOR_W;
  localparam int unsigned ROT_SUM_W = ROT_PROD_W + 1;
  localparam int unsigned ROT_RND_W = ROT_SUM_W - ROT_FRAC + 1;

  localparam logic signed [ACC_W-1:0] ACC_MAX = ACC_W'((1 << (ACC_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] ACC_MIN = -ACC_MAX;
  localparam logic signed [ACC_W-1:0] ACC_UNITY = ACC_W'(1 << ACC_FRAC);
  localparam logic signed [COEF_W-1:0] COEF_MAX = COEF_W'((1 << (COEF_W - 1)) - 1);
  localparam logic signed [COEF_W-1:0] COEF_MIN = -COEF_MAX;
  // Most negative codes, which symmetric saturation never produces
  localparam logic [ACC_W-1:0] ACC_WRAP = {1'b1, (ACC_W - 1)'(0)};
  localparam logic [COEF_W-1:0] COEF_WRAP = {1'b1, (COEF_W - 1)'(0)};

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic signed [GRAD_W-1:0] re;
    logic signed [GRAD_W-1:0] im;
  } grad_t;

  // The four real products of e * conj(R)
  typedef struct packed {
    logic signed [GRAD_PROD_W-1:0] re_re;
    logic signed [GRAD_PROD_W-1:0] im_im;
    logic signed [GRAD_PROD_W-1:0] im_re;
    logic signed [GRAD_PROD_W-1:0] re_im;
  } grad_prod_t;

  typedef struct packed {
    logic signed [ROT_PHASOR_W-1:0] cos;
    logic signed [ROT_PHASOR_W-1:0] sin;
  } rot_phasor_t;

  // The four real products of an accumulator and a phasor
  typedef struct packed {
    logic signed [ROT_PROD_W-1:0] re_cos;
    logic signed [ROT_PROD_W-1:0] im_sin;
    logic signed [ROT_PROD_W-1:0] re_sin;
    logic signed [ROT_PROD_W-1:0] im_cos;
  } rot_prod_t;

  typedef struct packed {
    logic signed [ROT_RND_W-1:0] re;
    logic signed [ROT_RND_W-1:0] im;
  } rot_rnd_t;

  // ===========================================================================
  // Symmetric saturation
  // ===========================================================================

  function automatic logic signed [ACC_W-1:0] sat_update(logic signed [UPDATE_W-1:0] value);
    if (value > UPDATE_W'(ACC_MAX)) begin
      return ACC_MAX;
    end
    if (value < UPDATE_W'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return value[ACC_W-1:0];
  endfunction

  function automatic logic signed [ACC_W-1:0] sat_rotation(logic signed [ROT_RND_W-1:0] value);
    if (value > ROT_RND_W'(ACC_MAX)) begin
      return ACC_MAX;
    end
    if (value < ROT_RND_W'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return value[ACC_W-1:0];
  endfunction

  function automatic logic signed [ACC_W-1:0] sat_negate(logic signed [ACC_W-1:0] value);
    logic signed [ACC_W:0] negated;
    negated = -(ACC_W + 1)'(value);
    if (negated > (ACC_W + 1)'(ACC_MAX)) begin
      return ACC_MAX;
    end
    if (negated < (ACC_W + 1)'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return negated[ACC_W-1:0];
  endfunction

  function automatic logic signed [COEF_W-1:0] sat_coef(logic signed [COEF_W-1:0] value);
    return (value < COEF_MIN) ? COEF_MIN : value;
  endfunction

  // sat(rnd(acc, 14), 12)
  function automatic logic signed [COEF_W-1:0] acc_to_coef(logic signed [ACC_W-1:0] value);
    logic signed [COEF_RND_W-1:0] rounded;
    rounded = COEF_RND_W'((ACC_W + 1)'(value) + (ACC_W + 1)'(1 << (ACC_TO_COEF - 1)) >>>
                          ACC_TO_COEF);
    if (rounded > COEF_RND_W'(COEF_MAX)) begin
      return COEF_MAX;
    end
    if (rounded < COEF_RND_W'(COEF_MIN)) begin
      return COEF_MIN;
    end
    return rounded[COEF_W-1:0];
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */

// =============================================================================
// wsc_adapt_pkg.sv: widths, timing and helpers of the adaptation loop
// =============================================================================

// Each unit of the loop uses its own subset of these constants
/* verilator lint_off UNUSEDPARAM */
package wsc_adapt_pkg;

  import wsc_pkg::*;
  import wsc_arith_pkg::*;

  // ===========================================================================
  // Timing, in clocks after the butterfly output clock of a block
  // ===========================================================================

  // Errors of the block are held in the blind error output register
  localparam int unsigned BLIND_LAT = 8;
  // Errors of the block are held in the decision-directed output register
  localparam int unsigned DD_LAT = 9;
  // Phase difference of the block is held in the blind error output register
  localparam int unsigned DPC_LAT = 10;
  // Clocks from the errors that the products take to the update clock
  localparam int unsigned GRAD_STAGES = 4;
  // Clocks from the phase difference to the update clock
  localparam int unsigned DPC_STAGES = 3;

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
  localparam int unsigned SHIFT_W = $clog2(GRAD_SHIFT_BASE + 1);
  localparam int unsigned SHIFTED_W = GRAD_W + GRAD_SHIFT_BASE;
  // Increment: sat(G + D, INC_W); a larger increment saturates the
  // accumulator anyway, and so does a shifted gradient past GS_W
  localparam int unsigned INC_W = ACC_W + 1;
  localparam int unsigned GS_W = INC_W + 1;
  localparam int unsigned NET_W = GS_W + 1;
  localparam int unsigned INC_SUM_W = NET_W + 1;
  localparam int unsigned UPDATE_W = INC_W + 1;
  localparam int unsigned COEF_RND_W = ACC_W - ACC_TO_COEF + 1;

  // DPC term: dphi times the accumulator's top bits, rounded by MU_DPC
  localparam int unsigned DPC_A_SHIFT = 10;
  localparam int unsigned DPC_A_W = ACC_W - DPC_A_SHIFT;
  localparam int unsigned DPC_PROD_W = DPC_SUM_W + DPC_A_W;
  localparam int unsigned DPC_RND_W = DPC_PROD_W + 1;

  // Rotation: 16-bit phasor with unity at 2^ROT_FRAC
  localparam int unsigned ROT_FRAC = 15;
  localparam int unsigned ROT_PROD_W = ACC_W + ROT_PHASOR_W;
  localparam int unsigned ROT_SUM_W = ROT_PROD_W + 1;
  localparam int unsigned ROT_RND_W = ROT_SUM_W - ROT_FRAC + 1;

  localparam logic signed [ACC_W-1:0] ACC_MAX = ACC_W'((1 << (ACC_W - 1)) - 1);
  localparam logic signed [INC_W-1:0] INC_MAX = INC_W'((1 << (INC_W - 1)) - 1);
  localparam logic signed [GS_W-1:0] GS_MAX = GS_W'((1 << (GS_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] ACC_MIN = -ACC_MAX;
  localparam logic signed [ACC_W-1:0] ACC_UNITY = ACC_W'(1 << ACC_FRAC);
  localparam logic signed [COEF_W-1:0] COEF_MAX = COEF_W'((1 << (COEF_W - 1)) - 1);
  localparam logic signed [COEF_W-1:0] COEF_MIN = -COEF_MAX;
  // Most negative codes, which symmetric saturation never produces
  localparam logic [ACC_W-1:0] ACC_WRAP = {1'b1, (ACC_W - 1)'(0)};
  localparam logic [INC_W-1:0] INC_WRAP = {1'b1, (INC_W - 1)'(0)};
  localparam logic [GS_W-1:0] GS_WRAP = {1'b1, (GS_W - 1)'(0)};
  localparam logic [COEF_W-1:0] COEF_WRAP = {1'b1, (COEF_W - 1)'(0)};

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic signed [GRAD_W-1:0] re;
    logic signed [GRAD_W-1:0] im;
  } grad_t;

  // A sample of R recoded as the multiplier of the gradient products
  localparam int unsigned SAMPLE_DIGITS = booth_rows(SAMPLE_W) - 1;

  typedef struct packed {
    booth_digit_t [SAMPLE_DIGITS-1:0] re;
    booth_digit_t [SAMPLE_DIGITS-1:0] im;
  } sample_digits_t;

  typedef struct packed {
    logic signed [GS_W-1:0] re;
    logic signed [GS_W-1:0] im;
  } shifted_t;

  typedef struct packed {
    logic signed [INC_W-1:0] re;
    logic signed [INC_W-1:0] im;
  } inc_t;

  // Upper bits floor(A / 2^10) of an accumulator, the DPC multiplicand
  typedef struct packed {
    logic signed [DPC_A_W-1:0] re;
    logic signed [DPC_A_W-1:0] im;
  } dpc_acc_t;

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

  function automatic logic signed [ACC_W-1:0] sat_rotation(logic signed [ROT_RND_W-1:0] value);
    if (value > ROT_RND_W'(ACC_MAX)) begin
      return ACC_MAX;
    end
    if (value < ROT_RND_W'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return value[ACC_W-1:0];
  endfunction

  // Only the most negative code has no negation in ACC_W bits
  function automatic logic signed [ACC_W-1:0] sat_negate(logic signed [ACC_W-1:0] value);
    return (value == ACC_WRAP) ? ACC_MAX : wsc_adder#(ACC_W)::negate(value);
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

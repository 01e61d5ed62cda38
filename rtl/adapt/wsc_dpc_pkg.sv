// =============================================================================
// wsc_dpc_pkg.sv: widths and timing of the differential phase units
// =============================================================================

// Each unit uses its own subset of these constants
/* verilator lint_off UNUSEDPARAM */
package wsc_dpc_pkg;

  import wsc_pkg::*;

  // ===========================================================================
  // Timing, in clocks after the butterfly output clock of a block
  // ===========================================================================

  localparam int unsigned BLIND_ANGLE_CLK = 6;
  localparam int unsigned BLIND_PAIR_LAT = 7;
  localparam int unsigned BLIND_DPC_LAT = 9;

  // ===========================================================================
  // Phase difference
  // ===========================================================================

  // X1*conj(X2): exact products and sums
  localparam int unsigned CORDIC_PROD_W = 2 * X_W - 1;
  localparam int unsigned CORDIC_DOT_W = CORDIC_PROD_W + 1;

  // CORDIC: 16-bit input after the range shift, 18-bit state
  localparam int unsigned CORDIC_IN_W = 16;
  localparam int unsigned CORDIC_W = CORDIC_IN_W + 2;
  localparam int unsigned CORDIC_SHIFT_1 = 4;
  localparam int unsigned CORDIC_SHIFT_2 = 8;
  localparam int unsigned CORDIC_ROUND = 8;
  localparam int unsigned CORDIC_FRAC = 4;

  // Differences modulo a quarter turn
  localparam int unsigned DPC_DIFF_W = DPC_ANGLE_W - 2;
  localparam int unsigned DPC_MAG_W = DPC_DIFF_W;

  // Weight by the ring powers: unity 64, clamped at 255
  localparam int unsigned DPC_WEIGHT_W = 8;
  localparam int unsigned DPC_WEIGHT_FRAC = 6;
  localparam int unsigned DPC_WEIGHT_ONE = 1 << DPC_WEIGHT_FRAC;
  localparam int unsigned DPC_POWER_PROD_W = 2 * RING_W;
  localparam int unsigned DPC_WEIGHT_SHIFT = 2 * RING_FRAC - DPC_WEIGHT_FRAC;
  localparam int unsigned DPC_TERM_W = DPC_DIFF_W + DPC_WEIGHT_W + 1;

  // ===========================================================================
  // False-lock search
  // ===========================================================================

  // Offsets of every format lie on a grid of 64 points, 16 binary angles apart
  localparam int unsigned FLS_GRID = 64;
  localparam int unsigned FLS_GRID_W = 6;
  localparam int unsigned FLS_GRID_STEP_W = 4;
  localparam int unsigned FLS_LEVELS = 6;
  localparam int unsigned FLS_SQUARE_W = 2 * DPC_MAG_W - 1;
  localparam int unsigned FLS_SUM_W = 32;
  localparam int unsigned FLS_MARGIN_SHIFT = 10;
  localparam int unsigned FLS_MARGIN_W = 16;
  localparam int unsigned FLS_COUNT_W = 16;
  // Clocks from the first clock with n = K to the clock that holds the result
  localparam int unsigned FLS_PICK_LAT = FLS_LEVELS + 2;
  // Pair held at the blind error output at clock p is counted in clock p + 5
  localparam int unsigned FLS_COUNT_CLK = 5;

  // Rotation angle a = f*128/F: a shift of f by 3, 2 or 1
  localparam int unsigned FLS_ROT_SHIFT_QPSK = 3;
  localparam int unsigned FLS_ROT_SHIFT_QAM16 = 2;
  localparam int unsigned FLS_ROT_SHIFT_QAM64 = 1;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Offsets of a format
  function automatic int unsigned fls_offsets(format_e format);
    unique case (format)
      FMT_QAM16: return 32;
      FMT_QAM64: return 64;
      default:   return 16;
    endcase
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */

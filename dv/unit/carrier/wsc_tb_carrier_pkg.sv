// =============================================================================
// wsc_tb_carrier_pkg.sv: carrier recovery bench model imports and helpers
// =============================================================================

package wsc_tb_carrier_pkg;

  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;

  // ===========================================================================
  // Stage model
  // ===========================================================================

  localparam int unsigned SYMBOL_STRIDE = 16;
  localparam int unsigned SYMBOL_WORDS  = 32;
  localparam int unsigned DEC_WORDS     = BPS_PHASES * NUM_POL * NUM_SELECTED;

  import "DPI-C" function chandle wsc_dpi_carrier_new(input int symbols);
  import "DPI-C" function void wsc_dpi_carrier_free(input chandle stage);
  import "DPI-C" function int wsc_dpi_carrier_zsat(input chandle stage);
  import "DPI-C" function void wsc_dpi_carrier_step(
    input  chandle stage,
    input  int     rst_n,
    input  int     clear,
    input  int     bps_half,
    input  int     x_valid,
    input  int     x_re          [SYMBOL_WORDS],
    input  int     x_im          [SYMBOL_WORDS],
    input  int     x_format,
    input  int     x_frame_start,
    input  int     x_epoch,
    input  int     sel_slot      [NUM_SELECTED],
    output int     z_valid,
    output int     z_re          [SYMBOL_WORDS],
    output int     z_im          [SYMBOL_WORDS],
    output int     z_format,
    output int     z_frame_start,
    output int     z_epoch,
    output int     phase,
    output int     short_valid,
    output int     short_phase,
    output int     short_dec     [DEC_WORDS]
  );

  // ===========================================================================
  // Constellations and phase
  // ===========================================================================

  localparam real PI = 3.141592653589793;

  // Level of a square constellation dimension, unit mean symbol power
  function automatic real level(int format, int index);
    case (format)
      0:       return (2.0 * real'(index) - 1.0) / $sqrt(2.0);
      1:       return (2.0 * real'(index) - 3.0) / $sqrt(10.0);
      default: return (2.0 * real'(index) - 7.0) / $sqrt(42.0);
    endcase
  endfunction

  function automatic int levels(int format);
    return (format == 0) ? 2 : (format == 1) ? 4 : 8;
  endfunction

  // Nearest integer, half away from zero, clamped to a symmetric range
  function automatic int quantize(real v, int limit);
    int n = (v < 0.0) ? -int'($floor(-v + 0.5)) : int'($floor(v + 0.5));
    if (n > limit) return limit;
    if (n < -limit) return -limit;
    return n;
  endfunction

  // Angle folded into [-pi/4, pi/4), the ambiguity of a square constellation
  function automatic real fold_quadrant(real a);
    real q = PI / 2.0;
    real r = a - q * $floor(a / q + 0.5);
    return r;
  endfunction

endpackage

// =============================================================================
// wsc_tb_freq_pkg.sv: frequency estimator bench model imports
// =============================================================================

package wsc_tb_freq_pkg;

  localparam int unsigned SYMBOL_STRIDE = 16;
  localparam int unsigned SYMBOL_WORDS  = 32;
  localparam int          FREQ_LIMIT    = 174763;
  localparam real         PI            = 3.141592653589793;
  localparam real         BAUD          = 9.6e9;

  import "DPI-C" function chandle wsc_dpi_freq_new(input int symbols);
  import "DPI-C" function void wsc_dpi_freq_free(input chandle stage);
  import "DPI-C" function void wsc_dpi_freq_step(
    input  chandle stage,
    input  int     rst_n,
    input  int     clear,
    input  int     freq_auto,
    input  int     acq_shift,
    input  int     track_shift,
    input  int     window,
    input  int     freq_word,
    input  int     cfg_commit,
    input  int     x_valid,
    input  int     x_re       [SYMBOL_WORDS],
    input  int     x_im       [SYMBOL_WORDS],
    input  int     format,
    input  int     phase_valid,
    input  int     phase,
    input  int     fine,
    input  int     hold,
    output int     word,
    output int     sat,
    output int     ev_sat
  );

  import "DPI-C" function void wsc_dpi_freq_state(input chandle stage, output int state[10]);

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

  // Word of an offset in Hz, 2^24 per turn per T/2 sample
  function automatic real word_of(real hz);
    return hz / BAUD / 2.0 * 16777216.0;
  endfunction

endpackage

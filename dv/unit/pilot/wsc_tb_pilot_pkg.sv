// =============================================================================
// wsc_tb_pilot_pkg.sv: pilot unit bench model imports and helpers
// =============================================================================

package wsc_tb_pilot_pkg;

  import wsc_pkg::*;

  // ===========================================================================
  // Stage model and pilot scheme
  // ===========================================================================

  localparam int unsigned SYMBOL_STRIDE = 16;
  localparam int unsigned SYMBOL_WORDS  = 32;
  localparam int unsigned TAG_WORDS     = 9;
  localparam int unsigned STATUS_WORDS  = 12;
  localparam int unsigned EVENT_WORDS   = 5;
  localparam int unsigned ALIGN_WORDS   = 4;

  import "DPI-C" function chandle wsc_dpi_pilot_new(input int symbols);
  import "DPI-C" function void wsc_dpi_pilot_free(input chandle stage);
  import "DPI-C" function void wsc_dpi_pilot_step(
    input  chandle stage,
    input  int     rst_n,
    input  int     clear,
    input  int     lock_frames,
    input  int     unlock_frames,
    input  int     slip_pilots,
    input  int     dup_frames,
    input  int     err_thresh,
    input  int     phase_thresh,
    input  int     format,
    input  int     z_valid,
    input  int     z_re      [SYMBOL_WORDS],
    input  int     z_im      [SYMBOL_WORDS],
    input  int     z_tag     [TAG_WORDS],
    output int     zp_valid,
    output int     zp_re     [SYMBOL_WORDS],
    output int     zp_im     [SYMBOL_WORDS],
    output int     zp_tag    [TAG_WORDS],
    output int     zp_pilot  [SYMBOL_WORDS],
    output int     status    [STATUS_WORDS],
    output int     events    [EVENT_WORDS],
    output int     align     [ALIGN_WORDS]
  );

  // Delay report as one word of the model: shift of row 0 in bits 5:0, of
  // row 1 in bits 13:8, op in bit 16 and unknown in bit 17
  function automatic int delay_word(delay_report_t report);
    return int'({report.unknown, report.op, 2'b00, report.shift[1], 2'b00, report.shift[0]});
  endfunction

  // Quadrant of pilot j of a frame, from the channel emulator's transmitter
  import "DPI-C" function int wsc_pilot_quadrant(input int pol, input int pilot,
                                                 input int unsigned frame_number);

  // ===========================================================================
  // Constellations
  // ===========================================================================

  localparam real PI = 3.141592653589793;

  // Level step of a dimension in Z units, 128 for unit amplitude
  function automatic int level_step(int format);
    case (format)
      0:       return 91;
      1:       return 40;
      default: return 20;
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

endpackage

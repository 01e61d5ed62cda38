// =============================================================================
// wsc_tb_pkg.sv: testbench types, DPI imports and helpers
// =============================================================================

package wsc_tb_pkg;

  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;

  // ===========================================================================
  // Bit-exact model
  // ===========================================================================

  import "DPI-C" function chandle wsc_dpi_new(
    input int symbols,
    input int taps
  );
  import "DPI-C" function void wsc_dpi_free(input chandle model);
  import "DPI-C" function void wsc_dpi_step(
    input  chandle model,
    input  int     rst_n,
    input  int     psel,
    input  int     penable,
    input  int     pwrite,
    input  int     paddr,
    input  int     pwdata,
    input  int     pstrb,
    input  int     in_valid,
    input  int     in_re      [ 64],
    input  int     in_im      [ 64],
    output int     pready,
    output int     prdata,
    output int     pslverr,
    output int     out_valid,
    output int     hard       [ 32],
    output int     llr        [192],
    output int     pilot      [ 32],
    output int     frame_start,
    output int     format     [ 16],
    output int     irq
  );

  // Probes of the model state held in the current clock
  import "DPI-C" function int wsc_dpi_fast_loss(input chandle model);
  import "DPI-C" function int wsc_dpi_los(input chandle model);
  import "DPI-C" function int wsc_dpi_agc_gain(
    input chandle model,
    input int     pol
  );
  // Step of the skew engine plus one (0 idle), bit 8 set for a split job
  import "DPI-C" function int wsc_dpi_skew_engine(input chandle model);
  import "DPI-C" function int wsc_dpi_reg(
    input chandle model,
    input int     paddr
  );
  // Hunt state of the pilot unit, WSC_PILOT_PROBE_* of the model
  import "DPI-C" function int wsc_dpi_pilot_probe(
    input chandle model,
    input int     item
  );
  // SNR results written since reset
  import "DPI-C" function int wsc_dpi_snr_writes(input chandle model);

  // ===========================================================================
  // Channel emulator and downstream model
  // ===========================================================================

  import "DPI-C" function chandle wsc_chan_new(
    input int symbols,
    input int seed
  );
  import "DPI-C" function void wsc_chan_free(input chandle ch);
  import "DPI-C" function void wsc_chan_config(
    input chandle ch,
    input string  key,
    input real    value
  );
  import "DPI-C" function void wsc_chan_block(
    input  chandle ch,
    output int     valid,
    output int     in_re[64],
    output int     in_im[64]
  );
  import "DPI-C" function void wsc_chan_observe(
    input chandle ch,
    input int     out_valid,
    input int     hard     [ 32],
    input int     llr      [192],
    input int     format   [ 16]
  );
  import "DPI-C" function real wsc_chan_ber(input chandle ch);
  import "DPI-C" function void wsc_chan_restart_count(input chandle ch);
  import "DPI-C" function real wsc_chan_stat(
    input chandle ch,
    input string  key
  );

  // ===========================================================================
  // Double-precision algorithm model
  // ===========================================================================

  import "DPI-C" function chandle wsc_algo_new(
    input int symbols,
    input int taps
  );
  import "DPI-C" function void wsc_algo_free(input chandle m);
  import "DPI-C" function void wsc_algo_clock(
    input  chandle m,
    input  int     in_valid,
    input  int     in_re     [ 64],
    input  int     in_im     [ 64],
    input  int     format,
    output int     out_valid,
    output int     hard      [ 32],
    output int     llr       [192],
    output int     out_format
  );

  // ===========================================================================
  // Array strides shared by every model
  // ===========================================================================

  localparam int unsigned SAMPLE_STRIDE = 32;
  localparam int unsigned SYMBOL_STRIDE = 16;
  localparam int unsigned SAMPLE_WORDS = 64;
  localparam int unsigned HARD_WORDS = 32;
  localparam int unsigned LLR_WORDS = 192;

  // ===========================================================================
  // Input source settings
  // ===========================================================================

  typedef enum int {
    GAP_IDLE,
    GAP_NONE,
    GAP_SINGLE,
    GAP_LONG,
    GAP_BACK_TO_BACK,
    GAP_RANDOM
  } gap_e;

  typedef enum int {
    SRC_RANDOM,
    SRC_CHAN
  } source_e;

  // ===========================================================================
  // Build constants
  // ===========================================================================

  // Input to output latency of the interface table; other sizes use the
  // pipeline breakdown of the package
  function automatic int unsigned spec_latency(int unsigned symbols);
    case (symbols)
      16:      return 34;
      4:       return 37;
      default: return slice_lat(symbols);
    endcase
  endfunction

  // State the sequencer leaves SEQ_IDLE for with the reset configuration
  localparam seq_state_e SEQ_START = SEQ_CMA;

  function automatic logic [31:0] pattern_reset(int unsigned symbols);
    return (symbols == 4) ? 32'h0000_3210 : 32'h0001_C840;
  endfunction

  // ===========================================================================
  // Bit error rate of Gray-mapped square QAM on AWGN
  // ===========================================================================

  // Complementary error function with a fractional error below 1.2e-7
  function automatic real erfc(real x);
    real z = (x < 0.0) ? -x : x;
    real t = 1.0 / (1.0 + 0.5 * z);
    real poly;
    real result;
    poly = -z * z - 1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 +
           t * (-0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 +
           t * (-0.82215223 + t * 0.17087277))))))));
    result = t * $exp(poly);
    return (x >= 0.0) ? result : 2.0 - result;
  endfunction

  function automatic real qfunc(real x);
    return 0.5 * erfc(x / $sqrt(2.0));
  endfunction

  // Nearest-neighbour BER of square M-QAM at Es/N0, one Gray bit error per
  // symbol error of one dimension
  function automatic real qam_ber(int unsigned format, real es_n0_db);
    real m = (format == 0) ? 4.0 : (format == 1) ? 16.0 : 64.0;
    real bits = $ln(m) / $ln(2.0);
    real root = $sqrt(m);
    real es_n0 = $pow(10.0, es_n0_db / 10.0);
    return 4.0 / bits * (1.0 - 1.0 / root) * qfunc($sqrt(3.0 * es_n0 / (m - 1.0)));
  endfunction

  // ===========================================================================
  // Register field helpers
  // ===========================================================================

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge_strobed(logic [31:0] old_value, logic [31:0] data,
                                                logic [3:0] strb);
    logic [31:0] mask = strobe_mask(strb);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Identity coefficient word of the staging window
  function automatic logic [31:0] identity_word(int unsigned taps, int unsigned index);
    int unsigned row_col = index / taps;
    int unsigned tap = index % taps;
    bit diagonal = (row_col == 0) || (row_col == 3);
    return (diagonal && tap == (taps - 1) / 2) ? 32'h0000_0400 : 32'h0;
  endfunction

endpackage

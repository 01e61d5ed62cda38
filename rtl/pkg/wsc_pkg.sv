// =============================================================================
// wsc_pkg.sv: shared types, widths and timing of the slice
// =============================================================================

package wsc_pkg;

  // ===========================================================================
  // Build sizes
  // ===========================================================================

  localparam int unsigned SYMBOLS_PRODUCT = 16;
  localparam int unsigned TAPS_PRODUCT    = 11;
  localparam int unsigned SYMBOLS_LAYOUT  = 4;
  localparam int unsigned TAPS_LAYOUT     = 7;

  localparam int unsigned NUM_POL         = 2;
  localparam int unsigned NUM_SELECTED    = 4;
  localparam int unsigned SAMPLES_PER_SYM = 2;

  // ===========================================================================
  // Fixed-point widths
  // ===========================================================================

  // Input samples and ingress output R
  localparam int unsigned SAMPLE_W        = 8;

  // Oscillator and per-sample phasors
  localparam int unsigned PHASE_W         = 24;
  localparam int unsigned PHASOR_ADDR_W   = 10;
  localparam int unsigned PHASOR_W        = 12;

  // AGC gain: unsigned, unity at 2^GAIN_FRAC
  localparam int unsigned GAIN_W          = 12;
  localparam int unsigned GAIN_FRAC       = 8;
  localparam int unsigned GAIN_ACC_W      = 20;
  localparam int unsigned SCALE_W         = 16;

  // Butterfly coefficients: unity at 2^COEF_FRAC
  localparam int unsigned COEF_W          = 12;
  localparam int unsigned COEF_FRAC       = 10;

  // Butterfly output X and carrier output Z: unit amplitude at 2^X_UNIT_SHIFT
  localparam int unsigned X_W             = 12;
  localparam int unsigned X_UNIT_SHIFT    = 7;
  localparam int unsigned BF_SHIFT        = 8;
  localparam int unsigned Z_W             = 12;

  // Adaptation
  localparam int unsigned RING_W          = 16;
  localparam int unsigned RING_FRAC       = 14;
  localparam int unsigned DELTA_P_W       = 12;
  localparam int unsigned DELTA_P_FRAC    = 10;
  localparam int unsigned ERR_W           = 12;
  localparam int unsigned ACC_W           = 26;
  localparam int unsigned ACC_FRAC        = 24;
  localparam int unsigned ACC_TO_COEF     = ACC_FRAC - COEF_FRAC;
  localparam int unsigned GRAD_SHIFT_BASE = 12;
  localparam int unsigned MU_SHIFT_MIN    = 2;
  localparam int unsigned MU_SHIFT_MAX    = 12;
  localparam int unsigned MU_SHIFT_W      = 4;
  localparam int unsigned LEAK_W          = 5;
  localparam int unsigned ROT_ANGLE_W     = 10;
  localparam int unsigned ROT_PHASOR_W    = 16;
  localparam int unsigned EPOCH_W         = 4;

  // Largest CMA-QAM gain shift outside the stable range: a committed
  // gain 2^-m with m below this value raises the gain-range status.
  localparam int unsigned CMA_MU_SHIFT_STABLE_MIN = 8;

  // Carrier recovery
  localparam int unsigned BPS_Q_W         = 8;
  localparam int unsigned BPS_Q_SHIFT     = 3;
  localparam int unsigned BPS_PHASES      = 32;
  localparam int unsigned BPS_PHASE_W     = 5;
  localparam int unsigned BPS_PHASOR_FRAC = 6;
  localparam int unsigned BPS_DIST_W      = 8;
  localparam int unsigned BPS_GROUP       = 4;
  localparam int unsigned BPS_HALF_MAX    = 4;
  localparam int unsigned BPS_HALF_W      = 3;
  localparam int unsigned CARRIER_PHASE_W = 7;
  localparam int unsigned ROT_W           = 12;

  // Demapper
  localparam int unsigned LLR_W           = 5;
  localparam int unsigned LLR_LANES       = 6;
  localparam int unsigned LLR_SCALE_W     = 8;
  localparam int unsigned LLR_SCALE_SHIFT = 8;

  // Rings: one for QPSK, three for 16-QAM, six for 64-QAM
  localparam int unsigned RINGS_QPSK      = 1;
  localparam int unsigned RINGS_QAM16     = 3;
  localparam int unsigned RINGS_QAM64     = 6;
  localparam int unsigned RINGS_TOTAL     = RINGS_QPSK + RINGS_QAM16 + RINGS_QAM64;
  localparam int unsigned RING_BASE_QPSK  = 0;
  localparam int unsigned RING_BASE_QAM16 = RING_BASE_QPSK + RINGS_QPSK;
  localparam int unsigned RING_BASE_QAM64 = RING_BASE_QAM16 + RINGS_QAM16;

  // Frames
  localparam int unsigned FRAME_SYMBOLS   = 2048;
  localparam int unsigned FRAME_NUM_W     = 16;
  localparam int unsigned FRAME_POS_W     = 9;

  // Loss of signal
  localparam int unsigned LOS_THRESH_W    = 16;
  localparam int unsigned LOS_COUNT_W     = 16;

  // APB
  localparam int unsigned APB_ADDR_W      = 12;
  localparam int unsigned APB_DATA_W      = 32;
  localparam int unsigned APB_STRB_W      = APB_DATA_W / 8;
  localparam int unsigned EVENT_W         = 11;
  localparam int unsigned COUNT_W         = 32;

  // ===========================================================================
  // Pipeline timing, in clocks
  // ===========================================================================

  // Input port to ingress output register
  localparam int unsigned INGRESS_LAT     = 6;
  // Ingress output register to butterfly output register
  localparam int unsigned BUTTERFLY_LAT   = 5;
  // Butterfly output register to carrier output register, for one block of
  // look-ahead; each further block of look-ahead adds one clock
  localparam int unsigned CARRIER_LAT_BASE = 13;
  // Carrier output register to the slice output register
  localparam int unsigned DEMAP_LAT       = 4;

  // Block that enters the input port at clock c moves the fast-loss flag
  // from clock c + LOS_LAT on
  localparam int unsigned LOS_LAT         = 4;
  // A gain computed from a window whose last block entered at clock c is
  // used by blocks that enter at clock c + AGC_LAT and later
  localparam int unsigned AGC_LAT         = 10;
  // Increment of the block in the butterfly output register at clock 0 is
  // written into the accumulators at the end of clock UPDATE_CLK_CMA
  localparam int unsigned UPDATE_CLK_CMA  = 9;
  // Accumulators written at the end of clock u filter the block that sits
  // in the ingress output register at clock u + ACC_TO_USE
  localparam int unsigned ACC_TO_USE      = 3;
  localparam int unsigned LOOP_LAT_CMA    = UPDATE_CLK_CMA + ACC_TO_USE;

  function automatic int unsigned lookahead_blocks(int unsigned symbols);
    return (BPS_HALF_MAX * BPS_GROUP + symbols - 1) / symbols;
  endfunction

  function automatic int unsigned carrier_lat(int unsigned symbols);
    return CARRIER_LAT_BASE + lookahead_blocks(symbols) - 1;
  endfunction

  function automatic int unsigned slice_lat(int unsigned symbols);
    return INGRESS_LAT + BUTTERFLY_LAT + carrier_lat(symbols) + DEMAP_LAT;
  endfunction

  function automatic int unsigned frame_blocks(int unsigned symbols);
    return FRAME_SYMBOLS / symbols;
  endfunction

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    FMT_QPSK  = 2'd0,
    FMT_QAM16 = 2'd1,
    FMT_QAM64 = 2'd2
  } format_e;

  typedef enum logic [3:0] {
    SEQ_IDLE  = 4'd0,
    SEQ_INIT  = 4'd1,
    SEQ_BLIND = 4'd2
  } seq_state_e;

  typedef enum logic [1:0] {
    OP_NONE   = 2'd0,
    OP_LOAD   = 2'd1,
    OP_REINIT = 2'd2,
    OP_ROTATE = 2'd3
  } coef_op_e;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } sample_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
  } coef_t;

  typedef struct packed {
    logic signed [X_W-1:0] re;
    logic signed [X_W-1:0] im;
  } xsym_t;

  typedef struct packed {
    logic signed [ERR_W-1:0] re;
    logic signed [ERR_W-1:0] im;
  } err_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  // Travels with every block from the input port to the output port
  typedef struct packed {
    format_e format;
    logic    frame_start;
  } blk_tag_t;

  // Block tag behind the butterfly, with the coefficient epoch
  typedef struct packed {
    blk_tag_t                tag;
    logic [EPOCH_W-1:0]      epoch;
  } xtag_t;

  // Committed (active) configuration, copied from the shadows at a commit
  typedef struct packed {
    format_e                          format;
    logic [MU_SHIFT_W-1:0]            mu_cma;
    logic [LEAK_W-1:0]                leak;
    logic [NUM_SELECTED-1:0][3:0]     slot;
    logic [3:0]                       slot_step;
    logic [BPS_HALF_W-1:0]            bps_half;
    logic [NUM_POL-1:0][LLR_SCALE_W-1:0] llr_scale;
    logic [RINGS_TOTAL-1:0][RING_W-1:0]  ring_power;
    logic [15:0]                      agc_target;
    logic [3:0]                       agc_shift;
    logic [2:0]                       agc_window;
    logic [LOS_THRESH_W-1:0]          los_thresh;
    logic                             fast_two;
    logic [LOS_COUNT_W-1:0]           gap_limit;
    logic [LOS_COUNT_W-1:0]           los_debounce;
    logic [LOS_COUNT_W-1:0]           resume_blocks;
    logic signed [PHASE_W-1:0]        freq_word;
  } cfg_t;

  // ===========================================================================
  // Register map (byte offsets)
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_ID          = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD       = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL        = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS      = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT      = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME       = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_COEF_CMD    = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT       = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT_MASK  = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_GAIN    = 12'h024;

  // Shadowed configuration; the active copy sits ACTIVE_OFFSET higher
  localparam logic [APB_ADDR_W-1:0] REG_FORMAT      = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_ADAPT       = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_PATTERN     = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_BPS         = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_LLR_SCALE   = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_RING_QPSK   = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_RING16_A    = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_RING16_B    = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_RING64_A    = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_RING64_B    = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_RING64_C    = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_AGC         = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_LOS         = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_GAP_LIMIT   = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_LOS_TIME    = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_FREQ_WORD   = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] ACTIVE_OFFSET   = 12'h100;

  // Saturating event counters, cleared by any write
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RSAT    = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_XSAT    = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_COMMIT  = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LOAD    = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CANCEL  = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_FLOSS   = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LOS     = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SEQ     = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ACCSAT  = 12'h0A0;

  // Coefficient windows, one word per complex tap
  localparam logic [APB_ADDR_W-1:0] REG_COEF_STAGE  = 12'h400;
  localparam logic [APB_ADDR_W-1:0] REG_COEF_SNAP   = 12'h600;

  localparam logic [31:0] ID_VALUE                  = 32'h5753_4350;
  localparam logic [7:0]  VERSION                   = 8'h01;

  // Event flag bits
  localparam int unsigned EV_RSAT        = 0;
  localparam int unsigned EV_XSAT        = 1;
  localparam int unsigned EV_COMMIT      = 2;
  localparam int unsigned EV_LOAD        = 3;
  localparam int unsigned EV_CANCEL      = 4;
  localparam int unsigned EV_FAST_LOSS   = 5;
  localparam int unsigned EV_LOS_SET     = 6;
  localparam int unsigned EV_LOS_CLEAR   = 7;
  localparam int unsigned EV_GAIN_RANGE  = 8;
  localparam int unsigned EV_SEQ         = 9;
  localparam int unsigned EV_ACC_SAT     = 10;

endpackage

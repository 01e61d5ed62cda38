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
  // The epoch covers every operation that can be applied while an older
  // epoch is still compared; the registers show its low bits
  localparam int unsigned EPOCH_W         = 6;
  localparam int unsigned REG_EPOCH_W     = 4;
  // Signed shift of one butterfly row in symbols (2*shift T/2 positions)
  localparam int unsigned SHIFT_W         = 3;
  // Summed output delay of a delay report, in symbols
  localparam int unsigned DELAY_W         = 6;
  localparam int          DELAY_MIN       = -16;
  localparam int          DELAY_MAX       = 15;

  // Smallest CMA gain shift of the stable range: a committed
  // gain 2^-m with m below this value raises the gain-range status.
  localparam int unsigned CMA_MU_SHIFT_STABLE_MIN = 9;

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

  // Differential phase and false-lock search: binary angles, 2^DPC_ANGLE_W
  // per turn, so a quarter turn is a bit slice
  localparam int unsigned DPC_ANGLE_W     = 12;
  localparam int unsigned DPC_SUM_W       = DPC_ANGLE_W + 2;
  localparam int unsigned RING_IDX_W      = 3;
  localparam int unsigned FLS_OFFSET_W    = 6;

  // Frequency estimator
  localparam int unsigned FREQ_SHIFT_W    = 4;

  // Pilots: one in PILOT_SPACING symbols per polarization, 64 a frame
  localparam int unsigned PILOT_SPACING   = 32;
  localparam int unsigned PILOT_POS_W     = 5;
  localparam int unsigned FRAME_PILOTS    = 64;
  localparam int unsigned PILOT_IDX_W     = 6;
  localparam int unsigned SYNC_PILOTS     = 8;
  localparam int unsigned NUMBER_PILOTS   = 8;
  // Skew of output 1's pilots against output 0's, in symbols
  localparam int unsigned SKEW_W          = 6;

  // Monitors
  localparam int unsigned SNR_W           = 8;
  localparam int unsigned PDL_W           = 8;
  localparam int unsigned DGD_W           = 12;
  // In-band delay of a butterfly row, in quarter taps from the centre tap
  localparam int unsigned ROW_DELAY_W     = 6;

  // Acquisition durations, in accepted blocks
  localparam int unsigned ACQ_COUNT_W     = 16;

  // Smallest DPC and MDDA gain shifts of the stable range
  localparam int unsigned DPC_MU_SHIFT_STABLE_MIN = 5;
  localparam int unsigned DD_MU_SHIFT_STABLE_MIN  = 8;

  // Demapper
  localparam int unsigned LLR_W           = 5;
  localparam int unsigned LLR_LANES       = 6;
  localparam int unsigned LLR_SCALE_W     = 8;
  localparam int unsigned LLR_SCALE_SHIFT = 8;
  localparam int unsigned NUM_FORMATS     = 3;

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
  localparam int unsigned FRAME_SYM_W     = 11;
  localparam int unsigned LANE_W          = 4;

  // Loss of signal
  localparam int unsigned LOS_THRESH_W    = 16;
  localparam int unsigned LOS_COUNT_W     = 16;

  // APB
  localparam int unsigned APB_ADDR_W      = 12;
  localparam int unsigned APB_DATA_W      = 32;
  localparam int unsigned APB_STRB_W      = APB_DATA_W / 8;
  localparam int unsigned EVENT_W         = 21;
  localparam int unsigned COUNT_W         = 32;

  // ===========================================================================
  // Pipeline timing, in clocks
  // ===========================================================================

  // Input port to ingress output register
  localparam int unsigned INGRESS_LAT     = 9;
  // Ingress output register to butterfly output register
  localparam int unsigned BUTTERFLY_LAT   = 6;
  // Copies of the ingress output register, one for each butterfly row and
  // coefficient part
  localparam int unsigned R_COPIES        = 2 * NUM_POL;
  // Butterfly output register to carrier output register, for one block of
  // look-ahead; each further block of look-ahead adds one clock
  localparam int unsigned CARRIER_LAT_BASE = 13;
  // Carrier output register to the pilot output register
  localparam int unsigned PILOT_LAT       = 1;
  // Pilot output register to the slice output register
  localparam int unsigned DEMAP_LAT       = 5;

  // Block that enters the input port at clock c moves the fast-loss flag
  // from clock c + LOS_LAT on
  localparam int unsigned LOS_LAT         = 4;
  // A gain computed from a window whose last block entered at clock c is
  // used by blocks that enter at clock c + AGC_LAT and later
  localparam int unsigned AGC_LAT         = 13;
  // Terms of the block in the butterfly output register at clock 0 are
  // written into the accumulators at the end of these clocks
  localparam int unsigned UPDATE_CLK_CMA  = 12;
  localparam int unsigned UPDATE_CLK_DD   = 13;
  localparam int unsigned UPDATE_CLK_DPC  = 13;
  // Accumulators written at the end of clock u filter the block that sits
  // in the ingress output register at clock u + ACC_TO_USE
  localparam int unsigned ACC_TO_USE      = 3;
  localparam int unsigned LOOP_LAT_CMA    = UPDATE_CLK_CMA + ACC_TO_USE;
  localparam int unsigned LOOP_LAT_DD     = UPDATE_CLK_DD + ACC_TO_USE;
  localparam int unsigned LOOP_LAT_DPC    = UPDATE_CLK_DPC + ACC_TO_USE;

  function automatic int unsigned lookahead_blocks(int unsigned symbols);
    return (BPS_HALF_MAX * BPS_GROUP + symbols - 1) / symbols;
  endfunction

  function automatic int unsigned carrier_lat(int unsigned symbols);
    return CARRIER_LAT_BASE + lookahead_blocks(symbols) - 1;
  endfunction

  function automatic int unsigned slice_lat(int unsigned symbols);
    return INGRESS_LAT + BUTTERFLY_LAT + carrier_lat(symbols) + PILOT_LAT + DEMAP_LAT;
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
    SEQ_IDLE    = 4'd0,
    SEQ_INIT    = 4'd1,
    SEQ_CMA_QAM = 4'd2,
    SEQ_CMA     = 4'd3,
    SEQ_DPC     = 4'd4,
    SEQ_SEARCH  = 4'd5,
    SEQ_SETTLE  = 4'd6,
    SEQ_HUNT    = 4'd7,
    SEQ_TRACK   = 4'd8,
    SEQ_RESTART = 4'd9,
    SEQ_RESUME  = 4'd10
  } seq_state_e;

  // Error that drives the gradient engine
  typedef enum logic [1:0] {
    ERR_CMA     = 2'd0,
    ERR_CMA_QAM = 2'd1,
    ERR_DD      = 2'd2
  } err_mode_e;

  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_LOAD   = 3'd1,
    OP_REINIT = 3'd2,
    OP_ROTATE = 3'd3,
    OP_SHIFT  = 3'd4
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

  // Phase difference of one selected pair, for the false-lock search
  typedef struct packed {
    logic [DPC_ANGLE_W-1:0]           angle;
    logic [NUM_POL-1:0][RING_IDX_W-1:0] ring;
  } pair_t;

  // Pilot unit state seen by the control unit
  typedef struct packed {
    logic                   lock;
    logic                   number_valid;
    logic                   swap;
    logic [NUM_POL-1:0][1:0] quadrant;
    logic [PILOT_POS_W-1:0] position;
    logic                   wrong_data;
    logic                   phase_ok;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic                   skew_valid;
    logic signed [SKEW_W-1:0] skew;
    logic [EPOCH_W-1:0]     skew_epoch;
  } pilot_status_t;

  // One-clock pilot events
  typedef struct packed {
    logic lock;
    logic unlock;
    logic slip;
    logic wrong;
    logic duplicate;
  } pilot_events_t;

  // Received frame of one block, to move the control unit's frame counter
  typedef struct packed {
    logic                   valid;
    logic [FRAME_POS_W-1:0] pos_delta;
    logic [FRAME_NUM_W-1:0] num_delta;
    logic [LANE_W-1:0]      lane;
  } frame_align_t;

  // Travels with every block from the input port to the output port. The
  // frame position and number are those of the control unit's counter when
  // the block entered.
  typedef struct packed {
    format_e                 format;
    format_e                 format_prev;
    logic [LANE_W-1:0]       format_lane;
    logic                    frame_start;
    logic [FRAME_POS_W-1:0]  frame_pos;
    logic [FRAME_NUM_W-1:0]  frame_num;
  } blk_tag_t;

  // Next block of the input port as the control unit holds it: the frame
  // count, and the shadow format and lane of a commit due at that block
  typedef struct packed {
    format_e                commit_format;
    logic [LANE_W-1:0]      lane;
    logic                   commit_due;
    logic                   boundary;
    logic [FRAME_POS_W-1:0] frame_pos;
    logic [FRAME_NUM_W-1:0] frame_num;
  } entry_tag_t;

  // Tag of the block on the input port, which a commit due at an accepted
  // block gives the new format from the lane of the received frame start
  function automatic blk_tag_t entry_tag(entry_tag_t entry, logic accept, format_e active);
    blk_tag_t tag;
    logic     apply;
    logic     split;
    apply = accept && entry.commit_due;
    split = apply && (entry.commit_format != active) && (entry.lane != '0);
    tag.format      = apply ? entry.commit_format : active;
    tag.format_prev = split ? active : tag.format;
    tag.format_lane = split ? entry.lane : '0;
    tag.frame_start = accept && entry.boundary;
    tag.frame_pos   = entry.frame_pos;
    tag.frame_num   = entry.frame_num;
    return tag;
  endfunction

  // Symbols before the lane keep the format of the previous frame
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic format_e symbol_format(blk_tag_t tag, int unsigned k);
    return (k < 32'(tag.format_lane)) ? tag.format_prev : tag.format;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // What coefficient operations did to the delay of each output
  typedef struct packed {
    logic                                   op;
    logic                                   unknown;
    logic signed [NUM_POL-1:0][DELAY_W-1:0] shift;
  } delay_report_t;

  localparam delay_report_t DELAY_EMPTY = '0;

  // Shift of one row as a number. The row goes through a signed variable,
  // because a cast of a signed select of a struct member may not extend it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int delay_shift(delay_report_t report, int unsigned row);
    logic signed [DELAY_W-1:0] value;
    value = report.shift[row];
    return int'(value);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Older report first. A sum past the range becomes an unknown change.
  function automatic delay_report_t delay_merge(delay_report_t older, delay_report_t newer);
    delay_report_t merged;
    logic [NUM_POL-1:0][DELAY_W-1:0] sum;
    logic outside;
    outside = 1'b0;
    for (int p = 0; p < NUM_POL; p++) begin
      int total;
      total = delay_shift(older, p) + delay_shift(newer, p);
      if (total < DELAY_MIN || total > DELAY_MAX) begin
        outside = 1'b1;
      end
      sum[p] = DELAY_W'(total);
    end
    merged.op      = older.op | newer.op;
    merged.unknown = older.unknown | newer.unknown | outside;
    merged.shift   = merged.unknown ? '0 : sum;
    return merged;
  endfunction

  // A delay change moves an output: unknown, or a shift of either row
  function automatic logic delay_change(delay_report_t report);
    return report.op && (report.unknown || report.shift != '0);
  endfunction

  // Block tag behind the butterfly, with the coefficient epoch and the delay
  // report of the operations since the previous valid block
  typedef struct packed {
    blk_tag_t                tag;
    logic [EPOCH_W-1:0]      epoch;
    delay_report_t           delay;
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
    // Gains of the other adaptation modes
    logic [MU_SHIFT_W-1:0]            mu_dd;
    logic [MU_SHIFT_W-1:0]            mu_dpc;
    logic                             dpc_weight;
    // Acquisition sequence
    logic [ACQ_COUNT_W-1:0]           cma_blocks;
    logic [ACQ_COUNT_W-1:0]           qam_blocks;
    logic [ACQ_COUNT_W-1:0]           dpc_blocks;
    logic [ACQ_COUNT_W-1:0]           settle_blocks;
    logic [ACQ_COUNT_W-1:0]           hunt_blocks;
    logic [3:0]                       retries;
    logic [3:0]                       confirm_frames;
    // False-lock search
    logic [15:0]                      fls_pairs;
    logic [15:0]                      fls_margin;
    // Frequency estimator
    logic                             freq_auto;
    logic [FREQ_SHIFT_W-1:0]          freq_acq_shift;
    logic [FREQ_SHIFT_W-1:0]          freq_track_shift;
    logic [3:0]                       freq_window;
    // Pilot unit
    logic [2:0]                       pilot_lock_frames;
    logic [2:0]                       pilot_unlock_frames;
    logic [2:0]                       pilot_slip_pilots;
    logic [2:0]                       pilot_dup_frames;
    logic [7:0]                       pilot_err_thresh;
    logic [7:0]                       pilot_phase_thresh;
    // Singularity check and monitors
    logic [7:0]                       sing_fraction;
    logic [3:0]                       sing_checks;
    logic                             sing_tap_sum;
    logic [3:0]                       snr_window;
    logic                             llr_auto;
    // Plain-CMA modulus by format
    logic [2:0][RING_W-1:0]           cma_modulus;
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
  localparam logic [APB_ADDR_W-1:0] REG_FLS_CMD     = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT_STAT  = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_FREQ_EST    = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_SNR         = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_PDL         = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_DGD         = 12'h03C;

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
  localparam logic [APB_ADDR_W-1:0] REG_GAINS       = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_CMA     = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_DPC     = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_HUNT    = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_FLS         = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_FREQ        = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT       = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] REG_SING        = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] REG_MON         = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] REG_CMA_MOD_A   = 12'h0E4;
  localparam logic [APB_ADDR_W-1:0] REG_CMA_MOD_B   = 12'h0E8;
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
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ROTATE  = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REINIT  = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SING    = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SLIP    = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_UNLOCK  = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_WRONG   = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ZSAT    = 12'h0BC;

  // Skew alignment
  localparam logic [APB_ADDR_W-1:0] REG_SKEW        = 12'h0F0;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SHIFT   = 12'h0F4;

  // Coefficient windows, one word per complex tap
  localparam logic [APB_ADDR_W-1:0] REG_COEF_STAGE  = 12'h400;
  localparam logic [APB_ADDR_W-1:0] REG_COEF_SNAP   = 12'h600;

  localparam logic [31:0] ID_VALUE                  = 32'h5753_4350;
  localparam logic [7:0]  VERSION                   = 8'h03;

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
  localparam int unsigned EV_ZSAT        = 11;
  localparam int unsigned EV_ROTATE      = 12;
  localparam int unsigned EV_REINIT      = 13;
  localparam int unsigned EV_SINGULAR    = 14;
  localparam int unsigned EV_SLIP        = 15;
  localparam int unsigned EV_LOCK        = 16;
  localparam int unsigned EV_UNLOCK      = 17;
  localparam int unsigned EV_WRONG       = 18;
  localparam int unsigned EV_FREQ_SAT    = 19;
  localparam int unsigned EV_FLS_DONE    = 20;

  // ===========================================================================
  // Coefficient sets
  // ===========================================================================

  // A set of T taps per butterfly row and column. The class holds no state
  // and is never constructed; it gives the set its tap count.
  virtual class wsc_coef_set #(
      int unsigned T = TAPS_PRODUCT
  );

    typedef coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] set_t;

    // Unity at the centre tap of each diagonal entry
    static function automatic set_t identity();
      set_t coefs;
      coefs = '0;
      for (int p = 0; p < NUM_POL; p++) begin
        coefs[p][p][(T-1)/2].re = COEF_W'(1 << COEF_FRAC);
      end
      return coefs;
    endfunction

  endclass

endpackage

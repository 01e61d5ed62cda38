// =============================================================================
// tb_adapt.sv: adaptation loop units against their stage models
// =============================================================================

module tb_adapt
  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
  import wsc_tb_adapt_pkg::*;
#(
  parameter int unsigned S = 16,
  parameter int unsigned T = 11
);

  localparam int unsigned NUM_WORDS = 4 * T;
  localparam int unsigned CENTRE    = (T - 1) / 2;
  localparam int unsigned PORT_TO_R = INGRESS_LAT;
  localparam int unsigned R_TO_X    = BUTTERFLY_LAT;
  localparam int unsigned E_SEARCH  = 16;

  // Clocks from the butterfly output register to the blind error output
  localparam int unsigned E_LAT     = 8;

  // A rotation acknowledged in clock u writes its last tap at the end of
  // u + T + 4, and no other update or operation but a load is applied in
  // u + 1 to u + T + 4
  localparam int unsigned ROT_BUSY  = T + 4;

  // The block in the butterfly output register at clock 0 is written into the
  // accumulators at the end of UPDATE_CLK_CMA. The bank takes a set at the end
  // of a clock with coef_load_o and filters the block of the next clock, so
  // the set that filters from UPDATE_CLK_CMA + ACC_TO_USE is presented one
  // clock earlier.
  localparam int unsigned COEF_PRESENT_CLK = UPDATE_CLK_CMA + ACC_TO_USE - 1;

  typedef enum int {
    R_UNIFORM,
    R_SYMBOLS,
    R_CONST
  } r_mode_e;

  typedef enum int {
    X_FILTERED,
    X_UNIFORM,
    X_RING,
    X_CONST
  } x_mode_e;

  typedef sample_t [NUM_POL-1:0][2*S-1:0]                 r_block_t;
  typedef xsym_t [NUM_POL-1:0][S-1:0]                     x_block_t;
  typedef coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]        coef_set_t;
  typedef err_t [NUM_POL-1:0][NUM_SELECTED-1:0]           err_set_t;

  typedef struct {
    bit         valid;
    format_e    format;
    bit         frame_start;
  } port_rec_t;

  typedef struct {
    bit         valid;
    x_block_t   x;
    xtag_t      tag;
  } x_rec_t;

  typedef logic [BPS_PHASES-1:0][NUM_POL-1:0][NUM_SELECTED-1:0][5:0] short_dec_t;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  string           test_name = "";
  int unsigned     seed = 1;
  longint unsigned max_cycles = 60000;
  wsc_tb_rng  rng;

  logic            clk = 1'b0;
  logic            rst_ni = 1'b0;
  longint unsigned cycle = 0;
  bit              test_done = 1'b0;

  // ===========================================================================
  // Units under test, wired as in the slice
  // ===========================================================================

  logic                               clear;
  cfg_t                               cfg;
  logic                               cfg_commit;
  logic                               adapt;
  err_mode_e                          err_mode;
  logic                               dpc_en;
  logic                               freeze;
  logic                               r_valid;
  r_block_t                           r_sample;
  logic                               x_valid;
  x_block_t                           x_sym;
  xtag_t                              x_tag;
  logic [NUM_SELECTED-1:0][3:0]       sel_slot;
  logic                               e_valid;
  err_set_t                           e_err;
  logic [EPOCH_W-1:0]                 e_epoch;
  logic                               pair_valid;
  pair_t                              pair;
  format_e                            pair_format;
  logic [EPOCH_W-1:0]                 pair_epoch;
  logic                               dpc_valid;
  logic signed [DPC_SUM_W-1:0]        dpc_phase;
  logic [EPOCH_W-1:0]                 dpc_epoch;
  logic                               short_valid;
  logic [BPS_PHASE_W-1:0]             short_phase;
  short_dec_t                         short_dec;
  logic                               dd_valid;
  err_set_t                           dd_err;
  logic [EPOCH_W-1:0]                 dd_epoch;
  logic [EPOCH_W-1:0]                 fls_acc_epoch;
  logic                               fls_start;
  logic                               fls_busy;
  logic                               fls_done;
  logic [FLS_OFFSET_W-1:0]            fls_best;
  logic                               fls_rotated;
  logic                               rot_req_valid;
  logic [ROT_ANGLE_W-1:0]             rot_req_angle;
  logic [EPOCH_W-1:0]                 rot_req_epoch;
  logic                               op_load;
  coef_set_t                          stage;
  logic                               op_reinit;
  logic signed [SHIFT_W-1:0]          centre_shift;
  logic                               op_shift;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0] row_shift;
  logic                               op_rotate;
  logic [ROT_ANGLE_W-1:0]             rot_angle;
  coef_op_e                           op_grant;
  logic                               stage_identity;
  logic                               adapt_en;
  coef_op_e                           op_ack;
  logic                               op_cancel;
  logic [NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_sat_bits;
  logic                               acc_sat;
  coef_set_t                          coef;
  logic [EPOCH_W-1:0]                 coef_epoch;
  delay_report_t                      coef_delay;
  logic                               coef_load;

  wsc_blind_error #(
    .S(S)
  ) u_blind_error (
    .clk_i        (clk),
    .rst_ni       (rst_ni),
    .clear_i      (clear),
    .cfg_i        (cfg),
    .err_mode_i   (err_mode),
    .dpc_en_i     (dpc_en),
    .x_valid_i    (x_valid),
    .x_sym_i      (x_sym),
    .x_tag_i      (x_tag),
    .sel_slot_i   (sel_slot),
    .e_valid_o    (e_valid),
    .e_o          (e_err),
    .e_epoch_o    (e_epoch),
    .pair_valid_o (pair_valid),
    .pair_o       (pair),
    .pair_format_o(pair_format),
    .pair_epoch_o (pair_epoch),
    .dpc_valid_o  (dpc_valid),
    .dpc_phase_o  (dpc_phase),
    .dpc_epoch_o  (dpc_epoch)
  );

  wsc_dd_error #(
    .S(S)
  ) u_dd_error (
    .clk_i        (clk),
    .rst_ni       (rst_ni),
    .clear_i      (clear),
    .x_valid_i    (x_valid),
    .x_sym_i      (x_sym),
    .x_tag_i      (x_tag),
    .sel_slot_i   (sel_slot),
    .short_valid_i(short_valid),
    .short_phase_i(short_phase),
    .short_dec_i  (short_dec),
    .dd_valid_o   (dd_valid),
    .dd_err_o     (dd_err),
    .dd_epoch_o   (dd_epoch)
  );

  wsc_false_lock u_false_lock (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .clear_i        (clear),
    .cfg_i          (cfg),
    .acc_epoch_i    (fls_acc_epoch),
    .hold_i         (freeze),
    .pair_valid_i   (pair_valid),
    .pair_i         (pair),
    .pair_format_i  (pair_format),
    .pair_epoch_i   (pair_epoch),
    .fls_start_i    (fls_start),
    .fls_busy_o     (fls_busy),
    .fls_done_o     (fls_done),
    .fls_best_o     (fls_best),
    .fls_rotated_o  (fls_rotated),
    .rot_req_valid_o(rot_req_valid),
    .rot_req_angle_o(rot_req_angle),
    .rot_req_epoch_o(rot_req_epoch)
  );

  wsc_gradient #(
    .S(S),
    .T(T)
  ) u_gradient (
    .clk_i       (clk),
    .rst_ni      (rst_ni),
    .clear_i     (clear),
    .cfg_i       (cfg),
    .cfg_commit_i(cfg_commit),
    .adapt_i     (adapt),
    .adapt_en_i  (adapt_en),
    .err_mode_i  (err_mode),
    .dpc_en_i    (dpc_en),
    .freeze_i    (freeze),
    .r_valid_i   (r_valid),
    .r_sample_i  (r_sample),
    .x_valid_i   (x_valid),
    .sel_slot_o  (sel_slot),
    .e_valid_i   (e_valid),
    .e_i         (e_err),
    .e_epoch_i   (e_epoch),
    .dd_valid_i  (dd_valid),
    .dd_err_i    (dd_err),
    .dd_epoch_i  (dd_epoch),
    .dpc_valid_i (dpc_valid),
    .dpc_phase_i (dpc_phase),
    .dpc_epoch_i (dpc_epoch),
    .op_grant_i  (op_grant),
    .op_load_i   (op_load),
    .stage_i     (stage),
    .stage_identity_i(stage_identity),
    .op_reinit_i (op_reinit),
    .centre_shift_i(centre_shift),
    .op_shift_i  (op_shift),
    .shift_i     (row_shift),
    .op_rotate_i (op_rotate),
    .rot_angle_i (rot_angle),
    .acc_sat_o   (acc_sat_bits),
    .coef_o      (coef),
    .coef_epoch_o(coef_epoch),
    .coef_delay_o(coef_delay),
    .coef_load_o (coef_load),
    .acc_epoch_o (fls_acc_epoch)
  );

  // The bench grants the operation of each clock as the control unit does,
  // and the engine applies the grant outside soft reset. A cancellation is
  // the control unit's own event, formed here from the same requests.
  assign op_ack    = u_gradient.u_accum.op_apply;
  assign op_cancel = (op_ack != OP_NONE) && ((op_reinit && (op_ack != OP_REINIT))
                  || (op_shift && (op_ack != OP_SHIFT)) || (op_rotate && (op_ack != OP_ROTATE)));
  assign acc_sat   = |acc_sat_bits;

  // ===========================================================================
  // Stimulus knobs, set by the tests between clocks
  // ===========================================================================

  // Loop bounds held in variables, so that the simulator keeps the loops
  // instead of unrolling them with every call inlined
  int unsigned pols = NUM_POL;
  int unsigned symbols = S;
  int unsigned samples = 2 * S;
  int unsigned taps = T;
  int unsigned words = NUM_WORDS;
  int unsigned selected = NUM_SELECTED;
  int unsigned sample_words = SAMPLE_WORDS;
  int unsigned symbol_words = SYMBOL_WORDS;
  int unsigned coef_words = COEF_WORDS;
  int unsigned err_words = ERR_WORDS;
  int unsigned short_words = SHORT_WORDS;
  int unsigned port_depth = PORT_TO_R;
  int unsigned x_depth = R_TO_X;
  int unsigned rings = RINGS_TOTAL;
  int unsigned phases = BPS_PHASES;
  int          mu_min = MU_SHIFT_MIN;
  int          mu_max = MU_SHIFT_MAX;

  // Blocks at the input port with probability valid_num/valid_den, or in
  // bursts
  int unsigned valid_num = 3;
  int unsigned valid_den = 4;
  int unsigned burst_on = 0;
  int unsigned burst_off = 0;

  r_mode_e     r_mode = R_UNIFORM;
  x_mode_e     x_mode = X_UNIFORM;
  int          x_amplitude = 2047;
  sample_t     r_const = '0;
  bit          r_const_flip = 1'b0;
  xsym_t       x_const = '0;
  bit          x_flip = 1'b0;
  bit          flip_state = 1'b0;
  real         r_noise = 1.0;
  real         x_noise = 4.0;
  real         mix_angle = 0.3;
  real         mix_phase = 0.7;
  // Symbols on the even samples, so that the centre tap takes them, and a
  // differential phase between the polarizations before the mixing
  bit          r_even = 1'b0;
  real         diff_phase = 0.0;
  real         common_phase = 0.0;
  real         r_amplitude = 32.0;

  // Commits at accepted blocks, and the ranges of the committed fields
  int unsigned commit_num = 0;
  int unsigned commit_den = 1000;
  // Random commits also draw the plain-CMA moduli
  bit          modulus_random = 1'b0;
  int          mu_lo = MU_SHIFT_MIN;
  int          mu_hi = MU_SHIFT_MAX;
  int unsigned leak_num = 1;
  int unsigned leak_den = 2;
  int          format_fixed = -1;

  // ADAPT_EN and freeze, each toggled with probability toggle/1000 per clock
  int unsigned adapt_toggle = 0;
  int unsigned freeze_toggle = 0;
  bit          adapt_q = 1'b1;
  bit          freeze_q = 1'b0;

  // Error mode and DPC enable, changed with probability rate/1000 per clock
  int unsigned mode_rate = 0;
  int unsigned dpc_toggle = 0;
  err_mode_e   err_mode_q = ERR_CMA_QAM;
  bit          dpc_en_q = 1'b0;

  // False-lock search starts per 1000 clocks, and whether its rotation
  // requests go to the gradient engine
  int unsigned fls_rate = 0;
  bit          fls_rotates = 1'b1;
  bit          req_fls = 1'b0;

  // Short estimate from the carrier recovery stage, or random
  bit          short_random = 1'b0;

  // Coefficient requests per 1000 clocks, and staging writes
  int unsigned load_rate = 0;
  int unsigned reinit_rate = 0;
  int unsigned rotate_rate = 0;
  int unsigned shift_rate = 0;
  // Random centring shifts of the re-initializations, zero otherwise
  bit          centre_random = 1'b0;
  int unsigned meet_rate = 0;
  int unsigned stage_rate = 0;
  int          stage_amplitude = 2048;

  // One-shot requests from the tests, taken at the end of the clock
  bit          req_load = 1'b0;
  bit          req_reinit = 1'b0;
  bit          req_rotate = 1'b0;
  int          req_angle = 0;
  bit          req_shift = 1'b0;
  int          req_shifts[NUM_POL] = '{0, 0};
  int          req_centre = 0;
  bit          req_commit = 1'b0;
  cfg_t        req_cfg;
  int unsigned clear_left = 0;

  // Directed block at the ingress output, with its butterfly output
  bit          inject = 1'b0;
  r_block_t    inject_r;
  x_block_t    inject_x;
  format_e     inject_format = FMT_QPSK;

  // ===========================================================================
  // Bench state
  // ===========================================================================

  chandle      grad_model = null;
  chandle      blind_model = null;
  chandle      fls_model = null;
  chandle      dd_model = null;
  chandle      carrier_model = null;

  port_rec_t   port_line[PORT_TO_R];
  x_rec_t      x_line[R_TO_X];
  r_block_t    r_prev;
  coef_set_t   bank;
  logic [EPOCH_W-1:0] bank_epoch;
  bit          pend_load;
  bit          pend_reinit;
  bit          pend_rotate;
  int          pend_angle;
  bit          pend_shift;
  int          pend_shifts[NUM_POL];
  int          pend_centre;
  delay_report_t bank_delay;
  coef_set_t   stage_q;
  cfg_t        cfg_q;
  bit          commit_q;
  int unsigned burst_count = 0;
  bit          burst_phase = 1'b1;

  // Values of the clock, from drive() to evaluate()
  port_rec_t   port_now;
  bit          commit_now;
  cfg_t        cfg_after;
  x_rec_t      x_new;

  // Latency of e_valid_o, measured on an isolated block
  int          e_lat = 0;

  // Clocks left in which a rotation writes its taps
  int unsigned rot_busy = 0;

  // Statistics
  bit          comparing = 1'b0;
  longint unsigned blocks_compared = 0;
  longint unsigned loads_compared = 0;
  longint unsigned errors_compared = 0;
  longint unsigned dd_compared = 0;
  longint unsigned dpc_compared = 0;
  longint unsigned pairs_compared = 0;
  longint unsigned searches_done = 0;
  longint unsigned rotations_requested = 0;
  longint unsigned sat_seen = 0;
  longint unsigned ops_seen[5];
  longint unsigned cancels_seen = 0;
  longint unsigned mode_clocks[4];
  int unsigned     mismatch_clocks = 0;

  // ===========================================================================
  // Stimulus generation
  // ===========================================================================

  `include "wsc_tb_adapt_stimulus.svh"

  // ===========================================================================
  // Drive the pins of a clock, one time unit after its edge
  // ===========================================================================

  // Every source of these pins is a register of the slice that the hard
  // reset clears at once
  function automatic void drive_reset();
    clear         = 1'b0;
    cfg           = cfg_reset(S);
    cfg_commit    = 1'b0;
    adapt         = 1'b0;
    err_mode      = ERR_CMA;
    dpc_en        = 1'b0;
    freeze        = 1'b0;
    r_valid       = 1'b0;
    r_sample      = '0;
    x_valid       = 1'b0;
    x_sym         = '0;
    x_tag         = '0;
    op_grant      = OP_NONE;
    op_load       = 1'b0;
    stage         = '0;
    stage_identity = 1'b0;
    adapt_en      = 1'b1;
    op_reinit     = 1'b0;
    centre_shift  = '0;
    op_shift      = 1'b0;
    row_shift     = '0;
    op_rotate     = 1'b0;
    rot_angle     = '0;
    fls_start     = 1'b0;
    short_valid   = 1'b0;
    short_phase   = '0;
    short_dec     = '0;
  endfunction

  int c_x_re[SYMBOL_WORDS];
  int c_x_im[SYMBOL_WORDS];
  int c_sel[NUM_SELECTED];
  int c_z_re[SYMBOL_WORDS];
  int c_z_im[SYMBOL_WORDS];
  int c_z_valid;
  int c_z_format;
  int c_z_frame_start;
  int c_z_epoch;
  int c_phase;
  int c_short_valid;
  int c_short_phase;
  int c_short_dec[SHORT_WORDS];

  // Short estimate of this clock from the carrier recovery stage, which
  // sees the butterfly output and slots of this clock
  function automatic void drive_short();
    for (int i = 0; i < symbol_words; i++) begin
      c_x_re[i] = 0;
      c_x_im[i] = 0;
    end
    for (int p = 0; p < pols; p++) begin
      for (int k = 0; k < symbols; k++) begin
        c_x_re[p*SYMBOL_STRIDE+k] = int'(x_sym[p][k].re);
        c_x_im[p*SYMBOL_STRIDE+k] = int'(x_sym[p][k].im);
      end
    end
    for (int i = 0; i < selected; i++) c_sel[i] = int'(sel_slot[i]);
    wsc_dpi_carrier_step(carrier_model, int'(rst_ni), int'(clear), int'(cfg.bps_half),
                         int'(x_valid), c_x_re, c_x_im, int'(x_tag.tag.format), 0,
                         int'(x_tag.epoch), c_sel, c_z_valid, c_z_re, c_z_im, c_z_format,
                         c_z_frame_start, c_z_epoch, c_phase, c_short_valid, c_short_phase,
                         c_short_dec);
    short_valid = (c_short_valid != 0);
    short_phase = BPS_PHASE_W'(c_short_phase);
    for (int i = 0; i < phases; i++) begin
      for (int p = 0; p < pols; p++) begin
        for (int n = 0; n < selected; n++) begin
          short_dec[i][p][n] = 6'(c_short_dec[(i*2+p)*4+n]);
        end
      end
    end
    // Random level indices below the format's count, in clocks without a
    // block as well
    if (short_random) begin
      short_phase = BPS_PHASE_W'(rng.range(0, BPS_PHASES - 1));
      for (int i = 0; i < phases; i++) begin
        for (int p = 0; p < pols; p++) begin
          for (int n = 0; n < selected; n++) begin
            int lv = levels((c_short_valid != 0) ? dd_format_at_short() : 2);
            short_dec[i][p][n] = {3'(rng.range(0, lv - 1)), 3'(rng.range(0, lv - 1))};
          end
        end
      end
    end
  endfunction

  // Format of the block whose short estimate is presented now, from the
  // butterfly output six clocks earlier
  format_e fmt_line[8];

  function automatic int dd_format_at_short();
    return int'(fmt_line[5]);
  endfunction

  task automatic drive();
    port_rec_t r_rec;
    r_block_t  r_now;

    port_now = '{valid: 1'b0, format: FMT_QPSK, frame_start: 1'b0};
    commit_now = 1'b0;
    x_new = '{valid: 1'b0, x: '0, tag: '0};

    if (!rst_ni) begin
      drive_reset();
      drive_short();
      return;
    end

    clear = (clear_left != 0);

    // Input port, where commits happen at accepted blocks
    if (!clear && !inject) begin
      port_now.valid = next_valid();
    end
    if (port_now.valid && rng.chance(commit_num, commit_den)) begin
      cfg_after = random_cfg();
      commit_now = 1'b1;
    end
    port_now.format = commit_now ? cfg_after.format : cfg_q.format;
    port_now.frame_start = rng.chance(1, 16);

    // Ingress output, filtered with the bank of this clock
    r_rec = port_line[PORT_TO_R-1];
    if (inject) begin
      r_rec = '{valid: 1'b1, format: inject_format, frame_start: 1'b0};
    end
    if (r_rec.valid) begin
      r_now = inject ? inject_r : make_r(r_rec.format);
      x_new.valid = 1'b1;
      x_new.x = inject ? inject_x : make_x(r_now, r_prev);
      x_new.tag.tag.format = r_rec.format;
      x_new.tag.tag.format_prev = r_rec.format;
      x_new.tag.tag.format_lane = '0;
      x_new.tag.tag.frame_start = r_rec.frame_start;
      x_new.tag.epoch = bank_epoch;
      x_new.tag.delay = bank_delay;
      bank_delay = DELAY_EMPTY;
    end else begin
      for (int q = 0; q < pols; q++) begin
        for (int n = 0; n < samples; n++) begin
          r_now[q][n].re = SAMPLE_W'(rng.range(-128, 127));
          r_now[q][n].im = SAMPLE_W'(rng.range(-128, 127));
        end
      end
    end
    inject = 1'b0;

    r_valid  = r_rec.valid;
    r_sample = r_now;

    // Butterfly output, with noise in clocks without a block
    x_valid = x_line[R_TO_X-1].valid;
    x_tag   = x_line[R_TO_X-1].tag;
    if (x_valid) begin
      x_sym = x_line[R_TO_X-1].x;
    end else begin
      for (int p = 0; p < pols; p++) begin
        for (int k = 0; k < symbols; k++) begin
          x_sym[p][k].re = X_W'(rng.range(-2048, 2047));
          x_sym[p][k].im = X_W'(rng.range(-2048, 2047));
        end
      end
    end

    cfg           = cfg_q;
    cfg_commit    = commit_q;
    adapt         = adapt_q;
    err_mode      = err_mode_q;
    dpc_en        = dpc_en_q;
    freeze        = freeze_q;
    op_grant      = OP_NONE;
    if (pend_load) op_grant = OP_LOAD;
    else if (rot_busy != 0) op_grant = OP_NONE;
    else if (pend_reinit) op_grant = OP_REINIT;
    else if (pend_shift) op_grant = OP_SHIFT;
    else if (pend_rotate) op_grant = OP_ROTATE;
    op_load       = pend_load;
    op_reinit     = pend_reinit;
    centre_shift  = SHIFT_W'(pend_centre);
    op_shift      = pend_shift;
    row_shift[0]  = SHIFT_W'(pend_shifts[0]);
    row_shift[1]  = SHIFT_W'(pend_shifts[1]);
    op_rotate     = pend_rotate;
    rot_angle     = ROT_ANGLE_W'(pend_angle);
    stage         = stage_q;
    fls_start     = req_fls;
    req_fls       = 1'b0;
    drive_short();
  endtask

  // ===========================================================================
  // Model steps, comparison and the edge that ends the clock
  // ===========================================================================

  int m_cfg[CFG_WORDS];
  int m_r_re[SAMPLE_WORDS];
  int m_r_im[SAMPLE_WORDS];
  int m_x_re[SYMBOL_WORDS];
  int m_x_im[SYMBOL_WORDS];
  int m_stage_re[COEF_WORDS];
  int m_stage_im[COEF_WORDS];
  int m_sel_in[NUM_SELECTED];
  int m_e_in_re[ERR_WORDS];
  int m_e_in_im[ERR_WORDS];
  int m_dd_in_re[ERR_WORDS];
  int m_dd_in_im[ERR_WORDS];
  int m_short_in[SHORT_WORDS];

  // Gradient engine
  int m_sel_slot[NUM_SELECTED];
  int m_op_ack;
  int m_op_cancel;
  int m_acc_sat;
  int m_coef_re[COEF_WORDS];
  int m_coef_im[COEF_WORDS];
  int m_coef_epoch;
  int m_coef_delay;
  int m_coef_load;
  int m_acc_epoch;

  // Blind error unit
  int m_e_valid;
  int m_e_re[ERR_WORDS];
  int m_e_im[ERR_WORDS];
  int m_e_epoch;
  int m_pair_valid;
  int m_pair_angle;
  int m_pair_ring0;
  int m_pair_ring1;
  int m_pair_format;
  int m_pair_epoch;
  int m_dpc_valid;
  int m_dpc_phase;
  int m_dpc_epoch;

  // DD error unit
  int m_dd_valid;
  int m_dd_re[ERR_WORDS];
  int m_dd_im[ERR_WORDS];
  int m_dd_epoch;

  // False-lock search
  int m_fls_busy;
  int m_fls_done;
  int m_fls_best;
  int m_fls_rotated;
  int m_rot_valid;
  int m_rot_angle;
  int m_rot_epoch;

  // Mismatches of one clock are listed field by field up to a limit, and
  // count as one failure with a summary line
  localparam int unsigned MAX_DETAIL = 40;

  int unsigned detail_lines = 0;
  string       clock_fields = "";
  int unsigned clock_words = 0;

  function automatic void mismatch(string field, int index, longint expected, longint observed);
    if (detail_lines < MAX_DETAIL) begin
      $display("MISMATCH clock %0d %s[%0d] expected %0d observed %0d", cycle, field, index,
               expected, observed);
    end
    detail_lines++;
    if (field == "coef.re" || field == "coef.im") begin
      clock_words++;
    end else begin
      clock_fields = {clock_fields, " ", field};
    end
  endfunction

  function automatic void model_inputs();
    cfg_to_words(cfg, m_cfg);
    for (int i = 0; i < sample_words; i++) begin
      m_r_re[i] = 0;
      m_r_im[i] = 0;
    end
    for (int i = 0; i < symbol_words; i++) begin
      m_x_re[i] = 0;
      m_x_im[i] = 0;
    end
    for (int i = 0; i < coef_words; i++) begin
      m_stage_re[i] = 0;
      m_stage_im[i] = 0;
    end
    for (int q = 0; q < pols; q++) begin
      for (int n = 0; n < samples; n++) begin
        m_r_re[q*SAMPLE_STRIDE+n] = int'(r_sample[q][n].re);
        m_r_im[q*SAMPLE_STRIDE+n] = int'(r_sample[q][n].im);
      end
      for (int k = 0; k < symbols; k++) begin
        m_x_re[q*SYMBOL_STRIDE+k] = int'(x_sym[q][k].re);
        m_x_im[q*SYMBOL_STRIDE+k] = int'(x_sym[q][k].im);
      end
    end
    for (int w = 0; w < words; w++) begin
      m_stage_re[w] = int'(stage[w/(2*T)][(w/T)%2][w%T].re);
      m_stage_im[w] = int'(stage[w/(2*T)][(w/T)%2][w%T].im);
    end
    for (int i = 0; i < selected; i++) m_sel_in[i] = int'(sel_slot[i]);
    for (int p = 0; p < pols; p++) begin
      for (int i = 0; i < selected; i++) begin
        m_e_in_re[p*NUM_SELECTED+i] = int'(e_err[p][i].re);
        m_e_in_im[p*NUM_SELECTED+i] = int'(e_err[p][i].im);
        m_dd_in_re[p*NUM_SELECTED+i] = int'(dd_err[p][i].re);
        m_dd_in_im[p*NUM_SELECTED+i] = int'(dd_err[p][i].im);
      end
    end
    for (int i = 0; i < phases; i++) begin
      for (int p = 0; p < pols; p++) begin
        for (int n = 0; n < selected; n++) m_short_in[(i*2+p)*4+n] = int'(short_dec[i][p][n]);
      end
    end
  endfunction

  // Every unit model takes the pins of its unit as driven in the slice, so
  // the errors that feed the gradient model are those of the RTL units,
  // which are compared with their own models in the same clock
  function automatic void model_step();
    model_inputs();
    wsc_dpi_blind_step(blind_model, int'(rst_ni), int'(clear), m_cfg, int'(cfg.dpc_weight),
                       int'(err_mode), int'(dpc_en), int'(x_valid), m_x_re, m_x_im,
                       int'(x_tag.tag.format), int'(x_tag.epoch), m_sel_in, m_e_valid, m_e_re,
                       m_e_im, m_e_epoch, m_pair_valid, m_pair_angle, m_pair_ring0, m_pair_ring1,
                       m_pair_format, m_pair_epoch, m_dpc_valid, m_dpc_phase, m_dpc_epoch);
    wsc_dpi_dd_step(dd_model, int'(rst_ni), int'(clear), int'(x_valid), m_x_re, m_x_im,
                    int'(x_tag.tag.format), int'(x_tag.epoch), m_sel_in, int'(short_valid),
                    int'(short_phase), m_short_in, m_dd_valid, m_dd_re, m_dd_im, m_dd_epoch);
    wsc_dpi_fls_step(fls_model, int'(rst_ni), int'(clear), int'(cfg.format), int'(cfg.fls_pairs),
                     int'(cfg.fls_margin), int'(fls_acc_epoch), int'(freeze), int'(pair_valid),
                     int'(pair.angle), int'(pair.ring[0]), int'(pair.ring[1]), int'(pair_format),
                     int'(pair_epoch), int'(fls_start), m_fls_busy, m_fls_done, m_fls_best,
                     m_fls_rotated, m_rot_valid, m_rot_angle, m_rot_epoch);
    wsc_dpi_grad_step(grad_model, int'(rst_ni), int'(clear), m_cfg, int'(cfg.mu_dd),
                      int'(cfg.mu_dpc), int'(cfg_commit), int'(adapt && adapt_en), int'(err_mode),
                      int'(dpc_en), int'(freeze), int'(r_valid), m_r_re, m_r_im, int'(x_valid),
                      int'(e_valid), m_e_in_re, m_e_in_im, int'(e_epoch), int'(dd_valid),
                      m_dd_in_re, m_dd_in_im, int'(dd_epoch), int'(dpc_valid), int'(dpc_phase),
                      int'(dpc_epoch), int'(op_load), m_stage_re, m_stage_im, int'(op_reinit),
                      int'(centre_shift), int'(op_shift), int'(row_shift[0]), int'(row_shift[1]),
                      int'(op_rotate), int'(rot_angle), m_sel_slot, m_op_ack, m_op_cancel,
                      m_acc_sat, m_coef_re, m_coef_im, m_coef_epoch, m_coef_delay, m_coef_load,
                      m_acc_epoch);
  endfunction

  // One line per clock of pins and outputs, from +TRACE_FROM to +TRACE_TO
  bit              trace = 1'b0;
  longint unsigned trace_from = 0;
  longint unsigned trace_to = 0;

  function automatic void trace_clock();
    string pins;
    string outs;
    pins = $sformatf("TRACE %0d rst %0b clr %0b cmt %0b pat %h+%0d mu %0d/%0d/%0d lk %0d ad %0b fz %0b md %0d dpc %0b r %0b x %0b ep %0d",
                     cycle, rst_ni, clear, cfg_commit, cfg.slot, cfg.slot_step, cfg.mu_cma,
                     cfg.mu_dd, cfg.mu_dpc, cfg.leak, adapt, freeze, err_mode, dpc_en, r_valid,
                     x_valid, x_tag.epoch);
    outs = $sformatf(" ld %0b ri %0b ro %0b | sel %h ack %0d/%0d can %0b/%0b sat %0b/%0b", op_load,
                     op_reinit, op_rotate, sel_slot, op_ack, m_op_ack, op_cancel, m_op_cancel,
                     acc_sat, m_acc_sat);
    $display("%s%s cl %0b/%0b cep %0d/%0d aep %0d e %0b/%0b dd %0b/%0b dpc %0b/%0b %0d/%0d fls %0b%0b/%0b%0b",
             pins, outs, coef_load, m_coef_load, coef_epoch, m_coef_epoch, m_acc_epoch, e_valid,
             m_e_valid, dd_valid, m_dd_valid, dpc_valid, m_dpc_valid, dpc_phase, m_dpc_phase,
             fls_busy, fls_done, m_fls_busy, m_fls_done);
  endfunction

  function automatic void compare_errors(string name, err_set_t got, int want_re[ERR_WORDS],
                                         int want_im[ERR_WORDS]);
    for (int p = 0; p < pols; p++) begin
      for (int i = 0; i < selected; i++) begin
        int w = p * NUM_SELECTED + i;
        if (got[p][i].re !== ERR_W'(want_re[w])) mismatch({name, ".re"}, w, want_re[w], got[p][i].re);
        if (got[p][i].im !== ERR_W'(want_im[w])) mismatch({name, ".im"}, w, want_im[w], got[p][i].im);
      end
    end
  endfunction

  function automatic void compare_model();
    coef_t c;
    clock_fields = "";
    clock_words = 0;

    // Gradient engine
    for (int i = 0; i < selected; i++) begin
      if (sel_slot[i] !== 4'(m_sel_slot[i])) mismatch("sel_slot", i, m_sel_slot[i], sel_slot[i]);
    end
    if (op_ack !== coef_op_e'(m_op_ack)) mismatch("op_ack", 0, m_op_ack, op_ack);
    if (op_cancel !== 1'(m_op_cancel)) mismatch("op_cancel", 0, m_op_cancel, op_cancel);
    if (acc_sat !== 1'(m_acc_sat)) mismatch("acc_sat", 0, m_acc_sat, acc_sat);
    if (coef_load !== 1'(m_coef_load)) mismatch("coef_load", 0, m_coef_load, coef_load);
    if (coef_epoch !== EPOCH_W'(m_coef_epoch)) mismatch("coef_epoch", 0, m_coef_epoch, coef_epoch);
    // Delay report as one word of the model: shift of row 0 in bits 5:0, of
    // row 1 in bits 13:8, op in bit 16 and unknown in bit 17
    if (int'({coef_delay.unknown, coef_delay.op, 2'b00, coef_delay.shift[1], 2'b00,
              coef_delay.shift[0]}) != m_coef_delay) begin
      mismatch("coef_delay", 0, m_coef_delay, {coef_delay.unknown, coef_delay.op, 2'b00,
                                               coef_delay.shift[1], 2'b00, coef_delay.shift[0]});
    end
    if (fls_acc_epoch !== EPOCH_W'(m_acc_epoch)) mismatch("acc_epoch", 0, m_acc_epoch, fls_acc_epoch);
    // The registered set always matches the bank, so it is compared in
    // every clock and not only with the load strobe
    for (int w = 0; w < words; w++) begin
      c = coef[w/(2*T)][(w/T)%2][w%T];
      if (c.re !== COEF_W'(m_coef_re[w])) mismatch("coef.re", w, m_coef_re[w], c.re);
      if (c.im !== COEF_W'(m_coef_im[w])) mismatch("coef.im", w, m_coef_im[w], c.im);
    end
    if (coef_load === 1'b1 || m_coef_load != 0) loads_compared++;

    // Blind error unit; data fields have a meaning only with their valid
    if (e_valid !== 1'(m_e_valid)) mismatch("e_valid", 0, m_e_valid, e_valid);
    if (m_e_valid != 0) begin
      compare_errors("e", e_err, m_e_re, m_e_im);
      if (e_epoch !== EPOCH_W'(m_e_epoch)) mismatch("e_epoch", 0, m_e_epoch, e_epoch);
      errors_compared++;
    end
    if (pair_valid !== 1'(m_pair_valid)) mismatch("pair_valid", 0, m_pair_valid, pair_valid);
    if (m_pair_valid != 0) begin
      if (pair.angle !== DPC_ANGLE_W'(m_pair_angle)) mismatch("pair.angle", 0, m_pair_angle, pair.angle);
      if (pair.ring[0] !== RING_IDX_W'(m_pair_ring0)) mismatch("pair.ring", 0, m_pair_ring0, pair.ring[0]);
      if (pair.ring[1] !== RING_IDX_W'(m_pair_ring1)) mismatch("pair.ring", 1, m_pair_ring1, pair.ring[1]);
      if (pair_format !== format_e'(m_pair_format)) mismatch("pair_format", 0, m_pair_format, pair_format);
      if (pair_epoch !== EPOCH_W'(m_pair_epoch)) mismatch("pair_epoch", 0, m_pair_epoch, pair_epoch);
      pairs_compared++;
    end
    if (dpc_valid !== 1'(m_dpc_valid)) mismatch("dpc_valid", 0, m_dpc_valid, dpc_valid);
    if (m_dpc_valid != 0) begin
      if (dpc_phase !== DPC_SUM_W'(m_dpc_phase)) mismatch("dpc_phase", 0, m_dpc_phase, dpc_phase);
      if (dpc_epoch !== EPOCH_W'(m_dpc_epoch)) mismatch("dpc_epoch", 0, m_dpc_epoch, dpc_epoch);
      dpc_compared++;
    end

    // DD error unit
    if (dd_valid !== 1'(m_dd_valid)) mismatch("dd_valid", 0, m_dd_valid, dd_valid);
    if (m_dd_valid != 0) begin
      compare_errors("dd_err", dd_err, m_dd_re, m_dd_im);
      if (dd_epoch !== EPOCH_W'(m_dd_epoch)) mismatch("dd_epoch", 0, m_dd_epoch, dd_epoch);
      dd_compared++;
    end

    // False-lock search
    if (fls_busy !== 1'(m_fls_busy)) mismatch("fls_busy", 0, m_fls_busy, fls_busy);
    if (fls_done !== 1'(m_fls_done)) mismatch("fls_done", 0, m_fls_done, fls_done);
    if (fls_best !== FLS_OFFSET_W'(m_fls_best)) mismatch("fls_best", 0, m_fls_best, fls_best);
    if (fls_rotated !== 1'(m_fls_rotated)) mismatch("fls_rotated", 0, m_fls_rotated, fls_rotated);
    if (rot_req_valid !== 1'(m_rot_valid)) mismatch("rot_req_valid", 0, m_rot_valid, rot_req_valid);
    if (m_rot_valid != 0) begin
      if (rot_req_angle !== ROT_ANGLE_W'(m_rot_angle)) mismatch("rot_req_angle", 0, m_rot_angle, rot_req_angle);
      if (rot_req_epoch !== EPOCH_W'(m_rot_epoch)) mismatch("rot_req_epoch", 0, m_rot_epoch, rot_req_epoch);
    end
    if (m_fls_done != 0) searches_done++;
    if (m_rot_valid != 0) rotations_requested++;

    check_count++;
    if (clock_fields != "" || clock_words != 0) begin
      mismatch_clocks++;
      fail($sformatf("clock %0d: model mismatch in fields {%s } and %0d coefficient components",
                     cycle, clock_fields, clock_words));
    end
  endfunction

  // Rules that need no model: operation priority, the coefficient range and
  // the slot range
  function automatic void check_rules();
    coef_t    c;
    coef_op_e expected_op = OP_NONE;

    if (rst_ni && !clear) begin
      if (op_load) expected_op = OP_LOAD;
      else if (rot_busy != 0) expected_op = OP_NONE;
      else if (op_reinit) expected_op = OP_REINIT;
      else if (op_shift) expected_op = OP_SHIFT;
      else if (op_rotate) expected_op = OP_ROTATE;
    end
    check(op_ack === expected_op,
          $sformatf("clock %0d: op_ack %0d, priority load, reinit, shift, rotate gives %0d", cycle, op_ack,
                    expected_op));
    if (!rst_ni || clear || expected_op == OP_LOAD) rot_busy = 0;
    else if (expected_op == OP_ROTATE) rot_busy = ROT_BUSY;
    else if (rot_busy != 0) rot_busy--;

    if (coef_load === 1'b1) begin
      for (int w = 0; w < words; w++) begin
        c = coef[w/(2*T)][(w/T)%2][w%T];
        check(c.re != -12'sd2048 && c.im != -12'sd2048,
              $sformatf("clock %0d: coefficient word %0d outside [-2047, 2047]", cycle, w));
      end
    end

    for (int i = 0; i < selected; i++) begin
      check(sel_slot[i] < S, $sformatf("clock %0d: sel_slot[%0d] = %0d not below S", cycle, i,
                                       sel_slot[i]));
    end
  endfunction

  function automatic void reset_bench();
    for (int i = 0; i < port_depth; i++) port_line[i] = '{valid: 1'b0, format: FMT_QPSK, frame_start: 1'b0};
    for (int i = 0; i < x_depth; i++) x_line[i] = '{valid: 1'b0, x: '0, tag: '0};
    r_prev = '0;
    bank = identity_set();
    bank_epoch = '0;
    bank_delay = DELAY_EMPTY;
  endfunction

  // Shifts and centring shifts within the range of the taps
  function automatic int shift_value();
    return rng.range(-int'((T - 1) / 4), int'((T - 1) / 4));
  endfunction

  function automatic void request_ops();
    req_centre = centre_random ? shift_value() : 0;
    if (rng.chance(shift_rate, 1000) || (rng.chance(meet_rate, 1000) && rng.chance(1, 2))) begin
      req_shift = 1'b1;
      req_shifts = '{shift_value(), shift_value()};
    end
    if (rng.chance(load_rate, 1000)) req_load = 1'b1;
    if (rng.chance(reinit_rate, 1000)) req_reinit = 1'b1;
    if (rng.chance(rotate_rate, 1000)) begin
      req_rotate = 1'b1;
      req_angle = rng.range(0, 1023);
    end
    if (rng.chance(meet_rate, 1000)) begin
      case (rng.range(0, 3))
        0: begin
          req_load = 1'b1;
          req_reinit = 1'b1;
        end
        1: begin
          req_load = 1'b1;
          req_rotate = 1'b1;
        end
        2: begin
          req_reinit = 1'b1;
          req_rotate = 1'b1;
        end
        default: begin
          req_load = 1'b1;
          req_reinit = 1'b1;
          req_rotate = 1'b1;
        end
      endcase
      req_angle = rng.range(0, 1023);
    end
    if (rng.chance(stage_rate, 1000)) begin
      if (rng.chance(1, 2)) begin
        stage_q = random_set(stage_amplitude);
      end else begin
        int w = rng.range(0, NUM_WORDS - 1);
        stage_q[w/(2*T)][(w/T)%2][w%T].re = COEF_W'(rng.range(-2048, 2047));
        stage_q[w/(2*T)][(w/T)%2][w%T].im = COEF_W'(rng.range(-2048, 2047));
      end
    end
    if (rng.chance(fls_rate, 1000)) req_fls = 1'b1;
    if (rng.chance(mode_rate, 1000)) err_mode_q = err_mode_e'(rng.range(0, 2));
    if (rng.chance(dpc_toggle, 1000)) dpc_en_q = !dpc_en_q;
  endfunction

  task automatic evaluate();
    if (!rst_ni) begin
      reset_bench();
      // The reset may have come after drive() stepped the carrier stage in
      // this clock, and it clears the stage at once
      wsc_dpi_carrier_step(carrier_model, 0, 0, 0, 0, c_x_re, c_x_im, 0, 0, 0, c_sel, c_z_valid,
                           c_z_re, c_z_im, c_z_format, c_z_frame_start, c_z_epoch, c_phase,
                           c_short_valid, c_short_phase, c_short_dec);
    end
    model_step();
    if (trace && cycle >= trace_from && cycle <= trace_to) trace_clock();
    if (comparing) begin
      compare_model();
      check_rules();
      if (x_valid && rst_ni && !clear) blocks_compared++;
      if (acc_sat === 1'b1) sat_seen++;
      if (op_ack !== OP_NONE) ops_seen[int'(op_ack)]++;
      if (op_cancel === 1'b1) cancels_seen++;
      mode_clocks[int'(err_mode)]++;
    end

    for (int i = 7; i > 0; i--) fmt_line[i] = fmt_line[i-1];
    fmt_line[0] = x_tag.tag.format;

    if (!rst_ni) begin
      reset_bench();
      cfg_q = cfg_reset(S);
      commit_q = 1'b0;
      pend_load = 1'b0;
      pend_reinit = 1'b0;
      pend_rotate = 1'b0;
      pend_shift = 1'b0;
      req_load = 1'b0;
      req_reinit = 1'b0;
      req_rotate = 1'b0;
      req_shift = 1'b0;
      req_commit = 1'b0;
      req_fls = 1'b0;
      clear_left = 0;
      inject = 1'b0;
      comparing = 1'b1;
      return;
    end

    // Operations acknowledged in this clock leave the pending set, and any
    // operation takes every pending re-initialization and rotation with it
    if (op_ack === OP_LOAD) pend_load = 1'b0;
    if (op_ack !== OP_NONE) begin
      pend_reinit = 1'b0;
      pend_rotate = 1'b0;
      pend_shift = 1'b0;
    end
    request_ops();

    // A rotation requested by the false-lock search becomes pending like a
    // software request
    if (rot_req_valid === 1'b1 && fls_rotates) begin
      req_rotate = 1'b1;
      req_angle = int'(rot_req_angle);
    end
    if (req_load) pend_load = 1'b1;
    if (req_reinit) begin
      pend_reinit = 1'b1;
      pend_centre = req_centre;
    end
    if (req_rotate) begin
      pend_rotate = 1'b1;
      pend_angle = req_angle;
    end
    if (req_shift) begin
      pend_shift = 1'b1;
      pend_shifts = req_shifts;
    end
    req_load = 1'b0;
    req_reinit = 1'b0;
    req_rotate = 1'b0;
    req_shift = 1'b0;

    // Butterfly bank and the block lines
    if (coef_load === 1'b1) begin
      bank = coef;
      bank_epoch = coef_epoch;
      bank_delay = delay_merge(bank_delay, coef_delay);
    end
    for (int i = x_depth - 1; i > 0; i--) x_line[i] = x_line[i-1];
    x_line[0] = x_new;
    if (r_valid) r_prev = r_sample;
    for (int i = port_depth - 1; i > 0; i--) port_line[i] = port_line[i-1];
    port_line[0] = port_now;

    // Soft reset empties the pipeline of the slice and keeps the configuration
    if (clear) begin
      reset_bench();
      clear_left--;
    end

    // Configuration for the next clock
    commit_q = 1'b0;
    if (commit_now) begin
      cfg_q = cfg_after;
      commit_q = 1'b1;
    end
    if (req_commit) begin
      cfg_q = req_cfg;
      commit_q = 1'b1;
      req_commit = 1'b0;
    end
    if (rng.chance(adapt_toggle, 1000)) adapt_q = !adapt_q;
    if (rng.chance(freeze_toggle, 1000)) freeze_q = !freeze_q;
  endtask

  always @(posedge clk) begin
    #1 drive();
    #4 evaluate();
  end

  `include "wsc_tb_unit_steps.svh"

  task automatic soft_reset(input int unsigned clocks);
    @(posedge clk);
    clear_left = clocks;
    wait_clocks(clocks + 1);
  endtask

  // Stops the input and lets every block and update leave the pipeline
  task automatic idle(input int unsigned clocks);
    int unsigned saved_num = valid_num;
    int unsigned saved_burst = burst_on;
    valid_num = 0;
    burst_on = 0;
    wait_clocks(clocks);
    valid_num = saved_num;
    burst_on = saved_burst;
  endtask

  // Commit at the end of the clock that has just started
  task automatic commit(input cfg_t value);
    @(posedge clk);
    req_cfg = value;
    req_commit = 1'b1;
    @(posedge clk);
  endtask

  task automatic load(input coef_set_t value);
    @(posedge clk);
    stage_q = value;
    req_load = 1'b1;
    @(posedge clk);
    while (pend_load) @(posedge clk);
  endtask

  // One isolated block after reset sets the latency of e_valid_o
  task automatic measure_e_latency();
    longint unsigned x_clock;
    int              seen = 0;
    int unsigned     saved_num = valid_num;
    int unsigned     saved_burst = burst_on;
    valid_num = 0;
    burst_on = 0;
    wait_clocks(30);
    @(posedge clk);
    inject_r = make_r(FMT_QAM16);
    inject_x = make_x(inject_r, r_prev);
    inject_format = FMT_QAM16;
    inject = 1'b1;
    x_clock = cycle + R_TO_X;
    e_lat = 0;
    wait_until_clock(x_clock);
    for (int d = 0; d < E_SEARCH; d++) begin
      @(negedge clk);
      if (e_valid === 1'b1) begin
        if (seen == 0) e_lat = d;
        seen++;
      end
      @(posedge clk);
    end
    check(seen == 1, $sformatf("one block gave %0d clocks with e_valid_o", seen));
    check(e_lat == int'(E_LAT), $sformatf("e_valid_o %0d clocks after x_valid_i, expected %0d",
                                          e_lat, E_LAT));
    note($sformatf("e_valid_o follows x_valid_i by %0d clocks", e_lat));
    wait_clocks(20);
    valid_num = saved_num;
    burst_on = saved_burst;
  endtask

  task automatic start_test();
    hard_reset(3);
    measure_e_latency();
  endtask

  // Tests set this when they need more than the model comparison
  longint unsigned min_dd = 0;
  longint unsigned min_dpc = 0;
  longint unsigned min_pairs = 0;
  longint unsigned min_searches = 0;

  task automatic finish_test();
    idle(40);
    test_done = 1'b1;
    check(blocks_compared > 0, "no block was compared");
    check(errors_compared > 0, "no blind error was compared");
    check(dd_compared >= min_dd, $sformatf("%0d DD errors compared, at least %0d expected",
                                           dd_compared, min_dd));
    check(dpc_compared >= min_dpc, $sformatf("%0d phase differences compared, at least %0d expected",
                                             dpc_compared, min_dpc));
    check(pairs_compared >= min_pairs, $sformatf("%0d pairs compared, at least %0d expected",
                                                 pairs_compared, min_pairs));
    check(searches_done >= min_searches, $sformatf("%0d searches done, at least %0d expected",
                                                   searches_done, min_searches));
    $display("blocks compared: %0d, coefficient sets compared: %0d, blind errors compared: %0d",
             blocks_compared, loads_compared, errors_compared);
    $display("DD errors compared: %0d, phase differences: %0d, pairs: %0d, searches: %0d, rotations requested: %0d",
             dd_compared, dpc_compared, pairs_compared, searches_done, rotations_requested);
    $display("clocks in ERR_CMA %0d, ERR_CMA_QAM %0d, ERR_DD %0d, mode 3 %0d", mode_clocks[0],
             mode_clocks[1], mode_clocks[2], mode_clocks[3]);
    $display("operations load %0d reinit %0d shift %0d rotate %0d, cancels %0d, saturated updates %0d",
             ops_seen[OP_LOAD], ops_seen[OP_REINIT], ops_seen[OP_SHIFT], ops_seen[OP_ROTATE],
             cancels_seen, sat_seen);
    $display("tb_adapt %s seed %0d S=%0d T=%0d: %0d checks, %0d clocks, %0d clocks with mismatches",
             test_name, seed, S, T, check_count, cycle, mismatch_clocks);
    report_verdict("tb_adapt", test_name);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "wsc_tb_adapt_tests.svh"
  `include "wsc_tb_adapt_timing.svh"
  `include "wsc_tb_adapt_acq.svh"
  `include "wsc_tb_adapt_cover.svh"

  initial begin : main
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("TEST FAILED: no +TEST=name given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;
    if ($value$plusargs("TRACE_FROM=%d", trace_from)) trace = 1'b1;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = trace_from + 100;
    rng = new(seed, 1);
    grad_model = wsc_dpi_grad_new(S, T);
    blind_model = wsc_dpi_blind_new(S);
    fls_model = wsc_dpi_fls_new();
    dd_model = wsc_dpi_dd_new(S);
    carrier_model = wsc_dpi_carrier_new(S);
    if (grad_model == null || blind_model == null || fls_model == null || dd_model == null ||
        carrier_model == null) begin
      $display("TEST FAILED: a stage model refused S=%0d T=%0d", S, T);
      $fatal(1, "no model");
    end
    for (int i = 0; i < 5; i++) ops_seen[i] = 0;
    for (int i = 0; i < 4; i++) mode_clocks[i] = 0;
    for (int i = 0; i < 8; i++) fmt_line[i] = FMT_QPSK;
    drive_reset();
    reset_bench();
    cfg_q = cfg_reset(S);
    stage_q = identity_set();
    req_cfg = cfg_q;
    commit_q = 1'b0;
    pend_load = 1'b0;
    pend_reinit = 1'b0;
    pend_rotate = 1'b0;
    pend_angle = 0;
    pend_shift = 1'b0;
    pend_shifts = '{0, 0};
    pend_centre = 0;
    bank_delay = DELAY_EMPTY;
    $display("tb_adapt test %s seed %0d S=%0d T=%0d", test_name, seed, S, T);

    case (test_name)
      "random":      test_random();
      "coef_ops":    test_coef_ops();
      "full_scale":  test_full_scale();
      "loop_timing": test_loop_timing();
      "resets":      test_resets();
      "cma_start":   test_cma_start();
      "dpc":         test_dpc();
      "false_lock":  test_false_lock();
      "dd_error":    test_dd_error();
      "mode_switch": test_mode_switch();
      "gain_timing": test_gain_timing();
      "fls_saturate": test_fls_saturate();
      "fls_restart": test_fls_restart();
      "dd_saturate": test_dd_saturate();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    finish_test();
  end

endmodule

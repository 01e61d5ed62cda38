// =============================================================================
// wsc_gradient.sv: gradient engine of the adaptation loop
// =============================================================================

`include "wsc_assert.svh"

module wsc_gradient
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
  import wsc_pkg::SHIFT_W;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT,
    parameter int unsigned T = TAPS_PRODUCT
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 clear_i,
    // Only the adaptation fields of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 cfg_commit_i,
    input  logic                                                 adapt_i,
    input  logic                                                 adapt_en_i,
    input  err_mode_e                                            err_mode_i,
    input  logic                                                 dpc_en_i,
    input  logic                                                 freeze_i,
    input  logic                                                 r_valid_i,
    input  sample_t  [     NUM_POL-1:0][         2*S-1:0]        r_sample_i,
    input  logic                                                 x_valid_i,
    output logic     [NUM_SELECTED-1:0][             3:0]        sel_slot_o,
    input  logic                                                 e_valid_i,
    input  err_t     [     NUM_POL-1:0][NUM_SELECTED-1:0]        e_i,
    input  logic     [     EPOCH_W-1:0]                          e_epoch_i,
    input  logic                                                 dd_valid_i,
    input  err_t     [     NUM_POL-1:0][NUM_SELECTED-1:0]        dd_err_i,
    input  logic     [     EPOCH_W-1:0]                          dd_epoch_i,
    input  logic                                                 dpc_valid_i,
    input  logic signed [DPC_SUM_W-1:0]                          dpc_phase_i,
    input  logic     [     EPOCH_W-1:0]                          dpc_epoch_i,
    input  coef_op_e                                             op_grant_i,
    input  logic                                                 op_load_i,
    input  coef_t    [     NUM_POL-1:0][     NUM_POL-1:0][T-1:0] stage_i,
    input  logic                                                 stage_identity_i,
    input  logic                                                 op_reinit_i,
    input  logic signed [     SHIFT_W-1:0]                       centre_shift_i,
    input  logic                                                 op_shift_i,
    input  logic signed [     NUM_POL-1:0][     SHIFT_W-1:0]     shift_i,
    input  logic                                                 op_rotate_i,
    input  logic     [ ROT_ANGLE_W-1:0]                          rot_angle_i,
    output logic     [     NUM_POL-1:0][     NUM_POL-1:0][T-1:0] acc_sat_o,
    output logic     [     EPOCH_W-1:0]                          acc_epoch_o,
    output coef_t    [     NUM_POL-1:0][     NUM_POL-1:0][T-1:0] coef_o,
    output logic     [     EPOCH_W-1:0]                          coef_epoch_o,
    output delay_report_t                                        coef_delay_o,
    output logic                                                 coef_load_o
);

  localparam int unsigned SLOT_W = $clog2(S);

  typedef logic [NUM_SELECTED-1:0][SLOT_W-1:0] slots_t;

  slots_t slot_d, slot_q;

  // Source history: bit n is high when the products of n clocks ago took
  // the decision-directed errors
  localparam int unsigned SOURCE_HISTORY = DD_LAT - BLIND_LAT + 1;

  logic source_dd;
  logic [SOURCE_HISTORY-1:0] source_dd_q;
  logic source_valid;
  logic source_discard;
  logic take_valid;
  // One copy of the source per component of every error at every tap, for
  // the real and for the imaginary sum, each selecting its own error, so
  // that neither the select nor a selected error fans out into many rows
  localparam int unsigned TAKE_COPIES = NUM_POL * NUM_POL * T * NUM_SELECTED * 4;
  (* keep *) logic [NUM_POL-1:0][NUM_POL-1:0][T-1:0][NUM_SELECTED-1:0][1:0][1:0] take_dd_q;
  err_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0][NUM_SELECTED-1:0][1:0] take_err;
  logic [EPOCH_W-1:0] take_epoch;

  logic window_valid;
  sample_digits_t [NUM_POL-1:0][NUM_SELECTED-1:0][NUM_POL-1:0][T-1:0] window;

  logic grad_valid;
  logic [EPOCH_W-1:0] grad_epoch;
  logic sum_dd;
  grad_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] grad;

  logic dpc_term_valid;
  logic [EPOCH_W-1:0] dpc_term_epoch;
  acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] dpc_term;

  logic [MU_SHIFT_W-1:0] mu_blind;

  acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] drain;

  logic inc_valid;
  inc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] inc;
  acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc;
  dpc_acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_top;
  logic epoch_step;

  // ===========================================================================
  // Symbol selection
  // ===========================================================================

  // Reset value of PATTERN: slot i at symbol i*S/4
  function automatic slots_t pattern_reset();
    slots_t slots;
    for (int i = 0; i < NUM_SELECTED; i++) begin
      slots[i] = SLOT_W'(i * (S / NUM_SELECTED));
    end
    return slots;
  endfunction

  localparam slots_t SLOT_RESET = pattern_reset();

  always_comb begin
    slot_d = slot_q;
    for (int i = 0; i < NUM_SELECTED; i++) begin
      if (clear_i || cfg_commit_i) begin
        slot_d[i] = cfg_i.slot[i][SLOT_W-1:0];
      end else if (x_valid_i) begin
        slot_d[i] = slot_q[i] + cfg_i.slot_step[SLOT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= SLOT_RESET;
    end else begin
      slot_q <= slot_d;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      sel_slot_o[i] = 4'(slot_q[i]);
    end
  end

  // ===========================================================================
  // Error source, one clock after err_mode
  // ===========================================================================

  assign source_dd = (err_mode_i == ERR_DD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_dd_q <= '0;
      take_dd_q   <= '0;
    end else if (clear_i) begin
      source_dd_q <= '0;
      take_dd_q   <= '0;
    end else begin
      source_dd_q <= {source_dd_q[SOURCE_HISTORY-2:0], source_dd};
      take_dd_q   <= {TAKE_COPIES{source_dd}};
    end
  end

  // The blind path is shorter, so the first DD blocks after a change from a
  // blind mode have already been used and are dropped
  assign source_valid = source_dd_q[0] ? dd_valid_i : e_valid_i;
  assign source_discard = source_dd_q[0] && !(&source_dd_q);
  assign take_valid = source_valid && !source_discard;
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          for (int i = 0; i < NUM_SELECTED; i++) begin
            for (int sum = 0; sum < 2; sum++) begin
              take_err[p][q][t][i][sum].re =
                  take_dd_q[p][q][t][i][sum][0] ? dd_err_i[p][i].re : e_i[p][i].re;
              take_err[p][q][t][i][sum].im =
                  take_dd_q[p][q][t][i][sum][1] ? dd_err_i[p][i].im : e_i[p][i].im;
            end
          end
        end
      end
    end
  end
  assign take_epoch = source_dd_q[0] ? dd_epoch_i : e_epoch_i;

  // ===========================================================================
  // R delay line and tap windows
  // ===========================================================================

  wsc_grad_delay #(
      .S     (S),
      .T     (T),
      .SLOT_W(SLOT_W)
  ) u_delay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .r_valid_i     (r_valid_i),
      .r_sample_i    (r_sample_i),
      .slot_i        (slot_q),
      .source_dd_i   (source_dd),
      .window_valid_o(window_valid),
      .window_o      (window)
  );

  // ===========================================================================
  // Gradient products and sum
  // ===========================================================================

  wsc_grad_product #(
      .T(T)
  ) u_product (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .e_valid_i     (take_valid),
      .e_i           (take_err),
      .e_epoch_i     (take_epoch),
      .e_dd_i        (source_dd_q[0]),
      .window_valid_i(window_valid),
      .window_i      (window),
      .grad_valid_o  (grad_valid),
      .grad_epoch_o  (grad_epoch),
      .sum_dd_o      (sum_dd),
      .grad_o        (grad)
  );

  // ===========================================================================
  // DPC row term
  // ===========================================================================

  wsc_grad_dpc #(
      .T(T)
  ) u_dpc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .dpc_valid_i (dpc_valid_i && dpc_en_i),
      .dpc_phase_i (dpc_phase_i),
      .dpc_epoch_i (dpc_epoch_i),
      .acc_top_i   (acc_top),
      .mu_i        (cfg_i.mu_dpc),
      .term_valid_o(dpc_term_valid),
      .term_epoch_o(dpc_term_epoch),
      .term_o      (dpc_term)
  );

  // ===========================================================================
  // Leakage source
  // ===========================================================================

  // The increment takes 2^-LEAK of the drain, the out-of-band mode of each
  // tap row, instead of the accumulators themselves, so that the leakage
  // leaves the signal band alone
  wsc_grad_leak #(
      .T(T)
  ) u_leak (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .acc_i  (acc),
      .drain_o(drain)
  );

  // ===========================================================================
  // Gain shift, leakage and increment
  // ===========================================================================

  // 64-QAM runs the blind loops one shift slower than MU_CMA, so that the
  // reset gain serves every format; shifts from 12 up already mean 12
  assign mu_blind = (cfg_i.format == FMT_QAM64 && cfg_i.mu_cma < MU_SHIFT_W'(GRAD_SHIFT_BASE)) ?
      cfg_i.mu_cma + MU_SHIFT_W'(1) : cfg_i.mu_cma;

  wsc_grad_increment #(
      .T(T)
  ) u_increment (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .mu_cma_i    (mu_blind),
      .mu_dd_i     (cfg_i.mu_dd),
      .leak_i      (cfg_i.leak),
      .grad_valid_i(grad_valid),
      .grad_epoch_i(grad_epoch),
      .sum_dd_i    (sum_dd),
      .grad_i      (grad),
      .dpc_valid_i (dpc_term_valid),
      .dpc_epoch_i (dpc_term_epoch),
      .dpc_term_i  (dpc_term),
      .acc_i       (drain),
      .epoch_i     (acc_epoch_o),
      .epoch_step_i(epoch_step),
      .inc_valid_o (inc_valid),
      .inc_o       (inc)
  );

  // ===========================================================================
  // Accumulators and coefficient operations
  // ===========================================================================

  wsc_grad_accum #(
      .T(T)
  ) u_accum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .adapt_i     (adapt_i && adapt_en_i),
      .freeze_i    (freeze_i),
      .inc_valid_i (inc_valid),
      .inc_i       (inc),
      .op_grant_i  (op_grant_i),
      .op_load_i   (op_load_i),
      .stage_i     (stage_i),
      .stage_identity_i(stage_identity_i),
      .op_reinit_i (op_reinit_i),
      .centre_shift_i(centre_shift_i),
      .op_shift_i  (op_shift_i),
      .shift_i     (shift_i),
      .op_rotate_i (op_rotate_i),
      .rot_angle_i (rot_angle_i),
      .acc_sat_o   (acc_sat_o),
      .acc_o       (acc),
      .acc_top_o   (acc_top),
      .epoch_o     (acc_epoch_o),
      .epoch_step_o(epoch_step),
      .coef_o      (coef_o),
      .coef_epoch_o(coef_epoch_o),
      .coef_delay_o(coef_delay_o),
      .coef_load_o (coef_load_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_symbols_pow2, S >= NUM_SELECTED && S <= 16 && (1 << SLOT_W) == S)
  `WSC_ASSERT_STATIC(g_update_clocks, BLIND_LAT + GRAD_STAGES == UPDATE_CLK_CMA &&
                     DD_LAT + GRAD_STAGES == UPDATE_CLK_DD && DPC_LAT + DPC_STAGES == UPDATE_CLK_DPC)
  `WSC_ASSERT_STATIC(g_loop_limit, LOOP_LAT_CMA <= 16 && LOOP_LAT_DD <= 16 && LOOP_LAT_DPC <= 16)

  `WSC_ASSERT_KNOWN(a_sel_slot_known, sel_slot_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_source_known, source_dd, clk_i, rst_ni)
  `WSC_ASSERT(a_source_copies, take_dd_q == {TAKE_COPIES{source_dd_q[0]}}, clk_i, rst_ni)
  `WSC_ASSERT(a_blind_window_aligned, !source_dd_q[0] |-> (e_valid_i == window_valid), clk_i, rst_ni)
  `WSC_ASSERT(a_dd_window_aligned, (source_dd_q[0] && dd_valid_i) |-> window_valid, clk_i, rst_ni)

endmodule

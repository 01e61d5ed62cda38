// =============================================================================
// wsc_slice.sv: dual-polarization coherent receiver slice
// =============================================================================

`include "wsc_assert.svh"

module wsc_slice
  import wsc_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT,
    parameter int unsigned T = TAPS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    input logic                           in_valid_i,
    input sample_t [NUM_POL-1:0][2*S-1:0] in_sample_i,

    output logic                                                   out_valid_o,
    output logic    [NUM_POL-1:0][S-1:0][LLR_LANES-1:0]            out_hard_o,
    output logic    [NUM_POL-1:0][S-1:0][LLR_LANES-1:0][LLR_W-1:0] out_llr_o,
    output logic    [NUM_POL-1:0][S-1:0]                           out_pilot_o,
    output logic                                                   out_frame_start_o,
    output format_e [        S-1:0]                                out_format_o,

    output logic irq_o
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  typedef coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_set_t;

  cfg_t                                           cfg;
  logic                                           cfg_commit;
  logic                                           clear;
  logic                                           agc_en;
  logic                                           adapt;
  logic                                           adapt_en;
  logic                                           auto_scale_valid;
  logic [NUM_FORMATS-1:0][NUM_POL-1:0][LLR_SCALE_W-1:0] auto_scale;

  entry_tag_t                                     in_entry;

  logic                                           r_valid;
  sample_t   [     NUM_POL-1:0][         2*S-1:0] r_sample;
  sample_t   [R_COPIES-1:0][NUM_POL-1:0][2*S-1:0] r_copy;
  blk_tag_t                                       r_tag;
  logic                                           rsat;
  logic                                           fast_loss;
  logic                                           los;
  logic                                           ev_fast_loss;
  logic                                           ev_los_set;
  logic                                           ev_los_clear;
  logic      [     NUM_POL-1:0][      GAIN_W-1:0] agc_gain;

  logic                                           x_valid;
  xsym_t     [     NUM_POL-1:0][           S-1:0] x_sym;
  xtag_t                                          x_tag;
  logic                                           xsat;
  coef_set_t                                      active_coef;
  logic      [     EPOCH_W-1:0]                   active_epoch;

  logic      [NUM_SELECTED-1:0][             3:0] sel_slot;
  logic                                           e_valid;
  err_t      [     NUM_POL-1:0][NUM_SELECTED-1:0] e_err;
  logic      [     EPOCH_W-1:0]                   e_epoch;

  logic                                           op_load;
  coef_set_t                                      stage;
  logic                                           stage_identity;
  logic                                           op_reinit;
  logic signed [     SHIFT_W-1:0]                 centre_shift;
  logic                                           op_shift;
  logic signed [     NUM_POL-1:0][SHIFT_W-1:0]    row_shift;
  logic                                           op_rotate;
  logic      [ ROT_ANGLE_W-1:0]                   rot_angle;
  coef_op_e                                       op_grant;
  logic      [     NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_sat;
  logic      [     EPOCH_W-1:0]                   acc_epoch;
  coef_set_t                                      coef;
  logic      [     EPOCH_W-1:0]                   coef_epoch;
  delay_report_t                                  coef_delay;
  logic                                           op_applied;
  logic                                           coef_load;

  logic                                           z_valid;
  xsym_t     [     NUM_POL-1:0][           S-1:0] z_sym;
  xtag_t                                          z_tag;

  logic                                           zp_valid;
  xsym_t     [     NUM_POL-1:0][           S-1:0] zp_sym;
  xtag_t                                          zp_tag;
  logic      [     NUM_POL-1:0][           S-1:0] zp_pilot;

  err_mode_e                                      err_mode;
  logic                                           dpc_en;
  logic                                           freq_fine;
  logic                                           fls_start;
  logic                                           fls_busy;
  logic                                           fls_done;
  logic      [FLS_OFFSET_W-1:0]                   fls_best;
  logic                                           fls_rotated;
  logic                                           rot_req;
  logic      [ ROT_ANGLE_W-1:0]                   rot_req_angle;
  logic      [     EPOCH_W-1:0]                   rot_req_epoch;

  logic                                           pair_valid;
  pair_t                                          pair;
  format_e                                        pair_format;
  logic      [     EPOCH_W-1:0]                   pair_epoch;
  logic                                           dpc_valid;
  logic signed [ DPC_SUM_W-1:0]                   dpc_phase;
  logic      [     EPOCH_W-1:0]                   dpc_epoch;

  logic      [CARRIER_PHASE_W-1:0]                carrier_phase;
  logic                                           short_valid;
  logic      [ BPS_PHASE_W-1:0]                   short_phase;
  logic      [  BPS_PHASES-1:0][NUM_POL-1:0][NUM_SELECTED-1:0][5:0] short_dec;
  logic                                           dd_valid;
  err_t      [     NUM_POL-1:0][NUM_SELECTED-1:0] dd_err;
  logic      [     EPOCH_W-1:0]                   dd_epoch;
  pilot_status_t                                  pilot_status;
  pilot_events_t                                  pilot_events;
  frame_align_t                                   frame_align;
  logic signed [   PHASE_W-1:0]                   freq_word;
  logic                                           freq_sat;
  logic                                           ev_freq_sat;
  logic                                           zsat;

  // ===========================================================================
  // Control unit
  // ===========================================================================

  // The slave is ready in every clock outside hard reset
  assign pready_o = rst_ni;

  wsc_ctrl #(
      .S(S),
      .T(T)
  ) u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .in_valid_i    (in_valid_i),
      .in_entry_o    (in_entry),
      .cfg_o         (cfg),
      .cfg_commit_o  (cfg_commit),
      .auto_scale_valid_o(auto_scale_valid),
      .auto_scale_o  (auto_scale),
      .clear_o       (clear),
      .agc_en_o      (agc_en),
      .adapt_o       (adapt),
      .adapt_en_o    (adapt_en),
      .err_mode_o    (err_mode),
      .dpc_en_o      (dpc_en),
      .freq_fine_o   (freq_fine),
      .fast_loss_i   (fast_loss),
      .los_i         (los),
      .ev_fast_loss_i(ev_fast_loss),
      .ev_los_set_i  (ev_los_set),
      .ev_los_clear_i(ev_los_clear),
      .op_load_o     (op_load),
      .stage_o       (stage),
      .stage_identity_o(stage_identity),
      .op_reinit_o   (op_reinit),
      .centre_shift_o(centre_shift),
      .op_shift_o    (op_shift),
      .shift_o       (row_shift),
      .op_rotate_o   (op_rotate),
      .rot_angle_o   (rot_angle),
      .op_grant_o    (op_grant),
      .op_applied_o  (op_applied),
      .active_coef_i (active_coef),
      .active_epoch_i(active_epoch),
      .acc_epoch_i   (acc_epoch),
      .fls_start_o   (fls_start),
      .fls_busy_i    (fls_busy),
      .fls_done_i    (fls_done),
      .fls_best_i    (fls_best),
      .rot_req_i     (rot_req),
      .rot_req_angle_i(rot_req_angle),
      .rot_req_epoch_i(rot_req_epoch),
      .pilot_status_i(pilot_status),
      .pilot_events_i(pilot_events),
      .frame_align_i (frame_align),
      .freq_word_i   (freq_word),
      .freq_sat_i    (freq_sat),
      .ev_freq_sat_i (ev_freq_sat),
      .mon_valid_i   (zp_valid),
      .mon_sym_i     (zp_sym),
      .mon_tag_i     (zp_tag.tag),
      .rsat_i        (rsat),
      .xsat_i        (xsat),
      .acc_sat_i     (acc_sat),
      .zsat_i        (zsat),
      .agc_gain_i    (agc_gain),
      .irq_o         (irq_o)
  );

  // ===========================================================================
  // Data path
  // ===========================================================================

  wsc_ingress #(
      .S(S)
  ) u_ingress (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .cfg_i         (cfg),
      .cfg_commit_i  (cfg_commit),
      .agc_en_i      (agc_en),
      .freq_word_i   (freq_word),
      .in_valid_i    (in_valid_i),
      .in_sample_i   (in_sample_i),
      .in_entry_i    (in_entry),
      .r_valid_o     (r_valid),
      .r_sample_o    (r_sample),
      .r_copy_o      (r_copy),
      .r_tag_o       (r_tag),
      .rsat_o        (rsat),
      .fast_loss_o   (fast_loss),
      .los_o         (los),
      .ev_fast_loss_o(ev_fast_loss),
      .ev_los_set_o  (ev_los_set),
      .ev_los_clear_o(ev_los_clear),
      .agc_gain_o    (agc_gain)
  );

  wsc_butterfly #(
      .S(S),
      .T(T)
  ) u_butterfly (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .r_valid_i     (r_valid),
      .r_copy_i      (r_copy),
      .r_tag_i       (r_tag),
      .coef_i        (coef),
      .coef_epoch_i  (coef_epoch),
      .coef_delay_i  (coef_delay),
      .coef_load_i   (coef_load),
      .x_valid_o     (x_valid),
      .x_sym_o       (x_sym),
      .x_tag_o       (x_tag),
      .xsat_o        (xsat),
      .active_coef_o (active_coef),
      .active_epoch_o(active_epoch)
  );

  wsc_carrier #(
      .S(S)
  ) u_carrier (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .cfg_i        (cfg),
      .x_valid_i    (x_valid),
      .x_sym_i      (x_sym),
      .x_tag_i      (x_tag),
      .sel_slot_i   (sel_slot),
      .z_valid_o    (z_valid),
      .z_sym_o      (z_sym),
      .z_tag_o      (z_tag),
      .zsat_o       (zsat),
      .phase_o      (carrier_phase),
      .short_valid_o(short_valid),
      .short_phase_o(short_phase),
      .short_dec_o  (short_dec)
  );

  wsc_pilot #(
      .S(S)
  ) u_pilot (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .cfg_i         (cfg),
      .z_valid_i     (z_valid),
      .z_sym_i       (z_sym),
      .z_tag_i       (z_tag),
      .op_applied_i  (op_applied),
      .zp_valid_o    (zp_valid),
      .zp_sym_o      (zp_sym),
      .zp_tag_o      (zp_tag),
      .zp_pilot_o    (zp_pilot),
      .pilot_status_o(pilot_status),
      .pilot_events_o(pilot_events),
      .frame_align_o (frame_align)
  );

  wsc_demap #(
      .S(S)
  ) u_demap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .cfg_i            (cfg),
      .auto_scale_valid_i(auto_scale_valid),
      .auto_scale_i     (auto_scale),
      .z_valid_i        (zp_valid),
      .z_sym_i          (zp_sym),
      .z_tag_i          (zp_tag),
      .z_pilot_i        (zp_pilot),
      .out_valid_o      (out_valid_o),
      .out_hard_o       (out_hard_o),
      .out_llr_o        (out_llr_o),
      .out_pilot_o      (out_pilot_o),
      .out_frame_start_o(out_frame_start_o),
      .out_format_o     (out_format_o)
  );

  // The control unit keeps the result of the last search itself
  logic unused_fls_rotated;
  assign unused_fls_rotated = fls_rotated;

  // ===========================================================================
  // Adaptation loop
  // ===========================================================================

  wsc_blind_error #(
      .S(S)
  ) u_blind_error (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .cfg_i     (cfg),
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
      .clk_i        (clk_i),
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

  wsc_gradient #(
      .S(S),
      .T(T)
  ) u_gradient (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .cfg_i       (cfg),
      .cfg_commit_i(cfg_commit),
      .adapt_i     (adapt),
      .adapt_en_i  (adapt_en),
      .err_mode_i  (err_mode),
      .dpc_en_i    (dpc_en),
      .freeze_i    (fast_loss),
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
      .acc_sat_o   (acc_sat),
      .acc_epoch_o (acc_epoch),
      .coef_o      (coef),
      .coef_epoch_o(coef_epoch),
      .coef_delay_o(coef_delay),
      .coef_load_o (coef_load)
  );

  // ===========================================================================
  // Acquisition
  // ===========================================================================

  wsc_false_lock u_false_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .cfg_i          (cfg),
      .acc_epoch_i    (acc_epoch),
      .hold_i         (fast_loss),
      .pair_valid_i   (pair_valid),
      .pair_i         (pair),
      .pair_format_i  (pair_format),
      .pair_epoch_i   (pair_epoch),
      .fls_start_i    (fls_start),
      .fls_busy_o     (fls_busy),
      .fls_done_o     (fls_done),
      .fls_best_o     (fls_best),
      .fls_rotated_o  (fls_rotated),
      .rot_req_valid_o(rot_req),
      .rot_req_angle_o(rot_req_angle),
      .rot_req_epoch_o(rot_req_epoch)
  );

  wsc_freq_est #(
      .S(S)
  ) u_freq_est (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .cfg_i        (cfg),
      .x_tag_i      (x_tag),
      .cfg_commit_i (cfg_commit),
      .x_valid_i    (x_valid),
      .x_sym_i      (x_sym),
      .phase_valid_i(z_valid),
      .phase_i      (carrier_phase),
      .fine_i       (freq_fine),
      .hold_i       (fast_loss),
      .freq_word_o  (freq_word),
      .freq_sat_o   (freq_sat),
      .ev_freq_sat_o(ev_freq_sat)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  localparam int unsigned Latency = slice_lat(S);

  // APB protection carries no meaning for this slave
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

`ifndef SYNTHESIS
  // Accepted blocks, cleared with the pipeline by a soft reset
  logic [Latency-1:0] accept_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_history_q <= '0;
    end else if (clear) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= {accept_history_q[Latency-2:0], in_valid_i};
    end
  end

  `WSC_ASSERT(fixed_latency, out_valid_o == accept_history_q[Latency-1], clk_i, rst_ni)
`endif

  // LOS is declared only while fast loss is held, so the fast-loss flag alone
  // freezes the units that hold on fast loss or LOS
  `WSC_ASSERT(freeze_is_fast_loss, los |-> fast_loss, clk_i, rst_ni)

  `WSC_ASSERT_KNOWN(out_valid_known, out_valid_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_ni)
  `WSC_ASSERT(quiet_output, !out_valid_o |-> (out_hard_o == '0 && out_llr_o == '0), clk_i, rst_ni)
  `WSC_ASSERT_STATIC(latency_budget, Latency <= 40)
  `WSC_ASSERT_STATIC(symbols_supported, S == SYMBOLS_PRODUCT || S == SYMBOLS_LAYOUT)

endmodule

// =============================================================================
// wsc_ctrl.sv: control unit of the slice
// =============================================================================

`include "wsc_assert.svh"

module wsc_ctrl
  import wsc_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT,
    parameter int unsigned T = TAPS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // Input port observation and tagging
    input  logic       in_valid_i,
    output entry_tag_t in_entry_o,

    // Configuration and data-path control
    output cfg_t      cfg_o,
    output logic      cfg_commit_o,
    output logic      auto_scale_valid_o,
    output logic      [NUM_FORMATS-1:0][NUM_POL-1:0][LLR_SCALE_W-1:0] auto_scale_o,
    output logic      clear_o,
    output logic      agc_en_o,
    output logic      adapt_o,
    output logic      adapt_en_o,
    output err_mode_e err_mode_o,
    output logic      dpc_en_o,
    output logic      freq_fine_o,

    // Loss of signal
    input logic fast_loss_i,
    input logic los_i,
    input logic ev_fast_loss_i,
    input logic ev_los_set_i,
    input logic ev_los_clear_i,

    // Coefficients
    output logic                                           op_load_o,
    output coef_t    [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] stage_o,
    output logic                                           stage_identity_o,
    output logic                                           op_reinit_o,
    output logic signed [SHIFT_W-1:0]                      centre_shift_o,
    output logic                                           op_shift_o,
    output logic signed [NUM_POL-1:0][SHIFT_W-1:0]         shift_o,
    output logic                                           op_rotate_o,
    output logic     [ROT_ANGLE_W-1:0]                     rot_angle_o,
    output coef_op_e                                       op_grant_o,
    output logic                                           op_applied_o,
    input  coef_t    [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] active_coef_i,
    input  logic     [    EPOCH_W-1:0]                     active_epoch_i,
    input  logic     [    EPOCH_W-1:0]                     acc_epoch_i,

    // False-lock search
    output logic                    fls_start_o,
    input  logic                    fls_busy_i,
    input  logic                    fls_done_i,
    input  logic [FLS_OFFSET_W-1:0] fls_best_i,
    input  logic                    rot_req_i,
    input  logic [ ROT_ANGLE_W-1:0] rot_req_angle_i,
    input  logic [     EPOCH_W-1:0] rot_req_epoch_i,

    // Pilot unit and frequency estimator
    input pilot_status_t                pilot_status_i,
    input pilot_events_t                pilot_events_i,
    input frame_align_t                 frame_align_i,
    input logic signed   [PHASE_W-1:0]  freq_word_i,
    input logic                         freq_sat_i,
    input logic                         ev_freq_sat_i,

    // Blocks entering the demapper, for the SNR monitor
    input logic                         mon_valid_i,
    input xsym_t   [NUM_POL-1:0][S-1:0] mon_sym_i,
    input blk_tag_t                     mon_tag_i,

    // Events and status
    input  logic                           rsat_i,
    input  logic                           xsat_i,
    input  logic [NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_sat_i,
    input  logic                           zsat_i,
    input  logic [NUM_POL-1:0][GAIN_W-1:0] agc_gain_i,
    output logic                           irq_o
);

  localparam int unsigned NUM_COUNTERS = (32'(REG_CNT_ZSAT) - 32'(REG_CNT_RSAT)) / 4 + 1;
  localparam int unsigned WINDOW_INDEX_W = 7;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic                                         soft_reset;
  logic                                         adapt_en;
  logic                                         adapting;
  logic                                         freeze;
  logic                                         in_accept;
  // The sequencer reads the frame start, and the ingress forms its own tag
  /* verilator lint_off UNUSEDSIGNAL */
  blk_tag_t                                     in_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_op_e                                     op_ack;
  logic                                         init_staged;

  format_e                                      shadow_format;
  logic                                         shadow_gain_outside;
  logic                                         active_gain_outside;
  cfg_t                                         active_cfg;

  logic                                         commit_request;
  logic                                         commit_cancel;
  logic                                         commit_at_frame_write;
  logic       [   FRAME_NUM_W-1:0]              commit_target_write;
  logic                                         commit_apply;
  logic                                         commit_pending;
  logic                                         commit_at_frame;
  logic       [   FRAME_NUM_W-1:0]              commit_target;
  logic       [   FRAME_NUM_W-1:0]              frame_number;
  logic       [   FRAME_POS_W-1:0]              frame_position;

  logic                                         load_write;
  logic                                         snapshot_write;
  logic                                         stage_write;
  logic       [WINDOW_INDEX_W-1:0]              coef_index;
  logic       [    APB_DATA_W-1:0]              write_data;
  logic       [    APB_STRB_W-1:0]              write_strobe;
  logic       [    APB_DATA_W-1:0]              stage_word;
  logic       [    APB_DATA_W-1:0]              snap_word;
  logic       [       EPOCH_W-1:0]              snap_epoch;
  logic                                         load_pending;
  logic                                         load_next;
  logic                                         load_ack;
  logic                                         seq_load;

  logic       [       EVENT_W-1:0]              events;
  logic                                         mask_write;
  logic       [       EVENT_W-1:0]              event_clear;
  logic       [  NUM_COUNTERS-1:0]              counter_clear;
  logic       [       EVENT_W-1:0]              event_flags;
  logic       [       EVENT_W-1:0]              event_mask;
  logic       [  NUM_COUNTERS-1:0][COUNT_W-1:0] counters;

  seq_state_e                                   seq_state;
  logic                                         seq_change;
  logic                                         seq_track_entry;
  logic                                         seq_lock_states;
  logic                                         seq_identity;
  logic                                         fls_start_write;
  logic                                         frame_stale;
  logic                                         frame_hold;
  logic                                         reinit_pending;
  logic                                         rotate_pending;
  logic                                         centred;
  logic                                         shift_pending;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0]       last_shift;
  logic                                         centre_done;
  logic signed [SHIFT_W-1:0]                    centre_shift;
  logic                                         shift_req;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0]       shift_req_value;
  logic                                         skew_restart;
  logic                                         shift_count_clear;
  logic       [       COUNT_W-1:0]              shift_count;
  logic                                         reinit_ack;
  logic                                         rotate_ack;
  logic                                         op_dropped;
  logic                                         singular;
  logic                                         sing_enable;
  logic                                         pilots_good;
  logic       [  FLS_OFFSET_W-1:0]              fls_best;
  logic                                         fls_rotated;
  logic                                         fls_cancelled;
  logic       [    APB_DATA_W-1:0]              snr_word;
  logic       [    APB_DATA_W-1:0]              pdl_word;
  logic       [    APB_DATA_W-1:0]              dgd_word;
  logic                                         tap_eval_start;
  logic                                         tap_eval_done;
  logic       [       NUM_POL-1:0][ROW_DELAY_W-1:0] row_delay;
  logic                                         auto_scale_valid;
  logic       [   NUM_FORMATS-1:0][NUM_POL-1:0][LLR_SCALE_W-1:0] auto_scale;

  // ===========================================================================
  // Registers
  // ===========================================================================

  wsc_apb_regs #(
      .S(S),
      .T(T)
  ) u_apb_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .soft_reset_o     (soft_reset),
      .adapt_en_o       (adapt_en),
      .agc_en_o         (agc_en_o),
      .init_staged_o    (init_staged),
      .commit_apply_i   (commit_apply),
      .shadow_format_o  (shadow_format),
      .shadow_gain_outside_o(shadow_gain_outside),
      .active_gain_outside_o(active_gain_outside),
      .active_cfg_o     (active_cfg),
      .fls_start_write_o(fls_start_write),
      .fls_busy_i       (fls_busy_i),
      .fls_best_i       (fls_best),
      .fls_rotated_i    (fls_rotated),
      .fls_cancelled_i  (fls_cancelled),
      .commit_request_o (commit_request),
      .commit_cancel_o  (commit_cancel),
      .commit_at_frame_o(commit_at_frame_write),
      .commit_target_o  (commit_target_write),
      .commit_pending_i (commit_pending),
      .commit_at_frame_i(commit_at_frame),
      .commit_target_i  (commit_target),
      .frame_number_i   (frame_number),
      .frame_position_i (frame_position),
      .load_write_o     (load_write),
      .snapshot_write_o (snapshot_write),
      .stage_write_o    (stage_write),
      .coef_index_o     (coef_index),
      .write_data_o     (write_data),
      .write_strobe_o   (write_strobe),
      .stage_word_i     (stage_word),
      .snap_word_i      (snap_word),
      .load_pending_i   (load_pending),
      .snap_epoch_i     (snap_epoch),
      .mask_write_o     (mask_write),
      .event_clear_o    (event_clear),
      .counter_clear_o  (counter_clear),
      .shift_count_clear_o(shift_count_clear),
      .event_flags_i    (event_flags),
      .event_mask_i     (event_mask),
      .counters_i       (counters),
      .fast_loss_i      (fast_loss_i),
      .los_i            (los_i),
      .seq_state_i      (seq_state),
      .err_mode_i       (err_mode_o),
      .dpc_en_i         (dpc_en_o),
      .freq_fine_i      (freq_fine_o),
      .frame_stale_i    (frame_stale),
      .frame_hold_i     (frame_hold),
      .reinit_pending_i (reinit_pending),
      .rotate_pending_i (rotate_pending),
      .shift_pending_i  (shift_pending),
      .last_shift_i     (last_shift),
      .shift_count_i    (shift_count),
      .active_epoch_i   (active_epoch_i),
      .agc_gain_i       (agc_gain_i),
      .pilot_status_i   (pilot_status_i),
      .freq_word_i      (freq_word_i),
      .freq_sat_i       (freq_sat_i),
      .snr_word_i       (snr_word),
      .pdl_word_i       (pdl_word),
      .dgd_word_i       (dgd_word)
  );

  assign clear_o    = soft_reset;
  assign adapt_en_o = adapt_en;
  assign freeze     = fast_loss_i || los_i;

  // The demapper replaces the LLR scale with the automatic scale of the SNR
  // monitor itself, because it picks the scale by the format of its block
  assign cfg_o              = active_cfg;
  assign auto_scale_valid_o = auto_scale_valid;
  assign auto_scale_o       = auto_scale;

  // ===========================================================================
  // Frame counter and commit
  // ===========================================================================

  wsc_commit #(
      .S(S)
  ) u_commit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .soft_reset_i     (soft_reset),
      .in_valid_i       (in_valid_i),
      .in_accept_o      (in_accept),
      .in_tag_o         (in_tag),
      .in_entry_o       (in_entry_o),
      .commit_request_i (commit_request),
      .commit_cancel_i  (commit_cancel),
      .commit_at_frame_i(commit_at_frame_write),
      .commit_target_i  (commit_target_write),
      .shadow_format_i  (shadow_format),
      .active_format_i  (active_cfg.format),
      .frame_align_i    (frame_align_i),
      .pilot_lock_i     (pilot_status_i.lock),
      .ev_lock_i        (pilot_events_i.lock),
      .ev_unlock_i      (pilot_events_i.unlock),
      .ev_los_set_i     (ev_los_set_i),
      .los_i            (los_i),
      .track_entry_i    (seq_track_entry),
      .seq_lock_states_i(seq_lock_states),
      .frame_stale_o    (frame_stale),
      .frame_hold_o     (frame_hold),
      .commit_apply_o   (commit_apply),
      .cfg_commit_o     (cfg_commit_o),
      .commit_pending_o (commit_pending),
      .commit_at_frame_o(commit_at_frame),
      .commit_target_o  (commit_target),
      .frame_number_o   (frame_number),
      .frame_position_o (frame_position)
  );

  // ===========================================================================
  // Coefficient windows
  // ===========================================================================

  assign load_ack   = (op_ack == OP_LOAD);
  assign reinit_ack = (op_ack == OP_REINIT);
  assign rotate_ack = (op_ack == OP_ROTATE);

  wsc_coef_window #(
      .T(T)
  ) u_coef_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stage_write_i   (stage_write),
      .coef_index_i    (coef_index),
      .write_data_i    (write_data),
      .write_strobe_i  (write_strobe),
      .stage_word_o    (stage_word),
      .snap_word_o     (snap_word),
      .snapshot_write_i(snapshot_write),
      .active_coef_i   (active_coef_i),
      .active_epoch_i  (active_epoch_i),
      .snap_epoch_o    (snap_epoch),
      .load_write_i    (load_write),
      .seq_load_i      (seq_load),
      .seq_identity_i  (seq_identity),
      .load_ack_i      (load_ack),
      .load_pending_o  (load_pending),
      .load_next_o     (load_next),
      .stage_o         (stage_o),
      .identity_o      (stage_identity_o)
  );

  assign op_load_o = load_pending;

  wsc_coef_ops #(
      .T(T)
  ) u_coef_ops (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_reset_i    (soft_reset),
      .load_pending_i  (load_pending),
      .load_next_i     (load_next),
      .singular_i      (singular),
      .duplicate_i     (pilot_events_i.duplicate),
      .rot_req_i       (rot_req_i),
      .rot_angle_i     (rot_req_angle_i),
      .rot_epoch_i     (rot_req_epoch_i),
      .acc_epoch_i     (acc_epoch_i),
      .shift_req_i     (shift_req),
      .shift_i         (shift_req_value),
      .centre_done_i   (centre_done),
      .centre_shift_i  (centre_shift),
      .op_ack_o        (op_ack),
      .op_grant_o      (op_grant_o),
      .op_applied_o    (op_applied_o),
      .op_reinit_o     (op_reinit_o),
      .op_shift_o      (op_shift_o),
      .op_rotate_o     (op_rotate_o),
      .reinit_pending_o(reinit_pending),
      .centred_o       (centred),
      .centre_shift_o  (centre_shift_o),
      .shift_pending_o (shift_pending),
      .shift_o         (shift_o),
      .last_shift_o    (last_shift),
      .rotate_pending_o(rotate_pending),
      .rotate_angle_o  (rot_angle_o),
      .dropped_o       (op_dropped),
      .fls_start_i     (fls_start_o),
      .fls_done_i      (fls_done_i),
      .fls_best_i      (fls_best_i),
      .fls_best_o      (fls_best),
      .fls_rotated_o   (fls_rotated),
      .fls_cancelled_o (fls_cancelled)
  );

  // ===========================================================================
  // Skew alignment
  // ===========================================================================

  wsc_skew_align #(
      .T(T)
  ) u_skew_align (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_reset_i    (soft_reset),
      .hunt_i          (seq_state == SEQ_HUNT),
      .freeze_i        (freeze),
      .skew_valid_i    (pilot_status_i.skew_valid),
      .skew_i          (pilot_status_i.skew),
      .skew_epoch_i    (pilot_status_i.skew_epoch),
      .restart_o       (skew_restart),
      .eval_start_i    (tap_eval_start),
      .eval_done_i     (tap_eval_done),
      .row_delay_i     (row_delay),
      .bank_epoch_i    (active_epoch_i),
      .acc_epoch_i     (acc_epoch_i),
      .op_ack_i        (op_ack),
      .reinit_pending_i(reinit_pending),
      .centred_i       (centred),
      .shift_pending_i (shift_pending),
      .centre_done_o   (centre_done),
      .centre_shift_o  (centre_shift),
      .shift_req_o     (shift_req),
      .shift_o         (shift_req_value),
      .count_clear_i   (shift_count_clear),
      .shift_count_o   (shift_count)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  wsc_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .soft_reset_i   (soft_reset),
      .init_staged_i  (init_staged),
      .fast_loss_i    (fast_loss_i),
      .los_i          (los_i),
      .cma_blocks_i    (active_cfg.cma_blocks),
      .qam_blocks_i    (active_cfg.qam_blocks),
      .dpc_blocks_i    (active_cfg.dpc_blocks),
      .settle_blocks_i (active_cfg.settle_blocks),
      .hunt_blocks_i   (active_cfg.hunt_blocks),
      .retries_i       (active_cfg.retries),
      .confirm_frames_i(active_cfg.confirm_frames),
      .in_accept_i    (in_accept),
      .boundary_i     (in_tag.frame_start),
      .load_pending_i (load_pending),
      .load_ack_i     (load_ack),
      .reinit_ack_i   (reinit_ack),
      .load_request_o (seq_load),
      .load_identity_o(seq_identity),
      .fls_done_i     (fls_done_i),
      .fls_write_i    (fls_start_write),
      .fls_start_o    (fls_start_o),
      .pilots_good_i  (pilots_good),
      .skew_restart_i (skew_restart),
      .ev_unlock_i    (pilot_events_i.unlock),
      .ev_wrong_i     (pilot_events_i.wrong),
      .state_o        (seq_state),
      .change_o       (seq_change),
      .track_entry_o  (seq_track_entry),
      .adapt_o        (adapt_o),
      .err_mode_o     (err_mode_o),
      .dpc_en_o       (dpc_en_o),
      .freq_fine_o    (freq_fine_o)
  );

  assign seq_lock_states = seq_state inside {SEQ_HUNT, SEQ_TRACK, SEQ_RESUME};

  assign pilots_good = pilot_status_i.lock && pilot_status_i.phase_ok
                     && !pilot_status_i.wrong_data;

  // ===========================================================================
  // Singularity check and monitors
  // ===========================================================================

  assign adapting    = adapt_o && adapt_en;
  assign sing_enable = adapting && !fast_loss_i && !los_i && !soft_reset;

  wsc_singular #(
      .T(T)
  ) u_singular (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (sing_enable),
      .tap_sum_i   (active_cfg.sing_tap_sum),
      .bank_i      (active_coef_i),
      .bank_epoch_i(active_epoch_i),
      .acc_epoch_i (acc_epoch_i),
      .fraction_i  (active_cfg.sing_fraction),
      .checks_i    (active_cfg.sing_checks),
      .singular_o  (singular)
  );

  wsc_mon_snr #(
      .S(S)
  ) u_mon_snr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (soft_reset),
      .z_valid_i    (mon_valid_i),
      .z_sym_i      (mon_sym_i),
      .z_tag_i      (mon_tag_i),
      .window_i     (active_cfg.snr_window),
      .snr_word_o   (snr_word),
      .scale_valid_o(auto_scale_valid),
      .scale_o      (auto_scale)
  );

  wsc_mon_taps #(
      .T(T)
  ) u_mon_taps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (soft_reset),
      .active_coef_i (active_coef_i),
      .active_epoch_i(active_epoch_i),
      .agc_gain_i    (agc_gain_i),
      .pdl_word_o    (pdl_word),
      .dgd_word_o    (dgd_word),
      .eval_start_o  (tap_eval_start),
      .eval_done_o   (tap_eval_done),
      .row_delay_o   (row_delay)
  );

  // ===========================================================================
  // Events and interrupt
  // ===========================================================================

  always_comb begin
    events = '0;
    events[EV_RSAT] = rsat_i;
    events[EV_XSAT] = xsat_i;
    events[EV_COMMIT] = commit_apply;
    events[EV_LOAD] = load_ack;
    events[EV_FAST_LOSS] = ev_fast_loss_i;
    events[EV_LOS_SET] = ev_los_set_i;
    events[EV_LOS_CLEAR] = ev_los_clear_i;
    events[EV_GAIN_RANGE] = commit_apply && shadow_gain_outside && !active_gain_outside;
    events[EV_SEQ] = seq_change;
    events[EV_ACC_SAT] = |acc_sat_i;
    events[EV_ZSAT] = zsat_i;
    events[EV_ROTATE] = rotate_ack;
    events[EV_REINIT] = reinit_ack;
    events[EV_CANCEL] = op_dropped;
    events[EV_SINGULAR] = singular || pilot_events_i.duplicate;
    events[EV_SLIP] = pilot_events_i.slip;
    events[EV_LOCK] = pilot_events_i.lock;
    events[EV_UNLOCK] = pilot_events_i.unlock;
    events[EV_WRONG] = pilot_events_i.wrong;
    events[EV_FREQ_SAT] = ev_freq_sat_i;
    events[EV_FLS_DONE] = fls_done_i;
  end

  wsc_event_counters u_event_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .events_i       (events),
      .mask_write_i   (mask_write),
      .write_data_i   (write_data),
      .write_strobe_i (write_strobe),
      .event_clear_i  (event_clear),
      .counter_clear_i(counter_clear),
      .flags_o        (event_flags),
      .mask_o         (event_mask),
      .counters_o     (counters),
      .irq_o          (irq_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(symbols_check, (S >= NUM_SELECTED) && (S <= 16) && (FRAME_SYMBOLS % S == 0))

  `WSC_ASSERT_KNOWN(op_grant_known_a, op_grant_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(outputs_known_a, {in_entry_o, cfg_commit_o, clear_o, agc_en_o,
                                      adapt_o, adapt_en_o, err_mode_o, dpc_en_o, freq_fine_o,
                                      fls_start_o, op_load_o, stage_identity_o, op_reinit_o,
                                      op_rotate_o, op_shift_o, op_applied_o, auto_scale_valid_o,
                                      irq_o, pslverr_o},
                    clk_i, rst_ni)

  // An operation applies only a pending request, never in soft reset, and
  // a load never waits
  `WSC_ASSERT(ack_of_pending_a, ((op_ack != OP_LOAD) || op_load_o)
              && ((op_ack != OP_REINIT) || op_reinit_o)
              && ((op_ack != OP_ROTATE) || op_rotate_o)
              && ((op_ack != OP_SHIFT) || op_shift_o), clk_i, rst_ni)
  `WSC_ASSERT(load_first_a, op_load_o && !clear_o |-> op_ack == OP_LOAD, clk_i, rst_ni)
  `WSC_ASSERT(load_until_ack_a, op_load_o && !load_ack |=> op_load_o, clk_i, rst_ni)
  `WSC_ASSERT(applied_of_grant_a, op_applied_o == (op_grant_o != OP_NONE), clk_i, rst_ni)
  `WSC_ASSERT(cfg_changes_at_commit_a,
              !$past(commit_apply) |-> $stable(active_cfg), clk_i, rst_ni)
  `WSC_ASSERT(dd_only_in_tracking_a, err_mode_o == ERR_DD |-> !dpc_en_o, clk_i, rst_ni)

endmodule

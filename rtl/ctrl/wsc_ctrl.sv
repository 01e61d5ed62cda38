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
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // Input port observation and tagging
    input  logic     in_valid_i,
    output logic     in_accept_o,
    output blk_tag_t in_tag_o,

    // Configuration and data-path control
    output cfg_t cfg_o,
    output logic cfg_commit_o,
    output logic clear_o,
    output logic agc_en_o,
    output logic adapt_o,

    // Loss of signal
    input logic fast_loss_i,
    input logic los_i,
    input logic ev_fast_loss_i,
    input logic ev_los_set_i,
    input logic ev_los_clear_i,

    // Coefficients
    output logic                                           op_load_o,
    output coef_t    [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] stage_o,
    output logic                                           op_reinit_o,
    output logic                                           op_rotate_o,
    output logic     [ROT_ANGLE_W-1:0]                     rot_angle_o,
    input  coef_op_e                                       op_ack_i,
    input  logic                                           op_cancel_i,
    input  coef_t    [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] active_coef_i,
    input  logic     [    EPOCH_W-1:0]                     active_epoch_i,
    // STATUS.EPOCH reads the active bank, so the accumulator epoch is unused
    // verilator lint_off UNUSEDSIGNAL
    input  logic     [    EPOCH_W-1:0]                     acc_epoch_i,
    // verilator lint_on UNUSEDSIGNAL

    // Events and status
    input  logic                           rsat_i,
    input  logic                           xsat_i,
    input  logic                           acc_sat_i,
    input  logic [NUM_POL-1:0][GAIN_W-1:0] agc_gain_i,
    output logic                           irq_o
);

  localparam int unsigned NUM_COUNTERS = (32'(REG_CNT_ACCSAT) - 32'(REG_CNT_RSAT)) / 4 + 1;
  localparam int unsigned WINDOW_INDEX_W = 7;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic                                         soft_reset;
  logic                                         adapt_en;
  logic                                         init_staged;

  format_e                                      shadow_format;
  logic       [    MU_SHIFT_W-1:0]              shadow_mu_cma;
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
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .soft_reset_o     (soft_reset),
      .adapt_en_o       (adapt_en),
      .agc_en_o         (agc_en_o),
      .init_staged_o    (init_staged),
      .commit_apply_i   (commit_apply),
      .shadow_format_o  (shadow_format),
      .shadow_mu_cma_o  (shadow_mu_cma),
      .active_cfg_o     (active_cfg),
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
      .event_flags_i    (event_flags),
      .event_mask_i     (event_mask),
      .counters_i       (counters),
      .fast_loss_i      (fast_loss_i),
      .los_i            (los_i),
      .seq_state_i      (seq_state),
      .active_epoch_i   (active_epoch_i),
      .agc_gain_i       (agc_gain_i)
  );

  assign clear_o = soft_reset;
  assign cfg_o   = active_cfg;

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
      .in_accept_o      (in_accept_o),
      .in_tag_o         (in_tag_o),
      .commit_request_i (commit_request),
      .commit_cancel_i  (commit_cancel),
      .commit_at_frame_i(commit_at_frame_write),
      .commit_target_i  (commit_target_write),
      .shadow_format_i  (shadow_format),
      .active_format_i  (active_cfg.format),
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

  // Re-initialization and rotation have no source in this release
  assign op_reinit_o = 1'b0;
  assign op_rotate_o = 1'b0;
  assign rot_angle_o = '0;

  assign load_ack    = (op_ack_i == OP_LOAD);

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
      .load_ack_i      (load_ack),
      .load_pending_o  (load_pending),
      .stage_o         (stage_o)
  );

  assign op_load_o = load_pending;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  wsc_seq u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .soft_reset_i  (soft_reset),
      .init_staged_i (init_staged),
      .adapt_en_i    (adapt_en),
      .los_i         (los_i),
      .load_pending_i(load_pending),
      .load_ack_i    (load_ack),
      .load_request_o(seq_load),
      .state_o       (seq_state),
      .change_o      (seq_change),
      .adapt_o       (adapt_o)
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
    events[EV_CANCEL] = op_cancel_i;
    events[EV_FAST_LOSS] = ev_fast_loss_i;
    events[EV_LOS_SET] = ev_los_set_i;
    events[EV_LOS_CLEAR] = ev_los_clear_i;
    events[EV_GAIN_RANGE] = commit_apply && (32'(shadow_mu_cma) < CMA_MU_SHIFT_STABLE_MIN)
                          && (32'(active_cfg.mu_cma) >= CMA_MU_SHIFT_STABLE_MIN);
    events[EV_SEQ] = seq_change;
    events[EV_ACC_SAT] = acc_sat_i;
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

  `WSC_ASSERT_KNOWN(op_ack_known_a, op_ack_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(outputs_known_a, {in_accept_o, in_tag_o, cfg_commit_o, clear_o, agc_en_o,
                                      adapt_o, op_load_o, irq_o, pslverr_o}, clk_i, rst_ni)

  // Only loads are requested in this release, and none while the data path
  // is held in soft reset.
  `WSC_ASSERT(ack_is_load_a, op_ack_i inside {OP_NONE, OP_LOAD}, clk_i, rst_ni)
  `WSC_ASSERT(no_ack_in_clear_a, clear_o |-> op_ack_i == OP_NONE, clk_i, rst_ni)
  `WSC_ASSERT(no_cancel_without_op_a, !op_reinit_o && !op_rotate_o |-> !op_cancel_i, clk_i, rst_ni)
  `WSC_ASSERT(load_until_ack_a, op_load_o && !load_ack |=> op_load_o, clk_i, rst_ni)
  `WSC_ASSERT(cfg_changes_at_commit_a, !$past(commit_apply) |-> $stable(cfg_o), clk_i, rst_ni)

endmodule

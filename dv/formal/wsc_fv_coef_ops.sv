// =============================================================================
// wsc_fv_coef_ops.sv: formal bench of the coefficient operations
// =============================================================================

module wsc_fv_coef_ops
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
  import wsc_pkg::SHIFT_W;
#(
    parameter  int unsigned T              = 3,
    localparam int unsigned NUM_COUNTERS   = 16,
    localparam int unsigned WINDOW_INDEX_W = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic soft_reset,

    // Register writes
    input logic                      load_write,
    input logic                      snapshot_write,
    input logic                      stage_write,
    input logic [WINDOW_INDEX_W-1:0] coef_index,
    input logic [    APB_DATA_W-1:0] write_data,
    input logic [    APB_STRB_W-1:0] write_strobe,
    input logic                      mask_write,
    input logic [       EVENT_W-1:0] event_clear,
    input logic [  NUM_COUNTERS-1:0] counter_clear,

    // Sequencer loads
    input logic seq_load,
    input logic seq_identity,

    // Request sources
    input logic                   singular,
    input logic                   duplicate,
    input logic                   rot_req,
    input logic [ROT_ANGLE_W-1:0] rot_req_angle,
    input logic [    EPOCH_W-1:0] rot_req_epoch,
    input logic                   shift_req,
    input logic signed [NUM_POL-1:0][SHIFT_W-1:0] shift_value,

    // Gradient updates and other events
    input logic                                       adapt,
    input logic                                       freeze,
    input logic                                       inc_valid,
    input inc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]     inc,
    input logic [EVENT_W-1:0]                         other_events,
    input logic                                       fls_start,
    input logic                                       fls_done,
    input logic [FLS_OFFSET_W-1:0]                    fls_best
);

  // ===========================================================================
  // Reset in the first clock
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // ===========================================================================
  // Control unit and gradient engine, wired as in the slice
  // ===========================================================================

  logic                                           load_pending;
  logic                                           load_next;
  coef_t      [NUM_POL-1:0][NUM_POL-1:0][T-1:0]   stage;
  logic                                           stage_identity;
  coef_op_e                                       op_ack;
  coef_op_e                                       op_grant;
  logic                                           op_reinit;
  logic                                           op_shift;
  logic                                           op_rotate;
  logic                                           load_ack;
  logic                                           reinit_pending;
  logic                                           centred;
  logic                                           rotate_pending;
  logic       [ROT_ANGLE_W-1:0]                   rot_angle;
  logic                                           shift_pending;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0]         shift_out;
  logic                                           op_dropped;
  logic       [EPOCH_W-1:0]                       acc_epoch;
  logic       [EPOCH_W-1:0]                       coef_epoch;
  coef_t      [NUM_POL-1:0][NUM_POL-1:0][T-1:0]   active_coef;
  logic       [EVENT_W-1:0]                       events;
  logic       [NUM_COUNTERS-1:0][COUNT_W-1:0]     counters;

  assign load_ack = (op_ack == OP_LOAD);

  wsc_coef_window #(
      .T(T)
  ) u_coef_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stage_write_i   (stage_write),
      .coef_index_i    (coef_index),
      .write_data_i    (write_data),
      .write_strobe_i  (write_strobe),
      .stage_word_o    (),
      .snap_word_o     (),
      .snapshot_write_i(snapshot_write),
      .active_coef_i   (active_coef),
      .active_epoch_i  (coef_epoch),
      .snap_epoch_o    (),
      .load_write_i    (load_write),
      .seq_load_i      (seq_load),
      .seq_identity_i  (seq_identity),
      .load_ack_i      (load_ack),
      .load_pending_o  (load_pending),
      .load_next_o     (load_next),
      .stage_o         (stage),
      .identity_o      (stage_identity)
  );

  wsc_coef_ops #(
      .T(T)
  ) u_coef_ops (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_reset_i    (soft_reset),
      .load_pending_i  (load_pending),
      .load_next_i     (load_next),
      .singular_i      (singular),
      .duplicate_i     (duplicate),
      .rot_req_i       (rot_req),
      .rot_angle_i     (rot_req_angle),
      .rot_epoch_i     (rot_req_epoch),
      .acc_epoch_i     (acc_epoch),
      .shift_req_i     (shift_req),
      .shift_i         (shift_value),
      .centre_done_i   (1'b1),
      .centre_shift_i  ('0),
      .op_ack_o        (op_ack),
      .op_grant_o      (op_grant),
      .op_applied_o    (),
      .op_reinit_o     (op_reinit),
      .op_shift_o      (op_shift),
      .op_rotate_o     (op_rotate),
      .reinit_pending_o(reinit_pending),
      .centred_o       (centred),
      .centre_shift_o  (),
      .shift_pending_o (shift_pending),
      .shift_o         (shift_out),
      .last_shift_o    (),
      .rotate_pending_o(rotate_pending),
      .rotate_angle_o  (rot_angle),
      .dropped_o       (op_dropped),
      .fls_start_i     (fls_start),
      .fls_done_i      (fls_done),
      .fls_best_i      (fls_best),
      .fls_best_o      (),
      .fls_rotated_o   (),
      .fls_cancelled_o ()
  );

  wsc_grad_accum #(
      .T(T)
  ) u_accum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (soft_reset),
      .adapt_i     (adapt),
      .freeze_i    (freeze),
      .inc_valid_i (inc_valid),
      .inc_i       (inc),
      .op_grant_i  (op_grant),
      .op_load_i   (load_pending),
      .stage_i     (stage),
      .stage_identity_i(stage_identity),
      .op_reinit_i (op_reinit),
      .centre_shift_i('0),
      .op_shift_i  (op_shift),
      .shift_i     (shift_out),
      .op_rotate_i (op_rotate),
      .rot_angle_i (rot_angle),
      .acc_sat_o   (),
      .acc_o       (),
      .acc_top_o   (),
      .epoch_o     (acc_epoch),
      .epoch_step_o(),
      .coef_o      (active_coef),
      .coef_epoch_o(coef_epoch),
      .coef_delay_o(),
      .coef_load_o ()
  );

  always_comb begin
    events              = other_events;
    events[EV_LOAD]     = load_ack;
    events[EV_ROTATE]   = (op_ack == OP_ROTATE);
    events[EV_REINIT]   = (op_ack == OP_REINIT);
    events[EV_CANCEL]   = op_dropped;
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
      .flags_o        (),
      .mask_o         (),
      .counters_o     (counters),
      .irq_o          ()
  );

  // ===========================================================================
  // Checkers
  // ===========================================================================

  localparam int unsigned CNT_LOAD = (32'(REG_CNT_LOAD) - 32'(REG_CNT_RSAT)) / 4;
  localparam int unsigned CNT_CANCEL = (32'(REG_CNT_CANCEL) - 32'(REG_CNT_RSAT)) / 4;

  wsc_coef_request_checker u_request_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .soft_reset    (soft_reset),
      .load_raise    (load_write || seq_load),
      .reinit_raise  (singular || duplicate),
      .rotate_raise  (rot_req),
      .shift_raise   (shift_req),
      .rotate_epoch  (rot_req_epoch),
      .acc_epoch     (acc_epoch),
      .load_pending  (load_pending),
      .reinit_pending(reinit_pending),
      .rotate_pending(rotate_pending),
      .shift_pending (shift_pending),
      .op_ack        (op_ack),
      .load_event    (events[EV_LOAD]),
      .reinit_event  (events[EV_REINIT]),
      .rotate_event  (events[EV_ROTATE]),
      .cancel_event  (events[EV_CANCEL]),
      .load_clear    (counter_clear[CNT_LOAD]),
      .cancel_clear  (counter_clear[CNT_CANCEL]),
      .load_count    (counters[CNT_LOAD]),
      .cancel_count  (counters[CNT_CANCEL])
  );

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Operations applied
      load_applied_c: cover (op_ack == OP_LOAD);
      reinit_applied_c: cover (op_ack == OP_REINIT);
      rotate_applied_c: cover (op_ack == OP_ROTATE);
      shift_applied_c: cover (op_ack == OP_SHIFT);

      // A shift request that meets a rotation, either way
      shift_over_rotation_c: cover ((op_ack == OP_SHIFT) && rotate_pending);
      shift_raised_at_rotation_c: cover (shift_req && (op_ack == OP_ROTATE));

      // Requests cancelled, dropped and held off
      load_over_request_c: cover (u_coef_ops.pending_cancelled && (op_ack == OP_LOAD));
      pending_cancelled_c: cover (u_coef_ops.pending_cancelled);
      stale_rotation_c: cover (u_coef_ops.rotate_stale && !soft_reset);
      rotation_held_c: cover (reinit_pending && centred && u_accum.rotate_busy);
      soft_reset_pending_c: cover (soft_reset && (reinit_pending || rotate_pending));

      // Events counted
      second_load_c: cover (load_ack && (counters[CNT_LOAD] == 32'd1));
      second_cancel_c: cover (events[EV_CANCEL] && (counters[CNT_CANCEL] == 32'd1));
    end
  end

endmodule

bind wsc_grad_accum wsc_coef_arb_checker u_coef_arb_checker (.*);

// =============================================================================
// wsc_coef_ops.sv: pending re-initialization, shift and rotation requests
// =============================================================================

`include "wsc_assert.svh"

module wsc_coef_ops
  import wsc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic soft_reset_i,

    // Request sources
    input logic                   singular_i,
    input logic                   duplicate_i,
    input logic                   rot_req_i,
    input logic [ROT_ANGLE_W-1:0] rot_angle_i,
    input logic [    EPOCH_W-1:0] rot_epoch_i,
    input logic [    EPOCH_W-1:0] acc_epoch_i,
    input logic                   shift_req_i,
    input logic signed [NUM_POL-1:0][SHIFT_W-1:0] shift_i,
    input logic                   centre_done_i,
    input logic signed [SHIFT_W-1:0] centre_shift_i,

    // Gradient engine
    input  coef_op_e                   op_ack_i,
    output logic                       reinit_pending_o,
    output logic                       centred_o,
    output logic signed [SHIFT_W-1:0]  centre_shift_o,
    output logic                       shift_pending_o,
    output logic signed [NUM_POL-1:0][SHIFT_W-1:0] shift_o,
    output logic signed [NUM_POL-1:0][SHIFT_W-1:0] last_shift_o,
    output logic                       rotate_pending_o,
    output logic     [ROT_ANGLE_W-1:0] rotate_angle_o,
    output logic                       dropped_o,

    // Search results for FLS_CMD
    input  logic                    fls_start_i,
    input  logic                    fls_done_i,
    input  logic [FLS_OFFSET_W-1:0] fls_best_i,
    output logic [FLS_OFFSET_W-1:0] fls_best_o,
    output logic                    fls_rotated_o,
    output logic                    fls_cancelled_o
);

  // ===========================================================================
  // Pending requests
  // ===========================================================================

  logic                   applied;
  logic                   reinit_req;
  logic                   reinit_q;
  logic                   rotate_q;
  logic [ROT_ANGLE_W-1:0] angle_q;
  logic                   rotate_cancelled;
  logic                   rotate_stale;
  logic                   rotate_req;
  logic                   centred_q;
  logic signed [SHIFT_W-1:0] centre_shift_q;
  logic                   shift_q;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0] shift_q_value;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0] last_shift_q;
  logic                   pending_cancelled;

  // Any applied operation clears both requests: its own is done and the
  // other was derived from the old coefficients. A request raised in that
  // clock comes from the old coefficients too and is dropped.
  assign applied = (op_ack_i != OP_NONE);
  assign reinit_req = singular_i || duplicate_i;
  assign rotate_stale = rot_req_i && (rot_epoch_i != acc_epoch_i);
  assign rotate_req = rot_req_i && !rotate_stale;
  assign pending_cancelled = applied && ((reinit_q && (op_ack_i != OP_REINIT)) ||
                                         (shift_q && (op_ack_i != OP_SHIFT)) ||
                                         (rotate_q && (op_ack_i != OP_ROTATE)));
  assign dropped_o = (applied && (reinit_req || rot_req_i || shift_req_i)) || rotate_stale ||
                     pending_cancelled;
  assign rotate_cancelled = (applied && (rot_req_i || (rotate_q && (op_ack_i != OP_ROTATE))))
                          || rotate_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reinit_q       <= 1'b0;
      rotate_q       <= 1'b0;
      angle_q        <= '0;
      centred_q      <= 1'b0;
      centre_shift_q <= '0;
      shift_q        <= 1'b0;
      shift_q_value  <= '0;
      last_shift_q   <= '0;
    end else begin
      reinit_q  <= !soft_reset_i && !applied && (reinit_q || reinit_req);
      rotate_q  <= !soft_reset_i && !applied && (rotate_q || rotate_req);
      shift_q   <= !soft_reset_i && !applied && (shift_q || shift_req_i);
      centred_q <= !soft_reset_i && !applied && (reinit_q || reinit_req) &&
                   (centred_q || centre_done_i);
      if (rotate_req) begin
        angle_q <= rot_angle_i;
      end
      if (centre_done_i) begin
        centre_shift_q <= centre_shift_i;
      end
      if (shift_req_i) begin
        shift_q_value <= shift_i;
      end
      if (op_ack_i == OP_SHIFT) begin
        last_shift_q <= shift_q_value;
      end
    end
  end

  assign reinit_pending_o = reinit_q;
  assign centred_o        = centred_q;
  assign centre_shift_o   = centre_shift_q;
  assign shift_pending_o  = shift_q;
  assign shift_o          = shift_q_value;
  assign last_shift_o     = last_shift_q;
  assign rotate_pending_o = rotate_q;
  assign rotate_angle_o   = angle_q;

  // ===========================================================================
  // Result of the last search
  // ===========================================================================

  logic                    requested_q;
  logic                    rotated_q;
  logic                    cancelled_q;
  logic [FLS_OFFSET_W-1:0] best_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= 1'b0;
      rotated_q   <= 1'b0;
      cancelled_q <= 1'b0;
      best_q      <= '0;
    end else begin
      if (fls_start_i) begin
        requested_q <= 1'b0;
      end else if (rot_req_i) begin
        requested_q <= 1'b1;
      end

      if (fls_done_i) begin
        best_q    <= fls_best_i;
        rotated_q <= requested_q || rot_req_i;
      end

      if (rotate_cancelled) begin
        cancelled_q <= 1'b1;
      end else if (fls_done_i) begin
        cancelled_q <= 1'b0;
      end
    end
  end

  assign fls_best_o      = best_q;
  assign fls_rotated_o   = rotated_q;
  assign fls_cancelled_o = cancelled_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_KNOWN(ack_known_a, op_ack_i, clk_i, rst_ni)
  `WSC_ASSERT(reinit_ack_when_pending_a, op_ack_i == OP_REINIT |-> reinit_q, clk_i, rst_ni)
  `WSC_ASSERT(rotate_ack_when_pending_a, op_ack_i == OP_ROTATE |-> rotate_q, clk_i, rst_ni)
  `WSC_ASSERT(shift_ack_when_pending_a, op_ack_i == OP_SHIFT |-> shift_q && !reinit_q, clk_i,
              rst_ni)
  `WSC_ASSERT(reinit_ack_when_centred_a, op_ack_i == OP_REINIT |-> centred_q, clk_i, rst_ni)
  `WSC_ASSERT(centred_needs_reinit_a, centred_q |-> reinit_q, clk_i, rst_ni)
  `WSC_ASSERT(request_held_a, reinit_q && !applied && !soft_reset_i |=> reinit_q, clk_i, rst_ni)
  `WSC_ASSERT(cleared_after_op_a, applied |=> !reinit_q && !rotate_q, clk_i, rst_ni)

  `WSC_COVER(both_pending_c, reinit_q && rotate_q, clk_i, rst_ni)
  `WSC_COVER(dropped_c, dropped_o, clk_i, rst_ni)
  `WSC_COVER(rotate_stale_c, rotate_stale, clk_i, rst_ni)
  `WSC_COVER(rotate_cancelled_c, rotate_cancelled && rotate_q, clk_i, rst_ni)

endmodule

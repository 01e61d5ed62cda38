// =============================================================================
// wsc_coef_ops.sv: pending re-initialization, shift and rotation requests
// =============================================================================

`include "wsc_assert.svh"

module wsc_coef_ops
  import wsc_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,

    input logic soft_reset_i,
    input logic load_pending_i,
    input logic load_next_i,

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

    // Operation of each clock and the requests to the gradient engine
    output coef_op_e                   op_ack_o,
    output coef_op_e                   op_grant_o,
    output logic                       op_applied_o,
    output logic                       op_reinit_o,
    output logic                       op_shift_o,
    output logic                       op_rotate_o,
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
  logic                   reinit_d;
  logic                   reinit_q;
  logic                   rotate_d;
  logic                   rotate_q;
  logic [ROT_ANGLE_W-1:0] angle_q;
  logic                   rotate_cancelled;
  logic                   rotate_stale;
  logic                   rotate_req;
  logic                   centred_d;
  logic                   centred_q;
  logic signed [SHIFT_W-1:0] centre_shift_q;
  logic                   shift_d;
  logic                   shift_q;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0] shift_q_value;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0] last_shift_q;
  logic                   pending_cancelled;
  coef_op_e               op_grant_q;

  // A soft reset overrides the operation granted for its clock
  assign op_ack_o = soft_reset_i ? OP_NONE : op_grant_q;

  // Any applied operation clears both requests: its own is done and the
  // other was derived from the old coefficients. A request raised in that
  // clock comes from the old coefficients too and is dropped.
  assign applied = (op_ack_o != OP_NONE);
  assign reinit_req = singular_i || duplicate_i;
  assign rotate_stale = rot_req_i && (rot_epoch_i != acc_epoch_i);
  assign rotate_req = rot_req_i && !rotate_stale;
  assign pending_cancelled = applied && ((reinit_q && (op_ack_o != OP_REINIT)) ||
                                         (shift_q && (op_ack_o != OP_SHIFT)) ||
                                         (rotate_q && (op_ack_o != OP_ROTATE)));
  assign dropped_o = (applied && (reinit_req || rot_req_i || shift_req_i)) || rotate_stale ||
                     pending_cancelled;
  assign rotate_cancelled = (applied && (rot_req_i || (rotate_q && (op_ack_o != OP_ROTATE))))
                          || rotate_stale;

  assign reinit_d  = !soft_reset_i && !applied && (reinit_q || reinit_req);
  assign rotate_d  = !soft_reset_i && !applied && (rotate_q || rotate_req);
  assign shift_d   = !soft_reset_i && !applied && (shift_q || shift_req_i);
  assign centred_d = reinit_d && (centred_q || centre_done_i);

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
      reinit_q  <= reinit_d;
      rotate_q  <= rotate_d;
      shift_q   <= shift_d;
      centred_q <= centred_d;
      if (rotate_req) begin
        angle_q <= rot_angle_i;
      end
      if (centre_done_i) begin
        centre_shift_q <= centre_shift_i;
      end
      if (shift_req_i) begin
        shift_q_value <= shift_i;
      end
      if (op_ack_o == OP_SHIFT) begin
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
  // Operation of the next clock
  // ===========================================================================

  // A rotation in flight holds off re-initializations, shifts and
  // rotations, but never a load. The gradient engine decides nothing
  // itself, so its rotation is mirrored here: busy from the clock after
  // the rotation for the T + 4 clocks of its tap sequence, and stopped by a
  // load or a soft reset.
  localparam int unsigned ROTATE_CLOCKS = T + 4;
  localparam int unsigned ROTATE_W = $clog2(ROTATE_CLOCKS + 1);

  logic [ROTATE_W-1:0] rotate_left_d;
  logic [ROTATE_W-1:0] rotate_left_q;
  logic                rotate_busy_d;
  logic                op_reinit_d;
  logic                op_shift_d;
  logic                op_rotate_d;
  coef_op_e            op_grant_d;
  logic                op_applied_q;
  logic                op_reinit_q;
  logic                op_shift_q;
  logic                op_rotate_q;

  always_comb begin
    rotate_left_d = rotate_left_q;
    if (soft_reset_i || (op_ack_o == OP_LOAD)) begin
      rotate_left_d = '0;
    end else if (op_ack_o == OP_ROTATE) begin
      rotate_left_d = ROTATE_W'(ROTATE_CLOCKS);
    end else if (rotate_left_q != '0) begin
      rotate_left_d = rotate_left_q - 1'b1;
    end
  end

  // A re-initialization waits for the centring of row 0 and keeps its
  // priority over the shift and the rotation while it waits
  assign rotate_busy_d = (rotate_left_d != '0);
  assign op_reinit_d   = centred_d;
  assign op_shift_d    = shift_d && !reinit_d;
  assign op_rotate_d   = rotate_d && !reinit_d;

  always_comb begin
    op_grant_d = OP_NONE;
    if (load_next_i) begin
      op_grant_d = OP_LOAD;
    end else if (!rotate_busy_d && op_reinit_d) begin
      op_grant_d = OP_REINIT;
    end else if (!rotate_busy_d && op_shift_d) begin
      op_grant_d = OP_SHIFT;
    end else if (!rotate_busy_d && op_rotate_d) begin
      op_grant_d = OP_ROTATE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_left_q <= '0;
      op_grant_q    <= OP_NONE;
      op_applied_q  <= 1'b0;
      op_reinit_q   <= 1'b0;
      op_shift_q    <= 1'b0;
      op_rotate_q   <= 1'b0;
    end else begin
      rotate_left_q <= rotate_left_d;
      op_grant_q    <= op_grant_d;
      op_applied_q  <= (op_grant_d != OP_NONE);
      op_reinit_q   <= op_reinit_d;
      op_shift_q    <= op_shift_d;
      op_rotate_q   <= op_rotate_d;
    end
  end

  assign op_grant_o   = op_grant_q;
  assign op_applied_o = op_applied_q;
  assign op_reinit_o  = op_reinit_q;
  assign op_shift_o   = op_shift_q;
  assign op_rotate_o  = op_rotate_q;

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

  `WSC_ASSERT_KNOWN(ack_known_a, op_ack_o, clk_i, rst_ni)
  `WSC_ASSERT(reinit_ack_when_pending_a, op_ack_o == OP_REINIT |-> reinit_q, clk_i, rst_ni)
  `WSC_ASSERT(rotate_ack_when_pending_a, op_ack_o == OP_ROTATE |-> rotate_q, clk_i, rst_ni)
  `WSC_ASSERT(shift_ack_when_pending_a, op_ack_o == OP_SHIFT |-> shift_q && !reinit_q, clk_i,
              rst_ni)
  `WSC_ASSERT(reinit_ack_when_centred_a, op_ack_o == OP_REINIT |-> centred_q, clk_i, rst_ni)

  // Requests and operation registered a clock ahead, against the pending
  // flags of their clock
  `WSC_ASSERT(requests_ahead_a, op_reinit_q == (reinit_q && centred_q)
              && op_shift_q == (shift_q && !reinit_q) && op_rotate_q == (rotate_q && !reinit_q),
              clk_i, rst_ni)
  `WSC_ASSERT(grant_ahead_a, op_grant_q == (load_pending_i ? OP_LOAD
              : (rotate_left_q != '0) ? OP_NONE : op_reinit_q ? OP_REINIT
              : op_shift_q ? OP_SHIFT : op_rotate_q ? OP_ROTATE : OP_NONE), clk_i, rst_ni)
  `WSC_ASSERT(applied_ahead_a, op_applied_q == (op_grant_q != OP_NONE), clk_i, rst_ni)
  `WSC_ASSERT(load_next_a, load_next_i |=> load_pending_i, clk_i, rst_ni)
  `WSC_ASSERT(load_kept_a, !load_next_i |=> !load_pending_i, clk_i, rst_ni)
  `WSC_ASSERT(centred_needs_reinit_a, centred_q |-> reinit_q, clk_i, rst_ni)
  `WSC_ASSERT(request_held_a, reinit_q && !applied && !soft_reset_i |=> reinit_q, clk_i, rst_ni)
  `WSC_ASSERT(cleared_after_op_a, applied |=> !reinit_q && !rotate_q, clk_i, rst_ni)

  `WSC_COVER(both_pending_c, reinit_q && rotate_q, clk_i, rst_ni)
  `WSC_COVER(dropped_c, dropped_o, clk_i, rst_ni)
  `WSC_COVER(rotate_stale_c, rotate_stale, clk_i, rst_ni)
  `WSC_COVER(rotate_cancelled_c, rotate_cancelled && rotate_q, clk_i, rst_ni)
  `WSC_COVER(grant_in_soft_reset_c, soft_reset_i && (op_grant_q != OP_NONE), clk_i, rst_ni)
  `WSC_COVER(rotation_held_c, (rotate_left_q != '0) && (op_reinit_q || op_shift_q || op_rotate_q),
             clk_i, rst_ni)

endmodule

// =============================================================================
// wsc_commit.sv: frame counter, block tags and pending commit
// =============================================================================

`include "wsc_assert.svh"

module wsc_commit
  import wsc_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,

    input logic soft_reset_i,

    // Input port
    input  logic       in_valid_i,
    output logic       in_accept_o,
    output blk_tag_t   in_tag_o,
    output entry_tag_t in_entry_o,

    // Commit request from COMMIT
    input logic                   commit_request_i,
    input logic                   commit_cancel_i,
    input logic                   commit_at_frame_i,
    input logic [FRAME_NUM_W-1:0] commit_target_i,

    input format_e shadow_format_i,
    input format_e active_format_i,

    // Received frame from the pilot unit
    input  frame_align_t frame_align_i,
    input  logic         pilot_lock_i,
    input  logic         ev_lock_i,
    input  logic         ev_unlock_i,
    input  logic         ev_los_set_i,
    input  logic         los_i,
    input  logic         track_entry_i,
    input  logic         seq_lock_states_i,
    output logic         frame_stale_o,
    output logic         frame_hold_o,

    output logic                   commit_apply_o,
    output logic                   cfg_commit_o,
    output logic                   commit_pending_o,
    output logic                   commit_at_frame_o,
    output logic [FRAME_NUM_W-1:0] commit_target_o,

    // Number and position of the next accepted block
    output logic [FRAME_NUM_W-1:0] frame_number_o,
    output logic [FRAME_POS_W-1:0] frame_position_o
);

  localparam int unsigned FRAME_BLOCKS = frame_blocks(S);
  localparam logic [FRAME_POS_W-1:0] LAST_POSITION = FRAME_POS_W'(FRAME_BLOCKS - 1);

  // ===========================================================================
  // Frame counter
  // ===========================================================================

  typedef struct packed {
    logic [FRAME_NUM_W-1:0] number;
    logic [FRAME_POS_W-1:0] position;
  } count_t;

  logic [FRAME_NUM_W-1:0] number_d;
  logic [FRAME_NUM_W-1:0] number_q;
  logic [FRAME_POS_W-1:0] position_d;
  logic [FRAME_POS_W-1:0] position_q;
  logic                   boundary_q;
  logic                   boundary;
  (* keep *) count_t [1:0] candidate;
  logic   [1:0]           candidate_carry;
  logic                   carry;

  assign in_accept_o = in_valid_i && !soft_reset_i;
  assign boundary    = in_accept_o && boundary_q;

  // Next count with no block and with one block accepted, selected last by
  // the input valid, which arrives late from the port
  always_comb begin
    for (int accept = 0; accept < 2; accept++) begin
      logic [FRAME_NUM_W-1:0] step_number;
      logic [FRAME_POS_W-1:0] step_position;
      logic [  FRAME_POS_W:0] moved_position;

      // Ordinary step
      step_number   = number_q;
      step_position = position_q;
      if (accept == 1) begin
        if (position_q == LAST_POSITION) begin
          step_number   = number_q + 1'b1;
          step_position = '0;
        end else begin
          step_position = position_q + 1'b1;
        end
      end

      // Realignment: a two-digit add of the delta after the step
      moved_position = {1'b0, step_position} + {1'b0, frame_align_i.pos_delta};
      candidate_carry[accept] = (32'(moved_position) >= FRAME_BLOCKS);
      candidate[accept] = {step_number, step_position};
      if (frame_align_i.valid) begin
        candidate[accept].number = step_number + frame_align_i.num_delta
                                 + FRAME_NUM_W'(candidate_carry[accept]);
        candidate[accept].position = candidate_carry[accept]
                                   ? FRAME_POS_W'(32'(moved_position) - FRAME_BLOCKS)
                                   : moved_position[FRAME_POS_W-1:0];
      end
    end
  end

  assign carry = candidate_carry[in_valid_i];

  always_comb begin
    number_d   = candidate[in_valid_i].number;
    position_d = candidate[in_valid_i].position;
    if (soft_reset_i) begin
      number_d   = '0;
      position_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_q   <= '0;
      position_q <= '0;
    end else begin
      number_q   <= number_d;
      position_q <= position_d;
    end
  end

  assign frame_number_o   = number_q;
  assign frame_position_o = position_q;

  // ===========================================================================
  // Alignment to the received frame
  // ===========================================================================

  logic              aligned_d;
  logic              aligned_q;
  logic              stale_d;
  logic              stale_q;
  logic [LANE_W-1:0] lane_d;
  logic [LANE_W-1:0] lane_q;

  always_comb begin
    aligned_d = aligned_q;
    stale_d   = stale_q;
    lane_d    = lane_q;
    if (soft_reset_i) begin
      aligned_d = 1'b0;
      stale_d   = 1'b0;
      lane_d    = '0;
    end else if (frame_align_i.valid) begin
      aligned_d = 1'b1;
      stale_d   = 1'b0;
      lane_d    = frame_align_i.lane;
    end else if (aligned_q && (ev_unlock_i || ev_los_set_i)) begin
      stale_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_q <= 1'b0;
      stale_q   <= 1'b0;
      lane_q    <= '0;
    end else begin
      aligned_q <= aligned_d;
      stale_q   <= stale_d;
      lane_q    <= lane_d;
    end
  end

  assign frame_stale_o = stale_q;

  // ===========================================================================
  // Hold until the pilots confirm the frame
  // ===========================================================================

  localparam int unsigned HOLD_LOCK = 0;
  localparam int unsigned HOLD_LOSS = 1;

  logic [1:0] hold_d;
  logic [1:0] hold_q;
  logic       lock_hold_q;
  logic       loss_hold_q;

  // A set in the clock of a clear wins
  always_comb begin
    hold_d = hold_q;
    // A loss of frame lock during the hold after a loss of signal passes it
    // to the lock hold, so that only the realignment after a relock ends it
    if (ev_lock_i || (hold_q[HOLD_LOSS] && !pilot_lock_i)) begin
      hold_d[HOLD_LOCK] = 1'b1;
    end else if (frame_align_i.valid) begin
      hold_d[HOLD_LOCK] = 1'b0;
    end
    // A sequencer outside the states that wait for lock never confirms it,
    // so a realignment after the loss ends the hold there
    if (ev_los_set_i && pilot_lock_i) begin
      hold_d[HOLD_LOSS] = 1'b1;
    end else if (!pilot_lock_i || track_entry_i ||
                 (frame_align_i.valid && !los_i && !seq_lock_states_i)) begin
      hold_d[HOLD_LOSS] = 1'b0;
    end
    if (soft_reset_i) begin
      hold_d = '0;
    end
  end

  assign lock_hold_q = hold_q[HOLD_LOCK];
  assign loss_hold_q = hold_q[HOLD_LOSS];
  assign frame_hold_o = lock_hold_q || loss_hold_q;

  // ===========================================================================
  // Pending commit
  // ===========================================================================

  logic                   pending_d;
  logic                   pending_q;
  logic                   at_frame_d;
  logic                   at_frame_q;
  logic [FRAME_NUM_W-1:0] target_d;
  logic [FRAME_NUM_W-1:0] target_q;
  logic                   target_reached;
  logic                   due_d;
  logic                   due_q;
  logic                   cfg_commit_q;

  // A target up to half the number space behind counts as reached
  function automatic logic reached(logic at_frame, logic stale, logic [FRAME_NUM_W-1:0] number,
                                   logic [FRAME_NUM_W-1:0] target);
    logic [FRAME_NUM_W-1:0] distance;
    distance = number - target;
    return !at_frame || (!stale && !distance[FRAME_NUM_W-1]);
  endfunction

  // The commit is decided a clock ahead from the next state, so that the
  // tag of the next block needs only its accept
  assign target_reached  = reached(at_frame_q, stale_q, number_q, target_q);
  assign due_d           = pending_d && (position_d == '0) && !(|hold_d)
                        && reached(at_frame_d, stale_d, number_d, target_d);
  assign commit_apply_o  = in_accept_o && due_q;

  // A write in the clock of a boundary acts after the commit of that clock
  always_comb begin
    pending_d  = pending_q;
    at_frame_d = at_frame_q;
    target_d   = target_q;
    if (commit_apply_o) begin
      pending_d = 1'b0;
    end
    if (commit_request_i) begin
      pending_d  = 1'b1;
      at_frame_d = commit_at_frame_i;
      target_d   = commit_target_i;
    end
    if (commit_cancel_i) begin
      pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      at_frame_q   <= 1'b0;
      target_q     <= '0;
      cfg_commit_q <= 1'b0;
      hold_q       <= '0;
      boundary_q   <= 1'b1;
      due_q        <= 1'b0;
    end else begin
      pending_q    <= pending_d;
      at_frame_q   <= at_frame_d;
      target_q     <= target_d;
      cfg_commit_q <= commit_apply_o;
      hold_q       <= hold_d;
      boundary_q   <= (position_d == '0);
      due_q        <= due_d;
    end
  end

  assign commit_pending_o     = pending_q;
  assign commit_at_frame_o    = at_frame_q;
  assign commit_target_o      = target_q;
  assign cfg_commit_o         = cfg_commit_q;

  // Next block, from which the ingress forms its tag with the input valid
  assign in_entry_o.commit_format = shadow_format_i;
  assign in_entry_o.lane          = lane_q;
  assign in_entry_o.commit_due    = due_q;
  assign in_entry_o.boundary      = boundary_q;
  assign in_entry_o.frame_pos     = position_q;
  assign in_entry_o.frame_num     = number_q;

  assign in_tag_o = entry_tag(in_entry_o, in_accept_o, active_format_i);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(frame_blocks_check,
                     (FRAME_BLOCKS * S == FRAME_SYMBOLS) && (FRAME_BLOCKS <= 2 ** FRAME_POS_W))

  `WSC_ASSERT_KNOWN(in_valid_known_a, in_valid_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(frame_align_known_a, frame_align_i.valid, clk_i, rst_ni)
  `WSC_ASSERT(align_delta_range_a,
              frame_align_i.valid |-> 32'(frame_align_i.pos_delta) < FRAME_BLOCKS, clk_i, rst_ni)
  `WSC_ASSERT(stale_only_aligned_a, stale_q |-> aligned_q, clk_i, rst_ni)
  `WSC_ASSERT(align_lane_range_a, frame_align_i.valid |-> 32'(frame_align_i.lane) < S, clk_i,
              rst_ni)
  `WSC_ASSERT(lane_only_aligned_a, !aligned_q |-> lane_q == '0, clk_i, rst_ni)
  `WSC_ASSERT(split_only_at_commit_a,
              in_tag_o.format_lane != '0 |-> commit_apply_o && in_tag_o.format_prev != in_tag_o.format,
              clk_i, rst_ni)
  `WSC_ASSERT(one_format_without_lane_a,
              in_tag_o.format_lane == '0 |-> in_tag_o.format_prev == in_tag_o.format, clk_i, rst_ni)
  if (FRAME_BLOCKS < 2 ** FRAME_POS_W) begin : g_position_check
    `WSC_ASSERT(position_range_a, position_q <= LAST_POSITION, clk_i, rst_ni)
  end
  `WSC_ASSERT(accept_outside_soft_reset_a, in_accept_o |-> !soft_reset_i, clk_i, rst_ni)
  `WSC_ASSERT(commit_at_boundary_a, commit_apply_o |-> in_accept_o && (position_q == '0), clk_i,
              rst_ni)
  `WSC_ASSERT(boundary_ahead_a, boundary_q == (position_q == '0), clk_i, rst_ni)
  `WSC_ASSERT(due_ahead_a,
              due_q == (pending_q && (position_q == '0) && target_reached && !frame_hold_o), clk_i,
              rst_ni)

  // One pending commit is applied once
  `WSC_ASSERT(commit_once_a, commit_apply_o && !commit_request_i |=> !pending_q, clk_i, rst_ni)
  `WSC_ASSERT(cfg_commit_single_a, cfg_commit_q |=> !cfg_commit_q, clk_i, rst_ni)
  `WSC_ASSERT(frame_cleared_in_soft_reset_a, soft_reset_i |=> number_q == '0 && position_q == '0,
              clk_i, rst_ni)

  // No commit lands on a boundary that the pilots have not confirmed
  `WSC_ASSERT(no_commit_in_hold_a, frame_hold_o |-> !commit_apply_o, clk_i, rst_ni)
  `WSC_ASSERT(lock_hold_set_a, ev_lock_i && !soft_reset_i |=> lock_hold_q, clk_i, rst_ni)
  `WSC_ASSERT(lock_hold_clear_a,
              lock_hold_q && frame_align_i.valid && !ev_lock_i && !(loss_hold_q && !pilot_lock_i)
              |=> !lock_hold_q, clk_i, rst_ni)
  `WSC_ASSERT(loss_hold_set_a, ev_los_set_i && pilot_lock_i && !soft_reset_i |=> loss_hold_q,
              clk_i, rst_ni)
  `WSC_ASSERT(loss_hold_clear_a,
              loss_hold_q && !ev_los_set_i && (track_entry_i || !pilot_lock_i) |=> !loss_hold_q,
              clk_i, rst_ni)
  `WSC_ASSERT(loss_hold_only_locked_a, loss_hold_q |-> $past(pilot_lock_i), clk_i, rst_ni)
  `WSC_ASSERT(unlock_keeps_hold_a, loss_hold_q && !pilot_lock_i && !soft_reset_i |=> lock_hold_q,
              clk_i, rst_ni)
  `WSC_ASSERT(hold_cleared_in_soft_reset_a, soft_reset_i |=> !frame_hold_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Pending commit that a hold kept from a boundary
  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (soft_reset_i || commit_request_i || commit_cancel_i || commit_apply_o) begin
      held_q <= 1'b0;
    end else if (pending_q && boundary && frame_hold_o) begin
      held_q <= 1'b1;
    end
  end
`endif

  `WSC_COVER(commit_at_target_c, commit_apply_o && at_frame_q, clk_i, rst_ni)
  `WSC_COVER(commit_held_lock_c, pending_q && boundary && lock_hold_q, clk_i, rst_ni)
  `WSC_COVER(commit_held_loss_c, pending_q && boundary && loss_hold_q, clk_i, rst_ni)
  `WSC_COVER(commit_after_hold_c, commit_apply_o && held_q, clk_i, rst_ni)
  `WSC_COVER(commit_split_c, in_tag_o.format_lane != '0, clk_i, rst_ni)
  `WSC_COVER(realign_carry_c, frame_align_i.valid && carry, clk_i, rst_ni)
  `WSC_COVER(target_held_stale_c, pending_q && at_frame_q && boundary && stale_q, clk_i, rst_ni)
  `WSC_COVER(request_at_commit_c, commit_apply_o && commit_request_i, clk_i, rst_ni)

endmodule

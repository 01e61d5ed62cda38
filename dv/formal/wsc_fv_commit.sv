// =============================================================================
// wsc_fv_commit.sv: formal bench of the frame counter and commit
// =============================================================================

module wsc_fv_commit
  import wsc_pkg::*;
#(
    parameter int unsigned S = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic soft_reset,
    input logic in_valid,

    input logic                   commit_request,
    input logic                   commit_cancel,
    input logic                   commit_at_frame,
    input logic [FRAME_NUM_W-1:0] commit_target,
    input format_e                shadow_format,
    input format_e                active_format,

    input frame_align_t frame_align,
    input logic         pilot_lock,
    input logic         ev_lock,
    input logic         ev_unlock,
    input logic         ev_los_set,
    input logic         los,
    input logic         track_entry,
    input logic         seq_lock_states
);

  localparam int unsigned FRAME_BLOCKS = FRAME_SYMBOLS / S;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Reset first, and a realignment delta inside one frame as the pilot
  // unit gives it
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (frame_align.valid) assume (32'(frame_align.pos_delta) < FRAME_BLOCKS);
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  wsc_commit #(
      .S(S)
  ) u_commit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .soft_reset_i     (soft_reset),
      .in_valid_i       (in_valid),
      .in_accept_o      (),
      .in_tag_o         (),
      .in_entry_o       (),
      .commit_request_i (commit_request),
      .commit_cancel_i  (commit_cancel),
      .commit_at_frame_i(commit_at_frame),
      .commit_target_i  (commit_target),
      .shadow_format_i  (shadow_format),
      .active_format_i  (active_format),
      .frame_align_i    (frame_align),
      .pilot_lock_i     (pilot_lock),
      .ev_lock_i        (ev_lock),
      .ev_unlock_i      (ev_unlock),
      .ev_los_set_i     (ev_los_set),
      .los_i            (los),
      .track_entry_i    (track_entry),
      .seq_lock_states_i(seq_lock_states),
      .frame_stale_o    (),
      .frame_hold_o     (),
      .commit_apply_o   (),
      .cfg_commit_o     (),
      .commit_pending_o (),
      .commit_at_frame_o(),
      .commit_target_o  (),
      .frame_number_o   (),
      .frame_position_o ()
  );

  // ===========================================================================
  // Covers
  // ===========================================================================

  localparam logic [FRAME_POS_W-1:0] LAST_POSITION = FRAME_POS_W'(FRAME_BLOCKS - 1);

  logic waiting;

  assign waiting = u_commit.boundary && u_commit.pending_q && u_commit.at_frame_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Commits applied, held and dropped
      apply_now_c: cover (u_commit.commit_apply_o && !u_commit.at_frame_q);
      apply_at_target_c: cover (u_commit.commit_apply_o && u_commit.at_frame_q
                                && (u_commit.target_q != '0)
                                && (u_commit.number_q == u_commit.target_q));
      apply_past_target_c: cover (u_commit.commit_apply_o && u_commit.at_frame_q
                                  && (u_commit.number_q != u_commit.target_q));
      target_ahead_c: cover (waiting && !u_commit.stale_q && !u_commit.commit_apply_o);
      stale_held_c: cover (waiting && u_commit.stale_q);
      rewrite_at_apply_c: cover (u_commit.commit_apply_o && commit_request);
      cancel_c: cover (commit_cancel && u_commit.pending_q);
      format_split_c: cover (u_commit.in_tag_o.format_lane != '0);
      lock_held_c: cover (u_commit.pending_q && u_commit.boundary && u_commit.lock_hold_q);
      loss_held_c: cover (u_commit.pending_q && u_commit.boundary && u_commit.loss_hold_q);

      // Frame counter
      frame_wrap_c: cover (in_valid && !soft_reset && !frame_align.valid
                           && (u_commit.position_q == LAST_POSITION));
      realign_carry_c: cover (frame_align.valid && !soft_reset && u_commit.carry);
      soft_reset_c: cover (soft_reset && (u_commit.position_q != '0));
    end
  end

endmodule

bind wsc_commit wsc_commit_checker #(.S(S)) u_commit_checker (.*);

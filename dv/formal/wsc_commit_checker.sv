// =============================================================================
// wsc_commit_checker.sv: frame counter and shadow commit rules
// =============================================================================

`include "wsc_assert.svh"

module wsc_commit_checker
  import wsc_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic soft_reset_i,

    input logic     in_valid_i,
    input logic     in_accept_o,
    input blk_tag_t in_tag_o,

    input logic                   commit_request_i,
    input logic                   commit_cancel_i,
    input logic                   commit_at_frame_i,
    input logic [FRAME_NUM_W-1:0] commit_target_i,
    input format_e                shadow_format_i,
    input format_e                active_format_i,

    input frame_align_t frame_align_i,
    input logic         pilot_lock_i,
    input logic         ev_lock_i,
    input logic         ev_unlock_i,
    input logic         ev_los_set_i,
    input logic         los_i,
    input logic         track_entry_i,
    input logic         seq_lock_states_i,
    input logic         frame_hold_o,

    input logic                   commit_apply_o,
    input logic                   cfg_commit_o,
    input logic                   pending_q,
    input logic                   at_frame_q,
    input logic [FRAME_NUM_W-1:0] target_q,
    input logic                   aligned_q,
    input logic                   stale_q,
    input logic [FRAME_NUM_W-1:0] number_q,
    input logic [FRAME_POS_W-1:0] position_q,
    input logic                   boundary_q,
    input logic                   due_q
);

  localparam int unsigned FRAME_BLOCKS = FRAME_SYMBOLS / S;
  localparam logic [FRAME_POS_W-1:0] LAST_POSITION = FRAME_POS_W'(FRAME_BLOCKS - 1);

  // ===========================================================================
  // Commit rule of the specification
  // ===========================================================================

  logic                   boundary;
  logic [FRAME_NUM_W-1:0] distance;
  logic                   due;
  logic                   lock_wait_q;
  logic                   loss_wait_q;

  // Frame F meets target G when (F - G) mod 2^16 < 2^15, and never while
  // stale or while the pilots have not confirmed the frame
  assign boundary = in_valid_i && !soft_reset_i && (position_q == '0);
  assign distance = number_q - target_q;
  assign due = pending_q && boundary && !lock_wait_q && !loss_wait_q
            && (!at_frame_q || (!stale_q && (distance < FRAME_NUM_W'(1 << (FRAME_NUM_W - 1)))));

  // Hold flags: from frame lock to the realignment, and from a loss of
  // signal with lock to the confirmation of lock or, with the sequencer not
  // waiting for lock, a realignment; a loss of lock in the loss hold passes
  // it to the lock hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_wait_q <= 1'b0;
      loss_wait_q <= 1'b0;
    end else begin
      lock_wait_q <= !soft_reset_i && (ev_lock_i || (loss_wait_q && !pilot_lock_i)
                                       || (lock_wait_q && !frame_align_i.valid));
      loss_wait_q <= !soft_reset_i && ((ev_los_set_i && pilot_lock_i)
                                       || (loss_wait_q && pilot_lock_i && !track_entry_i
                                           && !(frame_align_i.valid && !los_i
                                                && !seq_lock_states_i)));
    end
  end

  // ===========================================================================
  // Reference frame counter and pending commit, one clock behind
  // ===========================================================================

  logic                   checked_q;
  logic                   step_q;
  logic                   hold_q;
  logic                   soft_q;
  logic                   apply_q;
  logic                   request_q;
  logic                   cancel_q;
  logic                   pending_prev_q;
  logic                   at_frame_write_q;
  logic [FRAME_NUM_W-1:0] target_write_q;
  logic                   stale_set_q;
  logic                   stale_keep_q;
  logic [FRAME_NUM_W-1:0] number_prev_q;
  logic [FRAME_POS_W-1:0] position_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q        <= 1'b0;
      step_q           <= 1'b0;
      hold_q           <= 1'b0;
      soft_q           <= 1'b0;
      apply_q          <= 1'b0;
      request_q        <= 1'b0;
      cancel_q         <= 1'b0;
      pending_prev_q   <= 1'b0;
      at_frame_write_q <= 1'b0;
      target_write_q   <= '0;
      stale_set_q      <= 1'b0;
      stale_keep_q     <= 1'b0;
      number_prev_q    <= '0;
      position_prev_q  <= '0;
    end else begin
      checked_q        <= 1'b1;
      step_q           <= in_valid_i && !soft_reset_i && !frame_align_i.valid;
      hold_q           <= !in_valid_i && !soft_reset_i && !frame_align_i.valid;
      soft_q           <= soft_reset_i;
      apply_q          <= commit_apply_o;
      request_q        <= commit_request_i;
      cancel_q         <= commit_cancel_i;
      pending_prev_q   <= pending_q;
      at_frame_write_q <= commit_at_frame_i;
      target_write_q   <= commit_target_i;
      stale_set_q      <= aligned_q && (ev_unlock_i || ev_los_set_i) && !soft_reset_i
                       && !frame_align_i.valid;
      stale_keep_q     <= stale_q && !soft_reset_i && !frame_align_i.valid;
      number_prev_q    <= number_q;
      position_prev_q  <= position_q;
    end
  end

  // ===========================================================================
  // Terms
  // ===========================================================================

  logic at_boundary;
  logic on_time;
  logic not_late;
  logic once;
  logic registered;
  logic kept;
  logic taken;
  logic dropped;
  logic counter_step;
  logic counter_hold;
  logic counter_cleared;
  logic position_range;
  logic stale_rule;
  logic hold_rule;
  logic format_tag;
  logic ahead;

  assign at_boundary = !commit_apply_o || boundary;
  assign on_time = !commit_apply_o || due;
  assign not_late = !due || commit_apply_o;
  assign once = !checked_q || !apply_q || request_q || !pending_q;
  assign registered = !checked_q || (cfg_commit_o == apply_q);
  assign kept = !checked_q || !pending_prev_q || apply_q || cancel_q || pending_q;
  assign taken = !checked_q || !request_q || cancel_q
              || (pending_q && (at_frame_q == at_frame_write_q) && (target_q == target_write_q));
  assign dropped = !checked_q || !cancel_q || !pending_q;
  assign counter_step = !checked_q || !step_q
      || ((position_prev_q == LAST_POSITION)
          ? (position_q == '0 && number_q == number_prev_q + 1'b1)
          : (position_q == position_prev_q + 1'b1 && number_q == number_prev_q));
  assign counter_hold = !checked_q || !hold_q
                     || (position_q == position_prev_q && number_q == number_prev_q);
  assign counter_cleared = !checked_q || !soft_q || (position_q == '0 && number_q == '0);
  assign position_range = (32'(position_q) < FRAME_BLOCKS);
  assign stale_rule = !checked_q || (stale_q == (stale_set_q || stale_keep_q));
  assign hold_rule = frame_hold_o == (lock_wait_q || loss_wait_q);
  assign format_tag = (in_tag_o.format == (commit_apply_o ? shadow_format_i : active_format_i))
                   && (in_tag_o.frame_start == boundary);
  // The boundary and the commit of the next block, registered a clock ahead
  assign ahead = (boundary_q == (position_q == '0))
              && (due_q == (pending_q && (position_q == '0) && !frame_hold_o
                            && (!at_frame_q || (!stale_q && !distance[FRAME_NUM_W-1]))));

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      at_boundary_a: assert (at_boundary);
      on_time_a: assert (on_time);
      not_late_a: assert (not_late);
      once_a: assert (once);
      registered_a: assert (registered);
      kept_a: assert (kept);
      taken_a: assert (taken);
      dropped_a: assert (dropped);
      counter_step_a: assert (counter_step);
      counter_hold_a: assert (counter_hold);
      counter_cleared_a: assert (counter_cleared);
      position_range_a: assert (position_range);
      stale_rule_a: assert (stale_rule);
      hold_rule_a: assert (hold_rule);
      format_tag_a: assert (format_tag);
      ahead_a: assert (ahead);
    end
  end
`else
  `WSC_ASSERT(at_boundary_a, commit_apply_o |-> in_valid_i && !soft_reset_i && position_q == '0,
              clk_i, rst_ni)
  `WSC_ASSERT(on_time_a, commit_apply_o |-> due, clk_i, rst_ni)
  `WSC_ASSERT(not_late_a, due |-> commit_apply_o, clk_i, rst_ni)
  `WSC_ASSERT(once_a, commit_apply_o && !commit_request_i |=> !pending_q, clk_i, rst_ni)
  `WSC_ASSERT(registered_a, commit_apply_o |=> cfg_commit_o, clk_i, rst_ni)
  `WSC_ASSERT(registered_idle_a, !commit_apply_o |=> !cfg_commit_o, clk_i, rst_ni)
  `WSC_ASSERT(kept_a, pending_q && !commit_apply_o && !commit_cancel_i |=> pending_q, clk_i,
              rst_ni)
  `WSC_ASSERT(taken_a, commit_request_i && !commit_cancel_i |=> pending_q
              && at_frame_q == $past(commit_at_frame_i) && target_q == $past(commit_target_i),
              clk_i, rst_ni)
  `WSC_ASSERT(dropped_a, commit_cancel_i |=> !pending_q, clk_i, rst_ni)
  `WSC_ASSERT(counter_step_a, checked_q |-> counter_step, clk_i, rst_ni)
  `WSC_ASSERT(counter_hold_a, checked_q |-> counter_hold, clk_i, rst_ni)
  `WSC_ASSERT(counter_cleared_a, soft_reset_i |=> position_q == '0 && number_q == '0, clk_i,
              rst_ni)
  `WSC_ASSERT(position_range_a, position_range, clk_i, rst_ni)
  `WSC_ASSERT(stale_rule_a, checked_q |-> stale_rule, clk_i, rst_ni)
  `WSC_ASSERT(hold_rule_a, hold_rule, clk_i, rst_ni)
  `WSC_ASSERT(format_tag_a, format_tag, clk_i, rst_ni)
  `WSC_ASSERT(ahead_a, ahead, clk_i, rst_ni)
`endif

endmodule

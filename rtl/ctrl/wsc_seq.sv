// =============================================================================
// wsc_seq.sv: acquisition sequencer
// =============================================================================

`include "wsc_assert.svh"

module wsc_seq
  import wsc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic soft_reset_i,
    input logic init_staged_i,
    input logic fast_loss_i,
    input logic los_i,

    // Durations in blocks
    input logic [ACQ_COUNT_W-1:0] cma_blocks_i,
    input logic [ACQ_COUNT_W-1:0] qam_blocks_i,
    input logic [ACQ_COUNT_W-1:0] dpc_blocks_i,
    input logic [ACQ_COUNT_W-1:0] settle_blocks_i,
    input logic [ACQ_COUNT_W-1:0] hunt_blocks_i,
    input logic [            3:0] retries_i,
    input logic [            3:0] confirm_frames_i,

    // Input port
    input logic in_accept_i,
    input logic boundary_i,

    // Coefficient operations
    input  logic load_pending_i,
    input  logic load_ack_i,
    input  logic reinit_ack_i,
    output logic load_request_o,
    output logic load_identity_o,

    // False-lock search and pilots
    input  logic          fls_done_i,
    input  logic          fls_write_i,
    output logic          fls_start_o,
    input  logic          pilots_good_i,
    input  logic          skew_restart_i,
    input  logic          ev_unlock_i,
    input  logic          ev_wrong_i,

    output seq_state_e state_o,
    output logic       change_o,
    output logic       track_entry_o,
    output logic       adapt_o,
    output err_mode_e  err_mode_o,
    output logic       dpc_en_o,
    output logic       freq_fine_o
);

  localparam int unsigned HUNT_W = 5;
  localparam int unsigned BOUNDARY_W = 5;

  // ===========================================================================
  // Counts
  // ===========================================================================

  seq_state_e                   state_d;
  seq_state_e                   state_q;
  logic       [ACQ_COUNT_W-1:0] dwell_q;
  logic       [  ACQ_COUNT_W:0] dwell_plus;
  logic                         cma_done;
  logic                         qam_done;
  logic                         dpc_done;
  logic                         settle_done;
  logic       [     HUNT_W-1:0] hunts_q;
  logic       [     HUNT_W-1:0] hunts_next;
  logic       [ BOUNDARY_W-1:0] boundaries_q;
  logic       [ BOUNDARY_W-1:0] boundaries_next;
  logic                         los_prev_q;
  logic                         counted;
  logic                         pilots_good;
  logic                         hunt_timeout;
  seq_state_e                   first_blind;

  assign counted = in_accept_i && !fast_loss_i && !los_i;
  assign dwell_plus = {1'b0, dwell_q} + 1'b1;
  assign hunts_next = hunts_q + 1'b1;
  assign boundaries_next = boundaries_q + BOUNDARY_W'(boundary_i && !(&boundaries_q));
  assign pilots_good = pilots_good_i;

  // Each dwell limit is compared with and without the block of this clock,
  // and the accept of the block selects last because it arrives late. The
  // compares are kept apart so that synthesis does not share one compare
  // behind a select of the dwell.
  localparam int unsigned NUM_LIMITS = 5;

  logic [NUM_LIMITS-1:0][ACQ_COUNT_W-1:0] dwell_limit;
  (* keep *) logic [NUM_LIMITS-1:0] reached_held;
  (* keep *) logic [NUM_LIMITS-1:0] reached_counted;
  logic [NUM_LIMITS-1:0] reached;

  assign dwell_limit = {hunt_blocks_i, settle_blocks_i, dpc_blocks_i, qam_blocks_i, cma_blocks_i};

  always_comb begin
    for (int unsigned k = 0; k < NUM_LIMITS; k++) begin
      reached_held[k]    = (dwell_q >= dwell_limit[k]);
      reached_counted[k] = (dwell_plus >= {1'b0, dwell_limit[k]});
    end
  end

  assign reached = counted ? reached_counted : reached_held;
  assign cma_done = reached[0];
  assign qam_done = reached[1];
  assign dpc_done = reached[2];
  assign settle_done = reached[3];
  assign hunt_timeout = reached[4];
  assign first_blind = (cma_blocks_i != '0) ? SEQ_CMA : SEQ_CMA_QAM;

  // ===========================================================================
  // Transitions, in the order of the rule table
  // ===========================================================================

  logic rule_reinit;

  assign rule_reinit = reinit_ack_i && (state_q inside {SEQ_SEARCH, SEQ_SETTLE, SEQ_HUNT,
                                                       SEQ_TRACK, SEQ_RESUME});

  always_comb begin
    state_d = state_q;
    if (soft_reset_i) begin
      state_d = SEQ_IDLE;
    end else if (los_i) begin
      state_d = state_q;
    end else if (rule_reinit) begin
      state_d = SEQ_SEARCH;
    end else begin
      unique case (state_q)
        SEQ_IDLE: state_d = init_staged_i ? SEQ_INIT : first_blind;

        // Checking the pending bit as well covers a load applied under LOS
        SEQ_INIT, SEQ_RESTART: begin
          if (load_ack_i || !load_pending_i) state_d = first_blind;
        end

        SEQ_CMA: begin
          if (cma_done) state_d = SEQ_CMA_QAM;
        end
        SEQ_CMA_QAM: begin
          if (qam_done) state_d = SEQ_DPC;
        end
        SEQ_DPC: begin
          if (dpc_done) state_d = SEQ_SEARCH;
        end
        SEQ_SEARCH: begin
          if (fls_done_i) state_d = SEQ_SETTLE;
        end
        SEQ_SETTLE: begin
          if (settle_done) state_d = SEQ_HUNT;
        end

        SEQ_HUNT: begin
          if (pilots_good) begin
            state_d = SEQ_TRACK;
          end else if (skew_restart_i) begin
            state_d = SEQ_RESTART;
          end else if (hunt_timeout) begin
            state_d = (hunts_next <= HUNT_W'(retries_i)) ? SEQ_SEARCH : SEQ_RESTART;
          end
        end

        SEQ_TRACK: begin
          if (los_prev_q) begin
            state_d = SEQ_RESUME;
          end else if (ev_unlock_i || ev_wrong_i) begin
            state_d = SEQ_DPC;
          end
        end

        SEQ_RESUME: begin
          if (boundary_i) begin
            if ((32'(boundaries_next) >= 2) && pilots_good) begin
              state_d = SEQ_TRACK;
            end else if (boundaries_next > BOUNDARY_W'(confirm_frames_i)) begin
              state_d = SEQ_RESTART;
            end
          end
        end

        default: state_d = SEQ_IDLE;
      endcase
    end
  end

  assign change_o = (state_d != state_q);
  assign track_entry_o = change_o && (state_d == SEQ_TRACK);

  // ===========================================================================
  // Outputs of a state
  // ===========================================================================

  function automatic logic adapting(seq_state_e state);
    return state inside {SEQ_CMA, SEQ_CMA_QAM, SEQ_DPC, SEQ_SEARCH, SEQ_SETTLE, SEQ_HUNT,
                         SEQ_TRACK, SEQ_RESUME};
  endfunction

  function automatic err_mode_e error_mode(seq_state_e state);
    if (state inside {SEQ_TRACK, SEQ_RESUME}) return ERR_DD;
    if (state inside {SEQ_CMA_QAM, SEQ_DPC, SEQ_SEARCH, SEQ_SETTLE, SEQ_HUNT}) return ERR_CMA_QAM;
    return ERR_CMA;
  endfunction

  function automatic logic dpc_enabled(seq_state_e state);
    return state inside {SEQ_DPC, SEQ_SEARCH, SEQ_SETTLE, SEQ_HUNT};
  endfunction

  function automatic logic fine_tracking(seq_state_e state);
    return state inside {SEQ_HUNT, SEQ_TRACK, SEQ_RESUME};
  endfunction

  // ===========================================================================
  // State and counts
  // ===========================================================================

  logic      fls_start_q;
  logic      adapt_q;
  err_mode_e err_mode_q;
  logic      dpc_en_q;
  logic      freq_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SEQ_IDLE;
      dwell_q      <= '0;
      hunts_q      <= '0;
      boundaries_q <= '0;
      los_prev_q   <= 1'b0;
      fls_start_q  <= 1'b0;
      adapt_q      <= 1'b0;
      err_mode_q   <= ERR_CMA;
      dpc_en_q     <= 1'b0;
      freq_fine_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      los_prev_q  <= los_i && !soft_reset_i;
      // A start written by software acts in the clock after the write too
      fls_start_q <= (!soft_reset_i && !los_i
                   && ((change_o && (state_d == SEQ_SEARCH))
                   || (rule_reinit && (state_q == SEQ_SEARCH)))) || fls_write_i;
      adapt_q     <= adapting(state_d);
      err_mode_q  <= error_mode(state_d);
      dpc_en_q    <= dpc_enabled(state_d);
      freq_fine_q <= fine_tracking(state_d);

      // Dwell restarts in every new state and saturates
      if (change_o || soft_reset_i) begin
        dwell_q <= '0;
      end else if (counted && !(&dwell_q)) begin
        dwell_q <= dwell_q + 1'b1;
      end

      if (soft_reset_i || (change_o && (state_d inside {SEQ_IDLE, SEQ_RESTART, SEQ_TRACK}))) begin
        hunts_q <= '0;
      end else if (change_o && (state_q == SEQ_HUNT) && (state_d == SEQ_SEARCH) && !rule_reinit) begin
        hunts_q <= hunts_next;
      end

      if (soft_reset_i || los_i || (change_o && (state_d == SEQ_RESUME))) begin
        boundaries_q <= '0;
      end else if (state_q == SEQ_RESUME) begin
        boundaries_q <= boundaries_next;
      end
    end
  end

  // The move to SEQ_INIT or SEQ_RESTART requests a load
  assign load_request_o = change_o && (state_d inside {SEQ_INIT, SEQ_RESTART});
  assign load_identity_o = change_o && (state_d == SEQ_RESTART) && !init_staged_i;
  assign fls_start_o = fls_start_q;

  assign adapt_o     = adapt_q;
  assign err_mode_o  = err_mode_q;
  assign dpc_en_o    = dpc_en_q;
  assign freq_fine_o = freq_fine_q;
  assign state_o = state_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT(state_legal_a, state_q inside {SEQ_IDLE, SEQ_INIT, SEQ_CMA, SEQ_CMA_QAM, SEQ_DPC,
                                             SEQ_SEARCH, SEQ_SETTLE, SEQ_HUNT, SEQ_TRACK,
                                             SEQ_RESTART, SEQ_RESUME}, clk_i, rst_ni)
  `WSC_ASSERT(idle_after_soft_reset_a, soft_reset_i |=> state_q == SEQ_IDLE, clk_i, rst_ni)
  `WSC_ASSERT(frozen_by_los_a, los_i && !soft_reset_i |-> !change_o, clk_i, rst_ni)
  `WSC_ASSERT(load_requested_a, load_request_o |=> load_pending_i, clk_i, rst_ni)
  `WSC_ASSERT(resume_only_after_track_a,
              change_o && state_d == SEQ_RESUME |-> state_q == SEQ_TRACK, clk_i, rst_ni)
  `WSC_ASSERT(track_needs_pilots_a,
              change_o && state_d == SEQ_TRACK |-> pilots_good, clk_i, rst_ni)
  `WSC_ASSERT(outputs_of_state_a,
              adapt_q == adapting(state_q) && err_mode_q == error_mode(state_q)
              && dpc_en_q == dpc_enabled(state_q) && freq_fine_q == fine_tracking(state_q),
              clk_i, rst_ni)
  `WSC_ASSERT(no_dd_without_track_a,
              err_mode_o == ERR_DD |-> state_q inside {SEQ_TRACK, SEQ_RESUME}, clk_i, rst_ni)

  `WSC_COVER(init_entered_c, state_q == SEQ_INIT, clk_i, rst_ni)
  `WSC_COVER(init_frozen_c, state_q == SEQ_INIT && los_i, clk_i, rst_ni)
  `WSC_COVER(hunt_retry_c, state_q == SEQ_HUNT && state_d == SEQ_SEARCH, clk_i, rst_ni)
  `WSC_COVER(hunt_restart_c, state_q == SEQ_HUNT && state_d == SEQ_RESTART, clk_i, rst_ni)
  `WSC_COVER(skew_restart_c, state_q == SEQ_HUNT && skew_restart_i && !pilots_good, clk_i, rst_ni)
  `WSC_COVER(resume_confirmed_c, state_q == SEQ_RESUME && state_d == SEQ_TRACK, clk_i, rst_ni)
  `WSC_COVER(resume_timeout_c, state_q == SEQ_RESUME && state_d == SEQ_RESTART, clk_i, rst_ni)
  `WSC_COVER(reinit_search_c, rule_reinit, clk_i, rst_ni)

endmodule

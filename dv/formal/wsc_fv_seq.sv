// =============================================================================
// wsc_fv_seq.sv: formal bench of the acquisition sequencer
// =============================================================================

module wsc_fv_seq
  import wsc_pkg::*;
#(
    parameter  int unsigned T              = 3,
    localparam int unsigned WINDOW_INDEX_W = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic soft_reset,
    input logic init_staged,
    input logic fast_loss,
    input logic los,

    input logic [ACQ_COUNT_W-1:0] cma_blocks,
    input logic [ACQ_COUNT_W-1:0] qam_blocks,
    input logic [ACQ_COUNT_W-1:0] dpc_blocks,
    input logic [ACQ_COUNT_W-1:0] settle_blocks,
    input logic [ACQ_COUNT_W-1:0] hunt_blocks,
    input logic [            3:0] retries,
    input logic [            3:0] confirm_frames,

    input logic in_accept,
    input logic boundary,
    input logic load_write,
    input logic reinit_ack,
    input logic fls_done,
    input logic fls_write,
    input logic pilots_good,
    input logic ev_unlock,
    input logic ev_wrong
);

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // A boundary is an accepted block, and CONFIRM is never 0 (the register
  // refuses it)
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (boundary) assume (in_accept);
    assume (confirm_frames != '0);
  end

  // ===========================================================================
  // Sequencer and load request, acknowledged as the gradient engine does
  // ===========================================================================

  logic load_pending;
  logic load_ack;
  logic seq_load;
  logic seq_identity;

  // The coefficient proof shows a pending load is applied in every clock
  // outside soft reset
  assign load_ack = load_pending && !soft_reset;

  wsc_coef_window #(
      .T(T)
  ) u_coef_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stage_write_i   (1'b0),
      .coef_index_i    ('0),
      .write_data_i    ('0),
      .write_strobe_i  ('0),
      .stage_word_o    (),
      .snap_word_o     (),
      .snapshot_write_i(1'b0),
      .active_coef_i   ('0),
      .active_epoch_i  ('0),
      .snap_epoch_o    (),
      .load_write_i    (load_write),
      .seq_load_i      (seq_load),
      .seq_identity_i  (seq_identity),
      .load_ack_i      (load_ack),
      .load_pending_o  (load_pending),
      .load_next_o     (),
      .stage_o         (),
      .identity_o      ()
  );

  wsc_seq u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_reset_i    (soft_reset),
      .init_staged_i   (init_staged),
      .fast_loss_i     (fast_loss),
      .los_i           (los),
      .cma_blocks_i    (cma_blocks),
      .qam_blocks_i    (qam_blocks),
      .dpc_blocks_i    (dpc_blocks),
      .settle_blocks_i (settle_blocks),
      .hunt_blocks_i   (hunt_blocks),
      .retries_i       (retries),
      .confirm_frames_i(confirm_frames),
      .in_accept_i     (in_accept),
      .boundary_i      (boundary),
      .load_pending_i  (load_pending),
      .load_ack_i      (load_ack),
      .reinit_ack_i    (reinit_ack),
      .load_request_o  (seq_load),
      .load_identity_o (seq_identity),
      .fls_done_i      (fls_done),
      .fls_write_i     (fls_write),
      .fls_start_o     (),
      .pilots_good_i   (pilots_good),
      .skew_restart_i  (1'b0),
      .ev_unlock_i     (ev_unlock),
      .ev_wrong_i      (ev_wrong),
      .state_o         (),
      .change_o        (),
      .adapt_o         (),
      .err_mode_o      (),
      .dpc_en_o        (),
      .freq_fine_o     ()
  );

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic retry;
  logic second_retry;

  assign retry = u_seq.u_seq_checker.retry;
  assign second_retry = retry && (u_seq.u_seq_checker.retries_q != '0);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Every state
      idle_c: cover (u_seq.state_q == SEQ_IDLE);
      init_c: cover (u_seq.state_q == SEQ_INIT);
      cma_c: cover (u_seq.state_q == SEQ_CMA);
      cma_qam_c: cover (u_seq.state_q == SEQ_CMA_QAM);
      dpc_c: cover (u_seq.state_q == SEQ_DPC);
      search_c: cover (u_seq.state_q == SEQ_SEARCH);
      settle_c: cover (u_seq.state_q == SEQ_SETTLE);
      hunt_c: cover (u_seq.state_q == SEQ_HUNT);
      track_c: cover (u_seq.state_q == SEQ_TRACK);
      restart_c: cover (u_seq.state_q == SEQ_RESTART);
      resume_c: cover (u_seq.state_q == SEQ_RESUME);

      // Hunt retries, exits of SEQ_RESUME and a re-initialization
      retry_c: cover (retry);
      second_retry_c: cover (second_retry);
      hunts_spent_c: cover (u_seq.change_o && (u_seq.state_q == SEQ_HUNT)
                            && (u_seq.state_d == SEQ_RESTART));
      resume_confirmed_c: cover (u_seq.change_o && (u_seq.state_q == SEQ_RESUME)
                                 && (u_seq.state_d == SEQ_TRACK));
      resume_timeout_c: cover (u_seq.change_o && (u_seq.state_q == SEQ_RESUME)
                               && (u_seq.state_d == SEQ_RESTART));
      reinit_c: cover (u_seq.rule_reinit && !soft_reset && !los);
    end
  end

endmodule

bind wsc_seq wsc_seq_checker u_seq_checker (.*);

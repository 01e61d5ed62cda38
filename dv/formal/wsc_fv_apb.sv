// =============================================================================
// wsc_fv_apb.sv: formal bench of the APB4 slave and registers
// =============================================================================

module wsc_fv_apb
  import wsc_pkg::*;
#(
    parameter  int unsigned S            = 4,
    parameter  int unsigned T            = 3,
    localparam int unsigned NUM_COUNTERS = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,

    // Status and results of the other units, all free
    input logic                                 commit_apply,
    input logic                                 fls_busy,
    input logic [            FLS_OFFSET_W-1:0]  fls_best,
    input logic                                 fls_rotated,
    input logic                                 fls_cancelled,
    input logic                                 commit_pending,
    input logic                                 commit_at_frame,
    input logic [             FRAME_NUM_W-1:0]  commit_target,
    input logic [             FRAME_NUM_W-1:0]  frame_number,
    input logic [             FRAME_POS_W-1:0]  frame_position,
    input logic [              APB_DATA_W-1:0]  stage_word,
    input logic [              APB_DATA_W-1:0]  snap_word,
    input logic                                 load_pending,
    input logic [                 EPOCH_W-1:0]  snap_epoch,
    input logic [                 EVENT_W-1:0]  event_flags,
    input logic [                 EVENT_W-1:0]  event_mask,
    input logic [NUM_COUNTERS-1:0][COUNT_W-1:0] counters,
    input logic                                 fast_loss,
    input logic                                 los,
    input seq_state_e                           seq_state,
    input err_mode_e                            err_mode,
    input logic                                 dpc_en,
    input logic                                 freq_fine,
    input logic                                 frame_stale,
    input logic                                 reinit_pending,
    input logic                                 rotate_pending,
    input logic [EPOCH_W-1:0]                   active_epoch,
    input logic [NUM_POL-1:0][GAIN_W-1:0]       agc_gain,
    input pilot_status_t                        pilot_status,
    input logic signed [PHASE_W-1:0]            freq_word,
    input logic                                 freq_sat,
    input logic [APB_DATA_W-1:0]                snr_word,
    input logic [APB_DATA_W-1:0]                pdl_word,
    input logic [APB_DATA_W-1:0]                dgd_word
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // ===========================================================================
  // APB4 master
  // ===========================================================================

  // An access phase follows a setup phase, or an access phase held in hard
  // reset, where pready_o is low, and the request holds across them
  logic                  next_access_q;
  logic                  pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [APB_STRB_W-1:0] pstrb_q;

  always_ff @(posedge clk_i) begin
    next_access_q <= psel && (!penable || !rst_ni);
    pwrite_q      <= pwrite;
    paddr_q       <= paddr;
    pwdata_q      <= pwdata;
    pstrb_q       <= pstrb;
  end

  always_comb begin
    if (!first_q) begin
      assume ((psel && penable) == next_access_q);
      if (psel && penable) begin
        assume ((pwrite == pwrite_q) && (paddr == paddr_q));
        if (pwrite) assume ((pwdata == pwdata_q) && (pstrb == pstrb_q));
      end
    end
  end

  wsc_apb_regs #(
      .S(S),
      .T(T)
  ) u_apb_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .psel_i               (psel),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .paddr_i              (paddr),
      .pwdata_i             (pwdata),
      .pstrb_i              (pstrb),
      .prdata_o             (),
      .pslverr_o            (),
      .soft_reset_o         (),
      .adapt_en_o           (),
      .agc_en_o             (),
      .init_staged_o        (),
      .commit_apply_i       (commit_apply),
      .shadow_format_o      (),
      .shadow_gain_outside_o(),
      .active_gain_outside_o(),
      .active_cfg_o         (),
      .fls_start_write_o    (),
      .fls_busy_i           (fls_busy),
      .fls_best_i           (fls_best),
      .fls_rotated_i        (fls_rotated),
      .fls_cancelled_i      (fls_cancelled),
      .commit_request_o     (),
      .commit_cancel_o      (),
      .commit_at_frame_o    (),
      .commit_target_o      (),
      .commit_pending_i     (commit_pending),
      .commit_at_frame_i    (commit_at_frame),
      .commit_target_i      (commit_target),
      .frame_number_i       (frame_number),
      .frame_position_i     (frame_position),
      .load_write_o         (),
      .snapshot_write_o     (),
      .stage_write_o        (),
      .coef_index_o         (),
      .write_data_o         (),
      .write_strobe_o       (),
      .stage_word_i         (stage_word),
      .snap_word_i          (snap_word),
      .load_pending_i       (load_pending),
      .snap_epoch_i         (snap_epoch),
      .mask_write_o         (),
      .event_clear_o        (),
      .counter_clear_o      (),
      .event_flags_i        (event_flags),
      .event_mask_i         (event_mask),
      .counters_i           (counters),
      .fast_loss_i          (fast_loss),
      .los_i                (los),
      .seq_state_i          (seq_state),
      .err_mode_i           (err_mode),
      .dpc_en_i             (dpc_en),
      .freq_fine_i          (freq_fine),
      .frame_stale_i        (frame_stale),
      .reinit_pending_i     (reinit_pending),
      .rotate_pending_i     (rotate_pending),
      .active_epoch_i       (active_epoch),
      .agc_gain_i           (agc_gain),
      .pilot_status_i       (pilot_status),
      .freq_word_i          (freq_word),
      .freq_sat_i           (freq_sat),
      .snr_word_i           (snr_word),
      .pdl_word_i           (pdl_word),
      .dgd_word_i           (dgd_word)
  );

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic access;
  logic legal;
  logic shadow_hit;

  assign access = psel && penable;
  assign legal = u_apb_regs.u_apb_checker.aligned && u_apb_regs.u_apb_checker.mapped;
  assign shadow_hit = (paddr >= APB_ADDR_W'('h040)) && (paddr <= APB_ADDR_W'('h07C));

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Accesses that succeed
      shadow_write_c: cover (access && pwrite && shadow_hit && (pstrb != '0)
                             && !u_apb_regs.pslverr_o);
      shadow_read_c: cover (access && !pwrite && shadow_hit && (u_apb_regs.prdata_o != '0));
      command_write_c: cover (u_apb_regs.commit_request_o && (u_apb_regs.counter_clear_o == '0));
      counter_clear_c: cover (u_apb_regs.counter_clear_o != '0);

      // Error responses
      range_error_c: cover (access && pwrite && legal && !u_apb_regs.u_apb_checker.read_only
                            && u_apb_regs.pslverr_o);
      read_only_error_c: cover (access && pwrite && legal && u_apb_regs.u_apb_checker.read_only
                                && u_apb_regs.pslverr_o);
      unaligned_error_c: cover (access && !u_apb_regs.u_apb_checker.aligned
                                && u_apb_regs.pslverr_o);
      unmapped_read_c: cover (access && !pwrite && u_apb_regs.u_apb_checker.aligned
                              && !u_apb_regs.u_apb_checker.mapped && u_apb_regs.pslverr_o);
      commit_c: cover (commit_apply && (u_apb_regs.shadow_q != u_apb_regs.active_q));
    end
  end

endmodule

bind wsc_apb_regs wsc_apb_checker #(.T(T)) u_apb_checker (.*);

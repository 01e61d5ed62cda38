// =============================================================================
// wsc_pilot.sv: frame lock, swap, quadrant and wrong-data pilot unit
// =============================================================================

`include "wsc_assert.svh"

module wsc_pilot
  import wsc_pkg::*;
  import wsc_pilot_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  cfg_t                               cfg_i,
    input  logic                               z_valid_i,
    input  xsym_t         [NUM_POL-1:0][S-1:0] z_sym_i,
    input  xtag_t                              z_tag_i,
    input  logic                               op_applied_i,
    output logic                               zp_valid_o,
    output xsym_t         [NUM_POL-1:0][S-1:0] zp_sym_o,
    output xtag_t                              zp_tag_o,
    output logic          [NUM_POL-1:0][S-1:0] zp_pilot_o,
    output pilot_status_t                      pilot_status_o,
    output pilot_events_t                      pilot_events_o,
    output frame_align_t                       frame_align_o
);

  logic valid;
  logic [FRAME_SYM_W-1:0] index_d, index_q;
  quadrant_t [NUM_POL-1:0][S-1:0] quadrant;

  logic hunt_lock;
  logic hunt_swap;
  logic [FRAME_SYM_W-1:0] hunt_align;
  logic skew_valid;
  logic signed [SKEW_W-1:0] skew;
  logic [EPOCH_W-1:0] skew_epoch;
  logic ev_lock;
  logic ev_unlock;
  logic ev_duplicate;
  logic ev_slip;
  logic ev_wrong;

  logic [NUM_POL-1:0][1:0] correction;
  logic number_valid;
  logic [FRAME_NUM_W-1:0] frame_num;
  logic wrong_data;
  logic phase_ok;

  logic check_valid;
  logic check_clear;
  logic check_start;
  logic check_resolved;
  logic check_pilot;
  xsym_t [NUM_POL-1:0] check_sym;
  quadrant_t [NUM_POL-1:0] check_rot;
  logic [1:0] check_errors;
  logic check_first;
  format_e check_format_first;
  format_e check_format_before;
  format_e check_format_pilot;
  format_e check_format_last;

  // ===========================================================================
  // Received symbol index
  // ===========================================================================

  assign valid   = z_valid_i && !clear_i;
  assign index_d = valid ? index_q + FRAME_SYM_W'(S) : index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (clear_i) begin
      index_q <= '0;
    end else begin
      index_q <= index_d;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < S; k++) begin
        quadrant[p][k] = quadrant_of(z_sym_i[p][k]);
      end
    end
  end

  // ===========================================================================
  // Hunt, pilot step and frame check
  // ===========================================================================

  wsc_pilot_hunt #(
      .S(S)
  ) u_hunt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .cfg_i         (cfg_i),
      .valid_i       (valid),
      .index_i       (index_q),
      .quadrant_i    (quadrant),
      .epoch_i       (z_tag_i.epoch),
      .delay_i       (z_tag_i.delay),
      .op_applied_i  (op_applied_i && !clear_i),
      .lock_o        (hunt_lock),
      .swap_o        (hunt_swap),
      .align_o       (hunt_align),
      .skew_valid_o  (skew_valid),
      .skew_o        (skew),
      .skew_epoch_o  (skew_epoch),
      .ev_lock_o     (ev_lock),
      .ev_unlock_o   (ev_unlock),
      .ev_duplicate_o(ev_duplicate)
  );

  wsc_pilot_step #(
      .S(S)
  ) u_step (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .cfg_i           (cfg_i),
      .valid_i         (valid),
      .sym_i           (z_sym_i),
      .tag_i           (z_tag_i),
      .index_next_i    (index_d),
      .lock_i          (hunt_lock),
      .swap_i          (hunt_swap),
      .align_i         (hunt_align),
      .zp_valid_o      (zp_valid_o),
      .zp_sym_o        (zp_sym_o),
      .zp_tag_o        (zp_tag_o),
      .zp_pilot_o      (zp_pilot_o),
      .frame_align_o   (frame_align_o),
      .ev_slip_o       (ev_slip),
      .quadrant_o      (correction),
      .number_valid_o  (number_valid),
      .frame_num_o     (frame_num),
      .check_valid_o   (check_valid),
      .check_clear_o   (check_clear),
      .check_start_o   (check_start),
      .check_resolved_o(check_resolved),
      .check_pilot_o   (check_pilot),
      .check_sym_o     (check_sym),
      .check_rot_o     (check_rot),
      .check_errors_o  (check_errors),
      .check_first_o        (check_first),
      .check_format_first_o (check_format_first),
      .check_format_before_o(check_format_before),
      .check_format_pilot_o (check_format_pilot),
      .check_format_last_o  (check_format_last)
  );

  wsc_pilot_check u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .cfg_i       (cfg_i),
      .valid_i     (check_valid),
      .restart_i   (check_clear),
      .start_i     (check_start),
      .resolved_i  (check_resolved),
      .pilot_i     (check_pilot),
      .sym_i       (check_sym),
      .rot_i       (check_rot),
      .errors_i    (check_errors),
      .first_i     (check_first),
      .format_first_i (check_format_first),
      .format_before_i(check_format_before),
      .format_pilot_i (check_format_pilot),
      .format_last_i  (check_format_last),
      .wrong_data_o(wrong_data),
      .phase_ok_o  (phase_ok),
      .ev_wrong_o  (ev_wrong)
  );

  // ===========================================================================
  // Status and events
  // ===========================================================================

  always_comb begin
    pilot_status_o.lock         = hunt_lock;
    pilot_status_o.number_valid = number_valid;
    pilot_status_o.swap         = hunt_swap;
    pilot_status_o.quadrant     = correction;
    pilot_status_o.position     = hunt_align[PILOT_POS_W-1:0];
    pilot_status_o.wrong_data   = wrong_data;
    pilot_status_o.phase_ok     = phase_ok;
    pilot_status_o.frame_num    = frame_num;
    pilot_status_o.skew_valid   = skew_valid;
    pilot_status_o.skew         = skew;
    pilot_status_o.skew_epoch   = skew_epoch;

    pilot_events_o.lock         = ev_lock;
    pilot_events_o.unlock       = ev_unlock;
    pilot_events_o.slip         = ev_slip;
    pilot_events_o.wrong        = ev_wrong;
    pilot_events_o.duplicate    = ev_duplicate;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= 1'b1;
    end else begin
      cleared_q <= clear_i;
    end
  end

  `WSC_ASSERT(a_latency, zp_valid_o == ($past(z_valid_i) && !cleared_q), clk_i, rst_ni)
`endif

  `WSC_ASSERT_KNOWN(a_z_valid_known, z_valid_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_outputs_known, {zp_valid_o, zp_tag_o, zp_pilot_o, pilot_status_o,
                                      pilot_events_o, frame_align_o}, clk_i, rst_ni)
  `WSC_ASSERT(a_data_known, zp_valid_o |-> !$isunknown(zp_sym_o), clk_i, rst_ni)
  `WSC_ASSERT(a_index_step, valid |=> index_q == $past(index_q) + FRAME_SYM_W'(S) || $past(clear_i),
              clk_i, rst_ni)
  `WSC_ASSERT(a_index_aligned, index_q % FRAME_SYM_W'(S) == '0, clk_i, rst_ni)

endmodule

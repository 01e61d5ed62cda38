// =============================================================================
// wsc_ingress.sv: ingress with derotation, AGC and loss-of-signal detection
// =============================================================================

`include "wsc_assert.svh"

module wsc_ingress
  import wsc_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    // The whole configuration comes in, and the ingress reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  cfg_commit_i,
    input  logic                                  agc_en_i,
    input  logic signed [PHASE_W-1:0]             freq_word_i,
    input  logic                                  in_valid_i,
    input  sample_t     [NUM_POL-1:0][   2*S-1:0] in_sample_i,
    input  entry_tag_t                            in_entry_i,
    output logic                                  r_valid_o,
    output sample_t     [NUM_POL-1:0][   2*S-1:0] r_sample_o,
    output sample_t     [R_COPIES-1:0][NUM_POL-1:0][2*S-1:0] r_copy_o,
    output blk_tag_t                              r_tag_o,
    output logic                                  rsat_o,
    output logic                                  fast_loss_o,
    output logic                                  los_o,
    output logic                                  ev_fast_loss_o,
    output logic                                  ev_los_set_o,
    output logic                                  ev_los_clear_o,
    output logic        [NUM_POL-1:0][GAIN_W-1:0] agc_gain_o
);

  logic [INGRESS_LAT:1] valid_d, valid_q;
  blk_tag_t [INGRESS_LAT:1] tag_q;
  sample_t [NUM_POL-1:0][2*S-1:0] sample_q;

  logic [NUM_POL-1:0][2*S-1:0][PHASOR_W-2:0] cos_magnitude, neg_sin_magnitude;
  logic [NUM_POL-1:0][2*S-1:0] cos_negative, neg_sin_negative;
  logic [NUM_POL-1:0][GAIN_W-1:0] gain;
  logic sat_next;
  logic rsat_d, rsat_q;
  logic fast_loss;

  // ===========================================================================
  // Input register, valid and tag pipeline
  // ===========================================================================

  always_comb begin
    valid_d = {valid_q[INGRESS_LAT-1:1], in_valid_i};
    if (clear_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
      rsat_q  <= 1'b0;
    end else begin
      valid_q <= valid_d;
      tag_q   <= {tag_q[INGRESS_LAT-1:1],
                  entry_tag(in_entry_i, in_valid_i && !clear_i, cfg_i.format)};
      rsat_q  <= rsat_d;
    end
  end

  always_ff @(posedge clk_i) begin
    sample_q <= in_sample_i;
  end

  // ===========================================================================
  // Oscillator, gain and derotation
  // ===========================================================================

  wsc_ingress_osc #(
      .S(S)
  ) u_osc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .valid_i            (valid_q[1]),
      .freq_word_i        (freq_word_i),
      .cos_magnitude_o    (cos_magnitude),
      .cos_negative_o     (cos_negative),
      .neg_sin_magnitude_o(neg_sin_magnitude),
      .neg_sin_negative_o (neg_sin_negative)
  );

  wsc_ingress_derot #(
      .S(S)
  ) u_derot (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sample_i           (sample_q),
      .gain_i             (gain),
      .cos_magnitude_i    (cos_magnitude),
      .cos_negative_i     (cos_negative),
      .neg_sin_magnitude_i(neg_sin_magnitude),
      .neg_sin_negative_i (neg_sin_negative),
      .r_sample_o         (r_sample_o),
      .r_copy_o           (r_copy_o),
      .sat_next_o         (sat_next)
  );

  // RSAT of the block that enters the output register, so that the port
  // comes straight from a register
  assign rsat_d = valid_d[INGRESS_LAT] && sat_next;

  assign r_valid_o = valid_q[INGRESS_LAT];
  assign r_tag_o   = tag_q[INGRESS_LAT];
  assign rsat_o    = rsat_q;

  // ===========================================================================
  // AGC
  // ===========================================================================

  wsc_agc #(
      .S(S)
  ) u_agc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .window_i     (cfg_i.agc_window),
      .shift_i      (cfg_i.agc_shift),
      .target_i     (cfg_i.agc_target),
      .cfg_commit_i (cfg_commit_i),
      .agc_en_i     (agc_en_i),
      .fast_loss_i  (fast_loss),
      .entry_valid_i(valid_q[1]),
      .r_sample_i   (r_sample_o),
      .gain_o       (gain)
  );

  assign agc_gain_o = gain;

  // ===========================================================================
  // Loss of signal
  // ===========================================================================

  wsc_los_detect #(
      .S(S)
  ) u_los_detect (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .thresh_i      (cfg_i.los_thresh),
      .fast_two_i    (cfg_i.fast_two),
      .gap_limit_i   (cfg_i.gap_limit),
      .debounce_i    (cfg_i.los_debounce),
      .resume_i      (cfg_i.resume_blocks),
      .valid_i       (valid_q[1]),
      .sample_i      (sample_q),
      .fast_loss_o   (fast_loss),
      .los_o         (los_o),
      .ev_fast_loss_o(ev_fast_loss_o),
      .ev_los_set_o  (ev_los_set_o),
      .ev_los_clear_o(ev_los_clear_o)
  );

  assign fast_loss_o = fast_loss;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_r_valid_known, r_valid_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_rsat_known, rsat_o, clk_i, rst_ni)
  `WSC_ASSERT(a_in_sample_known, in_valid_i |-> !$isunknown(in_sample_i), clk_i, rst_ni)
  `WSC_ASSERT(a_r_sample_known, r_valid_o |-> !$isunknown({r_sample_o, r_tag_o}), clk_i, rst_ni)
  `WSC_ASSERT(a_rsat_with_block, rsat_o |-> r_valid_o, clk_i, rst_ni)
  `WSC_ASSERT(a_no_block_in_clear, clear_i |=> !valid_q[1], clk_i, rst_ni)
  `WSC_ASSERT(a_los_flags, los_o |-> fast_loss_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Clocks since reset or soft reset and the port valid, to check the
  // latency from the port
  logic [INGRESS_LAT-1:0] cleared_q;
  logic [INGRESS_LAT-1:0] in_valid_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q       <= '1;
      in_valid_past_q <= '0;
    end else begin
      cleared_q       <= {cleared_q[INGRESS_LAT-2:0], clear_i};
      in_valid_past_q <= {in_valid_past_q[INGRESS_LAT-2:0], in_valid_i};
    end
  end

  `WSC_ASSERT(a_latency, r_valid_o == (in_valid_past_q[INGRESS_LAT-1] && cleared_q == '0), clk_i,
              rst_ni)

  // Saturation of the block in the output register, valid or not
  logic sat_held_q;

  always_ff @(posedge clk_i) begin
    sat_held_q <= sat_next;
  end

  `WSC_ASSERT(a_rsat_ahead, rsat_o == (r_valid_o && sat_held_q), clk_i, rst_ni)
`endif

  `WSC_ASSERT_STATIC(g_symbols_power_of_two, S >= 4 && (S & (S - 1)) == 0)

endmodule

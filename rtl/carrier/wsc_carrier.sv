// =============================================================================
// wsc_carrier.sv: common carrier recovery by blind phase search
// =============================================================================

`include "wsc_assert.svh"

module wsc_carrier
  import wsc_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            clear_i,
    // Only the window half-width of the configuration is used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                                            cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                            x_valid_i,
    input  xsym_t [        NUM_POL-1:0][      S-1:0]                        x_sym_i,
    input  xtag_t                                                           x_tag_i,
    input  logic  [   NUM_SELECTED-1:0][        3:0]                        sel_slot_i,
    output logic                                                            z_valid_o,
    output xsym_t [        NUM_POL-1:0][      S-1:0]                        z_sym_o,
    output xtag_t                                                           z_tag_o,
    output logic                                                            zsat_o,
    output logic  [CARRIER_PHASE_W-1:0]                                     phase_o,
    output logic                                                            short_valid_o,
    output logic  [    BPS_PHASE_W-1:0]                                     short_phase_o,
    output logic  [     BPS_PHASES-1:0][NUM_POL-1:0][NUM_SELECTED-1:0][5:0] short_dec_o
);

  localparam int unsigned GROUPS = S / BPS_GROUP;
  localparam int unsigned LOOKAHEAD = lookahead_blocks(S);
  localparam int unsigned LATENCY = carrier_lat(S);
  localparam int unsigned SEL_W = $clog2(S);

  localparam int unsigned GROUP_W = BPS_DIST_W + $clog2(2 * NUM_POL * BPS_GROUP);
  localparam int unsigned BLOCK_W = GROUP_W + $clog2(GROUPS);
  localparam int unsigned WINDOW_W = GROUP_W + $clog2(2 * BPS_HALF_MAX + 1);

  // Clock at which each step is held, counted from the butterfly output
  localparam int unsigned CLK_PRODUCT = 1;
  localparam int unsigned CLK_ROTATED = 2;
  localparam int unsigned CLK_DISTANCE = 3;
  localparam int unsigned CLK_GROUP = 4;
  localparam int unsigned CLK_BLOCK = 5;
  localparam int unsigned CLK_SHORT = 6;
  localparam int unsigned CLK_WINDOW_IN = CLK_GROUP + LOOKAHEAD;
  localparam int unsigned CLK_WINDOW = CLK_WINDOW_IN + 2;
  localparam int unsigned CLK_ESTIMATE = CLK_WINDOW + 2;
  localparam int unsigned CLK_PHASE = CLK_ESTIMATE + 1;
  localparam int unsigned CLK_ROTATE_IN = CLK_PHASE + 1;
  localparam int unsigned CLK_OUTPUT = CLK_ROTATE_IN + 2;

  logic [LATENCY:0] valid;
  logic [LATENCY:1] valid_q;
  xtag_t [LATENCY:1] tag_q;
  logic [BPS_HALF_W-1:0] half_q[CLK_WINDOW_IN-1];
  logic [SEL_W-1:0] sel_q[CLK_ROTATED][NUM_SELECTED];
  format_e short_format_q[NUM_SELECTED];
  format_e format_q[S];
  xsym_t [NUM_POL-1:0][S-1:0] x_q[CLK_ROTATE_IN];
  logic z_sat_next;
  logic zsat_d, zsat_q;

  logic signed [BPS_Q_W:0] y_re[S][NUM_POL][BPS_PHASES];
  logic signed [BPS_Q_W:0] y_im[S][NUM_POL][BPS_PHASES];
  logic [BPS_DIST_W-1:0] dist_re[S][NUM_POL][BPS_PHASES];
  logic [BPS_DIST_W-1:0] dist_im[S][NUM_POL][BPS_PHASES];
  logic [GROUP_W-1:0] group_sum[GROUPS][BPS_PHASES];
  logic [BLOCK_W-1:0] block_sum[BPS_PHASES];
  logic [WINDOW_W-1:0] window_sum[GROUPS][BPS_PHASES];
  logic [BPS_PHASE_W-1:0] estimate[GROUPS];
  logic [CARRIER_PHASE_W-1:0] group_phase[GROUPS];
  logic [CARRIER_PHASE_W-1:0] phase_q[CLK_OUTPUT-CLK_PHASE];

  // ===========================================================================
  // Valid, tag and configuration pipeline
  // ===========================================================================

  assign valid[0] = x_valid_i & ~clear_i;
  assign valid[LATENCY:1] = valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      zsat_q  <= 1'b0;
    end else if (clear_i) begin
      valid_q <= '0;
      zsat_q  <= 1'b0;
    end else begin
      valid_q <= valid[LATENCY-1:0];
      zsat_q  <= zsat_d;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[LATENCY-1:1], x_tag_i};
    half_q[0] <= cfg_i.bps_half;
    for (int c = 1; c < CLK_WINDOW_IN - 1; c++) begin
      half_q[c] <= half_q[c-1];
    end
    for (int n = 0; n < NUM_SELECTED; n++) begin
      sel_q[0][n] <= sel_slot_i[n][SEL_W-1:0];
      for (int c = 1; c < CLK_ROTATED; c++) begin
        sel_q[c][n] <= sel_q[c-1][n];
      end
      short_format_q[n] <= symbol_format(tag_q[CLK_ROTATED].tag, 32'(sel_q[CLK_ROTATED-1][n]));
    end
    for (int s = 0; s < S; s++) begin
      format_q[s] <= symbol_format(tag_q[CLK_PRODUCT].tag, s);
    end
  end

  // ===========================================================================
  // Data delay
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    x_q[0] <= x_sym_i;
    for (int c = 1; c < CLK_ROTATE_IN; c++) begin
      x_q[c] <= x_q[c-1];
    end
  end

  // ===========================================================================
  // Test-phase rotations and distances
  // ===========================================================================

  for (genvar s = 0; s < S; s++) begin : g_symbol
    for (genvar p = 0; p < NUM_POL; p++) begin : g_pol
      wsc_bps_rotate u_rotate (
          .clk_i (clk_i),
          .x_i   (x_sym_i[p][s]),
          .y_re_o(y_re[s][p]),
          .y_im_o(y_im[s][p])
      );
    end

    wsc_bps_distance u_distance (
        .clk_i    (clk_i),
        .format_i (format_q[s]),
        .y_re_i   (y_re[s]),
        .y_im_i   (y_im[s]),
        .dist_re_o(dist_re[s]),
        .dist_im_o(dist_im[s])
    );
  end

  wsc_bps_group_sum #(
      .S      (S),
      .GROUP_W(GROUP_W),
      .BLOCK_W(BLOCK_W)
  ) u_group_sum (
      .clk_i    (clk_i),
      .dist_re_i(dist_re),
      .dist_im_i(dist_im),
      .group_o  (group_sum),
      .block_o  (block_sum)
  );

  // ===========================================================================
  // Short estimate
  // ===========================================================================

  wsc_bps_short #(
      .S      (S),
      .BLOCK_W(BLOCK_W)
  ) u_short (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .y_re_i  (y_re),
      .y_im_i  (y_im),
      .sel_i   (sel_q[CLK_ROTATED-1]),
      .format_i(short_format_q),
      .block_i (block_sum),
      .phase_o (short_phase_o),
      .dec_o   (short_dec_o)
  );

  assign short_valid_o = valid[CLK_SHORT];

  // ===========================================================================
  // Long estimate
  // ===========================================================================

  wsc_bps_window #(
      .S       (S),
      .GROUP_W (GROUP_W),
      .WINDOW_W(WINDOW_W)
  ) u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .block_valid_i(valid[CLK_WINDOW_IN:CLK_GROUP-1]),
      .half_i       (half_q[CLK_WINDOW_IN-2]),
      .group_i      (group_sum),
      .window_o     (window_sum)
  );

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    wsc_bps_argmin #(
        .VALUE_W(WINDOW_W)
    ) u_argmin (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .value_i(window_sum[g]),
        .index_o(estimate[g])
    );
  end

  wsc_bps_unwrap #(
      .GROUPS(GROUPS)
  ) u_unwrap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(valid[CLK_ESTIMATE]),
      .index_i(estimate),
      .phase_o(group_phase)
  );

  // ===========================================================================
  // Data rotation
  // ===========================================================================

  wsc_carrier_rotate #(
      .S(S)
  ) u_rotate (
      .clk_i     (clk_i),
      .phase_i   (group_phase),
      .x_i       (x_q[CLK_ROTATE_IN-1]),
      .z_o       (z_sym_o),
      .sat_next_o(z_sat_next)
  );

  // ZSAT of the block that enters the output register, so that the port
  // comes straight from a register
  assign zsat_d = valid[LATENCY-1] && z_sat_next;

  always_ff @(posedge clk_i) begin
    phase_q[0] <= group_phase[GROUPS-1];
    for (int c = 1; c < CLK_OUTPUT - CLK_PHASE; c++) begin
      phase_q[c] <= phase_q[c-1];
    end
  end

  assign z_valid_o = valid[LATENCY];
  assign z_tag_o   = tag_q[LATENCY];
  assign zsat_o    = zsat_q;
  assign phase_o   = phase_q[CLK_OUTPUT-CLK_PHASE-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_whole_groups, S % BPS_GROUP == 0)
  `WSC_ASSERT_STATIC(s_slot_width, S <= 16)
  `WSC_ASSERT_STATIC(s_latency, CLK_OUTPUT == LATENCY)
  `WSC_ASSERT_STATIC(s_short_clock, CLK_BLOCK + 1 == CLK_SHORT && CLK_DISTANCE + 1 == CLK_GROUP)
  `WSC_ASSERT_STATIC(s_dec_width, 2 * wsc_carrier_tables_pkg::BPS_LEVEL_W == 6)

  `WSC_ASSERT_KNOWN(a_x_valid_known, x_valid_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_clear_known, clear_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_z_valid_known, z_valid_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_short_valid_known, short_valid_o, clk_i, rst_ni)

  `WSC_ASSERT(a_format_legal,
              !x_valid_i || x_tag_i.tag.format inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}, clk_i,
              rst_ni)
  // The symbol formats are registered from CLK_PRODUCT and CLK_ROTATED
  `WSC_ASSERT_STATIC(s_format_clock,
                     CLK_ROTATED == CLK_PRODUCT + 1 && CLK_DISTANCE == CLK_ROTATED + 1)
  `WSC_ASSERT(a_format_prev_legal,
              !x_valid_i || x_tag_i.tag.format_prev inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}, clk_i,
              rst_ni)
  `WSC_ASSERT(a_format_lane_legal, !x_valid_i || 32'(x_tag_i.tag.format_lane) < S, clk_i, rst_ni)
  `WSC_ASSERT(a_half_legal, !x_valid_i || cfg_i.bps_half <= BPS_HALF_W'(BPS_HALF_MAX), clk_i,
              rst_ni)
  for (genvar n = 0; n < NUM_SELECTED; n++) begin : g_slot_check
    `WSC_ASSERT(a_slot_legal, !x_valid_i || 32'(sel_slot_i[n]) < S, clk_i, rst_ni)
  end

  `WSC_ASSERT_KNOWN(a_z_known, z_valid_o ? {z_sym_o, z_tag_o, phase_o} : '0, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_short_known, short_valid_o ? {short_phase_o, short_dec_o} : '0, clk_i, rst_ni)

  for (genvar p = 0; p < NUM_POL; p++) begin : g_z_check
    for (genvar s = 0; s < S; s++) begin : g_symbol_check
      `WSC_ASSERT(a_z_in_range,
                  !z_valid_o || (z_sym_o[p][s].re != -(2 ** (Z_W - 1)) &&
                                              z_sym_o[p][s].im != -(2 ** (Z_W - 1))),
                  clk_i, rst_ni)
    end
  end

`ifndef SYNTHESIS
  // Input valid of the last clocks, and clocks since reset or soft reset
  logic [LATENCY:1] x_valid_past;
  int unsigned clean_clocks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_past <= '0;
      clean_clocks <= 0;
    end else begin
      x_valid_past <= {x_valid_past[LATENCY-1:1], x_valid_i};
      if (clear_i) begin
        clean_clocks <= 0;
      end else if (clean_clocks <= LATENCY) begin
        clean_clocks <= clean_clocks + 1;
      end
    end
  end

  `WSC_ASSERT(a_z_from_block, !z_valid_o || x_valid_past[LATENCY], clk_i, rst_ni)

  // Saturation of the block in the output register, valid or not
  logic z_sat_held_q;

  always_ff @(posedge clk_i) begin
    z_sat_held_q <= z_sat_next;
  end

  `WSC_ASSERT(a_zsat_ahead, zsat_o == (z_valid_o && z_sat_held_q), clk_i, rst_ni)
  `WSC_ASSERT(a_short_from_block, !short_valid_o || x_valid_past[CLK_SHORT], clk_i, rst_ni)
  `WSC_ASSERT(a_latency, clean_clocks < LATENCY || z_valid_o == x_valid_past[LATENCY], clk_i,
              rst_ni)
  `WSC_ASSERT(a_short_latency,
              clean_clocks < CLK_SHORT || short_valid_o == x_valid_past[CLK_SHORT], clk_i, rst_ni)
`endif

endmodule

// =============================================================================
// wsc_dd_error.sv: MDDA error of the selected symbols
// =============================================================================

`include "wsc_assert.svh"

module wsc_dd_error
  import wsc_pkg::*;
  import wsc_track_tables_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                                                              clear_i,
    // Clock 0: butterfly output and the slots of the block
    input  logic                                                              x_valid_i,
    input  xsym_t [     NUM_POL-1:0][           S-1:0]                        x_sym_i,
    // Only the formats and the epoch of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  xtag_t                                                             x_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [NUM_SELECTED-1:0][             3:0]                        sel_slot_i,
    // Clock 6: short estimate and level indices at every test phase
    input  logic                                                              short_valid_i,
    input  logic  [ BPS_PHASE_W-1:0]                                          short_phase_i,
    input  logic  [  BPS_PHASES-1:0][     NUM_POL-1:0][NUM_SELECTED-1:0][5:0] short_dec_i,
    // Clock 9: errors
    output logic                                                              dd_valid_o,
    output err_t  [     NUM_POL-1:0][NUM_SELECTED-1:0]                        dd_err_o,
    output logic  [     EPOCH_W-1:0]                                          dd_epoch_o
);

  localparam int unsigned SLOT_W = $clog2(S);
  localparam int unsigned DD_LAT = 9;
  localparam int unsigned CLK_SHORT = 6;
  localparam int unsigned CLK_ROW = 7;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned LEVELS_MAX = 1 << LEVEL_W;
  localparam int unsigned POINT_W = DD_TABLE_W + 1;
  localparam int unsigned DIFF_W = X_W + 1;
  localparam int unsigned GROUP_W = 2;
  localparam int unsigned PHASE_GROUPS = BPS_PHASES >> GROUP_W;

  localparam logic signed [DIFF_W-1:0] ERR_MAX = DIFF_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] ERR_MIN = -ERR_MAX;
  localparam logic [ERR_W-1:0] ERR_WRAP = {1'b1, (ERR_W - 1)'(0)};

  typedef xsym_t [NUM_POL-1:0][NUM_SELECTED-1:0] pick_t;
  typedef logic [NUM_POL-1:0][NUM_SELECTED-1:0][LEVEL_W-1:0] index_t;
  typedef logic signed [DD_TABLE_W-1:0] entry_t;
  typedef logic [NUM_POL-1:0][NUM_SELECTED-1:0][2*LEVEL_W-1:0] decisions_t;

  // Stage n is held at clock n after the butterfly output clock
  logic    [ DD_LAT:1]              valid_q;
  logic    [ DD_LAT:1][EPOCH_W-1:0] epoch_q;
  format_e [CLK_ROW:1]              format_q;
  format_e [CLK_ROW:1]              format_prev_q;
  logic    [CLK_ROW:1][NUM_SELECTED-1:0] prev_q;
  logic    [NUM_SELECTED-1:0]       prev;

  pick_t                            pick;
  pick_t                            pick_q   [DD_LAT-1];

  // Level indices of each group of four phases, at the lower phase bits
  decisions_t [PHASE_GROUPS-1:0] group_dec_q;

  // Group of the short estimate, one-hot, copied for every index read
  (* keep *) logic [NUM_POL-1:0][NUM_SELECTED-1:0][1:0][PHASE_GROUPS-1:0] group_hot_q;

  index_t index_re, index_im;
  // Rows of the block's format (0) and of the previous format (1), then the
  // row of each selected symbol
  entry_t row_cos[2][LEVELS_MAX];
  entry_t row_sin[2][LEVELS_MAX];
  entry_t row_cos_q[NUM_SELECTED][LEVELS_MAX];
  entry_t row_sin_q[NUM_SELECTED][LEVELS_MAX];

  logic signed [POINT_W-1:0] point_re_d[NUM_POL][NUM_SELECTED];
  logic signed [POINT_W-1:0] point_im_d[NUM_POL][NUM_SELECTED];
  logic signed [POINT_W-1:0] point_re_q[NUM_POL][NUM_SELECTED];
  logic signed [POINT_W-1:0] point_im_q[NUM_POL][NUM_SELECTED];

  err_t [NUM_POL-1:0][NUM_SELECTED-1:0] err_d, err_q;

  // ===========================================================================
  // Valid, epoch and format pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= clear_i ? '0 : {valid_q[DD_LAT-1:1], x_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    epoch_q  <= {epoch_q[DD_LAT-1:1], x_tag_i.epoch};
    format_q <= {format_q[CLK_ROW-1:1], x_tag_i.tag.format};
    format_prev_q <= {format_prev_q[CLK_ROW-1:1], x_tag_i.tag.format_prev};
    prev_q <= {prev_q[CLK_ROW-1:1], prev};
  end

  // Selected symbols still in the previous format
  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      prev[i] = sel_slot_i[i][SLOT_W-1:0] < SLOT_W'(x_tag_i.tag.format_lane);
    end
  end

  // ===========================================================================
  // Clock 0: selected symbols, delayed to the subtraction
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        pick[p][i] = x_sym_i[p][sel_slot_i[i][SLOT_W-1:0]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pick_q[0] <= pick;
    for (int c = 1; c < DD_LAT - 1; c++) begin
      pick_q[c] <= pick_q[c-1];
    end
  end

  // ===========================================================================
  // Clocks 6 and 7: level indices at the short estimate, table rows
  // ===========================================================================

  function automatic logic signed [DD_TABLE_W-1:0] table_cos(format_e format, int unsigned n,
                                                             logic [BPS_PHASE_W-1:0] phase);
    unique case (format)
      FMT_QPSK:  return n < 2 ? DD_COS_QPSK[n*BPS_PHASES+32'(phase)] : '0;
      FMT_QAM64: return DD_COS_QAM64[n*BPS_PHASES+32'(phase)];
      default:   return n < 4 ? DD_COS_QAM16[n*BPS_PHASES+32'(phase)] : '0;
    endcase
  endfunction

  function automatic logic signed [DD_TABLE_W-1:0] table_sin(format_e format, int unsigned n,
                                                             logic [BPS_PHASE_W-1:0] phase);
    unique case (format)
      FMT_QPSK:  return n < 2 ? DD_SIN_QPSK[n*BPS_PHASES+32'(phase)] : '0;
      FMT_QAM64: return DD_SIN_QAM64[n*BPS_PHASES+32'(phase)];
      default:   return n < 4 ? DD_SIN_QAM16[n*BPS_PHASES+32'(phase)] : '0;
    endcase
  endfunction

  // The phase port is late in clock 6, so the index read is split: its two
  // lower bits pick one index in every group of four phases, and the group
  // is picked in clock 7 by the upper bits, decoded into one-hot copies.
  always_ff @(posedge clk_i) begin
    for (int g = 0; g < PHASE_GROUPS; g++) begin
      group_dec_q[g] <= short_dec_i[(g<<GROUP_W)+32'(short_phase_i[GROUP_W-1:0])];
    end
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int i = 0; i < NUM_SELECTED; i++) begin
          group_hot_q[p][i][c] <= PHASE_GROUPS'(1) << short_phase_i[BPS_PHASE_W-1:GROUP_W];
        end
      end
    end
  end

  // The table rows are read at the phase port in clock 6, which leaves
  // time for the read, so that clock 7 holds only the index select and one
  // addition.
  always_comb begin
    for (int n = 0; n < LEVELS_MAX; n++) begin
      row_cos[0][n] = table_cos(format_q[CLK_SHORT], n, short_phase_i);
      row_sin[0][n] = table_sin(format_q[CLK_SHORT], n, short_phase_i);
      row_cos[1][n] = table_cos(format_prev_q[CLK_SHORT], n, short_phase_i);
      row_sin[1][n] = table_sin(format_prev_q[CLK_SHORT], n, short_phase_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      row_cos_q[i] <= row_cos[prev_q[CLK_SHORT][i]];
      row_sin_q[i] <= row_sin[prev_q[CLK_SHORT][i]];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        index_re[p][i] = '0;
        index_im[p][i] = '0;
        for (int g = 0; g < PHASE_GROUPS; g++) begin
          index_re[p][i] |= group_hot_q[p][i][0][g] ? group_dec_q[g][p][i][LEVEL_W-1:0] : '0;
          index_im[p][i] |= group_hot_q[p][i][1][g] ?
              group_dec_q[g][p][i][2*LEVEL_W-1:LEVEL_W] : '0;
        end
      end
    end
  end

  // ===========================================================================
  // Clock 7: decision times the short-estimate phasor
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        point_re_d[p][i] = POINT_W'(row_cos_q[i][index_re[p][i]]) -
            POINT_W'(row_sin_q[i][index_im[p][i]]);
        point_im_d[p][i] = POINT_W'(row_sin_q[i][index_re[p][i]]) +
            POINT_W'(row_cos_q[i][index_im[p][i]]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    point_re_q <= point_re_d;
    point_im_q <= point_im_d;
  end

  // ===========================================================================
  // Clock 8: error and saturation
  // ===========================================================================

  function automatic logic signed [ERR_W-1:0] saturate(logic signed [DIFF_W-1:0] value);
    if (value > ERR_MAX) begin
      return ERR_MAX[ERR_W-1:0];
    end
    if (value < ERR_MIN) begin
      return ERR_MIN[ERR_W-1:0];
    end
    return value[ERR_W-1:0];
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        err_d[p][i].re = saturate(DIFF_W'(point_re_q[p][i]) - DIFF_W'(pick_q[DD_LAT-2][p][i].re));
        err_d[p][i].im = saturate(DIFF_W'(point_im_q[p][i]) - DIFF_W'(pick_q[DD_LAT-2][p][i].im));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= err_d;
  end

  assign dd_valid_o = valid_q[DD_LAT];
  assign dd_err_o   = err_q;
  assign dd_epoch_o = epoch_q[DD_LAT];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_symbols, S >= NUM_SELECTED && S <= 16 && (1 << SLOT_W) == S)
  `WSC_ASSERT_STATIC(s_phases, (1 << BPS_PHASE_W) == BPS_PHASES)
  `WSC_ASSERT_STATIC(s_point_fits, POINT_W < DIFF_W)
  `WSC_ASSERT_STATIC(s_groups, PHASE_GROUPS << GROUP_W == BPS_PHASES)

  `WSC_COVER(
      c_err_saturated,
      dd_valid_o && (dd_err_o[0][0].re == ERR_MAX[ERR_W-1:0] || dd_err_o[0][0].re == ERR_MIN[ERR_W-1:0]),
      clk_i, rst_ni)

  `WSC_ASSERT_KNOWN(a_dd_valid_known, dd_valid_o, clk_i, rst_ni)
  `WSC_ASSERT(a_short_aligned, short_valid_i == valid_q[CLK_SHORT], clk_i, rst_ni)
  `WSC_ASSERT(a_short_known, short_valid_i |-> !$isunknown({short_phase_i, short_dec_i}), clk_i,
              rst_ni)
  `WSC_ASSERT(a_dd_known, dd_valid_o |-> !$isunknown({dd_err_o, dd_epoch_o}), clk_i, rst_ni)
  `WSC_ASSERT(a_format_legal,
              x_valid_i |-> (x_tag_i.tag.format inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}), clk_i,
              rst_ni)
  `WSC_ASSERT(a_format_prev_legal,
              x_valid_i |-> (x_tag_i.tag.format_prev inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}),
              clk_i, rst_ni)

`ifndef SYNTHESIS
  logic [DD_LAT:1] clear_seen_q;
  logic [DD_LAT:1] x_valid_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_seen_q   <= '1;
      x_valid_seen_q <= '0;
    end else begin
      clear_seen_q   <= {clear_seen_q[DD_LAT-1:1], clear_i};
      x_valid_seen_q <= {x_valid_seen_q[DD_LAT-1:1], x_valid_i};
    end
  end

  `WSC_ASSERT(a_dd_latency, (clear_seen_q == '0) |-> (dd_valid_o == x_valid_seen_q[DD_LAT]), clk_i,
              rst_ni)
  `WSC_ASSERT(a_dd_origin, dd_valid_o |-> x_valid_seen_q[DD_LAT], clk_i, rst_ni)

  // The carrier recovery gives only level indices of the symbol's format
  format_e [NUM_SELECTED-1:0] row_format;

  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      row_format[i] = prev_q[CLK_ROW][i] ? format_prev_q[CLK_ROW] : format_q[CLK_ROW];
    end
  end

  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol_check
    for (genvar i = 0; i < NUM_SELECTED; i++) begin : g_sel_check
      `WSC_ASSERT(a_index_legal,
                  valid_q[CLK_ROW] |-> (row_format[i] == FMT_QAM64 ||
                  (row_format[i] == FMT_QAM16 && index_re[p][i] < 4 && index_im[p][i] < 4) ||
                  (index_re[p][i] < 2 && index_im[p][i] < 2)),
                  clk_i, rst_ni)
      `WSC_ASSERT(a_err_no_wrap,
                  dd_valid_o |-> (dd_err_o[p][i].re != ERR_WRAP && dd_err_o[p][i].im != ERR_WRAP),
                  clk_i, rst_ni)
    end
  end
`endif

endmodule

// =============================================================================
// wsc_bps_argmin.sv: pipelined index of the smallest window sum
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_argmin
  import wsc_pkg::*;
#(
    parameter int unsigned VALUE_W = 16
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [    VALUE_W-1:0] value_i[BPS_PHASES],
    output logic [BPS_PHASE_W-1:0] index_o
);

  // Quarters of four sums in the first stage, the eight winners in the second
  localparam int unsigned QUARTER = 4;
  localparam int unsigned QUARTER_W = $clog2(QUARTER);
  localparam int unsigned CUT_N = BPS_PHASES / QUARTER;
  localparam int unsigned CUT_W = $clog2(CUT_N);

  logic [VALUE_W-1:0] quarter_value[CUT_N][QUARTER];
  logic [VALUE_W-1:0] cut_value_d[CUT_N], cut_value_q[CUT_N];
  logic [QUARTER_W-1:0] cut_index_d[CUT_N], cut_index_q[CUT_N];
  logic [VALUE_W-1:0] best_value;
  logic [  CUT_W-1:0] best_cut;
  logic [BPS_PHASE_W-1:0] index_d, index_q;

  // ===========================================================================
  // Smallest of each quarter
  // ===========================================================================

  // Both stages compare all pairs at once, and the lower index wins a tie, so
  // the result is the lowest index of the smallest sum
  for (genvar k = 0; k < CUT_N; k++) begin : g_quarter
    for (genvar j = 0; j < QUARTER; j++) begin : g_value
      assign quarter_value[k][j] = value_i[QUARTER*k+j];
    end

    wsc_bps_select #(
        .N      (QUARTER),
        .VALUE_W(VALUE_W)
    ) u_select (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .value_i(quarter_value[k]),
        .min_o  (cut_value_d[k]),
        .index_o(cut_index_d[k])
    );
  end

  always_ff @(posedge clk_i) begin
    cut_value_q <= cut_value_d;
    cut_index_q <= cut_index_d;
  end

  // ===========================================================================
  // Smallest of the quarter winners
  // ===========================================================================

  wsc_bps_select #(
      .N      (CUT_N),
      .VALUE_W(VALUE_W)
  ) u_select (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(cut_value_q),
      .min_o  (best_value),
      .index_o(best_cut)
  );

  assign index_d = {best_cut, cut_index_q[best_cut]};

  always_ff @(posedge clk_i) begin
    index_q <= index_d;
  end

  assign index_o = index_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_phases_split, CUT_N * QUARTER == BPS_PHASES)
  `WSC_ASSERT_STATIC(s_index_width, CUT_W + QUARTER_W == BPS_PHASE_W)

  // The winner of the second stage is at or below every candidate of the cut
  for (genvar k = 0; k < CUT_N; k++) begin : g_check
    `WSC_ASSERT(a_winner_smallest, $isunknown(cut_value_q[k]) || best_value <= cut_value_q[k],
                clk_i, rst_ni)
  end

endmodule

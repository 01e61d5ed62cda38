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

  // Five levels of pairwise comparison, registered after the third
  localparam int unsigned LEVELS = BPS_PHASE_W;
  localparam int unsigned CUT = 3;
  localparam int unsigned CUT_N = BPS_PHASES >> CUT;

  logic [VALUE_W-1:0] cut_value_d[CUT_N], cut_value_q[CUT_N];
  logic [BPS_PHASE_W-1:0] cut_index_d[CUT_N], cut_index_q[CUT_N];
  logic [VALUE_W-1:0] best_value;
  logic [BPS_PHASE_W-1:0] index_d, index_q;

  // ===========================================================================
  // Comparison tree
  // ===========================================================================

  // Each level halves the candidates in place. The left candidate of a pair
  // always holds the lower indices and wins a tie, so the tree returns the
  // lowest index of the smallest sum.
  always_comb begin
    logic [VALUE_W-1:0] value[BPS_PHASES];
    logic [BPS_PHASE_W-1:0] index[BPS_PHASES];
    for (int k = 0; k < BPS_PHASES; k++) begin
      value[k] = value_i[k];
      index[k] = BPS_PHASE_W'(k);
    end
    for (int l = 0; l < CUT; l++) begin
      for (int k = 0; k < (BPS_PHASES >> (l + 1)); k++) begin
        if (value[2*k] <= value[2*k+1]) begin
          value[k] = value[2*k];
          index[k] = index[2*k];
        end else begin
          value[k] = value[2*k+1];
          index[k] = index[2*k+1];
        end
      end
    end
    for (int k = 0; k < CUT_N; k++) begin
      cut_value_d[k] = value[k];
      cut_index_d[k] = index[k];
    end
  end

  always_ff @(posedge clk_i) begin
    cut_value_q <= cut_value_d;
    cut_index_q <= cut_index_d;
  end

  always_comb begin
    logic [VALUE_W-1:0] value[CUT_N];
    logic [BPS_PHASE_W-1:0] index[CUT_N];
    value = cut_value_q;
    index = cut_index_q;
    for (int l = CUT; l < LEVELS; l++) begin
      for (int k = 0; k < (BPS_PHASES >> (l + 1)); k++) begin
        if (value[2*k] <= value[2*k+1]) begin
          value[k] = value[2*k];
          index[k] = index[2*k];
        end else begin
          value[k] = value[2*k+1];
          index[k] = index[2*k+1];
        end
      end
    end
    best_value = value[0];
    index_d    = index[0];
  end

  always_ff @(posedge clk_i) begin
    index_q <= index_d;
  end

  assign index_o = index_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_phases_pow2, (1 << BPS_PHASE_W) == BPS_PHASES && CUT < LEVELS)

  // The winner of the second stage is at or below every candidate of the cut
  for (genvar k = 0; k < CUT_N; k++) begin : g_check
    `WSC_ASSERT(a_winner_smallest,
                $isunknown(cut_value_q[k]) || best_value <= cut_value_q[k], clk_i, rst_ni)
  end

endmodule

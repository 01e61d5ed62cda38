// =============================================================================
// wsc_bps_group_sum.sv: group and block sums of the test-phase distances
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_group_sum
  import wsc_pkg::*;
#(
    parameter int unsigned S       = SYMBOLS_PRODUCT,
    parameter int unsigned GROUP_W = BPS_DIST_W + 4,
    parameter int unsigned BLOCK_W = GROUP_W + 2
) (
    input  logic                  clk_i,
    // Component distances of every symbol and polarization
    input  logic [BPS_DIST_W-1:0] dist_re_i[          S][   NUM_POL][BPS_PHASES],
    input  logic [BPS_DIST_W-1:0] dist_im_i[          S][   NUM_POL][BPS_PHASES],
    output logic [   GROUP_W-1:0] group_o  [S/BPS_GROUP][BPS_PHASES],
    output logic [   BLOCK_W-1:0] block_o  [ BPS_PHASES]
);

  localparam int unsigned GROUPS = S / BPS_GROUP;

  logic [GROUP_W-1:0] group_d[GROUPS][BPS_PHASES], group_q[GROUPS][BPS_PHASES];
  logic [BLOCK_W-1:0] block_d[BPS_PHASES], block_q[BPS_PHASES];

  // ===========================================================================
  // Group sums
  // ===========================================================================

  // Both components of both polarizations of the four symbols, sixteen terms
  // in one adder tree
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < BPS_PHASES; i++) begin
        group_d[g][i] = '0;
        for (int k = 0; k < BPS_GROUP; k++) begin
          for (int p = 0; p < NUM_POL; p++) begin
            group_d[g][i] = group_d[g][i] + GROUP_W'(dist_re_i[BPS_GROUP*g+k][p][i]) +
                GROUP_W'(dist_im_i[BPS_GROUP*g+k][p][i]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_d;
  end

  assign group_o = group_q;

  // ===========================================================================
  // Block sums
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < BPS_PHASES; i++) begin
      block_d[i] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        block_d[i] = block_d[i] + BLOCK_W'(group_q[g][i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    block_q <= block_d;
  end

  assign block_o = block_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_whole_groups, S % BPS_GROUP == 0)
  `WSC_ASSERT_STATIC(s_group_width,
                     2 * NUM_POL * BPS_GROUP * ((1 << BPS_DIST_W) - 1) < (1 << GROUP_W))
  `WSC_ASSERT_STATIC(s_block_width, GROUPS * ((1 << GROUP_W) - 1) < (1 << BLOCK_W))

endmodule

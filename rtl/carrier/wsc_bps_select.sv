// =============================================================================
// wsc_bps_select.sv: smallest of N values by all-pairs comparison
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_select #(
    parameter int unsigned N       = 8,
    parameter int unsigned VALUE_W = 16,
    parameter int unsigned INDEX_W = $clog2(N)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [VALUE_W-1:0] value_i[N],
    output logic [VALUE_W-1:0] min_o,
    output logic [INDEX_W-1:0] index_o
);

  localparam int unsigned PAIRS = N * (N - 1) / 2;

  // Pair (i, j) with i < j, in the order of the loops below
  logic [PAIRS-1:0] first_wins;
  logic [N-1:0] winner;

  // ===========================================================================
  // Pairwise comparison
  // ===========================================================================

  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        first_wins[pair] = value_i[i] <= value_i[j];
        pair++;
      end
    end
  end

  // Value i wins when it is below every earlier value and at or below every
  // later one, so exactly one wins and a tie goes to the lowest index.
  always_comb begin
    int unsigned pair;
    winner = '1;
    pair   = 0;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (first_wins[pair]) begin
          winner[j] = 1'b0;
        end else begin
          winner[i] = 1'b0;
        end
        pair++;
      end
    end
  end

  // ===========================================================================
  // One-hot select
  // ===========================================================================

  always_comb begin
    min_o   = '0;
    index_o = '0;
    for (int i = 0; i < N; i++) begin
      if (winner[i]) begin
        min_o   = min_o | value_i[i];
        index_o = index_o | INDEX_W'(i);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_index_width, (1 << INDEX_W) >= N)
  `WSC_ASSERT(a_one_winner, $isunknown(value_i) || $onehot(winner), clk_i, rst_ni)

endmodule

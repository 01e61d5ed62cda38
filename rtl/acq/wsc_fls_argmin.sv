// =============================================================================
// wsc_fls_argmin.sv: pipelined smallest-sum tree of the false-lock search
// =============================================================================

`include "wsc_assert.svh"

module wsc_fls_argmin
  import wsc_dpc_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Levels load while enabled; the result trails the sums by FLS_LEVELS
    input  logic                                 enable_i,
    input  logic [  FLS_GRID-1:0][FLS_SUM_W-1:0] sum_i,
    output logic [FLS_GRID_W-1:0]                best_o,
    output logic [ FLS_SUM_W-1:0]                best_sum_o
);

  localparam int unsigned HALF = FLS_GRID / 2;
  localparam int unsigned SPLIT = FLS_SUM_W / 2;

  // Level l holds FLS_GRID >> l candidates in its lowest entries, so the
  // upper entries of the later levels are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FLS_LEVELS:1][HALF-1:0][ FLS_SUM_W-1:0] sum_q;
  logic [FLS_LEVELS:1][HALF-1:0][FLS_GRID_W-1:0] index_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Comparison levels
  // ===========================================================================

  // a < b from the compares of the upper and the lower halves, which run in
  // parallel
  function automatic logic less(logic [FLS_SUM_W-1:0] a, logic [FLS_SUM_W-1:0] b);
    logic less_high, equal_high, less_low;
    less_high  = a[FLS_SUM_W-1:SPLIT] < b[FLS_SUM_W-1:SPLIT];
    equal_high = a[FLS_SUM_W-1:SPLIT] == b[FLS_SUM_W-1:SPLIT];
    less_low   = a[SPLIT-1:0] < b[SPLIT-1:0];
    return less_high || (equal_high && less_low);
  endfunction

  // The lower index is kept unless the higher one is strictly smaller. The
  // entries above a level's width are held at zero.
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      for (int l = 1; l <= FLS_LEVELS; l++) begin
        for (int n = 0; n < HALF; n++) begin
          logic [FLS_SUM_W-1:0] sum_even, sum_odd;
          logic [FLS_GRID_W-1:0] index_even, index_odd;
          if (l == 1) begin
            sum_even   = sum_i[2*n];
            sum_odd    = sum_i[2*n+1];
            index_even = FLS_GRID_W'(2 * n);
            index_odd  = FLS_GRID_W'(2 * n + 1);
          end else if (2 * n + 1 < HALF) begin
            sum_even   = sum_q[l-1][2*n];
            sum_odd    = sum_q[l-1][2*n+1];
            index_even = index_q[l-1][2*n];
            index_odd  = index_q[l-1][2*n+1];
          end else begin
            sum_even   = '0;
            sum_odd    = '0;
            index_even = '0;
            index_odd  = '0;
          end
          if (n >= (FLS_GRID >> l)) begin
            sum_q[l][n]   <= '0;
            index_q[l][n] <= '0;
          end else if (less(sum_odd, sum_even)) begin
            sum_q[l][n]   <= sum_odd;
            index_q[l][n] <= index_odd;
          end else begin
            sum_q[l][n]   <= sum_even;
            index_q[l][n] <= index_even;
          end
        end
      end
    end
  end

  assign best_o     = index_q[FLS_LEVELS][0];
  assign best_sum_o = sum_q[FLS_LEVELS][0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_levels, FLS_GRID == 1 << FLS_LEVELS)

`ifndef SYNTHESIS
  `WSC_ASSERT_KNOWN(a_enable_known, enable_i, clk_i, rst_ni)
`endif

endmodule

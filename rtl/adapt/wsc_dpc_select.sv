// =============================================================================
// wsc_dpc_select.sv: nearest test phase of one selected pair
// =============================================================================

`include "wsc_assert.svh"

module wsc_dpc_select
  import wsc_pkg::*;
  import wsc_dpc_pkg::*;
  import wsc_dpc_tables_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Held at clock 6
    input  logic                         valid_i,
    input  format_e                      format_i,
    input  logic        [RING_IDX_W-1:0] class_1_i,
    input  logic        [RING_IDX_W-1:0] class_2_i,
    // Angle modulo a quarter turn, held at clock 7
    input  logic        [DPC_DIFF_W-1:0] angle_i,
    // Held at clock 8
    output logic signed [DPC_DIFF_W-1:0] diff_o
);

  dpc_test_set_t set_d, set_q;
  logic valid_q;

  logic signed [DPC_DIFF_W-1:0] value[DPC_TEST_MAX];
  logic [DPC_TEST_MAX-1:0] win;
  logic signed [DPC_DIFF_W-1:0] diff_d, diff_q;

  // ===========================================================================
  // Clock 6: test phases of the ring classes
  // ===========================================================================

  always_comb begin
    set_d = DPC_TEST_SET[format_i][class_1_i][class_2_i];
  end

  always_ff @(posedge clk_i) begin
    set_q <= set_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // ===========================================================================
  // Clock 7: difference to every test phase and the nearest one
  // ===========================================================================

  // Every test phase decides alone against its two neighbours on the circle:
  // a positive difference wins up to half the arc above it, a tie included,
  // and a negative one below half the arc below it. This is the smallest
  // magnitude with the positive difference on a tie, without a compare tree.
  always_comb begin
    diff_d = '0;
    for (int c = 0; c < DPC_TEST_MAX; c++) begin
      logic [DPC_ARC_W-1:0] twice;
      value[c] = DPC_DIFF_W'(angle_i - set_q.phase[c]);
      twice = {value[c], 1'b0};
      if (!value[c][DPC_DIFF_W-1]) begin
        win[c] = set_q.used[c] && (twice <= set_q.upper[c]);
      end else begin
        win[c] = set_q.used[c] && (DPC_ARC_W'(-twice) < set_q.lower[c]);
      end
      diff_d |= win[c] ? value[c] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    diff_q <= diff_d;
  end

  assign diff_o = diff_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= valid_q;
    end
  end

  logic [DPC_TEST_MAX-1:0] win_q;

  always_ff @(posedge clk_i) begin
    win_q <= win;
  end

  `WSC_ASSERT(a_format_legal, valid_i |-> int'(format_i) < DPC_FORMATS, clk_i, rst_ni)
  `WSC_ASSERT(a_one_test_phase, check_q |-> $onehot(win_q), clk_i, rst_ni)
`endif

endmodule

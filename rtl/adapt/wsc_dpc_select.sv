// =============================================================================
// wsc_dpc_select.sv: nearest test phase of one selected pair
// =============================================================================

`include "wsc_assert.svh"

module wsc_dpc_select
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_dpc_pkg::*;
  import wsc_dpc_tables_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Held at clock 5
    input  logic                         valid_i,
    input  format_e                      format_i,
    input  logic        [RING_IDX_W-1:0] class_1_i,
    input  logic        [RING_IDX_W-1:0] class_2_i,
    // Angle modulo a quarter turn, held at clock 7
    input  logic        [DPC_DIFF_W-1:0] angle_i,
    // Held at clock 8
    output logic signed [DPC_DIFF_W-1:0] diff_o
);

  localparam int unsigned SUM_W = DPC_ARC_W + 1;

  typedef struct packed {
    format_e               format;
    logic [RING_IDX_W-1:0] class_1;
    logic [RING_IDX_W-1:0] class_2;
  } address_t;

  // One copy of the table address for each test phase, so that no register
  // drives the table reads of a whole set
  (* keep *) address_t [DPC_TEST_MAX-1:0] address_q;
  dpc_test_set_t set_d, set_q;
  logic [2:1] valid_q;

  logic signed [DPC_DIFF_W-1:0] value[DPC_TEST_MAX];
  logic [DPC_TEST_MAX-1:0] win;
  logic signed [DPC_DIFF_W-1:0] diff_d, diff_q;

  function automatic logic [SUM_W-1:0] add(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b);
    return wsc_adder#(SUM_W)::prefix_add(a, b);
  endfunction

  // ===========================================================================
  // Clock 5: address of the test phases
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < DPC_TEST_MAX; c++) begin
      address_q[c] <= '{format: format_i, class_1: class_1_i, class_2: class_2_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1], valid_i};
    end
  end

  // ===========================================================================
  // Clock 6: test phases of the ring classes
  // ===========================================================================

  always_comb begin
    for (int c = 0; c < DPC_TEST_MAX; c++) begin
      dpc_test_set_t entry;
      entry = DPC_TEST_SET[address_q[c].format][address_q[c].class_1][address_q[c].class_2];
      set_d.used[c] = entry.used[c];
      set_d.phase[c] = entry.phase[c];
      set_d.lower[c] = entry.lower[c];
      set_d.upper[c] = entry.upper[c];
    end
  end

  always_ff @(posedge clk_i) begin
    set_q <= set_d;
  end

  // ===========================================================================
  // Clock 7: difference to every test phase and the nearest one
  // ===========================================================================

  // Every test phase decides alone against its two neighbours on the circle:
  // a positive difference wins up to half the arc above it, a tie included,
  // and a negative one below half the arc below it. This is the smallest
  // magnitude with the positive difference on a tie, without a compare tree.
  // For a negative difference, -twice < lower is twice + lower > 2^DPC_ARC_W.
  always_comb begin
    diff_d = '0;
    for (int c = 0; c < DPC_TEST_MAX; c++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic [SUM_W-1:0] difference;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [SUM_W-1:0] above, below;
      logic [DPC_ARC_W-1:0] twice;
      difference = add(SUM_W'({angle_i, 1'b1}), SUM_W'({~set_q.phase[c], 1'b1}));
      value[c] = difference[DPC_DIFF_W:1];
      twice = {value[c], 1'b0};
      above = add(SUM_W'({1'b0, twice}), {1'b1, ~set_q.upper[c]});
      below = add(SUM_W'({1'b0, twice}), SUM_W'({1'b0, set_q.lower[c]}));
      if (!value[c][DPC_DIFF_W-1]) begin
        win[c] = set_q.used[c] && above[DPC_ARC_W];
      end else begin
        win[c] = set_q.used[c] && below[DPC_ARC_W] && (below[DPC_ARC_W-1:0] != '0);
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
      check_q <= valid_q[2];
    end
  end

  logic [DPC_TEST_MAX-1:0] win_q;

  always_ff @(posedge clk_i) begin
    win_q <= win;
  end

  `WSC_ASSERT_STATIC(s_widths, DPC_ARC_W == DPC_DIFF_W + 1 && DPC_TEST_W == DPC_DIFF_W)

  `WSC_ASSERT(a_format_legal, valid_i |-> int'(format_i) < DPC_FORMATS, clk_i, rst_ni)
  `WSC_ASSERT(a_one_test_phase, check_q |-> $onehot(win_q), clk_i, rst_ni)
`endif

endmodule

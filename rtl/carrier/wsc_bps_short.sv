// =============================================================================
// wsc_bps_short.sv: short phase estimate and tentative decisions
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_short
  import wsc_pkg::*;
  import wsc_carrier_tables_pkg::*;
#(
    parameter int unsigned S       = SYMBOLS_PRODUCT,
    parameter int unsigned BLOCK_W = BPS_DIST_W + 6
) (
    input logic clk_i,
    input logic rst_ni,
    // Clock 2: rotated symbols, not saturated, and selected slots
    input logic signed [BPS_Q_W:0] y_re_i[S][NUM_POL][BPS_PHASES],
    input logic signed [BPS_Q_W:0] y_im_i[S][NUM_POL][BPS_PHASES],
    input logic [$clog2(S)-1:0] sel_i[NUM_SELECTED],
    // Clock 3: format of each selected symbol of the same block
    input format_e format_i[NUM_SELECTED],
    // Clock 5: block sums of the same block
    input logic [BLOCK_W-1:0] block_i[BPS_PHASES],
    output logic [BPS_PHASE_W-1:0] phase_o,
    output logic [BPS_PHASES-1:0][NUM_POL-1:0][NUM_SELECTED-1:0][2*BPS_LEVEL_W-1:0] dec_o
);

  localparam int unsigned DEC_DELAY = 3;

  typedef logic [BPS_PHASES-1:0][NUM_POL-1:0][NUM_SELECTED-1:0][2*BPS_LEVEL_W-1:0] dec_t;

  logic signed [BPS_Q_W:0] sel_re_d[NUM_POL][NUM_SELECTED][BPS_PHASES];
  logic signed [BPS_Q_W:0] sel_im_d[NUM_POL][NUM_SELECTED][BPS_PHASES];
  logic signed [BPS_Q_W:0] sel_re_q[NUM_POL][NUM_SELECTED][BPS_PHASES];
  logic signed [BPS_Q_W:0] sel_im_q[NUM_POL][NUM_SELECTED][BPS_PHASES];
  dec_t dec_d;
  dec_t dec_q[DEC_DELAY];
  logic [BPS_PHASE_W-1:0] phase_d, phase_q;
  logic [BLOCK_W-1:0] block_min;

  // Outside -64..63 every format is past its outermost level
  function automatic logic [BPS_LEVEL_W-1:0] level(format_e format, logic signed [BPS_Q_W:0] y);
    logic [BPS_TABLE_W-1:0] entry;
    logic outside;
    entry   = y[BPS_TABLE_W-1:0];
    outside = y[BPS_Q_W:BPS_TABLE_W-1] != '0 && y[BPS_Q_W:BPS_TABLE_W-1] != '1;
    unique case (format)
      FMT_QPSK: begin
        if (outside) return y[BPS_Q_W] ? '0 : BPS_LEVEL_W'(1);
        return BPS_LEVEL_QPSK[entry];
      end
      FMT_QAM64: begin
        if (outside) return y[BPS_Q_W] ? '0 : BPS_LEVEL_W'(7);
        return BPS_LEVEL_QAM64[entry];
      end
      default: begin
        if (outside) return y[BPS_Q_W] ? '0 : BPS_LEVEL_W'(3);
        return BPS_LEVEL_QAM16[entry];
      end
    endcase
  endfunction

  // ===========================================================================
  // Selected symbols
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < NUM_SELECTED; n++) begin
        sel_re_d[p][n] = y_re_i[sel_i[n]][p];
        sel_im_d[p][n] = y_im_i[sel_i[n]][p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sel_re_q <= sel_re_d;
    sel_im_q <= sel_im_d;
  end

  // ===========================================================================
  // Nearest levels
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < BPS_PHASES; i++) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int n = 0; n < NUM_SELECTED; n++) begin
          dec_d[i][p][n] = {level(format_i[n], sel_im_q[p][n][i]),
                            level(format_i[n], sel_re_q[p][n][i])};
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    dec_q[0] <= dec_d;
    for (int k = 1; k < DEC_DELAY; k++) begin
      dec_q[k] <= dec_q[k-1];
    end
  end

  assign dec_o = dec_q[DEC_DELAY-1];

  // ===========================================================================
  // Short estimate
  // ===========================================================================

  // The estimate is due one clock after the block sums, so all 32 phases are
  // compared pairwise in one stage instead of through a tree.
  wsc_bps_select #(
      .N      (BPS_PHASES),
      .VALUE_W(BLOCK_W)
  ) u_select (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(block_i),
      .min_o  (block_min),
      .index_o(phase_d)
  );

  always_ff @(posedge clk_i) begin
    phase_q <= phase_d;
  end

  assign phase_o = phase_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_level_width, 2 * BPS_LEVEL_W == 6)
  `WSC_ASSERT_STATIC(s_phase_width, (1 << BPS_PHASE_W) == BPS_PHASES)
  `WSC_ASSERT(a_min_bounded, $isunknown(block_i) || block_min <= block_i[0], clk_i, rst_ni)

endmodule

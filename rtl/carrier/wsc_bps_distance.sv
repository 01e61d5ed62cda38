// =============================================================================
// wsc_bps_distance.sv: test-phase distances of one symbol, both polarizations
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_distance
  import wsc_pkg::*;
  import wsc_carrier_tables_pkg::*;
#(
    parameter int unsigned SYMBOL_W = BPS_DIST_W + 2
) (
    input  logic                       clk_i,
    input  format_e                    format_i,
    input  logic signed [ BPS_Q_W-1:0] y_re_i    [   NUM_POL][BPS_PHASES],
    input  logic signed [ BPS_Q_W-1:0] y_im_i    [   NUM_POL][BPS_PHASES],
    output logic        [SYMBOL_W-1:0] distance_o[BPS_PHASES]
);

  logic [BPS_DIST_W-1:0] re_d[NUM_POL][BPS_PHASES], re_q[NUM_POL][BPS_PHASES];
  logic [BPS_DIST_W-1:0] im_d[NUM_POL][BPS_PHASES], im_q[NUM_POL][BPS_PHASES];
  logic [SYMBOL_W-1:0] distance_d[BPS_PHASES], distance_q[BPS_PHASES];

  // Every table reads 255 beyond |y| = 34, so any y outside -64..63 does too
  function automatic logic [BPS_DIST_W-1:0] lookup(format_e format, logic signed [BPS_Q_W-1:0] y);
    logic [BPS_TABLE_W-1:0] entry;
    entry = y[BPS_TABLE_W-1:0];
    if (y[BPS_Q_W-1] != y[BPS_TABLE_W-1]) return '1;
    unique case (format)
      FMT_QPSK:  return BPS_DIST_QPSK[entry];
      FMT_QAM64: return BPS_DIST_QAM64[entry];
      default:   return BPS_DIST_QAM16[entry];
    endcase
  endfunction

  // ===========================================================================
  // Table lookup
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < BPS_PHASES; i++) begin
        re_d[p][i] = lookup(format_i, y_re_i[p][i]);
        im_d[p][i] = lookup(format_i, y_im_i[p][i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    re_q <= re_d;
    im_q <= im_d;
  end

  // ===========================================================================
  // Symbol distance
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < BPS_PHASES; i++) begin
      distance_d[i] = '0;
      for (int p = 0; p < NUM_POL; p++) begin
        distance_d[i] = distance_d[i] + SYMBOL_W'(re_q[p][i]) + SYMBOL_W'(im_q[p][i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    distance_q <= distance_d;
  end

  assign distance_o = distance_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_table_width, BPS_TABLE_W < BPS_Q_W)
  `WSC_ASSERT_STATIC(s_symbol_width, 2 * NUM_POL * ((1 << BPS_DIST_W) - 1) < (1 << SYMBOL_W))

endmodule

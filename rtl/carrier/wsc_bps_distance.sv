// =============================================================================
// wsc_bps_distance.sv: test-phase distances of one symbol, both polarizations
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_distance
  import wsc_pkg::*;
  import wsc_carrier_tables_pkg::*;
(
    input  logic                         clk_i,
    input  format_e                      format_i,
    // Rounded, not saturated
    input  logic signed [     BPS_Q_W:0] y_re_i   [NUM_POL][BPS_PHASES],
    input  logic signed [     BPS_Q_W:0] y_im_i   [NUM_POL][BPS_PHASES],
    // One clock after y_re_i and y_im_i
    output logic        [BPS_DIST_W-1:0] dist_re_o[NUM_POL][BPS_PHASES],
    output logic        [BPS_DIST_W-1:0] dist_im_o[NUM_POL][BPS_PHASES]
);

  logic [BPS_DIST_W-1:0] re_d[NUM_POL][BPS_PHASES], re_q[NUM_POL][BPS_PHASES];
  logic [BPS_DIST_W-1:0] im_d[NUM_POL][BPS_PHASES], im_q[NUM_POL][BPS_PHASES];

  // Every table reads 255 beyond |y| = 34, so any y outside -64..63 does
  // too, saturated to 8 bits or not
  function automatic logic [BPS_DIST_W-1:0] lookup(format_e format, logic signed [BPS_Q_W:0] y);
    logic [BPS_TABLE_W-1:0] entry;
    entry = y[BPS_TABLE_W-1:0];
    if (y[BPS_Q_W:BPS_TABLE_W-1] != '0 && y[BPS_Q_W:BPS_TABLE_W-1] != '1) return '1;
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

  assign dist_re_o = re_q;
  assign dist_im_o = im_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_table_width, BPS_TABLE_W < BPS_Q_W)

endmodule

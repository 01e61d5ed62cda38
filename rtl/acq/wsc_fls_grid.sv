// =============================================================================
// wsc_fls_grid.sv: squared phase error of one pair at every offset
// =============================================================================

`include "wsc_assert.svh"

module wsc_fls_grid
  import wsc_pkg::*;
  import wsc_dpc_pkg::*;
  import wsc_dpc_tables_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Held at clock p + 2
    input  logic                                             valid_i,
    // Angle modulo a quarter turn
    input  logic          [DPC_DIFF_W-1:0]                   angle_i,
    input  dpc_test_set_t                                    set_i,
    input  format_e                                          format_i,
    // Held at clock p + 5, in the order of the offsets of the pair's format
    output logic          [  FLS_GRID-1:0][FLS_SQUARE_W-1:0] square_o
);

  typedef logic signed [DPC_DIFF_W-1:0] diff_t;

  logic [DPC_TEST_MAX-1:0] used_q;
  logic [DPC_TEST_MAX-1:0][DPC_ARC_W-1:0] lower_q, upper_q;
  diff_t base_d[DPC_TEST_MAX];
  diff_t base_q[DPC_TEST_MAX];
  diff_t neg_base_d[DPC_TEST_MAX];
  diff_t neg_base_q[DPC_TEST_MAX];

  logic [FLS_GRID-1:0][DPC_MAG_W-1:0] mag_d, offset_mag, mag_q;
  // Format of the pair once more for every offset, as the select of its
  // grid point
  (* keep *) logic [FLS_GRID-1:0][2:0] offset_format_q;
  logic [FLS_GRID-1:0][FLS_SQUARE_W-1:0] square_q;
  logic [FLS_GRID-1:0][DPC_TEST_MAX-1:0] win;

  // ===========================================================================
  // Clock p + 2: difference to each test phase of the pair
  // ===========================================================================

  // The negated difference is formed here too, so that the magnitude at a
  // grid point is a select between two sums with the grid offset.
  always_comb begin
    for (int c = 0; c < DPC_TEST_MAX; c++) begin
      base_d[c]     = diff_t'(angle_i - set_i.phase[c]);
      neg_base_d[c] = diff_t'(set_i.phase[c] - angle_i);
    end
  end

  // One-hot format: QPSK, 16-QAM, 64-QAM, with QPSK for any other code
  function automatic logic [2:0] format_hot(format_e format);
    unique case (format)
      FMT_QAM16: return 3'b010;
      FMT_QAM64: return 3'b100;
      default:   return 3'b001;
    endcase
  endfunction

  always_ff @(posedge clk_i) begin
    base_q     <= base_d;
    neg_base_q <= neg_base_d;
    used_q  <= set_i.used;
    lower_q <= set_i.lower;
    upper_q <= set_i.upper;
    for (int f = 0; f < FLS_GRID; f++) begin
      offset_format_q[f] <= format_hot(format_i);
    end
  end

  // ===========================================================================
  // Clock p + 3: distance to the nearest test phase at every grid point
  // ===========================================================================

  // Grid point g adds g*16 to the difference, which moves only its upper six
  // bits. The nearest test phase is picked by the arc rule of wsc_dpc_select.
  always_comb begin
    for (int g = 0; g < FLS_GRID; g++) begin
      mag_d[g] = '0;
      for (int c = 0; c < DPC_TEST_MAX; c++) begin
        diff_t value;
        diff_t neg_value;
        logic [DPC_ARC_W-1:0] twice;
        logic [DPC_MAG_W-1:0] magnitude;
        value = {
          base_q[c][DPC_DIFF_W-1:FLS_GRID_STEP_W] + FLS_GRID_W'(g), base_q[c][FLS_GRID_STEP_W-1:0]
        };
        neg_value = {
          neg_base_q[c][DPC_DIFF_W-1:FLS_GRID_STEP_W] - FLS_GRID_W'(g),
          neg_base_q[c][FLS_GRID_STEP_W-1:0]
        };
        twice = {value, 1'b0};
        magnitude = value[DPC_DIFF_W-1] ? DPC_MAG_W'(neg_value) : DPC_MAG_W'(value);
        if (!value[DPC_DIFF_W-1]) begin
          win[g][c] = used_q[c] && (twice <= upper_q[c]);
        end else begin
          win[g][c] = used_q[c] && (DPC_ARC_W'(-twice) < lower_q[c]);
        end
        mag_d[g] |= win[g][c] ? magnitude : '0;
      end
    end
  end

  // Offset f of a format with F offsets takes grid point f*64/F
  always_comb begin
    for (int f = 0; f < FLS_GRID; f++) begin
      offset_mag[f] = ({DPC_MAG_W{offset_format_q[f][0]}} & mag_d[(4*f)%FLS_GRID]) |
          ({DPC_MAG_W{offset_format_q[f][1]}} & mag_d[(2*f)%FLS_GRID]) |
          ({DPC_MAG_W{offset_format_q[f][2]}} & mag_d[f]);
    end
  end

  always_ff @(posedge clk_i) begin
    mag_q <= offset_mag;
  end

  // ===========================================================================
  // Clock p + 4: squares
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < FLS_GRID; g++) begin
      square_q[g] <= FLS_SQUARE_W'(mag_q[g] * mag_q[g]);
    end
  end

  assign square_o = square_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_grid,
                     FLS_GRID == 1 << FLS_GRID_W && FLS_GRID_W + FLS_GRID_STEP_W == DPC_DIFF_W)

`ifndef SYNTHESIS
  logic [2:1] valid_q;
  logic [FLS_GRID-1:0][DPC_TEST_MAX-1:0] win_q;
  localparam logic [DPC_MAG_W-1:0] MAG_MAX = DPC_MAG_W'(1 << (DPC_DIFF_W - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    win_q <= win;
  end

  for (genvar g = 0; g < FLS_GRID; g++) begin : g_grid_check
    `WSC_ASSERT(a_one_test_phase, valid_q[2] |-> $onehot(win_q[g]), clk_i, rst_ni)
    `WSC_ASSERT(a_mag_range, valid_q[2] |-> mag_q[g] <= MAG_MAX, clk_i, rst_ni)
  end
`endif

endmodule

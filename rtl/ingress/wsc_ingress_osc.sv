// =============================================================================
// wsc_ingress_osc.sv: oscillator phase and per-sample phasors
// =============================================================================

`include "wsc_assert.svh"

module wsc_ingress_osc
  import wsc_pkg::*;
  import wsc_sine_tables_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic                                             valid_i,
    input  logic signed [PHASE_W-1:0]                        freq_word_i,
    output logic        [NUM_POL-1:0][2*S-1:0][PHASOR_W-2:0] cos_magnitude_o,
    output logic        [NUM_POL-1:0][2*S-1:0]               cos_negative_o,
    output logic        [NUM_POL-1:0][2*S-1:0][PHASOR_W-2:0] neg_sin_magnitude_o,
    output logic        [NUM_POL-1:0][2*S-1:0]               neg_sin_negative_o
);

  localparam int unsigned BLOCK_SHIFT = $clog2(2 * S);
  localparam int unsigned INDEX_SHIFT = PHASE_W - PHASOR_ADDR_W;
  localparam logic [PHASE_W-1:0] INDEX_HALF = PHASE_W'(1) << (INDEX_SHIFT - 1);
  // The quarter-wave table is read in parts, chosen in the next clock
  localparam int unsigned PART_SELECT_W = 2;
  localparam int unsigned QUADRANT_W = 2;
  localparam int unsigned MAGNITUDE_W = PHASOR_W - 1;
  localparam int unsigned TABLE_PARTS = 1 << PART_SELECT_W;
  localparam int unsigned PART_ADDR_W = PHASOR_ADDR_W - 2 - PART_SELECT_W;

  logic [PHASE_W-1:0] phase_d, phase_q;
  logic [PHASE_W-1:0] step;
  logic [PHASE_W-1:0] phase_step_q;
  (* keep *) logic [2*S-1:0][PHASE_W-1:0] step_q;
  logic [2*S-1:0][PHASOR_ADDR_W-1:0] index_d, index_q;
  logic [2*S-1:0][PART_SELECT_W-1:0] part_select_q;
  logic [2*S-1:0][QUADRANT_W-1:0] quadrant_q;
  logic [2*S-1:0][TABLE_PARTS-1:0][MAGNITUDE_W-1:0] rising_part_d, falling_part_d;
  logic [2*S-1:0][TABLE_PARTS-1:0][MAGNITUDE_W-1:0] rising_part_q, falling_part_q;
  logic [2*S-1:0][MAGNITUDE_W-1:0] cos_magnitude_d, neg_sin_magnitude_d;
  logic [2*S-1:0] cos_negative_d, neg_sin_negative_d;
  (* keep *) logic [NUM_POL-1:0][2*S-1:0][PHASOR_W-2:0] cos_magnitude_q;
  (* keep *) logic [NUM_POL-1:0][2*S-1:0] cos_negative_q;
  (* keep *) logic [NUM_POL-1:0][2*S-1:0][PHASOR_W-2:0] neg_sin_magnitude_q;
  (* keep *) logic [NUM_POL-1:0][2*S-1:0] neg_sin_negative_q;

  // ===========================================================================
  // Phase accumulator
  // ===========================================================================

  assign step = freq_word_i;

  always_comb begin
    phase_d = phase_q;
    if (clear_i) begin
      phase_d = '0;
    end else if (valid_i) begin
      phase_d = phase_q + (step << BLOCK_SHIFT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_d;
    end
  end

  // ===========================================================================
  // Phasor index per sample
  // ===========================================================================

  // The word is copied for every sample beside a copy of the phase, and the
  // copies are kept, as synthesis would otherwise join equal registers
  always_ff @(posedge clk_i) begin
    phase_step_q <= phase_q;
    for (int n = 0; n < 2 * S; n++) begin
      step_q[n] <= step;
    end
  end

  // The rounding half is added before the wrap, so index 1024 wraps to 0
  always_comb begin
    for (int n = 0; n < 2 * S; n++) begin
      index_d[n] = PHASOR_ADDR_W'((phase_step_q + PHASE_W'(n) * step_q[n] + INDEX_HALF) >>
                                  INDEX_SHIFT);
    end
  end

  always_ff @(posedge clk_i) begin
    index_q <= index_d;
  end

  // ===========================================================================
  // Tables
  // ===========================================================================

  // Every part holds the entries of one value of the upper bits of the
  // quarter-wave step. The quadrant fold is a select of magnitude and sign
  // in the next clock.
  for (genvar n = 0; n < 2 * S; n++) begin : g_rom
    for (genvar part = 0; part < TABLE_PARTS; part++) begin : g_part
      logic [SINE_QUARTER_W-1:0] entry;
      assign entry                   = {PART_SELECT_W'(part), index_q[n][PART_ADDR_W-1:0]};
      assign rising_part_d[n][part]  = PHASOR_RISING[entry];
      assign falling_part_d[n][part] = PHASOR_FALLING[entry];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < 2 * S; n++) begin
      rising_part_q[n]  <= rising_part_d[n];
      falling_part_q[n] <= falling_part_d[n];
      part_select_q[n] <= index_q[n][PART_ADDR_W+:PART_SELECT_W];
      quadrant_q[n]    <= index_q[n][PHASOR_ADDR_W-1-:QUADRANT_W];
    end
  end

  // ===========================================================================
  // Quadrant fold
  // ===========================================================================

  // The phasors leave as sign and magnitude, which keeps the sign out of the
  // scale products. A zero magnitude is positive, as in two's complement.
  always_comb begin
    for (int n = 0; n < 2 * S; n++) begin
      logic [MAGNITUDE_W-1:0] rising, falling;
      rising  = rising_part_q[n][part_select_q[n]];
      falling = falling_part_q[n][part_select_q[n]];
      cos_magnitude_d[n]     = quadrant_q[n][0] ? rising : falling;
      neg_sin_magnitude_d[n] = quadrant_q[n][0] ? falling : rising;
      cos_negative_d[n]      = (quadrant_q[n][0] ^ quadrant_q[n][1]) && cos_magnitude_d[n] != '0;
      neg_sin_negative_d[n]  = !quadrant_q[n][1] && neg_sin_magnitude_d[n] != '0;
    end
  end

  // One copy for the scale products of each polarization
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      cos_magnitude_q[p]     <= cos_magnitude_d;
      cos_negative_q[p]      <= cos_negative_d;
      neg_sin_magnitude_q[p] <= neg_sin_magnitude_d;
      neg_sin_negative_q[p]  <= neg_sin_negative_d;
    end
  end

  assign cos_magnitude_o     = cos_magnitude_q;
  assign cos_negative_o      = cos_negative_q;
  assign neg_sin_magnitude_o = neg_sin_magnitude_q;
  assign neg_sin_negative_o  = neg_sin_negative_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_KNOWN(a_phase_known, phase_q, clk_i, rst_ni)
  `WSC_ASSERT(a_phase_hold, !$past(valid_i) && !$past(clear_i) |-> $stable(phase_q), clk_i, rst_ni)

  `WSC_ASSERT_STATIC(g_block_power_of_two, (1 << BLOCK_SHIFT) == 2 * S)
  `WSC_ASSERT_STATIC(g_table_split, PART_ADDR_W + PART_SELECT_W + QUADRANT_W == PHASOR_ADDR_W)
  `WSC_ASSERT_STATIC(g_table_width, PHASOR_SINE_W == MAGNITUDE_W)
  `WSC_ASSERT_STATIC(g_table_depth, SINE_QUARTER_W + QUADRANT_W == PHASOR_ADDR_W)

endmodule

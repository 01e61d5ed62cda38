// =============================================================================
// wsc_grad_delay.sv: R delay line and tap windows of the gradient
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_delay
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT,
    parameter int unsigned T = TAPS_PRODUCT,
    parameter int unsigned SLOT_W = $clog2(S)
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  logic                                                             clear_i,
    input  logic                                                             r_valid_i,
    input  sample_t [     NUM_POL-1:0][         2*S-1:0]                     r_sample_i,
    input  logic    [NUM_SELECTED-1:0][      SLOT_W-1:0]                     slot_i,
    input  logic                                                             source_dd_i,
    output logic                                                             window_valid_o,
    output sample_digits_t [NUM_POL-1:0][NUM_SELECTED-1:0][NUM_POL-1:0][T-1:0] window_o
);

  localparam int unsigned HISTORY = T - 2;
  localparam int unsigned EXTENDED = HISTORY + 2 * S;
  // The block leaves the ingress output register BUTTERFLY_LAT clocks before
  // its butterfly output clock, and its window is formed one clock before
  // the errors of its source are held
  localparam int unsigned BLIND_STAGE = BUTTERFLY_LAT + BLIND_LAT - 2;
  localparam int unsigned DD_STAGE = BUTTERFLY_LAT + DD_LAT - 2;
  localparam int unsigned BLOCK_STAGES = DD_STAGE + 1;
  localparam int unsigned SLOT_STAGES = DD_LAT - 1;
  localparam int unsigned TAPS = 2;

  typedef sample_t [NUM_POL-1:0][2*S-1:0] block_t;
  typedef logic [NUM_SELECTED-1:0][SLOT_W-1:0] slots_t;
  typedef sample_t [NUM_POL-1:0][HISTORY-1:0] history_t;
  typedef sample_t [NUM_SELECTED-1:0][NUM_POL-1:0][T-1:0] window_t;
  typedef sample_digits_t [NUM_SELECTED-1:0][NUM_POL-1:0][T-1:0] window_digits_t;

  logic [BLOCK_STAGES-1:0] block_valid_q;
  block_t block_q[BLOCK_STAGES];
  slots_t slot_q[SLOT_STAGES];

  // Tap 0 feeds the blind source, tap 1 the decision-directed source
  logic [TAPS-1:0] tap_valid;
  block_t tap_block[TAPS];
  slots_t tap_slot[TAPS];
  history_t history_d[TAPS], history_q[TAPS];
  window_t tap_window[TAPS];

  logic window_valid_q;
  window_t window_d;
  window_digits_t window_digits;
  // One copy of the window per error row, each feeding half of the products
  (* keep *) window_digits_t [NUM_POL-1:0] window_q;

  // ===========================================================================
  // Block and slot delay lines
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q <= '0;
    end else if (clear_i) begin
      block_valid_q <= '0;
    end else begin
      block_valid_q <= {block_valid_q[BLOCK_STAGES-2:0], r_valid_i};
    end
  end

  // Data moves only with a valid block, so a gap leaves the stage untouched
  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      block_q[0] <= r_sample_i;
    end
    for (int n = 1; n < BLOCK_STAGES; n++) begin
      if (block_valid_q[n-1]) begin
        block_q[n] <= block_q[n-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q[0] <= slot_i;
    for (int n = 1; n < SLOT_STAGES; n++) begin
      slot_q[n] <= slot_q[n-1];
    end
  end

  assign tap_valid    = {block_valid_q[DD_STAGE], block_valid_q[BLIND_STAGE]};
  assign tap_block[0] = block_q[BLIND_STAGE];
  assign tap_block[1] = block_q[DD_STAGE];
  assign tap_slot[0]  = slot_q[BLIND_LAT-2];
  assign tap_slot[1]  = slot_q[DD_LAT-2];

  // ===========================================================================
  // Previous accepted block and tap windows of each source
  // ===========================================================================

  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    sample_t [NUM_POL-1:0][EXTENDED-1:0] extended;

    always_comb begin
      history_d[k] = history_q[k];
      if (clear_i) begin
        history_d[k] = '0;
      end else if (tap_valid[k]) begin
        for (int q = 0; q < NUM_POL; q++) begin
          history_d[k][q] = tap_block[k][q][2*S-1-:HISTORY];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        history_q[k] <= '0;
      end else begin
        history_q[k] <= history_d[k];
      end
    end

    // Position w holds sample w - HISTORY of the block
    always_comb begin
      for (int q = 0; q < NUM_POL; q++) begin
        extended[q] = {tap_block[k][q], history_q[k][q]};
      end
    end

    // Tap t of symbol k reads R[2k + 1 - t]
    always_comb begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          for (int t = 0; t < T; t++) begin
            tap_window[k][i][q][t] = extended[q][HISTORY+2*int'(tap_slot[k][i])+1-t];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Window of the source selected in this clock
  // ===========================================================================

  assign window_d = source_dd_i ? tap_window[1] : tap_window[0];

  // The window is held recoded, as the multiplier of its products
  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          window_digits[i][q][t].re = wsc_booth#(SAMPLE_W, ERR_W, GRAD_W)::recode(
              window_d[i][q][t].re);
          window_digits[i][q][t].im = wsc_booth#(SAMPLE_W, ERR_W, GRAD_W)::recode(
              window_d[i][q][t].im);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= 1'b0;
    end else begin
      window_valid_q <= tap_valid[source_dd_i] && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_valid[source_dd_i]) begin
      window_q <= {NUM_POL{window_digits}};
    end
  end

  assign window_valid_o = window_valid_q;
  assign window_o       = window_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_taps_odd, T >= 3 && T % 2 == 1)
  `WSC_ASSERT_STATIC(g_history_fits, HISTORY <= 2 * S)
  `WSC_ASSERT_STATIC(g_slot_width, (1 << SLOT_W) == S)
  `WSC_ASSERT_STATIC(g_dd_after_blind, DD_LAT > BLIND_LAT && BLIND_LAT >= 2)
  `WSC_ASSERT_KNOWN(a_window_valid_known, window_valid_o, clk_i, rst_ni)

endmodule

// =============================================================================
// wsc_grad_delay.sv: R delay line and tap windows of the gradient
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_delay
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT,
    parameter int unsigned T = TAPS_PRODUCT,
    parameter int unsigned SLOT_W = $clog2(S)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  logic                                           r_valid_i,
    input  sample_t [     NUM_POL-1:0][    2*S-1:0]        r_sample_i,
    input  logic    [NUM_SELECTED-1:0][ SLOT_W-1:0]        slot_i,
    output logic                                           window_valid_o,
    output sample_t [NUM_SELECTED-1:0][NUM_POL-1:0][T-1:0] window_o
);

  localparam int unsigned HISTORY = T - 2;
  localparam int unsigned EXTENDED = HISTORY + 2 * S;
  // The block leaves the ingress output register BUTTERFLY_LAT clocks before
  // its butterfly output clock and is needed at clock PRODUCT_CLK - 1
  localparam int unsigned BLOCK_STAGES = BUTTERFLY_LAT + PRODUCT_CLK - 1;
  localparam int unsigned SLOT_STAGES = PRODUCT_CLK - 1;
  localparam int unsigned LAST = BLOCK_STAGES - 1;

  typedef sample_t [NUM_POL-1:0][2*S-1:0] block_t;
  typedef logic [NUM_SELECTED-1:0][SLOT_W-1:0] slots_t;

  logic [BLOCK_STAGES-1:0] block_valid_q;
  block_t block_q[BLOCK_STAGES];
  slots_t slot_q[SLOT_STAGES];

  sample_t [NUM_POL-1:0][HISTORY-1:0] history_d, history_q;
  sample_t [NUM_POL-1:0][EXTENDED-1:0] extended;

  logic window_valid_q;
  sample_t [NUM_SELECTED-1:0][NUM_POL-1:0][T-1:0] window_d, window_q;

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

  // ===========================================================================
  // Previous accepted block
  // ===========================================================================

  always_comb begin
    history_d = history_q;
    if (clear_i) begin
      history_d = '0;
    end else if (block_valid_q[LAST]) begin
      for (int q = 0; q < NUM_POL; q++) begin
        history_d[q] = block_q[LAST][q][2*S-1-:HISTORY];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= history_d;
    end
  end

  // Position w holds sample w - HISTORY of the block
  always_comb begin
    for (int q = 0; q < NUM_POL; q++) begin
      extended[q] = {block_q[LAST][q], history_q[q]};
    end
  end

  // ===========================================================================
  // Tap windows: tap t of symbol k reads R[2k + 1 - t]
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < NUM_SELECTED; i++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          window_d[i][q][t] = extended[q][HISTORY+2*int'(slot_q[SLOT_STAGES-1][i])+1-t];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= 1'b0;
    end else begin
      window_valid_q <= block_valid_q[LAST] && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_valid_q[LAST]) begin
      window_q <= window_d;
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
  `WSC_ASSERT_KNOWN(a_window_valid_known, window_valid_o, clk_i, rst_ni)

endmodule

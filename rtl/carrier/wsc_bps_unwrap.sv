// =============================================================================
// wsc_bps_unwrap.sv: quadrant unwrapping of the group phase estimates
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_unwrap
  import wsc_pkg::*;
#(
    parameter int unsigned GROUPS = SYMBOLS_PRODUCT / BPS_GROUP
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       valid_i,
    input  logic [    BPS_PHASE_W-1:0] index_i[GROUPS],
    output logic [CARRIER_PHASE_W-1:0] phase_o[GROUPS]
);

  localparam int unsigned QUADRANT_W = CARRIER_PHASE_W - BPS_PHASE_W;
  localparam int unsigned STEP_W = BPS_PHASE_W + 1;
  localparam logic [BPS_PHASE_W-1:0] INDEX_RESET = BPS_PHASE_W'(BPS_PHASES / 2);
  localparam logic signed [STEP_W-1:0] STEP_LIMIT = STEP_W'(BPS_PHASES / 2);
  localparam logic [CARRIER_PHASE_W-1:0] PHASE_OFFSET = CARRIER_PHASE_W'(BPS_PHASES / 2);

  logic [BPS_PHASE_W-1:0] last_index_q;
  logic [QUADRANT_W-1:0] quadrant_q;
  logic [QUADRANT_W-1:0] quadrant[GROUPS];
  logic [CARRIER_PHASE_W-1:0] phase_d[GROUPS], phase_q[GROUPS];

  function automatic logic signed [STEP_W-1:0] step(logic [BPS_PHASE_W-1:0] index,
                                                    logic [BPS_PHASE_W-1:0] earlier);
    return $signed({1'b0, index}) - $signed({1'b0, earlier});
  endfunction

  // ===========================================================================
  // Quadrant count and carrier phase per group
  // ===========================================================================

  always_comb begin
    logic [BPS_PHASE_W-1:0] earlier;
    logic [ QUADRANT_W-1:0] running;
    earlier = last_index_q;
    running = quadrant_q;
    for (int g = 0; g < GROUPS; g++) begin
      if (step(index_i[g], earlier) > STEP_LIMIT) begin
        running = running - QUADRANT_W'(1);
      end else if (step(index_i[g], earlier) < -STEP_LIMIT) begin
        running = running + QUADRANT_W'(1);
      end
      quadrant[g] = running;
      phase_d[g] = {running, index_i[g]} - PHASE_OFFSET;
      earlier = index_i[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_index_q <= INDEX_RESET;
      quadrant_q   <= '0;
    end else if (clear_i) begin
      last_index_q <= INDEX_RESET;
      quadrant_q   <= '0;
    end else if (valid_i) begin
      last_index_q <= index_i[GROUPS-1];
      quadrant_q   <= quadrant[GROUPS-1];
    end
  end

  always_ff @(posedge clk_i) begin
    phase_q <= phase_d;
  end

  assign phase_o = phase_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Consecutive valid groups move the carrier phase by at most pi/4
  function automatic logic small_move(logic [CARRIER_PHASE_W-1:0] phase,
                                      logic [CARRIER_PHASE_W-1:0] earlier);
    logic [CARRIER_PHASE_W-1:0] move;
    move = phase - earlier;
    return move <= PHASE_OFFSET || move >= -PHASE_OFFSET;
  endfunction

  `WSC_ASSERT_STATIC(s_phase_width, CARRIER_PHASE_W > BPS_PHASE_W)
  `WSC_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_state_known, {last_index_q, quadrant_q}, clk_i, rst_ni)
  `WSC_ASSERT(a_first_move, !valid_i || small_move(
              phase_d[0], {quadrant_q, last_index_q} - PHASE_OFFSET), clk_i, rst_ni)
  for (genvar g = 1; g < GROUPS; g++) begin : g_move
    `WSC_ASSERT(a_move, !valid_i || small_move(phase_d[g], phase_d[g-1]), clk_i, rst_ni)
  end

endmodule

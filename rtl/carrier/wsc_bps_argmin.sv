// =============================================================================
// wsc_bps_argmin.sv: pipelined index of the smallest window sum
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_argmin
  import wsc_pkg::*;
#(
    parameter int unsigned VALUE_W = 16
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [    VALUE_W-1:0] value_i[BPS_PHASES],
    output logic [BPS_PHASE_W-1:0] index_o
);

  localparam int unsigned PARTS = 4;
  localparam int unsigned PART_N = BPS_PHASES / PARTS;
  localparam int unsigned PART_INDEX_W = $clog2(PART_N);
  localparam int unsigned PART_SEL_W = $clog2(PARTS);

  logic [VALUE_W-1:0] part_value[PARTS][PART_N];
  logic [VALUE_W-1:0] part_min_d[PARTS], part_min_q[PARTS];
  logic [PART_INDEX_W-1:0] part_index_d[PARTS], part_index_q[PARTS];
  logic [VALUE_W-1:0] best_min;
  logic [PART_SEL_W-1:0] best_part;
  logic [BPS_PHASE_W-1:0] index_d, index_q;

  // ===========================================================================
  // Smallest of each part of eight phases
  // ===========================================================================

  for (genvar q = 0; q < PARTS; q++) begin : g_part
    always_comb begin
      for (int k = 0; k < PART_N; k++) begin
        part_value[q][k] = value_i[PART_N*q+k];
      end
    end

    wsc_bps_select #(
        .N      (PART_N),
        .VALUE_W(VALUE_W)
    ) u_select (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .value_i(part_value[q]),
        .min_o  (part_min_d[q]),
        .index_o(part_index_d[q])
    );
  end

  always_ff @(posedge clk_i) begin
    part_min_q   <= part_min_d;
    part_index_q <= part_index_d;
  end

  // ===========================================================================
  // Smallest of the parts
  // ===========================================================================

  wsc_bps_select #(
      .N      (PARTS),
      .VALUE_W(VALUE_W)
  ) u_select (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(part_min_q),
      .min_o  (best_min),
      .index_o(best_part)
  );

  assign index_d = {best_part, part_index_q[best_part]};

  always_ff @(posedge clk_i) begin
    index_q <= index_d;
  end

  assign index_o = index_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_parts, PARTS * PART_N == BPS_PHASES)
  `WSC_ASSERT_STATIC(s_index_width, PART_SEL_W + PART_INDEX_W == BPS_PHASE_W)
  `WSC_ASSERT(a_best_is_part_min, $isunknown(part_min_q) || best_min == part_min_q[best_part],
              clk_i, rst_ni)

endmodule

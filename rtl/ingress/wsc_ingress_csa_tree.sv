// =============================================================================
// wsc_ingress_csa_tree.sv: carry-save reduction of unsigned terms
// =============================================================================

`include "wsc_assert.svh"

module wsc_ingress_csa_tree #(
    parameter int unsigned NUM_TERMS = 8,
    parameter int unsigned IN_W      = 8,
    parameter int unsigned OUT_W     = 11
) (
    input  logic [NUM_TERMS-1:0][IN_W-1:0] term_i,
    output logic [    OUT_W-1:0]           sum_o,
    output logic [    OUT_W-1:0]           carry_o
);

  function automatic int unsigned level_terms(int unsigned level);
    int unsigned terms = NUM_TERMS;
    for (int unsigned l = 0; l < level; l++) begin
      terms = 2 * (terms / 3) + terms % 3;
    end
    return terms;
  endfunction

  function automatic int unsigned num_levels();
    int unsigned levels = 0;
    while (level_terms(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = num_levels();
  localparam int unsigned FINAL_TERMS = level_terms(LEVELS);

  logic [OUT_W-1:0] operand[  NUM_TERMS];
  logic [OUT_W-1:0] result [FINAL_TERMS];

  for (genvar i = 0; i < NUM_TERMS; i++) begin : g_input
    assign operand[i] = OUT_W'(term_i[i]);
  end

  // 3:2 compressors, remainder passed on
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned TERMS = level_terms(l);
    localparam int unsigned GROUPS = TERMS / 3;
    localparam int unsigned NEXT = level_terms(l + 1);

    logic [OUT_W-1:0] current[TERMS];
    logic [OUT_W-1:0] next[NEXT];

    if (l == 0) begin : g_first
      assign current = operand;
    end else begin : g_later
      assign current = g_level[l-1].next;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_compress
      logic [OUT_W-1:0] a, b, c;
      logic [OUT_W-2:0] majority;

      assign a = current[3*g];
      assign b = current[3*g+1];
      assign c = current[3*g+2];
      assign majority = (a[OUT_W-2:0] & b[OUT_W-2:0]) | (a[OUT_W-2:0] & c[OUT_W-2:0]) |
          (b[OUT_W-2:0] & c[OUT_W-2:0]);
      assign next[2*g] = a ^ b ^ c;
      assign next[2*g+1] = {majority, 1'b0};
    end

    for (genvar r = 2 * GROUPS; r < NEXT; r++) begin : g_pass
      assign next[r] = current[r+GROUPS];
    end
  end

  if (LEVELS == 0) begin : g_no_level
    assign result = operand;
  end else begin : g_result
    assign result = g_level[LEVELS-1].next;
  end

  assign sum_o = result[0];

  if (FINAL_TERMS > 1) begin : g_carry
    assign carry_o = result[1];
  end else begin : g_no_carry
    assign carry_o = '0;
  end

  // A carry that leaves OUT_W would need a sum of at least 2^OUT_W
  `WSC_ASSERT_STATIC(g_out_width, OUT_W >= IN_W + $clog2(NUM_TERMS))

endmodule

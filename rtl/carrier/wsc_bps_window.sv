// =============================================================================
// wsc_bps_window.sv: long window sums with look-ahead and history
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_window
  import wsc_pkg::*;
#(
    parameter int unsigned S        = SYMBOLS_PRODUCT,
    parameter int unsigned GROUP_W  = BPS_DIST_W + 4,
    parameter int unsigned WINDOW_W = GROUP_W + 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    // Valid of the block k - 1 clocks behind the newest one, and of the
    // block due next at k = 0; the block windowed now sits at
    // k = lookahead_blocks(S) + 1
    input  logic [lookahead_blocks(S)+1:0] block_valid_i,
    // Window half-width, one clock ahead of the block windowed
    input  logic [         BPS_HALF_W-1:0] half_i,
    input  logic [            GROUP_W-1:0] group_i      [S/BPS_GROUP][BPS_PHASES],
    output logic [           WINDOW_W-1:0] window_o     [S/BPS_GROUP][BPS_PHASES]
);

  localparam int unsigned GROUPS = S / BPS_GROUP;
  localparam int unsigned LOOKAHEAD = lookahead_blocks(S);
  localparam int unsigned HISTORY = BPS_HALF_MAX;
  localparam int unsigned SPAN = 2 * BPS_HALF_MAX + 1;
  localparam int unsigned PARTS = 3;
  localparam int unsigned PART_TERMS = SPAN / PARTS;
  localparam int unsigned PART_W = GROUP_W + $clog2(PART_TERMS);
  localparam int unsigned PHASE_SPLIT = 4;
  localparam int unsigned SPLIT_PHASES = BPS_PHASES / PHASE_SPLIT;

  logic [GROUP_W-1:0] line_q[LOOKAHEAD][GROUPS][BPS_PHASES];
  logic [GROUP_W-1:0] block[LOOKAHEAD+1][GROUPS][BPS_PHASES];
  logic [LOOKAHEAD:1] ahead_next;
  logic [GROUP_W-1:0] history_d[HISTORY][BPS_PHASES], history_q[HISTORY][BPS_PHASES];
  (* keep *) logic use_q[GROUPS][SPAN][PHASE_SPLIT];
  logic [GROUP_W-1:0] term[GROUPS][SPAN][BPS_PHASES];
  logic [PART_W-1:0] part_d[GROUPS][PARTS][BPS_PHASES], part_q[GROUPS][PARTS][BPS_PHASES];
  logic [WINDOW_W-1:0] window_d[GROUPS][BPS_PHASES], window_q[GROUPS][BPS_PHASES];

  // Groups between a term and the centre of its window
  function automatic int unsigned distance(int unsigned term_index);
    return term_index < BPS_HALF_MAX ? BPS_HALF_MAX - term_index : term_index - BPS_HALF_MAX;
  endfunction

  // A term of a later block counts only if that block arrives in time
  function automatic logic arrived(int position, logic [LOOKAHEAD:1] ahead);
    if (position < int'(GROUPS)) return 1'b1;
    return ahead[position/GROUPS];
  endfunction

  // ===========================================================================
  // Block line
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    line_q[0] <= group_i;
    for (int k = 1; k < LOOKAHEAD; k++) begin
      line_q[k] <= line_q[k-1];
    end
  end

  always_comb begin
    block[0] = group_i;
    for (int k = 1; k <= LOOKAHEAD; k++) begin
      block[k] = line_q[k-1];
    end
  end

  // Future block f counts while every block up to it arrived without a gap.
  // This is decided a clock ahead, from the valid bits that shift into place
  // unless a soft reset clears them.
  always_comb begin
    logic unbroken;
    unbroken = ~clear_i;
    for (int f = 1; f <= LOOKAHEAD; f++) begin
      unbroken = unbroken & block_valid_i[LOOKAHEAD-f];
      ahead_next[f] = unbroken;
    end
  end

  // ===========================================================================
  // History of past groups
  // ===========================================================================

  for (genvar h = 0; h < HISTORY; h++) begin : g_history
    if (h + GROUPS < HISTORY) begin : g_older
      assign history_d[h] = history_q[h+GROUPS];
    end else begin : g_own
      assign history_d[h] = block[LOOKAHEAD][h+GROUPS-HISTORY];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '{default: '0};
    end else if (clear_i) begin
      history_q <= '{default: '0};
    end else if (block_valid_i[LOOKAHEAD+1]) begin
      history_q <= history_d;
    end
  end

  // ===========================================================================
  // Window terms
  // ===========================================================================

  // Whether each term counts, within the half-width and from a block that
  // arrived, is decoded a clock ahead, with copies for every group, term and
  // part of the phases, because the flags gate every bit of the terms. The
  // copies are kept, as synthesis would otherwise join equal registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '{default: '0};
    end else begin
      for (int j = 0; j < GROUPS; j++) begin
        for (int t = 0; t < SPAN; t++) begin
          for (int h = 0; h < PHASE_SPLIT; h++) begin
            use_q[j][t][h] <= 32'(half_i) >= distance(t) &&
                arrived(j + t - BPS_HALF_MAX, ahead_next);
          end
        end
      end
    end
  end

  for (genvar j = 0; j < GROUPS; j++) begin : g_group
    for (genvar t = 0; t < SPAN; t++) begin : g_term
      localparam int OFFSET = t - BPS_HALF_MAX;
      localparam int POSITION = j + OFFSET;

      if (POSITION < 0) begin : g_past
        always_comb begin
          for (int i = 0; i < BPS_PHASES; i++) begin
            term[j][t][i] = use_q[j][t][i/SPLIT_PHASES] ? history_q[HISTORY+POSITION][i] : '0;
          end
        end
      end else if (POSITION < GROUPS) begin : g_own
        always_comb begin
          for (int i = 0; i < BPS_PHASES; i++) begin
            term[j][t][i] = use_q[j][t][i/SPLIT_PHASES] ? block[LOOKAHEAD][POSITION][i] : '0;
          end
        end
      end else begin : g_future
        localparam int unsigned AHEAD = POSITION / GROUPS;
        localparam int unsigned SLOT = POSITION % GROUPS;
        always_comb begin
          for (int i = 0; i < BPS_PHASES; i++) begin
            term[j][t][i] = use_q[j][t][i/SPLIT_PHASES] ? block[LOOKAHEAD-AHEAD][SLOT][i] : '0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Partial sums
  // ===========================================================================

  always_comb begin
    for (int j = 0; j < GROUPS; j++) begin
      for (int p = 0; p < PARTS; p++) begin
        for (int i = 0; i < BPS_PHASES; i++) begin
          part_d[j][p][i] = '0;
          for (int k = 0; k < PART_TERMS; k++) begin
            part_d[j][p][i] = part_d[j][p][i] + PART_W'(term[j][PART_TERMS*p+k][i]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    part_q <= part_d;
  end

  // ===========================================================================
  // Window sums
  // ===========================================================================

  always_comb begin
    for (int j = 0; j < GROUPS; j++) begin
      for (int i = 0; i < BPS_PHASES; i++) begin
        window_d[j][i] = '0;
        for (int p = 0; p < PARTS; p++) begin
          window_d[j][i] = window_d[j][i] + WINDOW_W'(part_q[j][p][i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    window_q <= window_d;
  end

  assign window_o = window_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_whole_groups, S % BPS_GROUP == 0)
  `WSC_ASSERT_STATIC(s_parts, PARTS * PART_TERMS == SPAN)
  `WSC_ASSERT_STATIC(s_phase_split, PHASE_SPLIT * SPLIT_PHASES == BPS_PHASES)
  `WSC_ASSERT_STATIC(s_lookahead, (GROUPS - 1 + BPS_HALF_MAX) / GROUPS <= LOOKAHEAD)
  `WSC_ASSERT_STATIC(s_part_width, PART_TERMS * ((1 << GROUP_W) - 1) < (1 << PART_W))
  `WSC_ASSERT_STATIC(s_window_width, SPAN * ((1 << GROUP_W) - 1) < (1 << WINDOW_W))
  `WSC_ASSERT_KNOWN(a_block_valid_known, block_valid_i, clk_i, rst_ni)
  `WSC_ASSERT(a_half_legal, !block_valid_i[LOOKAHEAD] || half_i <= BPS_HALF_W'(BPS_HALF_MAX),
              clk_i, rst_ni)

endmodule

// =============================================================================
// wsc_false_lock.sv: false-lock search over the differential phase offsets
// =============================================================================

`include "wsc_assert.svh"

module wsc_false_lock
  import wsc_pkg::*;
  import wsc_dpc_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    // Only FORMAT, FLS.PAIRS and FLS.MARGIN are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [     EPOCH_W-1:0] acc_epoch_i,
    input  logic                       hold_i,
    // Pair of the blind error unit, held there at clock p
    input  logic                       pair_valid_i,
    input  pair_t                      pair_i,
    input  format_e                    pair_format_i,
    input  logic    [     EPOCH_W-1:0] pair_epoch_i,
    // Search command and results
    input  logic                       fls_start_i,
    output logic                       fls_busy_o,
    output logic                       fls_done_o,
    output logic    [FLS_OFFSET_W-1:0] fls_best_o,
    output logic                       fls_rotated_o,
    // Rotation request to the control unit
    output logic                       rot_req_valid_o,
    output logic    [ ROT_ANGLE_W-1:0] rot_req_angle_o,
    output logic    [     EPOCH_W-1:0] rot_req_epoch_o
);

  typedef enum logic [1:0] {
    FLS_IDLE    = 2'd0,
    FLS_COLLECT = 2'd1,
    FLS_PICK    = 2'd2
  } fls_state_e;

  localparam logic [FLS_SUM_W-1:0] SUM_MAX = '1;
  localparam int unsigned PICK_W = $clog2(FLS_LEVELS);
  localparam logic [PICK_W-1:0] PICK_LAST = PICK_W'(FLS_LEVELS - 1);

  fls_state_e state_d, state_q;
  logic [PICK_W-1:0] pick_d, pick_q;

  // Stage n holds the pair at clock p + n
  logic [FLS_COUNT_CLK:1] valid_q;
  logic [FLS_COUNT_CLK:1][EPOCH_W-1:0] epoch_q;
  format_e format_q[FLS_COUNT_CLK:1];
  pair_t pair_q;

  logic [FLS_GRID-1:0][FLS_SQUARE_W-1:0] square;

  // Search parameters latched at the start
  logic [FLS_COUNT_W-1:0] pairs_q, count_q;
  logic [FLS_MARGIN_W-1:0] margin_q;
  logic [EPOCH_W-1:0] search_epoch_q;
  format_e search_format_q;

  logic [FLS_GRID-1:0][FLS_SUM_W-1:0] sum_q, tree_in;
  logic [FLS_GRID_W-1:0] best;
  logic [ FLS_SUM_W-1:0] best_sum;

  logic start, restart, count_en, to_pick, decide, rotate;
  logic [FLS_SUM_W-1:0] margin_scaled;
  logic signed [FLS_SUM_W:0] threshold_d, threshold_q;

  logic done_q, rotated_q, rot_valid_q;
  logic [FLS_OFFSET_W-1:0] best_q;
  logic [ROT_ANGLE_W-1:0] rot_angle_q;
  logic [EPOCH_W-1:0] rot_epoch_q;

  // ===========================================================================
  // Input and pair pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      epoch_q <= '0;
      for (int n = 1; n <= FLS_COUNT_CLK; n++) begin
        format_q[n] <= FMT_QPSK;
      end
    end else begin
      valid_q     <= clear_i ? '0 : {valid_q[FLS_COUNT_CLK-1:1], pair_valid_i};
      epoch_q     <= {epoch_q[FLS_COUNT_CLK-1:1], pair_epoch_i};
      format_q[1] <= pair_format_i;
      for (int n = 2; n <= FLS_COUNT_CLK; n++) begin
        format_q[n] <= format_q[n-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_q <= pair_i;
  end

  wsc_fls_grid u_grid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[1]),
      .pair_i  (pair_q),
      .format_i(format_q[1]),
      .square_o(square)
  );

  // ===========================================================================
  // Search control
  // ===========================================================================

  always_comb begin
    start = fls_start_i && !clear_i;
    restart = !start && state_q != FLS_IDLE && acc_epoch_i != search_epoch_q;

    count_en = state_q == FLS_COLLECT && !start && !restart && valid_q[FLS_COUNT_CLK] &&
        epoch_q[FLS_COUNT_CLK] == search_epoch_q && format_q[FLS_COUNT_CLK] == search_format_q &&
        count_q < pairs_q && !hold_i;
    to_pick = state_q == FLS_COLLECT && !start && !restart && count_q == pairs_q;
    decide = state_q == FLS_PICK && !start && !restart && pick_q == PICK_LAST;

    state_d = state_q;
    pick_d = pick_q;
    if (start || restart) begin
      state_d = FLS_COLLECT;
    end else if (to_pick) begin
      state_d = FLS_PICK;
      pick_d  = '0;
    end else if (decide) begin
      state_d = FLS_IDLE;
    end else if (state_q == FLS_PICK) begin
      pick_d = pick_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= FLS_IDLE;
      pick_q          <= '0;
      count_q         <= '0;
      pairs_q         <= '0;
      margin_q        <= '0;
      search_epoch_q  <= '0;
      search_format_q <= FMT_QPSK;
    end else if (clear_i) begin
      state_q <= FLS_IDLE;
      pick_q  <= '0;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      pick_q  <= pick_d;
      if (start) begin
        pairs_q         <= cfg_i.fls_pairs;
        margin_q        <= cfg_i.fls_margin;
        search_format_q <= cfg_i.format;
      end
      if (start || restart) begin
        count_q        <= '0;
        search_epoch_q <= acc_epoch_i;
      end else if (count_en) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Offset sums
  // ===========================================================================

  // Offset f takes grid point f*64/F; sums saturate at 2^32 - 1
  function automatic logic [FLS_SQUARE_W-1:0] offset_square(
      logic [FLS_GRID-1:0][FLS_SQUARE_W-1:0] squares, format_e format, int unsigned f);
    unique case (format)
      FMT_QAM16: return squares[(2*f)%FLS_GRID];
      FMT_QAM64: return squares[f];
      default:   return squares[(4*f)%FLS_GRID];
    endcase
  endfunction

  always_ff @(posedge clk_i) begin
    for (int f = 0; f < FLS_GRID; f++) begin
      if (start || restart) begin
        sum_q[f] <= '0;
      end else if (count_en) begin
        logic [FLS_SUM_W:0] total;
        total = (FLS_SUM_W + 1)'(sum_q[f]) +
            (FLS_SUM_W + 1)'(offset_square(square, search_format_q, f));
        sum_q[f] <= total[FLS_SUM_W] ? SUM_MAX : total[FLS_SUM_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Smallest sum and decision
  // ===========================================================================

  always_comb begin
    for (int f = 0; f < FLS_GRID; f++) begin
      tree_in[f] = (f < fls_offsets(search_format_q)) ? sum_q[f] : SUM_MAX;
    end
  end

  wsc_fls_argmin u_argmin (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (to_pick || state_q == FLS_PICK),
      .sum_i     (tree_in),
      .best_o    (best),
      .best_sum_o(best_sum)
  );

  // The test sum_q[0] - best_sum > margin is taken as best_sum < sum_q[0] -
  // margin, whose right side is held in a register during the pick, so that
  // a single compare follows the last level. The sum at offset 0 is among
  // the candidates, so the difference never wraps.
  always_comb begin
    margin_scaled = FLS_SUM_W'(margin_q) << FLS_MARGIN_SHIFT;
    threshold_d   = $signed({1'b0, sum_q[0]}) - $signed({1'b0, margin_scaled});
    rotate        = $signed({1'b0, best_sum}) < threshold_q;
  end

  always_ff @(posedge clk_i) begin
    threshold_q <= threshold_d;
  end

  function automatic logic [ROT_ANGLE_W-1:0] rotation_angle(logic [FLS_GRID_W-1:0] offset,
                                                            format_e format);
    unique case (format)
      FMT_QAM16: return ROT_ANGLE_W'(offset) << FLS_ROT_SHIFT_QAM16;
      FMT_QAM64: return ROT_ANGLE_W'(offset) << FLS_ROT_SHIFT_QAM64;
      default:   return ROT_ANGLE_W'(offset) << FLS_ROT_SHIFT_QPSK;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= 1'b0;
      rot_valid_q <= 1'b0;
      best_q      <= '0;
      rotated_q   <= 1'b0;
      rot_angle_q <= '0;
      rot_epoch_q <= '0;
    end else if (clear_i) begin
      done_q      <= 1'b0;
      rot_valid_q <= 1'b0;
      best_q      <= '0;
      rotated_q   <= 1'b0;
    end else begin
      done_q      <= decide;
      rot_valid_q <= decide && rotate;
      if (decide) begin
        best_q      <= FLS_OFFSET_W'(best);
        rotated_q   <= rotate;
        rot_angle_q <= rotation_angle(best, search_format_q);
        rot_epoch_q <= search_epoch_q;
      end
    end
  end

  assign fls_busy_o      = state_q != FLS_IDLE;
  assign fls_done_o      = done_q;
  assign fls_best_o      = best_q;
  assign fls_rotated_o   = rotated_q;
  assign rot_req_valid_o = rot_valid_q;
  assign rot_req_angle_o = rot_angle_q;
  assign rot_req_epoch_o = rot_epoch_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_offset_width, FLS_OFFSET_W == FLS_GRID_W)

`ifndef SYNTHESIS
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= start;
    end
  end

  `WSC_ASSERT(a_state_legal, state_q inside {FLS_IDLE, FLS_COLLECT, FLS_PICK}, clk_i, rst_ni)
  `WSC_ASSERT(a_count_bound, state_q == FLS_COLLECT |-> count_q <= pairs_q, clk_i, rst_ni)
  `WSC_ASSERT(a_pick_bound, pick_q <= PICK_LAST, clk_i, rst_ni)
  `WSC_ASSERT(a_done_pulse, done_q |=> !done_q, clk_i, rst_ni)
  `WSC_ASSERT(a_done_idle, done_q |-> state_q == FLS_IDLE, clk_i, rst_ni)
  `WSC_ASSERT(a_rotate_with_done, rot_valid_q |-> done_q && rotated_q, clk_i, rst_ni)
  `WSC_ASSERT(a_best_in_range, done_q |-> int'(best_q) < fls_offsets(search_format_q), clk_i,
              rst_ni)
  `WSC_ASSERT(a_best_not_above_zero, decide |-> best_sum <= sum_q[0], clk_i, rst_ni)
  `WSC_ASSERT(a_busy_after_start, started_q |-> fls_busy_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_start_known, fls_start_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_busy_known, fls_busy_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_rot_known, rot_req_valid_o, clk_i, rst_ni)

  // Sums never wrap: a saturated sum stays saturated until the next start
  for (genvar f = 0; f < FLS_GRID; f++) begin : g_sum_check
    `WSC_ASSERT(
        a_sum_no_wrap,
        $past(count_en, 1) && !$past(start || restart, 1) |-> sum_q[f] >= $past(sum_q[f], 1), clk_i,
        rst_ni)
  end

  `WSC_COVER(rotation_c, rot_valid_q, clk_i, rst_ni)
  `WSC_COVER(no_rotation_c, done_q && !rotated_q, clk_i, rst_ni)
  `WSC_COVER(restart_collect_c, restart && state_q == FLS_COLLECT, clk_i, rst_ni)
  `WSC_COVER(restart_pick_c, restart && state_q == FLS_PICK, clk_i, rst_ni)
  `WSC_COVER(start_busy_c, start && state_q != FLS_IDLE, clk_i, rst_ni)
  `WSC_COVER(held_pair_c, hold_i && state_q == FLS_COLLECT && valid_q[FLS_COUNT_CLK], clk_i, rst_ni)
  `WSC_COVER(saturated_c, state_q == FLS_PICK && sum_q[0] == SUM_MAX, clk_i, rst_ni)
  `WSC_COVER(empty_search_c, to_pick && pairs_q == '0, clk_i, rst_ni)
`endif

endmodule

// =============================================================================
// wsc_false_lock.sv: false-lock search over the differential phase offsets
// =============================================================================

`include "wsc_assert.svh"

module wsc_false_lock
  import wsc_pkg::*;
  import wsc_dpc_pkg::*;
  import wsc_dpc_tables_pkg::*;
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
  localparam int unsigned PICK_W = $clog2(FLS_LEVELS + 1);
  localparam logic [PICK_W-1:0] PICK_LAST = PICK_W'(FLS_LEVELS);
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = FLS_SUM_W - LOW_W;
  localparam int unsigned MASK_COPIES = FLS_SUM_W / 8;

  fls_state_e state_d, state_q;
  logic [PICK_W-1:0] pick_d, pick_q;
  logic busy_q;

  // Stage n holds the pair at clock p + n
  logic [FLS_COUNT_CLK:1] valid_q;
  logic [FLS_COUNT_CLK:1][EPOCH_W-1:0] epoch_q;
  format_e format_q[FLS_COUNT_CLK:1];
  pair_t pair_q;
  logic [DPC_DIFF_W-1:0] angle_q;
  dpc_test_set_t set_q;

  logic [FLS_GRID-1:0][FLS_SQUARE_W-1:0] square;

  // Search parameters latched at the start
  logic [FLS_COUNT_W-1:0] pairs_q, pairs_last_q, count_q;
  logic [FLS_MARGIN_W-1:0] margin_q;
  logic [EPOCH_W-1:0] search_epoch_q;
  format_e search_format_q;

  // Offsets of the format of the search, loaded with search_format_q
  logic [FLS_GRID-1:0] offset_used_q;

  logic [FLS_GRID-1:0][LOW_W-1:0] low_q;
  logic [FLS_GRID-1:0][HIGH_W-1:0] high_q;
  logic [FLS_GRID-1:0] carry_q, saturated_q;
  // Sums with the pair's squares and without them, kept apart so that the
  // ports of the clock only pick one of them
  (* keep *) logic [FLS_GRID-1:0][LOW_W:0] low_counted;
  (* keep *) logic [FLS_GRID-1:0][HIGH_W:0] high_counted, high_settled;
  // Set for a sum that enters the pick as 2^32 - 1, once for every byte
  (* keep *) logic [FLS_GRID-1:0][MASK_COPIES-1:0] masked_q;
  logic [FLS_GRID-1:0][FLS_SUM_W-1:0] tree_in;
  logic [FLS_SUM_W-1:0] sum_zero;
  logic [FLS_GRID_W-1:0] best;
  logic [FLS_SUM_W-1:0] best_sum;

  logic start, restart, format_restart, count_en, to_pick, decide, rotate;
  // Format that a start or a format restart loads into the search
  format_e format_load;
  logic ready_next;
  // Pair of the next clock counts unless a port stops it, once per sum
  (* keep *) logic [FLS_GRID-1:0] count_ready_q;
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

  // The test phases of the pair are read from the table in a clock of
  // their own, p + 1
  always_ff @(posedge clk_i) begin
    pair_q  <= pair_i;
    angle_q <= pair_q.angle[DPC_DIFF_W-1:0];
    set_q   <= DPC_TEST_SET[format_q[1]][pair_q.ring[0]][pair_q.ring[1]];
  end

  wsc_fls_grid u_grid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[2]),
      .angle_i (angle_q),
      .set_i   (set_q),
      .format_i(format_q[2]),
      .square_o(square)
  );

  // ===========================================================================
  // Search control
  // ===========================================================================

  always_comb begin
    start = fls_start_i && !clear_i;
    format_restart = !start && state_q != FLS_IDLE && valid_q[FLS_COUNT_CLK] &&
        format_q[FLS_COUNT_CLK] != search_format_q;
    restart = format_restart ||
        (!start && state_q != FLS_IDLE && acc_epoch_i != search_epoch_q);
    format_load = start ? cfg_i.format : format_q[FLS_COUNT_CLK];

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

  // The terms of count_en that no port of the clock decides are formed a
  // clock ahead, from the next state of every register they read, and held
  // in a copy for each sum. They gate the squares into the adders, and the
  // ports act only on the enable of the sums.
  // As n never exceeds K, n < K is n != K, and n + 1 < K after a counted
  // pair is n != K - 1, so both compares are formed ahead of the ports.
  always_comb begin
    logic below_next;
    logic [EPOCH_W-1:0] epoch_next;
    format_e format_next;
    if (start || restart) begin
      below_next = (start ? cfg_i.fls_pairs : pairs_q) != '0;
    end else if (count_en) begin
      below_next = count_q != pairs_last_q;
    end else begin
      below_next = count_q != pairs_q;
    end
    epoch_next = (start || restart) ? acc_epoch_i : search_epoch_q;
    format_next = (start || format_restart) ? format_load : search_format_q;
    ready_next = !clear_i && state_d == FLS_COLLECT && valid_q[FLS_COUNT_CLK-1] &&
        epoch_q[FLS_COUNT_CLK-1] == epoch_next && format_q[FLS_COUNT_CLK-1] == format_next &&
        below_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_ready_q <= '0;
    end else begin
      count_ready_q <= {FLS_GRID{ready_next}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= FLS_IDLE;
      busy_q          <= 1'b0;
      pick_q          <= '0;
      count_q         <= '0;
      pairs_q         <= '0;
      pairs_last_q    <= '1;
      margin_q        <= '0;
      search_epoch_q  <= '0;
      search_format_q <= FMT_QPSK;
      for (int f = 0; f < FLS_GRID; f++) begin
        offset_used_q[f] <= f < fls_offsets(FMT_QPSK);
      end
    end else if (clear_i) begin
      state_q <= FLS_IDLE;
      busy_q  <= 1'b0;
      pick_q  <= '0;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      busy_q  <= state_d != FLS_IDLE;
      pick_q  <= pick_d;
      if (start) begin
        pairs_q      <= cfg_i.fls_pairs;
        pairs_last_q <= cfg_i.fls_pairs - 1'b1;
        margin_q     <= cfg_i.fls_margin;
      end
      if (start || format_restart) begin
        search_format_q <= format_load;
        for (int f = 0; f < FLS_GRID; f++) begin
          offset_used_q[f] <= f < fls_offsets(format_load);
        end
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

  // The grid gives the squares in the order of the offsets of the pair's
  // format, which is that of the search whenever the pair counts.
  // Each sum is held as a lower and an upper half, and the carry out of the
  // lower half is added to the upper half in the next clock, so that no
  // adder spans a whole sum. The pick starts one clock after the last pair
  // is counted, when every carry has been added. A sum wraps, and a sticky
  // flag marks the carry out of its upper half: a saturated sum reads as
  // 2^32 - 1. masked_q marks the sums that enter the pick as 2^32 - 1, the
  // saturated ones and the offsets beyond those of the format.
  always_comb begin
    for (int f = 0; f < FLS_GRID; f++) begin
      logic [FLS_SQUARE_W-1:0] added;
      added = count_ready_q[f] ? square[f] : '0;
      low_counted[f] = (LOW_W + 1)'(low_q[f]) + (LOW_W + 1)'(added[LOW_W-1:0]);
      high_counted[f] = (HIGH_W + 1)'(high_q[f]) +
          (HIGH_W + 1)'(added[FLS_SQUARE_W-1:LOW_W]) + (HIGH_W + 1)'(carry_q[f]);
      high_settled[f] = (HIGH_W + 1)'(high_q[f]) + (HIGH_W + 1)'(carry_q[f]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int f = 0; f < FLS_GRID; f++) begin
      if (start || restart) begin
        logic used;
        used = (start || format_restart) ? f < fls_offsets(format_load) : offset_used_q[f];
        low_q[f]       <= '0;
        high_q[f]      <= '0;
        carry_q[f]     <= 1'b0;
        saturated_q[f] <= 1'b0;
        masked_q[f]    <= {MASK_COPIES{!used}};
      end else begin
        logic [HIGH_W:0] high;
        high = count_en ? high_counted[f] : high_settled[f];
        if (count_en) begin
          low_q[f]   <= low_counted[f][LOW_W-1:0];
          carry_q[f] <= low_counted[f][LOW_W];
        end else begin
          carry_q[f] <= 1'b0;
        end
        high_q[f]      <= high[HIGH_W-1:0];
        saturated_q[f] <= saturated_q[f] || high[HIGH_W];
        masked_q[f]    <= {MASK_COPIES{!offset_used_q[f] || saturated_q[f] || high[HIGH_W]}};
      end
    end
  end

  assign sum_zero = saturated_q[0] ? SUM_MAX : {high_q[0], low_q[0]};

  // ===========================================================================
  // Smallest sum and decision
  // ===========================================================================

  always_comb begin
    for (int f = 0; f < FLS_GRID; f++) begin
      logic [FLS_SUM_W-1:0] value;
      value = {high_q[f], low_q[f]};
      for (int c = 0; c < MASK_COPIES; c++) begin
        tree_in[f][8*c+:8] = masked_q[f][c] ? 8'hFF : value[8*c+:8];
      end
    end
  end

  wsc_fls_argmin u_argmin (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (state_q == FLS_PICK),
      .sum_i     (tree_in),
      .best_o    (best),
      .best_sum_o(best_sum)
  );

  // The test sum_zero - best_sum > margin is taken as best_sum < sum_zero -
  // margin, whose right side is held in a register during the pick, so that
  // a single compare follows the last level. The sum at offset 0 is among
  // the candidates, so the difference never wraps.
  always_comb begin
    margin_scaled = FLS_SUM_W'(margin_q) << FLS_MARGIN_SHIFT;
    threshold_d   = $signed({1'b0, sum_zero}) - $signed({1'b0, margin_scaled});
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

  assign fls_busy_o      = busy_q;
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
  `WSC_ASSERT_STATIC(g_sum_split, FLS_SQUARE_W > LOW_W && FLS_SUM_W > FLS_SQUARE_W)
  `WSC_ASSERT_STATIC(g_pick_clocks, FLS_PICK_LAT == FLS_LEVELS + 2)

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
  `WSC_ASSERT(a_count_never_above, count_q <= pairs_q, clk_i, rst_ni)
  `WSC_ASSERT(a_pick_bound, pick_q <= PICK_LAST, clk_i, rst_ni)
  `WSC_ASSERT(a_done_pulse, done_q |=> !done_q, clk_i, rst_ni)
  `WSC_ASSERT(a_done_idle, done_q |-> state_q == FLS_IDLE, clk_i, rst_ni)
  `WSC_ASSERT(a_rotate_with_done, rot_valid_q |-> done_q && rotated_q, clk_i, rst_ni)
  `WSC_ASSERT(a_best_in_range, done_q |-> int'(best_q) < fls_offsets(search_format_q), clk_i,
              rst_ni)
  `WSC_ASSERT(a_best_not_above_zero, decide |-> best_sum <= sum_zero, clk_i, rst_ni)
  `WSC_ASSERT(a_busy_after_start, started_q |-> fls_busy_o, clk_i, rst_ni)
  `WSC_ASSERT(a_busy_state, fls_busy_o == (state_q != FLS_IDLE), clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_start_known, fls_start_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_busy_known, fls_busy_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_rot_known, rot_req_valid_o, clk_i, rst_ni)

  // Sums with the carry still to be added
  logic [FLS_GRID-1:0][FLS_SUM_W-1:0] sum_exact;

  always_comb begin
    for (int f = 0; f < FLS_GRID; f++) begin
      logic [FLS_SUM_W:0] total;
      total = (FLS_SUM_W + 1)'({high_q[f], low_q[f]}) + ((FLS_SUM_W + 1)'(carry_q[f]) << LOW_W);
      sum_exact[f] = (saturated_q[f] || total[FLS_SUM_W]) ? SUM_MAX : total[FLS_SUM_W-1:0];
    end
  end

  // Sums never wrap: a saturated sum stays saturated until the next start
  for (genvar f = 0; f < FLS_GRID; f++) begin : g_sum_check
    `WSC_ASSERT(a_sum_no_wrap,
                $past(
                    count_en, 1
                ) && !$past(
                    start || restart, 1
                ) |-> sum_exact[f] >= $past(
                    sum_exact[f], 1
                ),
                clk_i, rst_ni)
  end
  `WSC_ASSERT(a_pick_settled, state_q == FLS_PICK |-> carry_q == '0, clk_i, rst_ni)

  // The terms of count_en formed a clock ahead
  logic count_ready;
  assign count_ready = state_q == FLS_COLLECT && valid_q[FLS_COUNT_CLK] &&
      epoch_q[FLS_COUNT_CLK] == search_epoch_q && format_q[FLS_COUNT_CLK] == search_format_q &&
      count_q < pairs_q;

  `WSC_ASSERT(a_ready_ahead, count_ready_q == {FLS_GRID{count_ready}}, clk_i, rst_ni)
  `WSC_ASSERT(a_count_en_ready, count_en |-> count_ready_q[0], clk_i, rst_ni)

  // The sums of a search hold the pairs of one format
  format_e counted_format_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_format_q <= FMT_QPSK;
    end else if (count_en) begin
      counted_format_q <= format_q[FLS_COUNT_CLK];
    end
  end

  `WSC_ASSERT(a_one_format_counted,
              count_en && count_q != '0 |-> format_q[FLS_COUNT_CLK] == counted_format_q, clk_i,
              rst_ni)
  `WSC_ASSERT(a_format_restart_loads,
              format_restart && !clear_i |=> (search_format_q == $past(format_load)) &&
                  (count_q == FLS_COUNT_W'(0)) && (state_q == FLS_COLLECT),
              clk_i, rst_ni)

  `WSC_COVER(rotation_c, rot_valid_q, clk_i, rst_ni)
  `WSC_COVER(format_restart_collect_c, format_restart && state_q == FLS_COLLECT && count_q != '0,
             clk_i, rst_ni)
  `WSC_COVER(format_restart_pick_c, format_restart && state_q == FLS_PICK, clk_i, rst_ni)
  `WSC_COVER(no_rotation_c, done_q && !rotated_q, clk_i, rst_ni)
  `WSC_COVER(restart_collect_c, restart && state_q == FLS_COLLECT, clk_i, rst_ni)
  `WSC_COVER(restart_pick_c, restart && state_q == FLS_PICK, clk_i, rst_ni)
  `WSC_COVER(start_busy_c, start && state_q != FLS_IDLE, clk_i, rst_ni)
  `WSC_COVER(held_pair_c, hold_i && state_q == FLS_COLLECT && valid_q[FLS_COUNT_CLK], clk_i, rst_ni)
  `WSC_COVER(saturated_c, state_q == FLS_PICK && sum_zero == SUM_MAX, clk_i, rst_ni)
  `WSC_COVER(empty_search_c, to_pick && pairs_q == '0, clk_i, rst_ni)
`endif

endmodule

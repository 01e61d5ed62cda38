// =============================================================================
// wsc_pilot_hunt.sv: sync-word hunt, frame lock and duplicate detection
// =============================================================================

`include "wsc_assert.svh"

module wsc_pilot_hunt
  import wsc_pkg::*;
  import wsc_pilot_pkg::*;
  import wsc_pilot_table_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    // Only the lock, unlock and duplicate counts are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               valid_i,
    input  logic [FRAME_SYM_W-1:0]             index_i,
    input  logic [    NUM_POL-1:0][S-1:0][1:0] quadrant_i,
    input  logic [    EPOCH_W-1:0]             epoch_i,
    input  logic signed [NUM_POL-1:0][SHIFT_W-1:0] shift_i,
    output logic                               lock_o,
    output logic                               swap_o,
    output logic [FRAME_SYM_W-1:0]             align_o,
    output logic                               skew_valid_o,
    output logic signed [SKEW_W-1:0]           skew_o,
    output logic [    EPOCH_W-1:0]             skew_epoch_o,
    output logic                               ev_lock_o,
    output logic                               ev_unlock_o,
    output logic                               ev_duplicate_o
);

  localparam int unsigned INDEX_W = FRAME_SYM_W;
  localparam int unsigned PERIOD_W = INDEX_W - PILOT_POS_W;
  localparam int unsigned SLOT_W = $clog2(S);
  localparam int unsigned HISTORY_W = 2 * (SYNC_PILOTS + 1);
  localparam int unsigned WORD_W = 2 * SYNC_PILOTS;
  localparam int unsigned FRAME_BLOCKS = frame_blocks(S);
  localparam int unsigned AGE_LIMIT = FRAME_BLOCKS + 2;
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);
  localparam int unsigned SINCE_W = $clog2(FRAME_BLOCKS + 1);
  localparam logic [SINCE_W-1:0] SINCE_NONE = SINCE_W'(FRAME_BLOCKS);
  localparam logic [SINCE_W-1:0] SINCE_HALF = SINCE_W'(FRAME_BLOCKS / 2);
  localparam int unsigned WORD_X = 0;
  localparam int unsigned WORD_Y = 1;
  localparam logic signed [INDEX_W-1:0] SKEW_LOW = -INDEX_W'(1 << (SKEW_W - 2));
  localparam logic signed [INDEX_W-1:0] SKEW_HIGH = INDEX_W'((1 << (SKEW_W - 2)) - 1);

  typedef logic signed [NUM_POL-1:0][SHIFT_W-1:0] row_shift_t;

  typedef logic [PILOT_SPACING-1:0] position_set_t;

  // Candidate histories, oldest quadrant in bits 1:0
  logic [HISTORY_W-1:0] history_q[NUM_POL][PILOT_SPACING];
  position_set_t update;

  // Match step
  logic match_valid_q;
  logic [PERIOD_W-1:0] match_period_q;
  position_set_t match_update_q;
  logic [EPOCH_W-1:0] match_epoch_q;
  row_shift_t match_shift_q;

  // Decision step
  logic decide_valid_q;
  logic [PERIOD_W-1:0] decide_period_q;
  position_set_t decide_update_q;
  logic [EPOCH_W-1:0] decide_epoch_q;
  row_shift_t decide_shift_q;
  position_set_t hit_q[2][NUM_POL];

  // Hunt state
  logic lock_d, lock_q;
  logic swap_d, swap_q;
  logic kind_d, kind_q;
  logic [INDEX_W-1:0] align_d, align_q;
  pilot_count_t frames_d, frames_q;
  pilot_count_t bad_d, bad_q;
  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] index;
  } seen_t;

  logic [1:0][NUM_POL-1:0] lane_hit;
  seen_t [1:0][NUM_POL-1:0] seen_d, seen_q;
  logic [1:0][NUM_POL-1:0][SINCE_W-1:0] since_d, since_q;
  pilot_count_t duplicates_d, duplicates_q;
  logic [AGE_W-1:0] age_d, age_q;
  logic ev_lock_d, ev_lock_q;
  logic ev_unlock_d, ev_unlock_q;
  logic ev_duplicate_d, ev_duplicate_q;

  // Lane trackers and skew report
  logic [EPOCH_W-1:0] last_epoch_q;
  logic [NUM_POL-1:0][INDEX_W-1:0] lane_pos_d, lane_pos_q;
  logic [NUM_POL-1:0] lane_word_d, lane_word_q;
  pilot_count_t [NUM_POL-1:0] lane_count_d, lane_count_q;
  logic [NUM_POL-1:0] lane_seen_d, lane_seen_q;
  logic skew_valid_d, skew_valid_q;
  logic signed [SKEW_W-1:0] skew_d, skew_q;
  logic [EPOCH_W-1:0] skew_epoch_q;

  function automatic logic [WORD_W-1:0] diff_word(logic [HISTORY_W-1:0] history);
    logic [WORD_W-1:0] word;
    for (int i = 0; i < SYNC_PILOTS; i++) begin
      word[2*i+:2] = history[2*(i+1)+:2] - history[2*i+:2];
    end
    return word;
  endfunction

  // ===========================================================================
  // Candidate histories
  // ===========================================================================

  always_comb begin
    for (int c = 0; c < PILOT_SPACING; c++) begin
      update[c] = valid_i &&
          PILOT_POS_W'(c / S) == PILOT_POS_W'(index_i[PILOT_POS_W-1:0] >> SLOT_W);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NUM_POL; l++) begin
        for (int c = 0; c < PILOT_SPACING; c++) begin
          history_q[l][c] <= '0;
        end
      end
    end else if (clear_i) begin
      for (int l = 0; l < NUM_POL; l++) begin
        for (int c = 0; c < PILOT_SPACING; c++) begin
          history_q[l][c] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < NUM_POL; l++) begin
        for (int c = 0; c < PILOT_SPACING; c++) begin
          if (update[c]) begin
            history_q[l][c] <= {quadrant_i[l][c%S], history_q[l][c][HISTORY_W-1:2]};
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_valid_q  <= 1'b0;
      match_period_q <= '0;
      match_update_q <= '0;
      match_epoch_q  <= '0;
      match_shift_q  <= '0;
    end else if (clear_i) begin
      match_valid_q  <= 1'b0;
      match_period_q <= '0;
      match_update_q <= '0;
      match_epoch_q  <= '0;
      match_shift_q  <= '0;
    end else begin
      match_valid_q  <= valid_i;
      match_period_q <= index_i[INDEX_W-1:PILOT_POS_W];
      match_update_q <= update;
      match_epoch_q  <= epoch_i;
      match_shift_q  <= shift_i;
    end
  end

  // ===========================================================================
  // Sync-word match
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_valid_q  <= 1'b0;
      decide_period_q <= '0;
      decide_update_q <= '0;
      decide_epoch_q  <= '0;
      decide_shift_q  <= '0;
      hit_q           <= '{default: '0};
    end else if (clear_i) begin
      decide_valid_q  <= 1'b0;
      decide_period_q <= '0;
      decide_update_q <= '0;
      decide_epoch_q  <= '0;
      decide_shift_q  <= '0;
      hit_q           <= '{default: '0};
    end else begin
      decide_valid_q  <= match_valid_q;
      decide_period_q <= match_period_q;
      decide_update_q <= match_update_q;
      decide_epoch_q  <= match_epoch_q;
      decide_shift_q  <= match_shift_q;
      for (int l = 0; l < NUM_POL; l++) begin
        for (int c = 0; c < PILOT_SPACING; c++) begin
          hit_q[WORD_X][l][c] <= match_update_q[c] && diff_word(history_q[l][c]) == SYNC_WORD_X;
          hit_q[WORD_Y][l][c] <= match_update_q[c] && diff_word(history_q[l][c]) == SYNC_WORD_Y;
        end
      end
    end
  end

  // ===========================================================================
  // Tracker, lock and swap
  // ===========================================================================

  position_set_t pair;
  position_set_t swapped;
  logic expected;
  logic any_pair;
  logic [PILOT_POS_W-1:0] first_pair;

  logic epoch_change;
  logic [NUM_POL-1:0][INDEX_W-1:0] lane_moved;
  logic adopt;
  logic kind_now;
  logic [INDEX_W-1:0] align_now;
  pilot_count_t frames_now;

  // A new epoch moves each tracked lane by the shift of its row. Lanes that
  // meet on different words become the tracked pair without a new hunt.
  always_comb begin
    epoch_change = decide_valid_q && decide_epoch_q != last_epoch_q;
    for (int l = 0; l < NUM_POL; l++) begin
      lane_moved[l] = lane_pos_q[l];
      if (epoch_change && lane_count_q[l] != '0) begin
        lane_moved[l] = lane_pos_q[l] + INDEX_W'($signed(decide_shift_q[l]));
      end
    end
    adopt = epoch_change && !lock_q && lane_count_q[0] != '0 && lane_count_q[1] != '0 &&
        lane_word_q[0] != lane_word_q[1] && lane_moved[0] == lane_moved[1] &&
        decide_shift_q != '0;
    align_now  = adopt ? lane_moved[0] : align_q;
    kind_now   = adopt ? lane_word_q[0] : kind_q;
    frames_now = frames_q;
    if (adopt) begin
      frames_now = (lane_count_q[0] < lane_count_q[1]) ? lane_count_q[0] : lane_count_q[1];
    end
  end

  always_comb begin
    for (int c = 0; c < PILOT_SPACING; c++) begin
      swapped[c] = hit_q[WORD_Y][0][c] && hit_q[WORD_X][1][c];
      pair[c]    = (hit_q[WORD_X][0][c] && hit_q[WORD_Y][1][c]) || swapped[c];
    end

    expected = decide_update_q[align_now[PILOT_POS_W-1:0]] &&
        decide_period_q == align_now[INDEX_W-1:PILOT_POS_W];

    any_pair = |pair;
    first_pair = '0;
    for (int c = PILOT_SPACING - 1; c >= 0; c--) begin
      if (pair[c]) begin
        first_pair = PILOT_POS_W'(c);
      end
    end
  end

  always_comb begin
    lock_d      = lock_q;
    swap_d      = swap_q;
    kind_d      = kind_now;
    align_d     = align_now;
    frames_d    = frames_now;
    bad_d       = bad_q;
    ev_lock_d   = 1'b0;
    ev_unlock_d = 1'b0;

    if (decide_valid_q && !lock_q) begin
      if (frames_now != '0 && expected) begin
        if (pair[align_now[PILOT_POS_W-1:0]] &&
            swapped[align_now[PILOT_POS_W-1:0]] == kind_now) begin
          frames_d = count_up(frames_now);
        end else begin
          frames_d = '0;
        end
      end

      if (frames_d == '0 && any_pair) begin
        align_d  = {decide_period_q, first_pair};
        kind_d   = swapped[first_pair];
        frames_d = pilot_count_t'(1);
      end

      if (frames_d >= at_least_one(cfg_i.pilot_lock_frames)) begin
        lock_d    = 1'b1;
        swap_d    = kind_d;
        bad_d     = '0;
        ev_lock_d = 1'b1;
      end
    end else if (decide_valid_q && expected) begin
      if (pair[align_q[PILOT_POS_W-1:0]]) begin
        bad_d  = '0;
        swap_d = swapped[align_q[PILOT_POS_W-1:0]];
      end else if (count_up(bad_q) >= at_least_one(cfg_i.pilot_unlock_frames)) begin
        lock_d      = 1'b0;
        swap_d      = 1'b0;
        frames_d    = '0;
        bad_d       = '0;
        ev_unlock_d = 1'b1;
      end else begin
        bad_d = count_up(bad_q);
      end
    end
  end

  // ===========================================================================
  // Lane trackers and skew report
  // ===========================================================================

  logic signed [INDEX_W-1:0] lane_distance;

  always_comb begin
    for (int l = 0; l < NUM_POL; l++) begin
      logic lane_expected;
      logic [PILOT_POS_W-1:0] first;
      logic first_word;
      lane_pos_d[l]   = lane_moved[l];
      lane_word_d[l]  = lane_word_q[l];
      lane_count_d[l] = lane_count_q[l];
      lane_seen_d[l]  = lane_seen_q[l] && !epoch_change;
      lane_expected = decide_update_q[lane_moved[l][PILOT_POS_W-1:0]] &&
          decide_period_q == lane_moved[l][INDEX_W-1:PILOT_POS_W];
      if (lane_count_q[l] != '0 && lane_expected) begin
        if (hit_q[lane_word_q[l]][l][lane_moved[l][PILOT_POS_W-1:0]]) begin
          lane_count_d[l] = count_up(lane_count_q[l]);
          lane_seen_d[l]  = 1'b1;
        end else begin
          lane_count_d[l] = '0;
        end
      end
      first = '0;
      first_word = 1'b0;
      for (int c = PILOT_SPACING - 1; c >= 0; c--) begin
        if (hit_q[WORD_X][l][c] || hit_q[WORD_Y][l][c]) begin
          first = PILOT_POS_W'(c);
          first_word = hit_q[WORD_Y][l][c];
        end
      end
      if (lane_count_d[l] == '0 && (|(hit_q[WORD_X][l] | hit_q[WORD_Y][l]))) begin
        lane_pos_d[l]   = {decide_period_q, first};
        lane_word_d[l]  = first_word;
        lane_count_d[l] = pilot_count_t'(1);
        lane_seen_d[l]  = 1'b1;
      end
    end

    lane_distance = $signed(lane_pos_d[1] - lane_pos_d[0]);
    // A report needs both syncs seen again under the current epoch, since a
    // load or re-initialization can move an output without a shift
    skew_valid_d = !lock_d && (&lane_seen_d) &&
        lane_count_d[0] >= at_least_one(cfg_i.pilot_lock_frames) &&
        lane_count_d[1] >= at_least_one(cfg_i.pilot_lock_frames) &&
        lane_word_d[0] != lane_word_d[1] && lane_distance != '0 &&
        lane_distance >= SKEW_LOW && lane_distance <= SKEW_HIGH;
    skew_d = skew_valid_d ? lane_distance[SKEW_W-1:0] : '0;
  end

  // ===========================================================================
  // Duplicate sync words
  // ===========================================================================

  logic duplicate;

  // Random data matches a sync word in one lane about once in eight frames,
  // so a lane hit counts only where the same lane saw the same word at the
  // same received symbol index one or more frames before. A repeating hit
  // holds its index against stray matches for a frame.
  always_comb begin
    seen_d = seen_q;
    for (int w = 0; w < 2; w++) begin
      for (int l = 0; l < NUM_POL; l++) begin
        logic [PILOT_POS_W-1:0] first;
        first = '0;
        for (int c = PILOT_SPACING - 1; c >= 0; c--) begin
          if (hit_q[w][l][c]) begin
            first = PILOT_POS_W'(c);
          end
        end
        lane_hit[w][l] = |hit_q[w][l] && seen_q[w][l].valid &&
            seen_q[w][l].index == {decide_period_q, first};
        if (|hit_q[w][l] && since_q[w][l] == SINCE_NONE) begin
          seen_d[w][l].valid = 1'b1;
          seen_d[w][l].index = {decide_period_q, first};
        end
      end
    end

    // One detection per frame at any offset: a lane 1 hit pairs with a lane
    // 0 hit up to half a frame back, a lane 0 hit with a lane 1 hit less
    // than half a frame back
    duplicate = 1'b0;
    since_d   = since_q;
    for (int w = 0; w < 2; w++) begin
      if ((lane_hit[w][0] && lane_hit[w][1]) ||
          (lane_hit[w][1] && since_q[w][0] < SINCE_HALF) ||
          (lane_hit[w][0] && since_q[w][1] < SINCE_HALF - SINCE_W'(1))) begin
        duplicate = 1'b1;
      end
      for (int l = 0; l < NUM_POL; l++) begin
        if (lane_hit[w][l]) begin
          since_d[w][l] = '0;
        end else if (since_q[w][l] != SINCE_NONE) begin
          since_d[w][l] = since_q[w][l] + SINCE_W'(1);
        end
      end
    end

    // A duplicate one frame after the last one, give or take a block,
    // continues the run, so stray single-lane matches do not chain
    duplicates_d   = duplicates_q;
    age_d          = age_q;
    ev_duplicate_d = 1'b0;
    if (decide_valid_q) begin
      if (duplicate) begin
        age_d = '0;
        if (age_q >= AGE_W'(FRAME_BLOCKS - 2) && age_q <= AGE_W'(FRAME_BLOCKS)) begin
          duplicates_d = count_up(duplicates_q);
        end else begin
          duplicates_d = pilot_count_t'(1);
        end
        if (duplicates_d >= at_least_one(cfg_i.pilot_dup_frames)) begin
          duplicates_d   = '0;
          ev_duplicate_d = 1'b1;
        end
      end else if (age_q != AGE_W'(AGE_LIMIT)) begin
        age_d = age_q + AGE_W'(1);
      end
    end
  end

  // ===========================================================================
  // State registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q         <= 1'b0;
      swap_q         <= 1'b0;
      kind_q         <= 1'b0;
      align_q        <= '0;
      frames_q       <= '0;
      bad_q          <= '0;
      since_q        <= {2 * NUM_POL{SINCE_NONE}};
      seen_q         <= '0;
      duplicates_q   <= '0;
      age_q          <= AGE_W'(AGE_LIMIT);
      ev_lock_q      <= 1'b0;
      ev_unlock_q    <= 1'b0;
      ev_duplicate_q <= 1'b0;
      last_epoch_q   <= '0;
      lane_pos_q     <= '0;
      lane_word_q    <= '0;
      lane_count_q   <= '0;
      lane_seen_q    <= '0;
      skew_valid_q   <= 1'b0;
      skew_q         <= '0;
      skew_epoch_q   <= '0;
    end else if (clear_i) begin
      lock_q         <= 1'b0;
      swap_q         <= 1'b0;
      kind_q         <= 1'b0;
      align_q        <= '0;
      frames_q       <= '0;
      bad_q          <= '0;
      since_q        <= {2 * NUM_POL{SINCE_NONE}};
      seen_q         <= '0;
      duplicates_q   <= '0;
      age_q          <= AGE_W'(AGE_LIMIT);
      ev_lock_q      <= 1'b0;
      ev_unlock_q    <= 1'b0;
      ev_duplicate_q <= 1'b0;
      last_epoch_q   <= '0;
      lane_pos_q     <= '0;
      lane_word_q    <= '0;
      lane_count_q   <= '0;
      lane_seen_q    <= '0;
      skew_valid_q   <= 1'b0;
      skew_q         <= '0;
      skew_epoch_q   <= '0;
    end else begin
      lock_q         <= lock_d;
      swap_q         <= swap_d;
      kind_q         <= kind_d;
      align_q        <= align_d;
      frames_q       <= frames_d;
      bad_q          <= bad_d;
      duplicates_q   <= duplicates_d;
      age_q          <= age_d;
      ev_lock_q      <= ev_lock_d;
      ev_unlock_q    <= ev_unlock_d;
      ev_duplicate_q <= ev_duplicate_d;
      if (decide_valid_q) begin
        since_q      <= since_d;
        seen_q       <= seen_d;
        last_epoch_q <= decide_epoch_q;
        lane_pos_q   <= lane_pos_d;
        lane_word_q  <= lane_word_d;
        lane_count_q <= lane_count_d;
        lane_seen_q  <= lane_seen_d;
        skew_valid_q <= skew_valid_d;
        skew_q       <= skew_d;
        skew_epoch_q <= decide_epoch_q;
      end
    end
  end

  assign lock_o         = lock_q;
  assign swap_o         = swap_q;
  assign align_o        = align_q;
  assign skew_valid_o   = skew_valid_q;
  assign skew_o         = skew_q;
  assign skew_epoch_o   = skew_epoch_q;
  assign ev_lock_o      = ev_lock_q;
  assign ev_unlock_o    = ev_unlock_q;
  assign ev_duplicate_o = ev_duplicate_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_symbols, S <= PILOT_SPACING && (PILOT_SPACING % S) == 0)
  `WSC_ASSERT_STATIC(s_sync_words_differ, SYNC_WORD_X != SYNC_WORD_Y)
  `WSC_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_state_known, {lock_q, swap_q, align_q, frames_q, bad_q, duplicates_q, age_q},
                    clk_i, rst_ni)
  `WSC_ASSERT(a_swap_needs_lock, swap_q |-> lock_q, clk_i, rst_ni)
  `WSC_ASSERT(a_update_one_block, $countones(update) == (valid_i ? S : 0), clk_i, rst_ni)
  `WSC_ASSERT(
      a_hits_in_block,
      ((hit_q[WORD_X][0] | hit_q[WORD_X][1] | hit_q[WORD_Y][0] | hit_q[WORD_Y][1]) & ~decide_update_q) == '0,
      clk_i, rst_ni)
  `WSC_ASSERT(
      a_lane_one_word,
      (hit_q[WORD_X][0] & hit_q[WORD_Y][0]) == '0 && (hit_q[WORD_X][1] & hit_q[WORD_Y][1]) == '0,
      clk_i, rst_ni)
  `WSC_ASSERT(a_events_exclusive, !(ev_lock_q && ev_unlock_q), clk_i, rst_ni)
  `WSC_ASSERT(a_lock_event, ev_lock_q |-> lock_q, clk_i, rst_ni)
  `WSC_ASSERT(a_unlock_event, ev_unlock_q |-> !lock_q, clk_i, rst_ni)
  `WSC_ASSERT(a_age_range, age_q <= AGE_W'(AGE_LIMIT), clk_i, rst_ni)
  `WSC_ASSERT(a_skew_without_lock, skew_valid_q |-> !lock_q && skew_q != '0, clk_i, rst_ni)
  `WSC_ASSERT(a_adopt_unlocked, adopt |-> !lock_q && decide_valid_q, clk_i, rst_ni)

endmodule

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
    input  delay_report_t                      delay_i,
    input  logic                               op_applied_i,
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

  typedef logic [PILOT_SPACING-1:0] position_set_t;

  // Candidate histories, oldest quadrant in bits 1:0
  logic [HISTORY_W-1:0] history_q[NUM_POL][PILOT_SPACING];
  logic [HISTORY_W-1:0] history_moved[NUM_POL][PILOT_SPACING];
  position_set_t update;

  // Match step
  logic match_valid_q;
  logic [PERIOD_W-1:0] match_period_q;
  position_set_t match_update_q;
  logic [EPOCH_W-1:0] match_epoch_q;
  delay_report_t match_delay_q;

  // Decision step
  logic decide_valid_q;
  logic [PERIOD_W-1:0] decide_period_q;
  position_set_t decide_update_q;
  logic [EPOCH_W-1:0] decide_epoch_q;
  delay_report_t decide_delay_q;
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

  // Move with the delay report of the block, ahead of its own candidates.
  // A later output repeats its last symbols at the positions that follow
  // the block start, so those histories give back their newest entry.
  always_comb begin
    for (int l = 0; l < NUM_POL; l++) begin
      logic [PILOT_POS_W-1:0] step;
      logic [HISTORY_W-1:0] stage[PILOT_POS_W+1][PILOT_SPACING];
      step = delay_i.shift[l][PILOT_POS_W-1:0];
      for (int c = 0; c < PILOT_SPACING; c++) begin
        stage[0][c] = history_q[l][c];
      end
      for (int b = 0; b < PILOT_POS_W; b++) begin
        for (int c = 0; c < PILOT_SPACING; c++) begin
          stage[b+1][c] = step[b] ? stage[b][(c-(1<<b))&(PILOT_SPACING-1)] : stage[b][c];
        end
      end
      for (int c = 0; c < PILOT_SPACING; c++) begin
        logic [PILOT_POS_W-1:0] after_start;
        after_start = PILOT_POS_W'(c) - index_i[PILOT_POS_W-1:0];
        history_moved[l][c] = history_q[l][c];
        if (valid_i && delay_i.op) begin
          if (delay_i.unknown) begin
            history_moved[l][c] = '0;
          end else if (!delay_i.shift[l][DELAY_W-1] && DELAY_W'(after_start) < delay_i.shift[l]) begin
            history_moved[l][c] = stage[PILOT_POS_W][c] << 2;
          end else begin
            history_moved[l][c] = stage[PILOT_POS_W][c];
          end
        end
      end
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
            history_q[l][c] <= {quadrant_i[l][c%S], history_moved[l][c][HISTORY_W-1:2]};
          end else begin
            history_q[l][c] <= history_moved[l][c];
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
      match_delay_q  <= DELAY_EMPTY;
    end else if (clear_i) begin
      match_valid_q  <= 1'b0;
      match_period_q <= '0;
      match_update_q <= '0;
      match_epoch_q  <= '0;
      match_delay_q  <= DELAY_EMPTY;
    end else begin
      match_valid_q  <= valid_i;
      match_period_q <= index_i[INDEX_W-1:PILOT_POS_W];
      match_update_q <= update;
      match_epoch_q  <= epoch_i;
      match_delay_q  <= delay_i;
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
      decide_delay_q  <= DELAY_EMPTY;
      hit_q           <= '{default: '0};
    end else if (clear_i) begin
      decide_valid_q  <= 1'b0;
      decide_period_q <= '0;
      decide_update_q <= '0;
      decide_epoch_q  <= '0;
      decide_delay_q  <= DELAY_EMPTY;
      hit_q           <= '{default: '0};
    end else begin
      decide_valid_q  <= match_valid_q;
      decide_period_q <= match_period_q;
      decide_update_q <= match_update_q;
      decide_epoch_q  <= match_epoch_q;
      decide_delay_q  <= match_delay_q;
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

  // State after the move of the block's delay report
  logic report_op;
  logic report_unknown;
  logic signed [NUM_POL-1:0][INDEX_W-1:0] lane_step;
  logic lock_now;
  logic swap_now;
  logic kind_now;
  logic [INDEX_W-1:0] align_now;
  pilot_count_t frames_now;
  pilot_count_t bad_now;
  logic dropped;
  logic adopt;
  logic [NUM_POL-1:0][INDEX_W-1:0] lane_moved;
  logic [NUM_POL-1:0] lane_word_now;
  pilot_count_t [NUM_POL-1:0] lane_count_now;
  seen_t [1:0][NUM_POL-1:0] seen_now;
  logic [1:0][NUM_POL-1:0][SINCE_W-1:0] since_now;
  pilot_count_t duplicates_now;
  logic [AGE_W-1:0] age_now;

  // An unknown change clears the hunt. A shift moves every recorded index
  // of a lane by the shift of its row, and lanes that meet on different
  // words become the tracked pair without a new hunt.
  always_comb begin
    report_op      = decide_valid_q && decide_delay_q.op;
    report_unknown = report_op && decide_delay_q.unknown;
    for (int l = 0; l < NUM_POL; l++) begin
      lane_step[l] = INDEX_W'($signed(decide_delay_q.shift[l]));
    end

    lock_now       = lock_q;
    swap_now       = swap_q;
    kind_now       = kind_q;
    align_now      = align_q;
    frames_now     = frames_q;
    bad_now        = bad_q;
    dropped        = 1'b0;
    adopt          = 1'b0;
    lane_moved     = lane_pos_q;
    lane_word_now  = lane_word_q;
    lane_count_now = lane_count_q;
    seen_now       = seen_q;
    since_now      = since_q;
    duplicates_now = duplicates_q;
    age_now        = age_q;

    if (report_unknown) begin
      lock_now       = 1'b0;
      swap_now       = 1'b0;
      kind_now       = 1'b0;
      align_now      = '0;
      frames_now     = '0;
      bad_now        = '0;
      dropped        = lock_q;
      lane_moved     = '0;
      lane_word_now  = '0;
      lane_count_now = '0;
      seen_now       = '0;
      since_now      = {2 * NUM_POL{SINCE_NONE}};
      duplicates_now = '0;
      age_now        = AGE_W'(AGE_LIMIT);
    end else if (report_op) begin
      for (int l = 0; l < NUM_POL; l++) begin
        if (lane_count_q[l] != '0) begin
          lane_moved[l] = lane_pos_q[l] + lane_step[l];
        end
        for (int w = 0; w < 2; w++) begin
          if (seen_q[w][l].valid) begin
            seen_now[w][l].index = seen_q[w][l].index + lane_step[l];
          end
        end
      end

      if (lock_q || frames_q != '0) begin
        if (decide_delay_q.shift[0] == decide_delay_q.shift[1]) begin
          align_now = align_q + lane_step[0];
        end else begin
          lock_now   = 1'b0;
          swap_now   = 1'b0;
          frames_now = '0;
          bad_now    = '0;
          dropped    = lock_q;
        end
      end

      adopt = !lock_q && lane_count_q[0] != '0 && lane_count_q[1] != '0 &&
          lane_word_q[0] != lane_word_q[1] && lane_moved[0] == lane_moved[1] &&
          decide_delay_q.shift != '0;
      if (adopt) begin
        align_now  = lane_moved[0];
        kind_now   = lane_word_q[0];
        frames_now = (lane_count_q[0] < lane_count_q[1]) ? lane_count_q[0] : lane_count_q[1];
      end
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

  // A block whose move dropped lock does not step, so that it never both
  // loses and gains lock
  always_comb begin
    lock_d      = lock_now;
    swap_d      = swap_now;
    kind_d      = kind_now;
    align_d     = align_now;
    frames_d    = frames_now;
    bad_d       = bad_now;
    ev_lock_d   = 1'b0;
    ev_unlock_d = dropped;

    if (dropped) begin
    end else if (decide_valid_q && !lock_now) begin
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
      if (pair[align_now[PILOT_POS_W-1:0]]) begin
        bad_d  = '0;
        swap_d = swapped[align_now[PILOT_POS_W-1:0]];
      end else if (count_up(bad_now) >= at_least_one(cfg_i.pilot_unlock_frames)) begin
        lock_d      = 1'b0;
        swap_d      = 1'b0;
        frames_d    = '0;
        bad_d       = '0;
        ev_unlock_d = 1'b1;
      end else begin
        bad_d = count_up(bad_now);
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
      lane_word_d[l]  = lane_word_now[l];
      lane_count_d[l] = lane_count_now[l];
      lane_seen_d[l]  = lane_seen_q[l] && !report_op;
      lane_expected = decide_update_q[lane_moved[l][PILOT_POS_W-1:0]] &&
          decide_period_q == lane_moved[l][INDEX_W-1:PILOT_POS_W];
      if (lane_count_now[l] != '0 && lane_expected) begin
        if (hit_q[lane_word_now[l]][l][lane_moved[l][PILOT_POS_W-1:0]]) begin
          lane_count_d[l] = count_up(lane_count_now[l]);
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
    // A report needs both syncs seen again under the current epoch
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
    seen_d = seen_now;
    for (int w = 0; w < 2; w++) begin
      for (int l = 0; l < NUM_POL; l++) begin
        logic [PILOT_POS_W-1:0] first;
        first = '0;
        for (int c = PILOT_SPACING - 1; c >= 0; c--) begin
          if (hit_q[w][l][c]) begin
            first = PILOT_POS_W'(c);
          end
        end
        lane_hit[w][l] = |hit_q[w][l] && seen_now[w][l].valid &&
            seen_now[w][l].index == {decide_period_q, first};
        if (|hit_q[w][l] && since_now[w][l] == SINCE_NONE) begin
          seen_d[w][l].valid = 1'b1;
          seen_d[w][l].index = {decide_period_q, first};
        end
      end
    end

    // One detection per frame at any offset: a lane 1 hit pairs with a lane
    // 0 hit up to half a frame back, a lane 0 hit with a lane 1 hit less
    // than half a frame back
    duplicate = 1'b0;
    since_d   = since_now;
    for (int w = 0; w < 2; w++) begin
      if ((lane_hit[w][0] && lane_hit[w][1]) ||
          (lane_hit[w][1] && since_now[w][0] < SINCE_HALF) ||
          (lane_hit[w][0] && since_now[w][1] < SINCE_HALF - SINCE_W'(1))) begin
        duplicate = 1'b1;
      end
      for (int l = 0; l < NUM_POL; l++) begin
        if (lane_hit[w][l]) begin
          since_d[w][l] = '0;
        end else if (since_now[w][l] != SINCE_NONE) begin
          since_d[w][l] = since_now[w][l] + SINCE_W'(1);
        end
      end
    end

    // A duplicate one frame after the last one, give or take a block,
    // continues the run, so stray single-lane matches do not chain
    duplicates_d   = duplicates_now;
    age_d          = age_now;
    ev_duplicate_d = 1'b0;
    if (decide_valid_q) begin
      if (duplicate) begin
        age_d = '0;
        if (age_now >= AGE_W'(FRAME_BLOCKS - 2) && age_now <= AGE_W'(FRAME_BLOCKS)) begin
          duplicates_d = count_up(duplicates_now);
        end else begin
          duplicates_d = pilot_count_t'(1);
        end
        if (duplicates_d >= at_least_one(cfg_i.pilot_dup_frames)) begin
          duplicates_d   = '0;
          ev_duplicate_d = 1'b1;
        end
      end else if (age_now != AGE_W'(AGE_LIMIT)) begin
        age_d = age_now + AGE_W'(1);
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
        lane_pos_q   <= lane_pos_d;
        lane_word_q  <= lane_word_d;
        lane_count_q <= lane_count_d;
        lane_seen_q  <= lane_seen_d;
        skew_valid_q <= skew_valid_d;
        skew_q       <= skew_d;
        skew_epoch_q <= decide_epoch_q;
      end
      // A stored report never outlives an operation, so its epoch stays
      // within reach of the accumulator epoch however long no block comes
      if (op_applied_i) begin
        skew_valid_q <= 1'b0;
        skew_q       <= '0;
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

  // Only the newest entry of the candidates of the last block is left
  logic histories_fresh;

  always_comb begin
    histories_fresh = 1'b1;
    for (int l = 0; l < NUM_POL; l++) begin
      for (int c = 0; c < PILOT_SPACING; c++) begin
        if (history_q[l][c][HISTORY_W-3:0] != '0 ||
            (!match_update_q[c] && history_q[l][c] != '0)) begin
          histories_fresh = 1'b0;
        end
      end
    end
  end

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
  `WSC_ASSERT(a_skew_cleared_by_op, op_applied_i && !clear_i |=> !skew_valid_q, clk_i, rst_ni)
  `WSC_ASSERT(a_unknown_clears_hunt, report_unknown && !clear_i |=>
              !lock_q && !swap_q && lane_seen_q == '0, clk_i, rst_ni)
  `WSC_ASSERT(a_unknown_clears_histories, valid_i && delay_i.op && delay_i.unknown && !clear_i |=>
              histories_fresh, clk_i, rst_ni)
  `WSC_ASSERT(a_drop_unlocks, dropped |-> lock_q && !lock_d && ev_unlock_d && !ev_lock_d, clk_i,
              rst_ni)
  `WSC_ASSERT(a_lock_follows_shift,
              report_op && !report_unknown && lock_q &&
              decide_delay_q.shift[0] == decide_delay_q.shift[1]
              |-> align_now == align_q + lane_step[0], clk_i, rst_ni)

endmodule

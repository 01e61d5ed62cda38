// =============================================================================
// wsc_freq_est.sv: frequency-offset estimator and oscillator loop
// =============================================================================

`include "wsc_assert.svh"

module wsc_freq_est
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_track_tables_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    // Only the frequency fields of the configuration and the format of the tag
    // are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                     cfg_i,
    input  xtag_t                                    x_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     cfg_commit_i,
    // Butterfly output
    input  logic                                     x_valid_i,
    input  xsym_t       [        NUM_POL-1:0][S-1:0] x_sym_i,
    // Carrier output
    input  logic                                     phase_valid_i,
    input  logic        [CARRIER_PHASE_W-1:0]        phase_i,
    // Control
    input  logic                                     fine_i,
    input  logic                                     hold_i,
    // Word in use
    output logic signed [        PHASE_W-1:0]        freq_word_o,
    output logic                                     freq_sat_o,
    output logic                                     ev_freq_sat_o
);

  localparam int unsigned PAIRS = NUM_POL * (S - 1);
  localparam int unsigned TERM_W = 12;
  localparam int unsigned BLOCK_W = TERM_W + $clog2(PAIRS);
  localparam int unsigned WINDOW_W = 4;
  localparam int unsigned WINDOW_MAX = (1 << WINDOW_W) - 1;
  localparam int unsigned WINDOW_COUNT_W = WINDOW_MAX + 2;
  localparam int unsigned COARSE_W = BLOCK_W + WINDOW_MAX;
  localparam int unsigned FINE_W = CARRIER_PHASE_W + WINDOW_MAX;

  // A is four phase advances per symbol in 2^-16 turn, and the word counts
  // 2^24 per turn per half symbol, so the residual is A * 2^5.
  localparam int unsigned COARSE_LSHIFT = PHASE_W - 1 - 2 - FREQ_ANGLE_W;
  // A carrier phase step of pi/64 per block is 2^16/S in word units
  localparam int unsigned FINE_LSHIFT = PHASE_W - CARRIER_PHASE_W - 1 - $clog2(S);

  localparam int unsigned COARSE_PRE_W = FREQ_ANGLE_W + COARSE_LSHIFT + 1;
  localparam int unsigned FINE_PRE_W = FINE_W + FINE_LSHIFT + 1;
  localparam int unsigned STEP_W = 22;
  localparam int unsigned LOOP_W = PHASE_W + 1;
  // Every adder of the unit is taken at this width
  localparam int unsigned ADD_W = COARSE_W;

  typedef wsc_carry_save#(ADD_W, 3)::save_t add_save_t;

  // round(2^23 * 200 MHz / 9.6 GBd)
  localparam logic signed [LOOP_W-1:0] FREQ_LIMIT = LOOP_W'(174763);

  // Coarse path
  logic block_valid;
  logic signed [BLOCK_W-1:0] block_re, block_im;
  logic restart;
  logic [WINDOW_COUNT_W-1:0] window_last;
  logic [WINDOW_COUNT_W-1:0] coarse_count_d, coarse_count_q;
  logic signed [COARSE_W-1:0] coarse_re_d, coarse_re_q, coarse_im_d, coarse_im_q;
  logic coarse_done_d, coarse_done_q;
  logic angle_valid;
  logic signed [FREQ_ANGLE_W-1:0] angle;

  // Fine path
  logic [WINDOW_COUNT_W-1:0] fine_count_d, fine_count_q;
  logic signed [FINE_W-1:0] fine_sum_d, fine_sum_q;
  logic [CARRIER_PHASE_W-1:0] prev_phase_d, prev_phase_q;
  logic prev_ok_d, prev_ok_q;
  logic fine_done_d, fine_done_q;
  logic signed [FINE_W-1:0] fine_res_d, fine_res_q;
  logic [WINDOW_W-1:0] fine_window_d, fine_window_q;

  // Steps and loop
  logic coarse_step_valid_q, fine_step_valid_q;
  logic signed [STEP_W-1:0] coarse_step_d, coarse_step_q, fine_step_d, fine_step_q;
  logic coarse_round_d, coarse_round_q, fine_round_d, fine_round_q;
  logic step_valid;
  logic signed [STEP_W-1:0] step;
  logic round;
  logic signed [LOOP_W-1:0] word_sum;
  logic above, below;
  logic signed [LOOP_W-1:0] word_d, word_q;
  logic sat_d, sat_q, event_q;

  assign restart = clear_i | hold_i | cfg_commit_i;

  // A window ends on the block that brings its count to 2^WINDOW, which is
  // the one that finds the count at 2^WINDOW - 1
  assign window_last = ~({WINDOW_COUNT_W{1'b1}} << cfg_i.freq_window);

  function automatic logic [ADD_W-1:0] add(logic [ADD_W-1:0] a, logic [ADD_W-1:0] b);
    return wsc_adder#(ADD_W)::prefix_add(a, b);
  endfunction

  // a + b + c through one row of full adders and the prefix adder
  function automatic logic [ADD_W-1:0] add_three(logic [ADD_W-1:0] a, logic [ADD_W-1:0] b,
                                                 logic [ADD_W-1:0] c);
    add_save_t partial;
    partial = wsc_carry_save#(ADD_W, 3)::compress(a, b, c);
    return add(partial.sum, partial.carry);
  endfunction

  // ===========================================================================
  // Coarse path: fourth power, window and angle
  // ===========================================================================

  wsc_freq_fourth #(
      .S      (S),
      .BLOCK_W(BLOCK_W)
  ) u_fourth (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .x_valid_i    (x_valid_i),
      .x_sym_i      (x_sym_i),
      .format_i     (x_tag_i.tag.format),
      .format_prev_i(x_tag_i.tag.format_prev),
      .format_lane_i(x_tag_i.tag.format_lane),
      .block_valid_o(block_valid),
      .block_re_o   (block_re),
      .block_im_o   (block_im)
  );

  // The window sum stays in its register for the clock after the last
  // block, which is clock E, and the next window starts from zero there.
  // The test of the last block then drives only the count and the done
  // flag, and the sums need no result register. The sum is taken in every
  // clock, and restart, done and valid select at the end, so that none of
  // them drives an adder input.
  always_comb begin
    logic [WINDOW_COUNT_W-1:0] count;
    logic signed [COARSE_W-1:0] sum_re, sum_im;
    coarse_count_d = coarse_count_q;
    coarse_done_d  = 1'b0;
    count          = coarse_count_q + WINDOW_COUNT_W'(1);
    sum_re         = add(coarse_re_q, COARSE_W'(block_re));
    sum_im         = add(coarse_im_q, COARSE_W'(block_im));
    coarse_re_d    = coarse_re_q;
    coarse_im_d    = coarse_im_q;
    if (restart) begin
      coarse_re_d = '0;
      coarse_im_d = '0;
    end else if (coarse_done_q) begin
      coarse_re_d = block_valid ? COARSE_W'(block_re) : '0;
      coarse_im_d = block_valid ? COARSE_W'(block_im) : '0;
    end else if (block_valid) begin
      coarse_re_d = sum_re;
      coarse_im_d = sum_im;
    end
    if (restart) begin
      coarse_count_d = '0;
    end else if (block_valid) begin
      if (coarse_count_q == window_last) begin
        coarse_done_d  = 1'b1;
        coarse_count_d = '0;
      end else begin
        coarse_count_d = count;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_count_q <= '0;
      coarse_re_q    <= '0;
      coarse_im_q    <= '0;
      coarse_done_q  <= 1'b0;
    end else begin
      coarse_count_q <= coarse_count_d;
      coarse_re_q    <= coarse_re_d;
      coarse_im_q    <= coarse_im_d;
      coarse_done_q  <= coarse_done_d;
    end
  end

  wsc_freq_angle #(
      .SUM_W(COARSE_W)
  ) u_angle (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (coarse_done_q),
      .sum_re_i     (coarse_re_q),
      .sum_im_i     (coarse_im_q),
      .angle_valid_o(angle_valid),
      .angle_o      (angle)
  );

  // ===========================================================================
  // Fine path: slope of the carrier phase
  // ===========================================================================

  always_comb begin
    logic [CARRIER_PHASE_W-1:0] advance;
    logic [WINDOW_COUNT_W-1:0] count;
    logic signed [FINE_W-1:0] sum;
    fine_count_d  = fine_count_q;
    fine_sum_d    = fine_sum_q;
    prev_phase_d  = prev_phase_q;
    prev_ok_d     = prev_ok_q;
    fine_done_d   = 1'b0;
    fine_res_d    = fine_res_q;
    fine_window_d = fine_window_q;
    // The 7-bit difference read as signed is the advance in [-64, 63]
    advance       = phase_i - prev_phase_q;
    count         = fine_count_q + WINDOW_COUNT_W'(1);
    sum           = FINE_W'(add(ADD_W'(fine_sum_q), ADD_W'(signed'(advance))));
    if (restart) begin
      fine_count_d = '0;
      fine_sum_d   = '0;
      prev_ok_d    = 1'b0;
    end else if (phase_valid_i) begin
      prev_phase_d = phase_i;
      prev_ok_d    = 1'b1;
      if (prev_ok_q) begin
        if (fine_count_q == window_last) begin
          fine_done_d   = 1'b1;
          fine_res_d    = sum;
          fine_window_d = cfg_i.freq_window;
          fine_count_d  = '0;
          fine_sum_d    = '0;
        end else begin
          fine_count_d = count;
          fine_sum_d   = sum;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_count_q  <= '0;
      fine_sum_q    <= '0;
      prev_phase_q  <= '0;
      prev_ok_q     <= 1'b0;
      fine_done_q   <= 1'b0;
      fine_res_q    <= '0;
      fine_window_q <= '0;
    end else begin
      fine_count_q  <= fine_count_d;
      fine_sum_q    <= fine_sum_d;
      prev_phase_q  <= prev_phase_d;
      prev_ok_q     <= prev_ok_d;
      fine_done_q   <= fine_done_d;
      fine_res_q    <= fine_res_d;
      fine_window_q <= fine_window_d;
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  // rnd(v, k) is floor(h / 2) + h[0] with h = floor(2v / 2^k). The step
  // register holds floor(h / 2) and the round bit h[0], which the loop adds
  // in its carry-save row, so no adder follows the shifts. The fine shift
  // by WINDOW + TRACK_SHIFT is taken as two shifts, which is exact.
  always_comb begin
    logic signed [COARSE_PRE_W:0] coarse_half;
    logic signed [  FINE_PRE_W:0] fine_half;
    coarse_half = ((COARSE_PRE_W + 1)'(angle) <<< (COARSE_LSHIFT + 1)) >>> cfg_i.freq_acq_shift;
    fine_half = (((FINE_PRE_W + 1)'(fine_res_q) <<< (FINE_LSHIFT + 1)) >>> fine_window_q)
        >>> cfg_i.freq_track_shift;
    coarse_step_d = STEP_W'(coarse_half >>> 1);
    coarse_round_d = coarse_half[0];
    fine_step_d = STEP_W'(fine_half >>> 1);
    fine_round_d = fine_half[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_step_valid_q <= 1'b0;
      fine_step_valid_q   <= 1'b0;
    end else begin
      coarse_step_valid_q <= angle_valid && !clear_i;
      fine_step_valid_q   <= fine_done_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    coarse_step_q  <= coarse_step_d;
    coarse_round_q <= coarse_round_d;
    fine_step_q    <= fine_step_d;
    fine_round_q   <= fine_round_d;
  end

  // ===========================================================================
  // Loop register
  // ===========================================================================

  assign step_valid = fine_i ? fine_step_valid_q : coarse_step_valid_q;
  assign step       = fine_i ? fine_step_q : coarse_step_q;
  assign round      = fine_i ? fine_round_q : coarse_round_q;
  assign word_sum   = LOOP_W'(add_three(ADD_W'(word_q), ADD_W'(step), ADD_W'(round)));

  // The limit tests sum the word, the step and the limit with the round bit
  // in carry-save form, so they run beside the sum instead of after it.
  always_comb begin
    logic [ADD_W-1:0] above_total, below_total;
    above_total = add_three(ADD_W'(word_q), ADD_W'(step),
                            round ? -ADD_W'(FREQ_LIMIT) : -ADD_W'(FREQ_LIMIT + LOOP_W'(1)));
    below_total = add_three(ADD_W'(word_q), ADD_W'(step),
                            round ? ADD_W'(FREQ_LIMIT + LOOP_W'(1)) : ADD_W'(FREQ_LIMIT));
    above = !above_total[ADD_W-1];
    below = below_total[ADD_W-1];
  end

  always_comb begin
    word_d = word_q;
    sat_d  = sat_q;
    if (!cfg_i.freq_auto) begin
      word_d = LOOP_W'(cfg_i.freq_word);
      sat_d  = 1'b0;
    end else if (step_valid && !hold_i) begin
      if (above) begin
        word_d = FREQ_LIMIT;
        sat_d  = 1'b1;
      end else if (below) begin
        word_d = -FREQ_LIMIT;
        sat_d  = 1'b1;
      end else begin
        word_d = word_sum;
        sat_d  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      sat_q   <= 1'b0;
      event_q <= 1'b0;
    end else if (clear_i) begin
      word_q  <= '0;
      sat_q   <= 1'b0;
      event_q <= 1'b0;
    end else begin
      word_q  <= word_d;
      sat_q   <= sat_d;
      event_q <= sat_d && !sat_q;
    end
  end

  assign freq_word_o   = word_q[PHASE_W-1:0];
  assign freq_sat_o    = sat_q;
  assign ev_freq_sat_o = event_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_symbols, S >= 4 && S <= 16 && (S & (S - 1)) == 0)
  `WSC_ASSERT_STATIC(s_coarse_width, COARSE_W <= 32)
  `WSC_ASSERT_STATIC(s_adder_width, ADD_W >= LOOP_W)
  `WSC_ASSERT_STATIC(s_window_field, $bits(cfg_i.freq_window) == WINDOW_W)
  `WSC_ASSERT_STATIC(s_shift_field, $bits(cfg_i.freq_acq_shift) == FREQ_SHIFT_W)
  `WSC_ASSERT_STATIC(s_coarse_shift, COARSE_LSHIFT == 5)

  `WSC_COVER(c_coarse_step_applied, cfg_i.freq_auto && !fine_i && coarse_step_valid_q && !hold_i,
             clk_i, rst_ni)
  `WSC_COVER(c_fine_step_applied, cfg_i.freq_auto && fine_i && fine_step_valid_q && !hold_i, clk_i,
             rst_ni)
  `WSC_COVER(c_step_held, cfg_i.freq_auto && step_valid && hold_i, clk_i, rst_ni)
  `WSC_COVER(c_saturated, ev_freq_sat_o, clk_i, rst_ni)

  `WSC_ASSERT_KNOWN(a_word_known, {freq_word_o, freq_sat_o, ev_freq_sat_o}, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_control_known, {fine_i, hold_i, cfg_commit_i, phase_valid_i}, clk_i, rst_ni)
  `WSC_ASSERT(a_phase_known, phase_valid_i |-> !$isunknown(phase_i), clk_i, rst_ni)
  `WSC_ASSERT(a_word_fits, word_q == LOOP_W'(freq_word_o), clk_i, rst_ni)
  `WSC_ASSERT(a_auto_in_range, $past(cfg_i.freq_auto) && cfg_i.freq_auto && $past(step_valid)
                               && !$past(hold_i) && !$past(clear_i)
                               |-> (word_q <= FREQ_LIMIT && word_q >= -FREQ_LIMIT), clk_i, rst_ni)
  `WSC_ASSERT(a_sat_at_limit, sat_q |-> (word_q == FREQ_LIMIT || word_q == -FREQ_LIMIT), clk_i,
              rst_ni)
  `WSC_ASSERT(a_event_on_rise, ev_freq_sat_o |-> (sat_q && !$past(sat_q)), clk_i, rst_ni)
  `WSC_ASSERT(a_hold_keeps_word, $past(hold_i) && $past(cfg_i.freq_auto) && !$past(clear_i)
                                 |-> $stable(word_q), clk_i, rst_ni)
  `WSC_ASSERT(
      a_limit_tests, step_valid |->
      !(above && below) && above == (word_sum > FREQ_LIMIT) && below == (word_sum < -FREQ_LIMIT),
      clk_i, rst_ni)
  `WSC_ASSERT(
      a_counts_bounded, cfg_commit_i || !$stable(cfg_i.freq_window)
      || (coarse_count_q < (WINDOW_COUNT_W'(1) << cfg_i.freq_window) && fine_count_q < (WINDOW_COUNT_W'(1) << cfg_i.freq_window)),
      clk_i, rst_ni)

endmodule

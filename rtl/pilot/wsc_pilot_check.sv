// =============================================================================
// wsc_pilot_check.sv: pilot error count and phase-error check per frame
// =============================================================================

`include "wsc_assert.svh"

module wsc_pilot_check
  import wsc_pkg::*;
  import wsc_pilot_pkg::*;
  import wsc_arith_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    // Only the error and phase thresholds are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    valid_i,
    input  logic                    restart_i,
    input  logic                    start_i,
    input  logic                    resolved_i,
    input  logic                    pilot_i,
    input  xsym_t     [NUM_POL-1:0] sym_i,
    input  quadrant_t [NUM_POL-1:0] rot_i,
    input  logic      [        1:0] errors_i,
    input  logic                    first_i,
    input  format_e                 format_first_i,
    input  format_e                 format_before_i,
    input  format_e                 format_pilot_i,
    input  format_e                 format_last_i,
    output logic                    wrong_data_o,
    output logic                    phase_ok_o,
    output logic                    ev_wrong_o
);

  localparam int unsigned TERM_W = X_W + 1;
  localparam int unsigned SUM_W = TERM_W + PILOT_IDX_W;
  localparam int unsigned ERRORS_W = PILOT_IDX_W + 1;
  localparam int unsigned THRESH_W = 8;
  localparam int unsigned PHASE_SHIFT = 7;
  localparam int unsigned OPERAND_W = 16;
  localparam int unsigned OPERAND_SHIFT = SUM_W - OPERAND_W;
  localparam int unsigned PRODUCT_W = 2 * OPERAND_W;
  localparam int unsigned CROSS_W = PRODUCT_W + 1;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned LIMIT_W = CROSS_W + THRESH_W + 3;
  localparam int unsigned KNOWN_PILOTS = FRAME_PILOTS - NUMBER_PILOTS;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [CROSS_W-1:0] cross_t;
  typedef logic signed [LIMIT_W-1:0] limit_t;

  // Least operand as[o] of a passing output, round(k * 14 * c) with the
  // nominal corner c = 128 * (m - 1) / sqrt(E) and k = 1/2, 11/16, 13/16
  localparam operand_t AMPLITUDE_QPSK  = operand_t'(634);
  localparam operand_t AMPLITUDE_QAM16 = operand_t'(1169);
  localparam operand_t AMPLITUDE_QAM64 = operand_t'(1573);

  function automatic operand_t amplitude_limit(format_e format);
    unique case (format)
      FMT_QPSK:  return AMPLITUDE_QPSK;
      FMT_QAM16: return AMPLITUDE_QAM16;
      default:   return AMPLITUDE_QAM64;
    endcase
  endfunction

  // ===========================================================================
  // Phase terms of the pilot
  // ===========================================================================

  logic term_valid_q;
  logic term_restart_q;
  logic term_start_q;
  logic term_resolved_q;
  logic term_pilot_q;
  logic [1:0] term_errors_q;
  logic term_first_q;
  format_e term_format_first_q;
  format_e term_format_before_q;
  format_e term_format_pilot_q;
  format_e term_format_last_q;
  term_t [NUM_POL-1:0] diff_d, diff_q;
  term_t [NUM_POL-1:0] span_d, span_q;

  always_comb begin
    for (int o = 0; o < NUM_POL; o++) begin
      xsym_t first;
      first     = rotate(sym_i[o], rot_i[o]);
      diff_d[o] = TERM_W'(first.im) - TERM_W'(first.re);
      span_d[o] = TERM_W'(first.im) + TERM_W'(first.re);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q    <= 1'b0;
      term_restart_q  <= 1'b0;
      term_start_q    <= 1'b0;
      term_resolved_q <= 1'b0;
      term_pilot_q    <= 1'b0;
      term_errors_q   <= '0;
    end else if (clear_i) begin
      term_valid_q    <= 1'b0;
      term_restart_q  <= 1'b0;
      term_start_q    <= 1'b0;
      term_resolved_q <= 1'b0;
      term_pilot_q    <= 1'b0;
      term_errors_q   <= '0;
    end else begin
      term_valid_q    <= valid_i;
      term_restart_q  <= restart_i;
      term_start_q    <= start_i;
      term_resolved_q <= resolved_i;
      term_pilot_q    <= pilot_i;
      term_errors_q   <= errors_i;
    end
  end

  always_ff @(posedge clk_i) begin
    diff_q <= diff_d;
    span_q <= span_d;
    term_first_q         <= first_i;
    term_format_first_q  <= format_first_i;
    term_format_before_q <= format_before_i;
    term_format_pilot_q  <= format_pilot_i;
    term_format_last_q   <= format_last_i;
  end

  // ===========================================================================
  // Frame window
  // ===========================================================================

  logic complete_d, complete_q;
  format_e format_d, format_q;
  logic old_mixed;
  sum_t [NUM_POL-1:0] diff_sum_d, diff_sum_q;
  sum_t [NUM_POL-1:0] span_sum_d, span_sum_q;
  logic [ERRORS_W-1:0] errors_d, errors_q;

  logic judge_d, judge_q;
  logic wipe_d, wipe_q;
  format_e judge_format_q;
  sum_t [NUM_POL-1:0] judge_diff_d, judge_diff_q;
  sum_t [NUM_POL-1:0] judge_span_d, judge_span_q;
  logic [ERRORS_W-1:0] judge_errors_d, judge_errors_q;

  always_comb begin
    complete_d     = complete_q;
    diff_sum_d     = diff_sum_q;
    span_sum_d     = span_sum_q;
    errors_d       = errors_q;
    judge_d        = 1'b0;
    wipe_d         = term_valid_q && term_restart_q;
    judge_diff_d   = diff_sum_q;
    judge_span_d   = span_sum_q;
    judge_errors_d = errors_q;
    format_d       = format_q;
    old_mixed      = 1'b0;

    // A window restarts at the first symbol of a new format, and a
    // restarted window is incomplete, so none that mixes formats is judged
    if (term_valid_q) begin
      if (term_restart_q) begin
        complete_d = 1'b0;
        diff_sum_d = '0;
        span_sum_d = '0;
        errors_d   = '0;
      end

      if (term_start_q) begin
        old_mixed = !term_first_q &&
            (term_format_first_q != format_q || term_format_before_q != format_q);
        judge_d        = complete_d && !old_mixed;
        judge_diff_d   = diff_sum_d;
        judge_span_d   = span_sum_d;
        judge_errors_d = errors_d;
        complete_d     = term_resolved_q && term_format_last_q == term_format_pilot_q;
        diff_sum_d     = '0;
        span_sum_d     = '0;
        errors_d       = '0;
      end else if (term_format_first_q != format_q || term_format_last_q != format_q) begin
        complete_d = 1'b0;
      end

      if (term_pilot_q) begin
        for (int o = 0; o < NUM_POL; o++) begin
          diff_sum_d[o] = wsc_adder#(SUM_W)::prefix_add(diff_sum_d[o], SUM_W'(diff_q[o]));
          span_sum_d[o] = wsc_adder#(SUM_W)::prefix_add(span_sum_d[o], SUM_W'(span_q[o]));
        end
        errors_d = errors_d + ERRORS_W'(term_errors_q);
      end

      format_d = term_format_last_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q     <= 1'b0;
      format_q       <= FMT_QPSK;
      diff_sum_q     <= '0;
      span_sum_q     <= '0;
      errors_q       <= '0;
      judge_q        <= 1'b0;
      wipe_q         <= 1'b0;
      judge_format_q <= FMT_QPSK;
      judge_diff_q   <= '0;
      judge_span_q   <= '0;
      judge_errors_q <= '0;
    end else if (clear_i) begin
      complete_q     <= 1'b0;
      format_q       <= FMT_QPSK;
      diff_sum_q     <= '0;
      span_sum_q     <= '0;
      errors_q       <= '0;
      judge_q        <= 1'b0;
      wipe_q         <= 1'b0;
      judge_format_q <= FMT_QPSK;
      judge_diff_q   <= '0;
      judge_span_q   <= '0;
      judge_errors_q <= '0;
    end else begin
      complete_q     <= complete_d;
      format_q       <= format_d;
      diff_sum_q     <= diff_sum_d;
      span_sum_q     <= span_sum_d;
      errors_q       <= errors_d;
      judge_q        <= judge_d;
      wipe_q         <= wipe_d;
      judge_format_q <= format_q;
      judge_diff_q   <= judge_diff_d;
      judge_span_q   <= judge_span_d;
      judge_errors_q <= judge_errors_d;
    end
  end

  // ===========================================================================
  // Cross products
  // ===========================================================================

  logic product_judge_q;
  logic product_wipe_q;
  format_e product_format_q;
  logic [ERRORS_W-1:0] product_errors_q;
  logic [NUM_POL-1:0] amplitude_low_d, amplitude_low_q;

  // Each product is formed in carry-save form as two halves, split at the
  // low byte of its second operand, and the next stage adds the four rows.
  // A whole 16-by-16 product does not fit in the clock.
  typedef wsc_multiplier#(OPERAND_W, BYTE_W + 1, CROSS_W)::save_t low_save_t;
  typedef wsc_multiplier#(OPERAND_W, BYTE_W, CROSS_W)::save_t high_save_t;

  typedef struct packed {
    low_save_t  low;
    high_save_t high;
  } parts_t;

  parts_t cross_first_d, cross_first_q;
  parts_t cross_second_d, cross_second_q;
  parts_t dot_span_d, dot_span_q;
  parts_t dot_diff_d, dot_diff_q;

  function automatic parts_t split_product(operand_t x, operand_t y);
    parts_t parts;
    parts.low  = wsc_multiplier#(OPERAND_W, BYTE_W + 1, CROSS_W)::partial(x, {1'b0, y[BYTE_W-1:0]});
    parts.high = wsc_multiplier#(OPERAND_W, BYTE_W, CROSS_W)::partial(x, y[OPERAND_W-1:BYTE_W]);
    return parts;
  endfunction

  function automatic cross_t whole(parts_t parts);
    logic [3:0][CROSS_W-1:0] rows;
    wsc_carry_save #(CROSS_W, 4)::save_t partial;
    rows = {parts.high.carry << BYTE_W, parts.high.sum << BYTE_W, parts.low.carry, parts.low.sum};
    partial = wsc_carry_save#(CROSS_W, 4)::tree(rows, 4);
    return wsc_adder#(CROSS_W)::prefix_add(partial.sum, partial.carry);
  endfunction

  // Operands, amplitude compare and split products
  always_comb begin
    operand_t [NUM_POL-1:0] diff;
    operand_t [NUM_POL-1:0] span;
    for (int o = 0; o < NUM_POL; o++) begin
      diff[o]            = operand_t'(judge_diff_q[o] >>> OPERAND_SHIFT);
      span[o]            = operand_t'(judge_span_q[o] >>> OPERAND_SHIFT);
      amplitude_low_d[o] = span[o] < amplitude_limit(judge_format_q);
    end
    cross_first_d  = split_product(diff[0], span[1]);
    cross_second_d = split_product(diff[1], span[0]);
    dot_span_d     = split_product(span[0], span[1]);
    dot_diff_d     = split_product(diff[0], diff[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_judge_q  <= 1'b0;
      product_wipe_q   <= 1'b0;
      product_format_q <= FMT_QPSK;
      product_errors_q <= '0;
      amplitude_low_q  <= '0;
    end else if (clear_i) begin
      product_judge_q  <= 1'b0;
      product_wipe_q   <= 1'b0;
      product_format_q <= FMT_QPSK;
      product_errors_q <= '0;
      amplitude_low_q  <= '0;
    end else begin
      product_judge_q  <= judge_q;
      product_wipe_q   <= wipe_q;
      product_format_q <= judge_format_q;
      product_errors_q <= judge_errors_q;
      amplitude_low_q  <= amplitude_low_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cross_first_q  <= cross_first_d;
    cross_second_q <= cross_second_d;
    dot_span_q     <= dot_span_d;
    dot_diff_q     <= dot_diff_d;
  end

  // ===========================================================================
  // Whole products and thresholds
  // ===========================================================================

  logic whole_judge_q;
  logic whole_wipe_q;
  logic whole_error_bad_q;
  logic whole_amplitude_bad_q;
  logic [THRESH_W:0] scale_d, scale_q;
  cross_t cross_first_whole_q;
  cross_t cross_second_whole_q;
  cross_t dot_span_whole_q;
  cross_t dot_diff_whole_q;

  // QPSK pilots are the noisiest and QPSK has no DPC false lock short of a
  // quarter turn, so its limit is twice the threshold. The format is that
  // of the judged window.
  always_comb begin
    scale_d = (product_format_q == FMT_QPSK) ? {cfg_i.pilot_phase_thresh, 1'b0}
                                             : {1'b0, cfg_i.pilot_phase_thresh};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_judge_q         <= 1'b0;
      whole_wipe_q          <= 1'b0;
      whole_error_bad_q     <= 1'b0;
      whole_amplitude_bad_q <= 1'b0;
    end else if (clear_i) begin
      whole_judge_q         <= 1'b0;
      whole_wipe_q          <= 1'b0;
      whole_error_bad_q     <= 1'b0;
      whole_amplitude_bad_q <= 1'b0;
    end else begin
      whole_judge_q         <= product_judge_q;
      whole_wipe_q          <= product_wipe_q;
      whole_error_bad_q     <= THRESH_W'(product_errors_q) > cfg_i.pilot_err_thresh;
      whole_amplitude_bad_q <= |amplitude_low_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cross_first_whole_q  <= whole(cross_first_q);
    cross_second_whole_q <= whole(cross_second_q);
    dot_span_whole_q     <= whole(dot_span_q);
    dot_diff_whole_q     <= whole(dot_diff_q);
    scale_q              <= scale_d;
  end

  // ===========================================================================
  // Cross and dot terms
  // ===========================================================================

  logic cross_judge_q;
  logic cross_wipe_q;
  logic cross_error_bad_q;
  logic cross_amplitude_bad_q;
  logic [THRESH_W:0] cross_scale_q;
  cross_t cross_d, cross_q;
  cross_t dot_d, dot_q;

  // The cross term keeps its sign, and the compare tests both signs
  always_comb begin
    cross_d = wsc_adder#(CROSS_W)::prefix_subtract(cross_first_whole_q, cross_second_whole_q);
    dot_d   = wsc_adder#(CROSS_W)::prefix_add(dot_span_whole_q, dot_diff_whole_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cross_judge_q         <= 1'b0;
      cross_wipe_q          <= 1'b0;
      cross_error_bad_q     <= 1'b0;
      cross_amplitude_bad_q <= 1'b0;
    end else if (clear_i) begin
      cross_judge_q         <= 1'b0;
      cross_wipe_q          <= 1'b0;
      cross_error_bad_q     <= 1'b0;
      cross_amplitude_bad_q <= 1'b0;
    end else begin
      cross_judge_q         <= whole_judge_q;
      cross_wipe_q          <= whole_wipe_q;
      cross_error_bad_q     <= whole_error_bad_q;
      cross_amplitude_bad_q <= whole_amplitude_bad_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cross_q       <= cross_d;
    dot_q         <= dot_d;
    cross_scale_q <= scale_q;
  end

  // ===========================================================================
  // Threshold products
  // ===========================================================================

  logic compare_judge_q;
  logic compare_wipe_q;
  logic error_bad_q;
  logic amplitude_bad_q;

  // The limit L * u is kept in carry-save form, and the compare adds it to
  // the negated excess
  typedef wsc_multiplier#(CROSS_W, THRESH_W + 2, LIMIT_W)::save_t limit_save_t;

  limit_save_t limit_d, limit_q;
  limit_t excess_d, excess_q;

  always_comb begin
    limit_d =
        wsc_multiplier#(CROSS_W, THRESH_W + 2, LIMIT_W)::partial(dot_q, {1'b0, cross_scale_q});
    excess_d = limit_t'(cross_q) <<< PHASE_SHIFT;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_judge_q <= 1'b0;
      compare_wipe_q  <= 1'b0;
      error_bad_q     <= 1'b0;
      amplitude_bad_q <= 1'b0;
    end else if (clear_i) begin
      compare_judge_q <= 1'b0;
      compare_wipe_q  <= 1'b0;
      error_bad_q     <= 1'b0;
      amplitude_bad_q <= 1'b0;
    end else begin
      compare_judge_q <= cross_judge_q;
      compare_wipe_q  <= cross_wipe_q;
      error_bad_q     <= cross_error_bad_q;
      amplitude_bad_q <= cross_amplitude_bad_q;
    end
  end

  always_ff @(posedge clk_i) begin
    limit_q  <= limit_d;
    excess_q <= excess_d;
  end

  // ===========================================================================
  // Frame result
  // ===========================================================================

  logic phase_bad;
  logic wrong_data_d, wrong_data_q;
  logic phase_ok_d, phase_ok_q;
  logic ev_wrong_d, ev_wrong_q;

  limit_t limit_sum;
  limit_t margin_above;
  limit_t margin_below;

  // |v| * 128 > limit when limit - v * 128 or limit + v * 128 is negative.
  // LIMIT_W holds both sums.
  function automatic limit_t limit_plus(limit_save_t limit, limit_t term, logic carry_in);
    logic [3:0][LIMIT_W-1:0] rows;
    wsc_carry_save #(LIMIT_W, 4)::save_t partial;
    rows    = {LIMIT_W'(carry_in), term, limit.carry, limit.sum};
    partial = wsc_carry_save#(LIMIT_W, 4)::tree(rows, 4);
    return wsc_adder#(LIMIT_W)::prefix_add(partial.sum, partial.carry);
  endfunction

  always_comb begin
    limit_sum    = wsc_adder#(LIMIT_W)::prefix_add(limit_q.sum, limit_q.carry);
    margin_above = limit_plus(limit_q, ~excess_q, 1'b1);
    margin_below = limit_plus(limit_q, excess_q, 1'b0);
    phase_bad    = margin_above[LIMIT_W-1] || margin_below[LIMIT_W-1];

    wrong_data_d = wrong_data_q;
    phase_ok_d   = phase_ok_q;
    ev_wrong_d   = 1'b0;
    if (compare_wipe_q) begin
      wrong_data_d = 1'b0;
      phase_ok_d   = 1'b0;
    end else if (compare_judge_q) begin
      wrong_data_d = error_bad_q || phase_bad || amplitude_bad_q;
      phase_ok_d   = !phase_bad;
      ev_wrong_d   = wrong_data_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrong_data_q <= 1'b0;
      phase_ok_q   <= 1'b0;
      ev_wrong_q   <= 1'b0;
    end else if (clear_i) begin
      wrong_data_q <= 1'b0;
      phase_ok_q   <= 1'b0;
      ev_wrong_q   <= 1'b0;
    end else begin
      wrong_data_q <= wrong_data_d;
      phase_ok_q   <= phase_ok_d;
      ev_wrong_q   <= ev_wrong_d;
    end
  end

  assign wrong_data_o = wrong_data_q;
  assign phase_ok_o   = phase_ok_q;
  assign ev_wrong_o   = ev_wrong_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A window between two frame starts holds at most the known pilots of one frame
  localparam sum_t SUM_LIMIT = sum_t'(KNOWN_PILOTS * 2 * (2 ** (X_W - 1) - 1));

  `WSC_ASSERT_STATIC(s_errors_width, ERRORS_W <= THRESH_W)
  `WSC_ASSERT_STATIC(s_operand_width, (SUM_LIMIT >>> OPERAND_SHIFT) < 2 ** (OPERAND_W - 1))
  `WSC_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `WSC_ASSERT(a_errors_bounded, errors_q <= ERRORS_W'(NUM_POL * KNOWN_PILOTS), clk_i, rst_ni)
  for (genvar o = 0; o < NUM_POL; o++) begin : g_bounds
    `WSC_ASSERT(a_diff_bounded, diff_sum_q[o] <= SUM_LIMIT && diff_sum_q[o] >= -SUM_LIMIT, clk_i,
                rst_ni)
    `WSC_ASSERT(a_span_bounded, span_sum_q[o] <= SUM_LIMIT && span_sum_q[o] >= -SUM_LIMIT, clk_i,
                rst_ni)
  end
  `WSC_ASSERT(a_judge_or_wipe, !(judge_q && wipe_q), clk_i, rst_ni)
  `WSC_ASSERT(a_judged_one_format, judge_d |-> !old_mixed && complete_q, clk_i, rst_ni)
  `WSC_ASSERT(a_mixed_incomplete, term_valid_q && !term_start_q && term_format_last_q != format_q
              |=> !complete_q, clk_i, rst_ni)
  `WSC_ASSERT(a_wrong_event, ev_wrong_q |-> wrong_data_q, clk_i, rst_ni)
  // The limit is that of the judged window's format, and the compare of the
  // shifted operand is that of the whole sum
  for (genvar o = 0; o < NUM_POL; o++) begin : g_amplitude
    `WSC_ASSERT(a_amplitude_low,
                product_judge_q |-> amplitude_low_q[o] == ($past(judge_span_q[o]) <
                    (sum_t'(amplitude_limit($past(format_q, 2))) <<< OPERAND_SHIFT)),
                clk_i, rst_ni)
  end
  `WSC_ASSERT(a_phase_exact,
              compare_judge_q |-> phase_bad == ((excess_q < 0 ? -excess_q : excess_q) > limit_sum),
              clk_i, rst_ni)
  `WSC_ASSERT(a_limit_sign,
              compare_judge_q |->
                  (limit_sum < 0) == ($past(dot_q) < 0 && $past(cross_scale_q) != '0),
              clk_i, rst_ni)
  `WSC_ASSERT(a_limit_exact,
              compare_judge_q |->
                  limit_sum == $past(limit_t'(dot_q) * limit_t'({1'b0, cross_scale_q})),
              clk_i, rst_ni)

  `WSC_COVER(amplitude_only_c, compare_judge_q && amplitude_bad_q && !error_bad_q && !phase_bad,
             clk_i, rst_ni)

endmodule

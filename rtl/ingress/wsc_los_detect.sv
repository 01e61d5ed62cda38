// =============================================================================
// wsc_los_detect.sv: raw input power and loss-of-signal state machine
// =============================================================================

`include "wsc_assert.svh"

module wsc_los_detect
  import wsc_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  logic    [LOS_THRESH_W-1:0]          thresh_i,
    input  logic                                fast_two_i,
    input  logic    [ LOS_COUNT_W-1:0]          gap_limit_i,
    input  logic    [ LOS_COUNT_W-1:0]          debounce_i,
    input  logic    [ LOS_COUNT_W-1:0]          resume_i,
    input  logic                                valid_i,
    input  sample_t [     NUM_POL-1:0][2*S-1:0] sample_i,
    output logic                                fast_loss_o,
    output logic                                los_o,
    output logic                                ev_fast_loss_o,
    output logic                                ev_los_set_o,
    output logic                                ev_los_clear_o
);

  localparam int unsigned NUM_SQUARES = NUM_POL * 2 * S * 2;
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int unsigned SQUARE_MAX = 1 << (2 * SAMPLE_W - 2);
  localparam int unsigned POWER_W = SQUARE_W + $clog2(NUM_SQUARES);
  localparam int unsigned THRESH_SHIFT = $clog2(4 * S);
  localparam int unsigned COMPARE_W = LOS_THRESH_W + THRESH_SHIFT + 1;
  localparam logic [LOS_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [1:0] RUN_MAX = 2'd2;

  logic valid_sq_q, valid_sum_q;
  logic [NUM_SQUARES-1:0][SQUARE_W-1:0] square_d, square_q;
  logic [POWER_W-1:0] sum_d, sum_q, carry_d, carry_q;

  logic [COMPARE_W-1:0] power, threshold;
  logic low;
  logic fire;

  logic [LOS_COUNT_W-1:0] idle_d, idle_q;
  logic [1:0] run_d, run_q;
  logic fast_d, fast_q;
  logic [LOS_COUNT_W-1:0] debounce_d, debounce_q;
  logic los_d, los_q;
  logic [LOS_COUNT_W-1:0] good_d, good_q;
  logic ev_fast_loss_q, ev_los_set_q, ev_los_clear_q;

  // ===========================================================================
  // Raw power
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        square_d[(p*2*S+n)*2]   = SQUARE_W'(sample_i[p][n].re * sample_i[p][n].re);
        square_d[(p*2*S+n)*2+1] = SQUARE_W'(sample_i[p][n].im * sample_i[p][n].im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    square_q <= square_d;
  end

  wsc_ingress_csa_tree #(
      .NUM_TERMS(NUM_SQUARES),
      .IN_W     (SQUARE_W),
      .OUT_W    (POWER_W)
  ) u_power_tree (
      .term_i (square_q),
      .sum_o  (sum_d),
      .carry_o(carry_d)
  );

  always_ff @(posedge clk_i) begin
    sum_q   <= sum_d;
    carry_q <= carry_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_sq_q  <= 1'b0;
      valid_sum_q <= 1'b0;
    end else if (clear_i) begin
      valid_sq_q  <= 1'b0;
      valid_sum_q <= 1'b0;
    end else begin
      valid_sq_q  <= valid_i;
      valid_sum_q <= valid_sq_q;
    end
  end

  assign power = COMPARE_W'(sum_q) + COMPARE_W'(carry_q);
  assign threshold = COMPARE_W'(thresh_i) << THRESH_SHIFT;
  assign low = valid_sum_q && (power < threshold);

  // ===========================================================================
  // State machine step
  // ===========================================================================

  always_comb begin
    idle_d     = idle_q;
    run_d      = run_q;
    fast_d     = fast_q;
    debounce_d = debounce_q;
    los_d      = los_q;
    good_d     = good_q;

    // Gap and run counters
    if (valid_sum_q) begin
      idle_d = '0;
      if (low) begin
        run_d = (run_q == RUN_MAX) ? RUN_MAX : run_q + 2'd1;
      end else begin
        run_d = '0;
      end
    end else if (idle_q != COUNT_MAX) begin
      idle_d = idle_q + 1'b1;
    end

    fire = (low && run_d >= (fast_two_i ? 2'd2 : 2'd1)) ||
        (!valid_sum_q && gap_limit_i != '0 && idle_d == gap_limit_i);

    if (!los_q) begin
      if (fire) begin
        fast_d = 1'b1;
      end else if (valid_sum_q && !low) begin
        fast_d = 1'b0;
      end
      if (!fast_d) begin
        debounce_d = '0;
      end else if (debounce_q != COUNT_MAX) begin
        debounce_d = debounce_q + 1'b1;
      end
      if (fast_d && debounce_d >= debounce_i) begin
        los_d  = 1'b1;
        good_d = '0;
      end
    end else begin
      if (valid_sum_q) begin
        good_d = low ? '0 : good_q + 1'b1;
      end
      if (good_d >= resume_i) begin
        los_d      = 1'b0;
        fast_d     = 1'b0;
        debounce_d = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q         <= '0;
      run_q          <= '0;
      fast_q         <= 1'b0;
      debounce_q     <= '0;
      los_q          <= 1'b0;
      good_q         <= '0;
      ev_fast_loss_q <= 1'b0;
      ev_los_set_q   <= 1'b0;
      ev_los_clear_q <= 1'b0;
    end else if (clear_i) begin
      idle_q         <= '0;
      run_q          <= '0;
      fast_q         <= 1'b0;
      debounce_q     <= '0;
      los_q          <= 1'b0;
      good_q         <= '0;
      ev_fast_loss_q <= 1'b0;
      ev_los_set_q   <= 1'b0;
      ev_los_clear_q <= 1'b0;
    end else begin
      idle_q         <= idle_d;
      run_q          <= run_d;
      fast_q         <= fast_d;
      debounce_q     <= debounce_d;
      los_q          <= los_d;
      good_q         <= good_d;
      ev_fast_loss_q <= fast_d && !fast_q;
      ev_los_set_q   <= los_d && !los_q;
      ev_los_clear_q <= !los_d && los_q;
    end
  end

  assign fast_loss_o    = fast_q;
  assign los_o          = los_q;
  assign ev_fast_loss_o = ev_fast_loss_q;
  assign ev_los_set_o   = ev_los_set_q;
  assign ev_los_clear_o = ev_los_clear_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_KNOWN(a_valid_known, valid_sum_q, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_flags_known, {fast_q, los_q, ev_fast_loss_q, ev_los_set_q, ev_los_clear_q},
                    clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_low_known, low, clk_i, rst_ni)
  `WSC_ASSERT(a_los_implies_fast, los_q |-> fast_q, clk_i, rst_ni)
  `WSC_ASSERT(a_run_range, run_q <= RUN_MAX, clk_i, rst_ni)
  `WSC_ASSERT(a_debounce_zero, !fast_q |-> debounce_q == '0, clk_i, rst_ni)
  `WSC_ASSERT(a_good_no_wrap, los_q |-> good_q != COUNT_MAX, clk_i, rst_ni)
  `WSC_ASSERT(a_power_range, valid_sum_q |-> power <= COMPARE_W'(NUM_SQUARES * SQUARE_MAX), clk_i,
              rst_ni)
  `WSC_ASSERT(a_fast_event, ev_fast_loss_o |-> fast_loss_o && !$past(fast_loss_o), clk_i, rst_ni)
  `WSC_ASSERT(a_set_event, ev_los_set_o |-> los_o && !$past(los_o), clk_i, rst_ni)
  `WSC_ASSERT(a_clear_event, ev_los_clear_o |-> !los_o && $past(los_o), clk_i, rst_ni)

  `WSC_ASSERT_STATIC(g_power_fits, POWER_W < COMPARE_W)

endmodule

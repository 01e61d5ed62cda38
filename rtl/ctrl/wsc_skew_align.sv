// =============================================================================
// wsc_skew_align.sv: tap centroids, skew shift and row centring
// =============================================================================

`include "wsc_assert.svh"

module wsc_skew_align
  import wsc_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic soft_reset_i,

    // Skew report and sequencer
    input  logic                      hunt_i,
    input  logic                      freeze_i,
    input  logic                      skew_valid_i,
    input  logic signed [ SKEW_W-1:0] skew_i,
    input  logic        [EPOCH_W-1:0] skew_epoch_i,
    output logic                      restart_o,

    // Active bank and operations
    input coef_t    [NUM_POL-1:0][NUM_POL-1:0][T-1:0] bank_i,
    input logic     [      EPOCH_W-1:0]               bank_epoch_i,
    input logic     [      EPOCH_W-1:0]               acc_epoch_i,
    input coef_op_e                                   op_ack_i,
    input logic                                       reinit_pending_i,
    input logic                                       centred_i,
    input logic                                       shift_pending_i,

    // Results
    output logic                                   centre_done_o,
    output logic signed [SHIFT_W-1:0]              centre_shift_o,
    output logic                                   shift_req_o,
    output logic signed [NUM_POL-1:0][SHIFT_W-1:0] shift_o,

    // Shift count
    input  logic               count_clear_i,
    output logic [COUNT_W-1:0] shift_count_o
);

  localparam int CENTRE = int'((T - 1) / 2);
  localparam int SHIFT_MAX = int'((T - 1) / 4);
  localparam int unsigned QUARTERS = 4 * (T - 1);
  localparam int unsigned LAST_STEP = 5 * T - 1;
  localparam int unsigned STEP_W = $clog2(LAST_STEP + 1);
  localparam int unsigned SQUARE_W = 2 * COEF_W - 2;
  localparam int unsigned ENERGY_SHIFT = 6;
  localparam int unsigned ENERGY_W = SQUARE_W + 2 - ENERGY_SHIFT;
  localparam int unsigned SUM_W = ENERGY_W + $clog2(T);
  localparam int unsigned MOMENT_W = SUM_W + $clog2(T) + 2;
  localparam int unsigned QUOTIENT_W = $clog2(QUARTERS + 1);
  localparam int unsigned COST_W = 10;

  typedef coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_set_t;

  // ===========================================================================
  // Skew act and restart
  // ===========================================================================

  logic applied;
  logic current;
  logic [SKEW_W-1:0] magnitude;
  logic act;
  logic centre_due;
  logic shifted_q;

  assign applied    = (op_ack_i != OP_NONE);
  assign current    = skew_valid_i && (skew_epoch_i == acc_epoch_i);
  assign magnitude  = skew_i[SKEW_W-1] ? SKEW_W'(-skew_i) : SKEW_W'(skew_i);
  assign act        = hunt_i && current && (32'(magnitude) <= 32'(SHIFT_MAX)) && !shifted_q &&
                      !shift_pending_i && !reinit_pending_i && !freeze_i;
  assign restart_o  = hunt_i && current && ((32'(magnitude) > 32'(SHIFT_MAX)) || shifted_q);
  assign centre_due = reinit_pending_i && !centred_i;

  // A shift that left the outputs apart is seen again under its own epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifted_q <= 1'b0;
    end else if (soft_reset_i) begin
      shifted_q <= 1'b0;
    end else if (applied) begin
      shifted_q <= (op_ack_i == OP_SHIFT);
    end
  end

  // ===========================================================================
  // Job control
  // ===========================================================================

  logic busy_q;
  logic split_q;
  logic [STEP_W-1:0] step_q;
  logic signed [SKEW_W-1:0] skew_q;
  coef_set_t copy_q;
  logic start;
  logic last;
  logic drop;

  assign start = !busy_q && !soft_reset_i && !applied && (bank_epoch_i == acc_epoch_i) &&
                 (centre_due || act);
  assign last  = busy_q && (32'(step_q) == LAST_STEP);
  // The last step of a split job raises its request even in the clock of an
  // operation, which then cancels it with a CANCEL event
  // A shift is never computed across a loss, on outputs the pilots cannot see
  assign drop  = busy_q && (soft_reset_i || (split_q && (reinit_pending_i || freeze_i)) ||
                            (applied && !last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      split_q <= 1'b0;
      step_q  <= '0;
      skew_q  <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      split_q <= !centre_due;
      step_q  <= '0;
      skew_q  <= skew_i;
    end else if (drop || last) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      step_q <= step_q + 1'b1;
    end
  end

  // Bank copy, no reset: read only under busy
  always_ff @(posedge clk_i) begin
    if (start) begin
      copy_q <= bank_i;
    end
  end

  // ===========================================================================
  // Tap energies, descending taps, both rows at once
  // ===========================================================================

  logic [NUM_POL-1:0][NUM_POL-1:0][1:0][SQUARE_W-1:0] square_q;
  logic [NUM_POL-1:0][ENERGY_W-1:0] energy_q;
  logic [NUM_POL-1:0][SUM_W-1:0] sum_q;
  logic [NUM_POL-1:0][MOMENT_W-1:0] moment_q;
  logic [NUM_POL-1:0][MOMENT_W-1:0] scaled_q;
  logic [NUM_POL-1:0][QUOTIENT_W-1:0] quotient_q;
  logic [$clog2(T)-1:0] tap;
  logic square_step;
  logic energy_step;
  logic sum_step;
  logic quotient_init;
  logic quotient_step;

  assign tap = $clog2(T)'(T - 1 - int'(step_q));
  assign square_step = busy_q && (32'(step_q) < T);
  assign energy_step = busy_q && (32'(step_q) >= 1) && (32'(step_q) <= T);
  assign sum_step = busy_q && (32'(step_q) >= 2) && (32'(step_q) <= T + 1);
  assign quotient_init = busy_q && (32'(step_q) == T + 2);
  assign quotient_step = busy_q && (32'(step_q) >= T + 3) && (32'(step_q) < LAST_STEP);

  // Coefficients never reach -2048, so the magnitude fits in 11 bits
  function automatic logic [SQUARE_W-1:0] square(logic signed [COEF_W-1:0] value);
    logic [COEF_W-2:0] magnitude_value;
    magnitude_value = value[COEF_W-1] ? (COEF_W - 1)'(-value) : (COEF_W - 1)'(value);
    return SQUARE_W'(magnitude_value) * SQUARE_W'(magnitude_value);
  endfunction

  coef_t [NUM_POL-1:0][NUM_POL-1:0] tap_coef;

  always_comb begin
    tap_coef = '0;
    for (int t = 0; t < T; t++) begin
      if (32'(tap) == t) begin
        for (int p = 0; p < NUM_POL; p++) begin
          for (int q = 0; q < NUM_POL; q++) begin
            tap_coef[p][q] = copy_q[p][q][t];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (square_step) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          square_q[p][q][0] <= square(tap_coef[p][q].re);
          square_q[p][q][1] <= square(tap_coef[p][q].im);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (energy_step) begin
      for (int p = 0; p < NUM_POL; p++) begin
        logic [SQUARE_W+1:0] total;
        total = (SQUARE_W + 2)'(square_q[p][0][0]) + (SQUARE_W + 2)'(square_q[p][0][1]) +
                (SQUARE_W + 2)'(square_q[p][1][0]) + (SQUARE_W + 2)'(square_q[p][1][1]);
        energy_q[p] <= ENERGY_W'(total >> ENERGY_SHIFT);
      end
    end
  end

  // The moment adds the sum of the taps above the current one, so each tap
  // counts once per tap below it, which is its index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q    <= '0;
      moment_q <= '0;
    end else if (start) begin
      sum_q    <= '0;
      moment_q <= '0;
    end else if (sum_step) begin
      for (int p = 0; p < NUM_POL; p++) begin
        moment_q[p] <= moment_q[p] + MOMENT_W'(sum_q[p]);
        sum_q[p]    <= sum_q[p] + SUM_W'(energy_q[p]);
      end
    end
  end

  // ===========================================================================
  // Centroid in quarter taps by counting candidates
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_q   <= '0;
      quotient_q <= '0;
    end else if (quotient_init) begin
      for (int p = 0; p < NUM_POL; p++) begin
        scaled_q[p]   <= MOMENT_W'(sum_q[p]);
        quotient_q[p] <= '0;
      end
    end else if (quotient_step) begin
      for (int p = 0; p < NUM_POL; p++) begin
        if (scaled_q[p] <= (moment_q[p] << 2)) begin
          quotient_q[p] <= quotient_q[p] + 1'b1;
        end
        scaled_q[p] <= scaled_q[p] + MOMENT_W'(sum_q[p]);
      end
    end
  end

  // ===========================================================================
  // Choice of the shifts
  // ===========================================================================

  logic signed [COST_W-1:0] centroid[NUM_POL];
  logic signed [SHIFT_W-1:0] best_centre;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0] best_split;

  function automatic logic signed [COST_W-1:0] distance(logic signed [COST_W-1:0] centroid_value,
                                                        int shift);
    logic signed [COST_W-1:0] offset;
    offset = centroid_value + COST_W'(8 * shift - 4 * CENTRE);
    return offset < 0 ? -offset : offset;
  endfunction

  // Candidates in ascending shift of row 1 (row 0 for the centring); the
  // first smallest cost wins
  always_comb begin
    logic signed [COST_W-1:0] best_cost;
    logic found;
    for (int p = 0; p < NUM_POL; p++) begin
      centroid[p] = (sum_q[p] == '0) ? COST_W'(4 * CENTRE) : COST_W'(quotient_q[p]);
    end

    best_centre = '0;
    best_cost = '0;
    found = 1'b0;
    for (int s = -SHIFT_MAX; s <= SHIFT_MAX; s++) begin
      logic signed [COST_W-1:0] cost;
      cost = distance(centroid[0], s);
      if (!found || cost < best_cost) begin
        best_centre = SHIFT_W'(s);
        best_cost = cost;
        found = 1'b1;
      end
    end

    best_split = '0;
    best_cost = '0;
    found = 1'b0;
    for (int s = -SHIFT_MAX; s <= SHIFT_MAX; s++) begin
      int other;
      logic signed [COST_W-1:0] cost;
      cost  = '0;
      other = s + int'(skew_q);
      if (other >= -SHIFT_MAX && other <= SHIFT_MAX) begin
        cost = distance(centroid[0], other) + distance(centroid[1], s);
        if (!found || cost < best_cost) begin
          best_split[0] = SHIFT_W'(other);
          best_split[1] = SHIFT_W'(s);
          best_cost = cost;
          found = 1'b1;
        end
      end
    end
  end

  assign centre_done_o  = last && !split_q;
  assign centre_shift_o = best_centre;
  assign shift_req_o    = last && split_q && !reinit_pending_i && !freeze_i && !soft_reset_i;
  assign shift_o        = best_split;

  // ===========================================================================
  // Count of applied shifts
  // ===========================================================================

  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_clear_i) begin
      count_q <= COUNT_W'(op_ack_i == OP_SHIFT);
    end else if (op_ack_i == OP_SHIFT && !(&count_q)) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign shift_count_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_taps, T >= 7 && T % 2 == 1)

  `WSC_ASSERT_KNOWN(a_busy_known, busy_q, clk_i, rst_ni)
  `WSC_ASSERT(a_start_idle, start |-> !busy_q, clk_i, rst_ni)
  `WSC_ASSERT(a_split_in_range, shift_req_o |-> (32'(magnitude) <= 32'(SHIFT_MAX) ||
              skew_q != skew_i || !current), clk_i, rst_ni)
  `WSC_ASSERT(a_split_aligns, shift_req_o |->
              (int'($signed(shift_o[0])) - int'($signed(shift_o[1])) == int'(skew_q)), clk_i,
              rst_ni)
  `WSC_ASSERT(a_no_act_when_restart, !(act && restart_o), clk_i, rst_ni)
  `WSC_ASSERT(a_quotient_range, busy_q |-> 32'(quotient_q[0]) <= QUARTERS &&
              32'(quotient_q[1]) <= QUARTERS, clk_i, rst_ni)

endmodule

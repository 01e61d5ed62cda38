// =============================================================================
// wsc_skew_align.sv: skew shift and row centring from row delays
// =============================================================================

`include "wsc_assert.svh"

module wsc_skew_align
  import wsc_pkg::*;
  import wsc_mon_arith_pkg::MON_MAG_W;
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

    // Row delays of the tap monitor and operations
    input logic                                   eval_start_i,
    input logic                                   eval_done_i,
    input logic [NUM_POL-1:0][ROW_DELAY_W-1:0]    row_delay_i,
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
  localparam int QUARTERS = 4 * CENTRE;
  localparam int unsigned COST_W = 10;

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
  assign magnitude  = SKEW_W'(wsc_mon_arith_pkg::magnitude(MON_MAG_W'(skew_i)));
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

  // A job waits for the first evaluation of the tap monitor that copies the
  // bank in its start clock or later, and decides when that one writes
  logic busy_q;
  logic split_q;
  logic armed_q;
  logic signed [SKEW_W-1:0] skew_q;
  logic start;
  logic last;
  logic drop;

  assign start = !busy_q && !soft_reset_i && !applied && (bank_epoch_i == acc_epoch_i) &&
                 (centre_due || act);
  assign last  = busy_q && armed_q && eval_done_i;
  // The last step of a split job raises its request even in the clock of an
  // operation, which then cancels it with a CANCEL event
  // A shift is never computed across a loss, on outputs the pilots cannot see
  assign drop  = busy_q && (soft_reset_i || (split_q && (reinit_pending_i || freeze_i)) ||
                            (applied && !last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      split_q <= 1'b0;
      armed_q <= 1'b0;
      skew_q  <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      split_q <= !centre_due;
      armed_q <= eval_start_i;
      skew_q  <= skew_i;
    end else if (drop || last) begin
      busy_q  <= 1'b0;
      armed_q <= 1'b0;
    end else if (busy_q && eval_start_i) begin
      armed_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Choice of the shifts
  // ===========================================================================

  localparam int unsigned CANDIDATES = 2 * SHIFT_MAX + 1;

  logic signed [COST_W-1:0] delay[NUM_POL];
  logic signed [SHIFT_W-1:0] best_centre;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0] best_split;
  logic signed [CANDIDATES-1:0][COST_W-1:0] centre_cost_q;
  logic signed [CANDIDATES-1:0][COST_W-1:0] split_cost_q;
  logic signed [CANDIDATES-1:0][SHIFT_W-1:0] split_other_q;
  logic        [CANDIDATES-1:0]             split_valid_q;

  function automatic logic signed [COST_W-1:0] distance(logic signed [COST_W-1:0] delay_value,
                                                        int shift);
    logic signed [COST_W-1:0] offset;
    offset = delay_value + COST_W'(8 * shift);
    return offset < 0 ? -offset : offset;
  endfunction

  // Candidates in ascending shift of row 1 (row 0 for the centring), with
  // the costs registered a clock before; the first smallest cost wins
  always_comb begin
    logic signed [COST_W-1:0] best_cost;
    logic found;
    // Sign extension by replication, because Verilator extends the signed
    // cast of this packed array select with zeros
    for (int p = 0; p < NUM_POL; p++) begin
      delay[p] = {{(COST_W - ROW_DELAY_W) {row_delay_i[p][ROW_DELAY_W-1]}}, row_delay_i[p]};
    end

    best_centre = '0;
    best_cost = '0;
    found = 1'b0;
    for (int s = -SHIFT_MAX; s <= SHIFT_MAX; s++) begin
      logic signed [COST_W-1:0] cost;
      cost = centre_cost_q[s+SHIFT_MAX];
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
      logic signed [COST_W-1:0] cost;
      cost = '0;
      if (split_valid_q[s+SHIFT_MAX]) begin
        cost = split_cost_q[s+SHIFT_MAX];
        if (!found || cost < best_cost) begin
          best_split[0] = split_other_q[s+SHIFT_MAX];
          best_split[1] = SHIFT_W'(s);
          best_cost = cost;
          found = 1'b1;
        end
      end
    end
  end

  // Costs and choice are registered every clock. The row delays are
  // written long before the evaluation ends and the skew is held from the
  // start of the job, so the registers hold the choice of the decision
  // clock. A split candidate whose other shift lies outside the range is
  // marked and skipped by the choice.
  logic signed [SHIFT_W-1:0]              best_centre_q;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0] best_split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centre_cost_q <= '0;
      split_cost_q  <= '0;
      split_other_q <= '0;
      split_valid_q <= '0;
      best_centre_q <= '0;
      best_split_q  <= '0;
    end else begin
      for (int s = -SHIFT_MAX; s <= SHIFT_MAX; s++) begin
        int other;
        other = s + int'(skew_q);
        centre_cost_q[s+SHIFT_MAX] <= distance(delay[0], s);
        split_cost_q[s+SHIFT_MAX]  <= distance(delay[0], other) + distance(delay[1], s);
        split_other_q[s+SHIFT_MAX] <= SHIFT_W'(other);
        split_valid_q[s+SHIFT_MAX] <= (other >= -SHIFT_MAX) && (other <= SHIFT_MAX);
      end
      best_centre_q <= best_centre;
      best_split_q  <= best_split;
    end
  end

  assign centre_done_o  = last && !split_q;
  assign centre_shift_o = best_centre_q;
  assign shift_req_o    = last && split_q && !reinit_pending_i && !freeze_i && !soft_reset_i;
  assign shift_o        = best_split_q;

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
  `WSC_ASSERT(a_delay_range, last |-> (int'(delay[0]) >= -QUARTERS) && (int'(delay[0]) <= QUARTERS)
              && (int'(delay[1]) >= -QUARTERS) && (int'(delay[1]) <= QUARTERS), clk_i, rst_ni)
  `WSC_ASSERT(a_armed_busy, armed_q |-> busy_q, clk_i, rst_ni)
  `WSC_ASSERT(a_choice_current,
              last |-> (best_split_q == best_split) && (best_centre_q == best_centre), clk_i,
              rst_ni)
  `WSC_ASSERT(a_choice_inputs_settled, last |-> (row_delay_i == $past(row_delay_i, 2)
                                       ) && (skew_q == $past(skew_q, 2)), clk_i, rst_ni)

endmodule

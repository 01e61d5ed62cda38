// =============================================================================
// wsc_grad_accum.sv: accumulators, coefficient operations and output
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_accum
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_adapt_pkg::*;
  import wsc_pkg::SHIFT_W;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  logic                                           adapt_i,
    input  logic                                           freeze_i,
    input  logic                                           inc_valid_i,
    input  inc_t     [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] inc_i,
    input  coef_op_e                                       op_grant_i,
    input  logic                                           op_load_i,
    input  coef_t    [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] stage_i,
    input  logic                                           stage_identity_i,
    input  logic                                           op_reinit_i,
    input  logic signed [SHIFT_W-1:0]                      centre_shift_i,
    input  logic                                           op_shift_i,
    input  logic signed [NUM_POL-1:0][SHIFT_W-1:0]         shift_i,
    input  logic                                           op_rotate_i,
    input  logic     [ROT_ANGLE_W-1:0]                     rot_angle_i,
    output logic     [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_sat_o,
    output acc_t     [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_o,
    output dpc_acc_t [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_top_o,
    output logic     [    EPOCH_W-1:0]                     epoch_o,
    output logic                                           epoch_step_o,
    output coef_t    [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_o,
    output logic     [    EPOCH_W-1:0]                     coef_epoch_o,
    output delay_report_t                                  coef_delay_o,
    output logic                                           coef_load_o
);

  localparam int unsigned TAP_W = $clog2(T);
  localparam int unsigned CENTRE = (T - 1) / 2;
  localparam int SHIFT_MAX = int'((T - 1) / 4);

  typedef acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_set_t;
  typedef acc_t [NUM_POL-1:0][T-1:0] acc_row_t;
  typedef coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_set_t;

  function automatic logic in_range(logic [SHIFT_W-1:0] shift);
    return int'($signed(shift)) >= -SHIFT_MAX && int'($signed(shift)) <= SHIFT_MAX;
  endfunction

  // Taps move by two per symbol of shift, and vacated taps take zero
  function automatic acc_row_t shifted_row(acc_row_t row, logic signed [SHIFT_W-1:0] shift);
    acc_row_t moved;
    moved = '0;
    for (int s = -SHIFT_MAX; s <= SHIFT_MAX; s++) begin
      if (shift == SHIFT_W'(s)) begin
        for (int q = 0; q < NUM_POL; q++) begin
          for (int t = 0; t < T; t++) begin
            if (t - 2 * s >= 0 && t - 2 * s < T) begin
              moved[q][t] = row[q][t-2*s];
            end
          end
        end
      end
    end
    return moved;
  endfunction

  function automatic acc_set_t identity_acc();
    acc_set_t set;
    set = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      set[p][p][CENTRE].re = ACC_UNITY;
    end
    return set;
  endfunction

  function automatic dpc_acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] top_of(acc_set_t set);
    dpc_acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] top;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          top[p][q][t].re = set[p][q][t].re[ACC_W-1:DPC_A_SHIFT];
          top[p][q][t].im = set[p][q][t].im[ACC_W-1:DPC_A_SHIFT];
        end
      end
    end
    return top;
  endfunction

  function automatic coef_set_t coef_of(acc_set_t set);
    coef_set_t coef;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          coef[p][q][t].re = acc_to_coef(set[p][q][t].re);
          coef[p][q][t].im = acc_to_coef(set[p][q][t].im);
        end
      end
    end
    return coef;
  endfunction

  localparam acc_set_t ACC_IDENTITY = identity_acc();
  localparam coef_set_t COEF_IDENTITY = coef_of(ACC_IDENTITY);
  localparam coef_set_t STAGE_IDENTITY = wsc_coef_set#(T)::identity();

  acc_set_t acc_d, acc_q;
  acc_set_t acc_operated;
  // Copy of the upper accumulator bits for the DPC products, which keeps
  // their multipliers off the fanout of the accumulators
  (* keep *) dpc_acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_top_q;
  acc_set_t updated;
  logic [EPOCH_W-1:0] epoch_d, epoch_q;
  delay_report_t op_delay;
  delay_report_t pending_delay_d, pending_delay_q;
  acc_row_t centred;
  acc_row_t negated;
  acc_row_t centred_negated;
  coef_set_t load_set;

  coef_op_e op_apply;
  logic update_en;
  logic [NUM_POL-1:0][NUM_POL-1:0][T-1:0] update_sat;

  logic rotate_busy;
  logic rotate_write;
  logic [TAP_W-1:0] rotate_tap;
  acc_t [NUM_POL-1:0][NUM_POL-1:0] rotate_acc;

  logic change_d, change_q;
  logic coef_take;
  coef_set_t coef_q;
  logic [EPOCH_W-1:0] coef_epoch_q;
  delay_report_t coef_delay_q;
  logic coef_load_q;
  logic [NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_sat_q;

  // ===========================================================================
  // Operation of the clock
  // ===========================================================================

  // The control unit grants the operation of each clock a clock ahead, with
  // a copy of the rotation in flight, and a soft reset overrides it
  assign op_apply = clear_i ? OP_NONE : op_grant_i;

`ifndef SYNTHESIS
  // Priority of the requests: a rotation in flight holds off
  // re-initializations, shifts and rotations, which read the accumulators,
  // but never a load, which overwrites them
  coef_op_e op_arbitrated;

  always_comb begin
    op_arbitrated = OP_NONE;
    if (!clear_i) begin
      if (op_load_i) begin
        op_arbitrated = OP_LOAD;
      end else if (!rotate_busy && op_reinit_i) begin
        op_arbitrated = OP_REINIT;
      end else if (!rotate_busy && op_shift_i) begin
        op_arbitrated = OP_SHIFT;
      end else if (!rotate_busy && op_rotate_i) begin
        op_arbitrated = OP_ROTATE;
      end
    end
  end
`endif

  // ===========================================================================
  // Rotation
  // ===========================================================================

  wsc_grad_rotate #(
      .T    (T),
      .TAP_W(TAP_W)
  ) u_rotate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .start_i    (op_apply == OP_ROTATE),
      .abort_i    (op_apply == OP_LOAD),
      .angle_i    (rot_angle_i),
      .acc_i      (acc_q),
      .busy_o     (rotate_busy),
      .write_o    (rotate_write),
      .write_tap_o(rotate_tap),
      .write_acc_o(rotate_acc)
  );

  // ===========================================================================
  // Update: acc + inc, with the increment formed a clock earlier
  // ===========================================================================

  // Both limits are compared in carry-save form beside the sum, so the
  // clamp is ready with the sum
  typedef struct packed {
    logic signed [ACC_W-1:0] value;
    logic                    clamped;
  } sum_t;

  function automatic sum_t saturated_sum(logic signed [ACC_W-1:0] acc,
                                         logic signed [INC_W-1:0] inc);
    wsc_carry_save#(UPDATE_W, 3)::clamp_t limited;
    sum_t sum;
    limited = wsc_carry_save#(UPDATE_W, 3)::clamp(UPDATE_W'(acc), UPDATE_W'(inc),
                                                   UPDATE_W'(ACC_MAX));
    sum.value   = limited.value[ACC_W-1:0];
    sum.clamped = limited.above || limited.below;
    return sum;
  endfunction

  always_comb begin
    update_sat = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          sum_t sum_re;
          sum_t sum_im;
          sum_re = saturated_sum(acc_q[p][q][t].re, inc_i[p][q][t].re);
          sum_im = saturated_sum(acc_q[p][q][t].im, inc_i[p][q][t].im);
          updated[p][q][t].re = sum_re.value;
          updated[p][q][t].im = sum_im.value;
          update_sat[p][q][t] = sum_re.clamped | sum_im.clamped;
        end
      end
    end
  end

  assign update_en = inc_valid_i && (op_apply == OP_NONE) && !rotate_busy && adapt_i && !freeze_i &&
      !clear_i;

  // ===========================================================================
  // Accumulators and epoch
  // ===========================================================================

  // A load takes the staging window or the identity
  assign load_set = stage_identity_i ? STAGE_IDENTITY : stage_i;

  // Row 0 is negated ahead of the shift, which comes late from the port;
  // vacated taps are zero either way
  always_comb begin
    for (int q = 0; q < NUM_POL; q++) begin
      for (int t = 0; t < T; t++) begin
        negated[q][t].re = sat_negate(acc_q[0][q][t].re);
        negated[q][t].im = sat_negate(acc_q[0][q][t].im);
      end
    end
  end

  assign centred = shifted_row(acc_q[0], centre_shift_i);
  assign centred_negated = shifted_row(negated, centre_shift_i);

  // The update is selected last, because its sum is the latest input
  always_comb begin
    acc_operated = acc_q;
    unique case (op_apply)
      OP_LOAD: begin
        for (int p = 0; p < NUM_POL; p++) begin
          for (int q = 0; q < NUM_POL; q++) begin
            for (int t = 0; t < T; t++) begin
              acc_operated[p][q][t].re = ACC_W'(sat_coef(load_set[p][q][t].re)) <<< ACC_TO_COEF;
              acc_operated[p][q][t].im = ACC_W'(sat_coef(load_set[p][q][t].im)) <<< ACC_TO_COEF;
            end
          end
        end
      end
      // Row 0 is centred, and row 1 becomes its orthogonal complement
      OP_REINIT: begin
        acc_operated[0] = centred;
        for (int t = 0; t < T; t++) begin
          acc_operated[1][0][t].re = centred_negated[1][T-1-t].re;
          acc_operated[1][0][t].im = centred[1][T-1-t].im;
          acc_operated[1][1][t].re = centred[0][T-1-t].re;
          acc_operated[1][1][t].im = centred_negated[0][T-1-t].im;
        end
      end
      OP_SHIFT: begin
        for (int p = 0; p < NUM_POL; p++) begin
          acc_operated[p] = shifted_row(acc_q[p], shift_i[p]);
        end
      end
      OP_ROTATE: begin
      end
      default: begin
        if (rotate_write) begin
          for (int p = 0; p < NUM_POL; p++) begin
            for (int q = 0; q < NUM_POL; q++) begin
              acc_operated[p][q][rotate_tap] = rotate_acc[p][q];
            end
          end
        end
      end
    endcase
  end

  assign acc_d = update_en ? updated : acc_operated;

  assign epoch_d = (op_apply != OP_NONE) ? epoch_q + 1'b1 : epoch_q;

  // Delay report of the operation, merged until a set carries it
  logic signed [SHIFT_W-1:0] row_shift;

  always_comb begin
    op_delay  = DELAY_EMPTY;
    row_shift = '0;
    unique case (op_apply)
      OP_LOAD, OP_REINIT: begin
        op_delay.op      = 1'b1;
        op_delay.unknown = 1'b1;
      end
      OP_SHIFT: begin
        op_delay.op = 1'b1;
        for (int p = 0; p < NUM_POL; p++) begin
          row_shift = shift_i[p];
          op_delay.shift[p] = DELAY_W'(int'(row_shift));
        end
      end
      OP_ROTATE: begin
        op_delay.op = 1'b1;
      end
      default: begin
      end
    endcase
    pending_delay_d = delay_merge(coef_take ? DELAY_EMPTY : pending_delay_q, op_delay);
  end

  // Terms are checked against the epoch of the clock that writes them
  assign epoch_step_o = (op_apply != OP_NONE);
  assign epoch_o = epoch_q;
  assign acc_o = acc_q;
  assign acc_top_o = acc_top_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q           <= ACC_IDENTITY;
      acc_top_q       <= top_of(ACC_IDENTITY);
      epoch_q         <= '0;
      pending_delay_q <= DELAY_EMPTY;
    end else if (clear_i) begin
      acc_q           <= ACC_IDENTITY;
      acc_top_q       <= top_of(ACC_IDENTITY);
      epoch_q         <= '0;
      pending_delay_q <= DELAY_EMPTY;
    end else begin
      acc_q           <= acc_d;
      acc_top_q       <= top_of(acc_d);
      epoch_q         <= epoch_d;
      pending_delay_q <= pending_delay_d;
    end
  end

  // ===========================================================================
  // Coefficient output
  // ===========================================================================

  // The output register follows the accumulators one clock after each
  // change, except while a rotation is in flight, so it always holds one
  // whole set with its epoch.
  assign change_d  = (op_apply != OP_NONE) || rotate_write || update_en;
  assign coef_take = change_q && !rotate_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q     <= 1'b0;
      coef_q       <= COEF_IDENTITY;
      coef_epoch_q <= '0;
      coef_delay_q <= DELAY_EMPTY;
      coef_load_q  <= 1'b0;
      acc_sat_q    <= '0;
    end else if (clear_i) begin
      change_q     <= 1'b0;
      coef_q       <= COEF_IDENTITY;
      coef_epoch_q <= '0;
      coef_delay_q <= DELAY_EMPTY;
      coef_load_q  <= 1'b0;
      acc_sat_q    <= '0;
    end else begin
      change_q    <= change_d;
      coef_load_q <= coef_take;
      acc_sat_q   <= update_en ? update_sat : '0;
      if (coef_take) begin
        coef_q       <= coef_of(acc_q);
        coef_epoch_q <= epoch_q;
        coef_delay_q <= pending_delay_q;
      end
    end
  end

  assign coef_o       = coef_q;
  assign coef_epoch_o = coef_epoch_q;
  assign coef_delay_o = coef_delay_q;
  assign coef_load_o  = coef_load_q;
  // The event is kept per accumulator and joined by the control unit, to
  // keep the wide OR out of the clock of the update
  assign acc_sat_o    = acc_sat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_taps_odd, T >= 3 && T % 2 == 1)
  `WSC_ASSERT(a_acc_top_copy, acc_top_q == top_of(acc_q), clk_i, rst_ni)

  `WSC_ASSERT(a_op_arbitrated, op_apply == op_arbitrated, clk_i, rst_ni)
  `WSC_ASSERT(a_load_ack_pending, (op_apply == OP_LOAD) |-> op_load_i, clk_i, rst_ni)
  `WSC_ASSERT(a_reinit_ack_pending, (op_apply == OP_REINIT) |-> op_reinit_i, clk_i, rst_ni)
  `WSC_ASSERT(a_rotate_ack_pending, (op_apply == OP_ROTATE) |-> op_rotate_i, clk_i, rst_ni)
  `WSC_ASSERT(a_shift_ack_pending, (op_apply == OP_SHIFT) |-> op_shift_i, clk_i, rst_ni)
  `WSC_ASSERT(a_shift_range, op_shift_i |-> (in_range(shift_i[0]) && in_range(shift_i[1])),
              clk_i, rst_ni)
  `WSC_ASSERT(a_centre_range, op_reinit_i |-> in_range(centre_shift_i), clk_i, rst_ni)
  `WSC_ASSERT(a_load_never_waits, (op_load_i && !clear_i) |-> (op_apply == OP_LOAD), clk_i, rst_ni)
  `WSC_ASSERT(a_no_update_with_op, update_en |-> (op_apply == OP_NONE && !rotate_write), clk_i,
              rst_ni)
  `WSC_ASSERT(a_epoch_on_op, !$past(clear_i) |-> (epoch_q == EPOCH_W'($past(epoch_q) + ($past
                             (op_apply) != OP_NONE))), clk_i, rst_ni)
  `WSC_ASSERT(a_coef_load_after_change, coef_load_o |-> $past(change_q), clk_i, rst_ni)

  // Every operation reaches the bank in the report of the first set that
  // holds it, and a set carries a report exactly when its epoch is new
  `WSC_ASSERT(a_op_reported, (op_apply != OP_NONE) |=> pending_delay_q.op || $past(clear_i),
              clk_i, rst_ni)
  `WSC_ASSERT(a_report_with_epoch,
              coef_take && !clear_i |=> coef_delay_q.op == (coef_epoch_q != $past(coef_epoch_q)),
              clk_i, rst_ni)
  `WSC_ASSERT(a_unknown_reported, (op_apply == OP_LOAD || op_apply == OP_REINIT) && !coef_take
              |=> pending_delay_q.unknown || $past(clear_i), clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_op_apply_known, op_apply, clk_i, rst_ni)

  // No accumulator or coefficient wraps
  for (genvar p = 0; p < NUM_POL; p++) begin : g_row_check
    for (genvar q = 0; q < NUM_POL; q++) begin : g_col_check
      for (genvar t = 0; t < T; t++) begin : g_tap_check
        `WSC_ASSERT(a_acc_no_wrap, acc_q[p][q][t].re != ACC_WRAP && acc_q[p][q][t].im != ACC_WRAP,
                    clk_i, rst_ni)
        `WSC_ASSERT(a_coef_no_wrap,
                    coef_q[p][q][t].re != COEF_WRAP && coef_q[p][q][t].im != COEF_WRAP, clk_i,
                    rst_ni)
      end
    end
  end

  // Negations of the re-initialization are exact
  for (genvar t = 0; t < T; t++) begin : g_reinit_check
    `WSC_ASSERT(a_reinit_exact,
                (op_apply == OP_REINIT) |->
                ((ACC_W + 1)'(acc_d[1][0][t].re) == -(ACC_W + 1)'(centred[1][T-1-t].re) &&
                 (ACC_W + 1)'(acc_d[1][1][t].im) == -(ACC_W + 1)'(centred[0][T-1-t].im)),
                clk_i, rst_ni)
  end

endmodule

// =============================================================================
// wsc_coef_arb_checker.sv: arbitration and epoch of coefficient operations
// =============================================================================

`include "wsc_assert.svh"

module wsc_coef_arb_checker
  import wsc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic               op_load_i,
    input logic               op_reinit_i,
    input logic               op_shift_i,
    input logic               op_rotate_i,
    input coef_op_e           op_apply,
    input logic               rotate_busy,
    input logic               rotate_write,
    input logic               update_en,
    input logic [EPOCH_W-1:0] epoch_q
);

  // ===========================================================================
  // Terms
  // ===========================================================================

  logic               applied;
  logic [        2:0] writers;
  logic               one_writer;
  logic               ack_of_request;
  logic               load_first;
  logic               rotation_idle;
  coef_op_e           arbitrated;
  logic               grant_exact;
  logic               epoch_step;
  logic [EPOCH_W-1:0] epoch_expected;
  logic               checked_q;
  logic               applied_q;
  logic               clear_q;
  logic [EPOCH_W-1:0] epoch_prev_q;

  assign applied = (op_apply != OP_NONE);
  assign writers = {applied, rotate_write, update_en};
  assign one_writer = ((writers & (writers - 1'b1)) == 3'b000);
  assign ack_of_request = ((op_apply != OP_LOAD) || op_load_i)
                       && ((op_apply != OP_REINIT) || op_reinit_i)
                       && ((op_apply != OP_SHIFT) || op_shift_i)
                       && ((op_apply != OP_ROTATE) || op_rotate_i)
                       && (!applied || !clear_i);
  assign load_first = !op_load_i || clear_i || (op_apply == OP_LOAD);
  assign rotation_idle = !(op_apply inside {OP_REINIT, OP_SHIFT, OP_ROTATE}) || !rotate_busy;

  // The operation granted a clock ahead by the control unit, against the
  // priority of the requests of its clock and the rotation of the engine
  always_comb begin
    arbitrated = OP_NONE;
    if (clear_i) begin
      arbitrated = OP_NONE;
    end else if (op_load_i) begin
      arbitrated = OP_LOAD;
    end else if (!rotate_busy && op_reinit_i) begin
      arbitrated = OP_REINIT;
    end else if (!rotate_busy && op_shift_i) begin
      arbitrated = OP_SHIFT;
    end else if (!rotate_busy && op_rotate_i) begin
      arbitrated = OP_ROTATE;
    end
  end

  assign grant_exact = (op_apply == arbitrated);

  // Previous clock, for the epoch step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q    <= 1'b0;
      applied_q    <= 1'b0;
      clear_q      <= 1'b0;
      epoch_prev_q <= '0;
    end else begin
      checked_q    <= 1'b1;
      applied_q    <= applied;
      clear_q      <= clear_i;
      epoch_prev_q <= epoch_q;
    end
  end

  assign epoch_expected = clear_q ? '0 : epoch_prev_q + EPOCH_W'(applied_q);
  assign epoch_step = !checked_q || (epoch_q == epoch_expected);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      one_writer_a: assert (one_writer);
      ack_of_request_a: assert (ack_of_request);
      load_first_a: assert (load_first);
      rotation_idle_a: assert (rotation_idle);
      grant_exact_a: assert (grant_exact);
      epoch_step_a: assert (epoch_step);
    end
  end
`else
  `WSC_ASSERT(one_writer_a, $onehot0({op_apply != OP_NONE, rotate_write, update_en}), clk_i,
              rst_ni)
  `WSC_ASSERT(ack_of_request_a,
              (op_apply != OP_NONE) |-> !clear_i && (op_apply != OP_LOAD || op_load_i)
              && (op_apply != OP_REINIT || op_reinit_i) && (op_apply != OP_ROTATE || op_rotate_i)
              && (op_apply != OP_SHIFT || op_shift_i),
              clk_i, rst_ni)
  `WSC_ASSERT(load_first_a, op_load_i && !clear_i |-> op_apply == OP_LOAD, clk_i, rst_ni)
  `WSC_ASSERT(rotation_idle_a, op_apply inside {OP_REINIT, OP_SHIFT, OP_ROTATE} |-> !rotate_busy, clk_i,
              rst_ni)
  `WSC_ASSERT(grant_exact_a, grant_exact, clk_i, rst_ni)
  `WSC_ASSERT(epoch_step_a, checked_q |-> epoch_q == epoch_expected, clk_i, rst_ni)
`endif

endmodule

// =============================================================================
// wsc_coef_request_checker.sv: coefficient requests applied or cancelled
// =============================================================================

`include "wsc_assert.svh"

module wsc_coef_request_checker
  import wsc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic soft_reset,

    // Sources, pending requests and acknowledge
    input logic     load_raise,
    input logic     reinit_raise,
    input logic     rotate_raise,
    input logic     shift_raise,
    input logic [EPOCH_W-1:0] rotate_epoch,
    input logic [EPOCH_W-1:0] acc_epoch,
    input logic     load_pending,
    input logic     reinit_pending,
    input logic     rotate_pending,
    input logic     shift_pending,
    input coef_op_e op_ack,

    // Events and their counters
    input logic               load_event,
    input logic               reinit_event,
    input logic               rotate_event,
    input logic               cancel_event,
    input logic               load_clear,
    input logic               cancel_clear,
    input logic [COUNT_W-1:0] load_count,
    input logic [COUNT_W-1:0] cancel_count
);

  // ===========================================================================
  // Previous clock
  // ===========================================================================

  logic               checked_q;
  logic               soft_reset_q;
  logic               load_raise_q;
  logic               reinit_raise_q;
  logic               rotate_raise_q;
  logic               shift_raise_q;
  logic               load_pending_q;
  logic               reinit_pending_q;
  logic               rotate_pending_q;
  logic               shift_pending_q;
  coef_op_e           op_ack_q;
  logic               load_event_q;
  logic               cancel_event_q;
  logic               load_clear_q;
  logic               cancel_clear_q;
  logic [COUNT_W-1:0] load_count_q;
  logic [COUNT_W-1:0] cancel_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q        <= 1'b0;
      soft_reset_q     <= 1'b0;
      load_raise_q     <= 1'b0;
      reinit_raise_q   <= 1'b0;
      rotate_raise_q   <= 1'b0;
      shift_raise_q    <= 1'b0;
      load_pending_q   <= 1'b0;
      reinit_pending_q <= 1'b0;
      rotate_pending_q <= 1'b0;
      shift_pending_q  <= 1'b0;
      op_ack_q         <= OP_NONE;
      load_event_q     <= 1'b0;
      cancel_event_q   <= 1'b0;
      load_clear_q     <= 1'b0;
      cancel_clear_q   <= 1'b0;
      load_count_q     <= '0;
      cancel_count_q   <= '0;
    end else begin
      checked_q        <= 1'b1;
      soft_reset_q     <= soft_reset;
      load_raise_q     <= load_raise;
      reinit_raise_q   <= reinit_raise;
      rotate_raise_q   <= rotate_raise;
      shift_raise_q    <= shift_raise;
      load_pending_q   <= load_pending;
      reinit_pending_q <= reinit_pending;
      rotate_pending_q <= rotate_pending;
      shift_pending_q  <= shift_pending;
      op_ack_q         <= op_ack;
      load_event_q     <= load_event;
      cancel_event_q   <= cancel_event;
      load_clear_q     <= load_clear;
      cancel_clear_q   <= cancel_clear;
      load_count_q     <= load_count;
      cancel_count_q   <= cancel_count;
    end
  end

  // ===========================================================================
  // Terms
  // ===========================================================================

  // A request is pending in the next clock or its clock raises CANCEL
  logic reinit_kept;
  logic rotate_kept;
  logic shift_kept;
  logic load_kept;
  // A pending request leaves only when applied, cancelled or soft reset
  logic reinit_left;
  logic rotate_left;
  logic shift_left;
  logic load_left;
  // Nothing is applied twice or without its request
  logic ack_pending;
  logic applied_once;
  logic load_once;
  // CANCEL only with a cancellation, and each applied kind its own event
  logic cancel_real;
  logic events_match;
  // Counts step by one event, saturating
  logic load_counted;
  logic cancel_counted;

  function automatic logic [COUNT_W-1:0] counted(logic [COUNT_W-1:0] count, logic event_seen,
                                                 logic clear);
    if (clear) return COUNT_W'(event_seen);
    if (event_seen && !(&count)) return count + 1'b1;
    return count;
  endfunction

  assign reinit_kept = !checked_q || !reinit_raise_q || soft_reset_q || reinit_pending
                     || cancel_event_q;
  assign rotate_kept = !checked_q || !rotate_raise_q || soft_reset_q || rotate_pending
                     || cancel_event_q;
  assign shift_kept = !checked_q || !shift_raise_q || soft_reset_q || shift_pending
                    || cancel_event_q;
  assign load_kept = !checked_q || !load_raise_q || load_pending;

  assign reinit_left = !checked_q || !reinit_pending_q || reinit_pending || soft_reset_q
                     || (op_ack_q == OP_REINIT) || cancel_event_q;
  assign rotate_left = !checked_q || !rotate_pending_q || rotate_pending || soft_reset_q
                     || (op_ack_q == OP_ROTATE) || cancel_event_q;
  assign shift_left = !checked_q || !shift_pending_q || shift_pending || soft_reset_q
                    || (op_ack_q == OP_SHIFT) || cancel_event_q;
  assign load_left = !checked_q || !load_pending_q || load_pending || (op_ack_q == OP_LOAD);

  assign ack_pending = ((op_ack != OP_LOAD) || load_pending)
                    && ((op_ack != OP_REINIT) || reinit_pending)
                    && ((op_ack != OP_ROTATE) || rotate_pending)
                    && ((op_ack != OP_SHIFT) || shift_pending);
  assign applied_once = !checked_q || (op_ack_q == OP_NONE)
                     || (!reinit_pending && !rotate_pending && !shift_pending);
  assign load_once = !checked_q || (op_ack_q != OP_LOAD) || load_raise_q || !load_pending;

  assign cancel_real = !cancel_event || ((op_ack != OP_NONE) && (reinit_raise || rotate_raise
                     || shift_raise || (reinit_pending && (op_ack != OP_REINIT))
                     || (shift_pending && (op_ack != OP_SHIFT))
                     || (rotate_pending && (op_ack != OP_ROTATE))))
                     || (rotate_raise && (rotate_epoch != acc_epoch));
  assign events_match = (load_event == (op_ack == OP_LOAD))
                     && (reinit_event == (op_ack == OP_REINIT))
                     && (rotate_event == (op_ack == OP_ROTATE));

  assign load_counted = !checked_q
                     || (load_count == counted(load_count_q, load_event_q, load_clear_q));
  assign cancel_counted = !checked_q
                       || (cancel_count == counted(cancel_count_q, cancel_event_q, cancel_clear_q));

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      reinit_kept_a: assert (reinit_kept);
      rotate_kept_a: assert (rotate_kept);
      shift_kept_a: assert (shift_kept);
      load_kept_a: assert (load_kept);
      reinit_left_a: assert (reinit_left);
      rotate_left_a: assert (rotate_left);
      shift_left_a: assert (shift_left);
      load_left_a: assert (load_left);
      ack_pending_a: assert (ack_pending);
      applied_once_a: assert (applied_once);
      load_once_a: assert (load_once);
      cancel_real_a: assert (cancel_real);
      events_match_a: assert (events_match);
      load_counted_a: assert (load_counted);
      cancel_counted_a: assert (cancel_counted);
    end
  end
`else
  `WSC_ASSERT(reinit_kept_a, reinit_raise && !soft_reset && !cancel_event |=> reinit_pending,
              clk_i, rst_ni)
  `WSC_ASSERT(rotate_kept_a, rotate_raise && !soft_reset && !cancel_event |=> rotate_pending,
              clk_i, rst_ni)
  `WSC_ASSERT(shift_kept_a, shift_raise && !soft_reset && !cancel_event |=> shift_pending,
              clk_i, rst_ni)
  `WSC_ASSERT(load_kept_a, load_raise |=> load_pending, clk_i, rst_ni)
  `WSC_ASSERT(reinit_left_a,
              reinit_pending && !soft_reset && op_ack != OP_REINIT && !cancel_event
              |=> reinit_pending, clk_i, rst_ni)
  `WSC_ASSERT(rotate_left_a,
              rotate_pending && !soft_reset && op_ack != OP_ROTATE && !cancel_event
              |=> rotate_pending, clk_i, rst_ni)
  `WSC_ASSERT(shift_left_a,
              shift_pending && !soft_reset && op_ack != OP_SHIFT && !cancel_event
              |=> shift_pending, clk_i, rst_ni)
  `WSC_ASSERT(load_left_a, load_pending && op_ack != OP_LOAD |=> load_pending, clk_i, rst_ni)
  `WSC_ASSERT(ack_pending_a, ack_pending, clk_i, rst_ni)
  `WSC_ASSERT(applied_once_a,
              op_ack != OP_NONE |=> !reinit_pending && !rotate_pending && !shift_pending, clk_i,
              rst_ni)
  `WSC_ASSERT(load_once_a, op_ack == OP_LOAD && !load_raise |=> !load_pending, clk_i, rst_ni)
  `WSC_ASSERT(cancel_real_a, cancel_event |-> cancel_real, clk_i, rst_ni)
  `WSC_ASSERT(events_match_a, events_match, clk_i, rst_ni)
  `WSC_ASSERT(load_counted_a, checked_q |-> load_counted, clk_i, rst_ni)
  `WSC_ASSERT(cancel_counted_a, checked_q |-> cancel_counted, clk_i, rst_ni)
`endif

endmodule

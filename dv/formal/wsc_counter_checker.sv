// =============================================================================
// wsc_counter_checker.sv: event flags and saturating event counters
// =============================================================================

`include "wsc_assert.svh"

module wsc_counter_checker
  import wsc_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 16,
    parameter int unsigned WIDTH        = COUNT_W
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [     EVENT_W-1:0]              events_i,
    input logic [     EVENT_W-1:0]              event_clear_i,
    input logic [NUM_COUNTERS-1:0]              counter_clear_i,
    input logic [     EVENT_W-1:0]              flags_q,
    input logic [     EVENT_W-1:0]              mask_q,
    input logic                                 irq_q,
    input logic [NUM_COUNTERS-1:0][  WIDTH-1:0] count_q
);

  // Event of each counter, in register order from CNT_RSAT
  localparam int unsigned COUNTED[16] = '{
      EV_RSAT,
      EV_XSAT,
      EV_COMMIT,
      EV_LOAD,
      EV_CANCEL,
      EV_FAST_LOSS,
      EV_LOS_SET,
      EV_SEQ,
      EV_ACC_SAT,
      EV_ROTATE,
      EV_REINIT,
      EV_SINGULAR,
      EV_SLIP,
      EV_UNLOCK,
      EV_WRONG,
      EV_ZSAT
  };

  // ===========================================================================
  // Previous clock
  // ===========================================================================

  logic                                 checked_q;
  logic [     EVENT_W-1:0]              events_q;
  logic [     EVENT_W-1:0]              clear_q;
  logic [NUM_COUNTERS-1:0]              counter_clear_q;
  logic [     EVENT_W-1:0]              flags_prev_q;
  logic [NUM_COUNTERS-1:0][  WIDTH-1:0] count_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q       <= 1'b0;
      events_q        <= '0;
      clear_q         <= '0;
      counter_clear_q <= '0;
      flags_prev_q    <= '0;
      count_prev_q    <= '0;
    end else begin
      checked_q       <= 1'b1;
      events_q        <= events_i;
      clear_q         <= event_clear_i;
      counter_clear_q <= counter_clear_i;
      flags_prev_q    <= flags_q;
      count_prev_q    <= count_q;
    end
  end

  // ===========================================================================
  // Terms
  // ===========================================================================

  logic counts_step;
  logic flags_step;
  logic irq_level;

  // A count steps by one per event, sticks at all ones, and a clear leaves
  // the event of its clock
  always_comb begin
    counts_step = 1'b1;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      logic [WIDTH:0] expected;
      if (counter_clear_q[k]) begin
        expected = (WIDTH + 1)'(events_q[COUNTED[k]]);
      end else begin
        expected = (WIDTH + 1)'(count_prev_q[k]) + (WIDTH + 1)'(events_q[COUNTED[k]]);
        if (expected[WIDTH]) expected = {1'b0, {WIDTH{1'b1}}};
      end
      counts_step &= !checked_q || ((WIDTH + 1)'(count_q[k]) == expected);
    end
  end

  assign flags_step = !checked_q || (flags_q == ((flags_prev_q & ~clear_q) | events_q));
  assign irq_level = (irq_q == |(flags_q & mask_q));

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      counts_step_a: assert (counts_step);
      flags_step_a: assert (flags_step);
      irq_level_a: assert (irq_level);
    end
  end
`else
  `WSC_ASSERT(counts_step_a, checked_q |-> counts_step, clk_i, rst_ni)
  `WSC_ASSERT(flags_step_a, checked_q |-> flags_step, clk_i, rst_ni)
  `WSC_ASSERT(irq_level_a, irq_level, clk_i, rst_ni)
`endif

endmodule

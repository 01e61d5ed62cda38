// =============================================================================
// wsc_event_counters.sv: event flags, mask, counters and interrupt
// =============================================================================

`include "wsc_assert.svh"

module wsc_event_counters
  import wsc_pkg::*;
#(
    parameter  int unsigned WIDTH        = COUNT_W,
    localparam int unsigned NUM_COUNTERS = (32'(REG_CNT_ZSAT) - 32'(REG_CNT_RSAT)) / 4 + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [EVENT_W-1:0] events_i,

    // Register access
    input  logic                               mask_write_i,
    input  logic [  APB_DATA_W-1:0]            write_data_i,
    input  logic [  APB_STRB_W-1:0]            write_strobe_i,
    input  logic [     EVENT_W-1:0]            event_clear_i,
    input  logic [NUM_COUNTERS-1:0]            counter_clear_i,
    output logic [     EVENT_W-1:0]            flags_o,
    output logic [     EVENT_W-1:0]            mask_o,
    output logic [NUM_COUNTERS-1:0][WIDTH-1:0] counters_o,

    output logic irq_o
);

  // Counters in register order, from CNT_RSAT upward
  localparam int unsigned COUNTER_EVENT[NUM_COUNTERS] = '{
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
  // Flags and mask
  // ===========================================================================

  logic [EVENT_W-1:0] flags_d;
  logic [EVENT_W-1:0] flags_q;
  logic [EVENT_W-1:0] mask_d;
  logic [EVENT_W-1:0] mask_q;
  logic               irq_q;

  // An event in the clock of its W1C wins
  assign flags_d = (flags_q & ~event_clear_i) | events_i;

  always_comb begin
    mask_d = mask_q;
    if (mask_write_i) begin
      for (int unsigned b = 0; b < EVENT_W; b++) begin
        if (write_strobe_i[b/8]) mask_d[b] = write_data_i[b];
      end
    end
  end

  // The interrupt register follows the next flags and mask, so irq_o is the
  // OR of the masked flags as they read in the same clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      mask_q  <= '0;
      irq_q   <= 1'b0;
    end else begin
      flags_q <= flags_d;
      mask_q  <= mask_d;
      irq_q   <= |(flags_d & mask_d);
    end
  end

  assign flags_o = flags_q;
  assign mask_o  = mask_q;
  assign irq_o   = irq_q;

  // ===========================================================================
  // Saturating counters
  // ===========================================================================

  logic [NUM_COUNTERS-1:0][WIDTH-1:0] count_d;
  logic [NUM_COUNTERS-1:0][WIDTH-1:0] count_q;

  // The saturating increment is formed apart from the event, which then
  // selects last, so a late event never enters the carry chain
  (* keep *) logic [NUM_COUNTERS-1:0][WIDTH-1:0] count_up;

  always_comb begin
    for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
      count_up[k] = (&count_q[k]) ? count_q[k] : count_q[k] + 1'b1;
    end
  end

  // A clear in the clock of an event leaves a count of one
  always_comb begin
    for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
      if (counter_clear_i[k]) begin
        count_d[k] = WIDTH'(events_i[COUNTER_EVENT[k]]);
      end else if (events_i[COUNTER_EVENT[k]]) begin
        count_d[k] = count_up[k];
      end else begin
        count_d[k] = count_q[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign counters_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(width_check, (WIDTH >= 2) && (WIDTH <= APB_DATA_W))

  `WSC_ASSERT_KNOWN(events_known_a, events_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(irq_known_a, irq_o, clk_i, rst_ni)
  `WSC_ASSERT(irq_follows_flags_a, irq_q == |(flags_q & mask_q), clk_i, rst_ni)
  `WSC_ASSERT(event_sets_flag_a,
              (events_i != '0) |=> (flags_q & $past(events_i)) == $past(events_i), clk_i, rst_ni)

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter_check
    `WSC_ASSERT(counter_no_wrap_a, (&count_q[k]) && !counter_clear_i[k] |=> &count_q[k], clk_i,
                rst_ni)
    `WSC_ASSERT(counter_step_a,
                !counter_clear_i[k] |=> (count_q[k] == $past(
                    count_q[k]
                )) || (count_q[k] == $past(
                    count_q[k]
                ) + 1'b1),
                clk_i, rst_ni)
  end

endmodule

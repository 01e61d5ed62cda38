// =============================================================================
// wsc_fv_counters.sv: formal bench of the event flags and counters
// =============================================================================

module wsc_fv_counters
  import wsc_pkg::*;
#(
    parameter  int unsigned WIDTH        = COUNT_W,
    localparam int unsigned NUM_COUNTERS = 16
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [     EVENT_W-1:0] events,
    input logic                    mask_write,
    input logic [  APB_DATA_W-1:0] write_data,
    input logic [  APB_STRB_W-1:0] write_strobe,
    input logic [     EVENT_W-1:0] event_clear,
    input logic [NUM_COUNTERS-1:0] counter_clear
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  wsc_event_counters #(
      .WIDTH(WIDTH)
  ) u_event_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .events_i       (events),
      .mask_write_i   (mask_write),
      .write_data_i   (write_data),
      .write_strobe_i (write_strobe),
      .event_clear_i  (event_clear),
      .counter_clear_i(counter_clear),
      .flags_o        (),
      .mask_o         (),
      .counters_o     (),
      .irq_o          ()
  );

  // ===========================================================================
  // Covers
  // ===========================================================================

  localparam int unsigned LAST = NUM_COUNTERS - 1;

  logic [NUM_COUNTERS-1:0][WIDTH-1:0] count;
  logic [     EVENT_W-1:0]            flags;

  assign count = u_event_counters.count_q;
  assign flags = u_event_counters.flags_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Saturated and cleared counts
      first_full_c: cover (&count[0]);
      last_full_c: cover (&count[LAST]);
      held_full_c: cover ((&count[0]) && events[EV_RSAT] && !counter_clear[0]);
      clear_with_event_c: cover (counter_clear[LAST] && events[EV_ZSAT] && (count[LAST] > 1));

      // Flags and interrupt
      flag_cleared_c: cover (event_clear[EV_LOAD] && flags[EV_LOAD] && !events[EV_LOAD]);
      flag_kept_c: cover (event_clear[EV_LOAD] && events[EV_LOAD]);
      irq_c: cover (u_event_counters.irq_q);
    end
  end

endmodule

bind wsc_event_counters wsc_counter_checker #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .WIDTH       (WIDTH)
) u_counter_checker (.*);

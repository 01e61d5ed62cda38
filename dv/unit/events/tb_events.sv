// =============================================================================
// tb_events.sv: event flags and narrow saturating counters
// =============================================================================

module tb_events
  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
#(
    // Build sizes, unused by the unit
    parameter int unsigned S = 16,
    parameter int unsigned T = 11,
    parameter int unsigned WIDTH = 4
);

  localparam int unsigned NUM_COUNTERS = (32'(REG_CNT_ZSAT) - 32'(REG_CNT_RSAT)) / 4 + 1;
  localparam logic [WIDTH-1:0] FULL = '1;

  // Events in counter order, from CNT_RSAT upward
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
  // Clock and reset
  // ===========================================================================

  string                                         test_name = "";
  int unsigned                                   seed = 1;
  longint unsigned                               max_cycles = 100000;
  wsc_tb_rng                                     rng;

  logic                                          clk = 1'b0;
  logic                                          rst_ni = 1'b0;
  longint unsigned                               cycle = 0;
  bit                                            test_done = 1'b0;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic            [     EVENT_W-1:0]            events;
  logic                                          mask_write;
  logic            [  APB_DATA_W-1:0]            write_data;
  logic            [  APB_STRB_W-1:0]            write_strobe;
  logic            [     EVENT_W-1:0]            event_clear;
  logic            [NUM_COUNTERS-1:0]            counter_clear;
  logic            [     EVENT_W-1:0]            flags;
  logic            [     EVENT_W-1:0]            mask;
  logic            [NUM_COUNTERS-1:0][WIDTH-1:0] counters;
  logic                                          irq;

  wsc_event_counters #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .events_i       (events),
      .mask_write_i   (mask_write),
      .write_data_i   (write_data),
      .write_strobe_i (write_strobe),
      .event_clear_i  (event_clear),
      .counter_clear_i(counter_clear),
      .flags_o        (flags),
      .mask_o         (mask),
      .counters_o     (counters),
      .irq_o          (irq)
  );

  // ===========================================================================
  // Stimulus and reference
  // ===========================================================================

  // Event and clear probabilities in 1/256
  int unsigned                               event_rate = 0;
  int unsigned                               clear_rate = 0;
  int unsigned                               mask_rate = 0;

  logic        [     EVENT_W-1:0]            ref_flags;
  logic        [     EVENT_W-1:0]            ref_mask;
  logic                                      ref_irq;
  logic        [NUM_COUNTERS-1:0][WIDTH-1:0] ref_count;
  int unsigned                               clocks_compared = 0;
  int unsigned                               held_at_full          [NUM_COUNTERS];
  int unsigned                               clears_with_event = 0;

  task automatic drive_reset();
    events        = '0;
    mask_write    = 1'b0;
    write_data    = '0;
    write_strobe  = '0;
    event_clear   = '0;
    counter_clear = '0;
    ref_flags     = '0;
    ref_mask      = '0;
    ref_irq       = 1'b0;
    ref_count     = '0;
  endtask

  function automatic logic chance(int unsigned rate);
    return rng.range(0, 255) < rate;
  endfunction

  task automatic drive();
    for (int b = 0; b < EVENT_W; b++) begin
      events[b]      = chance(event_rate);
      event_clear[b] = chance(clear_rate);
    end
    for (int k = 0; k < NUM_COUNTERS; k++) counter_clear[k] = chance(clear_rate);
    mask_write   = chance(mask_rate);
    write_data   = APB_DATA_W'(rng.next());
    write_strobe = APB_STRB_W'(rng.next());
  endtask

  // Next state of the reference from the inputs held in this clock
  task automatic reference_step();
    logic [EVENT_W-1:0] next_flags;
    logic [EVENT_W-1:0] next_mask;
    next_flags = (ref_flags & ~event_clear) | events;
    next_mask  = ref_mask;
    if (mask_write) begin
      for (int b = 0; b < EVENT_W; b++) begin
        if (write_strobe[b/8]) next_mask[b] = write_data[b];
      end
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      logic hit = events[COUNTER_EVENT[k]];
      if (counter_clear[k]) begin
        if (hit) clears_with_event++;
        ref_count[k] = WIDTH'(hit);
      end else if (hit && ref_count[k] != FULL) begin
        ref_count[k] = ref_count[k] + 1'b1;
      end else if (hit) begin
        held_at_full[k]++;
      end
    end
    ref_irq   = |(next_flags & next_mask);
    ref_flags = next_flags;
    ref_mask  = next_mask;
  endtask

  task automatic compare();
    clocks_compared++;
    check_eq("flags", flags, ref_flags);
    check_eq("mask", mask, ref_mask);
    check_eq("irq", irq, ref_irq);
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      check_eq($sformatf("counter %0d", k), counters[k], ref_count[k]);
    end
  endtask

  always @(posedge clk) begin
    if (rst_ni) begin
      reference_step();
      #1 compare();
      drive();
    end
  end

  `include "wsc_tb_unit_steps.svh"

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic start_test();
    hard_reset(3);
    @(posedge clk);
  endtask

  task automatic finish_test();
    test_done = 1'b1;
    check(clocks_compared > 0, "no clock was compared");
    $display(
        "tb_events %s seed %0d WIDTH=%0d: %0d checks, %0d clocks compared, %0d clears in an event clock",
        test_name, seed, WIDTH, check_count, clocks_compared, clears_with_event);
    report_verdict("tb_events", test_name);
  endtask

  // Every counter runs into 2^WIDTH - 1 and holds there under further
  // events, then random clears, W1C and mask writes meet the events
  task automatic test_saturation();
    start_test();
    event_rate = 128;
    clear_rate = 0;
    mask_rate  = 8;
    wait_clocks(40 * (1 << WIDTH));
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      check_eq($sformatf("counter %0d at its maximum", k), counters[k], FULL);
      check(held_at_full[k] >= 8, $sformatf("counter %0d saw few events at its maximum", k));
    end
    note($sformatf("every counter held %0d with events at the maximum", FULL));
    event_rate = 96;
    clear_rate = 12;
    wait_clocks(4000);
    check(clears_with_event > 0, "no clear met an event");
  endtask

  initial begin : main
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("TEST FAILED: no +TEST=name given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 100000;
    rng = new(seed, 5);
    drive_reset();
    $display("tb_events test %s seed %0d WIDTH=%0d", test_name, seed, WIDTH);
    case (test_name)
      "saturation": test_saturation();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    finish_test();
  end

endmodule

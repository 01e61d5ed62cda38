// =============================================================================
// wsc_tb_unit_steps.svh: clock, watchdog and common steps of the unit benches
// =============================================================================

  // The including bench declares clk, rst_ni, cycle, max_cycles, test_name,
  // seed, test_done and rng, and a task drive_reset.

  // ===========================================================================
  // Clock
  // ===========================================================================

  // The clock counter advances with each rising edge
  initial begin
    #5 clk = 1'b1;
    forever begin
      #5 clk = 1'b0;
      #5 begin
        cycle++;
        clk = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      $display("TEST FAILED: watchdog at clock %0d", cycle);
      $fatal(1, "%m %s: watchdog", test_name);
    end
  end

  final begin
    if (!test_done) $display("TEST FAILED: simulation ended at clock %0d before the test finished", cycle);
  end

  // ===========================================================================
  // Common steps of the tests
  // ===========================================================================

  task automatic wait_clocks(input int unsigned clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Returns at the rising edge that starts the given clock
  task automatic wait_until_clock(input longint unsigned target);
    if (cycle > target) fail($sformatf("clock %0d has already started (now %0d)", target, cycle));
    while (cycle < target) @(posedge clk);
  endtask

  // Asserts rst_ni between two edges, and releases it at an edge
  task automatic hard_reset(input int unsigned clocks);
    int unsigned offset = rng.range(2, 3);
    @(posedge clk);
    #(offset);
    rst_ni = 1'b0;
    drive_reset();
    repeat (clocks) @(posedge clk);
    rst_ni <= 1'b1;
  endtask

  // ===========================================================================
  // Plusargs
  // ===========================================================================

  // +TEST is required, +SEED defaults to 1 and +MAX_CYCLES to the bench's
  // own limit
  task automatic read_plusargs(input longint unsigned default_max);
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("TEST FAILED: no +TEST=name given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = default_max;
  endtask

  task automatic unknown_test();
    $display("TEST FAILED: unknown test %s", test_name);
    $fatal(1, "unknown test");
  endtask

// =============================================================================
// tb_top.sv: top-level testbench of the slice
// =============================================================================

module tb_top
  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
  import wsc_tb_pkg::*;
  import wsc_tb_apb_pkg::*;
#(
    parameter int unsigned S = 16,
    parameter int unsigned T = 11
);

  localparam int unsigned L = spec_latency(S);
  localparam int unsigned FRAME_BLOCKS = FRAME_SYMBOLS / S;
  localparam int unsigned COEF_WORDS = 4 * T;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  // Clock c starts at its rising edge, and cycle holds c from that edge on.
  // Pins are driven at rising edges and sampled at falling edges. The reset
  // is low from time zero, and the port checks start once the first edge
  // has reset the slice.
  string           test_name = "";
  int unsigned     seed = 1;
  wsc_tb_rng       rng;

  logic            clk = 1'b0;
  logic            rst_ni = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 200000;
  bit              reset_seen = 1'b0;

  initial begin
    @(negedge clk);
    reset_seen = 1'b1;
  end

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
  // Slice
  // ===========================================================================

  logic                                                        psel;
  logic                                                        penable;
  logic                                                        pwrite;
  logic    [APB_ADDR_W-1:0]                                    paddr;
  logic    [APB_DATA_W-1:0]                                    pwdata;
  logic    [APB_STRB_W-1:0]                                    pstrb;
  logic    [           2:0]                                    pprot;
  logic                                                        pready;
  logic    [APB_DATA_W-1:0]                                    prdata;
  logic                                                        pslverr;
  logic                                                        in_valid;
  sample_t [   NUM_POL-1:0][2*S-1:0]                           in_sample;
  logic                                                        out_valid;
  logic    [   NUM_POL-1:0][  S-1:0][LLR_LANES-1:0]            out_hard;
  logic    [   NUM_POL-1:0][  S-1:0][LLR_LANES-1:0][LLR_W-1:0] out_llr;
  logic    [   NUM_POL-1:0][  S-1:0]                           out_pilot;
  logic                                                        out_frame_start;
  format_e [              S-1:0]                               out_format;
  logic                                                        irq;

  wsc_slice #(
      .S(S),
      .T(T)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .in_valid_i       (in_valid),
      .in_sample_i      (in_sample),
      .out_valid_o      (out_valid),
      .out_hard_o       (out_hard),
      .out_llr_o        (out_llr),
      .out_pilot_o      (out_pilot),
      .out_frame_start_o(out_frame_start),
      .out_format_o     (out_format),
      .irq_o            (irq)
  );

  // ===========================================================================
  // Drivers and checkers
  // ===========================================================================

  wsc_tb_apb_if bus (
      .clk_i (clk),
      .rst_ni(rst_ni)
  );

  wsc_tb_apb apb;

  assign psel        = bus.psel;
  assign penable     = bus.penable;
  assign pwrite      = bus.pwrite;
  assign paddr       = bus.paddr;
  assign pwdata      = bus.pwdata;
  assign pstrb       = bus.pstrb;
  assign pprot       = bus.pprot;
  assign bus.pready  = pready;
  assign bus.prdata  = prdata;
  assign bus.pslverr = pslverr;

  wsc_tb_source #(
      .S(S),
      .L(L)
  ) u_src (
      .clk_i       (clk),
      .in_valid_o  (in_valid),
      .in_sample_o (in_sample),
      .out_valid_i (out_valid),
      .out_hard_i  (out_hard),
      .out_llr_i   (out_llr),
      .out_format_i(out_format)
  );

  wsc_tb_scoreboard #(
      .S(S),
      .T(T)
  ) u_sb (
      .clk_i            (clk),
      .cycle_i          (cycle),
      .rst_ni           (rst_ni),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .in_valid_i       (in_valid),
      .in_sample_i      (in_sample),
      .pready_i         (pready),
      .prdata_i         (prdata),
      .pslverr_i        (pslverr),
      .out_valid_i      (out_valid),
      .out_hard_i       (out_hard),
      .out_llr_i        (out_llr),
      .out_pilot_i      (out_pilot),
      .out_frame_start_i(out_frame_start),
      .out_format_i     (out_format),
      .irq_i            (irq)
  );

  wsc_tb_blocks #(
      .S(S),
      .L(L)
  ) u_blocks (
      .clk_i            (clk),
      .cycle_i          (cycle),
      .rst_ni           (rst_ni),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pready_i         (pready),
      .in_valid_i       (in_valid),
      .out_valid_i      (out_valid),
      .out_frame_start_i(out_frame_start),
      .out_pilot_i      (out_pilot[0]),
      .out_format_i     (out_format)
  );

  // ===========================================================================
  // Port rules that need no model
  // ===========================================================================

  property p_reset_quiet;
    @(posedge clk) disable iff (!reset_seen) !rst_ni |-> !pready && !out_valid;
  endproperty
  a_reset_quiet :
  assert property (p_reset_quiet)
  else fail("pready_o or out_valid_o high in hard reset");

  property p_ready_outside_reset;
    @(posedge clk) disable iff (!reset_seen) rst_ni |-> pready;
  endproperty
  a_ready_outside_reset :
  assert property (p_ready_outside_reset)
  else fail("pready_o low outside hard reset");

  property p_quiet_without_valid;
    @(posedge clk) disable iff (!reset_seen) !out_valid |-> out_hard == '0 && out_llr == '0 && !out_frame_start &&
      out_format == '0;
  endproperty
  a_quiet_without_valid :
  assert property (p_quiet_without_valid)
  else fail("output data not zero without out_valid_o");

  // Pilot flags mark the same symbol of both polarizations
  property p_pilot_pairs;
    @(posedge clk) disable iff (!reset_seen) (out_valid || out_pilot == '0) &&
      out_pilot[0] == out_pilot[1];
  endproperty
  a_pilot_pairs :
  assert property (p_pilot_pairs)
  else fail("out_pilot_o without valid or different between the polarizations");

  // APB response zero in hard reset, from time zero on and just after every
  // fall of rst_ni, before any edge has reset the slave
  property p_reset_response;
    @(posedge clk) !rst_ni |-> prdata === '0 && pslverr === 1'b0;
  endproperty
  a_reset_response :
  assert property (p_reset_response)
  else fail("prdata_o or pslverr_o not zero at a rising edge in hard reset");

  function automatic void check_reset_response(input string when);
    if (!rst_ni && (prdata !== '0 || pslverr !== 1'b0)) begin
      fail($sformatf("prdata_o 0x%08h pslverr_o %b %s", prdata, pslverr, when));
    end
  endfunction

  initial #1 check_reset_response("at power-up in hard reset");

  always @(negedge rst_ni) #1 check_reset_response("just after the fall of rst_ni");

  property p_known;
    @(posedge clk) disable iff (!reset_seen) rst_ni |-> !$isunknown(
        {pready, out_valid, out_frame_start, out_format, irq}
    ) && (!(psel && penable) || !$isunknown(
        {prdata, pslverr}
    )) && (!out_valid || !$isunknown(
        {out_hard, out_llr}
    ));
  endproperty
  a_known :
  assert property (p_known)
  else fail("slice output unknown outside reset");

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      $fatal(1, "TEST FAILED: test %s: watchdog at clock %0d", test_name, cycle);
    end
  end

  // ===========================================================================
  // Common steps of the tests
  // ===========================================================================

  // Asserts rst_ni two time units after a rising edge, without the clock,
  // and releases it at a rising edge after the given number of clocks
  task automatic hard_reset(input int unsigned clocks);
    @(posedge clk);
    #2 rst_ni = 1'b0;
    repeat (clocks) @(posedge clk);
    rst_ni <= 1'b1;
  endtask

  task automatic wait_clocks(input int unsigned clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Returns at the rising edge that starts the given clock
  task automatic wait_until_clock(input longint unsigned target);
    if (cycle > target) begin
      fail($sformatf("clock %0d has already started (now %0d)", target, cycle));
    end
    while (cycle < target) @(posedge clk);
  endtask

  // Source settings change between edges, so the next clock uses them
  task automatic source_gap(input gap_e mode);
    @(negedge clk);
    u_src.set_gap(mode);
  endtask

  task automatic wait_blocks(input longint unsigned blocks);
    longint unsigned target = u_src.blocks_sent + blocks;
    while (u_src.blocks_sent < target) @(negedge clk);
  endtask

  // Exactly the given number of blocks back to back, then idle
  task automatic send_blocks(input longint unsigned blocks);
    longint unsigned target;
    @(negedge clk);
    target = u_src.blocks_sent + blocks;
    u_src.set_gap(GAP_NONE);
    while (u_src.blocks_sent < target) @(negedge clk);
    u_src.set_gap(GAP_IDLE);
  endtask

  // Clock of the next frame boundary on the port at least margin clocks
  // ahead, with a block in every clock. Called at a rising edge.
  function automatic longint unsigned boundary_clock(input int unsigned margin);
    longint unsigned target = cycle + u_blocks.blocks_to_boundary();
    while (target < cycle + margin) target += FRAME_BLOCKS;
    return target;
  endfunction

  // Stops the input and lets every block leave the pipeline
  task automatic drain();
    source_gap(GAP_IDLE);
    wait_clocks(L + 4);
  endtask

  task automatic wr(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                    input logic [APB_STRB_W-1:0] strb = 4'hF, input bit expect_err = 1'b0);
    apb.write(addr, data, strb, expect_err);
  endtask

  task automatic rd(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                    input bit expect_err = 1'b0);
    apb.read(addr, data, expect_err);
  endtask

  task automatic expect_reg(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                            input logic [APB_DATA_W-1:0] mask = '1, input string what = "");
    apb.expect_read(addr, value, mask, what);
  endtask

  // Shadow write and commit at the next frame boundary
  task automatic commit_next();
    wr(REG_COMMIT, 32'h1);
  endtask

  function automatic logic [31:0] build_value();
    return {VERSION, 8'(L), 8'(T), 8'(S)};
  endfunction

  // Reset, then the identification registers
  task automatic start_test();
    int leak;
    hard_reset(4);
    expect_reg(REG_ID, ID_VALUE, '1, "ID");
    expect_reg(REG_BUILD, build_value(), '1, "BUILD");
    if ($value$plusargs("LEAK=%d", leak)) begin
      wr(REG_ADAPT, {19'h0, 5'(leak), 8'h0}, 4'h2);
      commit_next();
      note($sformatf("ADAPT.LEAK %0d written at the start", leak));
    end
  endtask

  // Every block sent has left the pipeline exactly once
  task automatic check_block_counts();
    check_eq("blocks out and blocks lost in resets against blocks in",
             u_blocks.blocks_out + u_blocks.blocks_lost, u_blocks.blocks_in);
  endtask

  task automatic finish_test();
    drain();
    wait_clocks(4);
    check(u_sb.compared_blocks > 0, "scoreboard compared no output block");
    check_eq("output blocks compared by the scoreboard against blocks out of the block checker",
             u_sb.compared_blocks, u_blocks.blocks_out);
    check_eq("block checker errors", u_blocks.errors, 0);
    u_sb.report_centre();
    if (fail_count != 0) begin
      $fatal(1, "TEST FAILED: test %s seed %0d S=%0d: %0d errors, first: %s", test_name, seed, S,
             fail_count, first_failure);
    end
    $display(
        "TEST PASSED: test %s seed %0d S=%0d T=%0d L=%0d: %0d checks, %0d clocks, %0d blocks compared with the model",
        test_name, seed, S, T, L, check_count, cycle, u_sb.compared_blocks);
    $finish;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "wsc_tb_tests_basic.svh"
  `include "wsc_tb_tests_commit.svh"
  `include "wsc_tb_tests_chan.svh"
  `include "wsc_tb_tests_targets.svh"
  `include "wsc_tb_tests_pilot.svh"
  `include "wsc_tb_tests_format.svh"
  `include "wsc_tb_tests_acquire.svh"
  `include "wsc_tb_tests_events.svh"
  `include "wsc_tb_tests_acq.svh"
  `include "wsc_tb_tests_dpc.svh"
  `include "wsc_tb_tests_phase.svh"
  `include "wsc_tb_tests_cover.svh"
  `include "wsc_tb_tests_skew.svh"
  `include "wsc_tb_tests_ops.svh"
  `include "wsc_tb_tests_gain.svh"
  `include "wsc_tb_tests_sing.svh"
  `include "wsc_tb_tests_apb.svh"

  initial begin : main
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $fatal(1, "TEST FAILED: no +TEST=name given");
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;
    rng = new(seed, 4);
    apb = new(bus, seed);
    u_src.seed(seed);
    u_sb.test_name = test_name;
    $display("test %s seed %0d S=%0d T=%0d L=%0d", test_name, seed, S, T, L);

    case (test_name)
      "smoke":            test_smoke();
      "registers":        test_registers();
      "gaps":             test_gaps();
      "resets":           test_resets();
      "commit_boundary": begin
        test_commit_boundary();
        test_commit_lanes();
      end
      "commit_gap":       test_commit_gap();
      "coef_load":        test_coef_load();
      "los":              test_los();
      "formats_ber":      test_formats_ber(1);
      "formats_identity": test_formats_ber(0);
      "cma_qpsk":         test_cma_acquisition(0);
      "cma_qam16":        test_cma_acquisition(1);
      "cma_example":      test_cma_example();
      "carrier_noise":    test_carrier_noise();
      "gain_range":       test_gain_range();
      "loop_latency":     test_loop_latency();
      "events":           test_events();
      "pilot_lock":       test_pilot_lock();
      "pilot_quadrants":  test_pilot_quadrants();
      "pilot_swap":       test_pilot_swap();
      "pilot_relock":     test_pilot_relock();
      "format_target":    test_format_target();
      "format_outage":    test_format_outage();
      "format_tracking":  test_format_tracking();
      "dup_sync":         test_dup_sync();
      "acquire_easy":     test_acquire_easy(0);
      "acquire_swap":     test_acquire_easy(1);
      "los_resume":       test_los_resume(0);
      "los_restart":      test_los_resume(1);
      "sing_start":       test_sing_start();
      "op_collide":       test_op_collide();
      "monitors":         test_monitors();
      "monitors_dgd":     test_monitors_dgd();
      "cma_modulus":      test_cma_modulus();
      "acq_target":       test_acq_target();
      "acq_false_lock":   test_acq_false_lock();
      "acq_slips":        test_acq_slips();
      "dpc_false_lock":   test_dpc_false_lock();
      "dpc_false_missed": test_dpc_false_lock_missed();
      "dpc_phase_wrong":  test_dpc_phase_wrong();
      "dpc_lock_rotate":  test_dpc_lock_rotate();
      "dpc_false_caught": test_dpc_false_caught();
      "phase_alarm":      test_phase_alarm();
      "load_at_ack":      test_load_at_ack();
      "init_los":         test_init_los();
      "rotate_stale":     test_rotate_stale();
      "seq_reinit":       test_seq_reinit();
      "hunt_restart":     test_hunt_restart();
      "snr_zero":         test_snr_zero();
      "acquire_qpsk":     test_acquire_format(0);
      "acquire_qam16":    test_acquire_format(1);
      "acquire_qam64":    test_acquire_format(2);
      "target_accuracy":  test_target_accuracy();
      "target_tracking":  test_target_tracking();
      "skew_shift":       test_skew_shift();
      "skew_dgd":         test_skew_dgd();
      "dup_centre":       test_dup_centre();
      "dup_cma":          test_dup_cma();
      "skew_load":        test_skew_load();
      "skew_reinit":      test_skew_reinit();
      "skew_los":         test_skew_los();
      "skew_restart":     test_skew_restart();
      "fmt_pairs":        test_fmt_pairs();
      "fmt_run":          test_fmt_run(1);
      "fmt_run_low":      test_fmt_run(0);
      "fmt_search":       test_fmt_search();
      "commit_lock":      test_commit_lock();
      "commit_los":       test_commit_los();
      "load_offcentre":   test_load_offcentre();
      "reinit_dgd":       test_reinit_dgd();
      "los_loads":        test_los_loads();
      "sync_straddle":    test_sync_straddle();
      "skew_rotate":      test_skew_rotate();
      "gain_staged":      test_gain_staged();
      "sing_unitary":     test_sing_unitary();
      "sing_track":       test_sing_track();
      "apb_reset_outputs": test_apb_reset_outputs();
      "apb_reset_held":   test_apb_reset_held();
      default:            $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule

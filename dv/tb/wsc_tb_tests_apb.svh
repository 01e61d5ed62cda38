// =============================================================================
// wsc_tb_tests_apb.svh: APB response and accesses across hard reset
// =============================================================================

  // ===========================================================================
  // Pins driven straight
  // ===========================================================================

  // The driver cannot drop or hold an access across a fall of rst_ni, so
  // these tests drive the pins themselves. A phase starts at a rising edge.
  localparam logic [APB_ADDR_W-1:0] ADDR_UNMAPPED = 12'h0EC;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNALIGNED = 12'h002;

  task automatic apb_setup(input bit write, input logic [APB_ADDR_W-1:0] addr,
                           input logic [APB_DATA_W-1:0] wdata, input logic [APB_STRB_W-1:0] strb);
    bus.psel    <= 1'b1;
    bus.penable <= 1'b0;
    bus.pwrite  <= write;
    bus.paddr   <= addr;
    bus.pwdata  <= wdata;
    bus.pstrb   <= write ? strb : 4'h0;
  endtask

  task automatic apb_idle();
    bus.psel    <= 1'b0;
    bus.penable <= 1'b0;
  endtask

  function automatic void expect_response(input string what, input logic [APB_DATA_W-1:0] data,
                                          input logic err);
    check(prdata === data && pslverr === err, $sformatf(
          "%s: prdata_o 0x%08h pslverr_o %b, expected 0x%08h and %b",
          what,
          prdata,
          pslverr,
          data,
          err
          ));
  endfunction

  // ===========================================================================
  // Response while rst_ni is low
  // ===========================================================================

  // A read is in its access phase when rst_ni falls, and the master, reset
  // with the slice, drops psel and penable at the fall
  task automatic read_cut_by_reset(input logic [APB_ADDR_W-1:0] addr,
                                   input logic [APB_DATA_W-1:0] data, input logic err,
                                   input string what);
    int unsigned           reset_clocks = rng.range(2, 5);
    logic [APB_DATA_W-1:0] read_data;

    @(posedge clk);
    apb_setup(1'b0, addr, '0, '0);
    @(posedge clk);
    bus.penable <= 1'b1;

    // Response live in the access phase, then the fall
    #1;
    check(pready === 1'b1, $sformatf("read of %s: pready_o low in the access phase", what));
    expect_response($sformatf("read of %s in its access phase", what), data, err);
    #1;
    rst_ni      = 1'b0;
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    #1;
    expect_response($sformatf("read of %s, just after the fall of rst_ni", what), '0, 1'b0);
    @(negedge clk);
    expect_response($sformatf("read of %s, before the first edge in reset", what), '0, 1'b0);

    repeat (reset_clocks - 1) begin
      @(posedge clk);
      #1 expect_response($sformatf("after the read of %s, in reset", what), '0, 1'b0);
    end
    @(posedge clk);
    rst_ni <= 1'b1;
    apb.read(addr, read_data, err);
    check(read_data === data, $sformatf("read of %s after the reset: 0x%08h, expected 0x%08h", what,
                                       read_data, data));
  endtask

  task automatic test_apb_reset_outputs();
    // Power-up: rst_ni low from time zero, the bus idle and the clock not yet
    // risen
    #1;
    check(!reset_seen && clk === 1'b0 && rst_ni === 1'b0,
          "power-up check not before the first rising edge");
    expect_response("power-up, before the first rising edge", '0, 1'b0);
    @(negedge clk);
    expect_response("power-up, after the first rising edge", '0, 1'b0);

    start_test();

    // Reads cut by the reset
    read_cut_by_reset(REG_ID, ID_VALUE, 1'b0, "ID");
    read_cut_by_reset(ADDR_UNMAPPED, '0, 1'b1, "an unmapped address");
    read_cut_by_reset(ADDR_UNALIGNED, '0, 1'b1, "an unaligned address");

    // Reset with the bus idle
    hard_reset(rng.range(1, 4));
    expect_reg(REG_ID, ID_VALUE, '1, "ID");
    send_blocks(8);
  endtask

  // ===========================================================================
  // Access held through hard reset
  // ===========================================================================

  typedef enum int unsigned {
    FALL_IN_ACCESS,
    FALL_IN_SETUP,
    SETUP_IN_RESET
  } held_start_e;

  // The master holds the access phase while pready_o is low, and the access
  // completes in the first clock after rst_ni rises. The reset lasts a few
  // rising edges from its fall, the last of which releases it.
  task automatic held_access(input held_start_e start, input bit write,
                             input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                             input logic [APB_DATA_W-1:0] data, input logic err,
                             input logic [APB_DATA_W-1:0] data_before, input string what);
    int unsigned reset_clocks = rng.range(2, 5) + (start == SETUP_IN_RESET);
    int unsigned edges = 0;
    string       label;

    label = $sformatf("%s %s held through a reset of %0d clocks (%s)", write ? "write" : "read",
                      what, reset_clocks, start.name());
    @(posedge clk);
    case (start)
      FALL_IN_ACCESS: begin
        apb_setup(write, addr, wdata, 4'hF);
        @(posedge clk);
        bus.penable <= 1'b1;
        #1;
        check(pready === 1'b1, $sformatf("%s: pready_o low in the access phase", label));
        expect_response($sformatf("%s, before the fall", label), write ? '0 : data_before, err);
        #1 rst_ni = 1'b0;
        #1 expect_response($sformatf("%s, just after the fall", label), '0, 1'b0);
      end
      FALL_IN_SETUP: begin
        apb_setup(write, addr, wdata, 4'hF);
        #2 rst_ni = 1'b0;
        #1 expect_response($sformatf("%s, just after the fall", label), '0, 1'b0);
        @(posedge clk);
        edges++;
        bus.penable <= 1'b1;
      end
      default: begin
        #2 rst_ni = 1'b0;
        #1 expect_response($sformatf("%s, just after the fall", label), '0, 1'b0);
        @(posedge clk);
        edges++;
        apb_setup(write, addr, wdata, 4'hF);
        @(posedge clk);
        edges++;
        bus.penable <= 1'b1;
      end
    endcase

    // Held in reset, with pready_o low
    while (edges < reset_clocks) begin
      @(negedge clk);
      check(pready === 1'b0, $sformatf("%s: pready_o high in reset", label));
      expect_response($sformatf("%s, in reset", label), '0, 1'b0);
      @(posedge clk);
      edges++;
    end
    rst_ni <= 1'b1;

    // First clock after the rise
    @(negedge clk);
    check(pready === 1'b1, $sformatf("%s: pready_o low in the first clock after the reset", label));
    expect_response($sformatf("%s, first clock after the reset", label), data, err);
    @(posedge clk);
    apb_idle();
  endtask

  task automatic test_apb_reset_held();
    held_start_e start;
    logic [31:0] format;
    logic [31:0] mask;

    start_test();

    for (int s = 0; s < 3; s++) begin
      start = held_start_e'(s);

      // Legal writes take effect
      format = (s == 1) ? 32'h2 : 32'h0;
      held_access(start, 1'b1, REG_FORMAT, format, '0, 1'b0, '0, "of a legal FORMAT");
      expect_reg(REG_FORMAT, format, '1, "FORMAT written through reset");
      mask = rng.word() & 32'h001F_FFFF;
      held_access(start, 1'b1, REG_EVENT_MASK, mask, '0, 1'b0, '0, "of EVENT_MASK");
      expect_reg(REG_EVENT_MASK, mask, '1, "EVENT_MASK written through reset");

      // Refused writes have no effect
      held_access(start, 1'b1, REG_ID, 32'hFFFF_FFFF, '0, 1'b1, '0, "to ID");
      expect_reg(REG_ID, ID_VALUE, '1, "ID after a refused write held through reset");
      held_access(start, 1'b1, ADDR_UNMAPPED, 32'hFFFF_FFFF, '0, 1'b1, '0,
                  "to an unmapped address");
      held_access(start, 1'b1, REG_FORMAT, 32'h3, '0, 1'b1, '0, "of FORMAT 3");
      expect_reg(REG_FORMAT, 32'h1, '1, "FORMAT after an illegal write held through reset");

      // Reads
      held_access(start, 1'b0, REG_ID, '0, ID_VALUE, 1'b0, ID_VALUE, "of ID");
      wr(REG_FORMAT, 32'h2);
      held_access(start, 1'b0, REG_FORMAT, '0, 32'h1, 1'b0, 32'h2,
                  "of FORMAT at its reset value");
      held_access(start, 1'b0, ADDR_UNMAPPED, '0, '0, 1'b1, '0, "of an unmapped address");
      held_access(start, 1'b0, ADDR_UNALIGNED, '0, '0, 1'b1, '0, "of an unaligned address");
    end

    // The data path runs after the last reset
    send_blocks(8);
  endtask

// =============================================================================
// wsc_tb_apb_pkg.sv: APB4 master driver with response checks
// =============================================================================

package wsc_tb_apb_pkg;

  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
  import wsc_tb_pkg::*;

  // The driver is a class so that each access is one call rather than a
  // copy of the transfer at every call site of the tests
  class wsc_tb_apb;

    virtual wsc_tb_apb_if vif;
    wsc_tb_rng            rng;
    realtime              end_time  = -1.0;
    int unsigned          transfers = 0;

    function new(virtual wsc_tb_apb_if bus, int unsigned seed);
      vif = bus;
      rng = new(seed, 1);
    endfunction

    // =========================================================================
    // Transfers
    // =========================================================================

    // Starts the setup phase in the clock that begins at the current rising
    // edge; the access phase is the next clock. The bus is left idle after it
    // unless another transfer starts at that edge.
    task transfer_now(input bit write, input logic [APB_ADDR_W-1:0] addr,
                      input logic [APB_DATA_W-1:0] wdata, input logic [APB_STRB_W-1:0] strb,
                      output logic [APB_DATA_W-1:0] rdata, output logic err);
      int wait_states = 0;

      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= wdata;
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'(rng.word());
      @(posedge vif.clk_i);
      vif.penable <= 1'b1;
      @(negedge vif.clk_i);

      // Zero wait states outside hard reset
      while (!vif.pready) begin
        wait_states++;
        if (vif.rst_ni) begin
          fail($sformatf("APB %s 0x%03h: pready low outside reset", write ? "write" : "read", addr
               ));
        end
        if (wait_states > 64) begin
          fail("APB transfer stalled for 64 clocks");
          break;
        end
        @(negedge vif.clk_i);
      end
      rdata = vif.prdata;
      err   = vif.pslverr;
      transfers++;

      @(posedge vif.clk_i);
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.paddr   <= 12'(rng.word());
      vif.pwdata  <= rng.word();
      vif.pwrite  <= 1'(rng.word());
      vif.pstrb   <= 4'(rng.word());
      end_time = $realtime;
    endtask

    // Back to back with the previous transfer when called at the edge that
    // ended it, otherwise from the next rising edge
    task transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                  input logic [APB_DATA_W-1:0] wdata, input logic [APB_STRB_W-1:0] strb,
                  output logic [APB_DATA_W-1:0] rdata, output logic err);
      if ($realtime != end_time) @(posedge vif.clk_i);
      transfer_now(write, addr, wdata, strb, rdata, err);
    endtask

    // =========================================================================
    // Checked accesses
    // =========================================================================

    task write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
               input logic [APB_STRB_W-1:0] strb = 4'hF, input bit expect_err = 1'b0);
      logic [APB_DATA_W-1:0] rdata;
      logic                  err;
      transfer(1'b1, addr, data, strb, rdata, err);
      check(err === expect_err, $sformatf(
            "APB write 0x%03h data 0x%08h strb %b: pslverr %b, expected %b",
            addr,
            data,
            strb,
            err,
            expect_err
            ));
    endtask

    task read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
              input bit expect_err = 1'b0);
      logic err;
      transfer(1'b0, addr, '0, '0, data, err);
      check(err === expect_err, $sformatf(
            "APB read 0x%03h: pslverr %b, expected %b", addr, err, expect_err));
      if (expect_err) begin
        check(data === '0, $sformatf(
              "APB read 0x%03h failed with data 0x%08h, expected 0", addr, data));
      end
    endtask

    // Read and compare under a mask
    task expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                     input logic [APB_DATA_W-1:0] mask = '1, input string what = "");
      logic [APB_DATA_W-1:0] data;
      read(addr, data);
      check(
          (data & mask) === (value & mask), $sformatf(
          "read %s 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, data, value, mask
          ));
    endtask

  endclass

endpackage

// =============================================================================
// wsc_slice_netlist.sv: layout netlist under the slice's ports
// =============================================================================

`include "wsc_assert.svh"

module wsc_slice
  import wsc_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT,
    parameter int unsigned T = TAPS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    input logic                           in_valid_i,
    input sample_t [NUM_POL-1:0][2*S-1:0] in_sample_i,

    output logic                                                   out_valid_o,
    output logic    [NUM_POL-1:0][S-1:0][LLR_LANES-1:0]            out_hard_o,
    output logic    [NUM_POL-1:0][S-1:0][LLR_LANES-1:0][LLR_W-1:0] out_llr_o,
    output logic    [NUM_POL-1:0][S-1:0]                           out_pilot_o,
    output logic                                                   out_frame_start_o,
    output format_e [       S-1:0]                                 out_format_o,

    output logic irq_o
);

  localparam int unsigned FORMAT_BITS = $bits(out_format_o);

  logic [FORMAT_BITS-1:0] out_format;

  // ===========================================================================
  // Netlist
  // ===========================================================================

  // The netlist has the ports of the build it was synthesized for, so a
  // bench of other sizes stops at elaboration on the widths.
  wsc_slice_netlist u_netlist (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .in_valid_i       (in_valid_i),
      .in_sample_i      (in_sample_i),
      .out_valid_o      (out_valid_o),
      .out_hard_o       (out_hard_o),
      .out_llr_o        (out_llr_o),
      .out_pilot_o      (out_pilot_o),
      .out_frame_start_o(out_frame_start_o),
      .out_format_o     (out_format),
      .irq_o            (irq_o)
  );

  always_comb begin
    for (int k = 0; k < S; k++) begin
      out_format_o[k] = format_e'(out_format[$bits(format_e)*k+:$bits(format_e)]);
    end
  end

  // The netlist starts from unknown register values, and the reset alone
  // must make every control output known, the read data included.
  `WSC_ASSERT_KNOWN(control_known, {out_valid_o, pready_o, prdata_o, pslverr_o, irq_o}, clk_i, rst_ni)

  // ===========================================================================
  // Inner signals that the bench reads
  // ===========================================================================

  // The butterfly is kept as a module in synthesis, so its output valid and
  // active bank are ports of the netlist under the names of the RTL.
  logic x_valid;

  assign x_valid = u_netlist.u_butterfly.x_valid_o;

  if (1) begin : u_butterfly
    localparam int unsigned BANK_BITS = $bits(u_netlist.u_butterfly.active_coef_o);

    logic [BANK_BITS-1:0] active_coef_o;

    assign active_coef_o = u_netlist.u_butterfly.active_coef_o;
  end

  // The judge registers of the pilot check lie inside the synthesized pilot
  // unit, so the bench's phase statistic sees no judged window here.
  if (1) begin : u_pilot
    if (1) begin : u_check
      logic judge_q;
      logic signed [31:0] judge_diff_q[2];
      logic signed [31:0] judge_span_q[2];

      assign judge_q = 1'b0;
      assign judge_diff_q = '{default: '0};
      assign judge_span_q = '{default: '0};
    end
  end

endmodule

// =============================================================================
// wsc_apb_checker.sv: APB4 error and read rules of the registers
// =============================================================================

`include "wsc_assert.svh"

module wsc_apb_checker
  import wsc_pkg::*;
#(
    parameter  int unsigned T              = TAPS_PRODUCT,
    localparam int unsigned NUM_SHADOW     = 16,
    localparam int unsigned NUM_SHADOW2    = 11,
    localparam int unsigned NUM_COUNTERS   = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [APB_STRB_W-1:0] pstrb_i,
    input logic [APB_DATA_W-1:0] prdata_o,
    input logic                  pslverr_o,

    input logic                                  commit_apply_i,
    input logic [            3:0]                ctrl_q,
    input logic [ NUM_SHADOW-1:0][APB_DATA_W-1:0] shadow_q,
    input logic [ NUM_SHADOW-1:0][APB_DATA_W-1:0] active_q,
    input logic [NUM_SHADOW2-1:0][APB_DATA_W-1:0] shadow2_q,
    input logic [NUM_SHADOW2-1:0][APB_DATA_W-1:0] active2_q,

    // Live status
    input logic [     EVENT_W-1:0]              event_flags_i,
    input logic [NUM_COUNTERS-1:0][COUNT_W-1:0] counters_i,
    input logic [     NUM_POL-1:0][ GAIN_W-1:0] agc_gain_i,

    // Commands and write strobes to the other units
    input logic                    commit_request_o,
    input logic                    commit_cancel_o,
    input logic                    load_write_o,
    input logic                    snapshot_write_o,
    input logic                    stage_write_o,
    input logic                    fls_start_write_o,
    input logic                    mask_write_o,
    input logic [     EVENT_W-1:0] event_clear_o,
    input logic [NUM_COUNTERS-1:0] counter_clear_o
);

  // ===========================================================================
  // Register map of the specification
  // ===========================================================================

  localparam int unsigned WINDOW_BYTES = 16 * T;

  logic        access;
  logic        aligned;
  int unsigned address;
  logic        mapped;
  logic        read_only;
  logic        illegal;
  logic        expected_error;

  assign access  = psel_i && penable_i;
  assign aligned = (paddr_i[1:0] == 2'b00);
  assign address = 32'(paddr_i);

  assign mapped = (address <= 'h0E8) || (address inside {'h0F0, 'h0F4})
               || (address >= 'h140 && address <= 'h17C)
               || (address >= 'h1C0 && address <= 'h1E8)
               || (address >= 'h400 && address < 'h400 + WINDOW_BYTES)
               || (address >= 'h600 && address < 'h600 + WINDOW_BYTES);

  assign read_only = (address inside {'h000, 'h004, 'h00C, 'h014, 'h024, 'h02C, 'h030, 'h034,
                                      'h038, 'h03C, 'h0F0})
                  || (address >= 'h140 && address <= 'h17C)
                  || (address >= 'h1C0 && address <= 'h1E8)
                  || (address >= 'h600 && address < 'h600 + WINDOW_BYTES);

  // Range checks of the fields whose byte is strobed; a field that is not
  // strobed keeps its legal value
  function automatic logic shift_illegal(logic [3:0] value);
    return (value < 4'd2) || (value > 4'd12);
  endfunction

  always_comb begin
    illegal = 1'b0;
    unique case (address)
      'h040: illegal = pstrb_i[0] && (pwdata_i[1:0] == 2'd3);
      'h044: illegal = pstrb_i[0] && shift_illegal(pwdata_i[3:0]);
      'h04C: illegal = pstrb_i[0] && (pwdata_i[2:0] > 3'd4);
      'h0C0: illegal = (pstrb_i[0] && shift_illegal(pwdata_i[3:0]))
                    || (pstrb_i[1] && shift_illegal(pwdata_i[11:8]));
      'h0CC: illegal = pstrb_i[2] && (pwdata_i[23:20] == 4'd0);
      'h0E0: illegal = pstrb_i[0] && (pwdata_i[3:0] > 4'd12);
      default: illegal = 1'b0;
    endcase
  end

  assign expected_error = !aligned || !mapped || (pwrite_i && (read_only || illegal));

  // ===========================================================================
  // Previous clock
  // ===========================================================================

  logic                                   checked_q;
  logic                                   failed_write_q;
  logic                                   commit_q;
  logic [            3:0]                 ctrl_prev_q;
  logic [ NUM_SHADOW-1:0][APB_DATA_W-1:0] shadow_prev_q;
  logic [ NUM_SHADOW-1:0][APB_DATA_W-1:0] active_prev_q;
  logic [NUM_SHADOW2-1:0][APB_DATA_W-1:0] shadow2_prev_q;
  logic [NUM_SHADOW2-1:0][APB_DATA_W-1:0] active2_prev_q;
  logic                                   in_reset_q;

  // Kept through reset, to compare the first clock after it
  always_ff @(posedge clk_i) begin
    in_reset_q     <= !rst_ni;
    ctrl_prev_q    <= ctrl_q;
    shadow_prev_q  <= shadow_q;
    active_prev_q  <= active_q;
    shadow2_prev_q <= shadow2_q;
    active2_prev_q <= active2_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q      <= 1'b0;
      failed_write_q <= 1'b0;
      commit_q       <= 1'b0;
    end else begin
      checked_q      <= 1'b1;
      failed_write_q <= access && pwrite_i && pslverr_o;
      commit_q       <= commit_apply_i;
    end
  end

  // ===========================================================================
  // Terms
  // ===========================================================================

  logic reset_blocks;
  logic error_rule;
  logic read_zero;
  logic read_shadow;
  logic read_live;
  logic no_commands;
  logic no_effect;
  logic active_rule;
  logic fields_legal;
  logic commands;

  assign reset_blocks = !in_reset_q
                     || ((ctrl_q == ctrl_prev_q) && (shadow_q == shadow_prev_q)
                         && (shadow2_q == shadow2_prev_q) && (active_q == active_prev_q)
                         && (active2_q == active2_prev_q));
  assign error_rule = (pslverr_o == (access && expected_error));
  assign read_zero = (access && !pwrite_i && !expected_error) || (prdata_o == '0);
  assign read_shadow = !access || pwrite_i || !aligned
                    || ((address >= 'h040 && address <= 'h07C)
                        ? (prdata_o == shadow_q[paddr_i[5:2]])
                        : ((address >= 'h140 && address <= 'h17C)
                           ? (prdata_o == active_q[paddr_i[5:2]]) : 1'b1));

  // Counters, flags and gains as held in the clock of the read
  assign read_live = !access || pwrite_i || !aligned
                  || ((address >= 'h080 && address <= 'h0BC)
                      ? (prdata_o == counters_i[paddr_i[5:2]])
                      : ((address == 'h01C)
                         ? (prdata_o == APB_DATA_W'(event_flags_i))
                         : ((address == 'h024)
                            ? (prdata_o == {16'(agc_gain_i[1]), 16'(agc_gain_i[0])}) : 1'b1)));
  assign commands = commit_request_o || commit_cancel_o || load_write_o || snapshot_write_o
                 || stage_write_o || fls_start_write_o || mask_write_o || (event_clear_o != '0)
                 || (counter_clear_o != '0);
  assign no_commands = !(access && pwrite_i && pslverr_o) || !commands;
  assign no_effect = !checked_q || !failed_write_q
                  || ((ctrl_q == ctrl_prev_q) && (shadow_q == shadow_prev_q)
                      && (shadow2_q == shadow2_prev_q));
  assign active_rule = !checked_q
                    || (commit_q ? ((active_q == shadow_prev_q) && (active2_q == shadow2_prev_q))
                                 : ((active_q == active_prev_q) && (active2_q == active2_prev_q)));
  assign fields_legal = (shadow_q[0][1:0] != 2'd3) && !shift_illegal(shadow_q[1][3:0])
                     && (shadow_q[3][2:0] <= 3'd4) && !shift_illegal(shadow2_q[0][3:0])
                     && !shift_illegal(shadow2_q[0][11:8]) && (shadow2_q[3][23:20] != 4'd0)
                     && (shadow2_q[8][3:0] <= 4'd12);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      reset_blocks_a: assert (reset_blocks);
      error_rule_a: assert (error_rule);
      read_zero_a: assert (read_zero);
      read_shadow_a: assert (read_shadow);
      read_live_a: assert (read_live);
      no_commands_a: assert (no_commands);
      no_effect_a: assert (no_effect);
      active_rule_a: assert (active_rule);
      fields_legal_a: assert (fields_legal);
    end
  end
`else
  `WSC_ASSERT(reset_blocks_a, reset_blocks, clk_i, rst_ni)
  `WSC_ASSERT(error_rule_a, pslverr_o == (access && expected_error), clk_i, rst_ni)
  `WSC_ASSERT(read_zero_a, !(access && !pwrite_i && !expected_error) |-> prdata_o == '0, clk_i,
              rst_ni)
  `WSC_ASSERT(read_shadow_a, read_shadow, clk_i, rst_ni)
  `WSC_ASSERT(read_live_a, read_live, clk_i, rst_ni)
  `WSC_ASSERT(no_commands_a, access && pwrite_i && pslverr_o |-> !commands, clk_i, rst_ni)
  `WSC_ASSERT(no_effect_a, access && pwrite_i && pslverr_o |=> $stable(ctrl_q)
              && $stable(shadow_q) && $stable(shadow2_q), clk_i, rst_ni)
  `WSC_ASSERT(active_rule_a, checked_q |-> active_rule, clk_i, rst_ni)
  `WSC_ASSERT(fields_legal_a, fields_legal, clk_i, rst_ni)
`endif

endmodule

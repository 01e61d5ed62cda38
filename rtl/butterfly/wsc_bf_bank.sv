// =============================================================================
// wsc_bf_bank.sv: active coefficient bank of the butterfly
// =============================================================================

`include "wsc_assert.svh"

module wsc_bf_bank
  import wsc_pkg::*;
#(
    parameter int unsigned T      = TAPS_PRODUCT,
    parameter int unsigned COPIES = 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    input  logic                                    load_i,
    input  coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_i,
    input  logic  [EPOCH_W-1:0]                     epoch_i,
    input  logic signed [NUM_POL-1:0][SHIFT_W-1:0]  shift_i,
    output coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_o,
    output coef_t [COPIES-1:0][NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_copy_o,
    output logic  [EPOCH_W-1:0]                     epoch_o,
    output logic signed [NUM_POL-1:0][SHIFT_W-1:0]  shift_o
);

  typedef coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_set_t;

  localparam int unsigned CENTRE_TAP = (T - 1) / 2;

  // verilog_format: off
  localparam logic signed [COEF_W-1:0] COEF_UNITY         = COEF_W'(1 << COEF_FRAC);
  localparam logic signed [COEF_W-1:0] COEF_MOST_NEGATIVE = {1'b1, {(COEF_W - 1) {1'b0}}};
  // verilog_format: on

  function automatic coef_set_t identity_set();
    coef_set_t coefs;
    coefs = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      coefs[p][p][CENTRE_TAP].re = COEF_UNITY;
    end
    return coefs;
  endfunction

  function automatic logic symmetric_set(coef_set_t coefs);
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          if (coefs[p][q][t].re == COEF_MOST_NEGATIVE || coefs[p][q][t].im == COEF_MOST_NEGATIVE) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  localparam coef_set_t IDENTITY = identity_set();

  coef_set_t coef_d, coef_q;
  (* keep *) coef_set_t [COPIES-1:0] coef_copy_q;
  logic [EPOCH_W-1:0] epoch_d, epoch_q;
  logic signed [NUM_POL-1:0][SHIFT_W-1:0] shift_d, shift_q;

  // ===========================================================================
  // Bank register
  // ===========================================================================

  // Soft reset wins over a load in the same clock, as a hard reset would
  always_comb begin
    coef_d  = coef_q;
    epoch_d = epoch_q;
    shift_d = shift_q;
    if (clear_i) begin
      coef_d  = IDENTITY;
      epoch_d = '0;
      shift_d = '0;
    end else if (load_i) begin
      coef_d  = coef_i;
      epoch_d = epoch_i;
      shift_d = shift_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q  <= IDENTITY;
      epoch_q <= '0;
      shift_q <= '0;
    end else begin
      coef_q  <= coef_d;
      epoch_q <= epoch_d;
      shift_q <= shift_d;
    end
  end

  // Copies of the bank for groups of output symbols, loaded with it, so
  // that a coefficient bit drives the multipliers of a few symbols only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_copy_q <= {COPIES{IDENTITY}};
    end else begin
      coef_copy_q <= {COPIES{coef_d}};
    end
  end

  assign coef_o  = coef_q;
  assign coef_copy_o = coef_copy_q;
  assign epoch_o = epoch_q;
  assign shift_o = shift_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_taps_odd, T % 2 == 1)

  `WSC_ASSERT_KNOWN(a_clear_known, clear_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_load_known, load_i, clk_i, rst_ni)
  `WSC_ASSERT(a_load_set_known, load_i |-> !$isunknown({coef_i, epoch_i, shift_i}), clk_i, rst_ni)

  // Products are one bit narrower than a full 12 x 8 product, which holds
  // only while no coefficient is -2048.
  `WSC_ASSERT(a_load_set_symmetric, load_i |-> symmetric_set(coef_i), clk_i, rst_ni)
  `WSC_ASSERT(a_bank_symmetric, symmetric_set(coef_q), clk_i, rst_ni)
  `WSC_ASSERT(a_copies_equal, coef_copy_q == {COPIES{coef_q}}, clk_i, rst_ni)

endmodule

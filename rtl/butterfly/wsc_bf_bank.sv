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
    input  delay_report_t                           delay_i,
    input  logic                                    block_i,
    output coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_o,
    output coef_t [COPIES-1:0][NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_copy_o,
    output logic  [EPOCH_W-1:0]                     epoch_o,
    output delay_report_t                           delay_o
);

  typedef wsc_coef_set#(T)::set_t coef_set_t;

  // verilog_format: off
  localparam logic signed [COEF_W-1:0] COEF_MOST_NEGATIVE = {1'b1, {(COEF_W - 1) {1'b0}}};
  // verilog_format: on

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

  localparam coef_set_t IDENTITY = wsc_coef_set#(T)::identity();

  coef_set_t coef_d, coef_q;
  (* keep *) coef_set_t [COPIES-1:0] coef_copy_q;
  logic [EPOCH_W-1:0] epoch_d, epoch_q;
  delay_report_t taken_delay;
  delay_report_t delay_d, delay_q;

  // ===========================================================================
  // Bank register
  // ===========================================================================

  // Soft reset wins over a load in the same clock, as a hard reset would
  always_comb begin
    coef_d  = coef_q;
    epoch_d = epoch_q;
    if (clear_i) begin
      coef_d  = IDENTITY;
      epoch_d = '0;
    end else if (load_i) begin
      coef_d  = coef_i;
      epoch_d = epoch_i;
    end
  end

  // Running delay report: a block in the ingress output register takes it,
  // and the reports of sets taken while no block passes are merged
  always_comb begin
    taken_delay = load_i ? delay_i : DELAY_EMPTY;
    delay_d     = delay_merge(block_i ? DELAY_EMPTY : delay_q, taken_delay);
    if (clear_i) begin
      delay_d = DELAY_EMPTY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q  <= IDENTITY;
      epoch_q <= '0;
      delay_q <= DELAY_EMPTY;
    end else begin
      coef_q  <= coef_d;
      epoch_q <= epoch_d;
      delay_q <= delay_d;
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
  assign delay_o = delay_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_taps_odd, T % 2 == 1)

  `WSC_ASSERT_KNOWN(a_clear_known, clear_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_load_known, load_i, clk_i, rst_ni)
  `WSC_ASSERT(a_load_set_known, load_i |-> !$isunknown({coef_i, epoch_i, delay_i}), clk_i, rst_ni)

  // A new epoch reaches the blocks with its operation in the report
  `WSC_ASSERT(a_epoch_reported, !$past(clear_i) && $past(load_i) && epoch_q != $past(epoch_q)
              |-> delay_q.op, clk_i, rst_ni)
  `WSC_ASSERT(a_report_in_range,
              delay_shift(delay_q, 0) >= DELAY_MIN && delay_shift(delay_q, 0) <= DELAY_MAX &&
              delay_shift(delay_q, 1) >= DELAY_MIN && delay_shift(delay_q, 1) <= DELAY_MAX,
              clk_i, rst_ni)
  `WSC_ASSERT(a_unknown_without_shift, delay_q.unknown |-> delay_q.op && delay_q.shift == '0,
              clk_i, rst_ni)

  // Products are one bit narrower than a full 12 x 8 product, which holds
  // only while no coefficient is -2048.
  `WSC_ASSERT(a_load_set_symmetric, load_i |-> symmetric_set(coef_i), clk_i, rst_ni)
  `WSC_ASSERT(a_bank_symmetric, symmetric_set(coef_q), clk_i, rst_ni)
  `WSC_ASSERT(a_copies_equal, coef_copy_q == {COPIES{coef_q}}, clk_i, rst_ni)

endmodule

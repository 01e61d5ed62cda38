// =============================================================================
// miter_mutant_33.sv: tap monitor against its mutant
// =============================================================================

// Both copies see the same inputs, reset included, and differ_o is raised
// when any output differs. The proof starts from the all-zero state. Every
// register of the tap monitor is reset asynchronously to zero, so that state
// is the reset state and the proof covers every state reached after a
// reset.
module miter_mutant_33
  import wsc_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          clear_i,
    input  coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]       active_coef_i,
    input  logic  [EPOCH_W-1:0]                           active_epoch_i,
    input  logic  [NUM_POL-1:0][GAIN_W-1:0]               agc_gain_i,
    output logic                                          differ_o
);

  typedef struct packed {
    logic [APB_DATA_W-1:0]                pdl_word;
    logic [APB_DATA_W-1:0]                dgd_word;
    logic                                 eval_start;
    logic                                 eval_done;
    logic [NUM_POL-1:0][ROW_DELAY_W-1:0]  row_delay;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  wsc_mon_taps #(
      .T(T)
  ) u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .active_coef_i (active_coef_i),
      .active_epoch_i(active_epoch_i),
      .agc_gain_i    (agc_gain_i),
      .pdl_word_o    (gold.pdl_word),
      .dgd_word_o    (gold.dgd_word),
      .eval_start_o  (gold.eval_start),
      .eval_done_o   (gold.eval_done),
      .row_delay_o   (gold.row_delay)
  );

  wsc_mon_taps_gate #(
      .T(T)
  ) u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .active_coef_i (active_coef_i),
      .active_epoch_i(active_epoch_i),
      .agc_gain_i    (agc_gain_i),
      .pdl_word_o    (gate.pdl_word),
      .dgd_word_o    (gate.dgd_word),
      .eval_start_o  (gate.eval_start),
      .eval_done_o   (gate.eval_done),
      .row_delay_o   (gate.row_delay)
  );

  assign differ_o = (gold != gate);

endmodule

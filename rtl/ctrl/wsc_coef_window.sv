// =============================================================================
// wsc_coef_window.sv: coefficient staging, snapshot and load request
// =============================================================================

`include "wsc_assert.svh"

module wsc_coef_window
  import wsc_pkg::*;
#(
    parameter  int unsigned T              = TAPS_PRODUCT,
    localparam int unsigned WINDOW_INDEX_W = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // Window access
    input  logic                      stage_write_i,
    input  logic [WINDOW_INDEX_W-1:0] coef_index_i,
    // Bits 15:12 and 31:28 of a window word are reserved
    // verilator lint_off UNUSEDSIGNAL
    input  logic [    APB_DATA_W-1:0] write_data_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [    APB_STRB_W-1:0] write_strobe_i,
    output logic [    APB_DATA_W-1:0] stage_word_o,
    output logic [    APB_DATA_W-1:0] snap_word_o,

    // Snapshot
    input  logic                                    snapshot_write_i,
    input  coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] active_coef_i,
    input  logic  [EPOCH_W-1:0]                     active_epoch_i,
    output logic  [EPOCH_W-1:0]                     snap_epoch_o,

    // Load
    input  logic                                    load_write_i,
    input  logic                                    seq_load_i,
    input  logic                                    seq_identity_i,
    input  logic                                    load_ack_i,
    output logic                                    load_pending_o,
    output logic                                    load_next_o,
    output coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] stage_o,
    output logic                                    identity_o
);

  localparam int unsigned COEF_WORDS = NUM_POL * NUM_POL * T;
  localparam int unsigned IMAG_LSB = 16;

  // Word i of a window is element i of the flattened [p][q][t] set, so
  // i = (2p + q)T + t.
  typedef coef_t [COEF_WORDS-1:0] coef_words_t;

  localparam coef_words_t IDENTITY = wsc_coef_set#(T)::identity();

  function automatic logic [APB_DATA_W-1:0] coef_to_word(coef_t coef);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[COEF_W-1:0] = coef.re;
    word[IMAG_LSB+:COEF_W] = coef.im;
    return word;
  endfunction

  // ===========================================================================
  // Staging window
  // ===========================================================================

  coef_words_t stage_d;
  coef_words_t stage_q;

  // Bytes 1 and 3 carry the upper four bits of each 12-bit part
  always_comb begin
    stage_d = stage_q;
    for (int unsigned i = 0; i < COEF_WORDS; i++) begin
      if (stage_write_i && (32'(coef_index_i) == i)) begin
        if (write_strobe_i[0]) stage_d[i].re[7:0] = write_data_i[7:0];
        if (write_strobe_i[1]) stage_d[i].re[COEF_W-1:8] = write_data_i[COEF_W-1:8];
        if (write_strobe_i[2]) stage_d[i].im[7:0] = write_data_i[IMAG_LSB+:8];
        if (write_strobe_i[3]) stage_d[i].im[COEF_W-1:8] = write_data_i[IMAG_LSB+8+:COEF_W-8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= IDENTITY;
    end else begin
      stage_q <= stage_d;
    end
  end


  // ===========================================================================
  // Snapshot window
  // ===========================================================================

  coef_words_t               snap_q;
  logic        [EPOCH_W-1:0] snap_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q       <= '0;
      snap_epoch_q <= '0;
    end else if (snapshot_write_i) begin
      snap_q       <= active_coef_i;
      snap_epoch_q <= active_epoch_i;
    end
  end

  assign snap_epoch_o = snap_epoch_q;

  // ===========================================================================
  // Read ports
  // ===========================================================================

  always_comb begin
    stage_word_o = '0;
    snap_word_o  = '0;
    for (int unsigned i = 0; i < COEF_WORDS; i++) begin
      if (32'(coef_index_i) == i) begin
        stage_word_o = coef_to_word(stage_q[i]);
        snap_word_o  = coef_to_word(snap_q[i]);
      end
    end
  end

  // ===========================================================================
  // Load request
  // ===========================================================================

  logic load_pending_d;
  logic load_pending_q;
  logic identity_q;

  // A request in the clock of an acknowledge leaves one load pending. A
  // software request turns a pending identity load into a staging load.
  always_comb begin
    load_pending_d = load_pending_q;
    if (load_write_i || seq_load_i) begin
      load_pending_d = 1'b1;
    end else if (load_ack_i) begin
      load_pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pending_q <= 1'b0;
      identity_q     <= 1'b0;
    end else begin
      load_pending_q <= load_pending_d;

      if (load_write_i) begin
        identity_q <= 1'b0;
      end else if (seq_load_i) begin
        identity_q <= seq_identity_i;
      end else if (load_ack_i) begin
        identity_q <= 1'b0;
      end
    end
  end

  // The gradient engine loads the identity in place of the window itself
  assign load_pending_o = load_pending_q;
  assign load_next_o    = load_pending_d;
  assign stage_o        = stage_q;
  assign identity_o     = identity_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(window_size_check, COEF_WORDS <= 2 ** WINDOW_INDEX_W)
  `WSC_ASSERT_STATIC(odd_taps_check, T % 2 == 1)

  `WSC_ASSERT(ack_only_when_pending_a, load_ack_i |-> load_pending_q, clk_i, rst_ni)
  `WSC_ASSERT(load_held_until_ack_a, load_pending_q && !load_ack_i |=> load_pending_q, clk_i,
              rst_ni)
  `WSC_ASSERT(snapshot_taken_a, snapshot_write_i |=> snap_epoch_q == $past(active_epoch_i), clk_i,
              rst_ni)

  `WSC_ASSERT(identity_only_pending_a, identity_q |-> load_pending_q, clk_i, rst_ni)
  `WSC_COVER(identity_load_c, load_ack_i && identity_q, clk_i, rst_ni)
  `WSC_COVER(load_request_at_ack_c, load_ack_i && (load_write_i || seq_load_i), clk_i, rst_ni)

endmodule

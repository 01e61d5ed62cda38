// =============================================================================
// wsc_butterfly.sv: 2x2 complex FIR butterfly with decimation
// =============================================================================

`include "wsc_assert.svh"

module wsc_butterfly
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT,
    parameter int unsigned T = TAPS_PRODUCT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic                                             r_valid_i,
    input  sample_t     [R_COPIES-1:0][NUM_POL-1:0][2*S-1:0] r_copy_i,
    input  blk_tag_t                                         r_tag_i,
    input  coef_t       [ NUM_POL-1:0][NUM_POL-1:0][  T-1:0] coef_i,
    input  logic        [ EPOCH_W-1:0]                       coef_epoch_i,
    input  delay_report_t                                    coef_delay_i,
    input  logic                                             coef_load_i,
    output logic                                             x_valid_o,
    output xsym_t       [ NUM_POL-1:0][      S-1:0]          x_sym_o,
    output xtag_t                                            x_tag_o,
    output logic                                             xsat_o,
    output coef_t       [ NUM_POL-1:0][NUM_POL-1:0][  T-1:0] active_coef_o,
    output logic        [ EPOCH_W-1:0]                       active_epoch_o
);

  // verilog_format: off
  // Sizes and widths
  localparam int unsigned HISTORY   = T - 2;
  localparam int unsigned WINDOW    = HISTORY + 2 * S;
  localparam int unsigned NUM_TERMS = NUM_POL * T;
  localparam int unsigned PRODUCT_W = COEF_W + SAMPLE_W - 1;
  localparam int unsigned PART_W    = SAMPLE_W + COEF_W / 2;
  localparam int unsigned SUM_W     = PRODUCT_W + 6;
  localparam int unsigned ROUNDED_W = SUM_W - BF_SHIFT;

  // Output symbols served by each copy of the coefficient bank
  localparam int unsigned SYMBOLS_PER_COPY = 1;
  localparam int unsigned COEF_COPIES      = S / SYMBOLS_PER_COPY;
  // Copies of the history, one for the even and one for the odd symbols
  localparam int unsigned HISTORY_COPIES   = 2;

  // Register stages
  localparam int unsigned PRODUCT_STAGES = 1;
  localparam int unsigned TREE_STAGES    = 4;
  localparam int unsigned OUTPUT_STAGES  = 1;

  // Symmetric output range
  localparam logic signed [ROUNDED_W-1:0] X_MAX = ROUNDED_W'((1 << (X_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] X_MIN = -X_MAX;
  // verilog_format: on

  typedef coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef_set_t;

  coef_set_t active_coef;
  coef_set_t [COEF_COPIES-1:0] coef_copy;
  logic [EPOCH_W-1:0] active_epoch;
  delay_report_t active_delay;

  sample_t [R_COPIES-1:0][NUM_POL-1:0][HISTORY-1:0] history_d;
  (* keep *) sample_t [HISTORY_COPIES-1:0][R_COPIES-1:0][NUM_POL-1:0][HISTORY-1:0] history_q;
  sample_t [HISTORY_COPIES-1:0][R_COPIES-1:0][NUM_POL-1:0][WINDOW-1:0] window;

  logic history_fill_q;
  logic [BUTTERFLY_LAT-1:0] valid_d, valid_q;
  xtag_t [BUTTERFLY_LAT-1:0] tag_d, tag_q;

  logic signed [ROUNDED_W-1:0] rounded_re[NUM_POL][S];
  logic signed [ROUNDED_W-1:0] rounded_im[NUM_POL][S];
  xsym_t [NUM_POL-1:0][S-1:0] x_sym_d, x_sym_q;
  logic [NUM_POL-1:0][S-1:0] symbol_sat;
  logic xsat_d, xsat_q;

  // ===========================================================================
  // Active bank
  // ===========================================================================

  wsc_bf_bank #(
      .T     (T),
      .COPIES(COEF_COPIES)
  ) u_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .load_i     (coef_load_i),
      .coef_i     (coef_i),
      .epoch_i    (coef_epoch_i),
      .delay_i    (coef_delay_i),
      .block_i    (r_valid_i),
      .coef_o     (active_coef),
      .coef_copy_o(coef_copy),
      .epoch_o    (active_epoch),
      .delay_o    (active_delay)
  );

  assign active_coef_o  = active_coef;
  assign active_epoch_o = active_epoch;

  // ===========================================================================
  // Sample history
  // ===========================================================================

  // The ingress output register comes in one copy for each row and
  // coefficient part, so that a sample bit drives few multipliers, and the
  // history is kept in the same copies, twice. The history holds data only
  // and has no reset, so it is emptied in the first clock after reset
  // instead.
  always_comb begin
    history_d = history_q[0];
    if (clear_i || history_fill_q) begin
      history_d = '0;
    end else if (r_valid_i) begin
      for (int c = 0; c < R_COPIES; c++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          history_d[c][q] = r_copy_i[c][q][2*S-1-:HISTORY];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_fill_q <= 1'b1;
    end else begin
      history_fill_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    history_q <= {HISTORY_COPIES{history_d}};
  end

  // Window position w holds sample w - HISTORY of the block
  always_comb begin
    for (int h = 0; h < HISTORY_COPIES; h++) begin
      for (int c = 0; c < R_COPIES; c++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          window[h][c][q] = {r_copy_i[c][q], history_q[h][c][q]};
        end
      end
    end
  end

  // ===========================================================================
  // Valid and tag pipeline
  // ===========================================================================

  always_comb begin
    valid_d = {valid_q[BUTTERFLY_LAT-2:0], r_valid_i};
    tag_d   = {tag_q[BUTTERFLY_LAT-2:0], xtag_t'{tag: r_tag_i, epoch: active_epoch, delay: active_delay}};
    if (clear_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q <= valid_d;
      tag_q   <= tag_d;
    end
  end

  // ===========================================================================
  // Products and adder trees
  // ===========================================================================

  for (genvar p = 0; p < NUM_POL; p++) begin : g_row
    for (genvar k = 0; k < S; k++) begin : g_symbol
      coef_t [NUM_TERMS-1:0] symbol_coef;
      sample_t [NUM_TERMS-1:0] coef_re_sample;
      sample_t [NUM_TERMS-1:0] coef_im_sample;
      logic signed [1:0][PART_W-1:0] re_re[NUM_TERMS];
      logic signed [1:0][PART_W-1:0] im_im[NUM_TERMS];
      logic signed [1:0][PART_W-1:0] re_im[NUM_TERMS];
      logic signed [1:0][PART_W-1:0] im_re[NUM_TERMS];

      // Term q*T + t pairs M_pq[t] with R_q[2k + 1 - t]
      always_comb begin
        for (int q = 0; q < NUM_POL; q++) begin
          for (int t = 0; t < T; t++) begin
            symbol_coef[q*T+t]    = coef_copy[k/SYMBOLS_PER_COPY][p][q][t];
            coef_re_sample[q*T+t] = window[k%HISTORY_COPIES][2*p][q][HISTORY+2*k+1-t];
            coef_im_sample[q*T+t] = window[k%HISTORY_COPIES][2*p+1][q][HISTORY+2*k+1-t];
          end
        end
      end

      wsc_bf_product #(
          .NUM_TERMS(NUM_TERMS),
          .PART_W   (PART_W)
      ) u_product (
          .clk_i           (clk_i),
          .coef_i          (symbol_coef),
          .coef_re_sample_i(coef_re_sample),
          .coef_im_sample_i(coef_im_sample),
          .re_re_o         (re_re),
          .im_im_o         (im_im),
          .re_im_o         (re_im),
          .im_re_o         (im_re)
      );

      wsc_bf_adder_tree #(
          .NUM_TERMS(NUM_TERMS),
          .PRODUCT_W(PRODUCT_W),
          .PART_W   (PART_W),
          .SHIFT    (BF_SHIFT),
          .SUM_W    (SUM_W),
          .ROUNDED_W(ROUNDED_W)
      ) u_adder_tree (
          .clk_i       (clk_i),
          .re_re_i     (re_re),
          .im_im_i     (im_im),
          .re_im_i     (re_im),
          .im_re_i     (im_re),
          .rounded_re_o(rounded_re[p][k]),
          .rounded_im_o(rounded_im[p][k])
      );
    end
  end

  // ===========================================================================
  // Saturation and output register
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < S; k++) begin
        x_sym_d[p][k].re = wsc_saturate#(ROUNDED_W, X_W)::clip(rounded_re[p][k]);
        x_sym_d[p][k].im = wsc_saturate#(ROUNDED_W, X_W)::clip(rounded_im[p][k]);
        symbol_sat[p][k] = wsc_saturate#(ROUNDED_W, X_W)::outside(rounded_re[p][k])
                        || wsc_saturate#(ROUNDED_W, X_W)::outside(rounded_im[p][k]);
      end
    end
    xsat_d = valid_q[BUTTERFLY_LAT-2] && |symbol_sat;
    if (clear_i) begin
      xsat_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    x_sym_q <= x_sym_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xsat_q <= 1'b0;
    end else begin
      xsat_q <= xsat_d;
    end
  end

  assign x_valid_o = valid_q[BUTTERFLY_LAT-1];
  assign x_sym_o   = x_sym_q;
  assign x_tag_o   = tag_q[BUTTERFLY_LAT-1];
  assign xsat_o    = xsat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  function automatic logic symbols_in_range(xsym_t [NUM_POL-1:0][S-1:0] symbols);
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < S; k++) begin
        if (symbols[p][k].re > X_W'(X_MAX) || symbols[p][k].re < X_W'(X_MIN)
            || symbols[p][k].im > X_W'(X_MAX) || symbols[p][k].im < X_W'(X_MIN)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  `WSC_ASSERT_STATIC(s_taps, T % 2 == 1 && T >= 3 && T <= 16)
  `WSC_ASSERT_STATIC(s_history, HISTORY <= 2 * S)
  `WSC_ASSERT_STATIC(s_coef_copies, COEF_COPIES * SYMBOLS_PER_COPY == S)
  `WSC_ASSERT_STATIC(s_latency, BUTTERFLY_LAT == PRODUCT_STAGES + TREE_STAGES + OUTPUT_STAGES)

  `WSC_ASSERT_KNOWN(a_r_valid_known, r_valid_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_clear_known, clear_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_x_valid_known, x_valid_o, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_xsat_known, xsat_o, clk_i, rst_ni)
  `WSC_ASSERT(a_r_block_known, r_valid_i |-> !$isunknown({r_copy_i, r_tag_i}), clk_i, rst_ni)
  `WSC_ASSERT(a_x_block_known, x_valid_o |-> !$isunknown({x_sym_o, x_tag_o}), clk_i, rst_ni)

  `WSC_ASSERT(a_x_range, x_valid_o |-> symbols_in_range(x_sym_o), clk_i, rst_ni)
  `WSC_ASSERT(a_xsat_with_block, xsat_o |-> x_valid_o, clk_i, rst_ni)
  `WSC_ASSERT(a_no_block_in_fill, history_fill_q |-> !r_valid_i, clk_i, rst_ni)

  `WSC_ASSERT(a_latency_kept,
              (r_valid_i && !clear_i) ##1 (!clear_i) [* BUTTERFLY_LAT - 1] |=> x_valid_o, clk_i,
              rst_ni)
  `WSC_ASSERT(a_latency_source, x_valid_o |-> $past(r_valid_i, BUTTERFLY_LAT), clk_i, rst_ni)
  `WSC_ASSERT(a_latency_epoch, x_valid_o |-> x_tag_o.epoch == $past(active_epoch, BUTTERFLY_LAT),
              clk_i, rst_ni)
  `WSC_ASSERT(a_clear_empties, clear_i |=> valid_q == '0 && !xsat_o && history_q == '0, clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // A block of a new epoch always carries an operation in its report
  logic [EPOCH_W-1:0] x_epoch_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_epoch_last_q <= '0;
    end else if (clear_i) begin
      x_epoch_last_q <= '0;
    end else if (x_valid_o) begin
      x_epoch_last_q <= x_tag_o.epoch;
    end
  end

  `WSC_ASSERT(a_new_epoch_reported, x_valid_o && x_tag_o.epoch != x_epoch_last_q |->
              x_tag_o.delay.op, clk_i, rst_ni)
`endif

  `WSC_COVER(c_xsat, xsat_o, clk_i, rst_ni)
  `WSC_COVER(c_load_with_block, coef_load_i && r_valid_i, clk_i, rst_ni)
  `WSC_COVER(c_gap, r_valid_i ##1 !r_valid_i ##1 r_valid_i, clk_i, rst_ni)

endmodule

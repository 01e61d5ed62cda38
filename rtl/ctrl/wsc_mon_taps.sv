// =============================================================================
// wsc_mon_taps.sv: PDL and DGD estimates from the butterfly taps
// =============================================================================

`include "wsc_assert.svh"

module wsc_mon_taps
  import wsc_pkg::*;
  import wsc_mon_tables_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] active_coef_i,
    input logic  [EPOCH_W-1:0]                     active_epoch_i,
    input logic  [NUM_POL-1:0][GAIN_W-1:0]         agc_gain_i,

    output logic [APB_DATA_W-1:0] pdl_word_o,
    output logic [APB_DATA_W-1:0] dgd_word_o
);

  localparam int unsigned STEP_W = 9;
  localparam int unsigned PRODUCTS = 16 * T;
  localparam int unsigned STEP_GAIN = PRODUCTS + 1;
  localparam int unsigned STEP_CENTRE = PRODUCTS + 5;
  localparam int unsigned STEP_PRE = PRODUCTS + 6;
  localparam int unsigned STEP_SCALE = PRODUCTS + 7;
  localparam int unsigned STEP_NORM = PRODUCTS + 17;
  localparam int unsigned STEP_SQUARE = PRODUCTS + 18;
  localparam int unsigned STEP_PARTS = PRODUCTS + 26;
  localparam int unsigned STEP_LOG = PRODUCTS + 27;
  localparam int unsigned STEP_RATIO = PRODUCTS + 28;
  localparam int unsigned STEP_TABLE = PRODUCTS + 29;
  localparam int unsigned CENTRE_TAP = (T - 1) / 2;
  localparam int unsigned STEP_WRITE = PRODUCTS + 30;
  localparam int unsigned MUL_W = 16;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned SUM_LOW_W = SUM_W / 2;
  localparam int unsigned SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int unsigned GAIN_PROD_W = 2 * GAIN_W;
  localparam int unsigned PRE_BITS = 15;
  localparam int unsigned NORM_BITS = 14;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned LOG_W = 12;
  localparam int unsigned RATIO_W = 16;

  typedef logic signed [MUL_W-1:0] operand_t;

  // Sum and difference terms of one Hermitian pair a, b, h
  typedef struct packed {
    logic signed [SUM_W-1:0] a;
    logic signed [SUM_W-1:0] b;
    logic signed [SUM_W-1:0] h_re;
    logic signed [SUM_W-1:0] h_im;
  } gram_t;

  // ===========================================================================
  // Evaluation control
  // ===========================================================================

  logic                                          busy_q;
  logic  [ STEP_W-1:0]                           step_q;
  logic  [EPOCH_W-1:0]                           epoch_q;
  coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]       bank_q;
  logic  [NUM_POL-1:0][GAIN_W-1:0]               gain_q;
  logic                                          start;

  assign start = !busy_q && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      step_q  <= '0;
      epoch_q <= '0;
      bank_q  <= '0;
      gain_q  <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      step_q  <= STEP_W'(1);
      epoch_q <= active_epoch_i;
      bank_q  <= active_coef_i;
      gain_q  <= agc_gain_i;
    end else if (32'(step_q) == STEP_WRITE) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else begin
      step_q <= step_q + 1'b1;
    end
  end

  // ===========================================================================
  // Shared multiplier
  // ===========================================================================

  logic     [STEP_W-1:0] select_index;
  logic     [       3:0] select_term;
  logic     [       3:0] select_tap;
  coef_t                 m0;
  coef_t                 m1;
  operand_t              operand_a_d;
  operand_t              operand_b_d;
  operand_t              operand_a_q;
  operand_t              operand_b_q;
  logic signed [PROD_W-1:0] product_q;

  // Normalized pair terms for the squares, sums and gain products for the scaling
  operand_t [1:0][2:0] square_terms_q;
  operand_t [1:0][3:0] pre_terms_q;
  operand_t [2:0]      weight_q;
  logic     [2:0]      scale_index;

  assign scale_index = 3'(32'(step_q) - STEP_SCALE);

  // Product j = step - 1 is term j mod 16 of tap T-1-j/16
  assign select_index = step_q - 1'b1;
  assign select_term = select_index[3:0];
  assign select_tap = 4'(T - 1 - 32'(select_index[STEP_W-1:4]));

  always_comb begin
    m0 = '0;
    m1 = '0;
    for (int t = 0; t < T; t++) begin
      if (32'(select_tap) == t) begin
        m0 = bank_q[select_term[3]][0][t];
        m1 = bank_q[select_term[3]][1][t];
      end
    end
  end

  always_comb begin
    operand_a_d = '0;
    operand_b_d = '0;
    if (busy_q && (step_q >= 1) && (32'(step_q) <= PRODUCTS)) begin
      unique case (select_term[2:0])
        3'd0: {operand_a_d, operand_b_d} = {operand_t'(m0.re), operand_t'(m0.re)};
        3'd1: {operand_a_d, operand_b_d} = {operand_t'(m0.im), operand_t'(m0.im)};
        3'd2: {operand_a_d, operand_b_d} = {operand_t'(m1.re), operand_t'(m1.re)};
        3'd3: {operand_a_d, operand_b_d} = {operand_t'(m1.im), operand_t'(m1.im)};
        3'd4: {operand_a_d, operand_b_d} = {operand_t'(m0.re), operand_t'(m1.re)};
        3'd5: {operand_a_d, operand_b_d} = {operand_t'(m0.im), operand_t'(m1.im)};
        3'd6: {operand_a_d, operand_b_d} = {operand_t'(m0.re), operand_t'(m1.im)};
        default: {operand_a_d, operand_b_d} = {operand_t'(m0.im), operand_t'(m1.re)};
      endcase
    end else if (busy_q && (32'(step_q) >= STEP_GAIN) && (32'(step_q) < STEP_GAIN + 3)) begin
      unique case (2'(32'(step_q) - STEP_GAIN))
        2'd0: {operand_a_d, operand_b_d} = {operand_t'(gain_q[0]), operand_t'(gain_q[0])};
        2'd1: {operand_a_d, operand_b_d} = {operand_t'(gain_q[1]), operand_t'(gain_q[1])};
        default: {operand_a_d, operand_b_d} = {operand_t'(gain_q[0]), operand_t'(gain_q[1])};
      endcase
    end else if (busy_q && (32'(step_q) >= STEP_SCALE) && (32'(step_q) < STEP_SCALE + 8)) begin
      operand_a_d = pre_terms_q[scale_index[2]][scale_index[1:0]];
      unique case (scale_index[1:0])
        2'd0: operand_b_d = weight_q[0];
        2'd1: operand_b_d = weight_q[1];
        default: operand_b_d = weight_q[2];
      endcase
    end else if (busy_q && (32'(step_q) >= STEP_SQUARE) && (32'(step_q) < STEP_SQUARE + 6)) begin
      unique case (3'(32'(step_q) - STEP_SQUARE))
        3'd0: operand_a_d = square_terms_q[0][0];
        3'd1: operand_a_d = square_terms_q[0][1];
        3'd2: operand_a_d = square_terms_q[0][2];
        3'd3: operand_a_d = square_terms_q[1][0];
        3'd4: operand_a_d = square_terms_q[1][1];
        default: operand_a_d = square_terms_q[1][2];
      endcase
      operand_b_d = operand_a_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_a_q <= '0;
      operand_b_q <= '0;
      product_q   <= '0;
    end else begin
      operand_a_q <= operand_a_d;
      operand_b_q <= operand_b_d;
      product_q   <= operand_a_q * operand_b_q;
    end
  end

  // ===========================================================================
  // Per-tap terms and running sums
  // ===========================================================================

  // Product j sits in the product register in step j + 3
  logic     [STEP_W-1:0] sum_index;
  logic     [       2:0] sum_term;
  logic                  sum_active;
  logic                  tap_last;
  gram_t                 partial_q;
  gram_t                 partial_d;
  gram_t                 tap_q;
  logic                  tap_valid_q;
  logic     [       3:0] tap_index_q;
  gram_t                 plain_q;
  gram_t                 running_q;
  gram_t                 weighted_q;
  logic                  running_valid_q;
  logic     [       3:0] running_index_q;

  assign sum_index = step_q - STEP_W'(3);
  assign sum_term = sum_index[2:0];
  assign sum_active = busy_q && (step_q >= 3) && (32'(step_q) < PRODUCTS + 3);
  assign tap_last = (sum_index[3:0] == 4'd15);

  // Carry-select sum: the upper half is formed for both carries beside the
  // lower half, so the carry chain is half as long
  function automatic logic [SUM_W-1:0] select_add(logic [SUM_W-1:0] x, logic [SUM_W-1:0] y);
    logic [  SUM_LOW_W:0] low;
    logic [SUM_HIGH_W-1:0] high_carry;
    logic [SUM_HIGH_W-1:0] high_plain;
    low = {1'b0, x[SUM_LOW_W-1:0]} + {1'b0, y[SUM_LOW_W-1:0]};
    high_plain = x[SUM_W-1:SUM_LOW_W] + y[SUM_W-1:SUM_LOW_W];
    high_carry = x[SUM_W-1:SUM_LOW_W] + y[SUM_W-1:SUM_LOW_W] + 1'b1;
    return {low[SUM_LOW_W] ? high_carry : high_plain, low[SUM_LOW_W-1:0]};
  endfunction

  always_comb begin
    logic signed [SUM_W-1:0] product;
    product   = SUM_W'(product_q);
    partial_d = partial_q;
    unique case (sum_term)
      3'd0, 3'd1: partial_d.a = select_add(partial_q.a, product);
      3'd2, 3'd3: partial_d.b = select_add(partial_q.b, product);
      3'd4, 3'd5: partial_d.h_re = select_add(partial_q.h_re, product);
      3'd6: partial_d.h_im = select_add(partial_q.h_im, product);
      default: partial_d.h_im = partial_q.h_im - product;
    endcase
  end

  function automatic gram_t gram_add(gram_t x, gram_t y);
    gram_t sum;
    sum.a    = select_add(x.a, y.a);
    sum.b    = select_add(x.b, y.b);
    sum.h_re = select_add(x.h_re, y.h_re);
    sum.h_im = select_add(x.h_im, y.h_im);
    return sum;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q       <= '0;
      tap_q           <= '0;
      tap_valid_q     <= 1'b0;
      tap_index_q     <= '0;
      plain_q         <= '0;
      running_q       <= '0;
      weighted_q      <= '0;
      running_valid_q <= 1'b0;
      running_index_q <= '0;
    end else if (start || clear_i) begin
      partial_q       <= '0;
      tap_valid_q     <= 1'b0;
      plain_q         <= '0;
      running_q       <= '0;
      weighted_q      <= '0;
      running_valid_q <= 1'b0;
    end else begin
      tap_valid_q <= sum_active && tap_last;
      if (sum_active) begin
        if (tap_last) begin
          tap_q       <= partial_d;
          tap_index_q <= 4'(T - 1 - 32'(sum_index[STEP_W-1:4]));
          partial_q   <= '0;
        end else begin
          partial_q <= partial_d;
        end
      end

      // Sum over t of t*x[t] is the sum over k >= 1 of the running sums
      // from the top tap down to k, so no product by t is needed.
      running_valid_q <= tap_valid_q;
      running_index_q <= tap_index_q;
      if (tap_valid_q) begin
        plain_q   <= gram_add(plain_q, tap_q);
        running_q <= gram_add(running_q, tap_q);
      end
      if (running_valid_q && (running_index_q != '0)) begin
        weighted_q <= gram_add(weighted_q, running_q);
      end
    end
  end

  // ===========================================================================
  // Normalization and squares
  // ===========================================================================

  function automatic logic [SHIFT_W-1:0] msb_of(logic [SUM_W-1:0] value);
    logic [SHIFT_W-1:0] msb;
    msb = '0;
    for (int b = 0; b < SUM_W; b++) begin
      if (value[b]) msb = SHIFT_W'(b);
    end
    return msb;
  endfunction

  function automatic logic [SUM_W-1:0] magnitude(logic signed [SUM_W-1:0] value);
    return value[SUM_W-1] ? -value : value;
  endfunction

  function automatic logic [SHIFT_W-1:0] norm_shift(gram_t gram, int unsigned bits);
    logic [SHIFT_W-1:0] msb;
    msb = msb_of(magnitude(gram.a) | magnitude(gram.b) | magnitude(gram.h_re)
               | magnitude(gram.h_im));
    return (32'(msb) > bits - 1) ? SHIFT_W'(32'(msb) - (bits - 1)) : '0;
  endfunction

  // Weights t - (T-1)/2 centre the delays on the centre tap, so a matrix
  // with PDL but no DGD gives no spread whatever its own delay.
  gram_t centred_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centred_q <= '0;
    end else if (busy_q && (32'(step_q) == STEP_CENTRE)) begin
      centred_q.a    <= weighted_q.a - plain_q.a * SUM_W'(CENTRE_TAP);
      centred_q.b    <= weighted_q.b - plain_q.b * SUM_W'(CENTRE_TAP);
      centred_q.h_re <= weighted_q.h_re - plain_q.h_re * SUM_W'(CENTRE_TAP);
      centred_q.h_im <= weighted_q.h_im - plain_q.h_im * SUM_W'(CENTRE_TAP);
    end
  end

  // ===========================================================================
  // AGC gain scaling
  // ===========================================================================

  // Entry (q, r) of both sums is scaled by g_q*g_r, so the estimates see the
  // taps together with the AGC gains that precede them.
  logic [2:0][GAIN_PROD_W-1:0] gain_product_q;
  logic [1:0][SHIFT_W-1:0]     pre_shift_q;
  gram_t [1:0]                 scaled_q;
  logic [2:0]                  capture_index;

  assign capture_index = 3'(32'(step_q) - STEP_SCALE - 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_product_q <= '0;
    end else if (busy_q && (32'(step_q) >= STEP_GAIN + 2) && (32'(step_q) < STEP_GAIN + 5)) begin
      gain_product_q[2'(32'(step_q) - STEP_GAIN - 2)] <= GAIN_PROD_W'(unsigned'(product_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_shift_q <= '0;
      pre_terms_q <= '0;
      weight_q    <= '0;
    end else if (busy_q && (32'(step_q) == STEP_PRE)) begin
      logic [GAIN_PROD_W-1:0] gain_all;
      logic [    SHIFT_W-1:0] gain_shift;
      logic [    SHIFT_W-1:0] gain_msb;
      gain_all = gain_product_q[0] | gain_product_q[1] | gain_product_q[2];
      gain_msb = msb_of(SUM_W'(gain_all));
      gain_shift = (32'(gain_msb) > PRE_BITS - 1) ? SHIFT_W'(32'(gain_msb) - (PRE_BITS - 1)) : '0;
      for (int i = 0; i < 3; i++) begin
        weight_q[i] <= MUL_W'(gain_product_q[i] >> gain_shift);
      end
      for (int g = 0; g < 2; g++) begin
        gram_t              gram;
        logic [SHIFT_W-1:0] shift;
        gram = (g == 0) ? plain_q : centred_q;
        shift = norm_shift(gram, PRE_BITS);
        pre_shift_q[g]    <= shift;
        pre_terms_q[g][0] <= MUL_W'(gram.a >>> shift);
        pre_terms_q[g][1] <= MUL_W'(gram.b >>> shift);
        pre_terms_q[g][2] <= MUL_W'(gram.h_re >>> shift);
        pre_terms_q[g][3] <= MUL_W'(gram.h_im >>> shift);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_q <= '0;
    end else if (busy_q && (32'(step_q) >= STEP_SCALE + 2) && (32'(step_q) < STEP_SCALE + 10))
        begin
      logic signed [SUM_W-1:0] product;
      product = SUM_W'(product_q);
      unique case (capture_index[1:0])
        2'd0: scaled_q[capture_index[2]].a <= product;
        2'd1: scaled_q[capture_index[2]].b <= product;
        2'd2: scaled_q[capture_index[2]].h_re <= product;
        default: scaled_q[capture_index[2]].h_im <= product;
      endcase
    end
  end

  // ===========================================================================
  // Eigenvalue sum and difference
  // ===========================================================================

  logic     [1:0][SHIFT_W-1:0] shift_q;
  logic          [ MUL_W-1:0]  sum2_q;
  logic     [1:0][PROD_W+1:0]  diff2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q        <= '0;
      sum2_q         <= '0;
      square_terms_q <= '0;
      diff2_q        <= '0;
    end else if (busy_q && (32'(step_q) == STEP_NORM)) begin
      for (int g = 0; g < 2; g++) begin
        gram_t                   gram;
        logic  [    SHIFT_W-1:0] shift;
        logic signed [SUM_W-1:0] a_shifted;
        logic signed [SUM_W-1:0] b_shifted;
        gram = scaled_q[g];
        shift = norm_shift(gram, NORM_BITS);
        a_shifted = gram.a >>> shift;
        b_shifted = gram.b >>> shift;
        shift_q[g] <= shift + pre_shift_q[g];
        if (g == 0) sum2_q <= MUL_W'(a_shifted + b_shifted);
        square_terms_q[g][0] <= MUL_W'(a_shifted - b_shifted);
        square_terms_q[g][1] <= MUL_W'((gram.h_re >>> shift) <<< 1);
        square_terms_q[g][2] <= MUL_W'((gram.h_im >>> shift) <<< 1);
      end
      diff2_q <= '0;
    end else if (busy_q && (32'(step_q) >= STEP_SQUARE + 2) && (32'(step_q) < STEP_SQUARE + 8))
        begin
      if (32'(step_q) < STEP_SQUARE + 5) begin
        diff2_q[0] <= diff2_q[0] + (PROD_W + 2)'(unsigned'(product_q));
      end else begin
        diff2_q[1] <= diff2_q[1] + (PROD_W + 2)'(unsigned'(product_q));
      end
    end
  end

  // ===========================================================================
  // Logarithms and tables
  // ===========================================================================

  // Leading one and mantissa in one step, the table in the next
  typedef struct packed {
    logic [SHIFT_W-1:0] msb;
    logic [5:0]         mantissa;
  } log_parts_t;

  function automatic log_parts_t log_parts(logic [PROD_W+1:0] value);
    log_parts_t parts;
    parts.msb = '0;
    for (int b = 0; b < PROD_W + 2; b++) begin
      if (value[b]) parts.msb = SHIFT_W'(b);
    end
    parts.mantissa = 6'({value, 6'd0} >> parts.msb);
    return parts;
  endfunction

  function automatic logic [LOG_W-1:0] log_value(log_parts_t parts);
    return {parts.msb, 6'd0} + LOG_W'(LOG_FRACTION[parts.mantissa]);
  endfunction

  log_parts_t [2:0] parts_q;

  logic               [LOG_W-1:0] log_sum_q;
  logic               [LOG_W-1:0] log_diff_q;
  logic               [LOG_W-1:0] log_weighted_q;
  logic                           sum_zero_q;
  logic                           diff_zero_q;
  logic                           weighted_zero_q;
  logic signed        [RATIO_W-1:0] pdl_ratio_q;
  logic signed        [RATIO_W-1:0] dgd_ratio_q;
  logic               [PDL_W-1:0] pdl_code_q;
  logic               [DGD_W-1:0] dgd_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parts_q         <= '0;
      log_sum_q       <= '0;
      log_diff_q      <= '0;
      log_weighted_q  <= '0;
      sum_zero_q      <= 1'b0;
      diff_zero_q     <= 1'b0;
      weighted_zero_q <= 1'b0;
      pdl_ratio_q     <= '0;
      dgd_ratio_q     <= '0;
      pdl_code_q      <= '0;
      dgd_code_q      <= '0;
    end else if (busy_q) begin
      if (32'(step_q) == STEP_PARTS) begin
        parts_q[0]      <= log_parts((PROD_W + 2)'(sum2_q));
        parts_q[1]      <= log_parts(diff2_q[0]);
        parts_q[2]      <= log_parts(diff2_q[1]);
        sum_zero_q      <= (sum2_q == '0);
        diff_zero_q     <= (diff2_q[0] == '0);
        weighted_zero_q <= (diff2_q[1] == '0);
      end
      if (32'(step_q) == STEP_LOG) begin
        log_sum_q      <= log_value(parts_q[0]);
        log_diff_q     <= log_value(parts_q[1]);
        log_weighted_q <= log_value(parts_q[2]);
      end
      if (32'(step_q) == STEP_RATIO) begin
        pdl_ratio_q <= RATIO_W'({log_sum_q, 1'b0}) - RATIO_W'(log_diff_q);
        dgd_ratio_q <= RATIO_W'(log_weighted_q) + RATIO_W'({shift_q[1], 7'd0})
                     - RATIO_W'({log_sum_q, 1'b0}) - RATIO_W'({shift_q[0], 7'd0})
                     + RATIO_W'(1024);
      end
      if (32'(step_q) == STEP_TABLE) begin
        if (diff_zero_q) begin
          pdl_code_q <= '0;
        end else if (pdl_ratio_q < 0) begin
          pdl_code_q <= PDL_W'(255);
        end else if (pdl_ratio_q > RATIO_W'(1023)) begin
          pdl_code_q <= PDL_TABLE[1023];
        end else begin
          pdl_code_q <= PDL_TABLE[pdl_ratio_q[9:0]];
        end

        if (weighted_zero_q || (dgd_ratio_q < 0)) begin
          dgd_code_q <= '0;
        end else if (dgd_ratio_q >= RATIO_W'(12 * 128)) begin
          dgd_code_q <= DGD_W'(4095);
        end else begin
          dgd_code_q <= DGD_W'(({11'd0, EXP_FRACTION[dgd_ratio_q[6:0]]} << dgd_ratio_q[10:7]) >> 10);
        end
      end
    end
  end

  // ===========================================================================
  // Result registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pdl_word_o <= '0;
      dgd_word_o <= '0;
    end else if (clear_i) begin
      pdl_word_o <= '0;
      dgd_word_o <= '0;
    end else if (busy_q && (32'(step_q) == STEP_WRITE)) begin
      pdl_word_o        <= '0;
      dgd_word_o        <= '0;
      pdl_word_o[7:0]   <= pdl_code_q;
      pdl_word_o[11:8]  <= epoch_q[REG_EPOCH_W-1:0];
      pdl_word_o[31]    <= !sum_zero_q;
      dgd_word_o[11:0]  <= dgd_code_q;
      dgd_word_o[19:16] <= epoch_q[REG_EPOCH_W-1:0];
      dgd_word_o[31]    <= !sum_zero_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(taps_check, (T % 2 == 1) && (T <= 15) && (STEP_WRITE < 2 ** STEP_W))
  `WSC_ASSERT_STATIC(width_check, (PDL_W == 8) && (DGD_W == 12))

  `WSC_ASSERT(step_range_a, busy_q |-> (step_q >= 1) && (32'(step_q) <= STEP_WRITE), clk_i,
              rst_ni)
  `WSC_ASSERT(energies_positive_a, !plain_q.a[SUM_W-1] && !plain_q.b[SUM_W-1]
              && !weighted_q.a[SUM_W-1] && !weighted_q.b[SUM_W-1], clk_i, rst_ni)
  `WSC_ASSERT(scaled_energies_positive_a, !scaled_q[0].a[SUM_W-1] && !scaled_q[0].b[SUM_W-1],
              clk_i, rst_ni)
  `WSC_ASSERT(weights_in_range_a, !weight_q[0][MUL_W-1] && !weight_q[1][MUL_W-1]
              && !weight_q[2][MUL_W-1], clk_i, rst_ni)

  `WSC_COVER(written_c, busy_q && (32'(step_q) == STEP_WRITE), clk_i, rst_ni)
  `WSC_COVER(pdl_nonzero_c, pdl_word_o[7:0] != '0, clk_i, rst_ni)
  `WSC_COVER(dgd_nonzero_c, dgd_word_o[11:0] != '0, clk_i, rst_ni)

endmodule

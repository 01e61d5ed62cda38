// =============================================================================
// wsc_singular.sv: centre-tap determinant test of the butterfly
// =============================================================================

`include "wsc_assert.svh"

module wsc_singular
  import wsc_pkg::*;
  import wsc_mon_arith_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,

    input logic enable_i,
    input logic tap_sum_i,

    // Active bank, [row][column][tap]
    input coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] bank_i,
    input logic  [            EPOCH_W-1:0]         bank_epoch_i,
    input logic  [            EPOCH_W-1:0]         acc_epoch_i,

    input logic [7:0] fraction_i,
    input logic [3:0] checks_i,

    output logic singular_o
);

  localparam int unsigned STEP_W = 5;
  localparam int unsigned DECIDE_STEP = 24;
  localparam int unsigned MUL_W = 16;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned SUM_W = 26;
  localparam int unsigned MAG_W = COEF_W - 1;
  localparam int unsigned COPY_W = COEF_W + 4;
  localparam int unsigned COPY_MAG_W = COPY_W - 1;
  localparam int unsigned CENTRE_TAP = (T - 1) / 2;

  // Step s of an evaluation is the clock s after the copy
  localparam int unsigned STEP_NORM = 1;
  localparam int unsigned STEP_FIRST_OPERAND = 2;
  localparam int unsigned STEP_DR_RE = 18;
  localparam int unsigned STEP_DR_IM = 19;
  localparam int unsigned STEP_POWERS = 20;
  localparam int unsigned STEP_FRACTION = 22;
  localparam int unsigned STEP_FIRST_SUM = 4;
  localparam int unsigned STEP_LAST_SUM = 19;

  typedef logic signed [MUL_W-1:0] operand_t;

  typedef struct packed {
    logic signed [COPY_W-1:0] re;
    logic signed [COPY_W-1:0] im;
  } wide_t;

  // ===========================================================================
  // Evaluation control
  // ===========================================================================

  logic                                    busy_q;
  logic              [       STEP_W-1:0]   step_q;
  logic              [      EPOCH_W-1:0]   epoch_q;
  logic              [      EPOCH_W-1:0]   acc_epoch_prev_q;
  logic                                    start;
  logic                                    abort;
  logic                                    decide;
  logic                                    epoch_changed;
  wide_t             [          NUM_POL-1:0][NUM_POL-1:0] copy_d;
  wide_t             [          NUM_POL-1:0][NUM_POL-1:0] copy_q;

  // Centre tap, or the sum over the taps, which is the response at zero
  // frequency and also sees rows that differ only in their delay
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        if (tap_sum_i) begin
          copy_d[p][q] = '0;
          for (int t = 0; t < T; t++) begin
            copy_d[p][q].re = copy_d[p][q].re + COPY_W'(bank_i[p][q][t].re);
            copy_d[p][q].im = copy_d[p][q].im + COPY_W'(bank_i[p][q][t].im);
          end
        end else begin
          copy_d[p][q].re = COPY_W'(bank_i[p][q][CENTRE_TAP].re);
          copy_d[p][q].im = COPY_W'(bank_i[p][q][CENTRE_TAP].im);
        end
      end
    end
  end

  assign start = !busy_q && enable_i && (bank_epoch_i == acc_epoch_i);
  assign abort = busy_q && (!enable_i || (acc_epoch_i != epoch_q));
  assign decide = busy_q && !abort && (32'(step_q) == DECIDE_STEP);
  assign epoch_changed = (acc_epoch_i != acc_epoch_prev_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q           <= 1'b0;
      step_q           <= '0;
      epoch_q          <= '0;
      acc_epoch_prev_q <= '0;
      copy_q           <= '0;
    end else begin
      acc_epoch_prev_q <= acc_epoch_i;
      if (start) begin
        busy_q  <= 1'b1;
        step_q  <= STEP_W'(1);
        epoch_q <= bank_epoch_i;
        copy_q  <= copy_d;
      end else if (abort || decide) begin
        busy_q <= 1'b0;
        step_q <= '0;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Normalization
  // ===========================================================================

  logic  [COPY_MAG_W-1:0]                  magnitude_or;
  logic  [           3:0]                  msb;
  coef_t [NUM_POL-1:0][NUM_POL-1:0]        norm_q;

  function automatic logic [COPY_MAG_W-1:0] copy_magnitude(logic signed [COPY_W-1:0] value);
    return COPY_MAG_W'(magnitude(MON_MAG_W'(value)));
  endfunction

  always_comb begin
    magnitude_or = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        magnitude_or = magnitude_or | copy_magnitude(copy_q[p][q].re)
                     | copy_magnitude(copy_q[p][q].im);
      end
    end
  end

  always_comb begin
    msb = 4'(MAG_W - 1);
    for (int b = 0; b < COPY_MAG_W; b++) begin
      if (magnitude_or[b]) msb = 4'(b);
    end
  end

  // Bring the leading one of the largest magnitude to bit 10. A right shift
  // acts on the magnitude, so no component can reach -2048.
  function automatic logic signed [COEF_W-1:0] normalize(logic signed [COPY_W-1:0] value,
                                                         logic [3:0] leading);
    logic [MAG_W-1:0] scaled;
    if (32'(leading) >= MAG_W - 1) begin
      scaled = MAG_W'(copy_magnitude(value) >> (leading - 4'(MAG_W - 1)));
    end else begin
      scaled = MAG_W'(copy_magnitude(value) << (4'(MAG_W - 1) - leading));
    end
    return value[COPY_W-1] ? -COEF_W'(scaled) : COEF_W'(scaled);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_q <= '0;
    end else if (busy_q && (32'(step_q) == STEP_NORM)) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          norm_q[p][q].re <= normalize(copy_q[p][q].re, msb);
          norm_q[p][q].im <= normalize(copy_q[p][q].im, msb);
        end
      end
    end
  end

  // ===========================================================================
  // Shared multiplier
  // ===========================================================================

  logic signed [  SUM_W-1:0]      sums_q  [4];
  logic        [PROD_W-1:0]       power_q;
  operand_t                       operand_a_d;
  operand_t                       operand_b_d;
  operand_t                       operand_a_q;
  operand_t                       operand_b_q;
  logic signed [PROD_W-1:0]       product_q;
  logic        [         4:0]     product_index;
  logic signed [  SUM_W-1:0]      det_re;
  logic signed [  SUM_W-1:0]      det_im;
  operand_t                       det_re_rounded;
  operand_t                       det_im_rounded;
  operand_t                       power0_rounded;
  operand_t                       power1_rounded;
  operand_t                       product_rounded;

  function automatic operand_t widen(logic signed [COEF_W-1:0] value);
    return operand_t'(value);
  endfunction

  assign det_re = sums_q[0];
  assign det_im = sums_q[1];
  assign det_re_rounded = MUL_W'((det_re + SUM_W'(128)) >>> 8);
  assign det_im_rounded = MUL_W'((det_im + SUM_W'(128)) >>> 8);
  assign power0_rounded = MUL_W'((sums_q[2] + SUM_W'(256)) >>> 9);
  assign power1_rounded = MUL_W'((sums_q[3] + SUM_W'(256)) >>> 9);
  assign product_rounded = MUL_W'((product_q + PROD_W'(16384)) >>> 15);

  // Products 0-7 form the determinant, 8-15 the row powers
  assign product_index = 5'(step_q - 5'(STEP_FIRST_OPERAND));

  always_comb begin
    operand_a_d = '0;
    operand_b_d = '0;
    if (busy_q) begin
      unique case (32'(step_q))
        STEP_DR_RE: begin
          operand_a_d = det_re_rounded;
          operand_b_d = det_re_rounded;
        end
        STEP_DR_IM: begin
          operand_a_d = det_im_rounded;
          operand_b_d = det_im_rounded;
        end
        STEP_POWERS: begin
          operand_a_d = power0_rounded;
          operand_b_d = power1_rounded;
        end
        STEP_FRACTION: begin
          operand_a_d = operand_t'({1'b0, fraction_i});
          operand_b_d = product_rounded;
        end
        default: begin
          unique case (product_index)
            5'd0: {operand_a_d, operand_b_d} = {widen(norm_q[0][0].re), widen(norm_q[1][1].re)};
            5'd1: {operand_a_d, operand_b_d} = {widen(norm_q[0][0].im), widen(norm_q[1][1].im)};
            5'd2: {operand_a_d, operand_b_d} = {widen(norm_q[0][1].re), widen(norm_q[1][0].re)};
            5'd3: {operand_a_d, operand_b_d} = {widen(norm_q[0][1].im), widen(norm_q[1][0].im)};
            5'd4: {operand_a_d, operand_b_d} = {widen(norm_q[0][0].re), widen(norm_q[1][1].im)};
            5'd5: {operand_a_d, operand_b_d} = {widen(norm_q[0][0].im), widen(norm_q[1][1].re)};
            5'd6: {operand_a_d, operand_b_d} = {widen(norm_q[0][1].re), widen(norm_q[1][0].im)};
            5'd7: {operand_a_d, operand_b_d} = {widen(norm_q[0][1].im), widen(norm_q[1][0].re)};
            5'd8: {operand_a_d, operand_b_d} = {widen(norm_q[0][0].re), widen(norm_q[0][0].re)};
            5'd9: {operand_a_d, operand_b_d} = {widen(norm_q[0][0].im), widen(norm_q[0][0].im)};
            5'd10: {operand_a_d, operand_b_d} = {widen(norm_q[0][1].re), widen(norm_q[0][1].re)};
            5'd11: {operand_a_d, operand_b_d} = {widen(norm_q[0][1].im), widen(norm_q[0][1].im)};
            5'd12: {operand_a_d, operand_b_d} = {widen(norm_q[1][0].re), widen(norm_q[1][0].re)};
            5'd13: {operand_a_d, operand_b_d} = {widen(norm_q[1][0].im), widen(norm_q[1][0].im)};
            5'd14: {operand_a_d, operand_b_d} = {widen(norm_q[1][1].re), widen(norm_q[1][1].re)};
            5'd15: {operand_a_d, operand_b_d} = {widen(norm_q[1][1].im), widen(norm_q[1][1].im)};
            default: {operand_a_d, operand_b_d} = '0;
          endcase
        end
      endcase
    end
  end

  // Operand register, then the product in a stage of its own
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
  // Sums
  // ===========================================================================

  logic [4:0] sum_index;
  logic       subtract;

  assign sum_index = 5'(step_q - 5'(STEP_FIRST_SUM));
  assign subtract  = (sum_index inside {5'd1, 5'd2, 5'd6, 5'd7});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_q  <= '{default: '0};
      power_q <= '0;
    end else if (start) begin
      sums_q  <= '{default: '0};
      power_q <= '0;
    end else if (busy_q) begin
      if ((32'(step_q) >= STEP_FIRST_SUM) && (32'(step_q) <= STEP_LAST_SUM)) begin
        if (subtract) begin
          sums_q[sum_index[3:2]] <= sums_q[sum_index[3:2]] - SUM_W'(product_q);
        end else begin
          sums_q[sum_index[3:2]] <= sums_q[sum_index[3:2]] + SUM_W'(product_q);
        end
      end
      if (32'(step_q) inside {STEP_DR_RE + 2, STEP_DR_IM + 2}) begin
        power_q <= power_q + PROD_W'(product_q);
      end
    end
  end

  // ===========================================================================
  // Decision and low count
  // ===========================================================================

  logic                  low;
  logic [           3:0] low_count_q;
  logic [           4:0] low_count_next;
  logic [PROD_W+9-1:0]   threshold;

  assign threshold = {PROD_W'(product_q), 9'd0};
  assign low = ({9'd0, power_q} <= threshold);
  assign low_count_next = {1'b0, low_count_q} + 5'd1;
  assign singular_o = decide && low && (low_count_next >= {1'b0, checks_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_count_q <= '0;
    end else if (!enable_i || epoch_changed || singular_o || (decide && !low)) begin
      low_count_q <= '0;
    end else if (decide) begin
      low_count_q <= low_count_next[3:0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_KNOWN(enable_known_a, enable_i, clk_i, rst_ni)
  `WSC_ASSERT(step_range_a, busy_q |-> (step_q >= 1) && (32'(step_q) <= DECIDE_STEP), clk_i,
              rst_ni)
  `WSC_ASSERT(copy_same_epoch_a, start |-> bank_epoch_i == acc_epoch_i, clk_i, rst_ni)
  `WSC_ASSERT(power_positive_a, busy_q && (32'(step_q) > STEP_LAST_SUM) |-> !sums_q[2][SUM_W-1]
              && !sums_q[3][SUM_W-1], clk_i, rst_ni)
  `WSC_ASSERT(powers_in_range_a, busy_q && (32'(step_q) == STEP_POWERS)
              |-> !power0_rounded[MUL_W-1] && !power1_rounded[MUL_W-1], clk_i, rst_ni)
  `WSC_ASSERT(fraction_product_positive_a,
              busy_q && (32'(step_q) == DECIDE_STEP) |-> !product_q[PROD_W-1], clk_i, rst_ni)

  `WSC_ASSERT_STATIC(sum_width_check, T * (2 ** (COEF_W - 1)) <= 2 ** (COPY_W - 1))

  `WSC_COVER(decision_low_c, decide && low, clk_i, rst_ni)
  `WSC_COVER(declared_c, singular_o, clk_i, rst_ni)
  `WSC_COVER(aborted_by_epoch_c, abort && enable_i, clk_i, rst_ni)

endmodule

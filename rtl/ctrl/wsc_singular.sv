// =============================================================================
// wsc_singular.sv: centre-tap determinant test of the butterfly
// =============================================================================

`include "wsc_assert.svh"

module wsc_singular
  import wsc_pkg::*;
  import wsc_mon_arith_pkg::*;
  import wsc_arith_pkg::*;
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

  localparam int unsigned STEP_W = 6;
  localparam int unsigned DECIDE_STEP = 32;
  localparam int unsigned MAG_W = COEF_W - 1;

  // A normalized component lies within NORM_MAX, a component of det and
  // each row power within SUM_MAX, and the rounded det within DR_MAX
  localparam int unsigned NORM_MAX = 2 ** MAG_W - 1;
  localparam int unsigned SUM_MAX = 4 * NORM_MAX * NORM_MAX;
  localparam int unsigned DR_MAX = (SUM_MAX + 128) >> 8;
  localparam int unsigned SUM_W = 25;
  localparam int unsigned MUL_W = 18;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned COPY_W = COEF_W + 4;
  localparam int unsigned COPY_MAG_W = COPY_W - 1;
  localparam int unsigned CENTRE_TAP = (T - 1) / 2;

  // Step s of an evaluation is the clock s after the copy
  localparam int unsigned STEP_LEADING = 1;
  localparam int unsigned STEP_SHIFT = 2;
  localparam int unsigned STEP_NORM = 3;
  localparam int unsigned STEP_FIRST_OPERAND = 4;
  localparam int unsigned STEP_ROUND_DET = 15;
  localparam int unsigned STEP_DR_RE = 20;
  localparam int unsigned STEP_DR_IM = 21;
  localparam int unsigned STEP_ROUND_POWERS = 23;
  localparam int unsigned STEP_POWERS = 24;
  localparam int unsigned STEP_POWER_VALUE = 25;
  localparam int unsigned STEP_ROUND_Q = 27;
  localparam int unsigned STEP_FRACTION = 28;
  localparam int unsigned STEP_LOW = 31;
  localparam int unsigned STEP_FIRST_SUM = 7;
  localparam int unsigned STEP_LAST_SUM = 22;
  localparam int unsigned PRODUCT_LATENCY = 3;

  typedef logic signed [MUL_W-1:0] operand_t;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned HIGH_W = MUL_W - BYTE_W;

  // Product by the low byte and by the upper bits of the second operand,
  // each in carry-save form
  typedef wsc_multiplier#(MUL_W, BYTE_W + 1, PROD_W)::save_t low_save_t;
  typedef wsc_multiplier#(MUL_W, HIGH_W, PROD_W)::save_t high_save_t;

  typedef struct packed {
    low_save_t  low;
    high_save_t high;
  } product_save_t;

  typedef struct packed {
    logic signed [COPY_W-1:0] re;
    logic signed [COPY_W-1:0] im;
  } wide_t;

  typedef wsc_carry_save#(COPY_W, T)::save_t copy_save_t;

  // Copied entry in carry-save form
  typedef struct packed {
    copy_save_t re;
    copy_save_t im;
  } copy_t;

  // ===========================================================================
  // Evaluation control
  // ===========================================================================

  logic                                    busy_q;
  logic              [       STEP_W-1:0]   step_q;
  logic              [  DECIDE_STEP:0]     phase_q;
  logic              [      EPOCH_W-1:0]   epoch_q;
  logic              [      EPOCH_W-1:0]   acc_epoch_prev_q;
  logic                                    start;
  logic                                    abort;
  logic                                    decide;
  logic                                    epoch_changed;
  copy_t             [          NUM_POL-1:0][NUM_POL-1:0] copy_d;
  copy_t             [          NUM_POL-1:0][NUM_POL-1:0] copy_q;

  // Centre tap, or the sum over the taps, which is the response at zero
  // frequency and also sees rows that differ only in their delay. The sum
  // is copied in carry-save form and added in the next clock, because the
  // bank arrives late from the butterfly.
  function automatic copy_save_t tap_sum(logic [T-1:0][COEF_W-1:0] taps);
    logic [T-1:0][COPY_W-1:0] rows;
    for (int t = 0; t < T; t++) begin
      rows[t] = COPY_W'($signed(taps[t]));
    end
    return wsc_carry_save#(COPY_W, T)::tree(rows, T);
  endfunction

  function automatic copy_save_t centre_tap(logic [COEF_W-1:0] tap);
    return '{sum: COPY_W'($signed(tap)), carry: '0};
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        logic [T-1:0][COEF_W-1:0] taps_re;
        logic [T-1:0][COEF_W-1:0] taps_im;
        for (int t = 0; t < T; t++) begin
          taps_re[t] = bank_i[p][q][t].re;
          taps_im[t] = bank_i[p][q][t].im;
        end
        if (tap_sum_i) begin
          copy_d[p][q].re = tap_sum(taps_re);
          copy_d[p][q].im = tap_sum(taps_im);
        end else begin
          copy_d[p][q].re = centre_tap(bank_i[p][q][CENTRE_TAP].re);
          copy_d[p][q].im = centre_tap(bank_i[p][q][CENTRE_TAP].im);
        end
      end
    end
  end

  assign start = !busy_q && enable_i && (bank_epoch_i == acc_epoch_i);
  assign abort = busy_q && (!enable_i || (acc_epoch_i != epoch_q));
  assign decide = !abort && phase_q[DECIDE_STEP];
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

  // One bit per step, set while the evaluation is in it, so that each
  // step's registers load from a flop and not from a decode of the count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (start) begin
      phase_q <= (DECIDE_STEP + 1)'(2);
    end else if (abort || decide) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q << 1;
    end
  end

  // ===========================================================================
  // Normalization
  // ===========================================================================

  wide_t [NUM_POL-1:0][NUM_POL-1:0]        copy_value;
  logic  [NUM_POL-1:0][NUM_POL-1:0][1:0][COPY_MAG_W-1:0] magnitude_q;
  logic  [NUM_POL-1:0][NUM_POL-1:0][1:0]                 negative_q;
  logic  [COPY_MAG_W-1:0]                  magnitude_or;
  logic  [           3:0]                  msb;
  logic  [           3:0]                  msb_q;
  coef_t [NUM_POL-1:0][NUM_POL-1:0]        norm_q;

  always_comb begin
    magnitude_or = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        copy_value[p][q].re = wsc_adder#(COPY_W)::prefix_add(copy_q[p][q].re.sum,
                                                             copy_q[p][q].re.carry);
        copy_value[p][q].im = wsc_adder#(COPY_W)::prefix_add(copy_q[p][q].im.sum,
                                                             copy_q[p][q].im.carry);
        magnitude_or = magnitude_or | COPY_MAG_W'(magnitude(MON_MAG_W'(copy_value[p][q].re)))
                     | COPY_MAG_W'(magnitude(MON_MAG_W'(copy_value[p][q].im)));
      end
    end
  end

  always_comb begin
    msb = 4'(MAG_W - 1);
    for (int b = 0; b < COPY_MAG_W; b++) begin
      if (magnitude_or[b]) msb = 4'(b);
    end
  end

  // Bring the leading one of the largest magnitude to bit 10, on the
  // magnitudes, then restore the signs. A right shift acts on the
  // magnitude, so no component can reach -2048.
  function automatic logic [MAG_W-1:0] scale(logic [COPY_MAG_W-1:0] value_magnitude,
                                             logic [3:0] leading);
    if (32'(leading) >= MAG_W - 1) begin
      return MAG_W'(value_magnitude >> (leading - 4'(MAG_W - 1)));
    end else begin
      return MAG_W'(value_magnitude << (4'(MAG_W - 1) - leading));
    end
  endfunction

  logic [NUM_POL-1:0][NUM_POL-1:0][1:0][MAG_W-1:0] scaled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      magnitude_q <= '0;
      negative_q  <= '0;
      msb_q       <= '0;
      scaled_q    <= '0;
      norm_q      <= '0;
    end else if (phase_q[STEP_LEADING]) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          magnitude_q[p][q][0] <= COPY_MAG_W'(magnitude(MON_MAG_W'(copy_value[p][q].re)));
          magnitude_q[p][q][1] <= COPY_MAG_W'(magnitude(MON_MAG_W'(copy_value[p][q].im)));
          negative_q[p][q][0]  <= copy_value[p][q].re[COPY_W-1];
          negative_q[p][q][1]  <= copy_value[p][q].im[COPY_W-1];
        end
      end
      msb_q <= msb;
    end else if (phase_q[STEP_SHIFT]) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          for (int c = 0; c < 2; c++) begin
            scaled_q[p][q][c] <= scale(magnitude_q[p][q][c], msb_q);
          end
        end
      end
    end else if (phase_q[STEP_NORM]) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          norm_q[p][q].re <= COEF_W'(negate_if(MON_MAG_W'(scaled_q[p][q][0]), negative_q[p][q][0]));
          norm_q[p][q].im <= COEF_W'(negate_if(MON_MAG_W'(scaled_q[p][q][1]), negative_q[p][q][1]));
        end
      end
    end
  end

  // ===========================================================================
  // Shared multiplier
  // ===========================================================================

  typedef wsc_carry_save#(SUM_W, 3)::save_t sum_save_t;
  typedef wsc_carry_save#(PROD_W, 3)::save_t power_save_t;

  sum_save_t                      sums_q  [4];
  power_save_t                    power_q;
  logic        [PROD_W-1:0]       power_value_q;
  operand_t                       operand_a_d;
  operand_t                       operand_b_d;
  operand_t                       operand_a_q;
  operand_t                       operand_b_q;
  product_save_t                  product_q;
  logic signed [PROD_W-1:0]       product_value_q;
  logic        [         4:0]     product_index;
  logic                           subtract;
  operand_t    [           3:0]   rounded_q;
  operand_t                       product_rounded_q;

  function automatic operand_t widen(logic signed [COEF_W-1:0] value);
    return operand_t'(value);
  endfunction

  // A sum in carry-save form with the rounding bias taken in as a third row.
  // The shift leaves no more bits than an operand holds (SUM_W - 8 <= MUL_W),
  // so the cast drops only copies of the sign.
  function automatic operand_t round_sum(sum_save_t value, int unsigned shift);
    sum_save_t               biased;
    logic signed [SUM_W-1:0] total;
    biased = wsc_carry_save#(SUM_W, 3)::compress(value.sum, value.carry, SUM_W'(1) << (shift - 1));
    total  = wsc_adder#(SUM_W)::prefix_add(biased.sum, biased.carry);
    return MUL_W'(total >>> shift);
  endfunction

  // p0*p1 rounded to q, whole
  function automatic logic signed [PROD_W-1:0] round_product(logic signed [PROD_W-1:0] value);
    return wsc_adder#(PROD_W)::prefix_add(value, PROD_W'(16384)) >>> 15;
  endfunction

  // Sum of the halves of a product
  function automatic logic signed [PROD_W-1:0] add_halves(product_save_t halves);
    logic [3:0][PROD_W-1:0] rows;
    wsc_carry_save#(PROD_W, 4)::save_t partial;
    rows    = {halves.high.carry << BYTE_W, halves.high.sum << BYTE_W, halves.low.carry,
               halves.low.sum};
    partial = wsc_carry_save#(PROD_W, 4)::tree(rows, 4);
    return wsc_adder#(PROD_W)::prefix_add(partial.sum, partial.carry);
  endfunction

  function automatic product_save_t multiply(operand_t a, operand_t b);
    product_save_t halves;
    halves.low  = wsc_multiplier#(MUL_W, BYTE_W + 1, PROD_W)::partial(a, {1'b0, b[BYTE_W-1:0]});
    halves.high = wsc_multiplier#(MUL_W, HIGH_W, PROD_W)::partial(a, b[MUL_W-1:BYTE_W]);
    return halves;
  endfunction

  // Rounded sums and the rounded product of the row powers, each
  // registered in the clock after it is complete
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounded_q         <= '0;
      product_rounded_q <= '0;
    end else begin
      if (phase_q[STEP_ROUND_DET]) begin
        rounded_q[0] <= round_sum(sums_q[0], 8);
        rounded_q[1] <= round_sum(sums_q[1], 8);
      end
      if (phase_q[STEP_ROUND_POWERS]) begin
        rounded_q[2] <= round_sum(sums_q[2], 9);
        rounded_q[3] <= round_sum(sums_q[3], 9);
      end
      if (phase_q[STEP_ROUND_Q]) begin
        product_rounded_q <= MUL_W'(round_product(product_value_q));
      end
    end
  end

  // Products 0-7 form the determinant, 8-15 the row powers. A subtracted
  // product takes its first operand negated, so every sum only adds.
  assign product_index = 5'(step_q - 5'(STEP_FIRST_OPERAND));
  assign subtract      = (product_index inside {5'd1, 5'd2, 5'd6, 5'd7});

  always_comb begin
    operand_t first;
    first       = '0;
    operand_b_d = '0;
    if (busy_q) begin
      unique case (32'(step_q))
        STEP_DR_RE: begin
          first       = rounded_q[0];
          operand_b_d = rounded_q[0];
        end
        STEP_DR_IM: begin
          first       = rounded_q[1];
          operand_b_d = rounded_q[1];
        end
        STEP_POWERS: begin
          first       = rounded_q[2];
          operand_b_d = rounded_q[3];
        end
        STEP_FRACTION: begin
          first       = operand_t'({1'b0, fraction_i});
          operand_b_d = product_rounded_q;
        end
        default: begin
          unique case (product_index)
            5'd0: {first, operand_b_d} = {widen(norm_q[0][0].re), widen(norm_q[1][1].re)};
            5'd1: {first, operand_b_d} = {widen(norm_q[0][0].im), widen(norm_q[1][1].im)};
            5'd2: {first, operand_b_d} = {widen(norm_q[0][1].re), widen(norm_q[1][0].re)};
            5'd3: {first, operand_b_d} = {widen(norm_q[0][1].im), widen(norm_q[1][0].im)};
            5'd4: {first, operand_b_d} = {widen(norm_q[0][0].re), widen(norm_q[1][1].im)};
            5'd5: {first, operand_b_d} = {widen(norm_q[0][0].im), widen(norm_q[1][1].re)};
            5'd6: {first, operand_b_d} = {widen(norm_q[0][1].re), widen(norm_q[1][0].im)};
            5'd7: {first, operand_b_d} = {widen(norm_q[0][1].im), widen(norm_q[1][0].re)};
            5'd8: {first, operand_b_d} = {widen(norm_q[0][0].re), widen(norm_q[0][0].re)};
            5'd9: {first, operand_b_d} = {widen(norm_q[0][0].im), widen(norm_q[0][0].im)};
            5'd10: {first, operand_b_d} = {widen(norm_q[0][1].re), widen(norm_q[0][1].re)};
            5'd11: {first, operand_b_d} = {widen(norm_q[0][1].im), widen(norm_q[0][1].im)};
            5'd12: {first, operand_b_d} = {widen(norm_q[1][0].re), widen(norm_q[1][0].re)};
            5'd13: {first, operand_b_d} = {widen(norm_q[1][0].im), widen(norm_q[1][0].im)};
            5'd14: {first, operand_b_d} = {widen(norm_q[1][1].re), widen(norm_q[1][1].re)};
            5'd15: {first, operand_b_d} = {widen(norm_q[1][1].im), widen(norm_q[1][1].im)};
            default: {first, operand_b_d} = '0;
          endcase
        end
      endcase
    end
    // Normalized components lie within NORM_MAX, so the negation fits
    operand_a_d = subtract ? -first : first;
  end

  // Operand register, the product in carry-save halves in a stage of its
  // own, then its value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_a_q     <= '0;
      operand_b_q     <= '0;
      product_q       <= '0;
      product_value_q <= '0;
    end else begin
      operand_a_q     <= operand_a_d;
      operand_b_q     <= operand_b_d;
      product_q       <= multiply(operand_a_q, operand_b_q);
      product_value_q <= add_halves(product_q);
    end
  end

  // ===========================================================================
  // Sums
  // ===========================================================================

  // The sums and the power of the determinant are held in carry-save form,
  // so that a product is taken in without a carry chain. Each sum takes four
  // products in a row.
  logic [3:0] sum_group;

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      sum_group[g] = 1'b0;
      for (int k = 0; k < 4; k++) begin
        sum_group[g] = sum_group[g] | phase_q[STEP_FIRST_SUM+4*g+k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_q        <= '{default: '0};
      power_q       <= '0;
      power_value_q <= '0;
    end else if (start) begin
      sums_q  <= '{default: '0};
      power_q <= '0;
    end else if (busy_q) begin
      for (int g = 0; g < 4; g++) begin
        if (sum_group[g]) begin
          sums_q[g] <= wsc_carry_save#(SUM_W, 3)::compress(sums_q[g].sum, sums_q[g].carry,
                                                           SUM_W'(product_value_q));
        end
      end
      if (phase_q[STEP_DR_RE+PRODUCT_LATENCY] || phase_q[STEP_DR_IM+PRODUCT_LATENCY]) begin
        power_q <= wsc_carry_save#(PROD_W, 3)::compress(power_q.sum, power_q.carry,
                                                        product_value_q);
      end
      if (phase_q[STEP_POWER_VALUE]) begin
        power_value_q <= wsc_adder#(PROD_W)::prefix_add(power_q.sum, power_q.carry);
      end
    end
  end

  // ===========================================================================
  // Decision and low count
  // ===========================================================================

  // D <= q * FRACTION * 512 is taken as a compare of the upper and the
  // lower halves in the clock before the decision, and joined in it
  localparam int unsigned HALF_W = (PROD_W + 9) / 2;

  logic [PROD_W+9-1:0]   threshold;
  logic [PROD_W+9-1:0]   power_wide;
  logic                  high_less_q;
  logic                  high_equal_q;
  logic                  low_not_above_q;
  logic                  low;
  logic [           3:0] low_count_q;
  logic [           4:0] low_count_next;

  assign threshold  = {PROD_W'(product_value_q), 9'd0};
  assign power_wide = {9'd0, power_value_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_less_q     <= 1'b0;
      high_equal_q    <= 1'b0;
      low_not_above_q <= 1'b0;
    end else if (phase_q[STEP_LOW]) begin
      high_less_q     <= power_wide[PROD_W+8:HALF_W] < threshold[PROD_W+8:HALF_W];
      high_equal_q    <= power_wide[PROD_W+8:HALF_W] == threshold[PROD_W+8:HALF_W];
      low_not_above_q <= power_wide[HALF_W-1:0] <= threshold[HALF_W-1:0];
    end
  end

  assign low = high_less_q || (high_equal_q && low_not_above_q);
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
  `WSC_ASSERT(phase_step_a, phase_q == (busy_q ? (DECIDE_STEP + 1)'(1) << step_q : '0), clk_i,
              rst_ni)
  `WSC_ASSERT(step_range_a, busy_q |-> (step_q >= 1) && (32'(step_q) <= DECIDE_STEP), clk_i,
              rst_ni)
  `WSC_ASSERT(copy_same_epoch_a, start |-> bank_epoch_i == acc_epoch_i, clk_i, rst_ni)

  // Range of every value of steps 1 to 4
  logic                     norm_full;
  logic signed [ SUM_W-1:0] sum_value    [4];
  logic                     sums_outside;
  logic signed [PROD_W-1:0] q_value;

  always_comb begin
    norm_full = 1'b0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        norm_full = norm_full || (norm_q[p][q].re == {1'b1, {(COEF_W - 1) {1'b0}}})
                 || (norm_q[p][q].im == {1'b1, {(COEF_W - 1) {1'b0}}});
      end
    end
    sums_outside = 1'b0;
    for (int g = 0; g < 4; g++) begin
      sum_value[g] = sums_q[g].sum + sums_q[g].carry;
      sums_outside = sums_outside || (sum_value[g] > $signed(SUM_W'(SUM_MAX)))
                  || (sum_value[g] < -$signed(SUM_W'(SUM_MAX)));
    end
  end

  assign q_value = round_product(product_value_q);

  `WSC_ASSERT(norm_range_a, busy_q && (32'(step_q) > STEP_NORM) |-> !norm_full, clk_i, rst_ni)
  `WSC_ASSERT(sums_in_range_a, busy_q && (32'(step_q) > STEP_LAST_SUM) |-> !sums_outside, clk_i,
              rst_ni)
  `WSC_ASSERT(power_positive_a, busy_q && (32'(step_q) > STEP_LAST_SUM)
              |-> !sum_value[2][SUM_W-1] && !sum_value[3][SUM_W-1], clk_i, rst_ni)
  `WSC_ASSERT(powers_in_range_a, busy_q && (32'(step_q) == STEP_POWERS)
              |-> !rounded_q[2][MUL_W-1] && !rounded_q[3][MUL_W-1], clk_i, rst_ni)
  `WSC_ASSERT(q_in_range_a, busy_q && (32'(step_q) == STEP_ROUND_Q)
              |-> (q_value >= 0) && (q_value < $signed(PROD_W'(2 ** (MUL_W - 1)))), clk_i,
              rst_ni)
  `WSC_ASSERT(fraction_product_positive_a,
              busy_q && (32'(step_q) == STEP_LOW) |-> !product_value_q[PROD_W-1], clk_i, rst_ni)

  `WSC_ASSERT_STATIC(sum_width_check, T * (2 ** (COEF_W - 1)) <= 2 ** (COPY_W - 1))
  `WSC_ASSERT_STATIC(operand_width_check, (SUM_MAX + 256 < 2 ** (SUM_W - 1))
                     && (SUM_W - 8 <= MUL_W) && (DR_MAX < 2 ** (MUL_W - 1))
                     && (2 * MUL_W <= PROD_W))
  `WSC_ASSERT_STATIC(schedule_check, (STEP_FIRST_SUM == STEP_FIRST_OPERAND + PRODUCT_LATENCY)
                     && (STEP_LAST_SUM == STEP_FIRST_SUM + 15)
                     && (STEP_ROUND_DET >= STEP_FIRST_SUM + 8) && (STEP_DR_RE > STEP_ROUND_DET)
                     && (STEP_ROUND_POWERS == STEP_LAST_SUM + 1)
                     && (STEP_POWERS == STEP_ROUND_POWERS + 1)
                     && (STEP_POWER_VALUE == STEP_DR_IM + PRODUCT_LATENCY + 1)
                     && (STEP_ROUND_Q == STEP_POWERS + PRODUCT_LATENCY)
                     && (STEP_FRACTION == STEP_ROUND_Q + 1)
                     && (STEP_LOW == STEP_FRACTION + PRODUCT_LATENCY)
                     && (DECIDE_STEP == STEP_LOW + 1) && (DECIDE_STEP < 2 ** STEP_W))

  `WSC_COVER(decision_low_c, decide && low, clk_i, rst_ni)
  `WSC_COVER(declared_c, singular_o, clk_i, rst_ni)
  `WSC_COVER(aborted_by_epoch_c, abort && enable_i, clk_i, rst_ni)

endmodule

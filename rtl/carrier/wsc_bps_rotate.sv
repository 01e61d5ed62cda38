// =============================================================================
// wsc_bps_rotate.sv: test-phase rotations of one symbol
// =============================================================================

`include "wsc_assert.svh"

module wsc_bps_rotate
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_carrier_tables_pkg::*;
(
    input  logic                    clk_i,
    input  xsym_t                   x_i,
    // Two clocks after x_i, rounded but not saturated, which the tables
    // that read it do not need
    output logic signed [BPS_Q_W:0] y_re_o[BPS_PHASES],
    output logic signed [BPS_Q_W:0] y_im_o[BPS_PHASES]
);

  localparam int unsigned FLOOR_W = X_W - BPS_Q_SHIFT;
  localparam int unsigned PRODUCT_W = BPS_Q_W + BPS_PHASOR_FRAC;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned Y_ROUNDED_W = SUM_W - BPS_PHASOR_FRAC;
  localparam int unsigned MAX_ROWS = BPS_TEST_W + 2;
  localparam logic signed [BPS_Q_W-1:0] Q_MAX = BPS_Q_W'((1 << (BPS_Q_W - 1)) - 1);
  localparam int COS_OFFSET = 1 << (BPS_PHASOR_FRAC - 1);
  localparam int SIN_OFFSET = -1;

  typedef wsc_carry_save#(SUM_W, MAX_ROWS)::save_t save_t;
  typedef wsc_carry_save#(SUM_W, MAX_ROWS)::rows_t rows_t;

  // Phasor part in non-adjacent form, as masks of its +1 and -1 digits
  typedef struct packed {
    logic [BPS_TEST_W:0] plus;
    logic [BPS_TEST_W:0] minus;
  } digits_t;

  // Xq part as floor(X/8) and a rounding bit, both clamped, in one copy for
  // the cosine and one for the sine products
  (* keep *) logic signed [BPS_Q_W-1:0] floor_re[2], floor_im[2];
  (* keep *) logic round_re[2], round_im[2];

  // Xq part times test phasor part, per phase magnitude
  save_t re_cos_d[BPS_MAGNITUDES], re_cos_q[BPS_MAGNITUDES];
  save_t im_cos_d[BPS_MAGNITUDES], im_cos_q[BPS_MAGNITUDES];
  save_t re_sin_d[BPS_MAGNITUDES], re_sin_q[BPS_MAGNITUDES];
  save_t im_sin_d[BPS_MAGNITUDES], im_sin_q[BPS_MAGNITUDES];
  logic signed [Y_ROUNDED_W-1:0] y_re_d[BPS_PHASES], y_re_q[BPS_PHASES];
  logic signed [Y_ROUNDED_W-1:0] y_im_d[BPS_PHASES], y_im_q[BPS_PHASES];

  function automatic digits_t to_digits(int value);
    digits_t digits;
    int rest;
    digits = '0;
    rest   = value;
    for (int k = 0; k <= BPS_TEST_W; k++) begin
      if (rest % 4 == 1) begin
        digits.plus[k] = 1'b1;
        rest = rest - 1;
      end else if (rest % 4 == 3) begin
        digits.minus[k] = 1'b1;
        rest = rest + 1;
      end
      rest = rest / 2;
    end
    return digits;
  endfunction

  // Xq times a phasor part plus an offset: one shifted row of the clamped
  // floor(X/8) per digit of the part, the part itself for the rounding bit,
  // and a constant row. A negative digit adds the complement of its row, and
  // the constant row makes up for the missing ones. Every product of a part
  // other than zero takes at least three rows, so its carry has a zero in
  // bit 0.
  function automatic save_t product(logic signed [BPS_Q_W-1:0] value, logic increment,
                                    logic signed [BPS_TEST_W-1:0] part, int offset);
    digits_t digits;
    rows_t rows;
    int count;
    digits = to_digits(int'(part));
    rows   = '0;
    count  = 0;
    for (int k = 0; k <= BPS_TEST_W; k++) begin
      if (digits.plus[k]) begin
        rows[count] = SUM_W'(value) << k;
        count = count + 1;
      end else if (digits.minus[k]) begin
        rows[count] = ~(SUM_W'(value) << k);
        count = count + 1;
      end
    end
    if (part != 0) begin
      rows[count] = increment ? SUM_W'(part) : '0;
      count = count + 1;
    end
    rows[count] = SUM_W'(offset + $countones(digits.minus));
    count = count + 1;
    return wsc_carry_save#(SUM_W, MAX_ROWS)::tree(rows, count);
  endfunction

  // First plus or minus second product, rounded. The cosine products carry
  // the rounding bias and the sine products an offset of -1, so the one in
  // the free bit 0 of the first carry completes both the sum and the
  // difference, whose negation is the complement of both words plus two.
  function automatic logic signed [Y_ROUNDED_W-1:0] combine(save_t first, save_t second,
                                                            logic subtract);
    rows_t rows;
    save_t reduced;
    logic signed [SUM_W-1:0] biased;
    rows    = '0;
    rows[0] = first.sum;
    rows[1] = {first.carry[SUM_W-1:1], 1'b1};
    rows[2] = subtract ? ~second.sum : second.sum;
    rows[3] = subtract ? ~second.carry : second.carry;
    reduced = wsc_carry_save#(SUM_W, MAX_ROWS)::tree(rows, 4);
    biased  = wsc_adder#(SUM_W)::prefix_add(reduced.sum, reduced.carry);
    return Y_ROUNDED_W'(biased >>> BPS_PHASOR_FRAC);
  endfunction

  function automatic int phasor_sum_max();
    int sum_max = 0;
    for (int m = 0; m < BPS_MAGNITUDES; m++) begin
      if (int'(BPS_COS[m]) + int'(BPS_SIN[m]) > sum_max) begin
        sum_max = int'(BPS_COS[m]) + int'(BPS_SIN[m]);
      end
    end
    return sum_max;
  endfunction

  function automatic logic parts_positive();
    for (int m = 0; m < BPS_MAGNITUDES; m++) begin
      if (BPS_COS[m] < 0 || BPS_SIN[m] < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int digits_max();
    int most = 0;
    for (int m = 0; m < BPS_MAGNITUDES; m++) begin
      if ($countones(to_digits(int'(BPS_COS[m]))) > most) begin
        most = $countones(to_digits(int'(BPS_COS[m])));
      end
      if ($countones(to_digits(int'(BPS_SIN[m]))) > most) begin
        most = $countones(to_digits(int'(BPS_SIN[m])));
      end
    end
    return most;
  endfunction

  // ===========================================================================
  // Reduction and constant products
  // ===========================================================================

  // Xq = sat(floor(X/8) + r) with the rounding bit r. Both parts are clamped
  // by compares of floor(X/8) alone, so no carry chain sits ahead of the
  // products, which stay in carry-save form.
  function automatic logic signed [BPS_Q_W-1:0] clamp_floor(logic signed [X_W-1:0] value);
    logic signed [FLOOR_W-1:0] whole;
    logic increment;
    whole     = value[X_W-1:BPS_Q_SHIFT];
    increment = value[BPS_Q_SHIFT-1];
    if (whole > FLOOR_W'(Q_MAX) || (whole == FLOOR_W'(Q_MAX) && increment)) return Q_MAX;
    if (whole < -FLOOR_W'(Q_MAX) - 1 || (whole == -FLOOR_W'(Q_MAX) - 1 && !increment)) begin
      return -Q_MAX;
    end
    return BPS_Q_W'(whole);
  endfunction

  function automatic logic clamp_round(logic signed [X_W-1:0] value);
    logic signed [FLOOR_W-1:0] whole;
    logic increment;
    whole     = value[X_W-1:BPS_Q_SHIFT];
    increment = value[BPS_Q_SHIFT-1];
    return increment && whole >= -FLOOR_W'(Q_MAX) - 1 && whole < FLOOR_W'(Q_MAX);
  endfunction

  // Each clamped part drives a row bit of every product, so it is built
  // twice and each copy is kept, which halves the fanout ahead of the rows
  for (genvar c = 0; c < 2; c++) begin : g_copy
    assign floor_re[c] = clamp_floor(x_i.re);
    assign floor_im[c] = clamp_floor(x_i.im);
    assign round_re[c] = clamp_round(x_i.re);
    assign round_im[c] = clamp_round(x_i.im);
  end

  always_comb begin
    for (int m = 0; m < BPS_MAGNITUDES; m++) begin
      re_cos_d[m] = product(floor_re[0], round_re[0], BPS_COS[m], COS_OFFSET);
      im_cos_d[m] = product(floor_im[0], round_im[0], BPS_COS[m], COS_OFFSET);
      re_sin_d[m] = product(floor_re[1], round_re[1], BPS_SIN[m], SIN_OFFSET);
      im_sin_d[m] = product(floor_im[1], round_im[1], BPS_SIN[m], SIN_OFFSET);
    end
  end

  always_ff @(posedge clk_i) begin
    re_cos_q <= re_cos_d;
    im_cos_q <= im_cos_d;
    re_sin_q <= re_sin_d;
    im_sin_q <= im_sin_d;
  end

  // ===========================================================================
  // Rotated symbols
  // ===========================================================================

  // Phases +phi and -phi share the four products of their magnitude. The
  // rotated symbols are registered, so that the distance tables read from a
  // register in a stage of their own.
  always_comb begin
    for (int i = 0; i < BPS_PHASES; i++) begin
      if (i >= BPS_CENTRE) begin
        y_re_d[i] = combine(re_cos_q[i-BPS_CENTRE], im_sin_q[i-BPS_CENTRE], 1'b0);
        y_im_d[i] = combine(im_cos_q[i-BPS_CENTRE], re_sin_q[i-BPS_CENTRE], 1'b1);
      end else begin
        y_re_d[i] = combine(re_cos_q[BPS_CENTRE-i], im_sin_q[BPS_CENTRE-i], 1'b1);
        y_im_d[i] = combine(im_cos_q[BPS_CENTRE-i], re_sin_q[BPS_CENTRE-i], 1'b0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    y_re_q <= y_re_d;
    y_im_q <= y_im_d;
  end

  assign y_re_o = y_re_q;
  assign y_im_o = y_im_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(s_magnitudes, BPS_MAGNITUDES == BPS_CENTRE + 1)
  `WSC_ASSERT_STATIC(s_parts_positive, parts_positive())
  `WSC_ASSERT_STATIC(s_rows, digits_max() + 2 <= MAX_ROWS)
  `WSC_ASSERT_STATIC(s_rounded_width, Y_ROUNDED_W == BPS_Q_W + 1 && BPS_TABLE_W == BPS_Q_W - 1)
  `WSC_ASSERT_STATIC(s_phases, BPS_PHASES == 2 * BPS_CENTRE)
  `WSC_ASSERT_STATIC(s_product_width, (1 << BPS_PHASOR_FRAC) * int'(Q_MAX) < (1 << (PRODUCT_W - 1)))
  `WSC_ASSERT_STATIC(s_sum_width,
                     phasor_sum_max() * int'(Q_MAX) + (1 << BPS_PHASOR_FRAC) < (1 << (SUM_W - 1)))

endmodule

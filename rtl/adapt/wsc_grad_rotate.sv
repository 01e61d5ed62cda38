// =============================================================================
// wsc_grad_rotate.sv: tap-serial rotation of the accumulators
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_rotate
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_adapt_pkg::*;
  import wsc_sine_tables_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT,
    parameter int unsigned TAP_W = $clog2(T)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    input  logic                                       start_i,
    input  logic                                       abort_i,
    input  logic [ROT_ANGLE_W-1:0]                     angle_i,
    input  acc_t [    NUM_POL-1:0][NUM_POL-1:0][T-1:0] acc_i,
    output logic                                       busy_o,
    output logic                                       write_o,
    output logic [      TAP_W-1:0]                     write_tap_o,
    output acc_t [    NUM_POL-1:0][NUM_POL-1:0]        write_acc_o
);

  typedef acc_t [NUM_POL-1:0][NUM_POL-1:0] column_t;

  // The cosine and sine are recoded with the signs of the quadrant in the
  // clock that reads the table, and each product is kept in carry-save
  // form, at the width of the rounding, until the clock after
  // Every sum is taken one bit wider than the difference of two products,
  // so that the rounding offset never carries out of it
  localparam int unsigned PRODUCT_ROWS = booth_rows(ROT_PHASOR_W);
  localparam int unsigned SUM_ROWS = PRODUCT_ROWS + 1;
  localparam int unsigned WORK_W = ROT_SUM_W + 1;

  typedef wsc_booth#(ROT_PHASOR_W, ACC_W, WORK_W)::digits_t digits_t;
  typedef wsc_carry_save#(WORK_W, SUM_ROWS)::save_t save_t;
  typedef logic [WORK_W-1:0] sum_word_t;

  localparam sum_word_t EXTENSIONS = wsc_booth#(ROT_PHASOR_W, ACC_W, WORK_W)::offset(1);

  // One copy of each digit per product
  typedef struct packed {
    digits_t re_cos;
    digits_t im_sin;
    digits_t re_sin;
    digits_t im_cos;
  } phasor_digits_t;

  typedef struct packed {
    save_t re_cos;
    save_t im_sin;
    save_t re_sin;
    save_t im_cos;
  } part_set_t;

  localparam int unsigned INDEX_W = ROT_ANGLE_W - 2;
  localparam int unsigned UPPER_W = ROTATION_SINE_W / 2;

  logic [1:0] quadrant_q;
  // One copy of the table index for each table and each half of its word
  (* keep *) logic [1:0][1:0][INDEX_W-1:0] index_q;
  logic signed [ROT_PHASOR_W-1:0] falling, rising;
  digits_t cos_digits, sin_digits;
  // One copy of the phasor per multiplier
  (* keep *) phasor_digits_t [NUM_POL-1:0][NUM_POL-1:0] phasor_q;

  logic select_run_q;
  logic [TAP_W-1:0] select_tap_q;
  logic operand_valid_q;
  logic [TAP_W-1:0] operand_tap_q;
  column_t operand_d, operand_q;
  logic part_valid_q;
  logic [TAP_W-1:0] part_tap_q;
  part_set_t [NUM_POL-1:0][NUM_POL-1:0] part_q;
  logic prod_valid_q;
  logic [TAP_W-1:0] prod_tap_q;
  rot_prod_t [NUM_POL-1:0][NUM_POL-1:0] prod_q;
  logic round_valid_q;
  logic [TAP_W-1:0] round_tap_q;
  rot_rnd_t [NUM_POL-1:0][NUM_POL-1:0] round_d, round_q;
  logic stop;

  // ===========================================================================
  // Phasor of the angle held in the clock of the operation
  // ===========================================================================

  // The angle is held in the clock of the operation, and the table is read
  // in the next one, while the first tap is selected. The table is read in
  // its first quadrant only, which gives both magnitudes.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      quadrant_q <= angle_i[ROT_ANGLE_W-1-:2];
      index_q    <= {4{angle_i[INDEX_W-1:0]}};
    end
  end

  assign falling = $signed({1'b0,
      ROTATION_FALLING[index_q[0][1]][ROTATION_SINE_W-1-:UPPER_W],
      ROTATION_FALLING[index_q[0][0]][ROTATION_SINE_W-UPPER_W-1:0]});
  assign rising = $signed({1'b0,
      ROTATION_RISING[index_q[1][1]][ROTATION_SINE_W-1-:UPPER_W],
      ROTATION_RISING[index_q[1][0]][ROTATION_SINE_W-UPPER_W-1:0]});

  // Quadrant fold: (c, s) = (f, r), (-r, f), (-f, -r), (r, -f)
  always_comb begin
    cos_digits = wsc_booth#(ROT_PHASOR_W, ACC_W, WORK_W)::recode(
        quadrant_q[0] ? rising : falling);
    sin_digits = wsc_booth#(ROT_PHASOR_W, ACC_W, WORK_W)::recode(
        quadrant_q[0] ? falling : rising);
    if (quadrant_q[0] ^ quadrant_q[1]) begin
      cos_digits = wsc_booth#(ROT_PHASOR_W, ACC_W, WORK_W)::negate(cos_digits);
    end
    if (quadrant_q[1]) begin
      sin_digits = wsc_booth#(ROT_PHASOR_W, ACC_W, WORK_W)::negate(sin_digits);
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_run_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          phasor_q[p][q].re_cos <= cos_digits;
          phasor_q[p][q].im_sin <= sin_digits;
          phasor_q[p][q].re_sin <= sin_digits;
          phasor_q[p][q].im_cos <= cos_digits;
        end
      end
    end
  end

  // ===========================================================================
  // Tap sequence: select, multiply, join, round, write
  // ===========================================================================

  assign stop = clear_i || abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_run_q    <= 1'b0;
      select_tap_q    <= '0;
      operand_valid_q <= 1'b0;
      operand_tap_q   <= '0;
      part_valid_q    <= 1'b0;
      part_tap_q      <= '0;
      prod_valid_q    <= 1'b0;
      prod_tap_q      <= '0;
      round_valid_q   <= 1'b0;
      round_tap_q     <= '0;
    end else if (stop) begin
      select_run_q    <= 1'b0;
      select_tap_q    <= '0;
      operand_valid_q <= 1'b0;
      part_valid_q    <= 1'b0;
      prod_valid_q    <= 1'b0;
      round_valid_q   <= 1'b0;
    end else begin
      if (start_i) begin
        select_run_q <= 1'b1;
        select_tap_q <= '0;
      end else if (select_run_q) begin
        select_run_q <= (select_tap_q != TAP_W'(T - 1));
        select_tap_q <= select_tap_q + 1'b1;
      end
      operand_valid_q <= select_run_q;
      operand_tap_q   <= select_tap_q;
      part_valid_q    <= operand_valid_q;
      part_tap_q      <= operand_tap_q;
      prod_valid_q    <= part_valid_q;
      prod_tap_q      <= part_tap_q;
      round_valid_q   <= prod_valid_q;
      round_tap_q     <= prod_tap_q;
    end
  end

  // Taps past T - 1 are never selected, so they read as zero
  always_comb begin
    operand_d = '0;
    for (int t = 0; t < T; t++) begin
      if (select_tap_q == TAP_W'(t)) begin
        for (int p = 0; p < NUM_POL; p++) begin
          for (int q = 0; q < NUM_POL; q++) begin
            operand_d[p][q] = acc_i[p][q][t];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_run_q) begin
      operand_q <= operand_d;
    end
  end

  // Products in carry-save form
  function automatic save_t product_of(digits_t digits, logic signed [ACC_W-1:0] value);
    return wsc_carry_save#(WORK_W, SUM_ROWS)::tree(
        {EXTENSIONS, wsc_booth#(ROT_PHASOR_W, ACC_W, WORK_W)::rows(digits, value)}, SUM_ROWS);
  endfunction

  always_ff @(posedge clk_i) begin
    if (operand_valid_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          part_q[p][q].re_cos <= product_of(phasor_q[p][q].re_cos, operand_q[p][q].re);
          part_q[p][q].im_sin <= product_of(phasor_q[p][q].im_sin, operand_q[p][q].im);
          part_q[p][q].re_sin <= product_of(phasor_q[p][q].re_sin, operand_q[p][q].re);
          part_q[p][q].im_cos <= product_of(phasor_q[p][q].im_cos, operand_q[p][q].im);
        end
      end
    end
  end

  // Carry chains of the products
  function automatic logic signed [ROT_PROD_W-1:0] joined(save_t part);
    return ROT_PROD_W'(wsc_adder#(WORK_W)::prefix_add(part.sum, part.carry));
  endfunction

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          prod_q[p][q].re_cos <= joined(part_q[p][q].re_cos);
          prod_q[p][q].im_sin <= joined(part_q[p][q].im_sin);
          prod_q[p][q].re_sin <= joined(part_q[p][q].re_sin);
          prod_q[p][q].im_cos <= joined(part_q[p][q].im_cos);
        end
      end
    end
  end

  // Row 0 turns by (rc, rs) and row 1 by (rc, -rs); a - b is a + ~b + 1,
  // and the one joins the rounding offset
  localparam sum_word_t HALF = sum_word_t'(1) << (ROT_FRAC - 1);

  function automatic logic signed [ROT_RND_W-1:0] round_rotation(
      logic signed [ROT_PROD_W-1:0] first, logic signed [ROT_PROD_W-1:0] second, logic subtract);
    save_t rows;
    sum_word_t sum;
    if (subtract) begin
      rows = wsc_carry_save#(WORK_W, SUM_ROWS)::compress(
          WORK_W'(first), ~WORK_W'(second), HALF + 1'b1);
    end else begin
      rows = wsc_carry_save#(WORK_W, SUM_ROWS)::compress(
          WORK_W'(first), WORK_W'(second), HALF);
    end
    sum = wsc_adder#(WORK_W)::prefix_add(rows.sum, rows.carry);
    return ROT_RND_W'($signed(sum) >>> ROT_FRAC);
  endfunction

  always_comb begin
    for (int q = 0; q < NUM_POL; q++) begin
      round_d[0][q].re = round_rotation(prod_q[0][q].re_cos, prod_q[0][q].im_sin, 1'b1);
      round_d[0][q].im = round_rotation(prod_q[0][q].re_sin, prod_q[0][q].im_cos, 1'b0);
      round_d[1][q].re = round_rotation(prod_q[1][q].re_cos, prod_q[1][q].im_sin, 1'b0);
      round_d[1][q].im = round_rotation(prod_q[1][q].im_cos, prod_q[1][q].re_sin, 1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      round_q <= round_d;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        write_acc_o[p][q].re = sat_rotation(round_q[p][q].re);
        write_acc_o[p][q].im = sat_rotation(round_q[p][q].im);
      end
    end
  end

  assign write_o = round_valid_q && !stop;
  assign write_tap_o = round_tap_q;
  assign busy_o = select_run_q || operand_valid_q || part_valid_q || prod_valid_q || round_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_table_width, ROTATION_SINE_W + 1 == ROT_PHASOR_W)
  `WSC_ASSERT_STATIC(g_round_fits, ROT_SUM_W > ROT_PROD_W)
  `WSC_ASSERT_STATIC(g_table_depth, SINE_QUARTER_W + 2 == ROT_ANGLE_W)

  `WSC_ASSERT(a_start_when_idle, start_i |-> !busy_o, clk_i, rst_ni)
  `WSC_ASSERT(a_tap_in_range, select_run_q |-> (int'(select_tap_q) < T), clk_i, rst_ni)

  for (genvar p = 0; p < NUM_POL; p++) begin : g_row_check
    for (genvar q = 0; q < NUM_POL; q++) begin : g_col_check
      `WSC_ASSERT(
          a_rotation_no_wrap,
          write_o |-> (write_acc_o[p][q].re != ACC_WRAP && write_acc_o[p][q].im != ACC_WRAP), clk_i,
          rst_ni)
    end
  end

endmodule

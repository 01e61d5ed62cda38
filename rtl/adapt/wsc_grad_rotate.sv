// =============================================================================
// wsc_grad_rotate.sv: tap-serial rotation of the accumulators
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_rotate
  import wsc_pkg::*;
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

  // Each accumulator component is split into a signed high part and an
  // unsigned low part, and each part is multiplied by the magnitude of the
  // cosine or sine; the signs of the quadrant are applied when the partial
  // products are joined
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;
  localparam int unsigned HIGH_PROD_W = HIGH_W + ROT_PHASOR_W;
  localparam int unsigned LOW_PROD_W = LOW_W + 1 + ROT_PHASOR_W;

  typedef struct packed {
    logic signed [HIGH_PROD_W-1:0] high;
    logic signed [LOW_PROD_W-1:0]  low;
  } part_t;

  typedef struct packed {
    part_t re_cos;
    part_t im_sin;
    part_t re_sin;
    part_t im_cos;
  } part_set_t;

  logic [ROT_ANGLE_W-1:0] angle_q;
  logic [1:0] quadrant;
  logic signed [ROT_PHASOR_W-1:0] falling, rising;
  // One copy of the magnitudes per row and column, each feeding its own
  // eight multipliers
  (* keep *) rot_phasor_t [NUM_POL-1:0][NUM_POL-1:0] magnitude_q;
  logic cos_negative_q;
  logic sin_negative_q;
  logic [1:0] part_negative_q;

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
      angle_q <= angle_i;
    end
  end

  assign falling = $signed({1'b0, ROTATION_FALLING[angle_q[ROT_ANGLE_W-3:0]]});
  assign rising  = $signed({1'b0, ROTATION_RISING[angle_q[ROT_ANGLE_W-3:0]]});

  assign quadrant = angle_q[ROT_ANGLE_W-1-:2];

  // Quadrant fold: (c, s) = (f, r), (-r, f), (-f, -r), (r, -f)
  always_ff @(posedge clk_i) begin
    if (select_run_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          magnitude_q[p][q].cos <= quadrant[0] ? rising : falling;
          magnitude_q[p][q].sin <= quadrant[0] ? falling : rising;
        end
      end
      cos_negative_q <= quadrant[0] ^ quadrant[1];
      sin_negative_q <= quadrant[1];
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

  // Partial products
  function automatic part_t part_of(logic signed [ACC_W-1:0] value,
                                    logic signed [ROT_PHASOR_W-1:0] magnitude);
    part_t part;
    part.high = $signed(value[ACC_W-1-:HIGH_W]) * magnitude;
    part.low  = $signed({1'b0, value[LOW_W-1:0]}) * magnitude;
    return part;
  endfunction

  always_ff @(posedge clk_i) begin
    if (operand_valid_q) begin
      part_negative_q <= {sin_negative_q, cos_negative_q};
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          part_q[p][q].re_cos <= part_of(operand_q[p][q].re, magnitude_q[p][q].cos);
          part_q[p][q].im_sin <= part_of(operand_q[p][q].im, magnitude_q[p][q].sin);
          part_q[p][q].re_sin <= part_of(operand_q[p][q].re, magnitude_q[p][q].sin);
          part_q[p][q].im_cos <= part_of(operand_q[p][q].im, magnitude_q[p][q].cos);
        end
      end
    end
  end

  // Products with the signs of the quadrant
  function automatic logic signed [ROT_PROD_W-1:0] joined(part_t part, logic negative);
    logic signed [ROT_PROD_W-1:0] high;
    logic signed [ROT_PROD_W-1:0] low;
    high = ROT_PROD_W'(part.high) <<< LOW_W;
    low  = ROT_PROD_W'(part.low);
    return negative ? -high - low : high + low;
  endfunction

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          prod_q[p][q].re_cos <= joined(part_q[p][q].re_cos, part_negative_q[0]);
          prod_q[p][q].im_sin <= joined(part_q[p][q].im_sin, part_negative_q[1]);
          prod_q[p][q].re_sin <= joined(part_q[p][q].re_sin, part_negative_q[1]);
          prod_q[p][q].im_cos <= joined(part_q[p][q].im_cos, part_negative_q[0]);
        end
      end
    end
  end

  // Row 0 turns by (rc, rs) and row 1 by (rc, -rs)
  function automatic logic signed [ROT_RND_W-1:0] round_rotation(logic signed [ROT_SUM_W-1:0] sum);
    return ROT_RND_W'((ROT_SUM_W + 1)'(sum) + (ROT_SUM_W + 1)'(1 << (ROT_FRAC - 1)) >>> ROT_FRAC);
  endfunction

  always_comb begin
    for (int q = 0; q < NUM_POL; q++) begin
      round_d[0][q].re =
          round_rotation(ROT_SUM_W'(prod_q[0][q].re_cos) - ROT_SUM_W'(prod_q[0][q].im_sin));
      round_d[0][q].im =
          round_rotation(ROT_SUM_W'(prod_q[0][q].re_sin) + ROT_SUM_W'(prod_q[0][q].im_cos));
      round_d[1][q].re =
          round_rotation(ROT_SUM_W'(prod_q[1][q].re_cos) + ROT_SUM_W'(prod_q[1][q].im_sin));
      round_d[1][q].im =
          round_rotation(ROT_SUM_W'(prod_q[1][q].im_cos) - ROT_SUM_W'(prod_q[1][q].re_sin));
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

// =============================================================================
// wsc_grad_leak.sv: out-of-band leakage source of the gradient engine
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_leak
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
  import wsc_arith_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    acc_i,
    output acc_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]    drain_o
);

  // ===========================================================================
  // Weights
  // ===========================================================================

  // Tap t weighs C(T-1, t) with the sign of (-1)^(t-c), so the projection is
  // the (T-1)-th difference of the taps: zero at DC and at every low-order
  // slope, and nearly all of its energy outside the signal band
  localparam int unsigned CENTRE = (T - 1) / 2;

  function automatic int unsigned binomial(int unsigned n, int unsigned k);
    int unsigned value;
    value = 1;
    for (int unsigned j = 0; j < k; j++) begin
      value = value * (n - j) / (j + 1);
    end
    return value;
  endfunction

  localparam int unsigned WEIGHT_PEAK = binomial(T - 1, CENTRE);
  localparam int unsigned WEIGHT_W = $clog2(WEIGHT_PEAK + 1);
  localparam int unsigned PROJ_W = ACC_W + T - 1;
  localparam int unsigned NORM_SHIFT = (T - 1) + $clog2(WEIGHT_PEAK);
  localparam int unsigned LEVEL_W = PROJ_W - NORM_SHIFT;

  function automatic logic weight_negative(int unsigned t);
    return ((t > CENTRE ? t - CENTRE : CENTRE - t) % 2) == 1;
  endfunction

  function automatic int unsigned projection_rows();
    int unsigned rows;
    rows = 1;
    for (int unsigned t = 0; t < T; t++) begin
      rows = rows + $countones(binomial(T - 1, t));
    end
    return rows;
  endfunction

  localparam int unsigned PROJ_ROWS = projection_rows();
  localparam int unsigned DRAIN_ROWS = WEIGHT_W + 1;

  // Both sums take the one width of the projection, because the formal
  // reader fails on two specializations of a class function in a module;
  // the drain keeps its low ACC_W bits, which a sum modulo 2^ACC_W leaves
  // exact
  typedef wsc_carry_save#(PROJ_W, PROJ_ROWS)::save_t proj_save_t;
  typedef wsc_carry_save#(PROJ_W, PROJ_ROWS)::rows_t proj_rows_t;

  typedef struct packed {
    logic [ACC_W-1:0] sum;
    logic [ACC_W-1:0] carry;
  } drain_save_t;

  typedef struct packed {
    proj_save_t re;
    proj_save_t im;
  } proj_pair_t;

  typedef struct packed {
    logic signed [PROJ_W-1:0] re;
    logic signed [PROJ_W-1:0] im;
  } proj_t;

  typedef struct packed {
    drain_save_t re;
    drain_save_t im;
  } drain_pair_t;

  // Taps t and T-1-t share a weight, so the drain is formed for the taps up
  // to the centre and mirrored
  localparam int unsigned HALF = CENTRE + 1;

  proj_pair_t [NUM_POL-1:0][NUM_POL-1:0] save_d, save_q;
  proj_t [NUM_POL-1:0][NUM_POL-1:0] proj_d, proj_q;
  drain_pair_t [NUM_POL-1:0][NUM_POL-1:0][HALF-1:0] part_d, part_q;
  acc_t [NUM_POL-1:0][NUM_POL-1:0][HALF-1:0] drain_d, drain_q;

  // ===========================================================================
  // Projection in carry-save form
  // ===========================================================================

  // One shifted row of the tap per set bit of its weight; a negative weight
  // adds the complement of each row, and the last row makes up the ones
  function automatic proj_save_t project(acc_t [T-1:0] taps, logic imaginary);
    proj_rows_t rows;
    int unsigned count;
    int unsigned ones;
    logic signed [PROJ_W-1:0] value;
    rows  = '0;
    count = 0;
    ones  = 0;
    for (int unsigned t = 0; t < T; t++) begin
      value = imaginary ? PROJ_W'(taps[t].im) : PROJ_W'(taps[t].re);
      for (int unsigned k = 0; k < WEIGHT_W; k++) begin
        if ((binomial(T - 1, t) & (1 << k)) != 0) begin
          rows[count] = weight_negative(t) ? ~(value <<< k) : (value <<< k);
          count = count + 1;
          ones = ones + (weight_negative(t) ? 1 : 0);
        end
      end
    end
    rows[count] = PROJ_W'(ones);
    return wsc_carry_save#(PROJ_W, PROJ_ROWS)::tree(rows, count + 1);
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        save_d[p][q].re = project(acc_i[p][q], 1'b0);
        save_d[p][q].im = project(acc_i[p][q], 1'b1);
      end
    end
  end

  // ===========================================================================
  // Projection
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        proj_d[p][q].re = wsc_adder#(PROJ_W)::prefix_add(save_q[p][q].re.sum,
                                                         save_q[p][q].re.carry);
        proj_d[p][q].im = wsc_adder#(PROJ_W)::prefix_add(save_q[p][q].im.sum,
                                                         save_q[p][q].im.carry);
      end
    end
  end

  // ===========================================================================
  // Drain: the weight of each tap times the normalized projection
  // ===========================================================================

  function automatic drain_save_t drain_of(logic signed [LEVEL_W-1:0] level, int unsigned t);
    proj_rows_t rows;
    int unsigned count;
    logic signed [PROJ_W-1:0] value;
    proj_save_t partial;
    rows  = '0;
    count = 0;
    value = PROJ_W'(level);
    for (int unsigned k = 0; k < WEIGHT_W; k++) begin
      if ((binomial(T - 1, t) & (1 << k)) != 0) begin
        rows[count] = weight_negative(t) ? ~(value <<< k) : (value <<< k);
        count = count + 1;
      end
    end
    rows[count] = weight_negative(t) ? PROJ_W'(count) : '0;
    partial = wsc_carry_save#(PROJ_W, PROJ_ROWS)::tree(rows, count + 1);
    return '{sum: partial.sum[ACC_W-1:0], carry: partial.carry[ACC_W-1:0]};
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < HALF; t++) begin
          part_d[p][q][t].re = drain_of(LEVEL_W'(proj_q[p][q].re >>> NORM_SHIFT), t);
          part_d[p][q][t].im = drain_of(LEVEL_W'(proj_q[p][q].im >>> NORM_SHIFT), t);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < HALF; t++) begin
          drain_d[p][q][t].re = ACC_W'(wsc_adder#(PROJ_W)::prefix_add(
              PROJ_W'(part_q[p][q][t].re.sum), PROJ_W'(part_q[p][q][t].re.carry)));
          drain_d[p][q][t].im = ACC_W'(wsc_adder#(PROJ_W)::prefix_add(
              PROJ_W'(part_q[p][q][t].im.sum), PROJ_W'(part_q[p][q][t].im.carry)));
        end
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Reset so that the increment never reads an unknown drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      save_q  <= '0;
      proj_q  <= '0;
      part_q  <= '0;
      drain_q <= '0;
    end else begin
      save_q  <= save_d;
      proj_q  <= proj_d;
      part_q  <= part_d;
      drain_q <= drain_d;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          drain_o[p][q][t] = drain_q[p][q][t < HALF ? t : T - 1 - t];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  function automatic int weight_sum();
    int sum;
    sum = 0;
    for (int unsigned t = 0; t < T; t++) begin
      sum = weight_negative(t) ? sum - int'(binomial(T - 1, t)) : sum + int'(binomial(T - 1, t));
    end
    return sum;
  endfunction

  // The drain fits the accumulator width only while the peak weight is not
  // a power of two, which holds from T = 5 on
  `WSC_ASSERT_STATIC(g_taps_odd, T >= 5 && T % 2 == 1 && T <= 11)
  `WSC_ASSERT_STATIC(g_dc_free, weight_sum() == 0)
  `WSC_ASSERT_STATIC(g_peak_not_pow2, (1 << $clog2(WEIGHT_PEAK)) != WEIGHT_PEAK)
  `WSC_ASSERT_STATIC(g_rows_fit, DRAIN_ROWS >= 2 && PROJ_ROWS >= DRAIN_ROWS)

`ifndef SYNTHESIS
  // Plain products and sums, against which the carry-save forms are checked
  function automatic logic signed [PROJ_W-1:0] proj_reference(acc_t [T-1:0] taps,
                                                              logic imaginary);
    logic signed [PROJ_W-1:0] sum;
    logic signed [PROJ_W-1:0] term;
    sum = '0;
    for (int unsigned t = 0; t < T; t++) begin
      term = (imaginary ? PROJ_W'(taps[t].im) : PROJ_W'(taps[t].re)) *
          PROJ_W'(binomial(T - 1, t));
      sum = weight_negative(t) ? sum - term : sum + term;
    end
    return sum;
  endfunction

  function automatic logic signed [ACC_W-1:0] drain_reference(logic signed [PROJ_W-1:0] proj,
                                                              int unsigned t);
    logic signed [ACC_W-1:0] term;
    term = ACC_W'(proj >>> NORM_SHIFT) * ACC_W'(binomial(T - 1, t));
    return weight_negative(t) ? -term : term;
  endfunction

  proj_t [NUM_POL-1:0][NUM_POL-1:0] proj_reference_now;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        proj_reference_now[p][q].re = proj_reference(acc_i[p][q], 1'b0);
        proj_reference_now[p][q].im = proj_reference(acc_i[p][q], 1'b1);
      end
    end
  end

  for (genvar p = 0; p < NUM_POL; p++) begin : g_row_check
    for (genvar q = 0; q < NUM_POL; q++) begin : g_col_check
      `WSC_ASSERT(a_proj_sum,
                  !($past(rst_ni, 1) && $past(rst_ni, 2)) ||
                  (proj_q[p][q] == $past(proj_reference_now[p][q], 2)), clk_i, rst_ni)
      for (genvar t = 0; t < HALF; t++) begin : g_tap_check
        `WSC_ASSERT(a_drain_product,
                    !($past(rst_ni, 1) && $past(rst_ni, 2)) ||
                    (drain_q[p][q][t].re == drain_reference($past(proj_q[p][q].re, 2), t) &&
                     drain_q[p][q][t].im == drain_reference($past(proj_q[p][q].im, 2), t)),
                    clk_i, rst_ni)
        `WSC_ASSERT(a_drain_no_wrap,
                    drain_q[p][q][t].re != ACC_WRAP && drain_q[p][q][t].im != ACC_WRAP, clk_i,
                    rst_ni)
      end
    end
  end
`endif

endmodule

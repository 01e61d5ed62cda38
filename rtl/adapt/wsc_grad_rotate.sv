// =============================================================================
// wsc_grad_rotate.sv: tap-serial rotation of the accumulators
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_rotate
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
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

  logic signed [ROT_PHASOR_W-1:0] rom_cos, rom_sin;
  rot_phasor_t phasor_q;

  logic select_run_q;
  logic [TAP_W-1:0] select_tap_q;
  logic operand_valid_q;
  logic [TAP_W-1:0] operand_tap_q;
  column_t operand_d, operand_q;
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

  wsc_rotation_rom u_rom (
      .angle_i(angle_i),
      .cos_o  (rom_cos),
      .sin_o  (rom_sin)
  );

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      phasor_q <= '{cos: rom_cos, sin: rom_sin};
    end
  end

  // ===========================================================================
  // Tap sequence: select, multiply, round, write
  // ===========================================================================

  assign stop = clear_i || abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_run_q    <= 1'b0;
      select_tap_q    <= '0;
      operand_valid_q <= 1'b0;
      operand_tap_q   <= '0;
      prod_valid_q    <= 1'b0;
      prod_tap_q      <= '0;
      round_valid_q   <= 1'b0;
      round_tap_q     <= '0;
    end else if (stop) begin
      select_run_q    <= 1'b0;
      select_tap_q    <= '0;
      operand_valid_q <= 1'b0;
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
      prod_valid_q    <= operand_valid_q;
      prod_tap_q      <= operand_tap_q;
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

  always_ff @(posedge clk_i) begin
    if (operand_valid_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          prod_q[p][q].re_cos <= operand_q[p][q].re * phasor_q.cos;
          prod_q[p][q].im_sin <= operand_q[p][q].im * phasor_q.sin;
          prod_q[p][q].re_sin <= operand_q[p][q].re * phasor_q.sin;
          prod_q[p][q].im_cos <= operand_q[p][q].im * phasor_q.cos;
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

  assign write_o     = round_valid_q && !stop;
  assign write_tap_o = round_tap_q;
  assign busy_o      = select_run_q || operand_valid_q || prod_valid_q || round_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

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

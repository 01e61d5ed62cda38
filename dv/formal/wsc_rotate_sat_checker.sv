// =============================================================================
// wsc_rotate_sat_checker.sv: rounding and saturation of the rotation
// =============================================================================

`include "wsc_assert.svh"

module wsc_rotate_sat_checker
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            prod_valid_q,
    input logic                                            write_o,
    input rot_prod_t [NUM_POL-1:0][NUM_POL-1:0]            prod_q,
    input rot_rnd_t  [NUM_POL-1:0][NUM_POL-1:0]            round_d,
    input rot_rnd_t  [NUM_POL-1:0][NUM_POL-1:0]            round_q,
    input acc_t      [NUM_POL-1:0][NUM_POL-1:0]            write_acc_o
);

  localparam int unsigned WIDE_W = 56;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Row 0 turns by (c, s) and row 1 by (c, -s), rounded half up at 2^15
  function automatic wide_t rounded(wide_t sum);
    return (sum + (WIDE_W'(1) <<< (ROT_FRAC - 1))) >>> ROT_FRAC;
  endfunction

  function automatic wide_t clamp(wide_t value);
    if (value > WIDE_W'(ACC_MAX)) return WIDE_W'(ACC_MAX);
    if (value < -WIDE_W'(ACC_MAX)) return -WIDE_W'(ACC_MAX);
    return value;
  endfunction

  logic round_exact;
  logic write_exact;

  always_comb begin
    round_exact = 1'b1;
    write_exact = 1'b1;
    for (int q = 0; q < NUM_POL; q++) begin
      round_exact &= (WIDE_W'(round_d[0][q].re)
                      == rounded(WIDE_W'(prod_q[0][q].re_cos) - WIDE_W'(prod_q[0][q].im_sin)))
                  && (WIDE_W'(round_d[0][q].im)
                      == rounded(WIDE_W'(prod_q[0][q].re_sin) + WIDE_W'(prod_q[0][q].im_cos)))
                  && (WIDE_W'(round_d[1][q].re)
                      == rounded(WIDE_W'(prod_q[1][q].re_cos) + WIDE_W'(prod_q[1][q].im_sin)))
                  && (WIDE_W'(round_d[1][q].im)
                      == rounded(WIDE_W'(prod_q[1][q].im_cos) - WIDE_W'(prod_q[1][q].re_sin)));
    end
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        write_exact &= (WIDE_W'(write_acc_o[p][q].re) == clamp(WIDE_W'(round_q[p][q].re)))
                    && (WIDE_W'(write_acc_o[p][q].im) == clamp(WIDE_W'(round_q[p][q].im)));
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (prod_valid_q) round_exact_a: assert (round_exact);
      if (write_o) write_exact_a: assert (write_exact);
    end
  end
`else
  `WSC_ASSERT(round_exact_a, prod_valid_q |-> round_exact, clk_i, rst_ni)
  `WSC_ASSERT(write_exact_a, write_o |-> write_exact, clk_i, rst_ni)
`endif

endmodule

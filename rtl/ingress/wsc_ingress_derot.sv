// =============================================================================
// wsc_ingress_derot.sv: gain and derotation of the input samples
// =============================================================================

`include "wsc_assert.svh"

module wsc_ingress_derot
  import wsc_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  sample_t     [NUM_POL-1:0][     2*S-1:0] sample_i,
    input  logic        [NUM_POL-1:0][  GAIN_W-1:0] gain_i,
    input  logic signed [    2*S-1:0][PHASOR_W-1:0] cos_i,
    input  logic signed [    2*S-1:0][PHASOR_W-1:0] neg_sin_i,
    output sample_t     [NUM_POL-1:0][     2*S-1:0] r_sample_o,
    output logic                                    sat_o
);

  localparam int unsigned GAIN_SHIFT = 8;
  localparam int unsigned SAMPLE_SHIFT = 11;
  localparam int unsigned SCALE_PRODUCT_W = GAIN_W + PHASOR_W + 1;
  localparam int unsigned PRODUCT_W = SAMPLE_W + SCALE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROUNDED_W = SUM_W - SAMPLE_SHIFT;
  localparam logic signed [SCALE_PRODUCT_W-1:0] GAIN_HALF = 1 << (GAIN_SHIFT - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_HALF = 1 << (SAMPLE_SHIFT - 1);
  localparam logic signed [ROUNDED_W-1:0] R_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam logic signed [ROUNDED_W-1:0] R_MIN = -R_MAX;

  typedef struct packed {
    logic signed [SCALE_W-1:0] re;
    logic signed [SCALE_W-1:0] im;
  } scale_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re_re;
    logic signed [PRODUCT_W-1:0] im_im;
    logic signed [PRODUCT_W-1:0] re_im;
    logic signed [PRODUCT_W-1:0] im_re;
  } product_t;

  sample_t [NUM_POL-1:0][2*S-1:0] sample_step_q, sample_index_q, sample_part_q;
  sample_t [NUM_POL-1:0][2*S-1:0] sample_scale_q, sample_mult_q;
  logic [NUM_POL-1:0][GAIN_W-1:0] gain_step_q, gain_index_q, gain_part_q;
  (* keep *) logic [NUM_POL-1:0][2*S-1:0][GAIN_W-1:0] gain_scale_q;
  scale_t [NUM_POL-1:0][2*S-1:0] scale_d, scale_q;
  product_t [NUM_POL-1:0][2*S-1:0] product_d, product_q;
  sample_t [NUM_POL-1:0][2*S-1:0] r_sample_d, r_sample_q;
  logic sat_d, sat_q;

  // ===========================================================================
  // Wait for the phasors
  // ===========================================================================

  // The gain of each polarization is copied for every sample a clock ahead
  // of the scale products, to keep its fanout off the multipliers. The copies
  // are kept, as synthesis would otherwise join equal registers.
  always_ff @(posedge clk_i) begin
    sample_step_q  <= sample_i;
    gain_step_q    <= gain_i;
    sample_index_q <= sample_step_q;
    gain_index_q   <= gain_step_q;
    sample_part_q  <= sample_index_q;
    gain_part_q    <= gain_index_q;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        gain_scale_q[p][n] <= gain_part_q[p];
      end
    end
    sample_scale_q <= sample_part_q;
    sample_mult_q  <= sample_scale_q;
  end

  // ===========================================================================
  // Complex scale C = G times phasor
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        logic signed [GAIN_W:0] gain;
        gain = $signed({1'b0, gain_scale_q[p][n]});
        scale_d[p][n].re = SCALE_W'((gain * $signed(cos_i[n]) + GAIN_HALF) >>> GAIN_SHIFT);
        scale_d[p][n].im = SCALE_W'((gain * $signed(neg_sin_i[n]) + GAIN_HALF) >>> GAIN_SHIFT);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scale_q <= scale_d;
  end

  // ===========================================================================
  // Products x times C
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        product_d[p][n].re_re = sample_mult_q[p][n].re * scale_q[p][n].re;
        product_d[p][n].im_im = sample_mult_q[p][n].im * scale_q[p][n].im;
        product_d[p][n].re_im = sample_mult_q[p][n].re * scale_q[p][n].im;
        product_d[p][n].im_re = sample_mult_q[p][n].im * scale_q[p][n].re;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    product_q <= product_d;
  end

  // ===========================================================================
  // Round and saturate
  // ===========================================================================

  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [ROUNDED_W-1:0] value);
    if (value > R_MAX) begin
      return R_MAX[SAMPLE_W-1:0];
    end
    if (value < R_MIN) begin
      return R_MIN[SAMPLE_W-1:0];
    end
    return value[SAMPLE_W-1:0];
  endfunction

  always_comb begin
    sat_d = 1'b0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        logic signed [ROUNDED_W-1:0] rounded_re, rounded_im;
        rounded_re = ROUNDED_W'((SUM_W'(product_q[p][n].re_re) - SUM_W'(product_q[p][n].im_im) +
                                SAMPLE_HALF) >>> SAMPLE_SHIFT);
        rounded_im = ROUNDED_W'((SUM_W'(product_q[p][n].re_im) + SUM_W'(product_q[p][n].im_re) +
                                SAMPLE_HALF) >>> SAMPLE_SHIFT);
        r_sample_d[p][n].re = saturate(rounded_re);
        r_sample_d[p][n].im = saturate(rounded_im);
        if (rounded_re > R_MAX || rounded_re < R_MIN || rounded_im > R_MAX || rounded_im < R_MIN)
        begin
          sat_d = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    r_sample_q <= r_sample_d;
    sat_q      <= sat_d;
  end

  assign r_sample_o = r_sample_q;
  assign sat_o      = sat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic r_in_range;

  always_comb begin
    r_in_range = 1'b1;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        if (r_sample_q[p][n].re == -(1 << (SAMPLE_W - 1)) ||
            r_sample_q[p][n].im == -(1 << (SAMPLE_W - 1))) begin
          r_in_range = 1'b0;
        end
      end
    end
  end

  `WSC_ASSERT(a_symmetric_sat, !$isunknown(r_sample_q) |-> r_in_range, clk_i, rst_ni)
`endif

  // The scale fits SCALE_W bits: |G*cos| + 128 stays below 2^23
  `WSC_ASSERT_STATIC(g_scale_fits, SCALE_W + GAIN_SHIFT >= GAIN_W + PHASOR_W - 1)

endmodule

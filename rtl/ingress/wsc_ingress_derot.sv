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
  localparam int unsigned PHASOR_LOW_W = PHASOR_W / 2;
  localparam int unsigned PHASOR_HIGH_W = PHASOR_W - PHASOR_LOW_W;
  localparam int unsigned SCALE_PART_W = GAIN_W + PHASOR_HIGH_W + 1;
  localparam int unsigned SCALE_LOW_W = 8;
  localparam int unsigned SCALE_HIGH_W = SCALE_W - SCALE_LOW_W;
  localparam int unsigned PART_W = SAMPLE_W + SCALE_LOW_W + 1;
  localparam int unsigned HIGH_W = PART_W;
  localparam int unsigned LOW_W = PART_W + 1;
  localparam int unsigned PRODUCT_W = SAMPLE_W + SCALE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROUNDED_W = SUM_W - SAMPLE_SHIFT;
  localparam logic signed [SCALE_PRODUCT_W-1:0] GAIN_HALF = 1 << (GAIN_SHIFT - 1);
  localparam logic signed [LOW_W-1:0] SAMPLE_HALF = 1 << (SAMPLE_SHIFT - 1);
  localparam logic signed [ROUNDED_W-1:0] R_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam logic signed [ROUNDED_W-1:0] R_MIN = -R_MAX;

  typedef struct packed {
    logic signed [SCALE_W-1:0] re;
    logic signed [SCALE_W-1:0] im;
  } scale_t;

  // Gain times the high (signed) and low (unsigned) half of the phasor
  typedef struct packed {
    logic signed [SCALE_PART_W-1:0] re_high;
    logic signed [SCALE_PART_W-1:0] re_low;
    logic signed [SCALE_PART_W-1:0] im_high;
    logic signed [SCALE_PART_W-1:0] im_low;
  } scale_product_t;

  // Sample part times the high (signed) or low (unsigned) byte of the scale
  typedef struct packed {
    logic signed [PART_W-1:0] re_re_high;
    logic signed [PART_W-1:0] re_re_low;
    logic signed [PART_W-1:0] im_im_high;
    logic signed [PART_W-1:0] im_im_low;
    logic signed [PART_W-1:0] re_im_high;
    logic signed [PART_W-1:0] re_im_low;
    logic signed [PART_W-1:0] im_re_high;
    logic signed [PART_W-1:0] im_re_low;
  } part_t;

  typedef struct packed {
    logic signed [HIGH_W-1:0] re_high;
    logic signed [LOW_W-1:0]  re_low;
    logic signed [HIGH_W-1:0] im_high;
    logic signed [LOW_W-1:0]  im_low;
  } partial_sum_t;

  sample_t [NUM_POL-1:0][2*S-1:0] sample_step_q, sample_offset_q, sample_index_q;
  sample_t [NUM_POL-1:0][2*S-1:0] sample_part_q, sample_table_q;
  sample_t [NUM_POL-1:0][2*S-1:0] sample_scale_q, sample_mult_q;
  logic [NUM_POL-1:0][GAIN_W-1:0] gain_step_q, gain_offset_q, gain_index_q, gain_part_q;
  (* keep *) logic [NUM_POL-1:0][2*S-1:0][GAIN_W-1:0] gain_scale_q;
  scale_product_t [NUM_POL-1:0][2*S-1:0] scale_product_d, scale_product_q;
  scale_t [NUM_POL-1:0][2*S-1:0] scale_d, scale_q;
  part_t [NUM_POL-1:0][2*S-1:0] part_d, part_q;
  partial_sum_t [NUM_POL-1:0][2*S-1:0] partial_sum_d, partial_sum_q;
  sample_t [NUM_POL-1:0][2*S-1:0] r_sample_d, r_sample_q;
  logic sat_d, sat_q;

  // ===========================================================================
  // Wait for the phasors
  // ===========================================================================

  // The gain of each polarization is copied for every sample a clock ahead
  // of the scale products, to keep its fanout off the multipliers. The copies
  // are kept, as synthesis would otherwise join equal registers.
  always_ff @(posedge clk_i) begin
    sample_step_q   <= sample_i;
    gain_step_q     <= gain_i;
    sample_offset_q <= sample_step_q;
    gain_offset_q   <= gain_step_q;
    sample_index_q  <= sample_offset_q;
    gain_index_q    <= gain_offset_q;
    sample_part_q   <= sample_index_q;
    gain_part_q     <= gain_index_q;
    sample_table_q  <= sample_part_q;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        gain_scale_q[p][n] <= gain_part_q[p];
      end
    end
    sample_scale_q <= sample_table_q;
    sample_mult_q  <= sample_scale_q;
  end

  // ===========================================================================
  // Complex scale C = G times phasor, product and rounding
  // ===========================================================================

  function automatic logic signed [SCALE_PART_W-1:0] gain_times_high(
      logic [GAIN_W-1:0] gain, logic signed [PHASOR_HIGH_W-1:0] high);
    return SCALE_PART_W'($signed({1'b0, gain}) * high);
  endfunction

  function automatic logic signed [SCALE_PART_W-1:0] gain_times_low(
      logic [GAIN_W-1:0] gain, logic [PHASOR_LOW_W-1:0] low);
    return SCALE_PART_W'($signed({1'b0, gain}) * $signed({1'b0, low}));
  endfunction

  function automatic logic signed [SCALE_W-1:0] round_scale(
      logic signed [SCALE_PART_W-1:0] high, logic signed [SCALE_PART_W-1:0] low);
    logic signed [SCALE_PRODUCT_W-1:0] product;
    product = (SCALE_PRODUCT_W'(high) <<< PHASOR_LOW_W) + SCALE_PRODUCT_W'(low);
    return SCALE_W'((product + GAIN_HALF) >>> GAIN_SHIFT);
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        scale_product_d[p][n].re_high =
            gain_times_high(gain_scale_q[p][n], cos_i[n][PHASOR_W-1-:PHASOR_HIGH_W]);
        scale_product_d[p][n].re_low =
            gain_times_low(gain_scale_q[p][n], cos_i[n][PHASOR_LOW_W-1:0]);
        scale_product_d[p][n].im_high =
            gain_times_high(gain_scale_q[p][n], neg_sin_i[n][PHASOR_W-1-:PHASOR_HIGH_W]);
        scale_product_d[p][n].im_low =
            gain_times_low(gain_scale_q[p][n], neg_sin_i[n][PHASOR_LOW_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scale_product_q <= scale_product_d;
  end

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        scale_d[p][n].re = round_scale(scale_product_q[p][n].re_high, scale_product_q[p][n].re_low);
        scale_d[p][n].im = round_scale(scale_product_q[p][n].im_high, scale_product_q[p][n].im_low);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scale_q <= scale_d;
  end

  // ===========================================================================
  // Products x times C, by bytes of C
  // ===========================================================================

  function automatic logic signed [PART_W-1:0] times_high(logic signed [SAMPLE_W-1:0] sample,
                                                          logic signed [SCALE_HIGH_W-1:0] high);
    return PART_W'(sample * high);
  endfunction

  function automatic logic signed [PART_W-1:0] times_low(logic signed [SAMPLE_W-1:0] sample,
                                                         logic [SCALE_LOW_W-1:0] low);
    return PART_W'(sample * $signed({1'b0, low}));
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        part_d[p][n].re_re_high = times_high(sample_mult_q[p][n].re, scale_q[p][n].re[SCALE_W-1-:SCALE_HIGH_W]);
        part_d[p][n].re_re_low  = times_low(sample_mult_q[p][n].re, scale_q[p][n].re[SCALE_LOW_W-1:0]);
        part_d[p][n].im_im_high = times_high(sample_mult_q[p][n].im, scale_q[p][n].im[SCALE_W-1-:SCALE_HIGH_W]);
        part_d[p][n].im_im_low  = times_low(sample_mult_q[p][n].im, scale_q[p][n].im[SCALE_LOW_W-1:0]);
        part_d[p][n].re_im_high = times_high(sample_mult_q[p][n].re, scale_q[p][n].im[SCALE_W-1-:SCALE_HIGH_W]);
        part_d[p][n].re_im_low  = times_low(sample_mult_q[p][n].re, scale_q[p][n].im[SCALE_LOW_W-1:0]);
        part_d[p][n].im_re_high = times_high(sample_mult_q[p][n].im, scale_q[p][n].re[SCALE_W-1-:SCALE_HIGH_W]);
        part_d[p][n].im_re_low  = times_low(sample_mult_q[p][n].im, scale_q[p][n].re[SCALE_LOW_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    part_q <= part_d;
  end

  // ===========================================================================
  // Partial sums of the high and low bytes
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        partial_sum_d[p][n].re_high = HIGH_W'(part_q[p][n].re_re_high - part_q[p][n].im_im_high);
        partial_sum_d[p][n].re_low  = LOW_W'(part_q[p][n].re_re_low) - LOW_W'(part_q[p][n].im_im_low)
                                    + SAMPLE_HALF;
        partial_sum_d[p][n].im_high = HIGH_W'(part_q[p][n].re_im_high + part_q[p][n].im_re_high);
        partial_sum_d[p][n].im_low  = LOW_W'(part_q[p][n].re_im_low) + LOW_W'(part_q[p][n].im_re_low)
                                    + SAMPLE_HALF;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    partial_sum_q <= partial_sum_d;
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

  function automatic logic signed [ROUNDED_W-1:0] round_sum(logic signed [HIGH_W-1:0] high,
                                                            logic signed [LOW_W-1:0] low);
    logic signed [SUM_W-1:0] sum;
    sum = (SUM_W'(high) <<< SCALE_LOW_W) + SUM_W'(low);
    return ROUNDED_W'(sum >>> SAMPLE_SHIFT);
  endfunction

  always_comb begin
    sat_d = 1'b0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        logic signed [ROUNDED_W-1:0] rounded_re, rounded_im;
        rounded_re = round_sum(partial_sum_q[p][n].re_high, partial_sum_q[p][n].re_low);
        rounded_im = round_sum(partial_sum_q[p][n].im_high, partial_sum_q[p][n].im_low);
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
  `WSC_ASSERT_STATIC(g_sum_fits, SUM_W > LOW_W && HIGH_W > SAMPLE_W + SCALE_HIGH_W)

endmodule

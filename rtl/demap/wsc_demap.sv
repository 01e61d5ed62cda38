// =============================================================================
// wsc_demap.sv: max-log LLRs and hard decisions of the output symbols
// =============================================================================

`include "wsc_assert.svh"

module wsc_demap
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   clear_i,
    // The whole configuration comes in, and the demapper reads the LLR scales
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   auto_scale_valid_i,
    input  logic [NUM_FORMATS-1:0][NUM_POL-1:0][LLR_SCALE_W-1:0]   auto_scale_i,
    input  logic                                                   z_valid_i,
    input  xsym_t   [NUM_POL-1:0][S-1:0]                           z_sym_i,
    // The coefficient epoch of the tag ends at the carrier output
    /* verilator lint_off UNUSEDSIGNAL */
    input  xtag_t                                                  z_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [NUM_POL-1:0][S-1:0]                           z_pilot_i,
    output logic                                                   out_valid_o,
    output logic    [NUM_POL-1:0][S-1:0][LLR_LANES-1:0]            out_hard_o,
    output logic    [NUM_POL-1:0][S-1:0][LLR_LANES-1:0][LLR_W-1:0] out_llr_o,
    output logic    [NUM_POL-1:0][S-1:0]                           out_pilot_o,
    output logic                                                   out_frame_start_o,
    output format_e [      S-1:0]                                  out_format_o
);

  localparam int unsigned LAMBDA_W = Z_W + 2;
  localparam int unsigned PRODUCT_W = LAMBDA_W + LLR_SCALE_W;
  localparam int unsigned ROUNDED_W = PRODUCT_W - LLR_SCALE_SHIFT;
  localparam int unsigned MULTIPLE_W = LLR_SCALE_W + 2;
  localparam int unsigned LANE_LOW_W = LAMBDA_W / 2;
  localparam int unsigned PARTIAL_W = LLR_SCALE_W + LANE_LOW_W + 1;
  localparam int unsigned BITS_PER_DIM = LLR_LANES / 2;
  localparam logic signed [PRODUCT_W-1:0] LLR_HALF = 1 << (LLR_SCALE_SHIFT - 1);

  // Stage numbers count clocks after the block is in the carrier output register
  localparam int unsigned STAGE_LANE = 2;
  localparam int unsigned STAGE_PARTIAL = 3;
  localparam int unsigned STAGE_PRODUCT = 4;

  typedef logic signed [LAMBDA_W-1:0] lambda_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;

  logic [DEMAP_LAT-1:1] valid_d, valid_q;
  blk_tag_t [DEMAP_LAT-1:1] tag_q;
  logic [DEMAP_LAT-1:1][NUM_POL-1:0][S-1:0] pilot_q;
  logic [NUM_POL-1:0][LLR_SCALE_W-1:0] block_scale;
  logic [NUM_POL-1:0][LLR_SCALE_W-1:0] scale_metric_q;
  logic [NUM_POL-1:0][MULTIPLE_W-1:0] triple_metric_q;
  (* keep *) logic [NUM_POL-1:0][S-1:0][LLR_LANES-1:0][LLR_SCALE_W-1:0] scale_lane_q;
  (* keep *) logic [NUM_POL-1:0][S-1:0][LLR_LANES-1:0][MULTIPLE_W-1:0] triple_lane_q;

  lambda_t metric[NUM_POL][S][2][BITS_PER_DIM];
  lambda_t [NUM_POL-1:0][S-1:0][LLR_LANES-1:0] lane_d, lane_q;
  partial_t [NUM_POL-1:0][S-1:0][LLR_LANES-1:0] partial_low_d, partial_low_q;
  partial_t [NUM_POL-1:0][S-1:0][LLR_LANES-1:0] partial_high_d, partial_high_q;
  product_t [NUM_POL-1:0][S-1:0][LLR_LANES-1:0] product_d, product_q;
  logic [NUM_POL-1:0][S-1:0][LLR_LANES-1:0] hard_partial_q, hard_q;

  logic out_valid_d, out_valid_q;
  logic [NUM_POL-1:0][S-1:0][LLR_LANES-1:0] out_hard_d, out_hard_q;
  logic [NUM_POL-1:0][S-1:0][LLR_LANES-1:0][LLR_W-1:0] out_llr_d, out_llr_q;
  logic [NUM_POL-1:0][S-1:0] out_pilot_d, out_pilot_q;
  logic out_frame_start_d, out_frame_start_q;
  format_e [S-1:0] out_format_d, out_format_q;

  // ===========================================================================
  // Valid, tag and scale pipeline
  // ===========================================================================

  always_comb begin
    valid_d = {valid_q[DEMAP_LAT-2:1], z_valid_i};
    if (clear_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
      pilot_q <= '0;
    end else begin
      valid_q <= valid_d;
      tag_q   <= {tag_q[DEMAP_LAT-2:1], z_tag_i.tag};
      pilot_q <= {pilot_q[DEMAP_LAT-2:1], z_pilot_i};
    end
  end

  // With MON.LLR_AUTO the automatic scale of the SNR monitor for the format
  // of the entering block replaces LLR_SCALE once the monitor has a result
  always_comb begin
    block_scale = cfg_i.llr_scale;
    if (cfg_i.llr_auto && auto_scale_valid_i) begin
      block_scale = auto_scale_i[0];
      for (int f = 1; f < NUM_FORMATS; f++) begin
        if (z_tag_i.tag.format == format_e'(f)) block_scale = auto_scale_i[f];
      end
    end
  end

  // Every lane gets a copy of its polarization's scale and of three times
  // the scale, which keeps the fanout of the scale off the multipliers. The
  // copies are kept, as synthesis would otherwise join equal registers.
  always_ff @(posedge clk_i) begin
    scale_metric_q <= block_scale;
    for (int p = 0; p < NUM_POL; p++) begin
      triple_metric_q[p] <= MULTIPLE_W'(block_scale[p]) + (MULTIPLE_W'(block_scale[p]) << 1);
      for (int k = 0; k < S; k++) begin
        for (int j = 0; j < LLR_LANES; j++) begin
          scale_lane_q[p][k][j]  <= scale_metric_q[p];
          triple_lane_q[p][k][j] <= triple_metric_q[p];
        end
      end
    end
  end

  // ===========================================================================
  // Bit metrics per dimension
  // ===========================================================================

  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol
    for (genvar k = 0; k < S; k++) begin : g_symbol
      wsc_demap_dim #(
          .LAMBDA_W(LAMBDA_W)
      ) u_dim_re (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .valid_i (z_valid_i),
          .y_i     (z_sym_i[p][k].re),
          .format_i(symbol_format(z_tag_i.tag, k)),
          .lambda_o(metric[p][k][0])
      );

      wsc_demap_dim #(
          .LAMBDA_W(LAMBDA_W)
      ) u_dim_im (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .valid_i (z_valid_i),
          .y_i     (z_sym_i[p][k].im),
          .format_i(symbol_format(z_tag_i.tag, k)),
          .lambda_o(metric[p][k][1])
      );
    end
  end

  // ===========================================================================
  // Lane order
  // ===========================================================================

  always_comb begin
    lane_d = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < S; k++) begin
        unique case (symbol_format(
            tag_q[1], k
        ))
          FMT_QAM16: begin
            lane_d[p][k][0] = metric[p][k][0][0];
            lane_d[p][k][1] = metric[p][k][0][1];
            lane_d[p][k][2] = metric[p][k][1][0];
            lane_d[p][k][3] = metric[p][k][1][1];
          end
          FMT_QAM64: begin
            for (int b = 0; b < BITS_PER_DIM; b++) begin
              lane_d[p][k][b]              = metric[p][k][0][b];
              lane_d[p][k][BITS_PER_DIM+b] = metric[p][k][1][b];
            end
          end
          default: begin
            lane_d[p][k][0] = metric[p][k][0][0];
            lane_d[p][k][1] = metric[p][k][1][0];
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lane_q <= lane_d;
  end

  // ===========================================================================
  // Scale
  // ===========================================================================

  // The product by the scale takes two clocks: the products of the lower
  // and upper halves of the metric first, and their sum in the next clock.
  // Each half is taken in digits of two bits, which pick 0, 1, 2 or 3 times
  // the scale, so that no digit needs an adder before the sum of the rows.
  function automatic logic [MULTIPLE_W-1:0] multiple(
      logic [1:0] digit, logic [LLR_SCALE_W-1:0] scale, logic [MULTIPLE_W-1:0] triple);
    unique case (digit)
      2'd0:    return '0;
      2'd1:    return MULTIPLE_W'(scale);
      2'd2:    return MULTIPLE_W'(scale) << 1;
      default: return triple;
    endcase
  endfunction

  // Lower half unsigned; the upper half signed, its top bit of weight -2^6
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < S; k++) begin
        for (int j = 0; j < LLR_LANES; j++) begin
          logic [LAMBDA_W:0] bits;
          logic [LLR_SCALE_W-1:0] scale;
          logic [MULTIPLE_W-1:0] triple;
          bits = {1'b0, lane_q[p][k][j]};
          scale = scale_lane_q[p][k][j];
          triple = triple_lane_q[p][k][j];
          partial_low_d[p][k][j] = '0;
          partial_high_d[p][k][j] = '0;
          for (int d = 0; d < (LANE_LOW_W + 1) / 2; d++) begin
            logic [1:0] digit;
            digit = (2 * d + 1 < LANE_LOW_W) ? bits[2*d+:2] : {1'b0, bits[2*d]};
            partial_low_d[p][k][j] += PARTIAL_W'(multiple(digit, scale, triple)) << (2 * d);
          end
          for (int d = 0; d < (LAMBDA_W - LANE_LOW_W - 1) / 2; d++) begin
            partial_high_d[p][k][j] +=
                PARTIAL_W'(multiple(bits[LANE_LOW_W+2*d+:2], scale, triple)) << (2 * d);
          end
          if (bits[LAMBDA_W-1]) begin
            partial_high_d[p][k][j] -= PARTIAL_W'(scale) << (LAMBDA_W - LANE_LOW_W - 1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    partial_low_q  <= partial_low_d;
    partial_high_q <= partial_high_d;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < S; k++) begin
        for (int j = 0; j < LLR_LANES; j++) begin
          hard_partial_q[p][k][j] <= lane_q[p][k][j][LAMBDA_W-1];
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < S; k++) begin
        for (int j = 0; j < LLR_LANES; j++) begin
          product_d[p][k][j] = (PRODUCT_W'(partial_high_q[p][k][j]) <<< LANE_LOW_W) +
              PRODUCT_W'(partial_low_q[p][k][j]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    product_q <= product_d;
    hard_q    <= hard_partial_q;
  end

  // ===========================================================================
  // Round, saturate and output register
  // ===========================================================================

  function automatic logic [LLR_W-1:0] quantize(product_t product);
    logic signed [ROUNDED_W-1:0] rounded;
    rounded = ROUNDED_W'((product + LLR_HALF) >>> LLR_SCALE_SHIFT);
    return wsc_saturate#(ROUNDED_W, LLR_W)::clip(rounded);
  endfunction

  always_comb begin
    out_valid_d       = valid_q[STAGE_PRODUCT] && !clear_i;
    out_hard_d        = '0;
    out_llr_d         = '0;
    out_pilot_d       = '0;
    out_frame_start_d = 1'b0;
    for (int k = 0; k < S; k++) begin
      out_format_d[k] = FMT_QPSK;
    end
    if (out_valid_d) begin
      out_hard_d        = hard_q;
      out_pilot_d       = pilot_q[STAGE_PRODUCT];
      out_frame_start_d = tag_q[STAGE_PRODUCT].frame_start;
      for (int k = 0; k < S; k++) begin
        out_format_d[k] = symbol_format(tag_q[STAGE_PRODUCT], k);
      end
      for (int p = 0; p < NUM_POL; p++) begin
        for (int k = 0; k < S; k++) begin
          for (int j = 0; j < LLR_LANES; j++) begin
            out_llr_d[p][k][j] = quantize(product_q[p][k][j]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q       <= 1'b0;
      out_hard_q        <= '0;
      out_llr_q         <= '0;
      out_pilot_q       <= '0;
      out_frame_start_q <= 1'b0;
      for (int k = 0; k < S; k++) begin
        out_format_q[k] <= FMT_QPSK;
      end
    end else begin
      out_valid_q       <= out_valid_d;
      out_hard_q        <= out_hard_d;
      out_llr_q         <= out_llr_d;
      out_pilot_q       <= out_pilot_d;
      out_frame_start_q <= out_frame_start_d;
      out_format_q      <= out_format_d;
    end
  end

  assign out_valid_o       = out_valid_q;
  assign out_hard_o        = out_hard_q;
  assign out_llr_o         = out_llr_q;
  assign out_pilot_o       = out_pilot_q;
  assign out_frame_start_o = out_frame_start_q;
  assign out_format_o      = out_format_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic llr_in_range;
  logic unused_lanes_zero;

  always_comb begin
    llr_in_range      = 1'b1;
    unused_lanes_zero = 1'b1;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < S; k++) begin
        for (int j = 0; j < LLR_LANES; j++) begin
          if (out_llr_q[p][k][j] == LLR_W'(1 << (LLR_W - 1))) begin
            llr_in_range = 1'b0;
          end
          if ((out_format_q[k] == FMT_QPSK && j >= 2) || (out_format_q[k] == FMT_QAM16 && j >= 4))
          begin
            if (out_llr_q[p][k][j] != '0 || out_hard_q[p][k][j]) begin
              unused_lanes_zero = 1'b0;
            end
          end
        end
      end
    end
  end

  `WSC_ASSERT(a_llr_symmetric, llr_in_range, clk_i, rst_ni)
  `WSC_ASSERT(a_unused_lanes_zero, unused_lanes_zero, clk_i, rst_ni)

  // Clocks since reset or soft reset, to check the latency from the port
  logic [DEMAP_LAT-1:0] cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= '1;
    end else begin
      cleared_q <= {cleared_q[DEMAP_LAT-2:0], clear_i};
    end
  end

  `WSC_ASSERT(a_latency, out_valid_o == ($past(z_valid_i, DEMAP_LAT) && cleared_q == '0), clk_i,
              rst_ni)
`endif

  `WSC_ASSERT_KNOWN(a_z_valid_known, z_valid_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_out_known, {out_valid_o, out_hard_o, out_llr_o, out_pilot_o,
                                  out_frame_start_o, out_format_o}, clk_i, rst_ni)
  `WSC_ASSERT(a_z_known, z_valid_i |-> !$isunknown({z_sym_i, z_tag_i.tag, z_pilot_i}), clk_i,
              rst_ni)
  `WSC_ASSERT(
      a_idle_output_zero,
      !out_valid_o |-> {out_hard_o, out_llr_o, out_pilot_o, out_frame_start_o, out_format_o} == '0,
      clk_i, rst_ni)

  `WSC_ASSERT_STATIC(g_stage_count,
                     STAGE_PRODUCT == DEMAP_LAT - 1 && STAGE_PARTIAL == 3 && STAGE_LANE == 2)
  `WSC_ASSERT_STATIC(g_partial_fits, PARTIAL_W + LANE_LOW_W <= PRODUCT_W + 1)
  `WSC_ASSERT_STATIC(g_halves, LAMBDA_W == 14 && LANE_LOW_W == 7)
  `WSC_ASSERT_STATIC(g_lanes_even, LLR_LANES == 2 * BITS_PER_DIM)

endmodule

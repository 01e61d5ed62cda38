// =============================================================================
// wsc_tb_source.sv: input block source with gap patterns
// =============================================================================

module wsc_tb_source
  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
  import wsc_tb_pkg::*;
#(
    parameter int unsigned S = 16,
    parameter int unsigned L = 28
) (
    input  logic                                                     clk_i,
    output logic                                                     in_valid_o,
    output sample_t [NUM_POL-1:0][2*S-1:0]                           in_sample_o,
    // Slice output, for the downstream model
    input  logic                                                     out_valid_i,
    input  logic    [NUM_POL-1:0][  S-1:0][LLR_LANES-1:0]            out_hard_i,
    input  logic    [NUM_POL-1:0][  S-1:0][LLR_LANES-1:0][LLR_W-1:0] out_llr_i,
    input  format_e [        S-1:0]                                  out_format_i
);

  // ===========================================================================
  // Settings, changed by the tests between rising edges
  // ===========================================================================

  gap_e            gap_mode = GAP_IDLE;
  source_e         source = SRC_RANDOM;
  int              amplitude = 48;
  // Nonzero: every sample of a valid random-source block is this value on
  // both components
  int              constant_sample = 0;
  int unsigned     random_idle_permille = 200;

  // Upstream transforms of the channel samples: a delay of whole symbols
  // (moves the pilots within blocks and frames), a lane exchange, quarter
  // turns per lane, and lane Y replaced by lane X one symbol later
  int unsigned     symbol_delay = 0;
  bit              lane_swap = 1'b0;
  int unsigned     lane_turns[NUM_POL] = '{0, 0};
  bit              lane_duplicate = 1'b0;

  // Channel emulator and downstream model
  chandle          chan = null;
  bit              observe = 1'b0;

  // Double-precision model on the same samples, with a second emulator of
  // the same seed and settings as its downstream model
  chandle          algo = null;
  chandle          chan_ref = null;

  // Counts
  longint unsigned blocks_sent = 0;
  longint unsigned clocks_idle = 0;
  longint unsigned longest_gap = 0;
  longint unsigned current_gap = 0;

  wsc_tb_rng       rng;
  wsc_tb_rng       gap_rng;

  // Samples in flight through the symbol delay, per polarization
  sample_t delay_line[NUM_POL][$];
  sample_t last_x[2];

  function automatic sample_t quarter_turn(input sample_t x, input int unsigned turns);
    sample_t y = x;
    repeat (turns % 4) begin
      logic signed [8:0] re = -9'(y.im);
      if (re > 127) re = 127;
      y.im = y.re;
      y.re = 8'(re);
    end
    return y;
  endfunction

  function automatic void transform(ref sample_t [NUM_POL-1:0][2*S-1:0] samples);
    sample_t [NUM_POL-1:0][2*S-1:0] out;
    for (int p = 0; p < NUM_POL; p++) begin
      while (delay_line[p].size() < 2 * symbol_delay) delay_line[p].push_back('0);
      for (int n = 0; n < 2 * S; n++) delay_line[p].push_back(samples[p][n]);
      for (int n = 0; n < 2 * S; n++) out[p][n] = delay_line[p].pop_front();
    end
    if (lane_duplicate) begin
      for (int n = 0; n < 2 * S; n++) begin
        out[1][n] = (n >= 2) ? out[0][n-2] : last_x[n];
      end
      last_x[0] = out[0][2*S-2];
      last_x[1] = out[0][2*S-1];
    end
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        samples[p][n] = quarter_turn(out[p^int'(lane_swap)][n], lane_turns[p]);
      end
    end
  endfunction

  function automatic void seed(int unsigned value);
    rng = new(value, 2);
    gap_rng = new(value, 3);
  endfunction

  // ===========================================================================
  // Gap pattern
  // ===========================================================================

  int run_left = 0;
  int gap_left = 0;

  function automatic bit next_valid();
    case (gap_mode)
      GAP_IDLE:   return 1'b0;
      GAP_NONE:   return 1'b1;
      GAP_RANDOM: return !gap_rng.chance(random_idle_permille, 1000);
      default: begin
        if (run_left > 0) begin
          run_left--;
          return 1'b1;
        end
        if (gap_left > 0) begin
          gap_left--;
          return 1'b0;
        end

        // Next run and gap
        case (gap_mode)
          GAP_SINGLE: begin
            run_left = gap_rng.range(1, 16);
            gap_left = 1;
          end
          GAP_LONG: begin
            run_left = gap_rng.range(8, 160);
            gap_left = gap_rng.range(L + 1, 4 * L);
          end
          default: begin
            // Short bursts of back-to-back blocks between short gaps
            run_left = gap_rng.range(1, 4);
            gap_left = gap_rng.range(1, 3);
          end
        endcase
        run_left--;
        return 1'b1;
      end
    endcase
  endfunction

  // ===========================================================================
  // Drive
  // ===========================================================================

  int in_re[SAMPLE_WORDS];
  int in_im[SAMPLE_WORDS];
  int ref_re[SAMPLE_WORDS];
  int ref_im[SAMPLE_WORDS];
  int ref_hard[HARD_WORDS];
  int ref_llr[LLR_WORDS];

  // The model's LLRs come scaled by 2^16 and unsaturated
  function automatic void reference_clock(input bit valid);
    int ref_valid;
    int ref_format;
    int ref_formats[SYMBOL_STRIDE];
    int block_format;
    int value;
    block_format = int'(wsc_chan_stat(chan, "block_format"));
    wsc_algo_clock(algo, int'(valid), in_re, in_im, block_format, ref_valid, ref_hard, ref_llr,
                   ref_format);
    for (int i = 0; i < LLR_WORDS; i++) begin
      value = (ref_llr[i] + 32768) >>> 16;
      ref_llr[i] = (value > 15) ? 15 : (value < -15) ? -15 : value;
    end
    for (int k = 0; k < SYMBOL_STRIDE; k++) ref_formats[k] = ref_format;
    wsc_chan_observe(chan_ref, ref_valid, ref_hard, ref_llr, ref_formats);
  endfunction

  initial begin
    in_valid_o  = 1'b0;
    in_sample_o = '0;
  end

  always @(posedge clk_i) begin
    bit                             valid;
    int                             limit;
    int                             chan_valid;
    sample_t [NUM_POL-1:0][2*S-1:0] samples;

    valid = next_valid();
    if (valid && source == SRC_CHAN) begin
      wsc_chan_block(chan, chan_valid, in_re, in_im);
      if (chan_valid != 1) fail("channel emulator gave an idle clock with gap_mode 0");
      if (chan_ref != null) wsc_chan_block(chan_ref, chan_valid, ref_re, ref_im);
      for (int p = 0; p < NUM_POL; p++) begin
        for (int n = 0; n < 2 * S; n++) begin
          samples[p][n].re = 8'(in_re[p*SAMPLE_STRIDE+n]);
          samples[p][n].im = 8'(in_im[p*SAMPLE_STRIDE+n]);
        end
      end
      transform(samples);
    end else begin
      // Random samples, also in idle clocks, where the slice must ignore them
      limit = valid ? amplitude : 127;
      for (int p = 0; p < NUM_POL; p++) begin
        for (int n = 0; n < 2 * S; n++) begin
          samples[p][n].re = 8'(rng.range(-limit, limit));
          samples[p][n].im = 8'(rng.range(-limit, limit));
          if (valid && constant_sample != 0) begin
            samples[p][n].re = 8'(constant_sample);
            samples[p][n].im = 8'(constant_sample);
          end
        end
      end
    end

    if (source == SRC_CHAN && algo != null) reference_clock(valid);

    if (valid) begin
      blocks_sent++;
      current_gap = 0;
    end else begin
      clocks_idle++;
      current_gap++;
      if (current_gap > longest_gap) longest_gap = current_gap;
    end
    in_valid_o  <= valid;
    in_sample_o <= samples;
  end

  // ===========================================================================
  // Downstream model
  // ===========================================================================

  int out_hard[HARD_WORDS];
  int out_llr [ LLR_WORDS];
  int out_format[SYMBOL_STRIDE];

  always @(negedge clk_i) begin
    if (observe && out_valid_i) begin
      for (int i = 0; i < HARD_WORDS; i++) out_hard[i] = 0;
      for (int i = 0; i < LLR_WORDS; i++) out_llr[i] = 0;
      for (int k = 0; k < SYMBOL_STRIDE; k++) out_format[k] = (k < S) ? int'(out_format_i[k]) : 0;
      for (int p = 0; p < NUM_POL; p++) begin
        for (int k = 0; k < S; k++) begin
          out_hard[p*SYMBOL_STRIDE+k] = int'(out_hard_i[p][k]);
          for (int j = 0; j < LLR_LANES; j++) begin
            out_llr[(p*SYMBOL_STRIDE+k)*LLR_LANES+j] = int'($signed(out_llr_i[p][k][j]));
          end
        end
      end
      wsc_chan_observe(chan, 1, out_hard, out_llr, out_format);
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  function automatic void set_gap(gap_e mode);
    gap_mode = mode;
    run_left = 0;
    gap_left = 0;
    current_gap = 0;
    longest_gap = 0;
  endfunction

endmodule

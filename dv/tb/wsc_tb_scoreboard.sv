// =============================================================================
// wsc_tb_scoreboard.sv: clock-by-clock comparison with the bit-exact model
// =============================================================================

module wsc_tb_scoreboard
  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
  import wsc_tb_pkg::*;
#(
    parameter int unsigned S = 16,
    parameter int unsigned T = 11
) (
    input logic                                                                clk_i,
    input longint unsigned                                                     cycle_i,
    // Pins driven to the slice
    input logic                                                                rst_ni,
    input logic                                                                psel_i,
    input logic                                                                penable_i,
    input logic                                                                pwrite_i,
    input logic            [APB_ADDR_W-1:0]                                    paddr_i,
    input logic            [APB_DATA_W-1:0]                                    pwdata_i,
    input logic            [APB_STRB_W-1:0]                                    pstrb_i,
    input logic                                                                in_valid_i,
    input sample_t         [   NUM_POL-1:0][2*S-1:0]                           in_sample_i,
    // Pins driven by the slice
    input logic                                                                pready_i,
    input logic            [APB_DATA_W-1:0]                                    prdata_i,
    input logic                                                                pslverr_i,
    input logic                                                                out_valid_i,
    input logic            [   NUM_POL-1:0][  S-1:0][LLR_LANES-1:0]            out_hard_i,
    input logic            [   NUM_POL-1:0][  S-1:0][LLR_LANES-1:0][LLR_W-1:0] out_llr_i,
    input logic            [   NUM_POL-1:0][  S-1:0]                           out_pilot_i,
    input logic                                                                out_frame_start_i,
    input format_e [        S-1:0]                                             out_format_i,
    input logic                                                                irq_i
);

  // ===========================================================================
  // Model
  // ===========================================================================

  chandle model = null;

  // Mismatch report limits
  localparam int unsigned MAX_LINES = 24;
  localparam int unsigned EXTRA_CLOCKS = 3;

  int unsigned     lines = 0;
  int unsigned     mismatch_clocks = 0;
  longint unsigned first_mismatch = 0;
  longint unsigned compared_clocks = 0;
  longint unsigned compared_blocks = 0;
  string           test_name = "";

  // Centre-tap invariant in SEQ_TRACK
  localparam int unsigned CENTRE = (T - 1) / 2;
  longint unsigned track_clocks = 0;
  longint unsigned centre_crossings = 0;
  longint unsigned first_crossing = 0;
  real             centre_least = 1.0;
  string           centre_suspended = "";

  initial begin
    model = wsc_dpi_new(S, T);
    if (model == null) $fatal(1, "TEST FAILED: bit-exact model refused S=%0d T=%0d", S, T);
  end

  function automatic void report(string field, int pol, int symbol, int lane, int expected,
                                 int observed);
    if (lines < MAX_LINES) begin
      $display(
          "MISMATCH clock %0d %s pol %0d symbol %0d lane %0d expected %0d (0x%08h) observed %0d (0x%08h)",
          cycle_i, field, pol, symbol, lane, expected, expected, observed, observed);
    end
    lines++;
  endfunction

  // ===========================================================================
  // Step and compare, once per clock
  // ===========================================================================

  int in_re[SAMPLE_WORDS];
  int in_im[SAMPLE_WORDS];
  int hard[HARD_WORDS];
  int llr[LLR_WORDS];
  int pilot[HARD_WORDS];
  int pready;
  int prdata;
  int pslverr;
  int out_valid;
  int frame_start;
  int format[SYMBOL_STRIDE];
  int irq;

  always @(negedge clk_i) begin
    int unsigned lines_before;
    int          expected_llr;
    logic        expected_hard;

    lines_before = lines;

    for (int i = 0; i < SAMPLE_WORDS; i++) begin
      in_re[i] = 0;
      in_im[i] = 0;
    end
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        in_re[p*SAMPLE_STRIDE+n] = int'(in_sample_i[p][n].re);
        in_im[p*SAMPLE_STRIDE+n] = int'(in_sample_i[p][n].im);
      end
    end

    wsc_dpi_step(model, int'(rst_ni), int'(psel_i), int'(penable_i), int'(pwrite_i), int'(paddr_i),
                 int'(pwdata_i), int'(pstrb_i), int'(in_valid_i), in_re, in_im, pready, prdata,
                 pslverr, out_valid, hard, llr, pilot, frame_start, format, irq);
    compared_clocks++;

    // Control outputs
    if (pready_i !== 1'(pready)) report("pready", 0, 0, 0, pready, pready_i);
    if (psel_i && penable_i) begin
      if (prdata_i !== prdata) report($sformatf("prdata 0x%03h", paddr_i), 0, 0, 0, prdata, prdata_i);
      if (pslverr_i !== 1'(pslverr)) begin
        report($sformatf("pslverr 0x%03h", paddr_i), 0, 0, 0, pslverr, pslverr_i);
      end
    end
    if (irq_i !== 1'(irq)) report("irq", 0, 0, 0, irq, irq_i);
    if (out_valid_i !== 1'(out_valid)) report("out_valid", 0, 0, 0, out_valid, out_valid_i);
    if (out_frame_start_i !== 1'(frame_start)) begin
      report("frame_start", 0, 0, 0, frame_start, out_frame_start_i);
    end
    for (int k = 0; k < S; k++) begin
      if (out_format_i[k] !== 2'(format[k])) report("format", 0, k, 0, format[k], out_format_i[k]);
    end

    // Data outputs, compared in every clock because they are zero without valid
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < S; k++) begin
        if (out_pilot_i[p][k] !== 1'(pilot[p*SYMBOL_STRIDE+k])) begin
          report("pilot", p, k, 0, pilot[p*SYMBOL_STRIDE+k], out_pilot_i[p][k]);
        end
        for (int j = 0; j < LLR_LANES; j++) begin
          expected_llr  = llr[(p*SYMBOL_STRIDE+k)*LLR_LANES+j];
          expected_hard = hard[p*SYMBOL_STRIDE+k][j];
          if (out_hard_i[p][k][j] !== expected_hard) begin
            report("hard", p, k, j, expected_hard, out_hard_i[p][k][j]);
          end
          if ($signed(
                  out_llr_i[p][k][j]
              ) !== 5'(expected_llr) || expected_llr < -16 || expected_llr > 15) begin
            report("llr", p, k, j, expected_llr, int'($signed(out_llr_i[p][k][j])));
          end
        end
      end
    end
    if (out_valid_i === 1'b1) compared_blocks++;

    check_centre();

    // First mismatching clock and a few after it, then stop
    if (lines != lines_before) begin
      if (mismatch_clocks == 0) first_mismatch = cycle_i;
      mismatch_clocks++;
      fail($sformatf(
           "test %s: %0d mismatches with the bit-exact model in clock %0d",
           test_name,
           lines - lines_before,
           cycle_i
           ));
    end
    if (mismatch_clocks != 0 && (cycle_i >= first_mismatch + EXTRA_CLOCKS || lines >= MAX_LINES)) begin
      $fatal(1, "TEST FAILED: test %s: model mismatches from clock %0d, %0d items in %0d clocks",
             test_name, first_mismatch, lines, mismatch_clocks);
    end
  end

  // ===========================================================================
  // Centre-tap invariant
  // ===========================================================================

  // The active bank and the sequencer state are read from the model, which
  // the comparison above holds equal to the slice in every clock
  // A test that loads a set whose main taps lie off the centre tap ends the
  // check, because the invariant holds for the sets that adaptation reaches
  function automatic void suspend_centre_check(string reason);
    centre_suspended = reason;
  endfunction

  function automatic void check_centre();
    logic [31:0] centre[4];
    real         ratio;
    if (centre_suspended != "") return;
    if (seq_state_e'(wsc_dpi_seq_state(model)) != SEQ_TRACK) return;
    for (int i = 0; i < 4; i++) centre[i] = 32'(wsc_dpi_coef(model, i * T + CENTRE));
    ratio = det_ratio(centre);
    track_clocks++;
    if (ratio < centre_least) centre_least = ratio;
    if (!centre_invariant(centre)) begin
      if (centre_crossings == 0) begin
        first_crossing = cycle_i;
        fail($sformatf(
             "test %s: centre-tap invariant crossed in SEQ_TRACK at clock %0d, |det|^2 over the row powers %.4f, bound 1/%0d",
             test_name, cycle_i, ratio, CENTRE_DET_FACTOR));
      end
      centre_crossings++;
    end
  endfunction

  function automatic void report_centre();
    if (centre_suspended != "") begin
      $display("centre-tap invariant: suspended after %0d clocks in SEQ_TRACK, least ratio %.4f: %s",
               track_clocks, centre_least, centre_suspended);
      return;
    end
    if (track_clocks == 0) return;
    $display("centre-tap invariant: %0d clocks in SEQ_TRACK, least |det|^2 over the row powers %.4f, bound 1/%0d, %0d clocks crossed from clock %0d",
             track_clocks, centre_least, CENTRE_DET_FACTOR, centre_crossings, first_crossing);
  endfunction

endmodule

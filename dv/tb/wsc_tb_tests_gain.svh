// =============================================================================
// wsc_tb_tests_gain.svh: outputs at a wrong gain in tracking
// =============================================================================

  // ===========================================================================
  // Limits
  // ===========================================================================

  // Frames that an output may deliver in SEQ_TRACK with more than
  // GAIN_BAD_BER of its bits wrong. The frame check judges whole received
  // frames, and its report moves the sequencer in the first clocks of the
  // next frame, so the frame in which an output goes wrong is delivered
  // before the report. The frame before it may lie at the edge of the check,
  // where a 16-QAM output can already decide a tenth of its bits wrongly.
  localparam int unsigned GAIN_BAD_FRAMES = 2;
  localparam real         GAIN_BAD_BER = 0.10;

  // A frame with fewer counted bits of an output is not judged, an eighth of
  // the data bits of a 16-QAM frame
  localparam real         GAIN_JUDGED_BITS = 1024.0;

  // A 16-QAM output whose outer levels decide as inner ones has a symbol
  // error rate of 0.75 at the right delay, and a wrong delay or quadrant
  // gives 0.94 or more, so the downstream model accepts alignments up to
  // 0.85 here
  localparam real         GAIN_ALIGN_SER = 0.85;

  localparam int unsigned GAIN_STATE_RING = 4096;

  // ===========================================================================
  // Frames on the port
  // ===========================================================================

  typedef struct {
    longint unsigned first_clock;
    longint unsigned last_clock;
    real             bits_x;
    real             bits_y;
    real             errors_x;
    real             errors_y;
    bit              misaligned;
  } gain_frame_t;

  bit              gain_watching = 1'b0;
  bit              gain_block_seen = 1'b0;
  bit              gain_start_seen = 1'b0;
  longint unsigned gain_block_clock = 0;
  int unsigned     gain_frame_blocks = 0;
  gain_frame_t     gain_open;
  real             gain_before[4];
  gain_frame_t     gain_frames[$];

  // Figures of the downstream model: bits and errors of X, then of Y
  function automatic void gain_figures(output real figures[4]);
    figures[0] = wsc_chan_stat(link_chan, "bits_x");
    figures[1] = wsc_chan_stat(link_chan, "bit_errors_x");
    figures[2] = wsc_chan_stat(link_chan, "bits_y");
    figures[3] = wsc_chan_stat(link_chan, "bit_errors_y");
  endfunction

  function automatic bit gain_misaligned();
    return wsc_chan_stat(link_chan, "aligned") != 0.0 &&
           (wsc_chan_stat(link_chan, "swap") != 0.0 || wsc_chan_stat(link_chan, "quad_x") != 0.0 ||
            wsc_chan_stat(link_chan, "quad_y") != 0.0);
  endfunction

  // The downstream model observes each block at the falling edge, so its
  // figures include the block from the next rising edge on
  always @(negedge clk) begin
    gain_block_seen = gain_watching && out_valid === 1'b1;
    gain_start_seen = gain_block_seen && out_frame_start === 1'b1;
  end

  always @(posedge clk) begin
    if (gain_watching && gain_block_seen) begin : frame_block
      real now[4];
      gain_figures(now);
      if (gain_frame_blocks > 0 && (gain_start_seen || gain_frame_blocks >= 2 * FRAME_BLOCKS)) begin
        gain_open.last_clock = gain_block_clock;
        gain_open.bits_x     = gain_before[0] - gain_open.bits_x;
        gain_open.errors_x   = gain_before[1] - gain_open.errors_x;
        gain_open.bits_y     = gain_before[2] - gain_open.bits_y;
        gain_open.errors_y   = gain_before[3] - gain_open.errors_y;
        gain_open.misaligned = gain_misaligned();
        gain_frames.push_back(gain_open);
        gain_frame_blocks = 0;
      end
      if (gain_frame_blocks == 0) begin
        gain_open.first_clock = cycle - 1;
        gain_open.bits_x      = gain_before[0];
        gain_open.errors_x    = gain_before[1];
        gain_open.bits_y      = gain_before[2];
        gain_open.errors_y    = gain_before[3];
      end
      gain_frame_blocks++;
      gain_block_clock = cycle - 1;
      gain_before = now;
    end
  end

  // ===========================================================================
  // Sequencer states and judged frames
  // ===========================================================================

  // State read from STATUS for every clock up to gain_filled
  int unsigned     gain_state_ring[GAIN_STATE_RING];
  longint unsigned gain_filled = 0;
  int unsigned     gain_state = 0;

  // Judged frames
  int unsigned     gain_reviewed = 0;
  int unsigned     gain_bad = 0;
  int unsigned     gain_stretch = 0;
  int unsigned     gain_x_wrong = 0;
  int              gain_first_bad = -1;

  function automatic string gain_state_name(input int unsigned state);
    seq_state_e value = seq_state_e'(state);
    return value.name();
  endfunction

  function automatic string gain_ber_words(input real errors, input real bits);
    if (bits < GAIN_JUDGED_BITS) return $sformatf("%0.0f bits counted", bits);
    return $sformatf("%0.0f of %0.0f bits wrong (%.2e)", errors, bits, errors / bits);
  endfunction

  // A frame counts as delivered in SEQ_TRACK when the sequencer was in
  // SEQ_TRACK for at least half of the clocks in which its blocks entered
  // the slice, L clocks before they left it. In SEQ_TRACK a frame is bad when
  // an output has more than GAIN_BAD_BER of its bits wrong, when the
  // downstream model finds an output exchanged or turned, or when the model
  // cannot align past the first two frames of a stay.
  function automatic void gain_review();
    while (gain_reviewed < gain_frames.size() &&
           gain_frames[gain_reviewed].last_clock <= gain_filled + L) begin : review
      gain_frame_t     frame = gain_frames[gain_reviewed];
      longint unsigned first = (frame.first_clock > L) ? frame.first_clock - L : 0;
      longint unsigned last = frame.last_clock - L;
      int unsigned     tracked = 0;
      bit              tracking;
      bit              judged;
      bit              bad;
      real             ber_x;
      real             ber_y;
      string           where = "SEQ_TRACK";
      string           verdict = "";

      for (longint unsigned c = first; c <= last; c++) begin
        if (gain_state_ring[c%GAIN_STATE_RING] == int'(SEQ_TRACK)) tracked++;
      end
      tracking = 2 * tracked >= last - first + 1;
      judged = frame.bits_x >= GAIN_JUDGED_BITS && frame.bits_y >= GAIN_JUDGED_BITS;
      ber_x = judged ? frame.errors_x / frame.bits_x : 0.0;
      ber_y = judged ? frame.errors_y / frame.bits_y : 0.0;
      if (judged && ber_x > GAIN_BAD_BER) gain_x_wrong++;

      gain_stretch = tracking ? gain_stretch + 1 : 0;
      bad = tracking && ((judged && (ber_x > GAIN_BAD_BER || ber_y > GAIN_BAD_BER)) ||
                         frame.misaligned || (!judged && gain_stretch > 2));
      if (!tracking) begin
        where = {"outside SEQ_TRACK, ends in ",
                 gain_state_name(gain_state_ring[last%GAIN_STATE_RING])};
      end
      if (bad) begin
        gain_bad++;
        if (gain_first_bad < 0) gain_first_bad = int'(gain_reviewed);
        verdict = ", BAD";
        if (frame.misaligned) verdict = ", BAD (output exchanged or turned)";
      end

      note($sformatf("frame %0d on the port from clock %0d, %s: X %s, Y %s%s", gain_reviewed,
                     frame.first_clock, where, gain_ber_words(frame.errors_x, frame.bits_x),
                     gain_ber_words(frame.errors_y, frame.bits_y), verdict));
      gain_reviewed++;
    end
  endfunction

  // The state read in this clock stands for every clock since the last read
  function automatic void gain_fill(input int unsigned state);
    for (longint unsigned c = gain_filled + 1; c <= cycle; c++) begin
      gain_state_ring[c%GAIN_STATE_RING] = state;
    end
    gain_filled = cycle;
  endfunction

  // ===========================================================================
  // Watch
  // ===========================================================================

  // Response at the carrier of tap row r to input c, the sum over the taps,
  // against unity
  function automatic real gain_response(input logic [31:0] words[], input int unsigned r,
                                        input int unsigned c);
    real re = 0.0;
    real im = 0.0;
    for (int unsigned t = 0; t < T; t++) begin
      re += real'(coef_field(words[(2*r+c)*T+t][11:0]));
      im += real'(coef_field(words[(2*r+c)*T+t][27:16]));
    end
    return $sqrt(re * re + im * im) / COEF_UNITY;
  endfunction

  task automatic gain_read_set();
    logic [31:0] words[];
    logic [31:0] wrong;
    logic [31:0] unlock;
    logic [31:0] pilots;
    snapshot_set(words);
    rd(REG_CNT_WRONG, wrong);
    rd(REG_CNT_UNLOCK, unlock);
    rd(REG_PILOT_STAT, pilots);
    note($sformatf({"clock %0d, %s: taps at the carrier, output X %.2f to X and %.2f to Y, ",
                    "output Y %.2f to X and %.2f to Y; CNT_WRONG %0d, CNT_UNLOCK %0d, %s"}, cycle,
                   gain_state_name(gain_state), gain_response(words, 0, 0),
                   gain_response(words, 0, 1), gain_response(words, 1, 0),
                   gain_response(words, 1, 1), wrong, unlock, pilot_words(pilots)));
  endtask

  // Starts the frame records on a running link
  function automatic void gain_start();
    wsc_chan_config(link_chan, "align_max_ser", GAIN_ALIGN_SER);
    gain_frames.delete();
    gain_figures(gain_before);
    gain_frame_blocks = 0;
    gain_reviewed = 0;
    gain_bad = 0;
    gain_stretch = 0;
    gain_x_wrong = 0;
    gain_first_bad = -1;
    gain_state = int'(SEQ_IDLE);
    gain_filled = cycle;
    foreach (gain_state_ring[i]) gain_state_ring[i] = int'(SEQ_IDLE);
    gain_watching = 1'b1;
  endfunction

  // Reads STATUS back to back for the given blocks, or with until_track
  // until the sequencer reads SEQ_TRACK. Every move of the sequencer is
  // noted, and every entry to SEQ_TRACK realigns the downstream model,
  // because a new acquisition may have moved the outputs. Once a frame it
  // reads the taps, counters and pilot state.
  task automatic gain_watch(input longint unsigned blocks, input bit until_track,
                            output bit tracking);
    longint unsigned limit = u_src.blocks_sent + blocks;
    longint unsigned next_read = u_src.blocks_sent;
    logic [31:0]     data;
    int unsigned     state;

    tracking = 1'b0;
    while (u_src.blocks_sent < limit && !(until_track && tracking)) begin
      rd(REG_STATUS, data);
      state = int'((data >> STATUS_SEQ_SHIFT) & 32'hF);
      gain_fill(state);
      if (state != gain_state) begin
        note($sformatf("clock %0d: %s to %s", cycle, gain_state_name(gain_state),
                       gain_state_name(state)));
        if (state == int'(SEQ_TRACK)) wsc_chan_config(link_chan, "realign", 0.0);
        gain_state = state;
      end
      if (u_src.blocks_sent >= next_read) begin
        gain_read_set();
        next_read += FRAME_BLOCKS;
      end
      gain_review();
      tracking = state == int'(SEQ_TRACK);
    end
  endtask

  // ===========================================================================
  // gain_staged
  // ===========================================================================

  // 16-QAM on the identity channel at its BER 1e-3 SNR, with the centre tap
  // of M00 staged at 0.59 of unity, below the two thirds at which the outer
  // levels of X decide as inner ones. The sequencer runs through its short
  // states with adaptation off, and the slice must not deliver X in
  // SEQ_TRACK: either the pilots report wrong data in SEQ_HUNT, or MDDA,
  // turned on in SEQ_TRACK, pulls the gain of X further down and the frame
  // check reports it within GAIN_BAD_FRAMES frames.
  localparam logic [31:0] GAIN_STAGED_X = 32'd604;

  task automatic test_gain_staged();
    int unsigned centre = (T - 1) / 2;
    logic [31:0] wrong;
    link_t       link;
    bit          tracking;

    start_test();
    link        = link_default();
    link.format = 1;
    link.snr_db = snr_for_ber(1, 1.0e-3);
    link_start(link);
    gain_start();

    wr(REG_CTRL, 32'h4);
    wr(REG_FREQ, 32'h0000_4640);
    wr(REG_FORMAT, 32'h1);
    wr(REG_FLS, 32'h0);
    wr(REG_ACQ_CMA, 32'h0002_0002);
    commit_next();
    wr(REG_ACQ_DPC, 32'h0002_0002);
    wr(REG_ACQ_HUNT, 32'h0042_FFFF);
    commit_next();
    for (int i = 0; i < COEF_WORDS; i++) begin
      logic [31:0] word = 32'h0;
      if (i == centre) word = GAIN_STAGED_X;
      if (i == 3 * T + centre) word = 32'h0000_0400;
      wr(REG_COEF_STAGE + 12'(4 * i), word);
    end
    wr(REG_COEF_CMD, 32'h1);
    note($sformatf("COEF_CMD.LOAD of M00 %0d and M11 1024 in clock %0d", GAIN_STAGED_X, cycle - 1));
    wsc_chan_config(link_chan, "realign", 0.0);
    expect_reg(REG_CNT_WRONG, 32'h0, '1, "no wrong data before the pilots lock");

    // Adaptation goes on in SEQ_TRACK, or after the wait if the slice never
    // gets there
    gain_watch(16 * FRAME_BLOCKS, 1'b1, tracking);
    if (!tracking) note("no SEQ_TRACK within 16 frames; adaptation is turned on in this state");
    wr(REG_CTRL, 32'h6);
    note($sformatf("CTRL 0x6 in clock %0d", cycle - 1));
    gain_watch(10 * FRAME_BLOCKS, 1'b0, tracking);

    rd(REG_CNT_WRONG, wrong);
    note($sformatf({"%0d frames judged, %0d bad frames in SEQ_TRACK (first: frame %0d), ",
                    "%0d frames with more than %.0f%% of the bits of X wrong, CNT_WRONG %0d"},
                   gain_reviewed, gain_bad, gain_first_bad, gain_x_wrong, 100.0 * GAIN_BAD_BER,
                   wrong));
    check(gain_x_wrong > 0, $sformatf(
          "the staged gain left no judged frame with more than %.2f of the bits of X wrong",
          GAIN_BAD_BER));
    check(wrong != 0, "no WRONG event for output X at a wrong gain");
    check(gain_bad <= GAIN_BAD_FRAMES, $sformatf(
          "%0d bad frames delivered in SEQ_TRACK (first: frame %0d), limit %0d", gain_bad,
          gain_first_bad, GAIN_BAD_FRAMES));
    gain_watching = 1'b0;
    link_stop();
  endtask

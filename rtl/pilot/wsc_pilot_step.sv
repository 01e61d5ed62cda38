// =============================================================================
// wsc_pilot_step.sv: lane exchange, quadrant correction and pilot marking
// =============================================================================

`include "wsc_assert.svh"

module wsc_pilot_step
  import wsc_pkg::*;
  import wsc_pilot_pkg::*;
  import wsc_pilot_table_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    // Only the slip count of the configuration is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  valid_i,
    input  xsym_t        [    NUM_POL-1:0][S-1:0] sym_i,
    input  xtag_t                                 tag_i,
    input  logic         [FRAME_SYM_W-1:0]        index_next_i,
    input  logic                                  lock_i,
    input  logic                                  swap_i,
    input  logic         [FRAME_SYM_W-1:0]        align_i,
    output logic                                  zp_valid_o,
    output xsym_t        [    NUM_POL-1:0][S-1:0] zp_sym_o,
    output xtag_t                                 zp_tag_o,
    output logic         [    NUM_POL-1:0][S-1:0] zp_pilot_o,
    output frame_align_t                          frame_align_o,
    output logic                                  ev_slip_o,
    output logic         [    NUM_POL-1:0][  1:0] quadrant_o,
    output logic                                  number_valid_o,
    output logic         [FRAME_NUM_W-1:0]        frame_num_o,
    output logic                                  check_valid_o,
    output logic                                  check_clear_o,
    output logic                                  check_start_o,
    output logic                                  check_resolved_o,
    output logic                                  check_pilot_o,
    output xsym_t        [    NUM_POL-1:0]        check_sym_o,
    output logic         [    NUM_POL-1:0][  1:0] check_rot_o,
    output logic         [            1:0]        check_errors_o,
    output logic                                  check_first_o,
    output format_e                               check_format_first_o,
    output format_e                               check_format_before_o,
    output format_e                               check_format_pilot_o,
    output format_e                               check_format_last_o
);

  localparam int unsigned SLOT_W = (S > 1) ? $clog2(S) : 1;
  localparam int unsigned PERIOD_W = FRAME_SYM_W - PILOT_POS_W;
  localparam int unsigned FRAME_BLOCKS = frame_blocks(S);
  localparam logic [PILOT_IDX_W-1:0] PILOT_SYNC_LAST = PILOT_IDX_W'(SYNC_PILOTS - 1);
  localparam logic [PILOT_IDX_W-1:0] PILOT_NUMBER_FIRST = PILOT_IDX_W'(SYNC_PILOTS);
  localparam logic [PILOT_IDX_W-1:0] PILOT_NUMBER_LAST =
      PILOT_IDX_W'(SYNC_PILOTS + NUMBER_PILOTS - 1);
  localparam logic [FRAME_POS_W-1:0] POS_MASK = FRAME_POS_W'(FRAME_BLOCKS - 1);
  localparam logic signed [X_W-1:0] X_MIN = -(2 ** (X_W - 1));

  typedef logic [FRAME_NUM_W-1:0] number_t;

  // ===========================================================================
  // Pilot position of the next block
  // ===========================================================================

  // Worked out one clock ahead from the hunt state, so that the pilot step
  // itself only selects, compares and rotates.

  logic lock_q;
  logic swap_q;
  logic here_q;
  logic [SLOT_W-1:0] slot_q;
  logic [S-1:0] pick_q;
  logic [S-1:0] later_q;
  logic [PILOT_IDX_W-1:0] pilot_q;
  quadrant_t [NUM_POL-1:0] expect_q;
  logic known_q;

  logic here_d;
  logic [SLOT_W-1:0] slot_d;
  logic [S-1:0] pick_d;
  logic [S-1:0] later_d;
  logic [PILOT_IDX_W-1:0] pilot_d;
  quadrant_t [NUM_POL-1:0] expect_d;

  // The slot is also kept decoded, one-hot for the pilot pick and as the
  // lanes after the pilot, because the binary select reaches too many lanes
  // on the path of the late correction.
  always_comb begin
    here_d = lock_i && (align_i[PILOT_POS_W-1:0] >> SLOT_W) ==
        (index_next_i[PILOT_POS_W-1:0] >> SLOT_W);
    slot_d = SLOT_W'(align_i[PILOT_POS_W-1:0]);
    for (int i = 0; i < S; i++) begin
      pick_d[i]  = int'(slot_d) == i;
      later_d[i] = here_d && i > int'(slot_d);
    end
    pilot_d = PILOT_IDX_W'(index_next_i[FRAME_SYM_W-1:PILOT_POS_W] -
                           align_i[FRAME_SYM_W-1:PILOT_POS_W] + PERIOD_W'(SYNC_PILOTS - 1));
    expect_d[0] = PILOT_QUAD_X[2*pilot_d+:2];
    expect_d[1] = PILOT_QUAD_Y[2*pilot_d+:2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q   <= 1'b0;
      swap_q   <= 1'b0;
      here_q   <= 1'b0;
      slot_q   <= '0;
      pick_q   <= S'(1);
      later_q  <= '0;
      pilot_q  <= '0;
      expect_q <= '0;
      known_q  <= 1'b0;
    end else if (clear_i) begin
      lock_q   <= 1'b0;
      swap_q   <= 1'b0;
      here_q   <= 1'b0;
      slot_q   <= '0;
      pick_q   <= S'(1);
      later_q  <= '0;
      pilot_q  <= '0;
      expect_q <= '0;
      known_q  <= 1'b0;
    end else begin
      lock_q   <= lock_i;
      swap_q   <= swap_i;
      here_q   <= here_d;
      slot_q   <= slot_d;
      pick_q   <= pick_d;
      later_q  <= later_d;
      pilot_q  <= pilot_d;
      expect_q <= expect_d;
      known_q  <= pilot_d < PILOT_NUMBER_FIRST || pilot_d > PILOT_NUMBER_LAST;
    end
  end

  // ===========================================================================
  // Lock held back behind a delay change
  // ===========================================================================

  // The hunt state of the last clock does not yet hold the move of a delay
  // change worked here in the last three clocks, so those blocks and this
  // one are worked without lock rather than at stale pilot positions.
  localparam int unsigned HUNT_LAG = 3;

  logic [HUNT_LAG-1:0] changed_d, changed_q;
  logic changed;
  logic lock_now;
  logic swap_now;

  assign changed  = valid_i && delay_change(tag_i.delay);
  assign lock_now = lock_q && !changed && changed_q == '0;
  assign swap_now = swap_q && lock_now;
  assign changed_d = {changed_q[HUNT_LAG-2:0], changed};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_q <= '0;
    end else if (clear_i) begin
      changed_q <= '0;
    end else begin
      changed_q <= changed_d;
    end
  end

  // ===========================================================================
  // Lane exchange and pilot symbols
  // ===========================================================================

  xsym_t [NUM_POL-1:0][S-1:0] lane;
  xsym_t [NUM_POL-1:0][S-1:0] locked_lane;
  xsym_t [NUM_POL-1:0] pilot_sym;
  logic [NUM_POL-1:0][1:0] pilot_sign;
  quadrant_t [NUM_POL-1:0] pilot_quadrant;

  // Sign bits of the pilot, picked before the lane exchange
  always_comb begin
    pilot_sign = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < S; i++) begin
        pilot_sign[p] |= {2{pick_q[i]}} & {sym_i[p][i].im[X_W-1], sym_i[p][i].re[X_W-1]};
      end
    end
  end

  // Where the lanes are worked under lock the exchange is swap_q, which is
  // a register. The late hold-back of the lock after a delay change then
  // only chooses between the worked and the plain block.
  always_comb begin
    for (int o = 0; o < NUM_POL; o++) begin
      lane[o]           = sym_i[o^int'(swap_now)];
      locked_lane[o]    = sym_i[o^int'(swap_q)];
      pilot_sym[o]      = lane[o][slot_q];
      pilot_quadrant[o] = {pilot_sign[o^int'(swap_q)][1], ^pilot_sign[o^int'(swap_q)]};
    end
  end

  // ===========================================================================
  // Restart, quadrant resolution, cycle slip and frame number
  // ===========================================================================

  quadrant_t [NUM_POL-1:0] correction_d, correction_q;
  logic [NUM_POL-1:0] resolved_d, resolved_q;
  quadrant_t [NUM_POL-1:0] run_value_d, run_value_q;
  pilot_count_t [NUM_POL-1:0] run_length_d, run_length_q;
  quadrant_t slip_value_d, slip_value_q;
  pilot_count_t slip_length_d, slip_length_q;
  logic last_lock_d, last_lock_q;
  logic last_swap_d, last_swap_q;
  logic decoding_d, decoding_q;
  number_t word_d, word_q;
  quadrant_t [NUM_POL-1:0] last_quad_d, last_quad_q;
  number_t prev_word_d, prev_word_q;
  logic prev_ok_d, prev_ok_q;
  number_t frame_num_d, frame_num_q;
  logic number_valid_d, number_valid_q;

  quadrant_t [NUM_POL-1:0] correction_before;
  logic [NUM_POL-1:0] resolved_before;
  quadrant_t [NUM_POL-1:0] offset;
  quadrant_t [NUM_POL-1:0] delta;
  quadrant_t [NUM_POL-1:0] number_step;
  logic restart;
  logic swap_change;
  logic start;
  logic ev_slip;
  logic [1:0] errors;

  always_comb begin
    correction_d   = correction_q;
    resolved_d     = resolved_q;
    run_value_d    = run_value_q;
    run_length_d   = run_length_q;
    slip_value_d   = slip_value_q;
    slip_length_d  = slip_length_q;
    last_lock_d    = last_lock_q;
    last_swap_d    = last_swap_q;
    decoding_d     = decoding_q;
    word_d         = word_q;
    last_quad_d    = last_quad_q;
    prev_word_d    = prev_word_q;
    prev_ok_d      = prev_ok_q;
    frame_num_d    = frame_num_q;
    number_valid_d = number_valid_q;

    restart        = 1'b0;
    swap_change    = 1'b0;
    start          = 1'b0;
    ev_slip        = 1'b0;
    errors         = '0;
    offset         = '0;
    delta          = '0;
    number_step    = '0;

    if (!lock_now) begin
      correction_d   = '0;
      resolved_d     = '0;
      run_length_d   = '0;
      slip_length_d  = '0;
      decoding_d     = 1'b0;
      word_d         = '0;
      last_quad_d    = '0;
      prev_word_d    = '0;
      prev_ok_d      = 1'b0;
      number_valid_d = 1'b0;
    end else if (valid_i) begin
      // Restart before the block's own pilot
      swap_change = swap_now != last_swap_q;
      restart     = tag_i.delay.op || !last_lock_q || swap_change;
      if (swap_change) begin
        correction_d = {correction_q[0], correction_q[1]};
        decoding_d   = 1'b0;
        word_d       = '0;
        last_quad_d  = '0;
        prev_word_d  = '0;
        prev_ok_d    = 1'b0;
      end
      if (restart) begin
        resolved_d    = '0;
        run_length_d  = '0;
        slip_length_d = '0;
      end

      start = here_q && pilot_q == '0;
      if (start) begin
        frame_num_d = frame_num_q + number_t'(1);
      end

      if (here_q && known_q) begin
        for (int o = 0; o < NUM_POL; o++) begin
          offset[o] = expect_q[o] - pilot_quadrant[o];
          delta[o]  = offset[o] - correction_d[o];
          if (resolved_d[o] && delta[o] != '0) begin
            errors = errors + 2'd1;
          end
        end
      end
    end

    correction_before = correction_d;
    resolved_before   = resolved_d;

    if (lock_now && valid_i && here_q && known_q) begin
      // Common cycle slip
      if (resolved_before == '1) begin
        if (delta[0] == delta[1] && delta[0] != '0) begin
          if (slip_length_d != '0 && delta[0] == slip_value_q) begin
            slip_length_d = count_up(slip_length_d);
          end else begin
            slip_value_d  = delta[0];
            slip_length_d = pilot_count_t'(1);
          end
          if (slip_length_d >= at_least_one(cfg_i.pilot_slip_pilots)) begin
            correction_d  = offset;
            slip_length_d = '0;
            ev_slip       = 1'b1;
          end
        end else begin
          slip_length_d = '0;
        end
      end

      // Quadrant resolution per polarization
      for (int o = 0; o < NUM_POL; o++) begin
        if (!resolved_before[o]) begin
          if (run_length_d[o] != '0 && offset[o] == run_value_q[o]) begin
            run_length_d[o] = count_up(run_length_d[o]);
          end else begin
            run_value_d[o]  = offset[o];
            run_length_d[o] = pilot_count_t'(1);
          end
          if (run_length_d[o] >= at_least_one(cfg_i.pilot_slip_pilots)) begin
            correction_d[o] = offset[o];
            resolved_d[o]   = 1'b1;
            run_length_d[o] = '0;
          end
        end
      end
    end

    if (lock_now && valid_i && here_q) begin
      // Frame number, differentially on pilots 8 to 15
      if (pilot_q == PILOT_SYNC_LAST) begin
        last_quad_d = pilot_quadrant;
        word_d      = '0;
        decoding_d  = 1'b1;
      end else if (pilot_q >= PILOT_NUMBER_FIRST && pilot_q <= PILOT_NUMBER_LAST && decoding_d) begin
        for (int o = 0; o < NUM_POL; o++) begin
          number_step[o] = pilot_quadrant[o] - last_quad_d[o];
        end
        if (number_step[0][0] || number_step[1][0]) begin
          decoding_d = 1'b0;
        end else begin
          for (int o = 0; o < NUM_POL; o++) begin
            word_d[2*(int'(pilot_q)-SYNC_PILOTS)+o] = number_step[o][1];
          end
        end
        last_quad_d = pilot_quadrant;
      end

      if (pilot_q == PILOT_NUMBER_LAST) begin
        if (decoding_d) begin
          if (prev_ok_d && word_d == prev_word_d + number_t'(1)) begin
            frame_num_d    = word_d;
            number_valid_d = 1'b1;
          end
          prev_word_d = word_d;
          prev_ok_d   = 1'b1;
        end else begin
          prev_ok_d = 1'b0;
        end
        decoding_d = 1'b0;
      end
    end

    if (valid_i) begin
      last_lock_d = lock_now;
      last_swap_d = swap_now;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      correction_q   <= '0;
      resolved_q     <= '0;
      run_value_q    <= '0;
      run_length_q   <= '0;
      slip_value_q   <= '0;
      slip_length_q  <= '0;
      last_lock_q    <= 1'b0;
      last_swap_q    <= 1'b0;
      decoding_q     <= 1'b0;
      word_q         <= '0;
      last_quad_q    <= '0;
      prev_word_q    <= '0;
      prev_ok_q      <= 1'b0;
      frame_num_q    <= '0;
      number_valid_q <= 1'b0;
    end else if (clear_i) begin
      correction_q   <= '0;
      resolved_q     <= '0;
      run_value_q    <= '0;
      run_length_q   <= '0;
      slip_value_q   <= '0;
      slip_length_q  <= '0;
      last_lock_q    <= 1'b0;
      last_swap_q    <= 1'b0;
      decoding_q     <= 1'b0;
      word_q         <= '0;
      last_quad_q    <= '0;
      prev_word_q    <= '0;
      prev_ok_q      <= 1'b0;
      frame_num_q    <= '0;
      number_valid_q <= 1'b0;
    end else begin
      correction_q   <= correction_d;
      resolved_q     <= resolved_d;
      run_value_q    <= run_value_d;
      run_length_q   <= run_length_d;
      slip_value_q   <= slip_value_d;
      slip_length_q  <= slip_length_d;
      last_lock_q    <= last_lock_d;
      last_swap_q    <= last_swap_d;
      decoding_q     <= decoding_d;
      word_q         <= word_d;
      last_quad_q    <= last_quad_d;
      prev_word_q    <= prev_word_d;
      prev_ok_q      <= prev_ok_d;
      frame_num_q    <= frame_num_d;
      number_valid_q <= number_valid_d;
    end
  end

  // ===========================================================================
  // Corrected block, pilot flags and frame alignment
  // ===========================================================================

  logic zp_valid_d, zp_valid_q;
  xsym_t [NUM_POL-1:0][S-1:0] zp_sym_d, zp_sym_q;
  xtag_t zp_tag_d, zp_tag_q;
  logic [NUM_POL-1:0][S-1:0] zp_pilot_d, zp_pilot_q;
  frame_align_t frame_align_d, frame_align_q;
  logic ev_slip_q;

  // Negated lanes are formed before the correction is known, so that the
  // rotation behind the late correction is a plain select
  (* keep *) xsym_t [NUM_POL-1:0][S-1:0] lane_negated;

  always_comb begin
    for (int o = 0; o < NUM_POL; o++) begin
      for (int i = 0; i < S; i++) begin
        lane_negated[o][i].re = -locked_lane[o][i].re;
        lane_negated[o][i].im = -locked_lane[o][i].im;
      end
    end
  end

  function automatic xsym_t rotate_select(xsym_t z, xsym_t negated, quadrant_t n);
    xsym_t r;
    unique case (n)
      2'd0:    r = z;
      2'd1:    r = '{re: negated.im, im: z.re};
      2'd2:    r = negated;
      default: r = '{re: z.im, im: negated.re};
    endcase
    return r;
  endfunction

  always_comb begin
    zp_valid_d    = valid_i;
    zp_sym_d      = '0;
    zp_tag_d      = '0;
    zp_pilot_d    = '0;
    frame_align_d = '0;
    if (valid_i) begin
      zp_tag_d = tag_i;
      if (lock_now) begin
        zp_tag_d.tag.frame_start = start;
        for (int o = 0; o < NUM_POL; o++) begin
          for (int i = 0; i < S; i++) begin
            if (later_q[i]) begin
              zp_sym_d[o][i] = rotate_select(locked_lane[o][i], lane_negated[o][i],
                                             correction_d[o]);
            end else begin
              zp_sym_d[o][i] = rotate_select(locked_lane[o][i], lane_negated[o][i],
                                             correction_before[o]);
            end
          end
          if (here_q) begin
            zp_pilot_d[o][slot_q] = 1'b1;
          end
        end
        if (start && number_valid_q) begin
          frame_align_d.valid = 1'b1;
          frame_align_d.pos_delta = (FRAME_POS_W'(0) - tag_i.tag.frame_pos) & POS_MASK;
          frame_align_d.num_delta = frame_num_q + number_t'(1) - tag_i.tag.frame_num -
              number_t'(tag_i.tag.frame_pos != '0);
          frame_align_d.lane = LANE_W'(slot_q);
        end
      end else begin
        zp_sym_d = sym_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zp_valid_q    <= 1'b0;
      zp_tag_q      <= '0;
      zp_pilot_q    <= '0;
      frame_align_q <= '0;
      ev_slip_q     <= 1'b0;
    end else if (clear_i) begin
      zp_valid_q    <= 1'b0;
      zp_tag_q      <= '0;
      zp_pilot_q    <= '0;
      frame_align_q <= '0;
      ev_slip_q     <= 1'b0;
    end else begin
      zp_valid_q    <= zp_valid_d;
      zp_tag_q      <= zp_tag_d;
      zp_pilot_q    <= zp_pilot_d;
      frame_align_q <= frame_align_d;
      ev_slip_q     <= ev_slip;
    end
  end

  always_ff @(posedge clk_i) begin
    zp_sym_q <= zp_sym_d;
  end

  assign zp_valid_o     = zp_valid_q;
  assign zp_sym_o       = zp_sym_q;
  assign zp_tag_o       = zp_tag_q;
  assign zp_pilot_o     = zp_pilot_q;
  assign frame_align_o  = frame_align_q;
  assign ev_slip_o      = ev_slip_q;
  assign quadrant_o     = correction_q;
  assign number_valid_o = number_valid_q;
  assign frame_num_o    = frame_num_q;

  // ===========================================================================
  // Frame check inputs
  // ===========================================================================

  logic check_valid_q;
  logic check_clear_q;
  logic check_start_q;
  logic check_resolved_q;
  logic check_pilot_q;
  xsym_t [NUM_POL-1:0] check_sym_q;
  logic [NUM_POL-1:0][1:0] check_rot_q;
  logic [1:0] check_errors_q;
  logic check_first_q;
  format_e check_format_first_q;
  format_e check_format_before_q;
  format_e check_format_pilot_q;
  format_e check_format_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q    <= 1'b0;
      check_clear_q    <= 1'b0;
      check_start_q    <= 1'b0;
      check_resolved_q <= 1'b0;
      check_pilot_q    <= 1'b0;
      check_rot_q      <= '0;
      check_errors_q   <= '0;
    end else if (clear_i) begin
      check_valid_q    <= 1'b0;
      check_clear_q    <= 1'b0;
      check_start_q    <= 1'b0;
      check_resolved_q <= 1'b0;
      check_pilot_q    <= 1'b0;
      check_rot_q      <= '0;
      check_errors_q   <= '0;
    end else begin
      check_valid_q    <= valid_i;
      check_clear_q    <= valid_i && (!lock_now || restart);
      check_start_q    <= start;
      check_resolved_q <= resolved_before == '1;
      check_pilot_q    <= valid_i && lock_now && here_q && known_q;
      for (int o = 0; o < NUM_POL; o++) begin
        check_rot_q[o] <= correction_before[o] - expect_q[o];
      end
      check_errors_q <= errors;
    end
  end

  // Formats of the symbols around the pilot, for the window of the check
  always_ff @(posedge clk_i) begin
    check_first_q          <= slot_q == '0;
    check_format_first_q   <= symbol_format(tag_i.tag, 0);
    check_format_before_q  <= symbol_format(tag_i.tag, (int'(slot_q) + S - 1) % S);
    check_format_pilot_q   <= symbol_format(tag_i.tag, int'(slot_q));
    check_format_last_q    <= symbol_format(tag_i.tag, S - 1);
  end

  always_ff @(posedge clk_i) begin
    check_sym_q <= pilot_sym;
  end

  assign check_valid_o    = check_valid_q;
  assign check_clear_o    = check_clear_q;
  assign check_start_o    = check_start_q;
  assign check_resolved_o = check_resolved_q;
  assign check_pilot_o    = check_pilot_q;
  assign check_sym_o      = check_sym_q;
  assign check_rot_o      = check_rot_q;
  assign check_errors_o   = check_errors_q;
  assign check_first_o    = check_first_q;
  assign check_format_first_o  = check_format_first_q;
  assign check_format_before_o = check_format_before_q;
  assign check_format_pilot_o  = check_format_pilot_q;
  assign check_format_last_o   = check_format_last_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic symmetric_input;

  always_comb begin
    symmetric_input = 1'b1;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < S; i++) begin
        if (sym_i[p][i].re == X_MIN || sym_i[p][i].im == X_MIN) begin
          symmetric_input = 1'b0;
        end
      end
    end
  end

  `WSC_ASSERT_STATIC(s_symbols, S <= PILOT_SPACING && (PILOT_SPACING % S) == 0)
  `WSC_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `WSC_ASSERT(a_input_known, valid_i |-> !$isunknown({sym_i, tag_i}), clk_i, rst_ni)
  `WSC_ASSERT(a_symmetric_input, valid_i |-> symmetric_input, clk_i, rst_ni)
  `WSC_ASSERT(a_swap_needs_lock, swap_q |-> lock_q, clk_i, rst_ni)
  `WSC_ASSERT(a_pick_is_slot, pick_q == S'(1) << slot_q, clk_i, rst_ni)
  `WSC_ASSERT(a_later_after_slot, later_q == (here_q ? ~((S'(2) << slot_q) - S'(1)) : '0), clk_i,
              rst_ni)
  `WSC_ASSERT(a_locked_lane, lock_now |-> locked_lane == lane, clk_i, rst_ni)
  `WSC_ASSERT(a_pilot_quadrant,
              lock_now |-> pilot_quadrant == {quadrant_of(pilot_sym[1]), quadrant_of(pilot_sym[0])},
              clk_i, rst_ni)
  `WSC_ASSERT(
      a_quiet_output,
      !zp_valid_q |-> (zp_sym_q == '0 && zp_pilot_q == '0 && zp_tag_q == '0 && frame_align_q == '0),
      clk_i, rst_ni)
  `WSC_ASSERT(a_one_pilot, zp_pilot_q[0] == zp_pilot_q[1] && $countones(zp_pilot_q[0]) <= 1, clk_i,
              rst_ni)
  `WSC_ASSERT(a_align_at_start, frame_align_q.valid |-> zp_tag_q.tag.frame_start, clk_i, rst_ni)
  `WSC_ASSERT(a_align_range, {1'b0, frame_align_q.pos_delta} < (FRAME_POS_W + 1)'(FRAME_BLOCKS),
              clk_i, rst_ni)
  `WSC_ASSERT(a_start_on_pilot, start |-> lock_now && here_q && pilot_q == '0, clk_i, rst_ni)
  `WSC_ASSERT_STATIC(s_frame_blocks_power_of_two, (FRAME_BLOCKS & (FRAME_BLOCKS - 1)) == 0)
  `WSC_ASSERT(a_resolved_when_locked, !lock_now |=> resolved_q == '0, clk_i, rst_ni)
  `WSC_ASSERT(a_no_lock_behind_change, (changed || changed_q != '0) |-> !lock_now && !swap_now,
              clk_i, rst_ni)
  `WSC_ASSERT(a_restart_on_report, valid_i && lock_now && tag_i.delay.op |-> restart, clk_i,
              rst_ni)

endmodule

// =============================================================================
// wsc_mon_snr.sv: SNR monitor and automatic LLR scale
// =============================================================================

`include "wsc_assert.svh"

module wsc_mon_snr
  import wsc_pkg::*;
  import wsc_mon_tables_pkg::*;
  import wsc_mon_arith_pkg::MON_LOG_IN_W;
  import wsc_mon_arith_pkg::log_parts_t;
  import wsc_mon_arith_pkg::log_parts;
  import wsc_mon_arith_pkg::log_value;
  import wsc_arith_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Blocks entering the demapper
    input logic                           z_valid_i,
    input xsym_t   [NUM_POL-1:0][S-1:0]   z_sym_i,
    // Only the formats of the tag are read
    /* verilator lint_off UNUSEDSIGNAL */
    input blk_tag_t                       z_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [3:0] window_i,

    output logic [APB_DATA_W-1:0]                  snr_word_o,
    output logic                                                   scale_valid_o,
    output logic [NUM_FORMATS-1:0][NUM_POL-1:0][LLR_SCALE_W-1:0] scale_o
);

  localparam int unsigned MON_SYMBOLS = NUM_SELECTED;
  localparam int unsigned DIMS = 2 * MON_SYMBOLS;
  localparam int unsigned ERROR_W = Z_W + 1;
  localparam int unsigned SQUARE_W = 2 * Z_W;
  localparam int unsigned LEVEL_POWER_W = 15;
  localparam int unsigned BLOCK_W = SQUARE_W + 3;
  localparam int unsigned TOTAL_W = 40;
  localparam int unsigned WINDOW_COUNT_W = 13;
  localparam int unsigned LOG_W = 12;

  // Demapper level spacing per format
  localparam int unsigned SPACING[3] = '{91, 40, 20};

  // ===========================================================================
  // Decisions
  // ===========================================================================

  typedef logic [NUM_POL-1:0][DIMS-1:0][Z_W-1:0] errors_t;
  typedef logic [NUM_POL-1:0][DIMS-1:0][2:0] levels_t;

  function automatic logic [Z_W-1:0] spacing_times(format_e format, int unsigned n);
    unique case (format)
      FMT_QPSK:  return Z_W'(SPACING[0] * n);
      FMT_QAM16: return Z_W'(SPACING[1] * n);
      default:   return Z_W'(SPACING[2] * n);
    endcase
  endfunction

  // |y| reaches the constant bound, from y itself with both signs of the
  // bound, so that no magnitude stands before the compare
  function automatic logic reaches(logic signed [Z_W-1:0] y, logic [Z_W-1:0] bound);
    return ($signed({y[Z_W-1], y}) >= $signed({1'b0, bound}))
        || ($signed({y[Z_W-1], y}) <= -$signed({1'b0, bound}));
  endfunction

  // Bounds reached by |y|: 2A of 16-QAM, and 2A, 4A and 6A of 64-QAM
  typedef logic [3:0] reach_t;

  function automatic reach_t reach_of(logic signed [Z_W-1:0] y);
    reach_t reach;
    reach[0] = reaches(y, spacing_times(FMT_QAM16, 2));
    reach[1] = reaches(y, spacing_times(FMT_QAM64, 2));
    reach[2] = reaches(y, spacing_times(FMT_QAM64, 4));
    reach[3] = reaches(y, spacing_times(FMT_QAM64, 6));
    return reach;
  endfunction

  // Odd level index n of |y|, limited to the format's outermost level
  function automatic logic [2:0] level_index(format_e format, reach_t reach);
    logic [2:0] n;
    n = 3'd1;
    if (format == FMT_QAM16) begin
      if (reach[0]) n = 3'd3;
    end else if (format == FMT_QAM64) begin
      if (reach[1]) n = 3'd3;
      if (reach[2]) n = 3'd5;
      if (reach[3]) n = 3'd7;
    end
    return n;
  endfunction

  // Offset that moves y to its decision error: -n*A for y >= 0, n*A below
  function automatic logic [ERROR_W-1:0] level_offset(format_e format, logic [2:0] n,
                                                      logic negative);
    logic [ERROR_W-1:0] offset;
    offset = '0;
    for (int unsigned i = 1; i <= 7; i += 2) begin
      if (n == 3'(i)) begin
        offset = negative ? ERROR_W'(spacing_times(format, i))
                          : ERROR_W'(-ERROR_W'(spacing_times(format, i)));
      end
    end
    return offset;
  endfunction

  function automatic logic [LEVEL_POWER_W-1:0] level_power(format_e format, logic [2:0] n);
    logic [LEVEL_POWER_W-1:0] power;
    power = '0;
    for (int unsigned i = 1; i <= 7; i += 2) begin
      for (int unsigned f = 0; f < 3; f++) begin
        if ((n == 3'(i)) && (format == format_e'(f))) begin
          power = LEVEL_POWER_W'((SPACING[f] * i) * (SPACING[f] * i));
        end
      end
    end
    return power;
  endfunction

  errors_t errors_d;
  levels_t levels_d;
  format_e [MON_SYMBOLS-1:0] sym_format;
  logic    [MON_SYMBOLS-1:0] sym_counted;

  // Symbols before the format lane belong to the window of the old format
  always_comb begin
    for (int i = 0; i < MON_SYMBOLS; i++) begin
      sym_format[i]  = symbol_format(z_tag_i, i * S / MON_SYMBOLS);
      sym_counted[i] = 32'(z_tag_i.format_lane) <= i * S / MON_SYMBOLS;
    end
  end

  // Input register of the monitored symbols, because the block arrives
  // late in the clock from the pilot unit
  logic                                   in_valid_q;
  format_e                                in_format_q;
  xsym_t   [NUM_POL-1:0][MON_SYMBOLS-1:0] in_sym_q;
  format_e [MON_SYMBOLS-1:0]              in_sym_format_q;
  logic    [MON_SYMBOLS-1:0]              in_sym_counted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q       <= 1'b0;
      in_format_q      <= FMT_QPSK;
      in_sym_q         <= '0;
      in_sym_format_q  <= {MON_SYMBOLS{FMT_QPSK}};
      in_sym_counted_q <= '0;
    end else begin
      in_valid_q       <= z_valid_i && !clear_i;
      in_format_q      <= z_tag_i.format;
      in_sym_format_q  <= sym_format;
      in_sym_counted_q <= sym_counted;
      for (int p = 0; p < NUM_POL; p++) begin
        for (int i = 0; i < MON_SYMBOLS; i++) begin
          in_sym_q[p][i] <= z_sym_i[p][i*S/MON_SYMBOLS];
        end
      end
    end
  end

  // Decision in the format of each symbol: its level and the two offsets
  // that give y - l and l - y are registered, and the error magnitude is
  // formed from them in the next stage. A symbol that is not counted takes
  // zeros, which give a zero error and power.
  logic [NUM_POL-1:0][DIMS-1:0][2:0]         decide_level_q;
  logic [NUM_POL-1:0][DIMS-1:0][Z_W-1:0]     decide_y_q;
  logic [NUM_POL-1:0][DIMS-1:0][ERROR_W-1:0] offset_up_q;
  logic [NUM_POL-1:0][DIMS-1:0][ERROR_W-1:0] offset_down_q;
  format_e [MON_SYMBOLS-1:0]                 decide_format_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_level_q <= '0;
      decide_y_q     <= '0;
      offset_up_q    <= '0;
      offset_down_q  <= '0;
      decide_format_q <= {MON_SYMBOLS{FMT_QPSK}};
    end else begin
      decide_format_q <= in_sym_format_q;
      for (int p = 0; p < NUM_POL; p++) begin
        for (int j = 0; j < DIMS; j++) begin
          logic signed [Z_W-1:0] y;
          logic        [    2:0] n;
          y = (j % 2 == 0) ? in_sym_q[p][j/2].re : in_sym_q[p][j/2].im;
          decide_level_q[p][j] <= '0;
          decide_y_q[p][j]     <= '0;
          offset_up_q[p][j]    <= '0;
          offset_down_q[p][j]  <= '0;
          for (int f = 0; f < NUM_FORMATS; f++) begin
            if (in_sym_counted_q[j/2] && (in_sym_format_q[j/2] == format_e'(f))) begin
              n = level_index(format_e'(f), reach_of(y));
              decide_level_q[p][j] <= n;
              decide_y_q[p][j]     <= y;
              offset_up_q[p][j]    <= level_offset(format_e'(f), n, y[Z_W-1]);
              offset_down_q[p][j]  <= level_offset(format_e'(f), n, !y[Z_W-1]);
            end
          end
        end
      end
    end
  end

  // |y - l| from both differences, so the magnitude is a select
  always_comb begin
    levels_d = decide_level_q;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int j = 0; j < DIMS; j++) begin
        logic [ERROR_W-1:0] up;
        logic [ERROR_W-1:0] down;
        up   = wsc_adder#(ERROR_W)::prefix_add(ERROR_W'($signed(decide_y_q[p][j])),
                                               offset_up_q[p][j]);
        down = wsc_adder#(ERROR_W)::prefix_subtract(offset_down_q[p][j],
                                                    ERROR_W'($signed(decide_y_q[p][j])));
        errors_d[p][j] = Z_W'(up[ERROR_W-1] ? down : up);
      end
    end
  end

  // ===========================================================================
  // Pipeline: decisions, error magnitudes, squares in carry-save form,
  // squares, block sums
  // ===========================================================================

  localparam int unsigned STAGES = 5;

  typedef wsc_squarer#(Z_W, SQUARE_W)::save_t square_save_t;

  logic         [STAGES-1:0]                                  valid_q;
  format_e      [STAGES-1:0]                                  format_q;
  format_e      [MON_SYMBOLS-1:0]                             sym_format_q;
  errors_t                                                    errors_q;
  levels_t                                                    levels_q;
  square_save_t [NUM_POL-1:0][DIMS-1:0]                       square_q;
  logic         [NUM_POL-1:0][DIMS-1:0][SQUARE_W-1:0]         error_squares_q;
  logic         [NUM_POL-1:0][DIMS-1:0][LEVEL_POWER_W-1:0]    level_powers_q;
  logic         [NUM_POL-1:0][DIMS-1:0][LEVEL_POWER_W-1:0]    level_powers_hold_q;
  logic         [NUM_POL-1:0][BLOCK_W-1:0]                    block_error_q;
  logic         [NUM_POL-1:0][BLOCK_W-1:0]                    block_power_q;

  typedef wsc_carry_save#(BLOCK_W, DIMS)::save_t block_save_t;

  function automatic logic [BLOCK_W-1:0] block_sum(logic [DIMS-1:0][BLOCK_W-1:0] terms);
    block_save_t rows;
    rows = wsc_carry_save#(BLOCK_W, DIMS)::tree(terms, DIMS);
    return wsc_adder#(BLOCK_W)::prefix_add(rows.sum, rows.carry);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q             <= '0;
      format_q            <= {STAGES{FMT_QPSK}};
      sym_format_q        <= {MON_SYMBOLS{FMT_QPSK}};
      errors_q            <= '0;
      levels_q            <= '0;
      square_q            <= '0;
      error_squares_q     <= '0;
      level_powers_q      <= '0;
      level_powers_hold_q <= '0;
      block_error_q       <= '0;
      block_power_q       <= '0;
    end else begin
      valid_q      <= clear_i ? '0 : {valid_q[STAGES-2:0], in_valid_q};
      format_q     <= {format_q[STAGES-2:0], in_format_q};
      sym_format_q <= decide_format_q;
      errors_q     <= errors_d;
      levels_q     <= levels_d;

      for (int p = 0; p < NUM_POL; p++) begin
        for (int j = 0; j < DIMS; j++) begin
          square_q[p][j] <= wsc_squarer#(Z_W, SQUARE_W)::partial(errors_q[p][j]);
          error_squares_q[p][j] <= wsc_adder#(SQUARE_W)::prefix_add(square_q[p][j].sum,
                                                                    square_q[p][j].carry);
          level_powers_q[p][j]  <= level_power(sym_format_q[j/2], levels_q[p][j]);
        end
      end
      level_powers_hold_q <= level_powers_q;

      // Block sums: carry-save rounds down to two rows, then one
      // prefix add
      for (int p = 0; p < NUM_POL; p++) begin
        logic [DIMS-1:0][BLOCK_W-1:0] error_rows;
        logic [DIMS-1:0][BLOCK_W-1:0] power_rows;
        for (int j = 0; j < DIMS; j++) begin
          error_rows[j] = BLOCK_W'(error_squares_q[p][j]);
          power_rows[j] = BLOCK_W'(level_powers_hold_q[p][j]);
        end
        block_error_q[p] <= block_sum(error_rows);
        block_power_q[p] <= block_sum(power_rows);
      end
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  logic                                   block_valid;
  format_e                                block_format;
  format_e                                last_format_q;
  logic                                   format_start;
  logic                                   format_change_q;
  logic    [     WINDOW_COUNT_W-1:0]             count_q;
  logic    [     WINDOW_COUNT_W-1:0]             count_base;
  logic    [       WINDOW_COUNT_W:0]             count_next;
  logic                                   window_end;
  // The sums are held in carry-save form, so that a block is taken in
  // without a carry chain, and a result is added up in two halves after the
  // window
  typedef wsc_carry_save#(TOTAL_W, 3)::save_t total_save_t;

  total_save_t [NUM_POL-1:0]              error_total_q;
  total_save_t [NUM_POL-1:0]              power_total_q;
  total_save_t [NUM_POL-1:0]              error_with_block;
  total_save_t [NUM_POL-1:0]              power_with_block;
  total_save_t [NUM_POL-1:0]              error_result_q;
  total_save_t [NUM_POL-1:0]              power_result_q;
  logic                                   result_valid_q;

  assign block_valid = valid_q[STAGES-1];
  assign block_format = format_q[STAGES-1];

  // The first block of a new format restarts the window
  assign format_start = block_valid && format_change_q;

  // The format compare of the next block is made a clock ahead, against
  // the last format as it will be held then
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_change_q <= 1'b1;
    end else if (clear_i) begin
      format_change_q <= (format_q[STAGES-2] != FMT_QAM16);
    end else begin
      format_change_q <= (format_q[STAGES-2] != (block_valid ? block_format : last_format_q));
    end
  end
  assign count_base = format_start ? '0 : count_q;
  assign count_next = {1'b0, count_base} + 1'b1;
  assign window_end = block_valid && (32'(count_next) >= (32'd1 << window_i));

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      if (format_start) begin
        error_with_block[p] = '{sum: TOTAL_W'(block_error_q[p]), carry: '0};
        power_with_block[p] = '{sum: TOTAL_W'(block_power_q[p]), carry: '0};
      end else begin
        error_with_block[p] = wsc_carry_save#(TOTAL_W, 3)::compress(
            error_total_q[p].sum, error_total_q[p].carry, TOTAL_W'(block_error_q[p]));
        power_with_block[p] = wsc_carry_save#(TOTAL_W, 3)::compress(
            power_total_q[p].sum, power_total_q[p].carry, TOTAL_W'(block_power_q[p]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      error_total_q  <= '0;
      power_total_q  <= '0;
      error_result_q <= '0;
      power_result_q <= '0;
      result_valid_q <= 1'b0;
      last_format_q  <= FMT_QAM16;
    end else if (clear_i) begin
      count_q        <= '0;
      error_total_q  <= '0;
      power_total_q  <= '0;
      result_valid_q <= 1'b0;
      last_format_q  <= FMT_QAM16;
    end else begin
      result_valid_q <= window_end;
      if (block_valid) begin
        last_format_q <= block_format;
      end
      if (window_end) begin
        count_q        <= '0;
        error_total_q  <= '0;
        power_total_q  <= '0;
        error_result_q <= error_with_block;
        power_result_q <= power_with_block;
      end else if (block_valid) begin
        count_q       <= count_next[WINDOW_COUNT_W-1:0];
        error_total_q <= error_with_block;
        power_total_q <= power_with_block;
      end
    end
  end

  // ===========================================================================
  // Logarithms and SNR
  // ===========================================================================

  localparam int unsigned DIFF_W = LOG_W + 1;
  localparam int unsigned SCALED_W = DIFF_W + 9;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  // The result added up, the lower half first
  localparam int unsigned HALF_W = TOTAL_W / 2;

  typedef struct packed {
    logic [TOTAL_W-HALF_W-1:0] high_sum;
    logic [TOTAL_W-HALF_W-1:0] high_carry;
    logic [HALF_W:0]           low;
  } half_sum_t;

  function automatic half_sum_t lower_half(total_save_t value);
    half_sum_t half;
    half.high_sum   = value.sum[TOTAL_W-1:HALF_W];
    half.high_carry = value.carry[TOTAL_W-1:HALF_W];
    half.low        = {1'b0, value.sum[HALF_W-1:0]} + {1'b0, value.carry[HALF_W-1:0]};
    return half;
  endfunction

  function automatic logic [TOTAL_W-1:0] upper_half(half_sum_t half);
    logic [TOTAL_W-HALF_W-1:0] high;
    high = half.high_sum + half.high_carry + (TOTAL_W - HALF_W)'(half.low[HALF_W]);
    return {high, half.low[HALF_W-1:0]};
  endfunction

  logic      [1:0]                   value_valid_q;
  half_sum_t [NUM_POL-1:0]           error_half_q;
  half_sum_t [NUM_POL-1:0]           power_half_q;
  logic      [NUM_POL-1:0][TOTAL_W-1:0] error_value_q;
  logic      [NUM_POL-1:0][TOTAL_W-1:0] power_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_valid_q <= '0;
      error_half_q  <= '0;
      power_half_q  <= '0;
      error_value_q <= '0;
      power_value_q <= '0;
    end else begin
      value_valid_q <= clear_i ? '0 : {value_valid_q[0], result_valid_q};
      for (int p = 0; p < NUM_POL; p++) begin
        error_half_q[p]  <= lower_half(error_result_q[p]);
        power_half_q[p]  <= lower_half(power_result_q[p]);
        error_value_q[p] <= upper_half(error_half_q[p]);
        power_value_q[p] <= upper_half(power_half_q[p]);
      end
    end
  end

  // Back-end stages after the window result: parts, difference, scaled,
  // clamped SNR with the automatic scale
  logic       [2:0]                               stage_valid_q;
  log_parts_t [NUM_POL-1:0]                       error_parts_q;
  log_parts_t [NUM_POL-1:0]                       power_parts_q;
  logic       [2:0][NUM_POL-1:0]                  error_zero_q;
  diff_t      [NUM_POL-1:0]                       diff_q;
  scaled_t    [NUM_POL-1:0]                       rounded_q;
  logic       [NUM_POL-1:0][SNR_W-1:0]            snr_d;
  logic       [NUM_POL-1:0][SNR_W-1:0]            snr_q;
  logic       [NUM_FORMATS-1:0][NUM_POL-1:0][LLR_SCALE_W-1:0] scale_q;
  logic                                           snr_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= '0;
      error_parts_q  <= '0;
      power_parts_q  <= '0;
      error_zero_q   <= '0;
      diff_q         <= '0;
      rounded_q      <= '0;
    end else begin
      stage_valid_q  <= clear_i ? '0 : {stage_valid_q[1:0], value_valid_q[1]};
      error_zero_q   <= {error_zero_q[1:0], {(error_value_q[1] == '0), (error_value_q[0] == '0)}};
      for (int p = 0; p < NUM_POL; p++) begin
        logic signed [SCALED_W-1:0] scaled;
        error_parts_q[p] <= log_parts(MON_LOG_IN_W'(error_value_q[p]));
        power_parts_q[p] <= log_parts(MON_LOG_IN_W'(power_value_q[p]));
        diff_q[p] <= $signed({1'b0, log_value(power_parts_q[p])})
                   - $signed({1'b0, log_value(error_parts_q[p])});

        // 385/2048 turns 1/64 octave into 0.25 dB
        scaled = (SCALED_W'(diff_q[p]) <<< 8) + (SCALED_W'(diff_q[p]) <<< 7) + SCALED_W'(diff_q[p]);
        rounded_q[p] <= (scaled + SCALED_W'(1024)) >>> 11;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      if (error_zero_q[2][p] || (rounded_q[p] > SCALED_W'(255))) begin
        snr_d[p] = SNR_W'(255);
      end else if (rounded_q[p] < 0) begin
        snr_d[p] = '0;
      end else begin
        snr_d[p] = rounded_q[p][SNR_W-1:0];
      end
    end
  end

  function automatic logic [LLR_SCALE_W-1:0] auto_scale(format_e format, logic [SNR_W-1:0] snr);
    unique case (format)
      FMT_QPSK:  return LLR_SCALE_0[snr];
      FMT_QAM16: return LLR_SCALE_1[snr];
      default:   return LLR_SCALE_2[snr];
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snr_q       <= '0;
      scale_q     <= '0;
      snr_valid_q <= 1'b0;
    end else if (clear_i) begin
      snr_q       <= '0;
      scale_q     <= '0;
      snr_valid_q <= 1'b0;
    end else if (stage_valid_q[2]) begin
      snr_valid_q <= 1'b1;
      for (int p = 0; p < NUM_POL; p++) begin
        snr_q[p] <= snr_d[p];
        for (int f = 0; f < NUM_FORMATS; f++) begin
          scale_q[f][p] <= auto_scale(format_e'(f), snr_d[p]);
        end
      end
    end
  end

  always_comb begin
    snr_word_o        = '0;
    snr_word_o[7:0]   = snr_q[0];
    snr_word_o[15:8]  = snr_q[1];
    snr_word_o[31]    = snr_valid_q;
  end

  // The demapper picks the scale of each block by its format
  assign scale_o       = scale_q;
  assign scale_valid_o = snr_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(symbols_check, S % MON_SYMBOLS == 0)
  `WSC_ASSERT_STATIC(dims_rows_check, DIMS >= 2)
  `WSC_ASSERT_STATIC(table_width_check, SNR_W == 8)

  `WSC_ASSERT_KNOWN(valid_known_a, z_valid_i, clk_i, rst_ni)
  `WSC_ASSERT(window_legal_a, 32'(window_i) <= 12, clk_i, rst_ni)
  logic [NUM_POL-1:0][TOTAL_W-1:0] error_total;
  logic [NUM_POL-1:0][TOTAL_W-1:0] power_total;
  logic [NUM_POL-1:0][TOTAL_W-1:0] error_total_result;
  logic [NUM_POL-1:0][TOTAL_W-1:0] power_total_result;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      error_total[p]        = error_total_q[p].sum + error_total_q[p].carry;
      power_total[p]        = power_total_q[p].sum + power_total_q[p].carry;
      error_total_result[p] = error_result_q[p].sum + error_result_q[p].carry;
      power_total_result[p] = power_result_q[p].sum + power_result_q[p].carry;
    end
  end

  `WSC_ASSERT(totals_no_overflow_a, !error_total[0][TOTAL_W-1] && !error_total[1][TOTAL_W-1],
              clk_i, rst_ni)
  `WSC_ASSERT(result_added_a, value_valid_q[1] |-> (error_value_q == $past(
              error_total_result, 2)) && (power_value_q == $past(power_total_result, 2)), clk_i,
              rst_ni)

  // A restart leaves the start block alone in the window
  `WSC_ASSERT(restart_counts_one_a,
              format_start && !window_end && !clear_i |=> count_q == WINDOW_COUNT_W'(1), clk_i,
              rst_ni)
  for (genvar p = 0; p < NUM_POL; p++) begin : g_restart_check
    `WSC_ASSERT(restart_sums_a,
                format_start && !window_end && !clear_i |=>
                    error_total[p] == $past(TOTAL_W'(block_error_q[p])) &&
                    power_total[p] == $past(TOTAL_W'(block_power_q[p])),
                clk_i, rst_ni)
  end

  // A block split by a commit always starts a new format
  `WSC_ASSERT(split_changes_format_a,
              z_valid_i && (z_tag_i.format_lane != '0) |-> z_tag_i.format_prev != z_tag_i.format,
              clk_i, rst_ni)

  `WSC_COVER(window_end_c, window_end, clk_i, rst_ni)
  `WSC_COVER(format_restart_c, format_start && (count_q != '0), clk_i, rst_ni)
  `WSC_COVER(format_split_c, z_valid_i && (z_tag_i.format_lane != '0), clk_i, rst_ni)
  `WSC_COVER(error_zero_c, stage_valid_q[2] && (error_zero_q[2] != '0), clk_i, rst_ni)

endmodule

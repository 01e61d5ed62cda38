// =============================================================================
// wsc_agc.sv: per-polarization power measurement and AGC gain
// =============================================================================

`include "wsc_assert.svh"

module wsc_agc
  import wsc_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic    [        2:0]             window_i,
    input  logic    [        3:0]             shift_i,
    input  logic    [       15:0]             target_i,
    input  logic                              cfg_commit_i,
    input  logic                              agc_en_i,
    input  logic                              fast_loss_i,
    input  logic                              entry_valid_i,
    input  sample_t [NUM_POL-1:0][   2*S-1:0] r_sample_i,
    output logic    [NUM_POL-1:0][GAIN_W-1:0] gain_o
);

  localparam int unsigned WINDOW_W = $bits(window_i);
  localparam int unsigned SHIFT_W = $bits(shift_i);
  localparam int unsigned TARGET_W = $bits(target_i);
  localparam int unsigned POSITION_W = (1 << WINDOW_W) - 1;
  localparam int unsigned BLOCK_SHIFT = $clog2(2 * S);
  localparam int unsigned MEAN_SHIFT_MAX = BLOCK_SHIFT + (1 << WINDOW_W) - 1;
  localparam int unsigned MEAN_SHIFT_W = $clog2(MEAN_SHIFT_MAX + 1);
  localparam int unsigned TOTAL_SHIFT_W = $clog2(MEAN_SHIFT_MAX + (1 << SHIFT_W));
  localparam int unsigned NUM_SQUARES = 2 * 2 * S;
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W - 2;
  localparam int unsigned BLOCK_POWER_W = SQUARE_W + $clog2(NUM_SQUARES);
  localparam int unsigned WINDOW_ACC_W = TARGET_W + MEAN_SHIFT_MAX + 2;
  localparam int unsigned STEP_W = TARGET_W + 2;
  localparam int unsigned UPDATE_W = GAIN_ACC_W + 2;
  localparam int unsigned GAIN_LSB = GAIN_ACC_W - GAIN_W;
  localparam logic [GAIN_ACC_W-1:0] GAIN_RESET = GAIN_ACC_W'(1) << (GAIN_FRAC + GAIN_LSB);
  localparam logic signed [UPDATE_W-1:0] GAIN_MAX = (1 << GAIN_ACC_W) - 1;

  // Stage numbers count clocks after the block is on the input port
  localparam int unsigned STAGE_SQUARE = INGRESS_LAT;
  localparam int unsigned STAGE_ACC = INGRESS_LAT + 2;
  localparam int unsigned STAGE_STEP = INGRESS_LAT + 3;
  localparam int unsigned STAGE_GAIN = AGC_LAT;

  typedef struct packed {
    logic                    first;
    logic                    last;
    logic [MEAN_SHIFT_W-1:0] mean_shift;
    logic [SHIFT_W-1:0]      shift;
    logic [TARGET_W-1:0]     target;
  } window_t;

  logic [POSITION_W-1:0] position_d, position_q, entry_position;
  window_t entry_window;

  logic [STAGE_GAIN:2] valid_d, valid_q;
  window_t [STAGE_STEP:2] window_d, window_q;

  logic [NUM_POL-1:0][NUM_SQUARES-1:0][SQUARE_W-1:0] square_d, square_q;
  logic [NUM_POL-1:0][BLOCK_POWER_W-1:0] sum_d, sum_q, carry_d, carry_q;
  logic signed [WINDOW_ACC_W-1:0] base_d, base_q;
  logic signed [NUM_POL-1:0][WINDOW_ACC_W-1:0] acc_d, acc_q;
  logic signed [NUM_POL-1:0][STEP_W-1:0] step_d, step_q;
  logic last_step_q;
  logic update;
  logic [NUM_POL-1:0][GAIN_ACC_W-1:0] gain_acc_d, gain_acc_q;

  // ===========================================================================
  // Window membership at entry
  // ===========================================================================

  // A commit restarts the window even without a block in the input register
  assign entry_position = cfg_commit_i ? '0 : position_q;

  always_comb begin
    entry_window.first      = entry_position == '0;
    entry_window.last       = entry_position == POSITION_W'((1 << window_i) - 1);
    entry_window.mean_shift = MEAN_SHIFT_W'(BLOCK_SHIFT) + MEAN_SHIFT_W'(window_i);
    entry_window.shift      = shift_i;
    entry_window.target     = target_i;

    position_d              = entry_position;
    if (entry_valid_i) begin
      position_d = entry_window.last ? '0 : entry_position + 1'b1;
    end
    if (clear_i) begin
      position_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else begin
      position_q <= position_d;
    end
  end

  // ===========================================================================
  // Valid and window pipeline
  // ===========================================================================

  always_comb begin
    valid_d  = {valid_q[STAGE_GAIN-1:2], entry_valid_i};
    window_d = {window_q[STAGE_STEP-1:2], entry_window};
    if (clear_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    window_q <= window_d;
  end

  // ===========================================================================
  // Power of R
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int n = 0; n < 2 * S; n++) begin
        square_d[p][2*n]   = SQUARE_W'(r_sample_i[p][n].re * r_sample_i[p][n].re);
        square_d[p][2*n+1] = SQUARE_W'(r_sample_i[p][n].im * r_sample_i[p][n].im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    square_q <= square_d;
  end

  for (genvar p = 0; p < NUM_POL; p++) begin : g_tree
    wsc_ingress_csa_tree #(
        .NUM_TERMS(NUM_SQUARES),
        .IN_W     (SQUARE_W),
        .OUT_W    (BLOCK_POWER_W)
    ) u_power_tree (
        .term_i (square_q[p]),
        .sum_o  (sum_d[p]),
        .carry_o(carry_d[p])
    );
  end

  always_ff @(posedge clk_i) begin
    sum_q   <= sum_d;
    carry_q <= carry_d;
  end

  // ===========================================================================
  // Window accumulator
  // ===========================================================================

  // The accumulator starts at TARGET*2^k + 2^k - 1 and counts the power
  // down, so that a single arithmetic shift by k + SHIFT at the end of the
  // window gives floor((TARGET - floor(sum/2^k)) / 2^SHIFT) exactly.
  // The start value is shifted a clock ahead, off the accumulator path
  always_comb begin
    base_d = WINDOW_ACC_W'(window_q[STAGE_ACC-1].target) << window_q[STAGE_ACC-1].mean_shift;
    base_d = base_d | ((WINDOW_ACC_W'(1) << window_q[STAGE_ACC-1].mean_shift) - 1'b1);
  end

  always_ff @(posedge clk_i) begin
    base_q <= base_d;
  end

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      acc_d[p] = (window_q[STAGE_ACC].first ? base_q : acc_q[p]) - WINDOW_ACC_W'(sum_q[p]) -
          WINDOW_ACC_W'(carry_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (clear_i) begin
      acc_q <= '0;
    end else if (valid_q[STAGE_ACC]) begin
      acc_q <= acc_d;
    end
  end

  // ===========================================================================
  // Gain step and update
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      step_d[p] = STEP_W'($signed(acc_q[p]) >>> (TOTAL_SHIFT_W'(window_q[STAGE_STEP].mean_shift) +
                                                 TOTAL_SHIFT_W'(window_q[STAGE_STEP].shift)));
    end
  end

  always_ff @(posedge clk_i) begin
    step_q      <= step_d;
    last_step_q <= window_q[STAGE_STEP].last;
  end

  assign update = valid_q[STAGE_GAIN] && last_step_q && agc_en_i && !fast_loss_i;

  always_comb begin
    gain_acc_d = gain_acc_q;
    for (int p = 0; p < NUM_POL; p++) begin
      logic signed [UPDATE_W-1:0] sum;
      sum = $signed({2'b00, gain_acc_q[p]}) + UPDATE_W'($signed(step_q[p]));
      if (update) begin
        if (sum < 0) begin
          gain_acc_d[p] = '0;
        end else if (sum > GAIN_MAX) begin
          gain_acc_d[p] = '1;
        end else begin
          gain_acc_d[p] = sum[GAIN_ACC_W-1:0];
        end
      end
    end
    if (clear_i) begin
      gain_acc_d = {NUM_POL{GAIN_RESET}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_acc_q <= {NUM_POL{GAIN_RESET}};
    end else begin
      gain_acc_q <= gain_acc_d;
    end
  end

  for (genvar p = 0; p < NUM_POL; p++) begin : g_gain
    assign gain_o[p] = gain_acc_q[p][GAIN_ACC_W-1-:GAIN_W];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_KNOWN(a_valid_known, valid_q, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_gain_known, gain_acc_q, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_position_known, position_q, clk_i, rst_ni)
  `WSC_ASSERT(a_square_known, valid_q[STAGE_SQUARE] |-> !$isunknown(r_sample_i), clk_i, rst_ni)
  `WSC_ASSERT(a_update_known, valid_q[STAGE_GAIN] |-> !$isunknown({last_step_q, step_q}), clk_i,
              rst_ni)
  `WSC_ASSERT(a_position_in_window, position_q <= POSITION_W'((1 << window_i) - 1) || cfg_commit_i,
              clk_i, rst_ni)

  `WSC_ASSERT_STATIC(g_block_power_of_two, (1 << BLOCK_SHIFT) == 2 * S)
  `WSC_ASSERT_STATIC(g_gain_clock, AGC_LAT == INGRESS_LAT + 4)

endmodule

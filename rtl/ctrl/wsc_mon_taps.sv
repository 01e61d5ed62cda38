// =============================================================================
// wsc_mon_taps.sv: PDL, DGD and row delays from the in-band response
// =============================================================================

`include "wsc_assert.svh"

module wsc_mon_taps
  import wsc_pkg::*;
  import wsc_mon_tables_pkg::*;
  import wsc_mon_arith_pkg::*;
  import wsc_arith_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] active_coef_i,
    input logic  [EPOCH_W-1:0]                     active_epoch_i,
    input logic  [NUM_POL-1:0][ GAIN_W-1:0]        agc_gain_i,

    output logic [APB_DATA_W-1:0] pdl_word_o,
    output logic [APB_DATA_W-1:0] dgd_word_o,

    // Row delays for the skew alignment
    output logic                                eval_start_o,
    output logic                                eval_done_o,
    output logic [NUM_POL-1:0][ROW_DELAY_W-1:0] row_delay_o
);

  localparam int CENTRE = int'((T - 1) / 2);
  localparam int QUARTERS = 4 * CENTRE;

  // Step of each phase, in clocks after the copy
  localparam int unsigned STEP_SLOPE = T + 1;
  localparam int unsigned STEP_CUT_S_OR = T + 2;
  localparam int unsigned STEP_CUT_S_SHIFT = T + 3;
  localparam int unsigned STEP_CUT_S = T + 4;
  localparam int unsigned STEP_GAIN = T + 5;
  localparam int unsigned STEP_CUT_H_OR = T + 23;
  localparam int unsigned STEP_CUT_H_SHIFT = T + 24;
  localparam int unsigned STEP_CUT_H = T + 25;
  localparam int unsigned STEP_MAIN = T + 26;
  localparam int unsigned STEP_QUOT = T + 44;
  localparam int unsigned STEP_CUT_B_OR = T + 92;
  localparam int unsigned STEP_CUT_B_SHIFT = T + 93;
  localparam int unsigned STEP_CUT_B = T + 94;
  localparam int unsigned STEP_TERMS = T + 95;
  localparam int unsigned STEP_DPROD = T + 95;
  localparam int unsigned STEP_YPROD = T + 102;
  localparam int unsigned STEP_DFORM = T + 104;
  localparam int unsigned STEP_RPROD = T + 104;
  localparam int unsigned STEP_CUT_D_OR = T + 105;
  localparam int unsigned STEP_CUT_D_SHIFT = T + 106;
  localparam int unsigned STEP_CUT_D = T + 107;
  localparam int unsigned STEP_ZPROD = T + 108;
  localparam int unsigned STEP_PARTS = T + 112;
  localparam int unsigned STEP_LOG = T + 113;
  localparam int unsigned STEP_RATIO = T + 114;
  localparam int unsigned STEP_TABLE = T + 115;
  localparam int unsigned STEP_WRITE = T + 116;
  localparam int unsigned STEP_W = $clog2(STEP_WRITE + 1);

  localparam int unsigned GAIN_PRODUCTS = 16;
  localparam int unsigned MAIN_PRODUCTS = 64;
  localparam int unsigned D_PRODUCTS = 7;

  localparam int unsigned OPERAND_A_W = 17;
  localparam int unsigned MUL_W = 16;
  localparam int unsigned TAP_SUM_W = COEF_W + 4;
  localparam int unsigned MOMENT_W = COEF_W + 8;
  localparam int unsigned SLOPE_W = COEF_W + 6;
  localparam int unsigned GAINED_W = MUL_W + GAIN_W + 1;
  localparam int unsigned TERM_W = 40;
  localparam int unsigned FORM_W = 39;
  localparam int unsigned QUOT_W = TERM_W;
  localparam int unsigned CANDIDATE_W = $clog2(2 * QUARTERS + 1);
  localparam int unsigned LOG_W = MON_LOG_W;
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned SHIFT_W = MON_MSB_W;

  typedef logic signed [MUL_W-1:0] operand_t;
  typedef logic signed [OPERAND_A_W-1:0] operand_a_t;
  typedef logic signed [TAP_SUM_W-1:0] tap_sum_t;
  typedef logic signed [MOMENT_W-1:0] moment_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;
  typedef logic signed [GAINED_W-1:0] gained_t;
  typedef logic signed [TERM_W-1:0] acc_t;
  typedef logic signed [FORM_W-1:0] form_t;
  typedef logic signed [QUOT_W-1:0] quot_t;
  typedef logic signed [ROW_DELAY_W-1:0] delay_t;
  typedef wsc_multiplier#(OPERAND_A_W, MUL_W, TERM_W)::save_t product_save_t;

  // Entries [row][column][component], component 0 the real part
  typedef operand_t [NUM_POL-1:0][NUM_POL-1:0][1:0] matrix_t;

  // Accumulators of the products
  typedef enum logic [4:0] {
    ACC_A,
    ACC_B,
    ACC_E_RE,
    ACC_E_IM,
    ACC_N0,
    ACC_N1,
    ACC_R0,
    ACC_R1,
    ACC_DET_RE,
    ACC_DET_IM,
    ACC_F_RE,
    ACC_F_IM,
    ACC_B01_RE,
    ACC_B01_IM,
    ACC_B10_RE,
    ACC_B10_IM,
    ACC_SQUARE_RE,
    ACC_CROSS_RE,
    ACC_SQUARE_IM,
    ACC_CROSS_IM,
    ACC_Y,
    ACC_R2,
    ACC_Z,
    ACC_COUNT
  } acc_e;

  localparam int unsigned ACCS = int'(ACC_COUNT);

  // Destination of one product
  typedef struct packed {
    logic            gain;
    logic [3:0]      gain_index;
    logic [ACCS-1:0] targets;
  } plan_t;

  // ===========================================================================
  // Evaluation control
  // ===========================================================================

  logic                                    busy_q;
  logic  [ STEP_W-1:0]                     step_q;
  logic  [EPOCH_W-1:0]                     epoch_q;
  coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] bank_q;
  logic  [NUM_POL-1:0][ GAIN_W-1:0]        gain_q;
  logic                                    start;
  logic                                    write;

  assign start = !busy_q && !clear_i;
  assign write = busy_q && !clear_i && (32'(step_q) == STEP_WRITE);

  // One bit per step, set while the evaluation is in it, so that each
  // step's registers load from a flop and not from a decode of the count
  logic [STEP_WRITE:0] phase_q;
  logic                summing_q;

  function automatic logic in_steps(logic [STEP_W-1:0] step, int unsigned first,
                                    int unsigned count);
    return (32'(step) >= first) && (32'(step) < first + count);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      step_q  <= '0;
      epoch_q <= '0;
      gain_q  <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      step_q  <= STEP_W'(1);
      epoch_q <= active_epoch_i;
      gain_q  <= agc_gain_i;
    end else if (write) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else begin
      step_q <= step_q + 1'b1;
    end
  end

  // Steps 1 to T, in which the copy moves up and the running sums add
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= '0;
      summing_q <= 1'b0;
    end else if (clear_i || write) begin
      phase_q   <= '0;
      summing_q <= 1'b0;
    end else if (start) begin
      phase_q   <= (STEP_WRITE + 1)'(2);
      summing_q <= 1'b1;
    end else begin
      phase_q   <= phase_q << 1;
      summing_q <= summing_q && !phase_q[T];
    end
  end

  // The copy moves up one tap per step, so the tap being summed always sits
  // at the top and no tap select is needed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (start) begin
      bank_q <= active_coef_i;
    end else if (summing_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          for (int t = T - 1; t > 0; t--) begin
            bank_q[p][q][t] <= bank_q[p][q][t-1];
          end
          bank_q[p][q][0] <= '0;
        end
      end
    end
  end

  assign eval_start_o = start;
  assign eval_done_o  = write;

  // ===========================================================================
  // Response and slope sums
  // ===========================================================================

  // In step j the top tap is T - j. The moment adds the sum of the taps
  // above it, so it ends at sum t*M[t].
  tap_sum_t [NUM_POL-1:0][NUM_POL-1:0][1:0] sum_q;
  moment_t  [NUM_POL-1:0][NUM_POL-1:0][1:0] moment_q;
  slope_t   [NUM_POL-1:0][NUM_POL-1:0][1:0] slope_q;
  tap_sum_t [NUM_POL-1:0][NUM_POL-1:0][1:0] response_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q      <= '0;
      moment_q   <= '0;
      slope_q    <= '0;
      response_q <= '0;
    end else if (start) begin
      sum_q    <= '0;
      moment_q <= '0;
    end else if (summing_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          sum_q[p][q][0]    <= sum_q[p][q][0] + TAP_SUM_W'(bank_q[p][q][T-1].re);
          sum_q[p][q][1]    <= sum_q[p][q][1] + TAP_SUM_W'(bank_q[p][q][T-1].im);
          moment_q[p][q][0] <= moment_q[p][q][0] + MOMENT_W'(sum_q[p][q][0]);
          moment_q[p][q][1] <= moment_q[p][q][1] + MOMENT_W'(sum_q[p][q][1]);
        end
      end
    end else if (busy_q && phase_q[STEP_SLOPE]) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          for (int c = 0; c < 2; c++) begin
            response_q[p][q][c] <= sum_q[p][q][c];
            slope_q[p][q][c] <= SLOPE_W'(moment_q[p][q][c]
                                         - MOMENT_W'(CENTRE) * MOMENT_W'(sum_q[p][q][c]));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Cuts
  // ===========================================================================

  // Each cut takes three steps: the OR of the magnitudes, the shift, then
  // the cut values. A
  // set is packed into 16 wide values, [matrix][row][column][component]
  // for the matrices.
  localparam int unsigned CUT_N = 16;

  typedef logic signed [MON_MAG_W-1:0] wide_t;

  function automatic logic [MON_MAG_W-1:0] magnitude_or(wide_t [CUT_N-1:0] values);
    logic [MON_MAG_W-1:0] result;
    result = '0;
    for (int i = 0; i < CUT_N; i++) begin
      result = result | magnitude(values[i]);
    end
    return result;
  endfunction

  function automatic operand_t cut_value(wide_t value, logic [SHIFT_W-1:0] shift);
    return MUL_W'(value >>> shift);
  endfunction

  function automatic operand_t [CUT_N-1:0] cut_values(wide_t [CUT_N-1:0] values,
                                                      logic [SHIFT_W-1:0] shift);
    operand_t [CUT_N-1:0] result;
    for (int i = 0; i < CUT_N; i++) begin
      result[i] = cut_value(values[i], shift);
    end
    return result;
  endfunction

  // Gain products of the response and the slope
  gained_t [      1:0][NUM_POL-1:0][NUM_POL-1:0][1:0] gained_q;
  wide_t   [CUT_N-1:0]                                sums_wide;
  wide_t   [CUT_N-1:0]                                gained_wide;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int c = 0; c < 2; c++) begin
          sums_wide[4*p+2*q+c]     = MON_MAG_W'(response_q[p][q][c]);
          sums_wide[8+4*p+2*q+c]   = MON_MAG_W'(slope_q[p][q][c]);
          gained_wide[4*p+2*q+c]   = MON_MAG_W'(gained_q[0][p][q][c]);
          gained_wide[8+4*p+2*q+c] = MON_MAG_W'(gained_q[1][p][q][c]);
        end
      end
    end
  end

  logic    [MON_MAG_W-1:0] cut_s_or_q;
  logic    [MON_MAG_W-1:0] cut_h_or_q;
  logic    [  SHIFT_W-1:0] cut_s_shift_q;
  logic    [  SHIFT_W-1:0] cut_h_shift_q;
  matrix_t                 response_cut_q;
  matrix_t                 slope_cut_q;
  matrix_t                 h0_q;
  matrix_t                 h1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_s_or_q     <= '0;
      cut_h_or_q     <= '0;
      cut_s_shift_q  <= '0;
      cut_h_shift_q  <= '0;
      response_cut_q <= '0;
      slope_cut_q    <= '0;
      h0_q           <= '0;
      h1_q           <= '0;
    end else if (busy_q) begin
      if (phase_q[STEP_CUT_S_OR]) begin
        cut_s_or_q <= magnitude_or(sums_wide);
      end
      if (phase_q[STEP_CUT_S_SHIFT]) begin
        cut_s_shift_q <= cut_shift(cut_s_or_q, 14);
      end
      if (phase_q[STEP_CUT_S]) begin
        {slope_cut_q, response_cut_q} <= cut_values(sums_wide, cut_s_shift_q);
      end
      if (phase_q[STEP_CUT_H_OR]) begin
        cut_h_or_q <= magnitude_or(gained_wide);
      end
      if (phase_q[STEP_CUT_H_SHIFT]) begin
        cut_h_shift_q <= cut_shift(cut_h_or_q, 14);
      end
      if (phase_q[STEP_CUT_H]) begin
        {h1_q, h0_q} <= cut_values(gained_wide, cut_h_shift_q);
      end
    end
  end

  // ===========================================================================
  // Product plans
  // ===========================================================================

  // Source of an operand of the main products: [matrix][row][column][component]
  typedef struct packed {
    logic matrix;
    logic row;
    logic column;
    logic component;
  } source_t;

  typedef struct packed {
    source_t         a;
    source_t         b;
    logic            negate;
    logic [ACCS-1:0] targets;
  } main_plan_t;

  function automatic logic [ACCS-1:0] target(acc_e acc);
    return ACCS'(1) << acc;
  endfunction

  // Part j of the complex product x*y: xr*yr, -xi*yi, xr*yi, xi*yr
  function automatic main_plan_t complex_part(source_t x, source_t y, logic [1:0] part,
                                              logic negate, acc_e acc_re, acc_e acc_im);
    main_plan_t plan;
    plan.a = x;
    plan.b = y;
    plan.a.component = part[0];
    plan.b.component = part[0] ^ part[1];
    plan.negate = negate ^ (part == 2'd1);
    plan.targets = part[1] ? target(acc_im) : target(acc_re);
    return plan;
  endfunction

  function automatic source_t h0_at(logic row, logic column);
    return '{matrix: 1'b0, row: row, column: column, component: 1'b0};
  endfunction

  function automatic source_t h1_at(logic row, logic column);
    return '{matrix: 1'b1, row: row, column: column, component: 1'b0};
  endfunction

  // Products 0-7 the squares, 8-15 the row sums n, 16-23 the Gram cross
  // sum, 24-31 the determinant, 32-63 the terms of f, B01 and B10
  function automatic main_plan_t main_plan(logic [5:0] index);
    main_plan_t plan;
    logic [2:0] low;
    low  = index[2:0];
    plan = '0;
    unique case (index[5:3])
      3'd0: begin
        plan.a = '{matrix: 1'b0, row: low[2], column: low[1], component: low[0]};
        plan.b = plan.a;
        plan.targets = (low[1] ? target(ACC_B) : target(ACC_A)) |
            (low[2] ? target(ACC_R1) : target(ACC_R0));
      end
      3'd1: begin
        plan.a = '{matrix: 1'b1, row: low[2], column: low[1], component: low[0]};
        plan.b = '{matrix: 1'b0, row: low[2], column: low[1], component: low[0]};
        plan.targets = low[2] ? target(ACC_N1) : target(ACC_N0);
      end
      3'd2: begin
        // conj(h0_p0)*h0_p1
        plan.a = '{matrix: 1'b0, row: low[2], column: 1'b0, component: low[0]};
        plan.b = '{matrix: 1'b0, row: low[2], column: 1'b1, component: low[0] ^ low[1]};
        plan.negate = (low[1:0] == 2'd3);
        plan.targets = low[1] ? target(ACC_E_IM) : target(ACC_E_RE);
      end
      3'd3: begin
        plan = low[2] ?
            complex_part(h0_at(0, 1), h0_at(1, 0), low[1:0], 1'b1, ACC_DET_RE, ACC_DET_IM) :
            complex_part(h0_at(0, 0), h0_at(1, 1), low[1:0], 1'b0, ACC_DET_RE, ACC_DET_IM);
      end
      3'd4: begin
        plan = low[2] ? complex_part(h0_at(0, 1), h1_at(1, 0), low[1:0], 1'b1, ACC_F_RE, ACC_F_IM) :
            complex_part(h0_at(1, 1), h1_at(0, 0), low[1:0], 1'b0, ACC_F_RE, ACC_F_IM);
      end
      3'd5: begin
        plan = low[2] ? complex_part(h0_at(1, 0), h1_at(0, 1), low[1:0], 1'b0, ACC_F_RE, ACC_F_IM) :
            complex_part(h0_at(0, 0), h1_at(1, 1), low[1:0], 1'b1, ACC_F_RE, ACC_F_IM);
      end
      3'd6: begin
        plan = low[2] ?
            complex_part(h0_at(0, 1), h1_at(1, 1), low[1:0], 1'b1, ACC_B01_RE, ACC_B01_IM) :
            complex_part(h0_at(1, 1), h1_at(0, 1), low[1:0], 1'b0, ACC_B01_RE, ACC_B01_IM);
      end
      default: begin
        plan = low[2] ?
            complex_part(h0_at(1, 0), h1_at(0, 0), low[1:0], 1'b1, ACC_B10_RE, ACC_B10_IM) :
            complex_part(h0_at(0, 0), h1_at(1, 0), low[1:0], 1'b0, ACC_B10_RE, ACC_B10_IM);
      end
    endcase
    return plan;
  endfunction

  function automatic operand_t pick(matrix_t h0, matrix_t h1, source_t source);
    return source.matrix ? h1[source.row][source.column][source.component]
                         : h0[source.row][source.column][source.component];
  endfunction

  // ===========================================================================
  // Shared multiplier
  // ===========================================================================

  operand_t    [       5:0] dgd_terms_q;
  operand_t    [       1:0] det_cut_q;
  operand_t    [       2:0] pdl_terms_q;
  operand_t    [       1:0] d_cut_q;

  operand_a_t               operand_a_d;
  operand_t                 operand_b_d;
  plan_t                    plan_d;
  operand_a_t               operand_a_q;
  operand_t                 operand_b_q;
  plan_t                    plan_q;
  product_save_t            product_q;
  plan_t                    product_plan_q;

  // The plan of each main product is decoded a clock ahead
  main_plan_t               main_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_q <= '0;
    end else begin
      main_q <= main_plan(6'(step_q + 1'b1 - STEP_W'(STEP_MAIN)));
    end
  end

  always_comb begin
    logic       [3:0] index;
    operand_a_t       a;
    logic             negate;
    a           = '0;
    negate      = 1'b0;
    operand_b_d = '0;
    plan_d      = '0;
    index       = '0;
    if (busy_q && in_steps(step_q, STEP_GAIN, GAIN_PRODUCTS)) begin
      index = 4'(step_q - STEP_W'(STEP_GAIN));
      a = index[3] ? OPERAND_A_W'(slope_cut_q[index[2]][index[1]][index[0]])
                   : OPERAND_A_W'(response_cut_q[index[2]][index[1]][index[0]]);
      operand_b_d = operand_t'({1'b0, gain_q[index[1]]});
      plan_d.gain = 1'b1;
      plan_d.gain_index = index;
    end else if (busy_q && in_steps(step_q, STEP_MAIN, MAIN_PRODUCTS)) begin
      a = OPERAND_A_W'(pick(h0_q, h1_q, main_q.a));
      negate = main_q.negate;
      operand_b_d = pick(h0_q, h1_q, main_q.b);
      plan_d.targets = main_q.targets;
    end else if (busy_q && in_steps(step_q, STEP_DPROD, D_PRODUCTS)) begin
      // D = f^2 + 4*B01*B10 from the terms f.re, f.im, B01.re, B01.im,
      // B10.re, B10.im
      index = 4'(step_q - STEP_W'(STEP_DPROD));
      unique case (index[2:0])
        3'd0: {a, operand_b_d} = {OPERAND_A_W'(dgd_terms_q[0]), dgd_terms_q[0]};
        3'd1: {a, operand_b_d} = {OPERAND_A_W'(dgd_terms_q[1]), dgd_terms_q[1]};
        3'd2: {a, operand_b_d} = {OPERAND_A_W'(dgd_terms_q[0]), dgd_terms_q[1]};
        3'd3: {a, operand_b_d} = {OPERAND_A_W'(dgd_terms_q[2]), dgd_terms_q[4]};
        3'd4: {a, operand_b_d} = {OPERAND_A_W'(dgd_terms_q[3]), dgd_terms_q[5]};
        3'd5: {a, operand_b_d} = {OPERAND_A_W'(dgd_terms_q[2]), dgd_terms_q[5]};
        default: {a, operand_b_d} = {OPERAND_A_W'(dgd_terms_q[3]), dgd_terms_q[4]};
      endcase
      negate = (index[2:0] == 3'd1) || (index[2:0] == 3'd4);
      unique case (index[2:0])
        3'd0, 3'd1: plan_d.targets = target(ACC_SQUARE_RE);
        3'd2: plan_d.targets = target(ACC_SQUARE_IM);
        3'd3, 3'd4: plan_d.targets = target(ACC_CROSS_RE);
        default: plan_d.targets = target(ACC_CROSS_IM);
      endcase
    end else if (busy_q && in_steps(step_q, STEP_YPROD, 2)) begin
      index = 4'(step_q - STEP_W'(STEP_YPROD));
      a = OPERAND_A_W'(det_cut_q[index[0]]);
      operand_b_d = det_cut_q[index[0]];
      plan_d.targets = target(ACC_Y);
    end else if (busy_q && in_steps(step_q, STEP_RPROD, 3)) begin
      index = 4'(step_q - STEP_W'(STEP_RPROD));
      unique case (index[1:0])
        2'd0: operand_b_d = pdl_terms_q[0];
        2'd1: operand_b_d = pdl_terms_q[1];
        default: operand_b_d = pdl_terms_q[2];
      endcase
      a = OPERAND_A_W'(operand_b_d);
      plan_d.targets = target(ACC_R2);
    end else if (busy_q && in_steps(step_q, STEP_ZPROD, 2)) begin
      index = 4'(step_q - STEP_W'(STEP_ZPROD));
      a = OPERAND_A_W'(d_cut_q[index[0]]);
      operand_b_d = d_cut_q[index[0]];
      plan_d.targets = target(ACC_Z);
    end
    // Operand a has a bit more than its sources, so a negated -2^15 fits
    operand_a_d = negate ? -a : a;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_a_q    <= '0;
      operand_b_q    <= '0;
      plan_q         <= '0;
      product_q      <= '0;
      product_plan_q <= '0;
    end else begin
      operand_a_q <= operand_a_d;
      operand_b_q <= operand_b_d;
      product_q   <= wsc_multiplier#(OPERAND_A_W, MUL_W, TERM_W)::partial(operand_a_q, operand_b_q);

      // A soft reset drops the products in flight, so none of them reaches
      // the sums of the next evaluation
      if (clear_i) begin
        plan_q         <= '0;
        product_plan_q <= '0;
      end else begin
        plan_q         <= plan_d;
        product_plan_q <= plan_q;
      end
    end
  end

  // ===========================================================================
  // Gain products and accumulators
  // ===========================================================================

  acc_t [ACCS-1:0] acc_q;
  gained_t         gained_product;

  assign gained_product = GAINED_W'(wsc_adder#(TERM_W)::prefix_add(product_q.sum, product_q.carry));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gained_q <= '0;
      acc_q    <= '0;
    end else if (start || clear_i) begin
      acc_q <= '0;
    end else begin
      product_save_t acc_save;
      if (product_plan_q.gain) begin
        gained_q[product_plan_q.gain_index[3]][product_plan_q.gain_index[2]]
            [product_plan_q.gain_index[1]][product_plan_q.gain_index[0]] <= gained_product;
      end
      for (int i = 0; i < ACCS; i++) begin
        if (product_plan_q.targets[i]) begin
          // The specialization of the product's own rows, because the formal
          // tools' reader fails on two specializations of one function here
          acc_save = wsc_carry_save#(TERM_W, MUL_W + 1)::compress(acc_q[i], product_q.sum,
                                                                  product_q.carry);
          acc_q[i] <= wsc_adder#(TERM_W)::prefix_add(acc_save.sum, acc_save.carry);
        end
      end
    end
  end

  // ===========================================================================
  // Row delays in quarter taps
  // ===========================================================================

  // Candidates x = 1 .. 4C count from 4n - r down, x = 0 .. 1 - 4C from 4n up
  quot_t  [NUM_POL-1:0]                  above_q;
  quot_t  [NUM_POL-1:0]                  below_q;
  quot_t  [NUM_POL-1:0]                  power_q;
  logic   [NUM_POL-1:0][CANDIDATE_W-1:0] count_q;
  delay_t [NUM_POL-1:0]                  delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
      below_q <= '0;
      power_q <= '0;
      count_q <= '0;
      delay_q <= '0;
    end else if (busy_q && phase_q[STEP_QUOT]) begin
      for (int p = 0; p < NUM_POL; p++) begin
        quot_t moment;
        quot_t power;
        moment = QUOT_W'(acc_q[int'(ACC_N0)+p]) <<< 2;
        power  = QUOT_W'(acc_q[int'(ACC_R0)+p]);
        power_q[p] <= power;
        above_q[p] <= wsc_adder#(TERM_W)::prefix_subtract(moment, power);
        below_q[p] <= moment;
        count_q[p] <= '0;
      end
    end else if (busy_q && in_steps(step_q, STEP_QUOT + 1, QUARTERS)) begin
      for (int p = 0; p < NUM_POL; p++) begin
        count_q[p] <= count_q[p] + CANDIDATE_W'(!above_q[p][QUOT_W-1])
                    + CANDIDATE_W'(!below_q[p][QUOT_W-1]);
        above_q[p] <= wsc_adder#(TERM_W)::prefix_subtract(above_q[p], power_q[p]);
        below_q[p] <= wsc_adder#(TERM_W)::prefix_add(below_q[p], power_q[p]);
      end
    end else if (busy_q && phase_q[STEP_QUOT+QUARTERS+1]) begin
      for (int p = 0; p < NUM_POL; p++) begin
        delay_q[p] <= (power_q[p] == '0) ? '0 :
            ROW_DELAY_W'($signed({1'b0, count_q[p]}) - $signed((CANDIDATE_W + 1)'(QUARTERS)));
      end
    end
  end

  assign row_delay_o = delay_q;

  // ===========================================================================
  // DGD and PDL terms
  // ===========================================================================

  logic     [MON_MAG_W-1:0] dgd_or_q;
  logic     [MON_MAG_W-1:0] det_or_q;
  logic     [MON_MAG_W-1:0] gram_or_q;
  logic     [MON_MAG_W-1:0] d_or_q;
  logic     [  SHIFT_W-1:0] gram_shift_q;
  logic     [  SHIFT_W-1:0] dgd_shift_q;
  logic     [  SHIFT_W-1:0] det_shift_q;
  logic     [  SHIFT_W-1:0] d_shift_q;
  operand_t [          3:0] gram_cut_q;
  logic     [    MUL_W-1:0] s2_q;
  form_t    [          1:0] d_form_q;

  // Sets of the accumulators starting at first, padded with zeros
  function automatic wide_t [CUT_N-1:0] acc_set(acc_t [ACCS-1:0] acc, acc_e first,
                                                int unsigned count);
    wide_t [CUT_N-1:0] result;
    result = '0;
    for (int i = 0; i < count; i++) begin
      result[i] = MON_MAG_W'(acc[int'(first)+i]);
    end
    return result;
  endfunction

  wide_t [CUT_N-1:0] dgd_wide;
  wide_t [CUT_N-1:0] det_wide;
  wide_t [CUT_N-1:0] gram_wide;
  wide_t [CUT_N-1:0] d_wide;

  assign dgd_wide  = acc_set(acc_q, ACC_F_RE, 6);
  assign det_wide  = acc_set(acc_q, ACC_DET_RE, 2);
  assign gram_wide = acc_set(acc_q, ACC_A, 4);

  always_comb begin
    d_wide    = '0;
    d_wide[0] = MON_MAG_W'(d_form_q[0]);
    d_wide[1] = MON_MAG_W'(d_form_q[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dgd_or_q    <= '0;
      det_or_q    <= '0;
      gram_or_q   <= '0;
      d_or_q      <= '0;
      gram_shift_q <= '0;
      dgd_shift_q <= '0;
      det_shift_q <= '0;
      d_shift_q   <= '0;
      dgd_terms_q <= '0;
      det_cut_q   <= '0;
      gram_cut_q  <= '0;
      pdl_terms_q <= '0;
      s2_q        <= '0;
      d_form_q    <= '0;
      d_cut_q     <= '0;
    end else if (busy_q) begin
      if (phase_q[STEP_CUT_B_OR]) begin
        dgd_or_q  <= magnitude_or(dgd_wide);
        det_or_q  <= magnitude_or(det_wide);
        gram_or_q <= magnitude_or(gram_wide);
      end
      if (phase_q[STEP_CUT_B_SHIFT]) begin
        dgd_shift_q  <= cut_shift(dgd_or_q, 13);
        det_shift_q  <= cut_shift(det_or_q, 14);
        gram_shift_q <= cut_shift(gram_or_q, 13);
      end
      if (phase_q[STEP_CUT_B]) begin
        for (int i = 0; i < CUT_N; i++) begin
          if (i < 6) dgd_terms_q[i] <= cut_value(dgd_wide[i], dgd_shift_q);
          if (i < 2) det_cut_q[i] <= cut_value(det_wide[i], det_shift_q);
          if (i < 4) gram_cut_q[i] <= cut_value(gram_wide[i], gram_shift_q);
        end
      end
      if (phase_q[STEP_TERMS]) begin
        s2_q           <= MUL_W'(gram_cut_q[0] + gram_cut_q[1]);
        pdl_terms_q[0] <= gram_cut_q[0] - gram_cut_q[1];
        pdl_terms_q[1] <= gram_cut_q[2] <<< 1;
        pdl_terms_q[2] <= gram_cut_q[3] <<< 1;
      end
      if (phase_q[STEP_DFORM]) begin
        d_form_q[0] <= FORM_W'(wsc_adder#(TERM_W)::prefix_add(
            acc_q[ACC_SQUARE_RE], acc_q[ACC_CROSS_RE] <<< 2
        ));
        d_form_q[1] <= FORM_W'(wsc_adder#(TERM_W)::prefix_add(
            acc_q[ACC_SQUARE_IM] <<< 1, acc_q[ACC_CROSS_IM] <<< 2
        ));
      end
      if (phase_q[STEP_CUT_D_OR]) begin
        d_or_q <= magnitude_or(d_wide);
      end
      if (phase_q[STEP_CUT_D_SHIFT]) begin
        d_shift_q <= cut_shift(d_or_q, 14);
      end
      if (phase_q[STEP_CUT_D]) begin
        d_cut_q[0] <= cut_value(d_wide[0], d_shift_q);
        d_cut_q[1] <= cut_value(d_wide[1], d_shift_q);
      end
    end
  end

  // ===========================================================================
  // Logarithms and tables
  // ===========================================================================

  log_parts_t  [        3:0]            parts_q;
  logic        [        3:0]            zero_q;
  logic        [        3:0][LOG_W-1:0] log_q;
  logic signed [RATIO_W-1:0]            pdl_ratio_q;
  logic signed [RATIO_W-1:0]            dgd_ratio_q;
  logic        [  PDL_W-1:0]            pdl_code_q;
  logic        [  DGD_W-1:0]            dgd_code_q;

  // Values 0 to 3: S2, R2, z, y
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parts_q     <= '0;
      zero_q      <= '0;
      log_q       <= '0;
      pdl_ratio_q <= '0;
      dgd_ratio_q <= '0;
      pdl_code_q  <= '0;
      dgd_code_q  <= '0;
    end else if (busy_q) begin
      if (phase_q[STEP_PARTS]) begin
        logic [3:0][MON_LOG_IN_W-1:0] values;
        values[0] = MON_LOG_IN_W'(s2_q);
        values[1] = MON_LOG_IN_W'(unsigned'(acc_q[ACC_R2]));
        values[2] = MON_LOG_IN_W'(unsigned'(acc_q[ACC_Z]));
        values[3] = MON_LOG_IN_W'(unsigned'(acc_q[ACC_Y]));
        for (int i = 0; i < 4; i++) begin
          parts_q[i] <= log_parts(values[i]);
          zero_q[i]  <= (values[i] == '0);
        end
      end
      if (phase_q[STEP_LOG]) begin
        for (int i = 0; i < 4; i++) begin
          log_q[i] <= log_value(parts_q[i]);
        end
      end
      if (phase_q[STEP_RATIO]) begin
        logic signed [RATIO_W-1:0] twice;
        pdl_ratio_q <= RATIO_W'({log_q[0], 1'b0}) - RATIO_W'(log_q[1]);
        twice = RATIO_W'(1792) + RATIO_W'(log_q[2]) - RATIO_W'({log_q[3], 1'b0})
              + RATIO_W'({dgd_shift_q, 8'd0}) - RATIO_W'({det_shift_q, 8'd0})
              + RATIO_W'({d_shift_q, 7'd0});
        dgd_ratio_q <= twice >>> 1;
      end
      if (phase_q[STEP_TABLE]) begin
        if (zero_q[1]) begin
          pdl_code_q <= '0;
        end else if (pdl_ratio_q < 0) begin
          pdl_code_q <= PDL_W'(255);
        end else if (pdl_ratio_q > RATIO_W'(1023)) begin
          pdl_code_q <= PDL_TABLE[1023];
        end else begin
          pdl_code_q <= PDL_TABLE[pdl_ratio_q[9:0]];
        end

        if (zero_q[3]) begin
          dgd_code_q <= DGD_W'(4095);
        end else if (zero_q[2] || (dgd_ratio_q < 0)) begin
          dgd_code_q <= '0;
        end else if (dgd_ratio_q >= RATIO_W'(12 * 128)) begin
          dgd_code_q <= DGD_W'(4095);
        end else begin
          dgd_code_q <= DGD_W'(({11'd0, EXP_FRACTION[dgd_ratio_q[6:0]]} << dgd_ratio_q[10:7])
                               >> 10);
        end
      end
    end
  end

  // ===========================================================================
  // Result registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pdl_word_o <= '0;
      dgd_word_o <= '0;
    end else if (clear_i) begin
      pdl_word_o <= '0;
      dgd_word_o <= '0;
    end else if (write) begin
      // The register fields hold the low four bits of the epoch
      pdl_word_o        <= '0;
      dgd_word_o        <= '0;
      pdl_word_o[11:8]  <= epoch_q[REG_EPOCH_W-1:0];
      dgd_word_o[19:16] <= epoch_q[REG_EPOCH_W-1:0];
      if (!zero_q[0]) begin
        pdl_word_o[7:0]  <= pdl_code_q;
        pdl_word_o[31]   <= 1'b1;
        dgd_word_o[11:0] <= dgd_code_q;
        dgd_word_o[31]   <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(taps_check, (T % 2 == 1) && (T >= 7) && (T <= 15))
  `WSC_ASSERT_STATIC(width_check, (PDL_W == 8) && (DGD_W == 12) && (EPOCH_W >= 4))
  localparam bit SCHEDULE_OK = (STEP_QUOT + QUARTERS + 1 < STEP_WRITE)
      && (STEP_MAIN + MAIN_PRODUCTS + 2 == STEP_CUT_B_OR)
      && (STEP_GAIN + GAIN_PRODUCTS + 2 == STEP_CUT_H_OR) && (STEP_ZPROD + 4 == STEP_PARTS);

  `WSC_ASSERT_STATIC(schedule_check, SCHEDULE_OK)
  `WSC_ASSERT_STATIC(delay_width_check, 2 ** (ROW_DELAY_W - 1) > QUARTERS)

  logic powers_negative;
  logic delay_outside;

  always_comb begin
    powers_negative = 1'b0;
    for (int i = 0; i < ACCS; i++) begin
      if ((acc_e'(i) inside {ACC_A, ACC_B, ACC_R0, ACC_R1, ACC_Y, ACC_R2, ACC_Z})
          && acc_q[i][TERM_W-1]) begin
        powers_negative = 1'b1;
      end
    end
    delay_outside = 1'b0;
    for (int p = 0; p < NUM_POL; p++) begin
      if ((int'(delay_q[p]) < -QUARTERS) || (int'(delay_q[p]) > QUARTERS)) begin
        delay_outside = 1'b1;
      end
    end
  end

  // The phase check also bounds the step by STEP_WRITE
  `WSC_ASSERT(step_range_a, busy_q |-> (step_q != '0), clk_i, rst_ni)
  `WSC_ASSERT(summing_step_a, summing_q == (busy_q && (32'(step_q) <= T)), clk_i, rst_ni)
  `WSC_ASSERT(phase_step_a, phase_q == (busy_q ? (STEP_WRITE + 1)'(1) << step_q : '0), clk_i,
              rst_ni)
  `WSC_ASSERT(one_destination_a, !(product_plan_q.gain && (product_plan_q.targets != '0)), clk_i,
              rst_ni)
  `WSC_ASSERT(powers_positive_a, !powers_negative, clk_i, rst_ni)
  `WSC_ASSERT(no_product_at_start_a, start |-> (plan_q == '0) && (product_plan_q == '0), clk_i,
              rst_ni)
  `WSC_ASSERT(delay_range_a, !delay_outside, clk_i, rst_ni)

  `WSC_COVER(written_c, write, clk_i, rst_ni)
  `WSC_COVER(singular_c, write && !zero_q[0] && zero_q[3], clk_i, rst_ni)
  `WSC_COVER(pdl_nonzero_c, pdl_word_o[7:0] != '0, clk_i, rst_ni)
  `WSC_COVER(dgd_nonzero_c, dgd_word_o[11:0] != '0, clk_i, rst_ni)
  `WSC_COVER(delay_off_centre_c, write && (delay_q[0] != '0), clk_i, rst_ni)

endmodule

// =============================================================================
// wsc_blind_error.sv: CMA-QAM error of the selected symbols
// =============================================================================

`include "wsc_assert.svh"

module wsc_blind_error
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned S = SYMBOLS_PRODUCT
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    // Only the ring powers of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       x_valid_i,
    input  xsym_t [     NUM_POL-1:0][           S-1:0] x_sym_i,
    input  xtag_t                                      x_tag_i,
    input  logic  [NUM_SELECTED-1:0][             3:0] sel_slot_i,
    output logic                                       e_valid_o,
    output err_t  [     NUM_POL-1:0][NUM_SELECTED-1:0] e_o,
    output logic  [     EPOCH_W-1:0]                   e_epoch_o
);

  localparam int unsigned SLOT_W = $clog2(S);
  localparam logic signed [DELTA_RND_W-1:0] DELTA_MAX = DELTA_RND_W'((1 << (DELTA_P_W - 1)) - 1);
  localparam logic signed [DELTA_RND_W-1:0] DELTA_MIN = -DELTA_MAX;
  localparam logic signed [ERR_RND_W-1:0] ERR_MAX = ERR_RND_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [ERR_RND_W-1:0] ERR_MIN = -ERR_MAX;
  localparam logic [X_W-1:0] X_WRAP = {1'b1, (X_W - 1)'(0)};
  localparam logic [DELTA_P_W-1:0] DELTA_WRAP = {1'b1, (DELTA_P_W - 1)'(0)};
  localparam logic [ERR_W-1:0] ERR_WRAP = {1'b1, (ERR_W - 1)'(0)};

  typedef xsym_t [NUM_POL-1:0][NUM_SELECTED-1:0] pick_t;
  typedef logic [RING_MAX-1:0][RING_W-1:0] rings_t;

  // Stage n is held at clock n after the butterfly output clock
  logic [BLIND_LAT:1] valid_q;
  logic [BLIND_LAT:1][EPOCH_W-1:0] epoch_q;
  logic [3:1][RING_MAX-1:0] ring_en_q;

  pick_t pick;
  rings_t rings;
  logic [RING_MAX-1:0] ring_en;

  pick_t pick_1_q, pick_2_q, pick_3_q, pick_4_q, pick_5_q;
  rings_t rings_1_q, rings_2_q;

  logic [NUM_POL-1:0][NUM_SELECTED-1:0][SQUARE_W-1:0] square_re_q, square_im_q;

  logic signed [DIFF_W-1:0] diff_d[NUM_POL][NUM_SELECTED][RING_MAX];
  logic signed [DIFF_W-1:0] diff_q[NUM_POL][NUM_SELECTED][RING_MAX];
  logic [MAG_W-1:0] mag_d[NUM_POL][NUM_SELECTED][RING_MAX];
  logic [MAG_W-1:0] mag_q[NUM_POL][NUM_SELECTED][RING_MAX];

  logic signed [DELTA_P_W-1:0] cand_d[NUM_POL][NUM_SELECTED][RING_MAX];
  logic signed [DELTA_P_W-1:0] cand_q[NUM_POL][NUM_SELECTED][RING_MAX];
  logic [NUM_POL-1:0][NUM_SELECTED-1:0][RING_MAX-1:0] win_d, win_q;

  logic signed [ DELTA_P_W-1:0] delta_d  [NUM_POL][NUM_SELECTED];
  logic signed [ DELTA_P_W-1:0] delta_q  [NUM_POL][NUM_SELECTED];

  logic signed [ERR_PROD_W-1:0] prod_re_q[NUM_POL][NUM_SELECTED];
  logic signed [ERR_PROD_W-1:0] prod_im_q[NUM_POL][NUM_SELECTED];

  err_t [NUM_POL-1:0][NUM_SELECTED-1:0] err_d, err_q;

  // ===========================================================================
  // Valid and epoch pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      epoch_q   <= '0;
      ring_en_q <= '0;
    end else begin
      valid_q   <= clear_i ? '0 : {valid_q[BLIND_LAT-1:1], x_valid_i};
      epoch_q   <= {epoch_q[BLIND_LAT-1:1], x_tag_i.epoch};
      ring_en_q <= {ring_en_q[2:1], ring_en};
    end
  end

  // ===========================================================================
  // Clock 0: symbol and ring selection
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        pick[p][i] = x_sym_i[p][sel_slot_i[i][SLOT_W-1:0]];
      end
    end
  end

  // Ring h of the format in slot h, unused slots disabled
  always_comb begin
    rings   = '0;
    ring_en = '0;
    unique case (x_tag_i.tag.format)
      FMT_QAM16: begin
        for (int h = 0; h < RINGS_QAM16; h++) begin
          rings[h]   = cfg_i.ring_power[RING_BASE_QAM16+h];
          ring_en[h] = 1'b1;
        end
      end
      FMT_QAM64: begin
        for (int h = 0; h < RINGS_QAM64; h++) begin
          rings[h]   = cfg_i.ring_power[RING_BASE_QAM64+h];
          ring_en[h] = 1'b1;
        end
      end
      default: begin
        rings[0]   = cfg_i.ring_power[RING_BASE_QPSK];
        ring_en[0] = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    pick_1_q  <= pick;
    rings_1_q <= rings;
  end

  // ===========================================================================
  // Clock 1: squares
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        square_re_q[p][i] <= SQUARE_W'(pick_1_q[p][i].re * pick_1_q[p][i].re);
        square_im_q[p][i] <= SQUARE_W'(pick_1_q[p][i].im * pick_1_q[p][i].im);
      end
    end
    pick_2_q  <= pick_1_q;
    rings_2_q <= rings_1_q;
  end

  // ===========================================================================
  // Clock 2: ring differences and their magnitudes
  // ===========================================================================

  // Both signs of the difference are formed in parallel, so the magnitude
  // costs one adder level.
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        for (int h = 0; h < RING_MAX; h++) begin
          logic signed [DIFF_W-1:0] ring;
          logic signed [DIFF_W-1:0] square_re;
          logic signed [DIFF_W-1:0] square_im;
          ring = DIFF_W'(rings_2_q[h]);
          square_re = DIFF_W'(square_re_q[p][i]);
          square_im = DIFF_W'(square_im_q[p][i]);
          diff_d[p][i][h] = ring - square_re - square_im;
          mag_d[p][i][h] = diff_d[p][i][h][DIFF_W-1] ? MAG_W'(square_re + square_im - ring) :
              MAG_W'(diff_d[p][i][h]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    diff_q   <= diff_d;
    mag_q    <= mag_d;
    pick_3_q <= pick_2_q;
  end

  // ===========================================================================
  // Clock 3: nearest ring and rounded candidates
  // ===========================================================================

  function automatic logic signed [DELTA_P_W-1:0] round_delta(logic signed [DIFF_W-1:0] diff);
    logic signed [DELTA_RND_W-1:0] rounded;
    rounded = DELTA_RND_W'((DIFF_W + 1)'(diff) + (DIFF_W + 1)'(1 << (DELTA_RND_SHIFT - 1)) >>>
                           DELTA_RND_SHIFT);
    if (rounded > DELTA_MAX) begin
      return DELTA_MAX[DELTA_P_W-1:0];
    end
    if (rounded < DELTA_MIN) begin
      return DELTA_MIN[DELTA_P_W-1:0];
    end
    return rounded[DELTA_P_W-1:0];
  endfunction

  // Ring h wins when it is strictly nearer than every lower ring and no
  // farther than every higher ring, which gives the lowest ring on a tie.
  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        for (int h = 0; h < RING_MAX; h++) begin
          logic win;
          win = ring_en_q[3][h];
          for (int j = 0; j < RING_MAX; j++) begin
            if (j < h && ring_en_q[3][j] && mag_q[p][i][j] <= mag_q[p][i][h]) begin
              win = 1'b0;
            end
            if (j > h && ring_en_q[3][j] && mag_q[p][i][j] < mag_q[p][i][h]) begin
              win = 1'b0;
            end
          end
          win_d[p][i][h]  = win;
          cand_d[p][i][h] = round_delta(diff_q[p][i][h]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    win_q    <= win_d;
    cand_q   <= cand_d;
    pick_4_q <= pick_3_q;
  end

  // ===========================================================================
  // Clock 4: dP of the nearest ring
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        delta_d[p][i] = '0;
        for (int h = 0; h < RING_MAX; h++) begin
          delta_d[p][i] |= win_q[p][i][h] ? cand_q[p][i][h] : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    delta_q  <= delta_d;
    pick_5_q <= pick_4_q;
  end

  // ===========================================================================
  // Clock 5: dP * X
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        prod_re_q[p][i] <= delta_q[p][i] * pick_5_q[p][i].re;
        prod_im_q[p][i] <= delta_q[p][i] * pick_5_q[p][i].im;
      end
    end
  end

  // ===========================================================================
  // Clock 6: rounding and saturation of e
  // ===========================================================================

  function automatic logic signed [ERR_W-1:0] round_err(logic signed [ERR_PROD_W-1:0] product);
    logic signed [ERR_RND_W-1:0] rounded;
    rounded = ERR_RND_W'((ERR_PROD_W + 1)'(product) + (ERR_PROD_W + 1)'(1 << (ERR_SHIFT - 1)) >>>
                         ERR_SHIFT);
    if (rounded > ERR_MAX) begin
      return ERR_MAX[ERR_W-1:0];
    end
    if (rounded < ERR_MIN) begin
      return ERR_MIN[ERR_W-1:0];
    end
    return rounded[ERR_W-1:0];
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int i = 0; i < NUM_SELECTED; i++) begin
        err_d[p][i].re = round_err(prod_re_q[p][i]);
        err_d[p][i].im = round_err(prod_im_q[p][i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= err_d;
  end

  assign e_valid_o = valid_q[BLIND_LAT];
  assign e_o       = err_q;
  assign e_epoch_o = epoch_q[BLIND_LAT];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT_STATIC(g_symbols_pow2, S >= NUM_SELECTED && S <= 16 && (1 << SLOT_W) == S)

`ifndef SYNTHESIS
  logic [BLIND_LAT:1] clear_seen_q;
  logic [BLIND_LAT:1] x_valid_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_seen_q   <= '1;
      x_valid_seen_q <= '0;
    end else begin
      clear_seen_q   <= {clear_seen_q[BLIND_LAT-1:1], clear_i};
      x_valid_seen_q <= {x_valid_seen_q[BLIND_LAT-1:1], x_valid_i};
    end
  end

  `WSC_ASSERT(a_e_valid_latency, (clear_seen_q == '0) |-> (e_valid_o == x_valid_seen_q[BLIND_LAT]),
              clk_i, rst_ni)
  `WSC_ASSERT(a_e_valid_origin, e_valid_o |-> x_valid_seen_q[BLIND_LAT], clk_i, rst_ni)
  `WSC_ASSERT(
      a_slot_in_range,
      x_valid_i |-> (int'(sel_slot_i[0]) < S && int'(sel_slot_i[1]) < S && int'(sel_slot_i[2]) < S && int'(sel_slot_i[3]) < S),
      clk_i, rst_ni)
  `WSC_ASSERT(a_format_legal,
              x_valid_i |-> (x_tag_i.tag.format inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}), clk_i,
              rst_ni)
  `WSC_ASSERT_KNOWN(a_e_valid_known, e_valid_o, clk_i, rst_ni)

  // Symmetric saturation of X, dP and e: the most negative code never appears
  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol_check
    for (genvar i = 0; i < NUM_SELECTED; i++) begin : g_sel_check
      `WSC_ASSERT(a_x_symmetric,
                  valid_q[1] |-> (pick_1_q[p][i].re != X_WRAP && pick_1_q[p][i].im != X_WRAP),
                  clk_i, rst_ni)
      `WSC_ASSERT(a_one_ring, valid_q[4] |-> $onehot(win_q[p][i]), clk_i, rst_ni)
      `WSC_ASSERT(a_delta_no_wrap, valid_q[5] |-> (delta_q[p][i] != DELTA_WRAP), clk_i, rst_ni)
      `WSC_ASSERT(a_err_no_wrap,
                  e_valid_o |-> (err_q[p][i].re != ERR_WRAP && err_q[p][i].im != ERR_WRAP), clk_i,
                  rst_ni)
    end
  end
`endif

endmodule

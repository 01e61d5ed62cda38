// =============================================================================
// wsc_grad_product.sv: gradient products and sum over selected symbols
// =============================================================================

`include "wsc_assert.svh"

module wsc_grad_product
  import wsc_pkg::*;
  import wsc_arith_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned T = TAPS_PRODUCT
) (
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    input  logic                                                                   clear_i,
    input  logic                                                                   e_valid_i,
    input  err_t    [NUM_POL-1:0][     NUM_POL-1:0][      T-1:0][NUM_SELECTED-1:0][1:0] e_i,
    input  logic    [EPOCH_W-1:0]                                                  e_epoch_i,
    input  logic                                                                   e_dd_i,
    input  logic                                                                   window_valid_i,
    input  sample_digits_t [NUM_POL-1:0][NUM_SELECTED-1:0][NUM_POL-1:0][T-1:0]     window_i,
    output logic                                                                   grad_valid_o,
    output logic    [EPOCH_W-1:0]                                                  grad_epoch_o,
    output logic                                                                   sum_dd_o,
    output grad_t   [NUM_POL-1:0][     NUM_POL-1:0][      T-1:0]                   grad_o
);

  localparam int unsigned STAGES = 2;

  // Eight real products per component, each in its Booth rows, and the
  // sign extensions of all of them in one more row. The products' clock
  // leaves six rows, and the next clock ends the sum.
  localparam int unsigned PRODUCTS = 2 * NUM_SELECTED;
  localparam int unsigned PRODUCT_ROWS = booth_rows(SAMPLE_W);
  localparam int unsigned SUM_ROWS = PRODUCTS * PRODUCT_ROWS + 1;
  localparam int unsigned HELD_ROWS = 6;

  typedef wsc_booth#(SAMPLE_W, ERR_W, GRAD_W)::digits_t digits_t;
  typedef wsc_booth#(SAMPLE_W, ERR_W, GRAD_W)::rows_t product_rows_t;
  typedef wsc_carry_save#(GRAD_W, SUM_ROWS)::rows_t sum_rows_t;
  typedef wsc_carry_save#(GRAD_W, SUM_ROWS)::save_t save_t;
  typedef logic [HELD_ROWS-1:0][GRAD_W-1:0] held_rows_t;

  localparam logic [GRAD_W-1:0] EXTENSIONS = wsc_booth#(SAMPLE_W, ERR_W, GRAD_W)::offset(PRODUCTS);

  typedef struct packed {
    held_rows_t re;
    held_rows_t im;
  } grad_rows_t;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][EPOCH_W-1:0] epoch_q;
  logic sum_dd_q;

  grad_rows_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] rows_d, rows_q;
  grad_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] grad_d, grad_q;

  // ===========================================================================
  // Valid, epoch and source
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      epoch_q  <= '0;
      sum_dd_q <= 1'b0;
    end else begin
      valid_q  <= clear_i ? '0 : {valid_q[STAGES-2:0], e_valid_i};
      epoch_q  <= {epoch_q[STAGES-2:0], e_epoch_i};
      sum_dd_q <= e_dd_i;
    end
  end

  // ===========================================================================
  // Products e_p[k_i] * conj(R_q[2k_i + 1 - t]) and their sum
  // ===========================================================================

  // Re: e.re * R.re + e.im * R.im, and im: e.im * R.re - e.re * R.im. The
  // samples arrive recoded, so the errors meet only the row selects and
  // the tree.
  function automatic held_rows_t reduced(sum_rows_t rows);
    // Rows past the held ones are zero after the reduction
    /* verilator lint_off UNUSEDSIGNAL */
    sum_rows_t level;
    /* verilator lint_on UNUSEDSIGNAL */
    level = wsc_carry_save#(GRAD_W, SUM_ROWS)::reduce(rows, SUM_ROWS, HELD_ROWS);
    return level[HELD_ROWS-1:0];
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          sum_rows_t rows_re;
          sum_rows_t rows_im;
          product_rows_t product;
          digits_t im_negated;
          for (int i = 0; i < NUM_SELECTED; i++) begin
            im_negated = wsc_booth#(SAMPLE_W, ERR_W, GRAD_W)::negate(window_i[p][i][q][t].im);
            product = wsc_booth#(SAMPLE_W, ERR_W, GRAD_W)::rows(window_i[p][i][q][t].re,
                                                                e_i[p][q][t][i][0].re);
            rows_re[(2*i)*PRODUCT_ROWS+:PRODUCT_ROWS] = product;
            product = wsc_booth#(SAMPLE_W, ERR_W, GRAD_W)::rows(window_i[p][i][q][t].im,
                                                                e_i[p][q][t][i][0].im);
            rows_re[(2*i+1)*PRODUCT_ROWS+:PRODUCT_ROWS] = product;
            product = wsc_booth#(SAMPLE_W, ERR_W, GRAD_W)::rows(window_i[p][i][q][t].re,
                                                                e_i[p][q][t][i][1].im);
            rows_im[(2*i)*PRODUCT_ROWS+:PRODUCT_ROWS] = product;
            product = wsc_booth#(SAMPLE_W, ERR_W, GRAD_W)::rows(im_negated, e_i[p][q][t][i][1].re);
            rows_im[(2*i+1)*PRODUCT_ROWS+:PRODUCT_ROWS] = product;
          end
          rows_re[SUM_ROWS-1] = EXTENSIONS;
          rows_im[SUM_ROWS-1] = EXTENSIONS;
          rows_d[p][q][t].re = reduced(rows_re);
          rows_d[p][q][t].im = reduced(rows_im);
        end
      end
    end
  end

  // Taken in every clock and read only when valid, so that the late error
  // valid does not enable every row register
  always_ff @(posedge clk_i) begin
    rows_q <= rows_d;
  end

  function automatic logic signed [GRAD_W-1:0] sum_of(held_rows_t held);
    sum_rows_t rows;
    save_t sum;
    rows = '0;
    rows[HELD_ROWS-1:0] = held;
    sum = wsc_carry_save#(GRAD_W, SUM_ROWS)::tree(rows, HELD_ROWS);
    return wsc_adder#(GRAD_W)::prefix_add(sum.sum, sum.carry);
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          grad_d[p][q][t].re = sum_of(rows_q[p][q][t].re);
          grad_d[p][q][t].im = sum_of(rows_q[p][q][t].im);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    grad_q <= grad_d;
  end

  assign grad_valid_o = valid_q[STAGES-1];
  assign grad_epoch_o = epoch_q[STAGES-1];
  assign sum_dd_o     = sum_dd_q;
  assign grad_o       = grad_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT(a_window_with_error, e_valid_i |-> window_valid_i, clk_i, rst_ni)
  `WSC_ASSERT_KNOWN(a_grad_valid_known, grad_valid_o, clk_i, rst_ni)

endmodule

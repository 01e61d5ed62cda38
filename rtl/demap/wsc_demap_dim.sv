// =============================================================================
// wsc_demap_dim.sv: max-log bit metrics of one symbol dimension
// =============================================================================

`include "wsc_assert.svh"

module wsc_demap_dim
  import wsc_pkg::*;
#(
    parameter int unsigned LAMBDA_W = 14
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic signed [     Z_W-1:0] y_i,
    input  format_e                    format_i,
    output logic signed [LAMBDA_W-1:0] lambda_o[3]
);

  localparam int unsigned A_QAM16 = 40;
  localparam int unsigned A_QAM64 = 20;

  logic signed [Z_W-1:0] y_q;
  logic [Z_W-1:0] magnitude_d, magnitude_q;
  logic [2:0] far_d, far_q;
  format_e format_q;
  logic signed [LAMBDA_W-1:0] triple_d, triple_q;
  logic signed [LAMBDA_W-1:0] offset_d, offset_q;

  logic signed [LAMBDA_W-1:0] y, u;
  logic signed [LAMBDA_W-1:0] sign_term;

  // ===========================================================================
  // Segment selection
  // ===========================================================================

  function automatic logic beyond(logic signed [Z_W-1:0] value, logic signed [Z_W-1:0] bound);
    return value >= bound || value <= -bound;
  endfunction

  // far_d[i] marks |y| >= 2(i+1)A of the format
  always_comb begin
    far_d = '0;
    unique case (format_i)
      FMT_QAM16: begin
        far_d[0] = beyond(y_i, Z_W'(2 * A_QAM16));
      end
      FMT_QAM64: begin
        far_d[0] = beyond(y_i, Z_W'(2 * A_QAM64));
        far_d[1] = beyond(y_i, Z_W'(4 * A_QAM64));
        far_d[2] = beyond(y_i, Z_W'(6 * A_QAM64));
      end
      default: far_d = '0;
    endcase
  end

  assign magnitude_d = y_i[Z_W-1] ? -y_i : y_i;

  // Slope 3 and the signed offset of the sign bit are formed a clock
  // early, so that the metric clock holds a single adder. The offset has
  // the sign opposite to y.
  always_comb begin
    logic signed [LAMBDA_W-1:0] offset;
    triple_d = (LAMBDA_W'(y_i) <<< 1) + LAMBDA_W'(y_i);
    unique case (far_d)
      3'b001:  offset = LAMBDA_W'(2 * (format_i == FMT_QAM16 ? A_QAM16 : A_QAM64));
      3'b011:  offset = LAMBDA_W'(6 * A_QAM64);
      3'b111:  offset = LAMBDA_W'(12 * A_QAM64);
      default: offset = '0;
    endcase
    offset_d = y_i[Z_W-1] ? offset : -offset;
  end

  always_ff @(posedge clk_i) begin
    y_q         <= y_i;
    magnitude_q <= magnitude_d;
    far_q       <= far_d;
    format_q    <= format_i;
    triple_q    <= triple_d;
    offset_q    <= offset_d;
  end

  // ===========================================================================
  // Piecewise-linear metrics
  // ===========================================================================

  assign y = LAMBDA_W'(y_q);
  assign u = $signed({{(LAMBDA_W - Z_W) {1'b0}}, magnitude_q});

  // Sign bit: slope 1 to 4 in y, offset of the sign opposite to y. QPSK
  // always takes slope 1 and no offset, whatever its amplitude.
  always_comb begin
    unique case (far_q)
      3'b001:  sign_term = y <<< 1;
      3'b011:  sign_term = triple_q;
      3'b111:  sign_term = y <<< 2;
      default: sign_term = y;
    endcase
    lambda_o[0] = sign_term + offset_q;
  end

  // Bits 1 and 2 depend on |y| only
  always_comb begin
    lambda_o[1] = '0;
    lambda_o[2] = '0;
    unique case (format_q)
      FMT_QAM16: begin
        lambda_o[1] = u - LAMBDA_W'(2 * A_QAM16);
      end
      FMT_QAM64: begin
        if (!far_q[0]) begin
          lambda_o[1] = (u <<< 1) - LAMBDA_W'(6 * A_QAM64);
        end else if (!far_q[2]) begin
          lambda_o[1] = u - LAMBDA_W'(4 * A_QAM64);
        end else begin
          lambda_o[1] = (u <<< 1) - LAMBDA_W'(10 * A_QAM64);
        end
        if (!far_q[1]) begin
          lambda_o[2] = LAMBDA_W'(2 * A_QAM64) - u;
        end else begin
          lambda_o[2] = u - LAMBDA_W'(6 * A_QAM64);
        end
      end
      default: begin
        lambda_o[1] = '0;
        lambda_o[2] = '0;
      end
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT(a_format_legal, valid_i |-> format_i inside {FMT_QPSK, FMT_QAM16, FMT_QAM64}, clk_i,
              rst_ni)
  `WSC_ASSERT(a_y_symmetric, valid_i |-> y_i != -(1 << (Z_W - 1)), clk_i, rst_ni)
  `WSC_ASSERT(a_far_thermometer, $past(valid_i) |-> far_q inside {3'b000, 3'b001, 3'b011, 3'b111},
              clk_i, rst_ni)

  `WSC_ASSERT_STATIC(g_lambda_fits, LAMBDA_W >= Z_W + 2)

endmodule

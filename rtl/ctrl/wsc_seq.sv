// =============================================================================
// wsc_seq.sv: acquisition sequencer
// =============================================================================

`include "wsc_assert.svh"

module wsc_seq
  import wsc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic soft_reset_i,
    input logic init_staged_i,
    input logic adapt_en_i,
    input logic los_i,

    // Load of the staging window
    input  logic load_pending_i,
    input  logic load_ack_i,
    output logic load_request_o,

    output seq_state_e state_o,
    output logic       change_o,
    output logic       adapt_o
);

  seq_state_e state_d;
  seq_state_e state_q;

  always_comb begin
    state_d        = state_q;
    load_request_o = 1'b0;
    if (soft_reset_i) begin
      state_d = SEQ_IDLE;
    end else if (!los_i) begin
      unique case (state_q)
        SEQ_IDLE: begin
          if (init_staged_i) begin
            state_d        = SEQ_INIT;
            load_request_o = 1'b1;
          end else begin
            state_d = SEQ_CMA_QAM;
          end
        end

        // Leave once the load is applied. Checking the pending bit as well
        // covers a load that was applied while LOS held the state.
        SEQ_INIT: begin
          if (load_ack_i || !load_pending_i) begin
            state_d = SEQ_CMA_QAM;
          end
        end

        SEQ_CMA_QAM: begin
          state_d = SEQ_CMA_QAM;
        end

        default: begin
          state_d = SEQ_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign state_o  = state_q;
  assign change_o = (state_d != state_q);
  assign adapt_o  = adapt_en_i && (state_q == SEQ_CMA_QAM);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `WSC_ASSERT(state_legal_a, state_q inside {SEQ_IDLE, SEQ_INIT, SEQ_CMA_QAM}, clk_i, rst_ni)
  `WSC_ASSERT(idle_after_soft_reset_a, soft_reset_i |=> state_q == SEQ_IDLE, clk_i, rst_ni)
  `WSC_ASSERT(frozen_by_los_a, los_i && !soft_reset_i |-> !change_o, clk_i, rst_ni)
  `WSC_ASSERT(init_requests_load_a, state_q == SEQ_IDLE && state_d == SEQ_INIT |=> load_pending_i,
              clk_i, rst_ni)

  `WSC_COVER(init_entered_c, state_q == SEQ_INIT, clk_i, rst_ni)
  `WSC_COVER(init_frozen_c, state_q == SEQ_INIT && los_i, clk_i, rst_ni)

endmodule

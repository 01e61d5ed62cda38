// =============================================================================
// wsc_seq_checker.sv: sequencer states and progress bounds
// =============================================================================

`include "wsc_assert.svh"

module wsc_seq_checker
  import wsc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic los_i,

    input logic [ACQ_COUNT_W-1:0] cma_blocks_i,
    input logic [ACQ_COUNT_W-1:0] qam_blocks_i,
    input logic [ACQ_COUNT_W-1:0] dpc_blocks_i,
    input logic [ACQ_COUNT_W-1:0] settle_blocks_i,
    input logic [ACQ_COUNT_W-1:0] hunt_blocks_i,
    input logic [            3:0] retries_i,
    input logic [            3:0] confirm_frames_i,

    input logic boundary_i,
    input logic counted,
    input logic load_pending_i,
    input logic load_ack_i,
    input logic rule_reinit,
    input logic fls_done_i,
    input logic fls_start_o,
    input logic pilots_good_i,

    input logic [ACQ_COUNT_W-1:0] dwell_q,
    input logic [            4:0] boundaries_q,
    input seq_state_e state_q,
    input seq_state_e state_d,
    input logic       change_o
);

  localparam int unsigned BLOCKS_W = ACQ_COUNT_W;
  localparam int unsigned FRAMES_W = 5;

  // ===========================================================================
  // Own counts: blocks and boundaries in the state, retries of the hunt
  // ===========================================================================

  logic [BLOCKS_W-1:0] blocks_q;
  logic [BLOCKS_W-1:0] blocks_next;
  logic [FRAMES_W-1:0] frames_q;
  logic [FRAMES_W-1:0] frames_next;
  logic [         4:0] retries_q;
  logic                retry;
  logic                enter_search_q;

  // Counted blocks of the state so far, with the one of this clock
  assign blocks_next = blocks_q + BLOCKS_W'(counted && !(&blocks_q));
  assign frames_next = frames_q + FRAMES_W'(boundary_i && !(&frames_q));
  assign retry = change_o && (state_q == SEQ_HUNT) && (state_d == SEQ_SEARCH) && !rule_reinit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocks_q       <= '0;
      frames_q       <= '0;
      retries_q      <= '0;
      enter_search_q <= 1'b0;
    end else begin
      if (change_o || soft_reset_i) begin
        blocks_q <= '0;
      end else begin
        blocks_q <= blocks_next;
      end

      // Boundaries of an unbroken stretch in SEQ_RESUME without loss of signal
      if (change_o || soft_reset_i || los_i || (state_q != SEQ_RESUME)) begin
        frames_q <= '0;
      end else begin
        frames_q <= frames_next;
      end

      if (soft_reset_i || (change_o && (state_d inside {SEQ_IDLE, SEQ_RESTART, SEQ_TRACK}))) begin
        retries_q <= '0;
      end else if (retry && !(&retries_q)) begin
        retries_q <= retries_q + 1'b1;
      end

      enter_search_q <= change_o && (state_d == SEQ_SEARCH) && !soft_reset_i && !los_i;
    end
  end

  // ===========================================================================
  // Terms
  // ===========================================================================

  function automatic logic [BLOCKS_W-1:0] at_least_one(logic [ACQ_COUNT_W-1:0] blocks);
    return (blocks == '0) ? BLOCKS_W'(1) : BLOCKS_W'(blocks);
  endfunction

  logic free;
  logic legal;
  logic idle_left;
  logic load_left;
  logic dwell_left;
  logic search_left;
  logic hunt_left;
  logic retries_bounded;
  logic resume_left;
  logic search_started;
  logic dwell_count;
  logic boundary_count;

  // A clock in which the sequencer may move
  assign free = !soft_reset_i && !los_i && !rule_reinit;

  assign legal = state_q inside {SEQ_IDLE, SEQ_INIT, SEQ_CMA, SEQ_CMA_QAM, SEQ_DPC, SEQ_SEARCH,
                                 SEQ_SETTLE, SEQ_HUNT, SEQ_TRACK, SEQ_RESTART, SEQ_RESUME};
  assign idle_left = !free || (state_q != SEQ_IDLE) || change_o;
  assign load_left = !free || !(state_q inside {SEQ_INIT, SEQ_RESTART})
                  || (load_pending_i && !load_ack_i) || change_o;

  // A dwell state is left at the latest with the counted block that brings
  // its count to the register value (or to one for a value of zero)
  always_comb begin
    dwell_left = 1'b1;
    if (free) begin
      unique case (state_q)
        SEQ_CMA:     dwell_left = (blocks_next < at_least_one(cma_blocks_i)) || change_o;
        SEQ_CMA_QAM: dwell_left = (blocks_next < at_least_one(qam_blocks_i)) || change_o;
        SEQ_DPC:     dwell_left = (blocks_next < at_least_one(dpc_blocks_i)) || change_o;
        SEQ_SETTLE:  dwell_left = (blocks_next < at_least_one(settle_blocks_i)) || change_o;
        default:     dwell_left = 1'b1;
      endcase
    end
  end

  assign search_left = !free || (state_q != SEQ_SEARCH) || !fls_done_i || change_o;
  assign hunt_left = !free || (state_q != SEQ_HUNT)
                  || ((blocks_next < at_least_one(hunt_blocks_i)) && !pilots_good_i) || change_o;
  assign retries_bounded = !retry || (retries_q < 5'(retries_i));
  assign resume_left = !free || (state_q != SEQ_RESUME) || !boundary_i
                    || (frames_next <= FRAMES_W'(confirm_frames_i)) || change_o;
  assign search_started = !enter_search_q || fls_start_o;

  // D and B of the rule table
  assign dwell_count = (dwell_q == blocks_q);
  assign boundary_count = (state_q != SEQ_RESUME) || (boundaries_q == frames_q);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      legal_a: assert (legal);
      idle_left_a: assert (idle_left);
      load_left_a: assert (load_left);
      dwell_left_a: assert (dwell_left);
      search_left_a: assert (search_left);
      hunt_left_a: assert (hunt_left);
      retries_bounded_a: assert (retries_bounded);
      resume_left_a: assert (resume_left);
      search_started_a: assert (search_started);
      dwell_count_a: assert (dwell_count);
      boundary_count_a: assert (boundary_count);
    end
  end
`else
  `WSC_ASSERT(legal_a, legal, clk_i, rst_ni)
  `WSC_ASSERT(idle_left_a, free && state_q == SEQ_IDLE |-> change_o, clk_i, rst_ni)
  `WSC_ASSERT(load_left_a,
              free && state_q inside {SEQ_INIT, SEQ_RESTART} && (load_ack_i || !load_pending_i)
              |-> change_o, clk_i, rst_ni)
  `WSC_ASSERT(dwell_left_a, dwell_left, clk_i, rst_ni)
  `WSC_ASSERT(search_left_a, free && state_q == SEQ_SEARCH && fls_done_i |-> change_o, clk_i,
              rst_ni)
  `WSC_ASSERT(hunt_left_a, hunt_left, clk_i, rst_ni)
  `WSC_ASSERT(retries_bounded_a, retry |-> retries_q < 5'(retries_i), clk_i, rst_ni)
  `WSC_ASSERT(resume_left_a,
              free && state_q == SEQ_RESUME && boundary_i
              && frames_next > FRAMES_W'(confirm_frames_i) |-> change_o, clk_i, rst_ni)
  `WSC_ASSERT(search_started_a, change_o && state_d == SEQ_SEARCH && !soft_reset_i && !los_i
              |=> fls_start_o, clk_i, rst_ni)
  `WSC_ASSERT(dwell_count_a, dwell_count, clk_i, rst_ni)
  `WSC_ASSERT(boundary_count_a, state_q == SEQ_RESUME |-> boundaries_q == frames_q, clk_i, rst_ni)
`endif

endmodule

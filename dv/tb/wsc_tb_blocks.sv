// =============================================================================
// wsc_tb_blocks.sv: latency, frame and format checker
// =============================================================================

// Predicts from the pins alone, without the bit-exact model, which clocks
// carry an output block, which of them start a frame and the format of each.
// The commit rules are those of the frame and commit section of the
// interface: the write takes effect from the clock after its access phase,
// and a commit copies the shadow as it stands in the boundary clock.
module wsc_tb_blocks
  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
  import wsc_tb_pkg::*;
#(
    parameter int unsigned S = 16,
    parameter int unsigned L = 28
) (
    input logic                             clk_i,
    input longint unsigned                  cycle_i,
    input logic                             rst_ni,
    input logic                             psel_i,
    input logic                             penable_i,
    input logic                             pwrite_i,
    input logic            [APB_ADDR_W-1:0] paddr_i,
    input logic            [APB_DATA_W-1:0] pwdata_i,
    input logic            [APB_STRB_W-1:0] pstrb_i,
    input logic                             pready_i,
    input logic                             in_valid_i,
    input logic                             out_valid_i,
    input logic                             out_frame_start_i,
    input logic            [         S-1:0] out_pilot_i,
    input format_e         [         S-1:0] out_format_i
);

  localparam int unsigned FRAME_BLOCKS = FRAME_SYMBOLS / S;

  // ===========================================================================
  // Predicted control state
  // ===========================================================================

  typedef struct packed {
    logic    valid;
    logic    maybe;
    logic    frame_start;
    format_e format;
  } tag_t;

  tag_t                   line                      [L];

  bit                     soft_reset = 1'b0;
  format_e                shadow_format = FMT_QAM16;
  format_e                active_format = FMT_QAM16;
  bit                     commit_pending = 1'b0;
  bit                     commit_at_frame = 1'b0;
  logic            [15:0] commit_target = '0;
  int unsigned            position_next = 0;
  logic            [15:0] frame_next = '0;

  // The frame start and format predicted from the port hold only until the
  // pilot unit locks and realigns the frame counter; tests with pilot lock
  // clear this and check frames and formats by other means
  bit                     predict_frames = 1'b1;

  // With check_starts set, the output format may change only at the first
  // symbol of a frame: symbol 0 of a frame start block without pilots, or
  // the pilot symbol of a frame start block with one (pilot 0)
  bit                     check_starts = 1'b0;
  bit                     format_seen = 1'b0;
  format_e                format_last = FMT_QPSK;
  longint unsigned        format_changes = 0;
  int unsigned            format_change_lane = 0;
  format_e                format_change_to = FMT_QPSK;

  // Statistics for the tests
  longint unsigned        blocks_in = 0;
  longint unsigned        blocks_out = 0;
  longint unsigned        blocks_lost = 0;
  longint unsigned        frame_starts_out = 0;
  longint unsigned        commits = 0;
  longint unsigned        last_commit_clock = 0;
  logic            [15:0] last_commit_frame = '0;
  longint unsigned        last_boundary_clock = 0;
  logic            [15:0] last_boundary_frame = '0;
  longint unsigned        boundaries = 0;
  longint unsigned        checked = 0;
  int unsigned            errors = 0;

  function automatic void clear_line();
    for (int i = 0; i < L; i++) line[i] = '0;
  endfunction

  initial clear_line();

  function automatic void error(string msg);
    if (errors < 20) fail($sformatf("block checker, clock %0d: %s", cycle_i, msg));
    errors++;
  endfunction

  // ===========================================================================
  // Step, once per clock
  // ===========================================================================

  always @(negedge clk_i) begin
    tag_t expected;
    tag_t entering;
    bit   accepted;
    bit   apb_write;

    // Output of the block that entered L clocks ago
    expected = line[L-1];
    if (!rst_ni) begin
      if (out_valid_i !== 1'b0) error("out_valid_o high in hard reset");
    end else if (expected.maybe) begin
      if (out_valid_i !== 1'b1) blocks_lost++;
    end else begin
      checked++;
      if (out_valid_i !== expected.valid) begin
        error($sformatf(
              "out_valid_o %b, expected %b from the input of clock %0d",
              out_valid_i,
              expected.valid,
              cycle_i - L
              ));
      end
    end
    if (rst_ni && out_valid_i === 1'b1) begin
      int unsigned start_lane;
      start_lane = 0;
      for (int k = S - 1; k >= 0; k--) if (out_pilot_i[k]) start_lane = k;
      for (int k = 0; k < S; k++) begin
        if (format_seen && out_format_i[k] !== format_last) begin
          format_changes++;
          format_change_lane = k;
          format_change_to   = out_format_i[k];
          if (check_starts && !(out_frame_start_i === 1'b1 && k == start_lane)) begin
            error($sformatf("out_format_o[%0d] changes from %0d to %0d away from the frame start (lane %0d)",
                            k, format_last, out_format_i[k], out_frame_start_i ? start_lane : -1));
          end
        end
        format_last = out_format_i[k];
      end
      format_seen = 1'b1;
      blocks_out++;
      if (out_frame_start_i === 1'b1) frame_starts_out++;
      if ((expected.valid || expected.maybe) && predict_frames) begin
        if (out_frame_start_i !== expected.frame_start) begin
          error($sformatf(
                "out_frame_start_o %b, expected %b", out_frame_start_i, expected.frame_start));
        end
        for (int k = 0; k < S; k++) begin
          if (out_format_i[k] !== expected.format) begin
            error($sformatf("out_format_o[%0d] %0d, expected %0d", k, out_format_i[k],
                            expected.format));
          end
        end
      end
    end

    if (!rst_ni) begin
      // Hard reset empties the pipeline
      for (int i = 0; i < L; i++) begin
        if (line[i].valid) blocks_lost++;
      end
      clear_line();
      format_seen     = 1'b0;
      soft_reset      = 1'b0;
      shadow_format   = FMT_QAM16;
      active_format   = FMT_QAM16;
      commit_pending  = 1'b0;
      commit_at_frame = 1'b0;
      commit_target   = '0;
      position_next   = 0;
      frame_next      = '0;
    end else begin
      for (int i = L - 1; i > 0; i--) line[i] = line[i-1];

      // Block on the port, with the control state held in this clock
      accepted = in_valid_i && !soft_reset;
      entering = '0;
      if (accepted) begin
        entering.valid = 1'b1;
        entering.frame_start = (position_next == 0);
        if (position_next == 0) begin
          last_boundary_clock = cycle_i;
          last_boundary_frame = frame_next;
          boundaries++;
          if (commit_pending && (!commit_at_frame ||
                                 16'(frame_next - commit_target) < 16'h8000)) begin
            active_format  = shadow_format;
            commit_pending = 1'b0;
            commits++;
            last_commit_clock = cycle_i;
            last_commit_frame = frame_next;
          end
        end
        entering.format = active_format;
        blocks_in++;
        position_next = (position_next + 1) % FRAME_BLOCKS;
        if (position_next == 0) frame_next++;
      end
      line[0]   = entering;

      // Register writes take effect from the next clock
      apb_write = psel_i && penable_i && pready_i && pwrite_i;
      if (apb_write && paddr_i == REG_CTRL && pstrb_i[0]) begin
        if (pwdata_i[0] && !soft_reset) begin
          // Blocks in flight may or may not leave the pipeline
          for (int i = 0; i < L; i++) begin
            if (line[i].valid) line[i].maybe = 1'b1;
          end
        end
        soft_reset = pwdata_i[0];
      end
      if (apb_write && paddr_i == REG_FORMAT && pstrb_i[0] && pwdata_i[1:0] != 2'd3) begin
        shadow_format = format_e'(pwdata_i[1:0]);
      end
      if (apb_write && paddr_i == REG_COMMIT) begin
        if (pstrb_i[0] && pwdata_i[2]) begin
          commit_pending = 1'b0;
        end else if (pstrb_i[0] && pwdata_i[0]) begin
          commit_pending  = 1'b1;
          commit_at_frame = pwdata_i[1];
          if (pstrb_i[2]) commit_target[7:0] = pwdata_i[23:16];
          if (pstrb_i[3]) commit_target[15:8] = pwdata_i[31:24];
        end
      end
      if (soft_reset) begin
        position_next = 0;
        frame_next    = '0;
      end
    end
  end

  // ===========================================================================
  // Queries
  // ===========================================================================

  // Clocks until the next frame boundary is on the port when a block enters
  // in every clock from the next one
  function automatic int unsigned blocks_to_boundary();
    return (FRAME_BLOCKS - position_next) % FRAME_BLOCKS;
  endfunction

endmodule

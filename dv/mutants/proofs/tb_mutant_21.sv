// =============================================================================
// tb_mutant_21.sv: every input word through the grid and its mutant
// =============================================================================

// The grid is a three-stage pipeline without feedback, so its squares are a
// function of the format and pair of three clocks earlier. Driving every one
// of the 2^20 words and comparing both designs is an exhaustive proof.
module tb_mutant_21
  import wsc_pkg::*;
  import wsc_dpc_pkg::*;
  import wsc_dpc_tables_pkg::*;
;

  localparam int unsigned WORD_W = $bits(format_e) + $bits(pair_t);
  localparam longint unsigned WORDS = 64'd1 << WORD_W;
  localparam int unsigned LATENCY = 3;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   valid = 1'b0;
  logic    [                  WORD_W-1:0] word = '0;
  format_e                                format;
  pair_t                                  pair;
  dpc_test_set_t                          set;
  logic    [FLS_GRID-1:0][FLS_SQUARE_W-1:0] square_gold;
  logic    [FLS_GRID-1:0][FLS_SQUARE_W-1:0] square_gate;

  longint unsigned sent = 0;
  longint unsigned compared = 0;
  longint unsigned mismatches = 0;
  longint unsigned onehot_lost = 0;
  longint unsigned ties_moved = 0;

  assign format = format_e'(word[WORD_W-1-:$bits(format_e)]);
  assign pair   = pair_t'(word[$bits(pair_t)-1:0]);
  assign set    = DPC_TEST_SET[format][pair.ring[0]][pair.ring[1]];

  wsc_fls_grid u_gold (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid),
      .angle_i (pair.angle[DPC_DIFF_W-1:0]),
      .set_i   (set),
      .format_i(format),
      .square_o(square_gold)
  );

  wsc_fls_grid_gate u_gate (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid),
      .angle_i (pair.angle[DPC_DIFF_W-1:0]),
      .set_i   (set),
      .format_i(format),
      .square_o(square_gate)
  );

  always #1 clk = ~clk;

  // ===========================================================================
  // Comparison
  // ===========================================================================

  // The one-hot assertion of the grid is checked here rather than by the
  // design, because the unused fourth format slot holds no test phase.
  always @(posedge clk) begin
    if (sent > LATENCY) begin
      compared++;
      if (square_gold !== square_gate) begin
        mismatches++;
        if (mismatches <= 5) begin
          $display("MISMATCH at word %0d", sent - LATENCY - 1);
        end
      end
    end
    if (sent > 1) begin
      for (int g = 0; g < FLS_GRID; g++) begin
        if ($onehot(u_gold.win[g]) && !$onehot(u_gate.win[g])) onehot_lost++;
        if (u_gold.win[g] != u_gate.win[g]) ties_moved++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    for (longint unsigned n = 0; n < WORDS + LATENCY + 1; n++) begin
      @(negedge clk);
      word = WORD_W'(n);
      sent = n + 1;
    end
    @(posedge clk);
    $display("words %0d, compared %0d, output mismatches %0d, one-hot lost %0d, ties moved %0d",
             WORDS, compared, mismatches, onehot_lost, ties_moved);
    if (compared < WORDS || mismatches != 0 || onehot_lost != 0) begin
      $display("TEST FAILED");
      $fatal(1, "mutant 21 differs from the grid");
    end
    $display("TEST PASSED: equivalent on every input word");
    $finish;
  end

endmodule

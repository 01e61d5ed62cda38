// =============================================================================
// tb_mutant_13.sv: every value through the saturation and its mutant
// =============================================================================

// The saturation is a function of the arithmetic package, without state.
// Every value of every input width from 8 to 22 bits is driven through the
// package and its mutant copy at every output width from 4 to 16 bits below
// it, which holds every pair of widths that a unit uses (the widest input
// is the 22-bit rounded ring difference of the blind error unit). Each pair
// is a module of its own, so that the class is specialized by module
// parameters as in the units.
package tb_mutant_13_pkg;
  localparam int unsigned IN_MIN = 8;
  localparam int unsigned IN_MAX = 22;
  localparam int unsigned OUT_MIN = 4;
  localparam int unsigned OUT_MAX = 16;
  longint unsigned compared[IN_MAX+1][OUT_MAX+1];
  longint unsigned mismatches[IN_MAX+1][OUT_MAX+1];
endpackage

module tb_mutant_13_pair
  import tb_mutant_13_pkg::*;
#(
    parameter int unsigned IN_W  = 16,
    parameter int unsigned OUT_W = 8
);

  initial begin
    logic signed [IN_W-1:0] value;
    for (longint unsigned n = 0; n < (longint'(1) << IN_W); n++) begin
      value = IN_W'(n);
      compared[IN_W][OUT_W]++;
      if (wsc_arith_pkg::wsc_saturate#(IN_W, OUT_W)::clip(value) !==
          wsc_arith_pkg_gate::wsc_saturate_gate#(IN_W, OUT_W)::clip(value) ||
          wsc_arith_pkg::wsc_saturate#(IN_W, OUT_W)::outside(value) !==
          wsc_arith_pkg_gate::wsc_saturate_gate#(IN_W, OUT_W)::outside(value)) begin
        mismatches[IN_W][OUT_W]++;
      end
    end
  end

endmodule

module tb_mutant_13
  import tb_mutant_13_pkg::*;
;

  for (genvar i = IN_MIN; i <= IN_MAX; i++) begin : g_in
    for (genvar o = OUT_MIN; o <= OUT_MAX; o++) begin : g_out
      if (o < i) begin : g_pair
        tb_mutant_13_pair #(
            .IN_W (i),
            .OUT_W(o)
        ) u_pair ();
      end
    end
  end

  final begin
    longint unsigned expected = 0;
    longint unsigned total = 0;
    longint unsigned differ = 0;
    for (int unsigned i = IN_MIN; i <= IN_MAX; i++) begin
      for (int unsigned o = OUT_MIN; o <= OUT_MAX; o++) begin
        if (o < i) begin
          expected += longint'(1) << i;
          total += compared[i][o];
          differ += mismatches[i][o];
          if (mismatches[i][o] != 0) begin
            $display("MISMATCH at %0d bits in, %0d bits out: %0d values", i, o, mismatches[i][o]);
          end
        end
      end
    end
    $display("values %0d of %0d compared, mismatches %0d", total, expected, differ);
    if (total != expected || differ != 0) begin
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED: equivalent on every value");
    end
  end

endmodule

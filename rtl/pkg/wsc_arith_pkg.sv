// =============================================================================
// wsc_arith_pkg.sv: adders, carry-save sums and saturation
// =============================================================================

package wsc_arith_pkg;

  // ===========================================================================
  // Two-operand adders
  // ===========================================================================

  // Width-generic functions are static members of parameterized classes,
  // since a package function cannot take its width from the caller. The
  // classes hold no state and are never constructed.
  virtual class wsc_adder #(
      int unsigned W     = 8,
      int unsigned LOW_W = W / 2
  );

    // Parallel-prefix carry network. Synthesis builds a ripple-carry adder
    // for a plus sign, which misses the clock at the widths of the slice.
    static function automatic logic [W-1:0] prefix_add(logic [W-1:0] a, logic [W-1:0] b);
      logic [W-1:0] generate_bits;
      logic [W-1:0] propagate_bits;
      generate_bits  = a & b;
      propagate_bits = a ^ b;
      for (int span = 1; span < W; span = 2 * span) begin
        for (int i = W - 1; i >= span; i--) begin
          generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
          propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
        end
      end
      return a ^ b ^ {generate_bits[W-2:0], 1'b0};
    endfunction

    // Carry select at LOW_W: the upper part is summed for both carries of
    // the lower part
    static function automatic logic [W-1:0] select_add(logic [W-1:0] a, logic [W-1:0] b);
      logic [LOW_W:0] low;
      logic [W-LOW_W-1:0] high_plain;
      logic [W-LOW_W-1:0] high_carry;
      low        = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
      high_plain = a[W-1:LOW_W] + b[W-1:LOW_W];
      high_carry = a[W-1:LOW_W] + b[W-1:LOW_W] + 1'b1;
      return {low[LOW_W] ? high_carry : high_plain, low[LOW_W-1:0]};
    endfunction

  endclass

  // ===========================================================================
  // Carry-save sums
  // ===========================================================================

  // A sum in carry-save form stands for sum + carry modulo 2^W. A module
  // calls each function of this class at one width only, because the
  // formal tools' reader fails on two specializations of one function in a
  // module.
  virtual class wsc_carry_save #(
      int unsigned W    = 8,
      int unsigned ROWS = 3
  );

    typedef logic [ROWS-1:0][W-1:0] rows_t;

    typedef struct packed {
      logic [W-1:0] sum;
      logic [W-1:0] carry;
    } save_t;

    // One row of full adders
    static function automatic save_t compress(logic [W-1:0] a, logic [W-1:0] b, logic [W-1:0] c);
      save_t result;
      result.sum   = a ^ b ^ c;
      result.carry = ((a & b) | (a & c) | (b & c)) << 1;
      return result;
    endfunction

    // The first count rows in order through one row of full adders each,
    // which suits a few rows of which the last arrive late
    static function automatic save_t chain(rows_t rows, int unsigned count);
      save_t partial;
      partial = compress(rows[0], rows[1], rows[2]);
      for (int r = 3; r < ROWS; r++) begin
        if (r < count) begin
          partial = compress(partial.sum, partial.carry, rows[r]);
        end
      end
      return partial;
    endfunction

    // Levels of full adders over the first count rows, three rows to two per
    // group, with the rows left over moved down. Rows from count on must be
    // zero.
    static function automatic save_t tree(rows_t rows, int unsigned count);
      rows_t level;
      rows_t next;
      int unsigned remaining;
      int unsigned groups;
      save_t group;
      level     = rows;
      remaining = count;
      for (int depth = 0; depth < ROWS; depth++) begin
        if (remaining > 2) begin
          groups = remaining / 3;
          next   = '0;
          for (int g = 0; g < ROWS / 3; g++) begin
            if (g < groups) begin
              group       = compress(level[3*g], level[3*g+1], level[3*g+2]);
              next[2*g]   = group.sum;
              next[2*g+1] = group.carry;
            end
          end
          for (int r = 0; r < ROWS; r++) begin
            if (r >= 3 * groups && r < remaining) begin
              next[r-groups] = level[r];
            end
          end
          remaining = 2 * groups + remaining % 3;
          level     = next;
        end
      end
      return '{sum: level[0], carry: level[1]};
    endfunction

  endclass

  // ===========================================================================
  // Symmetric saturation
  // ===========================================================================

  // A signed value of IN_W bits clipped to the symmetric range of OUT_W
  // bits, -(2^(OUT_W-1) - 1) to 2^(OUT_W-1) - 1. The most negative code is
  // left out so that a negation never overflows.
  virtual class wsc_saturate #(
      int unsigned IN_W  = 16,
      int unsigned OUT_W = 8
  );

    localparam logic signed [IN_W-1:0] LIMIT = IN_W'((1 << (OUT_W - 1)) - 1);

    static function automatic logic outside(logic signed [IN_W-1:0] value);
      return value > LIMIT || value < -LIMIT;
    endfunction

    static function automatic logic signed [OUT_W-1:0] clip(logic signed [IN_W-1:0] value);
      if (value > LIMIT) begin
        return LIMIT[OUT_W-1:0];
      end
      if (value < -LIMIT) begin
        return OUT_W'(-LIMIT);
      end
      return value[OUT_W-1:0];
    endfunction

  endclass

endpackage

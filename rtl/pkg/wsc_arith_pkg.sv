// =============================================================================
// wsc_arith_pkg.sv: adders, carry-save sums, products and saturation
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

    // a - b as a + ~b + 1, with the carry into bit 0 taken into its
    // generate bit
    static function automatic logic [W-1:0] prefix_subtract(logic [W-1:0] a, logic [W-1:0] b);
      logic [W-1:0] inverted;
      logic [W-1:0] generate_bits;
      logic [W-1:0] propagate_bits;
      inverted         = ~b;
      generate_bits    = a & inverted;
      propagate_bits   = a ^ inverted;
      generate_bits[0] = generate_bits[0] | propagate_bits[0];
      for (int span = 1; span < W; span = 2 * span) begin
        for (int i = W - 1; i >= span; i--) begin
          generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
          propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
        end
      end
      return a ^ inverted ^ {generate_bits[W-2:0], 1'b1};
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
  // Products
  // ===========================================================================

  // Signed product as one row of a per bit of b, summed in carry-save form
  // and one parallel-prefix carry chain. Synthesis ends a product written
  // with a star in a ripple-carry adder, which misses the clock at 16 bits.
  // Each row is kept to the width of a with the sign bit of its multiple
  // inverted, and one constant row makes up for the inversions, so that no
  // row is sign-extended. The sign bit of b has negative weight, so its row
  // inverts the other bits instead.
  virtual class wsc_multiplier #(
      int unsigned A_W = 16,
      int unsigned B_W = 16,
      int unsigned W   = A_W + B_W
  );

    typedef logic [B_W:0][W-1:0] rows_t;
    typedef wsc_carry_save#(W, B_W + 1)::save_t save_t;

    // -2^(A_W-1) * (2^B_W - 1) + 2^(B_W-1), modulo 2^W
    localparam logic [W-1:0] CORRECTION = W'((W'(1) << (B_W - 1)) -
                                             (((W'(1) << B_W) - W'(1)) << (A_W - 1)));

    // The product in carry-save form, for a unit that registers it there
    // and adds the two rows in its next stage
    static function automatic save_t partial(logic signed [A_W-1:0] a, logic signed [B_W-1:0] b);
      rows_t          rows;
      logic [A_W-1:0] multiple;
      for (int j = 0; j < B_W; j++) begin
        multiple = b[j] ? a : '0;
        if (j < B_W - 1) begin
          multiple[A_W-1] = ~multiple[A_W-1];
        end else begin
          multiple[A_W-2:0] = ~multiple[A_W-2:0];
        end
        rows[j] = W'(multiple) << j;
      end
      rows[B_W] = CORRECTION;
      return wsc_carry_save#(W, B_W + 1)::tree(rows, B_W + 1);
    endfunction

    static function automatic logic signed [W-1:0] product(logic signed [A_W-1:0] a,
                                                           logic signed [B_W-1:0] b);
      save_t rows;
      rows = partial(a, b);
      return wsc_adder#(W)::prefix_add(rows.sum, rows.carry);
    endfunction

  endclass

  // Square of an unsigned value: the bits on the diagonal in one row, and
  // each product of two different bits once, doubled, so that no partial
  // product appears twice. Summed in carry-save form like a product.
  virtual class wsc_squarer #(
      int unsigned A_W = 8,
      int unsigned W   = 2 * A_W
  );

    typedef logic [A_W-1:0][W-1:0] rows_t;
    typedef wsc_carry_save#(W, A_W)::save_t save_t;

    static function automatic save_t partial(logic [A_W-1:0] a);
      rows_t rows;
      rows = '0;
      for (int i = 0; i < A_W; i++) begin
        rows[0][2*i] = a[i];
      end
      for (int i = 0; i + 1 < A_W; i++) begin
        rows[i+1] = a[i] ? W'(a >> (i + 1)) << (2 * i + 2) : '0;
      end
      return wsc_carry_save#(W, A_W)::tree(rows, A_W);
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

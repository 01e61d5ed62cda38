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

    // Two's complement negation. A bit flips when any bit below it is set,
    // and the or of the bits below is a parallel prefix, since synthesis
    // builds a chain for a minus sign.
    static function automatic logic [W-1:0] negate(logic [W-1:0] value);
      logic [W-1:0] below;
      below = {value[W-2:0], 1'b0};
      for (int span = 1; span < W; span = 2 * span) begin
        for (int i = W - 1; i >= span; i--) begin
          below[i] = below[i] | below[i-span];
        end
      end
      return value ^ below;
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
      // Rows past the first two are zero after the reduction
      /* verilator lint_off UNUSEDSIGNAL */
      rows_t level;
      /* verilator lint_on UNUSEDSIGNAL */
      level = reduce(rows, count, 2);
      return '{sum: level[0], carry: level[1]};
    endfunction

    // The same levels, until no more than limit rows are left
    static function automatic rows_t reduce(rows_t rows, int unsigned count, int unsigned limit);
      rows_t level;
      rows_t next;
      int unsigned remaining;
      int unsigned groups;
      save_t group;
      level     = rows;
      remaining = count;
      for (int depth = 0; depth < ROWS; depth++) begin
        if (remaining > limit) begin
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
      return level;
    endfunction

    // Symmetric saturation of sum + carry to [-limit, limit]. Both limits
    // are compared in carry-save form, beside the sum, so the clamp is
    // known as soon as the sum. The value must lie more than limit inside
    // the range of W bits. The rows and carry chains are written out here,
    // because the formal tools' reader names the variables of a function
    // by its class alone, so a design that used compress or prefix_add at
    // another width could not call them through this function as well.
    typedef struct packed {
      logic [W-1:0] value;
      logic         above;
      logic         below;
    } clamp_t;

    static function automatic clamp_t clamp(logic [W-1:0] sum, logic [W-1:0] carry,
                                            logic [W-1:0] limit);
      logic [2:0][W-1:0] first;
      logic [2:0][W-1:0] second;
      logic [2:0][W-1:0] generate_bits;
      logic [2:0][W-1:0] propagate_bits;
      logic [2:0][W-1:0] total;
      clamp_t result;
      // Sum, sum - limit - 1 and sum + limit
      first[0]  = sum;
      second[0] = carry;
      first[1]  = sum ^ carry ^ ~limit;
      second[1] = ((sum & carry) | (sum & ~limit) | (carry & ~limit)) << 1;
      first[2]  = sum ^ carry ^ limit;
      second[2] = ((sum & carry) | (sum & limit) | (carry & limit)) << 1;
      for (int row = 0; row < 3; row++) begin
        generate_bits[row]  = first[row] & second[row];
        propagate_bits[row] = first[row] ^ second[row];
        for (int span = 1; span < W; span = 2 * span) begin
          for (int i = W - 1; i >= span; i--) begin
            generate_bits[row][i] = generate_bits[row][i] |
                (propagate_bits[row][i] & generate_bits[row][i-span]);
            propagate_bits[row][i] = propagate_bits[row][i] & propagate_bits[row][i-span];
          end
        end
        total[row] = first[row] ^ second[row] ^ {generate_bits[row][W-2:0], 1'b0};
      end
      result.above = !total[1][W-1];
      result.below = total[2][W-1];
      if (result.above) begin
        result.value = limit;
      end else if (result.below) begin
        result.value = -limit;
      end else begin
        result.value = total[0];
      end
      return result;
    endfunction

  endclass

  // ===========================================================================
  // Radix-4 Booth products
  // ===========================================================================

  // Rows of a product by a W-bit multiplier, the ones of the negations
  // included
  function automatic int unsigned booth_rows(int unsigned width);
    return (width + 1) / 2 + 1;
  endfunction

  // A digit of a recoded multiplier, in -2 to 2
  typedef struct packed {
    logic negative;
    logic one;
    logic two;
  } booth_digit_t;

  // A signed W-bit multiplier is recoded into (W + 1) / 2 digits, ahead of
  // a multiplicand of M bits that arrives late. Each digit selects a row of
  // M + 1 bits, complemented when negative, and the ones that complete the
  // negations form one more row. A row carries its sign bit inverted in
  // place of its sign extension, and the constant of offset() restores the
  // extensions, once for every product of a sum. All rows are taken modulo
  // 2^P.
  virtual class wsc_booth #(
      int unsigned W = 8,
      int unsigned M = 8,
      int unsigned P = W + M
  );

    localparam int unsigned ROWS = booth_rows(W);
    localparam int unsigned DIGITS = ROWS - 1;

    typedef booth_digit_t [DIGITS-1:0] digits_t;
    typedef logic [ROWS-1:0][P-1:0] rows_t;

    static function automatic digits_t recode(logic [W-1:0] multiplier);
      logic [2*DIGITS:0] extended;
      logic [2:0] group;
      digits_t digits;
      extended = {{(2 * DIGITS + 1 - W) {multiplier[W-1]}}, multiplier} << 1;
      for (int k = 0; k < DIGITS; k++) begin
        group = extended[2*k+:3];
        digits[k].negative = group[2] && !(group[1] && group[0]);
        digits[k].one      = group[1] ^ group[0];
        digits[k].two      = (group == 3'b100) || (group == 3'b011);
      end
      return digits;
    endfunction

    // Digits of the negated multiplier
    static function automatic digits_t negate(digits_t digits);
      digits_t negated;
      negated = digits;
      for (int k = 0; k < DIGITS; k++) begin
        negated[k].negative = !digits[k].negative && (digits[k].one || digits[k].two);
      end
      return negated;
    endfunction

    static function automatic rows_t rows(digits_t digits, logic [M-1:0] multiplicand);
      logic [M:0] single;
      logic [M:0] magnitude;
      logic [M:0] selected;
      rows_t result;
      single = {multiplicand[M-1], multiplicand};
      result = '0;
      for (int k = 0; k < DIGITS; k++) begin
        magnitude = digits[k].two ? single << 1 : (digits[k].one ? single : '0);
        selected = digits[k].negative ? ~magnitude : magnitude;
        result[k] = P'({!selected[M], selected[M-1:0]}) << (2 * k);
        result[DIGITS][2*k] = digits[k].negative;
      end
      return result;
    endfunction

    // The sign extensions of the rows of count products
    static function automatic logic [P-1:0] offset(int unsigned count);
      logic [P-1:0] extensions;
      logic [P-1:0] total;
      extensions = '0;
      for (int k = 0; k < DIGITS; k++) begin
        extensions = extensions + (P'(1) << (M + 2 * k));
      end
      total = '0;
      for (int unsigned product = 0; product < count; product++) begin
        total = total - extensions;
      end
      return total;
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

// =============================================================================
// wsc_pilot_pkg.sv: quadrant helpers and counters of the pilot unit
// =============================================================================

package wsc_pilot_pkg;

  import wsc_pkg::*;

  localparam int unsigned PILOT_COUNT_W = 3;

  typedef logic [1:0] quadrant_t;
  typedef logic [PILOT_COUNT_W-1:0] pilot_count_t;

  localparam pilot_count_t PILOT_COUNT_MAX = '1;

  // Quadrant from the sign bits, zero counting as positive
  function automatic quadrant_t quadrant_of(xsym_t z);
    return {z.im[X_W-1], z.re[X_W-1] ^ z.im[X_W-1]};
  endfunction

  // Multiply by j^n; Z is symmetric, so no negation overflows
  function automatic xsym_t rotate(xsym_t z, quadrant_t n);
    xsym_t r;
    unique case (n)
      2'd0: begin
        r.re = z.re;
        r.im = z.im;
      end
      2'd1: begin
        r.re = -z.im;
        r.im = z.re;
      end
      2'd2: begin
        r.re = -z.re;
        r.im = -z.im;
      end
      default: begin
        r.re = z.im;
        r.im = -z.re;
      end
    endcase
    return r;
  endfunction

  // Register count with zero acting as one
  function automatic pilot_count_t at_least_one(pilot_count_t value);
    return value == '0 ? pilot_count_t'(1) : value;
  endfunction

  function automatic pilot_count_t count_up(pilot_count_t value);
    return value == PILOT_COUNT_MAX ? PILOT_COUNT_MAX : value + pilot_count_t'(1);
  endfunction

endpackage

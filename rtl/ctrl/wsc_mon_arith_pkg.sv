// =============================================================================
// wsc_mon_arith_pkg.sv: logarithm and magnitude of the monitors
// =============================================================================

package wsc_mon_arith_pkg;

  import wsc_mon_tables_pkg::*;

  // Widest operand of each function. A unit extends its operand to this
  // width and takes the low bits of the result, which are the same as at
  // its own width.
  localparam int unsigned MON_LOG_IN_W = 40;
  localparam int unsigned MON_MSB_W = 6;
  localparam int unsigned MON_LOG_W = 12;
  localparam int unsigned MON_MAG_W = 40;

  // ===========================================================================
  // Logarithm in 1/64 octave
  // ===========================================================================

  // Leading one and mantissa in one stage, the table in the next
  typedef struct packed {
    logic [MON_MSB_W-1:0] msb;
    logic [5:0]           mantissa;
  } log_parts_t;

  function automatic log_parts_t log_parts(logic [MON_LOG_IN_W-1:0] value);
    log_parts_t parts;
    parts.msb = '0;
    for (int b = 0; b < MON_LOG_IN_W; b++) begin
      if (value[b]) parts.msb = MON_MSB_W'(b);
    end
    parts.mantissa = 6'({value, 6'd0} >> parts.msb);
    return parts;
  endfunction

  function automatic logic [MON_LOG_W-1:0] log_value(log_parts_t parts);
    return {parts.msb, 6'd0} + MON_LOG_W'(LOG_FRACTION[parts.mantissa]);
  endfunction

  // ===========================================================================
  // Magnitude and leading one
  // ===========================================================================

  // Negation when negative is set. A negation keeps the bits up to the
  // lowest set one and inverts those above it, so each bit takes an OR of
  // the bits below in place of the ripple-carry chain that synthesis builds
  // for a minus sign.
  function automatic logic [MON_MAG_W-1:0] negate_if(logic [MON_MAG_W-1:0] value, logic negative);
    logic [MON_MAG_W-1:0] any_set;
    any_set = value;
    for (int span = 1; span < MON_MAG_W; span = 2 * span) begin
      for (int i = MON_MAG_W - 1; i >= span; i--) begin
        any_set[i] = any_set[i] | any_set[i-span];
      end
    end
    return value ^ ({any_set[MON_MAG_W-2:0], 1'b0} & {MON_MAG_W{negative}});
  endfunction

  // The most negative value of a width keeps its bit pattern, as at that width
  function automatic logic [MON_MAG_W-1:0] magnitude(logic signed [MON_MAG_W-1:0] value);
    return negate_if(value, value[MON_MAG_W-1]);
  endfunction

  function automatic logic [MON_MSB_W-1:0] msb_of(logic [MON_MAG_W-1:0] value);
    logic [MON_MSB_W-1:0] msb;
    msb = '0;
    for (int b = 0; b < MON_MAG_W; b++) begin
      if (value[b]) msb = MON_MSB_W'(b);
    end
    return msb;
  endfunction

  // Shift of a cut at bit top: the leading one of the OR of the magnitudes
  // lands at or below bit top
  function automatic logic [MON_MSB_W-1:0] cut_shift(logic [MON_MAG_W-1:0] magnitudes,
                                                     int unsigned top);
    logic [MON_MSB_W-1:0] msb;
    msb = msb_of(magnitudes);
    return (32'(msb) > top) ? MON_MSB_W'(32'(msb) - top) : '0;
  endfunction

endpackage

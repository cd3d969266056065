// -----------------------------------------------------------------------------
// tg_math_pkg.sv : saturation and select functions of the units
// -----------------------------------------------------------------------------

package tg_math_pkg;

  // ===========================================================================
  // Operand container
  // ===========================================================================

  // Every function takes and returns a sign-extended 64-bit value and the
  // result width as a constant, so the caller casts to and from its own width
  // and synthesis keeps only the bits that width needs.
  localparam int unsigned MathW = 64;

  typedef logic signed [MathW-1:0] math_t;

  // ===========================================================================
  // Range limits
  // ===========================================================================

  function automatic math_t max_of(int unsigned width);
    return (math_t'(1) <<< (width - 1)) - math_t'(1);
  endfunction

  function automatic math_t min_of(int unsigned width);
    return -(math_t'(1) <<< (width - 1));
  endfunction

  function automatic logic fits(math_t value, int unsigned width);
    math_t top;
    top = value >>> (width - 1);
    return (top == '0) || (top == '1);
  endfunction

  // ===========================================================================
  // Saturation
  // ===========================================================================

  // two's complement range, -2^(width-1) to 2^(width-1) - 1
  function automatic math_t sat_full(math_t value, int unsigned width);
    if (!fits(value, width)) begin
      return value[MathW-1] ? min_of(width) : max_of(width);
    end
    return value;
  endfunction

  // symmetric range, +-(2^(width-1) - 1)
  function automatic math_t sat_sym(math_t value, int unsigned width);
    if (!fits(value, width)) begin
      return value[MathW-1] ? -max_of(width) : max_of(width);
    end else if (value == min_of(width)) begin
      return -max_of(width);
    end
    return value;
  endfunction

  // symmetric range, +-limit
  function automatic math_t sat_limit(math_t value, math_t limit);
    if (value > limit) begin
      return limit;
    end else if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  // ===========================================================================
  // One-hot read
  // ===========================================================================

  // Per-channel state is read as an AND-OR over entries with a registered
  // one-hot select, so no binary select register drives a multiplexer tree.
  localparam int unsigned PickMax = 32;

  typedef logic [PickMax-1:0][MathW-1:0] pick_set_t;

  function automatic math_t pick_hot(logic [PickMax-1:0] hot, pick_set_t entries);
    math_t result;
    result = '0;
    for (int e = 0; e < PickMax; e++) begin
      result |= entries[e] & {MathW{hot[e]}};
    end
    return result;
  endfunction

endpackage

// -----------------------------------------------------------------------------
// tg_math_pkg.sv : saturation functions shared by the units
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

endpackage

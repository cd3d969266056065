// -----------------------------------------------------------------------------
// tg_sincos_free.sv : sine generator with free outputs, formal harness
// -----------------------------------------------------------------------------

// The sine and cosine only reach the sums, which the proof does not read.
module tg_sincos
  import tg_pkg::*;
(
    input  logic                           clk_i,
    input  logic        [SinCosPhaseW-1:0] phase_i,
    output logic signed [     SinCosW-1:0] sin_o,
    output logic signed [     SinCosW-1:0] cos_o
);

endmodule

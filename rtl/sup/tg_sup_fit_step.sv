// -----------------------------------------------------------------------------
// tg_sup_fit_step.sv : line offsets of the fit
// -----------------------------------------------------------------------------

module tg_sup_fit_step
  import tg_pkg::*;
  import tg_sup_fit_pkg::*;
(
    input logic [NumTone-1:0][ToneFreqW-1:0] freq_i,

    // each line is at most two tone terms of order -2 to 2
    input logic        [1:0][2:0] a_tone_i,
    input logic signed [1:0][2:0] a_order_i,
    input logic        [1:0][2:0] b_tone_i,
    input logic signed [1:0][2:0] b_order_i,

    output logic signed [LineOffW-1:0] a_offset_o,
    output logic signed [LineOffW-1:0] b_offset_o
);

  `include "tg_assert.svh"

  assign a_offset_o = line_term(
      freq_i[a_tone_i[0]], a_order_i[0]
  ) + line_term(
      freq_i[a_tone_i[1]], a_order_i[1]
  );
  assign b_offset_o = line_term(
      freq_i[b_tone_i[0]], b_order_i[0]
  ) + line_term(
      freq_i[b_tone_i[1]], b_order_i[1]
  );

  `TG_ASSERT_INIT(a_offset_width, LineOffW >= ToneFreqW + 3)

endmodule

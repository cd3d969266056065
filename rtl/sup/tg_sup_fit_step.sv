// -----------------------------------------------------------------------------
// tg_sup_fit_step.sv : line offsets of the fit and their nearness
// -----------------------------------------------------------------------------

module tg_sup_fit_step
  import tg_pkg::*;
#(
    parameter int unsigned OffW = 36
) (
    input logic [NumTone-1:0][ToneFreqW-1:0] freq_i,

    // each line is at most two tone terms of order -2 to 2
    input logic        [1:0][2:0] a_tone_i,
    input logic signed [1:0][2:0] a_order_i,
    input logic        [1:0][2:0] b_tone_i,
    input logic signed [1:0][2:0] b_order_i,

    output logic signed [OffW-1:0] a_offset_o,
    output logic                   a_in_band_o,
    output logic                   near_o
);

  `include "tg_assert.svh"

  // 1.0 MHz and 4/T = 160 Hz in tone words
  localparam logic [OffW-1:0] BandWord = OffW'(736_280_111);
  localparam logic [OffW-1:0] NearWord = OffW'(117_805);

  function automatic logic signed [OffW-1:0] term(input logic [ToneFreqW-1:0] freq,
                                                  input logic signed [2:0] order);
    logic signed [OffW-1:0] value;
    value = OffW'(freq);
    unique case (order)
      3'sd0:   return '0;
      3'sd1:   return value;
      -3'sd1:  return -value;
      3'sd2:   return value <<< 1;
      -3'sd2:  return -(value <<< 1);
      default: return '0;
    endcase
  endfunction

  logic signed [OffW-1:0] b_offset;
  logic signed [OffW-1:0] gap;

  assign a_offset_o = term(
      freq_i[a_tone_i[0]], a_order_i[0]
  ) + term(
      freq_i[a_tone_i[1]], a_order_i[1]
  );
  assign b_offset = term(
      freq_i[b_tone_i[0]], b_order_i[0]
  ) + term(
      freq_i[b_tone_i[1]], b_order_i[1]
  );
  assign gap = a_offset_o - b_offset;

  assign a_in_band_o = a_offset_o <= signed'(BandWord) && a_offset_o >= -signed'(BandWord);
  assign near_o = gap <= signed'(NearWord) && gap >= -signed'(NearWord);

  `TG_ASSERT_INIT(a_offset_width, OffW >= ToneFreqW + 3)

endmodule

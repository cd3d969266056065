// -----------------------------------------------------------------------------
// tg_sup_fit_step.sv : NCO step of the fitted line
// -----------------------------------------------------------------------------

module tg_sup_fit_step
  import tg_pkg::*;
(
    input logic clk_i,

    input  logic        [NumTone-1:0][          1:0] n_i,
    input  logic        [NumTone-1:0][ToneFreqW-1:0] freq_i,
    output logic signed [  FreqW-1:0]                step_o
);

  `include "tg_assert.svh"

  // A fitted line has at most two tones, so the step is one sum or difference
  // of their frequencies and then a negation, one stage each.
  localparam int unsigned StepW = ToneFreqW + 2;

  logic        [        2:0] first_tone;
  logic        [        2:0] second_tone;
  logic                      have_first;
  logic                      have_second;
  logic        [NumTone-1:0] tone_used;
  logic signed [  StepW-1:0] step_sum;
  logic signed [  StepW-1:0] step_sum_q;
  logic                      step_negate_q;
  logic signed [  StepW-1:0] step_q;

  for (genvar t = 0; t < NumTone; t++) begin : g_used
    assign tone_used[t] = n_i[t] == 2'b01 || n_i[t] == 2'b11;
  end

  always_comb begin
    first_tone  = '0;
    second_tone = '0;
    have_first  = 1'b0;
    have_second = 1'b0;
    for (int t = NumTone - 1; t >= 0; t--) begin
      if (tone_used[t]) begin
        second_tone = first_tone;
        have_second = have_first;
        first_tone  = 3'(t);
        have_first  = 1'b1;
      end
    end
  end

  logic signed [StepW-1:0] first_freq;
  logic signed [StepW-1:0] second_freq;

  assign first_freq = have_first ? StepW'(freq_i[first_tone]) : '0;
  assign second_freq = have_second ? StepW'(freq_i[second_tone]) : '0;

  // +1 moves the NCO down by the tone, -1 up
  assign step_sum = (n_i[first_tone] == n_i[second_tone] || !have_second) ?
      first_freq + second_freq : first_freq - second_freq;

  always_ff @(posedge clk_i) begin
    step_sum_q    <= step_sum;
    step_negate_q <= have_first && n_i[first_tone] == 2'b01;
    step_q        <= step_negate_q ? -step_sum_q : step_sum_q;
  end

  assign step_o = FreqW'(step_q) <<< 13;

  `TG_ASSERT_INIT(a_tone_width, NumTone <= 8)

endmodule

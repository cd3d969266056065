// -----------------------------------------------------------------------------
// tg_chan_nco.sv : phase accumulator and cycle counter of one channel
// -----------------------------------------------------------------------------

module tg_chan_nco
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       enable_i,
    input logic                       freq_we_i,
    input logic signed [NcoFreqW-1:0] freq_i,
    input logic                       step_i,

    output logic [ NcoPhaseW-1:0] phase_o,
    output logic [CarrPhaseW-1:0] carr_phase_o
);

  `include "tg_assert.svh"

  localparam int unsigned PhaseFracW = CarrPhaseW - NcoCycleW;

  logic signed [ NcoFreqW-1:0] freq_q;
  logic        [NcoPhaseW-1:0] phase_q;
  logic        [NcoCycleW-1:0] cycles_q;
  logic                        wrap_up_q;
  logic                        wrap_down_q;
  logic                        carry;
  logic        [NcoPhaseW-1:0] phase_sum;

  assign {carry, phase_sum} = {1'b0, phase_q} + {1'b0, freq_q};

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  // The cycle counter follows one cycle after the carry, so it is consistent
  // with the phase again before the next step of this channel.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q      <= '0;
      phase_q     <= '0;
      cycles_q    <= '0;
      wrap_up_q   <= 1'b0;
      wrap_down_q <= 1'b0;
    end else if (!enable_i) begin
      freq_q      <= '0;
      phase_q     <= '0;
      cycles_q    <= '0;
      wrap_up_q   <= 1'b0;
      wrap_down_q <= 1'b0;
    end else begin
      if (freq_we_i) begin
        freq_q <= freq_i;
      end

      if (step_i) begin
        phase_q <= phase_sum;
      end

      wrap_up_q   <= step_i && !freq_q[NcoFreqW-1] && carry;
      wrap_down_q <= step_i && freq_q[NcoFreqW-1] && !carry;

      if (wrap_up_q) begin
        cycles_q <= cycles_q + 1'b1;
      end else if (wrap_down_q) begin
        cycles_q <= cycles_q - 1'b1;
      end
    end
  end

  assign phase_o      = phase_q;
  assign carr_phase_o = {cycles_q, phase_q[NcoPhaseW-1-:PhaseFracW]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Each step adds exactly the word held in its cycle, so a word written in
  // a step cycle takes effect from the following step.
  `TG_ASSERT_NEXT(a_phase_advance, enable_i && step_i, phase_q == $past(phase_q + freq_q))
  `TG_ASSERT_NEXT(a_phase_hold, enable_i && !step_i, phase_q == $past(phase_q))
  `TG_ASSERT_NEXT(a_word_taken, enable_i && freq_we_i, freq_q == $past(freq_i))
  `TG_ASSERT_IMPL(a_count_settled, step_i, !wrap_up_q && !wrap_down_q)
  `TG_ASSERT(a_one_wrap, !(wrap_up_q && wrap_down_q))
  `TG_ASSERT_KNOWN(a_phase_known, phase_q)

endmodule

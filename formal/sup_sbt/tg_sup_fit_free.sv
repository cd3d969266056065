// -----------------------------------------------------------------------------
// tg_sup_fit_free.sv : pattern fit with free outputs, formal harness
// -----------------------------------------------------------------------------

// Same ports as the pattern fit. The outputs are left undriven and the proof
// script makes them free in every cycle, so the proof holds for a fit that
// answers at any time, early, late or never.
module tg_sup_fit
  import tg_pkg::*;
  import tg_sup_fit_pkg::*;
#(
    parameter int unsigned NumPos = 2 * NumTone + 1,
    parameter int unsigned PowW   = 48
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             setup_i,
    input logic                             start_i,
    input sbt_tone_t                        tone_i,
    input sbt_pair_t                        pair_i,
    input logic      [NumPos-1:0][PowW-1:0] pow_i,

    output logic                    setup_busy_o,
    output logic                    done_o,
    output logic                    false_o,
    output logic        [      7:0] code_o,
    output logic signed [FreqW-1:0] step_o
);

endmodule

// -----------------------------------------------------------------------------
// tg_acq_carrier.sv : carrier of the look, recentre limit and fine position
// -----------------------------------------------------------------------------

module tg_acq_carrier
  import tg_pkg::*;
  import tg_acq_pkg::*;
#(
    parameter int unsigned PosW = AcqPosW
) (
    input logic clk_i,
    input logic rst_ni,

    // carrier placed by the pattern test and its recentre limit
    input  logic        [NumTone-1:0]           tone_valid_i,
    input  logic        [NumTone-1:0][PosW-1:0] tone_i,
    input  logic                                outside_i,
    input  logic signed [   PosW-1:0]           candidate_i,
    input  logic signed [   PosW-1:0]           pm_offset_i,
    output logic signed [   PosW-1:0]           carrier_o,
    output logic        [   PosW-1:0]           limit_o,

    // fine carrier, 1/16 bin
    input  logic                   fine_i,
    input  logic signed [PosW-1:0] carrier_i,
    input  logic                   fraction_valid_i,
    input  logic signed [     4:0] fraction_i,
    input  logic                   template_i,
    input  logic signed [    12:0] tfraction_i,
    output logic signed [PosW+3:0] fine_o
);

  `include "tg_assert.svh"

  localparam int unsigned UsableBins = 1792;
  localparam int unsigned GuardBins = 1536;

  logic        [PosW-1:0] tone_max_q;
  logic        [PosW-1:0] limit_q;
  logic signed [PosW+3:0] fine_q;

  // ===========================================================================
  // Carrier and limit
  // ===========================================================================

  // Without a needed first-order line the test cannot place the carrier, so
  // the candidate is kept.
  assign carrier_o = outside_i ? candidate_i : PosW'(candidate_i - pm_offset_i);

  // Past the limit the carrier lies in the guard band, or one of its own
  // first-order lines falls outside the usable band.
  logic [PosW-1:0] tone_max;

  always_comb begin
    tone_max = '0;
    for (int t = 0; t < NumTone; t++) begin
      if (tone_valid_i[t] && (tone_i[t] > tone_max)) begin
        tone_max = tone_i[t];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tone_max_q <= tone_max;
    if (tone_max_q >= PosW'(UsableBins - 1)) begin
      limit_q <= '0;
    end else if (tone_max_q + PosW'(GuardBins) > PosW'(UsableBins - 1)) begin
      limit_q <= PosW'(UsableBins - 1) - tone_max_q;
    end else begin
      limit_q <= PosW'(GuardBins);
    end
  end

  // ===========================================================================
  // Fine carrier
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (fine_i) begin
      fine_q <= ((PosW + 4)'(carrier_i) <<< 4) + (fraction_valid_i ? (PosW + 4)'(fraction_i) : '0)
          + (template_i ? (PosW + 4)'(tfraction_i) : '0);
    end
  end

  assign limit_o = limit_q;
  assign fine_o  = fine_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(LimitInRange_A, fine_i, limit_q <= PosW'(GuardBins))

endmodule

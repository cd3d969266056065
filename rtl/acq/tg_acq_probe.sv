// -----------------------------------------------------------------------------
// tg_acq_probe.sv : partner and pattern read positions
// -----------------------------------------------------------------------------

module tg_acq_probe
  import tg_pkg::*;
#(
    parameter int unsigned PosW    = 14,
    parameter int unsigned NumCand = 4,
    parameter int unsigned NumPos  = 4 * NumTone + 5
) (
    input logic clk_i,
    input logic rst_ni,

    // walk starts and the state that advances it
    input logic partner_start_i,
    input logic pattern_start_i,
    input logic partner_i,
    input logic pattern_i,

    input logic                                pm_mode_i,
    input logic signed [   PosW-1:0]           candidate_i,
    input logic        [NumChan-1:0]           partner_valid_i,
    input logic        [NumChan-1:0][PosW-1:0] partner_pos_i,
    input logic signed [ NumPos-1:0][PosW-1:0] offset_i,
    input logic        [ NumPos-1:0]           keep_i,

    output logic [$clog2(NumCand)-1:0] cand_o,
    input  logic                       cand_valid_i,
    input  logic [       FftLog2N-1:0] cand_bin_i,

    output logic                issue_o,
    output logic [FftLog2N-1:0] pos_o,
    output logic                first_o,
    output logic                last_o,
    output logic                side_o,
    output logic [         4:0] slot_o,
    output logic                end_o,
    output logic                outside_o
);

  `include "tg_assert.svh"

  localparam int unsigned CandW = $clog2(NumCand);
  localparam int unsigned PosIdxW = $clog2(NumPos);
  localparam int unsigned FirstPair = 4 * NumTone + 1;
  localparam int unsigned UsableBins = 1792;

  function automatic logic [PosW-1:0] abs_pos(logic signed [PosW-1:0] value);
    return value[PosW-1] ? PosW'(-value) : PosW'(value);
  endfunction

  logic        [  CandW-1:0] cand_q;
  logic        [  ChanW-1:0] chan_q;
  logic                      side_q;
  logic        [        1:0] step_q;
  logic        [PosIdxW-1:0] slot_q;
  logic                      end_q;

  // ===========================================================================
  // Position: three bins around each partner or test position
  // ===========================================================================

  logic signed [   PosW-1:0] centre;
  logic signed [   PosW-1:0] span;
  logic signed [   PosW-1:0] base;
  logic                      enable;

  logic                      first_order;

  assign span = offset_i[slot_q];
  assign centre = PosW'(candidate_i + span);
  assign first_order = (slot_q != '0) && (slot_q < PosIdxW'(FirstPair))
                     && (((slot_q - 1'b1) & PosIdxW'(2)) == '0);

  always_comb begin
    if (partner_i) begin
      enable = cand_valid_i && partner_valid_i[chan_q];
      base = side_q ? PosW'(PosW'(signed'(cand_bin_i)) + partner_pos_i[chan_q]) :
          PosW'(PosW'(signed'(cand_bin_i)) - partner_pos_i[chan_q]);
    end else begin
      // test positions are read only where they and their neighbours lie in the band
      enable = keep_i[slot_q] && pm_mode_i && (abs_pos(centre) < PosW'(UsableBins));
      base   = centre;
    end
  end

  assign pos_o = FftLog2N'(base + PosW'(step_q) - PosW'(1));
  assign issue_o = (partner_i || pattern_i) && !end_q && enable;
  assign first_o = step_q == 2'd0;
  assign last_o = step_q == 2'd2;
  assign side_o = side_q;
  assign slot_o = partner_i ? 5'({cand_q, chan_q}) : 5'(slot_q);
  assign end_o = end_q;

  // a kept first-order position left out at the band edge
  assign outside_o = pattern_i && !end_q && pm_mode_i && keep_i[slot_q] && first_order && (abs_pos(
      centre
  ) >= PosW'(UsableBins));
  assign cand_o = cand_q;

  // ===========================================================================
  // Walk: step -1, 0, +1, then side, then channel or position, then candidate
  // ===========================================================================

  logic [  CandW-1:0] cand_d;
  logic [  ChanW-1:0] chan_d;
  logic               side_d;
  logic [        1:0] step_d;
  logic [PosIdxW-1:0] slot_d;
  logic               end_d;
  logic               group_end;
  logic               next_side;

  always_comb begin
    cand_d = cand_q;
    chan_d = chan_q;
    side_d = side_q;
    step_d = step_q;
    slot_d = slot_q;
    end_d = end_q;
    next_side = (!enable || last_o) && !side_q && enable && partner_i;
    group_end = (!enable || last_o) && !next_side;
    if (enable && !last_o) begin
      step_d = step_q + 1'b1;
    end else begin
      step_d = '0;
      side_d = next_side;
    end
    if (group_end) begin
      if (partner_i) begin
        chan_d = chan_q + 1'b1;
        if (chan_q == ChanW'(NumChan - 1)) begin
          cand_d = cand_q + 1'b1;
          end_d  = (cand_q == CandW'(NumCand - 1));
        end
      end else begin
        end_d  = (slot_q == PosIdxW'(NumPos - 1));
        slot_d = end_d ? slot_q : slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
      chan_q <= '0;
      side_q <= 1'b0;
      step_q <= '0;
      slot_q <= '0;
      end_q  <= 1'b0;
    end else if (partner_start_i) begin
      cand_q <= '0;
      chan_q <= '0;
      side_q <= 1'b0;
      step_q <= '0;
      end_q  <= 1'b0;
    end else if (pattern_start_i) begin
      slot_q <= PosIdxW'(1);
      side_q <= 1'b0;
      step_q <= '0;
      end_q  <= !(|keep_i[NumPos-1:1]) || !pm_mode_i;
    end else if ((partner_i || pattern_i) && !end_q) begin
      cand_q <= cand_d;
      chan_q <= chan_d;
      side_q <= side_d;
      step_q <= step_d;
      slot_q <= slot_d;
      end_q  <= end_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(StepRange_A, step_q != 2'd3)
  `TG_ASSERT_IMPL(OneWalk_A, partner_i, !pattern_i)

endmodule

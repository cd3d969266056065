// -----------------------------------------------------------------------------
// tg_acq_lines.sv : claimed and pattern line positions for erasure
// -----------------------------------------------------------------------------

module tg_acq_lines
  import tg_pkg::*;
#(
    parameter int unsigned PosW = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ChanW-1:0] chan_i,
    input logic             pm_mode_i,

    // line counters of the erasure walk
    input logic        [          ChanW-1:0] line_chan_i,
    input logic        [                3:0] line_i,
    input logic        [$clog2(NumTone)-1:0] tone_a_i,
    input logic        [$clog2(NumTone)-1:0] tone_b_i,
    input logic        [                2:0] order_a_i,
    input logic        [                1:0] order_b_i,
    input logic signed [           PosW-1:0] candidate_i,
    input logic signed [           PosW-1:0] carrier_i,

    input logic [NumChan-1:0]                        claim_valid_i,
    input logic [NumChan-1:0][   PosW-1:0]           claim_i,
    input logic [NumChan-1:0][NumTone-1:0]           claim_tone_valid_i,
    input logic [NumChan-1:0][NumTone-1:0][PosW-1:0] claim_tone_i,
    input logic [NumChan-1:0]                        partner_valid_i,
    input logic [NumChan-1:0][   PosW-1:0]           partner_i,
    input logic [NumTone-1:0]                        tone_valid_i,
    input logic [NumTone-1:0][   PosW-1:0]           tone_i,
    input logic [NumTone-1:0][        3:0][    14:0] bessel_i,

    output logic                   claim_valid_o,
    output logic signed [PosW-1:0] claim_pos_o,
    output logic                   partner_line_valid_o,
    output logic signed [PosW-1:0] partner_line_pos_o,
    output logic                   pattern_valid_o,
    output logic signed [PosW-1:0] pattern_pos_o
);

  `include "tg_assert.svh"

  localparam int unsigned ToneIdxW = $clog2(NumTone);
  localparam int unsigned SigLimit = 2048;

  // claims: line 0 carrier, lines 1 to 10 tone sidebands of channel line_chan_i
  logic [ToneIdxW-1:0] claim_tone;

  always_comb begin
    claim_tone    = (line_i == '0) ? '0 : ToneIdxW'((line_i - 4'd1) >> 1);
    claim_valid_o = claim_valid_i[line_chan_i] && (line_chan_i != chan_i);
    claim_pos_o   = PosW'(claim_i[line_chan_i]);
    if (line_i != '0) begin
      claim_valid_o = claim_valid_o && claim_tone_valid_i[line_chan_i][claim_tone];
      if (line_i[0]) begin
        claim_pos_o = PosW'(claim_i[line_chan_i] + claim_tone_i[line_chan_i][claim_tone]);
      end else begin
        claim_pos_o = PosW'(claim_i[line_chan_i] - claim_tone_i[line_chan_i][claim_tone]);
      end
    end
  end

  // tone sidebands of the partner carriers, lines 1 to 10 as for claims
  logic signed [PosW-1:0] partner_base;

  assign partner_base = PosW'(carrier_i + partner_i[line_chan_i]);

  always_comb begin
    partner_line_valid_o = partner_valid_i[line_chan_i] && (line_i != '0)
                         && claim_tone_valid_i[line_chan_i][claim_tone];
    if (line_i[0]) begin
      partner_line_pos_o = PosW'(partner_base + claim_tone_i[line_chan_i][claim_tone]);
    end else begin
      partner_line_pos_o = PosW'(partner_base - claim_tone_i[line_chan_i][claim_tone]);
    end
  end

  // pattern lines around the carrier: a single tone order of 1 to 3 or a pair
  logic        [     1:0] order_a_abs;
  logic                   order_a_neg;
  logic        [     1:0] order_b_abs;
  logic                   order_b_neg;
  logic signed [PosW-1:0] tone_a_pos;
  logic signed [PosW-1:0] tone_b_pos;
  logic        [    29:0] pair_product;

  assign order_a_abs  = 2'(order_a_i[2:1] + 2'd1);
  assign order_a_neg  = order_a_i[0];
  assign order_b_abs  = 2'(order_b_i[1] + 1'b1);
  assign order_b_neg  = order_b_i[0];
  assign tone_a_pos   = PosW'(tone_i[tone_a_i] * order_a_abs);
  assign tone_b_pos   = PosW'(tone_i[tone_b_i] * order_b_abs);
  assign pair_product = bessel_i[tone_a_i][order_a_abs] * bessel_i[tone_b_i][order_b_abs];

  always_comb begin
    pattern_valid_o = 1'b0;
    pattern_pos_o   = carrier_i;
    unique case (line_i)
      4'd0: begin
        pattern_valid_o = 1'b1;
        pattern_pos_o   = candidate_i;
      end
      4'd1: begin
        pattern_valid_o = 1'b1;
      end
      4'd2, 4'd3, 4'd4, 4'd5: begin
        pattern_valid_o = partner_valid_i[line_i[1:0]];
        pattern_pos_o   = PosW'(carrier_i + partner_i[line_i[1:0]]);
      end
      default: begin
        pattern_pos_o = order_a_neg ? PosW'(carrier_i - tone_a_pos) : PosW'(carrier_i + tone_a_pos);
        if (tone_a_i == tone_b_i) begin
          pattern_valid_o = pm_mode_i && tone_valid_i[tone_a_i] && (order_b_i == '0)
                             && ((order_a_abs == 2'd1)
                                 || (bessel_i[tone_a_i][order_a_abs] >= 15'(SigLimit)));
        end else if (tone_a_i < tone_b_i) begin
          pattern_valid_o = pm_mode_i && tone_valid_i[tone_a_i] && tone_valid_i[tone_b_i]
                             && (order_a_abs != 2'd3)
                             && ((pair_product >> 15) >= 30'(SigLimit));
          pattern_pos_o   = order_b_neg ? PosW'(pattern_pos_o - tone_b_pos)
                                           : PosW'(pattern_pos_o + tone_b_pos);
        end
      end
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(ClaimValidKnown_A, claim_valid_o)
  `TG_ASSERT_IMPL(OwnClaimNever_A, claim_valid_o, line_chan_i != chan_i)

endmodule

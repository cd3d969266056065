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
    input logic        [                2:0] order_b_i,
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
  localparam int unsigned PairLimit = 1024;
  localparam int unsigned WideW = PosW + 2;
  localparam logic signed [WideW-1:0] SpanHigh = WideW'(2047);
  localparam logic signed [WideW-1:0] SpanLow = -WideW'(2047);

  // Positions are summed with two guard bits and a line outside the transform
  // span is dropped, because taken modulo 4096 it would land on an unrelated
  // bin (a far claim limited to -8192 would otherwise erase bin 0).
  function automatic logic in_span(logic signed [WideW-1:0] pos);
    return (pos >= SpanLow) && (pos <= SpanHigh);
  endfunction

  function automatic logic signed [WideW-1:0] wide(logic signed [PosW-1:0] pos);
    return WideW'(pos);
  endfunction

  // claims: line 0 carrier, lines 1 to 10 tone sidebands of channel line_chan_i
  logic        [ToneIdxW-1:0] claim_tone;
  logic signed [   WideW-1:0] claim_line;
  logic signed [   WideW-1:0] claim_side;

  assign claim_tone = (line_i == '0) ? '0 : ToneIdxW'((line_i - 4'd1) >> 1);
  assign claim_side = WideW'({1'b0, claim_tone_i[line_chan_i][claim_tone]});

  always_comb begin
    claim_valid_o = claim_valid_i[line_chan_i] && (line_chan_i != chan_i);
    claim_line    = wide(claim_i[line_chan_i]);
    if (line_i != '0) begin
      claim_valid_o = claim_valid_o && claim_tone_valid_i[line_chan_i][claim_tone];
      claim_line    = line_i[0] ? WideW'(claim_line + claim_side) : WideW'(claim_line - claim_side);
    end
    claim_valid_o = claim_valid_o && in_span(claim_line);
    claim_pos_o   = PosW'(claim_line);
  end

  // tone sidebands of the partner carriers, lines 1 to 10 as for claims
  logic signed [WideW-1:0] partner_base;
  logic signed [WideW-1:0] partner_line;

  assign partner_base = WideW'(wide(carrier_i) + wide(partner_i[line_chan_i]));
  assign partner_line = line_i[0] ? WideW'(partner_base + claim_side)
                                  : WideW'(partner_base - claim_side);
  assign partner_line_valid_o = partner_valid_i[line_chan_i] && (line_i != '0)
                              && claim_tone_valid_i[line_chan_i][claim_tone] && in_span(
      partner_line
  );
  assign partner_line_pos_o = PosW'(partner_line);

  // pattern lines around the carrier: a single tone order of 1 to 3 or a pair
  // of orders 1 to 3
  logic        [      1:0] order_a_abs;
  logic                    order_a_neg;
  logic        [      1:0] order_b_abs;
  logic                    order_b_neg;
  logic signed [WideW-1:0] tone_a_pos;
  logic signed [WideW-1:0] tone_b_pos;
  logic        [     29:0] pair_product;
  logic                    pattern_valid;
  logic signed [WideW-1:0] pattern_line;

  assign order_a_abs  = 2'(order_a_i[2:1] + 2'd1);
  assign order_a_neg  = order_a_i[0];
  assign order_b_abs  = 2'(order_b_i[2:1] + 2'd1);
  assign order_b_neg  = order_b_i[0];
  assign tone_a_pos   = WideW'({1'b0, tone_i[tone_a_i]} * order_a_abs);
  assign tone_b_pos   = WideW'({1'b0, tone_i[tone_b_i]} * order_b_abs);
  assign pair_product = bessel_i[tone_a_i][order_a_abs] * bessel_i[tone_b_i][order_b_abs];

  always_comb begin
    pattern_valid = 1'b0;
    pattern_line  = wide(carrier_i);
    unique case (line_i)
      4'd0: begin
        pattern_valid = 1'b1;
        pattern_line  = wide(candidate_i);
      end
      4'd1: begin
        pattern_valid = 1'b1;
      end
      4'd2, 4'd3, 4'd4, 4'd5: begin
        pattern_valid = partner_valid_i[line_i[1:0]];
        pattern_line  = WideW'(wide(carrier_i) + wide(partner_i[line_i[1:0]]));
      end
      default: begin
        pattern_line = order_a_neg ? WideW'(pattern_line - tone_a_pos)
                                   : WideW'(pattern_line + tone_a_pos);
        if (tone_a_i == tone_b_i) begin
          pattern_valid = pm_mode_i && tone_valid_i[tone_a_i] && (order_b_i == '0)
                        && ((order_a_abs == 2'd1)
                            || (bessel_i[tone_a_i][order_a_abs] >= 15'(SigLimit)));
        end else if (tone_a_i < tone_b_i) begin
          pattern_valid = pm_mode_i && tone_valid_i[tone_a_i] && tone_valid_i[tone_b_i]
                        && ((pair_product >> 15) >= 30'(PairLimit));
          pattern_line  = order_b_neg ? WideW'(pattern_line - tone_b_pos)
                                      : WideW'(pattern_line + tone_b_pos);
        end
      end
    endcase
  end

  assign pattern_valid_o = pattern_valid && in_span(pattern_line);
  assign pattern_pos_o   = PosW'(pattern_line);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_KNOWN(ClaimValidKnown_A, claim_valid_o)
  `TG_ASSERT_IMPL(OwnClaimNever_A, claim_valid_o, line_chan_i != chan_i)

endmodule

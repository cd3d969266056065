// -----------------------------------------------------------------------------
// tg_sup_fit_pkg.sv : sideband test tone set and line decoders
// -----------------------------------------------------------------------------

package tg_sup_fit_pkg;
  import tg_pkg::*;

  localparam int unsigned NumLine = 4 * NumTone + 5;
  localparam int unsigned NumHyp = 1 + 2 * NumTone + 2 * NumTone * (NumTone - 1) + 2 * NumTone;
  localparam int unsigned LinePosW = 5;
  localparam int unsigned HypW = 6;

  // ===========================================================================
  // Types
  // ===========================================================================

  // the part of the tone set that the test and its fit read
  typedef struct packed {
    logic [NumTone-1:0]                enable;
    logic [NumTone-1:0][ToneFreqW-1:0] freq;
    logic [NumTone-1:0][15:0]          index;
  } sbt_tone_t;

  // the two enabled tones of largest index
  typedef struct packed {
    logic             valid;
    logic [ToneW-1:0] first;
    logic [ToneW-1:0] second;
  } sbt_pair_t;

  // a line of at most two tone terms of order -2 to 2
  typedef struct packed {
    logic                         valid;
    logic [1:0][ToneW-1:0]        tone;
    logic signed [1:0][ToneW-1:0] order;
  } line_t;

  // ===========================================================================
  // Line offsets
  // ===========================================================================

  // offsets in tone words, passband of 1.0 MHz and 4/T = 160 Hz
  localparam int unsigned LineOffW = ToneFreqW + 4;
  localparam int BandTone = 736_280_111;
  localparam int NearTone = 117_805;

  // one tone term of a line offset, order -2 to 2
  function automatic logic signed [LineOffW-1:0] line_term(input logic [ToneFreqW-1:0] freq,
                                                           input logic signed [ToneW-1:0] order);
    logic signed [LineOffW-1:0] value;
    value = LineOffW'(freq);
    unique case (order)
      3'sd1:   return value;
      -3'sd1:  return -value;
      3'sd2:   return value <<< 1;
      -3'sd2:  return -(value <<< 1);
      default: return '0;
    endcase
  endfunction

  // ===========================================================================
  // Decoders
  // ===========================================================================

  // the valid flags and the top offset bits are not read by every decoder
  /* verilator lint_off UNUSEDSIGNAL */

  // first or second order line of one tone, rel = 2 tone + (1 for minus)
  function automatic line_t tone_line(input logic [NumTone-1:0] en, input logic [3:0] rel,
                                      input logic second);
    line_t line;
    line          = '0;
    line.tone[0]  = rel[3:1];
    line.order[0] = second ? (rel[0] ? -3'sd2 : 3'sd2) : (rel[0] ? -3'sd1 : 3'sd1);
    line.valid    = en[rel[3:1]];
    return line;
  endfunction

  // Positions: 0 the carrier, 1 + 2k and 2 + 2k at +-f_k, 11 + 2k and
  // 12 + 2k at +-2 f_k, then +f_j +f_k, -f_j -f_k, +f_j -f_k and -f_j +f_k
  // for the pair, and the floor positions last.
  function automatic line_t pos_line(input logic [NumTone-1:0] en, input sbt_pair_t duo,
                                     input logic [LinePosW-1:0] pos);
    line_t line;
    logic [LinePosW-1:0] rel;
    line = '0;
    rel  = '0;
    if (pos == '0) begin
      line.valid = 1'b1;
    end else if (pos <= LinePosW'(2 * NumTone)) begin
      rel  = pos - 1'b1;
      line = tone_line(en, rel[3:0], 1'b0);
    end else if (pos <= LinePosW'(4 * NumTone)) begin
      rel  = pos - LinePosW'(2 * NumTone + 1);
      line = tone_line(en, rel[3:0], 1'b1);
    end else if (pos < LinePosW'(NumLine)) begin
      rel           = pos - LinePosW'(4 * NumTone + 1);
      line.tone[0]  = duo.first;
      line.tone[1]  = duo.second;
      line.order[0] = rel[0] ? -3'sd1 : 3'sd1;
      line.order[1] = (rel[0] ^ rel[1]) ? -3'sd1 : 3'sd1;
      line.valid    = duo.valid;
    end
    return line;
  endfunction

  // Hypotheses in code order: the carrier, the first sidebands, the
  // cross-products of every pair and the lines at +-2 f_k.
  function automatic line_t hyp_line(input logic [NumTone-1:0] en, input logic [HypW-1:0] hyp);
    line_t line;
    logic [HypW-1:0] rel;
    logic [ToneW-1:0] j;
    logic [ToneW-1:0] k;
    line = '0;
    rel  = '0;
    if (hyp == '0) begin
      line.valid = 1'b1;
    end else if (hyp <= HypW'(2 * NumTone)) begin
      rel  = hyp - 1'b1;
      line = tone_line(en, rel[3:0], 1'b0);
    end else if (hyp < HypW'(NumHyp - 2 * NumTone)) begin
      rel = hyp - HypW'(2 * NumTone + 1);
      unique case (rel[5:2])
        4'd0:    {j, k} = {3'd0, 3'd1};
        4'd1:    {j, k} = {3'd0, 3'd2};
        4'd2:    {j, k} = {3'd0, 3'd3};
        4'd3:    {j, k} = {3'd0, 3'd4};
        4'd4:    {j, k} = {3'd1, 3'd2};
        4'd5:    {j, k} = {3'd1, 3'd3};
        4'd6:    {j, k} = {3'd1, 3'd4};
        4'd7:    {j, k} = {3'd2, 3'd3};
        4'd8:    {j, k} = {3'd2, 3'd4};
        default: {j, k} = {3'd3, 3'd4};
      endcase
      line.tone[0]  = j;
      line.tone[1]  = k;
      line.order[0] = rel[1] ? -3'sd1 : 3'sd1;
      line.order[1] = rel[0] ? -3'sd1 : 3'sd1;
      line.valid    = en[j] && en[k];
    end else begin
      rel  = hyp - HypW'(NumHyp - 2 * NumTone);
      line = tone_line(en, rel[3:0], 1'b1);
    end
    return line;
  endfunction

  function automatic logic [7:0] hyp_code(input logic [HypW-1:0] hyp);
    return hyp <= HypW'(2 * NumTone) ? 8'(hyp) : 8'(hyp) + 8'd5;
  endfunction

  // order of tone t at a position with the NCO on a hypothesis line
  function automatic logic [ToneW-1:0] order_at(input line_t hyp, input line_t pos,
                                                input logic [ToneW-1:0] t);
    logic signed [3:0] sum;
    sum = '0;
    for (int i = 0; i < 2; i++) begin
      if (hyp.tone[i] == t) sum = sum + 4'($signed(hyp.order[i]));
      if (pos.tone[i] == t) sum = sum + 4'($signed(pos.order[i]));
    end
    return sum[3] ? 3'(-sum) : sum[2:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

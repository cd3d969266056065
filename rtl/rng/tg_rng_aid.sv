// -----------------------------------------------------------------------------
// tg_rng_aid.sv : Doppler-aided tone NCO frequencies
// -----------------------------------------------------------------------------

module tg_rng_aid
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t    [NumChan-1:0] cfg_i,
    input loop_status_t [NumChan-1:0] loop_i,

    output logic [NumTone-1:0][NumChan-1:0][ToneFreqW-1:0] freq_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned OffsetW = 44;
  localparam int unsigned AidW = 33;
  localparam int unsigned MulLat = 3;
  localparam int unsigned ProdW = OffsetW + AidW;
  localparam int unsigned Shift = 45;

  // ===========================================================================
  // Round-robin over channel and tone
  // ===========================================================================

  logic [ChanW-1:0] chan_q;
  logic [ToneW-1:0] tone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_q <= '0;
      tone_q <= '0;
    end else if (tone_q == ToneW'(NumTone - 1)) begin
      tone_q <= '0;
      chan_q <= chan_q + ChanW'(1);
    end else begin
      tone_q <= tone_q + ToneW'(1);
    end
  end

  // ===========================================================================
  // Carrier offset
  // ===========================================================================

  logic signed [  FreqW-1:0]            nominal_freq;
  logic signed [    FreqW:0]            offset_full;
  logic signed [OffsetW-1:0]            offset_q;
  logic        [       31:0]            aid_q;
  logic        [   MulLat:0][ChanW-1:0] chan_pipe_q;
  logic        [   MulLat:0][ToneW-1:0] tone_pipe_q;
  logic        [   MulLat:0]            fill_q;
  logic                                 overflow;

  // The concatenation is unsigned, so it goes through a signed net to be
  // sign-extended. A negative nominal word would otherwise saturate the offset.
  assign nominal_freq = {cfg_i[chan_q].nominal, FreqFracW'(0)};
  assign offset_full = (FreqW + 1)'(loop_i[chan_q].freq) - (FreqW + 1)'(nominal_freq);
  assign overflow = (offset_full[FreqW:OffsetW-1] != '0) && (offset_full[FreqW:OffsetW-1] != '1);

  always_ff @(posedge clk_i) begin
    if (overflow) begin
      offset_q <= offset_full[FreqW] ? {1'b1, {(OffsetW - 1) {1'b0}}} : {1'b0, {(OffsetW - 1) {1'b1}}};
    end else begin
      offset_q <= offset_full[OffsetW-1:0];
    end
    aid_q <= cfg_i[chan_q].tone.aid[tone_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_pipe_q <= '0;
      tone_pipe_q <= '0;
      fill_q      <= '0;
    end else begin
      chan_pipe_q <= {chan_pipe_q[MulLat-1:0], chan_q};
      tone_pipe_q <= {tone_pipe_q[MulLat-1:0], tone_q};
      fill_q      <= {fill_q[MulLat-1:0], 1'b1};
    end
  end

  // ===========================================================================
  // Aided frequency
  // ===========================================================================

  logic signed [    ProdW-1:0] prod;
  logic        [ToneFreqW-1:0] aid_term;
  logic        [    ChanW-1:0] write_chan;
  logic        [    ToneW-1:0] write_tone;
  logic                        unused_prod;

  tg_mul #(
      .AW    (OffsetW),
      .BW    (AidW),
      .Stages(MulLat)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (offset_q),
      .b_i  ({1'b0, aid_q}),
      .p_o  (prod)
  );

  // baseband frequency falls as the IF rises, hence the minus sign
  assign aid_term    = -prod[Shift+:ToneFreqW];
  assign unused_prod = ^prod[Shift-1:0];
  assign write_chan  = chan_pipe_q[MulLat];
  assign write_tone  = tone_pipe_q[MulLat];

  // The multiplier pipeline is not reset, so nothing is written before its
  // first product after reset arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_o <= '0;
    end else if (fill_q[MulLat]) begin
      freq_o[write_tone][write_chan] <= cfg_i[write_chan].tone.freq[write_tone] + aid_term;
    end
  end

  `TG_ASSERT(a_tone_in_range, tone_q < ToneW'(NumTone))
  `TG_ASSERT_KNOWN(a_freq_known, freq_o)

endmodule

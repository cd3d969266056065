// -----------------------------------------------------------------------------
// tg_acq_setup.sv : search positions of the served channel
// -----------------------------------------------------------------------------

module tg_acq_setup
  import tg_pkg::*;
  import tg_acq_pkg::*;
#(
    parameter int unsigned PosW      = AcqPosW,
    parameter int unsigned TemplateW = AcqTemplateW
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                  run_i,
    input  chan_cfg_t   [ NumChan-1:0]            cfg_i,
    input  claim_t      [ NumChan-1:0]            claim_i,
    input  logic signed [NcoFreqW-1:0]            centre_i,
    input  logic        [         1:0]            power_shift_i,
    input  logic        [   ChanW-1:0]            rate_chan_i,
    input  logic        [   ChanW-1:0]            limit_chan_i,
    input  logic        [   ChanW-1:0]            spacing_chan_i,
    input  logic        [ NumTone-1:0][ChanW-1:0] tone_chan_i,
    output logic                                  last_o,
    output acq_setup_t                            setup_o
);

  `include "tg_assert.svh"

  localparam int unsigned BinShift = 22;
  localparam int unsigned ToneShift = 17;
  localparam int unsigned UsableBins = 1792;
  localparam int unsigned PartnerMax = 2047;
  localparam int unsigned OffW = NcoFreqW - BinShift + 1;
  localparam int unsigned WidthMax = 1 << (TemplateW - 1);

  logic        [        1:0]                        setup_step_q;
  logic signed [   PosW-1:0]                        nominal_q;
  logic        [   PosW-1:0]                        window_q;
  logic        [NumChan-1:0]                        partner_valid_q;
  logic        [NumChan-1:0][   PosW-1:0]           partner_q;
  logic        [NumChan-1:0]                        claim_valid_q;
  logic        [NumChan-1:0][   PosW-1:0]           claim_pos_q;
  logic        [NumChan-1:0][NumTone-1:0]           claim_tone_valid_q;
  logic        [NumChan-1:0][NumTone-1:0][PosW-1:0] claim_tone_q;
  logic        [NumTone-1:0]                        tone_valid_q;
  logic        [NumTone-1:0][   PosW-1:0]           tone_q;

  // offset of an NCO word from the centre, nearest bin
  function automatic logic signed [OffW-1:0] nco_offset(logic signed [NcoFreqW-1:0] word,
                                                        logic signed [NcoFreqW-1:0] centre);
    logic signed [NcoFreqW-1:0] diff;
    diff = word - centre + NcoFreqW'(1 << (BinShift - 1));
    return OffW'(diff >>> BinShift);
  endfunction

  function automatic logic signed [PosW-1:0] scale_clamp(logic signed [OffW-1:0] span,
                                                         logic [1:0] shift);
    logic signed [OffW+2:0] scaled;
    scaled = (OffW + 3)'(span) <<< shift;
    if (scaled > (OffW + 3)'((1 << (PosW - 1)) - 1)) begin
      return PosW'((1 << (PosW - 1)) - 1);
    end else if (scaled < -(OffW + 3)'(1 << (PosW - 1))) begin
      return PosW'(-(1 << (PosW - 1)));
    end
    return PosW'(scaled);
  endfunction

  function automatic logic [PosW-1:0] tone_bins(logic [ToneFreqW-1:0] word);
    logic [ToneFreqW-ToneShift:0] span;
    span = (ToneFreqW - ToneShift + 1)'(({1'b0, word} + (ToneFreqW + 1)'(1 << (ToneShift - 1)))
                                        >> ToneShift);
    return (span > (ToneFreqW - ToneShift + 1)'(UsableBins)) ? '0 : PosW'(span);
  endfunction

  function automatic logic [PosW-1:0] abs_pos(logic signed [PosW-1:0] value);
    return value[PosW-1] ? PosW'(-value) : PosW'(value);
  endfunction

  // three steps: offsets from the centre, spacings, then scaling and limits
  logic signed [NumChan-1:0][OffW-1:0] nominal_off_q;
  logic signed [NumChan-1:0][OffW-1:0] claim_off_q;
  logic signed [NumChan-1:0][OffW-1:0] spacing_q;
  logic [PosW+1:0] window_wide_q;
  logic [NumChan-1:0][PosW-1:0] spacing_pos;

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      spacing_pos[c] = scale_clamp(spacing_q[c], power_shift_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_step_q <= '0;
    end else if (run_i) begin
      setup_step_q <= setup_step_q + 1'b1;
    end else begin
      setup_step_q <= '0;
    end
  end

  // template width 2Rs in bins, symbol word / 2^16, limited to 1 to 1024

  logic                 template_mode_q;
  logic [TemplateW-1:0] width_q;
  logic [          3:0] width_log_q;
  logic [SymRateW-16:0] width_raw;

  assign width_raw = (SymRateW - 15)'(({1'b0, cfg_i[rate_chan_i].demod.sym_rate} + 33'd32768)
                                     >> 16);

  always_ff @(posedge clk_i) begin
    if (run_i && (setup_step_q == 2'd0)) begin
      template_mode_q <= (cfg_i[rate_chan_i].modulation != ModPm) && (power_shift_i == '0)
          && (cfg_i[rate_chan_i].demod.sym_rate
              < cfg_i[limit_chan_i].acq.line_min_rate);
      if (width_raw == '0) begin
        width_q <= TemplateW'(1);
      end else if (width_raw > (SymRateW - 15)'(WidthMax)) begin
        width_q <= TemplateW'(WidthMax);
      end else begin
        width_q <= TemplateW'(width_raw);
      end
    end
    if (run_i && (setup_step_q == 2'd1)) begin
      width_log_q <= '0;
      for (int i = 0; i < TemplateW; i++) begin
        if (((width_q - 1'b1) >> i) != '0) begin
          width_log_q <= 4'(i + 1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i && (setup_step_q == 2'd0)) begin
      window_wide_q <= (PosW + 2)'(cfg_i[limit_chan_i].acq.search_bins) << power_shift_i;
      for (int c = 0; c < NumChan; c++) begin
        nominal_off_q[c] <= nco_offset(cfg_i[c].nominal, centre_i);
        claim_off_q[c]   <= nco_offset(claim_i[c].freq, centre_i);
        claim_valid_q[c] <= claim_i[c].valid && (ChanW'(c) != spacing_chan_i);
        for (int t = 0; t < NumTone; t++) begin
          claim_tone_q[c][t] <= tone_bins(cfg_i[c].tone.freq[t]);
          claim_tone_valid_q[c][t] <= (cfg_i[c].modulation == ModPm) && (power_shift_i == '0)
              && cfg_i[c].tone.enable[t];
        end
      end
      for (int t = 0; t < NumTone; t++) begin
        tone_q[t] <= tone_bins(cfg_i[tone_chan_i[t]].tone.freq[t]);
        tone_valid_q[t] <= (cfg_i[tone_chan_i[t]].modulation == ModPm)
            && (power_shift_i == '0) && cfg_i[tone_chan_i[t]].tone.enable[t];
      end
    end

    if (run_i && (setup_step_q == 2'd1)) begin
      for (int c = 0; c < NumChan; c++) begin
        spacing_q[c] <= nominal_off_q[c] - nominal_off_q[spacing_chan_i];
        for (int t = 0; t < NumTone; t++) begin
          claim_tone_valid_q[c][t] <= claim_tone_valid_q[c][t] && (claim_tone_q[c][t] != '0);
        end
      end
      for (int t = 0; t < NumTone; t++) begin
        tone_valid_q[t] <= tone_valid_q[t] && (tone_q[t] != '0);
      end
    end

    if (run_i && (setup_step_q == 2'd2)) begin
      nominal_q <= scale_clamp(nominal_off_q[spacing_chan_i], power_shift_i);
      window_q  <= (window_wide_q > (PosW + 2)'((1 << (PosW - 1)) - 1))
                 ? PosW'((1 << (PosW - 1)) - 1) : PosW'(window_wide_q);
      for (int c = 0; c < NumChan; c++) begin
        partner_q[c] <= spacing_pos[c];
        partner_valid_q[c] <= (ChanW'(c) != spacing_chan_i) && cfg_i[c].enable
            && (spacing_pos[c] != '0) && (abs_pos(
            spacing_pos[c]
        ) <= PosW'(PartnerMax));
        claim_pos_q[c] <= scale_clamp(claim_off_q[c], power_shift_i);
      end
    end
  end


  assign last_o = run_i && (setup_step_q == 2'd2);

  always_comb begin
    setup_o                  = '0;
    setup_o.nominal          = nominal_q;
    setup_o.window           = window_q;
    setup_o.partner_valid    = partner_valid_q;
    setup_o.partner          = partner_q;
    setup_o.claim_valid      = claim_valid_q;
    setup_o.claim            = claim_pos_q;
    setup_o.claim_tone_valid = claim_tone_valid_q;
    setup_o.claim_tone       = claim_tone_q;
    setup_o.tone_valid       = tone_valid_q;
    setup_o.tone             = tone_q;
    setup_o.template_mode    = template_mode_q;
    setup_o.width            = width_q;
    setup_o.width_log        = width_log_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_INIT(SetupWidths_A, (PosW == AcqPosW) && (TemplateW == AcqTemplateW))
  `TG_ASSERT_IMPL(WidthInRange_A, run_i && (setup_step_q == 2'd2),
                  (width_q != '0) && (width_q <= TemplateW'(WidthMax)))

endmodule

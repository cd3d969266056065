// -----------------------------------------------------------------------------
// tg_acq_search.sv : periodogram peak passes and exclusion windows
// -----------------------------------------------------------------------------

module tg_acq_search
  import tg_pkg::*;
#(
    parameter int unsigned PosW      = 14,
    parameter int unsigned TemplateW = 11
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    start_i,
    input logic      [  ChanW-1:0] chan_i,
    input logic      [        1:0] power_shift_i,
    input chan_cfg_t [NumChan-1:0] cfg_i,

    // offsets from the look's centre, bins after the power law
    input logic signed [   PosW-1:0]                        nominal_i,
    input logic        [   PosW-1:0]                        window_i,
    input logic        [NumChan-1:0]                        partner_valid_i,
    input logic        [NumChan-1:0][   PosW-1:0]           partner_i,
    input logic        [NumChan-1:0]                        claim_valid_i,
    input logic        [NumChan-1:0][   PosW-1:0]           claim_i,
    input logic        [NumChan-1:0][NumTone-1:0]           claim_tone_valid_i,
    input logic        [NumChan-1:0][NumTone-1:0][PosW-1:0] claim_tone_i,
    input logic        [NumTone-1:0]                        tone_valid_i,
    input logic        [NumTone-1:0][   PosW-1:0]           tone_i,
    input logic        [NumTone-1:0][        3:0][    14:0] bessel_i,

    // template search, main-lobe width in bins and its ceiling log2
    input logic                 template_i,
    input logic [TemplateW-1:0] width_i,
    input logic [          3:0] width_log_i,

    // pattern test
    output logic                            pm_start_o,
    output logic        [4*NumTone:0][31:0] pm_power_o,
    output logic        [4*NumTone:0]       pm_valid_o,
    input  logic                            pm_done_i,
    input  logic signed [   PosW-1:0]       pm_offset_i,

    // periodogram port
    output logic                pgm_req_o,
    output logic                pgm_we_o,
    output logic [FftLog2N-1:0] pgm_addr_o,
    output logic [        31:0] pgm_wdata_o,
    input  logic [        31:0] pgm_rdata_i,

    output logic                   done_o,
    output logic                   found_o,
    output logic                   recentre_o,
    output logic                   ratio_ok_o,
    output logic signed [PosW-1:0] candidate_o,
    output logic signed [PosW-1:0] carrier_o,
    output logic signed [PosW+3:0] carrier_fine_o
);

  `include "tg_assert.svh"

  localparam int unsigned NumCand = 4;
  localparam int unsigned CandW = $clog2(NumCand);
  localparam int unsigned EraseHalf = 4;
  localparam int unsigned UsableBins = 1792;
  localparam int unsigned GuardBins = 1536;
  localparam int unsigned StreamLast = FftN + 1;
  localparam int unsigned PgmW = 32;
  localparam int unsigned ReadLat = RamReadLat;
  localparam int unsigned ToneIdxW = $clog2(NumTone);

  typedef enum logic [3:0] {
    SrchIdle,
    SrchClaims,
    SrchPass1,
    SrchPartner,
    SrchChoose,
    SrchFraction,
    SrchPmRead,
    SrchPmWait,
    SrchPattern,
    SrchPass2,
    SrchRatio,
    SrchTpass1,
    SrchTchoose,
    SrchTpass2,
    SrchDone
  } srch_state_e;

  // read tag: which purpose a returning word serves
  typedef struct packed {
    logic                valid;
    logic [FftLog2N-1:0] bin;
    logic                allowed;
    logic                last_of_three;
    logic                first_of_three;
    logic                judge;
    logic                side;
    logic                fresh;
    logic                beside;
    logic                empty;
    logic [4:0]          slot;
  } read_tag_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [PosW-1:0] abs_pos(logic signed [PosW-1:0] value);
    return value[PosW-1] ? PosW'(-value) : PosW'(value);
  endfunction

  function automatic logic usable(logic signed [PosW-1:0] value);
    return abs_pos(value) <= PosW'(UsableBins);
  endfunction

  function automatic logic signed [PosW-1:0] bin_offset(logic [FftLog2N-1:0] bin);
    return PosW'(signed'(bin));
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  srch_state_e                              state_q;
  logic        [   ChanW-1:0]               chan_q;
  logic                                     pm_mode_q;

  logic        [FftLog2N+1:0]               stream_q;
  logic        [   ChanW-1:0]               line_chan_q;
  logic        [         3:0]               line_q;
  logic        [ToneIdxW-1:0]               tone_a_q;
  logic        [ToneIdxW-1:0]               tone_b_q;
  logic        [         2:0]               order_a_q;
  logic        [         1:0]               order_b_q;
  logic                                     eval_q;
  logic                                     line_valid_q;
  logic signed [    PosW-1:0]               line_pos_q;
  logic        [         3:0]               erase_q;
  logic                                     erasing_q;

  logic        [ NumCand-1:0]               cand_valid_q;
  logic        [ NumCand-1:0][    PgmW-1:0] cand_power_q;
  logic        [ NumCand-1:0][FftLog2N-1:0] cand_bin_q;
  logic        [ NumCand-1:0][ NumChan-1:0] partner_minus_q;
  logic        [ NumCand-1:0][ NumChan-1:0] partner_plus_q;

  logic        [   CandW-1:0]               probe_cand_q;
  logic        [   ChanW-1:0]               probe_chan_q;
  logic                                     probe_side_q;
  logic        [         1:0]               probe_step_q;
  logic        [ToneIdxW-1:0]               probe_tone_q;
  logic                                     probe_order_q;
  logic        [ 4*NumTone:1]               pm_valid_q;
  logic                                     probe_end_q;

  logic        [    PgmW-1:0]               left_q;
  logic        [    PgmW-1:0]               centre_q;
  logic                                     centre_allowed_q;
  logic        [FftLog2N-1:0]               centre_bin_q;
  logic        [    PgmW-1:0]               run_max_q;
  logic        [    PgmW-1:0]               second_q;
  logic        [ 4*NumTone:1][    PgmW-1:0] pm_power_q;

  logic                                     found_q;
  logic                                     recentre_q;
  logic                                     ratio_ok_q;
  logic signed [    PosW-1:0]               candidate_q;
  logic signed [    PosW-1:0]               carrier_q;
  logic        [    PgmW-1:0]               peak_q;
  logic                                     done_q;
  logic        [         2:0]               ratio_step_q;
  logic        [        47:0]               ratio_lhs_q;
  logic        [        47:0]               ratio_rhs_q;
  logic        [        31:0]               ratio_low_q;
  logic        [        31:0]               ratio_high_q;

  // sub-bin fraction of the candidate, 1/16 bin
  logic        [         1:0]               frac_step_q;
  logic                                     frac_valid_q;
  logic                                     frac_start;
  logic                                     frac_done;
  logic        [    PgmW-1:0]               near_lo_q;
  logic        [    PgmW-1:0]               near_hi_q;
  logic signed [         4:0]               fraction;
  logic signed [    PosW+3:0]               carrier_fine_q;
  logic                                     near_issue;

  tg_acq_fraction #(
      .PgmW(PgmW)
  ) u_fraction (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (frac_start),
      .peak_i    (peak_q),
      .lower_i   (near_lo_q),
      .upper_i   (near_hi_q),
      .done_o    (frac_done),
      .fraction_o(fraction)
  );

  assign near_issue = (state_q == SrchFraction) && (frac_step_q < 2'd2);

  read_tag_t [ReadLat-1:0] tag_q;
  read_tag_t               tag_d;
  read_tag_t               tag_out;

  assign tag_out = tag_q[ReadLat-1];

  // ===========================================================================
  // Line lists for erasure
  // ===========================================================================

  logic                   claim_line_valid;
  logic signed [PosW-1:0] claim_line_pos;
  logic                   pattern_line_valid;
  logic signed [PosW-1:0] pattern_line_pos;

  tg_acq_lines #(
      .PosW(PosW)
  ) u_lines (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .chan_i            (chan_q),
      .pm_mode_i         (pm_mode_q),
      .line_chan_i       (line_chan_q),
      .line_i            (line_q),
      .tone_a_i          (tone_a_q),
      .tone_b_i          (tone_b_q),
      .order_a_i         (order_a_q),
      .order_b_i         (order_b_q),
      .candidate_i       (candidate_q),
      .carrier_i         (carrier_q),
      .claim_valid_i     (claim_valid_i),
      .claim_i           (claim_i),
      .claim_tone_valid_i(claim_tone_valid_i),
      .claim_tone_i      (claim_tone_i),
      .partner_valid_i   (partner_valid_i),
      .partner_i         (partner_i),
      .tone_valid_i      (tone_valid_i),
      .tone_i            (tone_i),
      .bessel_i          (bessel_i),
      .claim_valid_o     (claim_line_valid),
      .claim_pos_o       (claim_line_pos),
      .pattern_valid_o   (pattern_line_valid),
      .pattern_pos_o     (pattern_line_pos)
  );

  // ===========================================================================
  // Probe positions for partner and pattern reads
  // ===========================================================================

  logic signed [PosW-1:0] probe_pos;
  logic signed [PosW-1:0] probe_centre;
  logic signed [PosW-1:0] probe_span;
  logic                   probe_enable;

  assign probe_span   = probe_order_q ? PosW'(tone_i[probe_tone_q] << 1) : PosW'(tone_i[probe_tone_q]);
  assign probe_centre = probe_side_q ? PosW'(candidate_q - probe_span)
                                     : PosW'(candidate_q + probe_span);

  always_comb begin
    if (state_q == SrchPartner) begin
      probe_enable = cand_valid_q[probe_cand_q] && partner_valid_i[probe_chan_q];
      probe_pos = probe_side_q ?
          PosW'(bin_offset(cand_bin_q[probe_cand_q]) + partner_i[probe_chan_q]) :
          PosW'(bin_offset(cand_bin_q[probe_cand_q]) - partner_i[probe_chan_q]);
    end else begin
      // second-order positions are read only where they lie in the band
      probe_enable = tone_valid_i[probe_tone_q] && pm_mode_q &&
          (!probe_order_q || (abs_pos(probe_centre) < PosW'(UsableBins)));
      probe_pos = probe_centre;
    end
    probe_pos = PosW'(probe_pos + PosW'(probe_step_q) - PosW'(1));
  end

  // ===========================================================================
  // Candidate insertion
  // ===========================================================================

  logic               local_peak;
  logic [NumCand-1:0] beats;
  logic [  CandW-1:0] insert_at;

  assign local_peak = tag_out.valid && tag_out.judge && centre_allowed_q && (centre_q > left_q)
                    && (centre_q >= pgm_rdata_i) && (centre_q != '0) && (|beats);

  always_comb begin
    insert_at = CandW'(NumCand - 1);
    for (int i = NumCand - 1; i >= 0; i--) begin
      beats[i] = !cand_valid_q[i] || (centre_q > cand_power_q[i]);
      if (beats[i]) begin
        insert_at = CandW'(i);
      end
    end
  end

  // ===========================================================================
  // Choice among qualifying candidates
  // ===========================================================================

  logic [NumCand-1:0]           qualifies;
  logic [NumCand-1:0]           other_carrier;
  logic [NumCand-1:0][PosW-1:0] distance;
  logic                         choose_found;
  logic [  CandW-1:0]           choose_index;

  always_comb begin
    for (int i = 0; i < NumCand; i++) begin
      other_carrier[i] = |(partner_minus_q[i] & ~partner_plus_q[i]);
      qualifies[i] = cand_valid_q[i] && !other_carrier[i]
                   && ({cand_power_q[i], 2'b00} >= {2'b00, cand_power_q[0]});
      distance[i] = abs_pos(PosW'(bin_offset(cand_bin_q[i]) - nominal_i));
    end
    choose_found = 1'b0;
    choose_index = '0;
    for (int i = 0; i < NumCand; i++) begin
      if (qualifies[i] && (!choose_found || (distance[i] < distance[choose_index]))) begin
        choose_found = 1'b1;
        choose_index = CandW'(i);
      end
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic                       stream_issue;
  logic        [FftLog2N-1:0] stream_bin;
  logic                       stream_allowed;
  logic signed [    PosW-1:0] stream_off;
  logic                       probe_issue;
  logic                       probe_last;
  logic                       erase_write;
  logic        [FftLog2N-1:0] erase_bin;

  assign stream_bin = FftLog2N'(stream_q - 1'b1);
  assign stream_off = bin_offset(stream_bin);
  assign stream_allowed = usable(
      stream_off
  ) && (abs_pos(
      PosW'(stream_off - nominal_i)
  ) <= window_i);
  assign stream_issue   = ((state_q == SrchPass1) || (state_q == SrchPass2))
                        && (stream_q <= (FftLog2N + 2)'(StreamLast));
  assign probe_issue    = ((state_q == SrchPartner) || (state_q == SrchPmRead))
                        && !probe_end_q && probe_enable;
  assign probe_last = (probe_step_q == 2'd2);
  assign erase_write = erasing_q;
  assign erase_bin = FftLog2N'(line_pos_q + PosW'(erase_q) - PosW'(EraseHalf));

  // ===========================================================================
  // Template stream, two reads per window: the new bin and the one leaving
  // ===========================================================================

  localparam int unsigned TsumW = PgmW + TemplateW + 1;
  localparam int unsigned TstepW = FftLog2N + 2;

  logic                        template_q;
  logic        [TemplateW-1:0] width_q;
  logic        [          3:0] width_log_q;
  logic        [   TstepW-1:0] tstep_q;
  logic                        tphase_q;
  logic                        tissue;
  logic        [ FftLog2N-1:0] tcentre_bin;
  logic signed [     PosW-1:0] tcentre_off;
  logic                        tallowed;
  logic        [    TsumW-1:0] tsum_q;
  logic        [    TsumW-1:0] tbest_q;
  logic        [    TsumW-1:0] tsecond_q;
  logic        [ FftLog2N-1:0] tbest_bin_q;
  logic                        teval_q;
  logic                        tallowed_q;
  logic        [ FftLog2N-1:0] tbin_q;

  assign tissue      = ((state_q == SrchTpass1) || (state_q == SrchTpass2))
                     && (tstep_q <= TstepW'(FftN - 2) + TstepW'(width_q));
  assign tcentre_bin = FftLog2N'(tstep_q - TstepW'(width_q >> 1));
  assign tcentre_off = bin_offset(tcentre_bin);
  assign tallowed = usable(
      tcentre_off
  ) && (abs_pos(
      PosW'(tcentre_off - nominal_i)
  ) <= window_i) && ((state_q == SrchTpass1) || (abs_pos(
      PosW'(tcentre_off - candidate_q)
  ) >= PosW'(width_q)));

  always_comb begin
    tag_d = '0;
    if (stream_issue) begin
      tag_d.valid   = 1'b1;
      tag_d.bin     = stream_bin;
      tag_d.allowed = stream_allowed;
      tag_d.judge   = (stream_q >= (FftLog2N + 2)'(2));
    end else if (near_issue) begin
      tag_d.valid  = 1'b1;
      tag_d.beside = 1'b1;
      tag_d.side   = frac_step_q[0];
    end else if (tissue) begin
      tag_d.valid   = 1'b1;
      tag_d.fresh   = !tphase_q;
      tag_d.empty   = tphase_q && (tstep_q < TstepW'(width_q));
      tag_d.judge   = tphase_q && (tstep_q >= TstepW'(width_q) - 1'b1);
      tag_d.bin     = tcentre_bin;
      tag_d.allowed = tallowed;
    end else if (probe_issue) begin
      tag_d.valid = 1'b1;
      tag_d.first_of_three = (probe_step_q == 2'd0);
      tag_d.last_of_three = probe_last;
      tag_d.side = probe_side_q;
      tag_d.slot           = (state_q == SrchPartner)
                           ? 5'({probe_cand_q, probe_chan_q})
                           : 5'({probe_tone_q, probe_order_q, probe_side_q} + 1'b1);
    end
  end

  always_comb begin
    pgm_req_o   = stream_issue || tissue || near_issue || probe_issue || erase_write;
    pgm_we_o    = erase_write;
    pgm_wdata_o = '0;
    if (erase_write) begin
      pgm_addr_o = erase_bin;
    end else if (stream_issue) begin
      pgm_addr_o = stream_bin;
    end else if (near_issue) begin
      pgm_addr_o = frac_step_q[0] ? FftLog2N'(candidate_q + 1'b1) : FftLog2N'(candidate_q - 1'b1);
    end else if (tissue) begin
      pgm_addr_o = tphase_q ? FftLog2N'(tstep_q - TstepW'(width_q)) : FftLog2N'(tstep_q);
    end else begin
      pgm_addr_o = FftLog2N'(probe_pos);
    end
  end

  logic reads_idle;
  assign reads_idle = !tag_q[0].valid && !tag_q[1].valid;

  assign frac_start = (state_q == SrchFraction) && (frac_step_q == 2'd2) && reads_idle
                    && !tag_out.valid;

  // probe walk: step -1, 0, +1, then side, then channel or tone, then candidate
  logic [   CandW-1:0] probe_cand_d;
  logic [   ChanW-1:0] probe_chan_d;
  logic                probe_side_d;
  logic [         1:0] probe_step_d;
  logic [ToneIdxW-1:0] probe_tone_d;
  logic                probe_order_d;
  logic                probe_end_d;
  logic                probe_group_end;
  logic                probe_next_side;

  always_comb begin
    probe_cand_d = probe_cand_q;
    probe_chan_d = probe_chan_q;
    probe_side_d = probe_side_q;
    probe_step_d = probe_step_q;
    probe_tone_d = probe_tone_q;
    probe_order_d = probe_order_q;
    probe_end_d = probe_end_q;
    probe_next_side = (!probe_enable || probe_last) && !probe_side_q
                    && (probe_enable || ((state_q == SrchPmRead) && probe_order_q));
    probe_group_end = (!probe_enable || probe_last) && !probe_next_side;
    if (probe_enable && !probe_last) begin
      probe_step_d = probe_step_q + 1'b1;
    end else begin
      probe_step_d = '0;
      probe_side_d = probe_next_side;
    end
    if (probe_group_end) begin
      if (state_q == SrchPartner) begin
        probe_chan_d = probe_chan_q + 1'b1;
        if (probe_chan_q == ChanW'(NumChan - 1)) begin
          probe_cand_d = probe_cand_q + 1'b1;
          probe_end_d  = (probe_cand_q == CandW'(NumCand - 1));
        end
      end else begin
        probe_order_d = !probe_order_q;
        if (probe_order_q || !tone_valid_i[probe_tone_q] || !pm_mode_q) begin
          probe_order_d = 1'b0;
          probe_tone_d  = probe_tone_q + 1'b1;
          probe_end_d   = (probe_tone_q == ToneIdxW'(NumTone - 1));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SrchIdle;
      chan_q          <= '0;
      pm_mode_q       <= 1'b0;
      stream_q        <= '0;
      line_chan_q     <= '0;
      line_q          <= '0;
      tone_a_q        <= '0;
      tone_b_q        <= '0;
      order_a_q       <= '0;
      order_b_q       <= '0;
      eval_q          <= 1'b0;
      line_valid_q    <= 1'b0;
      line_pos_q      <= '0;
      erase_q         <= '0;
      erasing_q       <= 1'b0;
      cand_valid_q    <= '0;
      probe_cand_q    <= '0;
      probe_chan_q    <= '0;
      probe_side_q    <= 1'b0;
      probe_step_q    <= '0;
      probe_tone_q    <= '0;
      probe_order_q   <= 1'b0;
      probe_end_q     <= 1'b0;
      pm_valid_q      <= '0;
      template_q      <= 1'b0;
      width_q         <= '0;
      width_log_q     <= '0;
      tstep_q         <= '0;
      tphase_q        <= 1'b0;
      teval_q         <= 1'b0;
      frac_step_q     <= '0;
      frac_valid_q    <= 1'b0;
      tag_q           <= '0;
      found_q         <= 1'b0;
      recentre_q      <= 1'b0;
      ratio_ok_q      <= 1'b0;
      done_q          <= 1'b0;
      ratio_step_q    <= '0;
      partner_minus_q <= '0;
      partner_plus_q  <= '0;
      candidate_q     <= '0;
      carrier_q       <= '0;
      peak_q          <= '0;
      run_max_q       <= '0;
    end else begin
      tag_q <= {tag_q[ReadLat-2:0], tag_d};
      teval_q <= tag_out.valid && !tag_out.fresh && tag_out.judge
               && ((state_q == SrchTpass1) || (state_q == SrchTpass2));
      done_q <= 1'b0;

      // erase engine, nine zero writes per line
      if (erasing_q) begin
        erase_q <= erase_q + 1'b1;
        if (erase_q == 4'(2 * EraseHalf)) begin
          erasing_q <= 1'b0;
          erase_q   <= '0;
        end
      end

      unique case (state_q)
        SrchIdle: begin
          if (start_i) begin
            state_q         <= SrchClaims;
            chan_q          <= chan_i;
            pm_mode_q       <= (cfg_i[chan_i].modulation == ModPm) && (power_shift_i == '0);
            line_chan_q     <= '0;
            line_q          <= '0;
            eval_q          <= 1'b0;
            cand_valid_q    <= '0;
            found_q         <= 1'b0;
            recentre_q      <= 1'b0;
            ratio_ok_q      <= 1'b0;
            partner_minus_q <= '0;
            partner_plus_q  <= '0;
            template_q      <= template_i;
            frac_valid_q    <= 1'b0;
            width_q         <= width_i;
            width_log_q     <= width_log_i;
          end
        end

        SrchClaims: begin
          if (!erasing_q) begin
            if (!eval_q) begin
              eval_q       <= 1'b1;
              line_valid_q <= claim_line_valid;
              line_pos_q   <= claim_line_pos;
            end else begin
              eval_q    <= 1'b0;
              erasing_q <= line_valid_q;
              if (line_q == 4'(2 * NumTone)) begin
                line_q      <= '0;
                line_chan_q <= line_chan_q + 1'b1;
                if (line_chan_q == ChanW'(NumChan - 1)) begin
                  state_q  <= template_q ? SrchTpass1 : SrchPass1;
                  stream_q <= '0;
                  tstep_q  <= '0;
                  tphase_q <= 1'b0;
                end
              end else begin
                line_q <= line_q + 1'b1;
              end
            end
          end
        end

        SrchPass1, SrchPass2: begin
          if (stream_issue) begin
            stream_q <= stream_q + 1'b1;
          end else if (reads_idle && !tag_out.valid) begin
            if (state_q == SrchPass1) begin
              state_q      <= SrchPartner;
              probe_cand_q <= '0;
              probe_chan_q <= '0;
              probe_side_q <= 1'b0;
              probe_step_q <= '0;
              probe_end_q  <= 1'b0;
            end else begin
              state_q      <= SrchRatio;
              ratio_step_q <= '0;
            end
          end
        end

        SrchPartner, SrchPmRead: begin
          if (!probe_end_q) begin
            probe_cand_q  <= probe_cand_d;
            probe_chan_q  <= probe_chan_d;
            probe_side_q  <= probe_side_d;
            probe_step_q  <= probe_step_d;
            probe_tone_q  <= probe_tone_d;
            probe_order_q <= probe_order_d;
            probe_end_q   <= probe_end_d;
          end else if (reads_idle && !tag_out.valid) begin
            if (state_q == SrchPartner) begin
              state_q <= SrchChoose;
            end else begin
              state_q <= SrchPmWait;
            end
          end
        end

        SrchChoose: begin
          found_q     <= choose_found;
          candidate_q <= bin_offset(cand_bin_q[choose_index]);
          carrier_q   <= bin_offset(cand_bin_q[choose_index]);
          peak_q      <= cand_power_q[choose_index];
          if (!choose_found) begin
            state_q <= SrchDone;
          end else begin
            recentre_q    <= abs_pos(bin_offset(cand_bin_q[choose_index])) > PosW'(GuardBins);
            state_q       <= SrchFraction;
            frac_step_q   <= '0;
            probe_tone_q  <= '0;
            probe_order_q <= 1'b0;
            probe_side_q  <= 1'b0;
            probe_step_q  <= '0;
            probe_end_q   <= !(|(tone_valid_i)) || !pm_mode_q;
          end
        end

        // two neighbour reads, then the ratio
        SrchFraction: begin
          if (frac_step_q != 2'd3) begin
            frac_step_q <= frac_step_q + 1'b1;
          end
          if (frac_step_q == 2'd2) begin
            frac_step_q <= frac_start ? 2'd3 : 2'd2;
          end
          if (frac_done) begin
            state_q      <= SrchPmRead;
            frac_valid_q <= 1'b1;
          end
        end

        SrchPmWait: begin
          if (pm_done_i) begin
            carrier_q <= PosW'(candidate_q - pm_offset_i);
            if (!usable(PosW'(candidate_q - pm_offset_i))) begin
              recentre_q <= 1'b1;
            end
            if (recentre_q || !usable(PosW'(candidate_q - pm_offset_i))) begin
              state_q <= SrchDone;
            end else begin
              state_q   <= SrchPattern;
              line_q    <= '0;
              tone_a_q  <= '0;
              tone_b_q  <= '0;
              order_a_q <= '0;
              order_b_q <= '0;
              eval_q    <= 1'b0;
            end
          end
        end

        SrchPattern: begin
          if (!erasing_q) begin
            if (!eval_q) begin
              eval_q       <= 1'b1;
              line_valid_q <= pattern_line_valid;
              line_pos_q   <= pattern_line_pos;
            end else begin
              eval_q    <= 1'b0;
              erasing_q <= line_valid_q;
              if (line_q < 4'd6) begin
                line_q <= line_q + 1'b1;
              end else if (order_b_q != 2'd3) begin
                order_b_q <= order_b_q + 1'b1;
              end else begin
                order_b_q <= '0;
                if (order_a_q != 3'd5) begin
                  order_a_q <= order_a_q + 1'b1;
                end else begin
                  order_a_q <= '0;
                  if (tone_b_q != ToneIdxW'(NumTone - 1)) begin
                    tone_b_q <= tone_b_q + 1'b1;
                  end else begin
                    tone_b_q <= '0;
                    if (tone_a_q != ToneIdxW'(NumTone - 1)) begin
                      tone_a_q <= tone_a_q + 1'b1;
                    end else begin
                      state_q  <= SrchPass2;
                      stream_q <= '0;
                    end
                  end
                end
              end
            end
          end
        end

        SrchTpass1, SrchTpass2: begin
          if (tissue) begin
            tphase_q <= !tphase_q;
            if (tphase_q) begin
              tstep_q <= tstep_q + 1'b1;
            end
          end else if (reads_idle && !tag_out.valid && !teval_q) begin
            if (state_q == SrchTpass1) begin
              state_q <= SrchTchoose;
            end else begin
              state_q      <= SrchRatio;
              ratio_step_q <= '0;
            end
          end
        end

        SrchTchoose: begin
          found_q     <= (tbest_q != '0);
          candidate_q <= bin_offset(tbest_bin_q);
          carrier_q   <= bin_offset(tbest_bin_q);
          peak_q      <= PgmW'(tbest_q >> width_log_q);
          recentre_q  <= abs_pos(bin_offset(tbest_bin_q)) > PosW'(GuardBins);
          tstep_q     <= '0;
          tphase_q    <= 1'b0;
          if ((tbest_q == '0) || (abs_pos(bin_offset(tbest_bin_q)) > PosW'(GuardBins))) begin
            state_q <= SrchDone;
          end else begin
            state_q <= SrchTpass2;
          end
        end

        SrchRatio: begin
          ratio_step_q <= ratio_step_q + 1'b1;
          if (ratio_step_q == 3'd3) begin
            ratio_ok_q <= ratio_lhs_q > ratio_rhs_q;
            state_q    <= SrchDone;
          end
        end

        default: begin
          done_q  <= 1'b1;
          state_q <= SrchIdle;
        end
      endcase

      // returning words
      if (tag_out.valid && (state_q == SrchPass1)) begin
        if (local_peak) begin
          for (int i = NumCand - 1; i > 0; i--) begin
            if (CandW'(i) > insert_at) begin
              cand_valid_q[i] <= cand_valid_q[i-1];
            end
          end
          cand_valid_q[insert_at] <= 1'b1;
        end
      end
      if (tag_out.valid && tag_out.first_of_three) begin
        run_max_q <= pgm_rdata_i;
      end else if (tag_out.valid && (pgm_rdata_i > run_max_q)) begin
        run_max_q <= pgm_rdata_i;
      end
      if (tag_out.valid && tag_out.last_of_three && (state_q == SrchPartner)) begin
        if ({(pgm_rdata_i > run_max_q) ? pgm_rdata_i : run_max_q, 2'b00}
            >= {2'b00, cand_power_q[tag_out.slot[3:2]]}) begin
          if (tag_out.side) begin
            partner_plus_q[tag_out.slot[3:2]][tag_out.slot[1:0]] <= 1'b1;
          end else begin
            partner_minus_q[tag_out.slot[3:2]][tag_out.slot[1:0]] <= 1'b1;
          end
        end
      end
      if (state_q == SrchChoose) begin
        pm_valid_q <= '0;
      end else if (tag_out.valid && tag_out.last_of_three && (state_q == SrchPmRead)) begin
        pm_valid_q[tag_out.slot] <= 1'b1;
      end
      if ((state_q == SrchPmRead) && probe_issue && !probe_order_q && !usable(probe_pos)) begin
        recentre_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Datapath registers
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (tag_out.valid) begin
      left_q           <= centre_q;
      centre_q         <= pgm_rdata_i;
      centre_allowed_q <= tag_out.allowed;
      centre_bin_q     <= tag_out.bin;
    end
    if ((state_q == SrchPass1) && local_peak) begin
      for (int i = NumCand - 1; i > 0; i--) begin
        if (CandW'(i) > insert_at) begin
          cand_power_q[i] <= cand_power_q[i-1];
          cand_bin_q[i]   <= cand_bin_q[i-1];
        end
      end
      cand_power_q[insert_at] <= centre_q;
      cand_bin_q[insert_at]   <= centre_bin_q;
    end
    if (state_q == SrchPass2) begin
      if (stream_q == '0) begin
        second_q <= '0;
      end else if (tag_out.valid && tag_out.judge && centre_allowed_q
                   && (centre_q > second_q)) begin
        second_q <= centre_q;
      end
    end
    if (state_q == SrchChoose) begin
      pm_power_q <= '0;
    end
    if (tag_out.valid && tag_out.beside) begin
      if (tag_out.side) begin
        near_hi_q <= pgm_rdata_i;
      end else begin
        near_lo_q <= pgm_rdata_i;
      end
    end
    if (state_q == SrchDone) begin
      carrier_fine_q <= ((PosW + 4)'(carrier_q) <<< 4) + (frac_valid_q ? (PosW + 4)'(fraction) : '0);
    end

    // template sums
    if ((state_q == SrchClaims) || (state_q == SrchTchoose)) begin
      tsum_q <= '0;
    end else if (tag_out.valid && ((state_q == SrchTpass1) || (state_q == SrchTpass2))) begin
      if (tag_out.fresh) begin
        tsum_q <= tsum_q + TsumW'(pgm_rdata_i);
      end else if (!tag_out.empty) begin
        tsum_q <= tsum_q - TsumW'(pgm_rdata_i);
      end
      if (!tag_out.fresh) begin
        tallowed_q <= tag_out.allowed;
        tbin_q     <= tag_out.bin;
      end
    end
    if (state_q == SrchClaims) begin
      tbest_q     <= '0;
      tbest_bin_q <= '0;
    end else if (teval_q && (state_q == SrchTpass1) && tallowed_q && (tsum_q > tbest_q)) begin
      tbest_q     <= tsum_q;
      tbest_bin_q <= tbin_q;
    end
    if (state_q == SrchTchoose) begin
      tsecond_q <= '0;
    end else if (teval_q && (state_q == SrchTpass2) && tallowed_q && (tsum_q > tsecond_q)) begin
      tsecond_q <= tsum_q;
    end
    if ((state_q == SrchTpass2) && !tissue) begin
      second_q <= PgmW'(tsecond_q >> width_log_q);
    end
    if (tag_out.valid && tag_out.last_of_three && (state_q == SrchPmRead)) begin
      pm_power_q[tag_out.slot] <= (pgm_rdata_i > run_max_q) ? pgm_rdata_i : run_max_q;
    end

    // ratio: 256 P_peak against thr (two halves) times P_second
    unique case (ratio_step_q)
      3'd0: begin
        ratio_low_q  <= second_q[15:0] * cfg_i[chan_q].acq.ratio_thr;
        ratio_high_q <= second_q[31:16] * cfg_i[chan_q].acq.ratio_thr;
      end
      3'd1: begin
        ratio_rhs_q <= {16'd0, ratio_low_q} + {ratio_high_q, 16'd0};
        ratio_lhs_q <= {8'd0, peak_q, 8'd0};
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign pm_start_o     = (state_q == SrchPmRead) && probe_end_q && reads_idle && !tag_out.valid;
  assign pm_power_o     = {pm_power_q, peak_q};
  assign pm_valid_o     = {pm_valid_q, 1'b1};
  assign done_o         = done_q;
  assign found_o        = found_q;
  assign recentre_o     = recentre_q;
  assign ratio_ok_o     = ratio_ok_q;
  assign candidate_o    = candidate_q;
  assign carrier_o      = carrier_q;
  assign carrier_fine_o = carrier_fine_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(StartWhenIdle_A, start_i, state_q == SrchIdle)
  `TG_ASSERT_IMPL(OneAccess_A, erase_write, !stream_issue && !probe_issue)
  `TG_ASSERT_KNOWN(StateKnown_A, state_q)

endmodule

// -----------------------------------------------------------------------------
// tg_acq_search.sv : periodogram peak passes and exclusion windows
// -----------------------------------------------------------------------------

module tg_acq_search
  import tg_pkg::*;
  import tg_acq_pkg::*;
#(
    parameter int unsigned PosW      = AcqPosW,
    parameter int unsigned TemplateW = AcqTemplateW,
    parameter int unsigned NumPos    = AcqNumPos
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    start_i,
    input logic      [  ChanW-1:0] chan_i,
    input logic      [        1:0] power_shift_i,
    input chan_cfg_t [NumChan-1:0] cfg_i,

    input acq_setup_t                           setup_i,
    input logic       [NumTone-1:0][ 3:0][14:0] bessel_i,
    input logic       [NumTone-1:0][15:0]       index_i,

    // pattern test
    output logic                                    pm_start_o,
    output logic        [         NumPos-1:0][31:0] pm_power_o,
    output logic        [         NumPos-1:0]       pm_valid_o,
    output logic        [               31:0]       pm_floor_o,
    output logic                                    pm_pair_valid_o,
    output logic        [$clog2(NumTone)-1:0]       pm_pair_low_o,
    output logic        [$clog2(NumTone)-1:0]       pm_pair_high_o,
    input  logic                                    pm_done_i,
    input  logic signed [           PosW-1:0]       pm_offset_i,
    input  logic                                    pm_short_i,

    // periodogram port
    output logic                pgm_req_o,
    output logic                pgm_we_o,
    output logic [FftLog2N-1:0] pgm_addr_o,
    output logic [        31:0] pgm_wdata_o,
    input  logic [        31:0] pgm_rdata_i,

    output logic                   done_o,
    output logic                   found_o,
    output logic                   recentre_o,
    output logic signed [PosW-1:0] recentre_pos_o,
    output logic                   ratio_ok_o,
    output logic signed [PosW-1:0] carrier_o,
    output logic signed [PosW+3:0] carrier_fine_o
);

  `include "tg_assert.svh"


  localparam int unsigned NumCand = 4;
  localparam int unsigned CandW = $clog2(NumCand);
  localparam int unsigned UsableBins = 1792;
  localparam int unsigned GuardBins = 1536;
  localparam int unsigned StreamLast = FftN + 1;
  localparam int unsigned PgmW = 32;
  localparam int unsigned ReadLat = RamReadLat;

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

  srch_state_e                          state_q;
  logic        [   ChanW-1:0]           chan_q;
  logic                                 pm_mode_q;

  logic        [FftLog2N+1:0]           stream_q;
  logic                                 outside_q;
  logic signed [    PosW-1:0]           pm_carrier;
  logic        [    PosW-1:0]           carrier_limit;

  logic        [  NumPos-1:1]           pm_valid;
  logic        [  NumPos-1:1][PgmW-1:0] pm_power;
  logic        [    PgmW-1:0]           pm_floor;

  logic                                 found_q;
  logic                                 recentre_q;
  logic                                 ratio_ok_q;
  logic signed [    PosW-1:0]           candidate_q;
  logic signed [    PosW-1:0]           carrier_q;
  logic        [    PgmW-1:0]           peak_q;
  logic                                 done_q;

  // sub-bin fraction of the candidate, 1/16 bin
  logic        [         1:0]           frac_step_q;
  logic                                 frac_valid_q;
  logic                                 frac_start;
  logic                                 frac_done;
  logic        [    PgmW-1:0]           near_lo;
  logic        [    PgmW-1:0]           near_hi;
  logic signed [         4:0]           fraction;
  logic        [    PgmW-1:0]           near_max;
  logic                                 near_issue;

  tg_acq_fraction #(
      .PgmW(PgmW)
  ) u_fraction (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (frac_start),
      .peak_i    (peak_q),
      .lower_i   (near_lo),
      .upper_i   (near_hi),
      .done_o    (frac_done),
      .fraction_o(fraction),
      .near_o    (near_max)
  );

  assign near_issue = (state_q == SrchFraction) && (frac_step_q < 2'd2);

  read_tag_t [ReadLat-1:0] tag_q;
  read_tag_t               tag_d;
  read_tag_t               tag_out;

  assign tag_out = tag_q[ReadLat-1];

  // ===========================================================================
  // Line walks and erasure
  // ===========================================================================

  logic                erase_done;
  logic                erase_write;
  logic [FftLog2N-1:0] erase_bin;

  tg_acq_erase #(
      .PosW(PosW)
  ) u_erase (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .chan_i            (chan_q),
      .pm_mode_i         (pm_mode_q),
      .claims_i          (state_q == SrchClaims),
      .pattern_i         (state_q == SrchPattern),
      .done_o            (erase_done),
      .candidate_i       (candidate_q),
      .carrier_i         (carrier_q),
      .claim_valid_i     (setup_i.claim_valid),
      .claim_i           (setup_i.claim),
      .claim_tone_valid_i(setup_i.claim_tone_valid),
      .claim_tone_i      (setup_i.claim_tone),
      .partner_valid_i   (setup_i.partner_valid),
      .partner_i         (setup_i.partner),
      .tone_valid_i      (setup_i.tone_valid),
      .tone_i            (setup_i.tone),
      .bessel_i          (bessel_i),
      .we_o              (erase_write),
      .addr_o            (erase_bin)
  );

  // ===========================================================================
  // Pattern positions kept for the tone set
  // ===========================================================================

  logic                               keep_done;
  logic signed [NumPos-1:0][PosW-1:0] keep_offset;
  logic        [NumPos-1:0]           keep;
  logic                               keep_enough;

  tg_acq_keep #(
      .PosW  (PosW),
      .NumPos(NumPos)
  ) u_keep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     ((state_q == SrchIdle) && start_i),
      .tone_valid_i(setup_i.tone_valid),
      .tone_i      (setup_i.tone),
      .index_i     (index_i),
      .done_o      (keep_done),
      .pair_valid_o(pm_pair_valid_o),
      .pair_low_o  (pm_pair_low_o),
      .pair_high_o (pm_pair_high_o),
      .offset_o    (keep_offset),
      .keep_o      (keep),
      .enough_o    (keep_enough)
  );

  // ===========================================================================
  // Probe positions for partner and pattern reads
  // ===========================================================================

  logic                stream_issue;
  logic                reads_idle;
  logic                choose_found;
  logic                local_max;
  logic [    PgmW-1:0] centre;
  logic [FftLog2N-1:0] centre_bin;
  logic [    PgmW-1:0] line_max;

  logic                probe_issue;
  logic [FftLog2N-1:0] probe_pos;
  logic                probe_first;
  logic                probe_last;
  logic                probe_side;
  logic [         4:0] probe_slot;
  logic                probe_end;
  logic                probe_outside;
  logic [   CandW-1:0] probe_cand;
  logic                probe_cand_valid;
  logic [FftLog2N-1:0] probe_cand_bin;

  tg_acq_probe #(
      .PosW   (PosW),
      .NumCand(NumCand),
      .NumPos (NumPos)
  ) u_probe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .partner_start_i((state_q == SrchPass1) && !stream_issue && reads_idle && !tag_out.valid),
      .pattern_start_i((state_q == SrchChoose) && choose_found),
      .partner_i      (state_q == SrchPartner),
      .pattern_i      (state_q == SrchPmRead),
      .pm_mode_i      (pm_mode_q),
      .candidate_i    (candidate_q),
      .partner_valid_i(setup_i.partner_valid),
      .partner_pos_i  (setup_i.partner),
      .offset_i       (keep_offset),
      .keep_i         (keep),
      .cand_o         (probe_cand),
      .cand_valid_i   (probe_cand_valid),
      .cand_bin_i     (probe_cand_bin),
      .issue_o        (probe_issue),
      .pos_o          (probe_pos),
      .first_o        (probe_first),
      .last_o         (probe_last),
      .side_o         (probe_side),
      .slot_o         (probe_slot),
      .end_o          (probe_end),
      .outside_o      (probe_outside)
  );

  // ===========================================================================
  // Candidates and the partner rule
  // ===========================================================================

  logic [FftLog2N-1:0] choose_bin;
  logic [    PgmW-1:0] choose_power;

  tg_acq_cands #(
      .PgmW   (PgmW),
      .NumCand(NumCand)
  ) u_cands (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i((state_q == SrchIdle) && start_i),
      .peak_i((state_q == SrchPass1) && local_max),
      .power_i(centre),
      .bin_i(centre_bin),
      .mark_i((state_q == SrchPartner) && tag_out.valid && tag_out.last_of_three),
      .mark_cand_i(tag_out.slot[3:2]),
      .mark_chan_i(tag_out.slot[1:0]),
      .mark_plus_i(tag_out.side),
      .mark_power_i(line_max),
      .probe_cand_i(probe_cand),
      .probe_valid_o(probe_cand_valid),
      .probe_bin_o(probe_cand_bin),
      .found_o(choose_found),
      .bin_o(choose_bin),
      .power_o(choose_power)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic        [FftLog2N-1:0] stream_bin;
  logic                       stream_allowed;
  logic signed [    PosW-1:0] stream_off;

  assign stream_bin = FftLog2N'(stream_q - 1'b1);
  assign stream_off = bin_offset(stream_bin);
  assign stream_allowed = usable(
      stream_off
  ) && (abs_pos(
      PosW'(stream_off - setup_i.nominal)
  ) <= setup_i.window);
  assign stream_issue   = ((state_q == SrchPass1) || (state_q == SrchPass2))
                        && (stream_q <= (FftLog2N + 2)'(StreamLast));

  // ===========================================================================
  // Template search
  // ===========================================================================

  logic                       template_q;
  logic                       tissue;
  logic        [FftLog2N-1:0] taddr;
  logic                       tfresh;
  logic                       tempty;
  logic                       tjudge;
  logic        [FftLog2N-1:0] tbin;
  logic                       tallowed;
  logic                       teval;
  logic                       tfound;
  logic        [FftLog2N-1:0] tbest_bin;
  logic        [    PgmW-1:0] tbest;
  logic        [    PgmW-1:0] tsecond;
  logic signed [        12:0] tfraction;

  tg_acq_template #(
      .PosW     (PosW),
      .PgmW     (PgmW),
      .TemplateW(TemplateW)
  ) u_template (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       ((state_q == SrchIdle) && start_i),
      .width_i       (setup_i.width),
      .width_log_i   (setup_i.width_log),
      .clear_i       (state_q == SrchClaims),
      .second_start_i(state_q == SrchTchoose),
      .pass1_i       (state_q == SrchTpass1),
      .pass2_i       (state_q == SrchTpass2),
      .nominal_i     (setup_i.nominal),
      .window_i      (setup_i.window),
      .candidate_i   (candidate_q),
      .issue_o       (tissue),
      .addr_o        (taddr),
      .fresh_o       (tfresh),
      .empty_o       (tempty),
      .judge_o       (tjudge),
      .bin_o         (tbin),
      .allowed_o     (tallowed),
      .ret_valid_i   (tag_out.valid),
      .ret_fresh_i   (tag_out.fresh),
      .ret_empty_i   (tag_out.empty),
      .ret_judge_i   (tag_out.judge),
      .ret_allowed_i (tag_out.allowed),
      .ret_bin_i     (tag_out.bin),
      .rdata_i       (pgm_rdata_i),
      .eval_o        (teval),
      .found_o       (tfound),
      .best_bin_o    (tbest_bin),
      .best_o        (tbest),
      .second_o      (tsecond),
      .fraction_o    (tfraction)
  );

  // ===========================================================================
  // Returning words and ratio test
  // ===========================================================================

  logic ratio_last;
  logic ratio_above;

  tg_acq_returns #(
      .PgmW  (PgmW),
      .NumPos(NumPos)
  ) u_returns (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .valid_i                (tag_out.valid),
      .bin_i                  (tag_out.bin),
      .allowed_i              (tag_out.allowed),
      .judge_i                (tag_out.judge),
      .first_of_three_i       (tag_out.first_of_three),
      .last_of_three_i        (tag_out.last_of_three),
      .beside_i               (tag_out.beside),
      .side_i                 (tag_out.side),
      .slot_i                 (tag_out.slot),
      .rdata_i                (pgm_rdata_i),
      .choose_i               (state_q == SrchChoose),
      .pm_read_i              (state_q == SrchPmRead),
      .pass1_i                (state_q == SrchPass1),
      .pass1_first_i          ((state_q == SrchPass1) && (stream_q == '0)),
      .pass2_i                (state_q == SrchPass2),
      .pass2_first_i          (stream_q == '0),
      .template_second_i      ((state_q == SrchTpass2) && !tissue),
      .template_second_power_i(tsecond),
      .ratio_i                (state_q == SrchRatio),
      .peak_i                 (peak_q),
      .peak_near_i            (frac_valid_q),
      .near_max_i             (near_max),
      .ratio_thr_i            (cfg_i[chan_q].acq.ratio_thr),
      .ratio_last_o           (ratio_last),
      .ratio_above_o          (ratio_above),
      .local_max_o            (local_max),
      .centre_o               (centre),
      .centre_bin_o           (centre_bin),
      .line_max_o             (line_max),
      .near_lo_o              (near_lo),
      .near_hi_o              (near_hi),
      .pm_power_o             (pm_power),
      .pm_valid_o             (pm_valid),
      .floor_o                (pm_floor)
  );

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
      tag_d.fresh   = tfresh;
      tag_d.empty   = tempty;
      tag_d.judge   = tjudge;
      tag_d.bin     = tbin;
      tag_d.allowed = tallowed;
    end else if (probe_issue) begin
      tag_d.valid = 1'b1;
      tag_d.first_of_three = probe_first;
      tag_d.last_of_three = probe_last;
      tag_d.side = probe_side;
      tag_d.slot = probe_slot;
    end
  end

  always_comb begin
    pgm_req_o = stream_issue || tissue || near_issue || probe_issue || erase_write;
    pgm_we_o = erase_write;
    pgm_wdata_o = '0;
    if (erase_write) begin
      pgm_addr_o = erase_bin;
    end else if (stream_issue) begin
      pgm_addr_o = stream_bin;
    end else if (near_issue) begin
      pgm_addr_o = frac_step_q[0] ? FftLog2N'(candidate_q + 1'b1) : FftLog2N'(candidate_q - 1'b1);
    end else if (tissue) begin
      pgm_addr_o = taddr;
    end else begin
      pgm_addr_o = probe_pos;
    end
  end

  assign reads_idle = !tag_q[0].valid && !tag_q[1].valid;

  assign frac_start = (state_q == SrchFraction) && (frac_step_q == 2'd2) && reads_idle
                    && !tag_out.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SrchIdle;
      chan_q       <= '0;
      pm_mode_q    <= 1'b0;
      stream_q     <= '0;
      outside_q    <= 1'b0;
      template_q   <= 1'b0;
      frac_step_q  <= '0;
      frac_valid_q <= 1'b0;
      tag_q        <= '0;
      found_q      <= 1'b0;
      recentre_q   <= 1'b0;
      ratio_ok_q   <= 1'b0;
      done_q       <= 1'b0;
      candidate_q  <= '0;
      carrier_q    <= '0;
      peak_q       <= '0;
    end else begin
      tag_q  <= {tag_q[ReadLat-2:0], tag_d};
      done_q <= 1'b0;

      unique case (state_q)
        SrchIdle: begin
          if (start_i) begin
            state_q      <= SrchClaims;
            chan_q       <= chan_i;
            pm_mode_q    <= (cfg_i[chan_i].modulation == ModPm) && (power_shift_i == '0);
            found_q      <= 1'b0;
            recentre_q   <= 1'b0;
            ratio_ok_q   <= 1'b0;
            template_q   <= setup_i.template_mode;
            frac_valid_q <= 1'b0;
          end
        end

        SrchClaims: begin
          if (erase_done) begin
            state_q  <= template_q ? SrchTpass1 : SrchPass1;
            stream_q <= '0;
          end
        end

        SrchPass1, SrchPass2: begin
          if (stream_issue) begin
            stream_q <= stream_q + 1'b1;
          end else if (reads_idle && !tag_out.valid) begin
            state_q <= (state_q == SrchPass1) ? SrchPartner : SrchRatio;
          end
        end

        SrchPartner, SrchPmRead: begin
          if (probe_end && reads_idle && !tag_out.valid) begin
            if (state_q == SrchPartner) begin
              state_q <= SrchChoose;
            end else begin
              state_q <= SrchPmWait;
            end
          end
        end

        SrchChoose: begin
          found_q     <= choose_found;
          candidate_q <= bin_offset(choose_bin);
          carrier_q   <= bin_offset(choose_bin);
          peak_q      <= choose_power;
          outside_q   <= 1'b0;
          if (!choose_found) begin
            state_q <= SrchDone;
          end else begin
            state_q     <= SrchFraction;
            frac_step_q <= '0;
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

        // Recentre on the carrier the pattern test places, or on the
        // candidate when the band edge leaves too few positions for a fit
        // that centring would give.
        SrchPmWait: begin
          if (pm_done_i) begin
            carrier_q <= pm_carrier;
            if ((abs_pos(pm_carrier) > carrier_limit) || (pm_short_i && keep_enough)) begin
              recentre_q <= 1'b1;
              state_q    <= SrchDone;
            end else begin
              state_q <= SrchPattern;
            end
          end
        end

        SrchPattern: begin
          if (erase_done) begin
            state_q  <= SrchPass2;
            stream_q <= '0;
          end
        end

        SrchTpass1, SrchTpass2: begin
          if (!tissue && reads_idle && !tag_out.valid && !teval) begin
            state_q <= (state_q == SrchTpass1) ? SrchTchoose : SrchRatio;
          end
        end

        SrchTchoose: begin
          found_q     <= tfound;
          candidate_q <= bin_offset(tbest_bin);
          carrier_q   <= bin_offset(tbest_bin);
          peak_q      <= tbest;
          recentre_q  <= abs_pos(bin_offset(tbest_bin)) > PosW'(GuardBins);
          if (!tfound || (abs_pos(bin_offset(tbest_bin)) > PosW'(GuardBins))) begin
            state_q <= SrchDone;
          end else begin
            state_q <= SrchTpass2;
          end
        end

        SrchRatio: begin
          if (ratio_last) begin
            ratio_ok_q <= ratio_above;
            state_q    <= SrchDone;
          end
        end

        default: begin
          done_q  <= 1'b1;
          state_q <= SrchIdle;
        end
      endcase

      if ((state_q == SrchPmRead) && probe_outside) begin
        outside_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Carrier of the look, its limit and its fine position
  // ===========================================================================

  logic signed [PosW+3:0] carrier_fine;

  tg_acq_carrier #(
      .PosW(PosW)
  ) u_carrier (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tone_valid_i    (setup_i.tone_valid),
      .tone_i          (setup_i.tone),
      .outside_i       (outside_q),
      .candidate_i     (candidate_q),
      .pm_offset_i     (pm_offset_i),
      .carrier_o       (pm_carrier),
      .limit_o         (carrier_limit),
      .fine_i          (state_q == SrchDone),
      .carrier_i       (carrier_q),
      .fraction_valid_i(frac_valid_q),
      .fraction_i      (fraction),
      .template_i      (template_q),
      .tfraction_i     (tfraction),
      .fine_o          (carrier_fine)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign pm_start_o     = (state_q == SrchPmRead) && probe_end && reads_idle && !tag_out.valid;
  assign pm_power_o     = {pm_power, peak_q};
  assign pm_valid_o     = {pm_valid, keep[0]};
  assign pm_floor_o     = pm_floor;
  assign done_o         = done_q;
  assign found_o        = found_q;
  assign recentre_o     = recentre_q;
  assign recentre_pos_o = carrier_q;
  assign ratio_ok_o     = ratio_ok_q;
  assign carrier_o      = carrier_q;
  assign carrier_fine_o = carrier_fine;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(StartWhenIdle_A, start_i, state_q == SrchIdle)
  `TG_ASSERT_IMPL(OneAccess_A, erase_write, !stream_issue && !probe_issue)
  `TG_ASSERT_IMPL(KeepReady_A, state_q == SrchPmRead, keep_done)
  `TG_ASSERT_KNOWN(StateKnown_A, state_q)

endmodule

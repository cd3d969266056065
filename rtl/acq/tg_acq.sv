// -----------------------------------------------------------------------------
// tg_acq.sv : FFT acquisition unit
// -----------------------------------------------------------------------------

module tg_acq
  import tg_pkg::*;
  import tg_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input acq_sample_t               acq_i,
    input chan_cfg_t   [NumChan-1:0] cfg_i,
    input acq_req_t    [NumChan-1:0] req_i,
    input claim_t      [NumChan-1:0] claim_i,
    input logic        [  TimeW-1:0] time_i,

    output logic        [NumChan-1:0]       grant_o,
    output logic        [NumChan-1:0][15:0] looks_o,
    output acq_result_t                     result_o,
    output event_t                          event_o
);

  `include "tg_assert.svh"

  localparam int unsigned PosW = AcqPosW;
  localparam int unsigned BinShift = 22;
  localparam int unsigned FrameW = 4;
  localparam int unsigned FitTimeW = 49;
  localparam int unsigned PmPos = AcqNumPos;
  localparam int unsigned ToneIdxW = $clog2(NumTone);

  // copies of the channel register
  localparam int unsigned CopyCapture = 0;
  localparam int unsigned CopyRate = 1;
  localparam int unsigned CopyLimit = 2;
  localparam int unsigned CopySpacing = 3;
  localparam int unsigned CopyFit = 4;
  localparam int unsigned CopyTone = 5;
  localparam int unsigned NumCopy = CopyTone + NumTone;

  typedef enum logic [2:0] {
    LookIdle,
    LookCapture,
    LookTransform,
    LookSetup,
    LookSearch,
    LookFit,
    LookResult,
    LookDrain
  } look_state_e;

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic [NumChan-1:0] pending;
  logic [NumChan-1:0] reacq;
  logic [NumChan-1:0] grant;
  logic [NumChan-1:0] waiting;
  logic               grant_start;
  logic               look_done;

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      pending[c] = req_i[c].pending && cfg_i[c].enable && (req_i[c].gen == cfg_i[c].gen);
      reacq[c]   = req_i[c].reacq;
    end
  end

  tg_acq_queue u_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pending_i(pending),
      .reacq_i  (reacq),
      .done_i   (look_done),
      .grant_o  (grant),
      .start_o  (grant_start),
      .waiting_o(waiting)
  );

  // ===========================================================================
  // Look control
  // ===========================================================================

  look_state_e                           state_q;
  logic        [   ChanW-1:0]            chan_q;
  logic        [ NumCopy-1:0][ChanW-1:0] chan_copy_q;
  logic        [  FrameW-1:0]            frames_q;
  logic        [  FrameW-1:0]            frame_q;
  logic        [FftLog2N-1:0]            sample_q;
  logic                                  started_q;
  logic                                  abandon_q;
  logic signed [NcoFreqW-1:0]            centre_q;
  logic        [         1:0]            power_shift_q;
  logic        [FitTimeW-1:0]            start_time_q;
  logic        [   TimeW-1:0]            end_time_q;
  logic                                  fft_bank_q;
  logic                                  search_start_q;
  logic                                  fit_push_q;
  logic signed [NcoFreqW-1:0]            look_freq_q;
  logic                                  look_flag_q;
  logic                                  result_valid_q;
  acq_kind_e                             result_kind_q;
  logic signed [   FreqW-1:0]            result_freq_q;
  logic signed [   RateW-1:0]            result_rate_q;
  logic        [ NumChan-1:0]            window_clear;
  logic        [ NumChan-1:0]            disabled_q;
  logic                                  clear_look_q;
  logic        [ NumChan-1:0][     15:0] looks_q;
  logic        [    GenW-1:0]            gen_q;
  logic        [ NumChan-1:0][ GenW-1:0] gen_seen_q;

  logic                                  sample_hit;
  logic                                  frame_end;
  logic                                  fft_start;
  logic                                  fft_busy;
  logic                                  fft_done;
  logic                                  search_done;
  logic                                  search_found;
  logic                                  search_recentre;
  logic signed [    PosW-1:0]            search_recentre_pos;
  logic                                  search_ratio_ok;
  logic signed [    PosW-1:0]            search_carrier;
  logic signed [    PosW+3:0]            search_carrier_fine;
  logic                                  setup_last;
  logic                                  fit_done;
  logic                                  fit_detect;
  logic signed [   FreqW-1:0]            fit_freq;
  logic signed [   RateW-1:0]            fit_rate;
  logic                                  lost;

  assign sample_hit = (state_q == LookCapture) && acq_i.valid && (acq_i.chan == chan_q)
                    && !abandon_q;
  assign frame_end = sample_hit && (sample_q == '1);
  assign fft_start = frame_end;
  assign lost = (state_q != LookIdle) && (!pending[chan_q] || (cfg_i[chan_q].gen != gen_q));
  assign look_done  = result_valid_q || ((state_q == LookResult) && abandon_q)
                    || ((state_q == LookDrain) && !fft_busy);

  // 1/16 bin positions to NCO words
  function automatic logic signed [NcoFreqW-1:0] fine_to_nco(logic signed [PosW+3:0] span,
                                                             logic [1:0] shift);
    return (NcoFreqW'(span) <<< (BinShift - 4)) >>> shift;
  endfunction

  function automatic logic signed [NcoFreqW-1:0] bins_to_nco(logic signed [PosW-1:0] span,
                                                             logic [1:0] shift);
    return (NcoFreqW'(span) <<< BinShift) >>> shift;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= LookIdle;
      frames_q       <= '0;
      frame_q        <= '0;
      sample_q       <= '0;
      started_q      <= 1'b0;
      abandon_q      <= 1'b0;
      power_shift_q  <= '0;
      fft_bank_q     <= 1'b0;
      search_start_q <= 1'b0;
      fit_push_q     <= 1'b0;
      result_valid_q <= 1'b0;
      result_kind_q  <= AcqNone;
      disabled_q     <= '0;
      clear_look_q   <= 1'b0;
      centre_q       <= '0;
      end_time_q     <= '0;
      look_flag_q    <= '0;
      look_freq_q    <= '0;
      result_freq_q  <= '0;
      result_rate_q  <= '0;
      start_time_q   <= '0;
    end else begin
      search_start_q <= 1'b0;
      fit_push_q     <= 1'b0;
      result_valid_q <= 1'b0;
      clear_look_q   <= 1'b0;
      for (int c = 0; c < NumChan; c++) begin
        disabled_q[c] <= !cfg_i[c].enable;
      end

      if (lost) begin
        abandon_q <= 1'b1;
      end

      unique case (state_q)
        LookIdle: begin
          abandon_q <= 1'b0;
          if (grant_start) begin
            state_q   <= LookCapture;
            started_q <= 1'b0;
            frame_q   <= '0;
            sample_q  <= '0;
          end
        end

        LookCapture: begin
          if (abandon_q) begin
            state_q <= LookDrain;
          end else if (sample_hit) begin
            sample_q <= sample_q + 1'b1;
            if (!started_q) begin
              started_q    <= 1'b1;
              frames_q     <= FrameW'(1) << cfg_i[chan_copy_q[CopyCapture]].acq.k_log2;
              centre_q     <= req_i[chan_copy_q[CopyCapture]].centre;
              start_time_q <= time_i[FitTimeW-1:0];
              unique case (req_i[chan_copy_q[CopyCapture]].power_law)
                PowerX2: power_shift_q <= 2'd1;
                PowerX4: power_shift_q <= 2'd2;
                default: power_shift_q <= 2'd0;
              endcase
            end
            if (frame_end) begin
              fft_bank_q <= frame_q[0];
              frame_q    <= frame_q + 1'b1;
              if (frame_q + 1'b1 == frames_q) begin
                end_time_q <= time_i;
                state_q    <= LookTransform;
              end
            end
          end
        end

        LookTransform: begin
          if (abandon_q) begin
            state_q <= LookDrain;
          end else if (fft_done) begin
            state_q <= LookSetup;
          end
        end

        LookSetup: begin
          if (setup_last) begin
            search_start_q <= 1'b1;
            state_q        <= LookSearch;
          end
        end

        LookSearch: begin
          if (search_done) begin
            if (search_found && search_recentre) begin
              result_valid_q <= !abandon_q;
              result_kind_q <= AcqRecentre;
              result_freq_q <= FreqW'(centre_q + bins_to_nco(
                  search_recentre_pos, power_shift_q
              )) <<< FreqFracW;
              result_rate_q <= '0;
              clear_look_q <= 1'b1;
              state_q <= LookResult;
            end else begin
              fit_push_q <= 1'b1;
              look_freq_q <= search_found ? centre_q + fine_to_nco(
                  search_carrier_fine, power_shift_q
              ) : centre_q;
              look_flag_q <= search_found && search_ratio_ok;
              state_q <= LookFit;
            end
          end
        end

        LookFit: begin
          if (fit_done) begin
            result_valid_q <= !abandon_q;
            result_kind_q  <= fit_detect ? AcqDetect : AcqNone;
            result_freq_q  <= fit_detect ? fit_freq : FreqW'(look_freq_q) <<< FreqFracW;
            result_rate_q  <= fit_detect ? fit_rate : '0;
            if (fit_detect || abandon_q) begin
              clear_look_q <= 1'b1;
            end
            state_q <= LookResult;
          end
        end

        LookResult: begin
          if (abandon_q) begin
            clear_look_q <= 1'b1;
          end
          state_q <= LookIdle;
        end

        default: begin
          clear_look_q <= 1'b1;
          if (!fft_busy) begin
            state_q <= LookIdle;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Channel register and its copies
  // ===========================================================================

  logic [ChanW-1:0] grant_chan;
  logic             chan_load;

  always_comb begin
    grant_chan = '0;
    for (int c = 0; c < NumChan; c++) begin
      if (grant[c]) begin
        grant_chan = ChanW'(c);
      end
    end
  end

  assign chan_load = (state_q == LookIdle) && grant_start && (grant != '0);

  // keep: each register drives its own group of selects, which a merged one would drive together
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_q <= '0;
    end else if (chan_load) begin
      chan_q <= grant_chan;
    end
  end

  // generation of the look, taken from its request at the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
    end else if (chan_load) begin
      gen_q <= req_i[grant_chan].gen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_seen_q <= '0;
    end else begin
      for (int c = 0; c < NumChan; c++) begin
        gen_seen_q[c] <= cfg_i[c].gen;
      end
    end
  end

  for (genvar i = 0; i < NumCopy; i++) begin : gen_chan_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chan_copy_q[i] <= '0;
      end else if (chan_load) begin
        chan_copy_q[i] <= grant_chan;
      end
    end
  end

  // M-window clears, the served channel's after its look
  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      window_clear[c] = disabled_q[c] || (clear_look_q && (chan_q == ChanW'(c)))
                      || (gen_seen_q[c] != cfg_i[c].gen);
    end
  end

  // ===========================================================================
  // Capture banks, FFT engine and periodogram
  // ===========================================================================

  logic                srch_pgm_req;
  logic                srch_pgm_we;
  logic [FftLog2N-1:0] srch_pgm_addr;
  logic [        31:0] srch_pgm_wdata;
  logic [        31:0] pgm_rdata;

  tg_acq_engine u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sample_i     (sample_hit),
      .sample_bank_i(frame_q[0]),
      .sample_addr_i(sample_q),
      .sample_word_i({acq_i.re, acq_i.im}),
      .fft_start_i  (fft_start),
      .fft_first_i  (frame_q == '0),
      .fft_bank_i   (fft_bank_q),
      .fft_busy_o   (fft_busy),
      .fft_done_o   (fft_done),
      .srch_req_i   (srch_pgm_req),
      .srch_we_i    (srch_pgm_we),
      .srch_addr_i  (srch_pgm_addr),
      .srch_wdata_i (srch_pgm_wdata),
      .pgm_rdata_o  (pgm_rdata)
  );

  // ===========================================================================
  // Search setup
  // ===========================================================================

  localparam int unsigned TemplateW = AcqTemplateW;

  acq_setup_t                          setup;
  logic       [NumTone-1:0][ChanW-1:0] tone_chan;

  always_comb begin
    for (int t = 0; t < NumTone; t++) begin
      tone_chan[t] = chan_copy_q[CopyTone+t];
    end
  end

  tg_acq_setup #(
      .PosW     (PosW),
      .TemplateW(TemplateW)
  ) u_setup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (state_q == LookSetup),
      .cfg_i         (cfg_i),
      .claim_i       (claim_i),
      .centre_i      (centre_q),
      .power_shift_i (power_shift_q),
      .rate_chan_i   (chan_copy_q[CopyRate]),
      .limit_chan_i  (chan_copy_q[CopyLimit]),
      .spacing_chan_i(chan_copy_q[CopySpacing]),
      .tone_chan_i   (tone_chan),
      .last_o        (setup_last),
      .setup_o       (setup)
  );

  // ===========================================================================
  // Search, pattern test and trend
  // ===========================================================================

  logic                                   pm_start;
  logic                                   pm_done;
  logic        [   PmPos-1:0][31:0]       pm_power;
  logic        [   PmPos-1:0]             pm_valid;
  logic        [        31:0]             pm_floor;
  logic                                   pm_pair_valid;
  logic        [ToneIdxW-1:0]             pm_pair_low;
  logic        [ToneIdxW-1:0]             pm_pair_high;
  logic signed [    PosW-1:0]             pm_offset;
  logic                                   pm_short;
  logic        [ NumTone-1:0][ 3:0][14:0] bessel;
  logic        [ NumTone-1:0][15:0]       tone_index;

  always_comb begin
    for (int t = 0; t < NumTone; t++) begin
      tone_index[t] = cfg_i[chan_copy_q[CopyTone+t]].tone.index[t];
    end
  end

  tg_acq_search #(
      .PosW     (PosW),
      .TemplateW(TemplateW)
  ) u_search (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (search_start_q),
      .chan_i         (chan_q),
      .power_shift_i  (power_shift_q),
      .cfg_i          (cfg_i),
      .setup_i        (setup),
      .bessel_i       (bessel),
      .index_i        (tone_index),
      .pm_start_o     (pm_start),
      .pm_power_o     (pm_power),
      .pm_valid_o     (pm_valid),
      .pm_floor_o     (pm_floor),
      .pm_pair_valid_o(pm_pair_valid),
      .pm_pair_low_o  (pm_pair_low),
      .pm_pair_high_o (pm_pair_high),
      .pm_done_i      (pm_done),
      .pm_offset_i    (pm_offset),
      .pm_short_i     (pm_short),
      .pgm_req_o      (srch_pgm_req),
      .pgm_we_o       (srch_pgm_we),
      .pgm_addr_o     (srch_pgm_addr),
      .pgm_wdata_o    (srch_pgm_wdata),
      .pgm_rdata_i    (pgm_rdata),
      .done_o         (search_done),
      .found_o        (search_found),
      .recentre_o     (search_recentre),
      .recentre_pos_o (search_recentre_pos),
      .ratio_ok_o     (search_ratio_ok),
      .carrier_o      (search_carrier),
      .carrier_fine_o (search_carrier_fine)
  );

  tg_acq_pm #(
      .PosW(PosW)
  ) u_pm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (pm_start),
      .tone_valid_i (setup.tone_valid),
      .tone_i       (setup.tone),
      .index_i      (tone_index),
      .power_i      (pm_power),
      .power_valid_i(pm_valid),
      .floor_i      (pm_floor),
      .pair_valid_i (pm_pair_valid),
      .pair_low_i   (pm_pair_low),
      .pair_high_i  (pm_pair_high),
      .done_o       (pm_done),
      .offset_o     (pm_offset),
      .short_o      (pm_short),
      .bessel_o     (bessel)
  );

  tg_acq_fit #(
      .TimeLowW(FitTimeW)
  ) u_fit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (window_clear),
      .push_i      (fit_push_q),
      .chan_i      (chan_copy_q[CopyFit]),
      .freq_i      (look_freq_q),
      .start_time_i(start_time_q),
      .end_time_i  (end_time_q[FitTimeW-1:0]),
      .flag_i      (look_flag_q),
      .m8_i        (cfg_i[chan_copy_q[CopyFit]].acq.m8),
      .var_thr_i   (cfg_i[chan_copy_q[CopyFit]].acq.var_thr),
      .claim_i     (claim_i),
      .done_o      (fit_done),
      .detect_o    (fit_detect),
      .freq_o      (fit_freq),
      .rate_o      (fit_rate)
  );

  // ===========================================================================
  // Results, counters and events
  // ===========================================================================

  // A commit applied in the cycle before the pulse is seen only here, so the
  // result of the old setting is withheld in its own cycle.
  logic result_live;

  assign result_live = result_valid_q && (cfg_i[chan_q].gen == gen_q);

  for (genvar c = 0; c < NumChan; c++) begin : gen_looks
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        looks_q[c] <= '0;
      end else if (result_live && (chan_q == ChanW'(c)) && (looks_q[c] != '1)) begin
        looks_q[c] <= looks_q[c] + 1'b1;
      end
    end
  end

  // detection and recentre events in the cycle of their result
  always_comb begin
    event_o       = '0;
    event_o.valid = result_live && (result_kind_q != AcqNone);
    event_o.chan  = chan_q;
    event_o.code  = (result_kind_q == AcqRecentre) ? EvRecentre : EvDetect;
    event_o.arg   = (result_kind_q == AcqRecentre) ? 16'(search_recentre_pos) : 16'(search_carrier);
  end

  always_comb begin
    result_o       = '0;
    result_o.valid = result_live;
    result_o.chan  = chan_q;
    result_o.kind  = result_kind_q;
    result_o.freq  = result_freq_q;
    result_o.rate  = result_rate_q;
    result_o.t_ref = end_time_q;
    result_o.gen   = gen_q;
  end

  assign grant_o = grant;
  assign looks_o = looks_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT_IMPL(FftFreeAtFrame_A, fft_start, !fft_busy)
  `TG_ASSERT_IMPL(CaptureOtherBank_A, sample_hit && fft_busy, frame_q[0] != fft_bank_q)
  `TG_ASSERT_IMPL(ResultOnGrant_A, result_valid_q, grant[chan_q])
  `TG_ASSERT_IMPL(SearchAfterFft_A, search_start_q, !fft_busy)
  `TG_ASSERT(ChanCopies_A, chan_copy_q == {NumCopy{chan_q}})
  `TG_ASSERT_ONEHOT0(GrantOneHot_A, grant)
  `TG_ASSERT_KNOWN(ResultValidKnown_A, result_o.valid)
  `TG_ASSERT_IMPL(ResultOfSetting_A, result_o.valid, result_o.gen == cfg_i[result_o.chan].gen)
  `TG_COVER(AllWaiting_C, &waiting)

endmodule

// -----------------------------------------------------------------------------
// tg_rng.sv : ranging-tone correlators and ambiguity resolution
// -----------------------------------------------------------------------------

module tg_rng
  import tg_pkg::*;
  import tg_math_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pm_sample_t                 pm_i,
    input chan_cfg_t    [NumChan-1:0] cfg_i,
    input loop_status_t [NumChan-1:0] loop_i,
    input logic         [  TimeW-1:0] epoch_time_i,

    output rng_result_t result_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned LenW = 24;
  localparam int unsigned AccW = 41;
  localparam int unsigned AmpW = 16;
  localparam int unsigned NumLane = 2;
  localparam int unsigned MainTones = NumTone - 1;
  localparam int unsigned PolarGap = 20;
  localparam int unsigned Latency = 512;
  localparam int unsigned AgeW = 10;

  localparam logic [TonePhaseW-1:0] QuarterLag = TonePhaseW'(3) << (TonePhaseW - 2);

  // ===========================================================================
  // Input and epoch lengths
  // ===========================================================================

  logic [NumChan-1:0][LenW-1:0] count_q;
  logic [NumChan-1:0][LenW-1:0] len_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_len
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[c] <= '0;
        len_q[c]   <= '0;
      end else if (pm_i.valid && pm_i.chan == ChanW'(c)) begin
        if (pm_i.epoch) begin
          len_q[c]   <= count_q[c];
          count_q[c] <= LenW'(1);
        end else if (!(&count_q[c])) begin
          count_q[c] <= count_q[c] + LenW'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Aided frequencies and reference phases
  // ===========================================================================

  logic [   NumTone-1:0][NumChan-1:0][ToneFreqW-1:0] tone_freq;
  logic                                              ref_valid;
  logic [     ChanW-1:0]                             ref_chan;
  logic [     ToneW-1:0]                             ref_tone;
  logic [TonePhaseW-1:0]                             ref_phase;
  logic                                              ref_start;

  tg_rng_aid u_aid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg_i (cfg_i),
      .loop_i(loop_i),
      .freq_o(tone_freq)
  );

  tg_rng_ref u_ref (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .epoch_time_i(epoch_time_i),
      .start_o     (ref_start),
      .valid_o     (ref_valid),
      .chan_o      (ref_chan),
      .tone_o      (ref_tone),
      .ref_o       (ref_phase)
  );

  // ===========================================================================
  // Tone correlators
  // ===========================================================================

  // Lane 0 mixes tones 0 to 3 on the four cycles of a slot and lane 1 mixes
  // tone 4, so each lane closes at most one sum per cycle.
  logic [NumLane-1:0]                 close_valid;
  logic [NumLane-1:0][     ChanW-1:0] close_chan;
  logic [NumLane-1:0][     ToneW-1:0] close_tone;
  logic [NumLane-1:0][      AccW-1:0] close_re;
  logic [NumLane-1:0][      AccW-1:0] close_im;
  logic [NumLane-1:0]                 epoch_valid;
  logic [NumLane-1:0][     ChanW-1:0] epoch_chan;
  logic [NumLane-1:0][     ToneW-1:0] epoch_tone;
  logic [NumLane-1:0][TonePhaseW-1:0] epoch_nco;

  for (genvar l = 0; l < NumLane; l++) begin : g_lane
    localparam int unsigned LaneTones = (l == 0) ? MainTones : 1;
    localparam int unsigned FirstTone = (l == 0) ? 0 : MainTones;

    tg_rng_corr #(
        .AccW     (AccW),
        .LaneTones(LaneTones),
        .FirstTone(FirstTone)
    ) u_corr (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .pm_i         (pm_i),
        .freq_i       (tone_freq),
        .close_valid_o(close_valid[l]),
        .close_chan_o (close_chan[l]),
        .close_tone_o (close_tone[l]),
        .close_re_o   (close_re[l]),
        .close_im_o   (close_im[l]),
        .epoch_valid_o(epoch_valid[l]),
        .epoch_chan_o (epoch_chan[l]),
        .epoch_tone_o (epoch_tone[l]),
        .epoch_nco_o  (epoch_nco[l])
    );
  end

  // The NCO phase of a flagged sample is registered before it is written to
  // the phase register, which the CORDIC angle reaches only much later.
  logic [NumLane-1:0]                 open_valid_q;
  logic [NumLane-1:0][     ChanW-1:0] open_chan_q;
  logic [NumLane-1:0][     ToneW-1:0] open_tone_q;
  logic [NumLane-1:0][TonePhaseW-1:0] open_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= '0;
      open_chan_q  <= '0;
      open_tone_q  <= '0;
    end else begin
      open_valid_q <= epoch_valid;
      open_chan_q  <= epoch_chan;
      open_tone_q  <= epoch_tone;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLane; l++) begin
      open_phase_q[l] <= epoch_nco[l] + QuarterLag;
    end
  end

  // ===========================================================================
  // Polar unit
  // ===========================================================================

  // Lane 0 closes tone 3 last, so the channel then has all its sums.
  logic                  chan_closed;
  logic                  angle_valid;
  logic [     ChanW-1:0] angle_chan;
  logic [     ToneW-1:0] angle_tone;
  logic [TonePhaseW-1:0] angle;
  logic                  polar_valid;
  logic [     ChanW-1:0] polar_chan;
  logic [     ToneW-1:0] polar_tone;
  logic [      AmpW-1:0] polar_amp;

  assign chan_closed = close_valid[0] && close_tone[0] == ToneW'(MainTones - 1);

  tg_rng_polar #(
      .AccW (AccW),
      .LenW (LenW),
      .NumIn(NumLane),
      .OpGap(PolarGap)
  ) u_polar (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .close_valid_i(close_valid),
      .close_chan_i (close_chan),
      .close_tone_i (close_tone),
      .close_re_i   (close_re),
      .close_im_i   (close_im),
      .ready_i      (chan_closed),
      .ready_chan_i (close_chan[0]),
      .len_i        (len_q),
      .angle_valid_o(angle_valid),
      .angle_chan_o (angle_chan),
      .angle_tone_o (angle_tone),
      .angle_o      (angle),
      .valid_o      (polar_valid),
      .chan_o       (polar_chan),
      .tone_o       (polar_tone),
      .amp_o        (polar_amp)
  );

  // ===========================================================================
  // Per-channel results and presence
  // ===========================================================================

  // The phase register starts from the NCO phase of the flagged sample and
  // the range phase register from the uplink reference, and both take the
  // CORDIC angle later, so neither value has to ride along with the sums.
  logic [   NumChan-1:0][NumTone-1:0]                 hold_present_q;
  logic [   NumChan-1:0][NumTone-1:0][TonePhaseW-1:0] hold_phase_q;
  logic [   NumChan-1:0][NumTone-1:0][TonePhaseW-1:0] hold_psi_q;
  logic [   NumChan-1:0][NumTone-1:0][      AmpW-1:0] hold_amp_q;
  logic [   NumChan-1:0][NumTone-1:0]                 ref_ready_q;
  logic                                               theta_valid_q;
  logic [     ChanW-1:0]                              theta_chan_q;
  logic [     ToneW-1:0]                              theta_tone_q;
  logic [TonePhaseW-1:0]                              theta_q;
  logic                                               tones_done_q;
  logic [     ChanW-1:0]                              tones_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_valid_q <= 1'b0;
      theta_chan_q  <= '0;
      theta_tone_q  <= '0;
      tones_done_q  <= 1'b0;
      tones_chan_q  <= '0;
    end else begin
      theta_valid_q <= angle_valid;
      theta_chan_q  <= angle_chan;
      theta_tone_q  <= angle_tone;
      tones_done_q  <= polar_valid && (polar_tone == ToneW'(NumTone - 1));
      tones_chan_q  <= polar_chan;
    end
  end

  // The channel and tone of a CORDIC result are known from its start, so the
  // phase and range phase registers are read ahead of the angle through
  // registered one-hot selects. The range phase is then updated by one
  // subtractor a cycle after the angle. A reference written in the read
  // cycle is taken instead of the register, and one written in the update
  // cycle wins over the update, as it would over a direct write.
  localparam int unsigned NumHold = NumChan * NumTone;

  logic [   NumHold-1:0] pick_phase_q;
  logic [   NumHold-1:0] pick_psi_q;
  logic [     ChanW-1:0] pick_chan_q;
  logic [     ToneW-1:0] pick_tone_q;
  logic [TonePhaseW-1:0] phase_pick;
  logic [TonePhaseW-1:0] psi_pick;
  logic [TonePhaseW-1:0] phase_pick_q;
  logic [TonePhaseW-1:0] psi_pick_q;
  logic                  psi_valid_q;
  logic [     ChanW-1:0] psi_chan_q;
  logic [     ToneW-1:0] psi_tone_q;
  logic [TonePhaseW-1:0] psi_new_q;
  logic                  ref_hit;

  tg_rng_select u_pick_phase (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .chan_i (angle_chan),
      .slot_i (angle_tone),
      .hot_o  (pick_phase_q)
  );

  tg_rng_select u_pick_psi (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .chan_i (angle_chan),
      .slot_i (angle_tone),
      .hot_o  (pick_psi_q)
  );

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_chan_q <= '0;
      pick_tone_q <= '0;
    end else begin
      pick_chan_q <= angle_chan;
      pick_tone_q <= angle_tone;
    end
  end

  pick_set_t phase_set;
  pick_set_t psi_set;

  always_comb begin
    phase_set = '0;
    psi_set   = '0;
    for (int c = 0; c < NumChan; c++) begin
      for (int k = 0; k < NumTone; k++) begin
        phase_set[c*NumTone+k] = MathW'(hold_phase_q[c][k]);
        psi_set[c*NumTone+k]   = MathW'(hold_psi_q[c][k]);
      end
    end
  end

  assign phase_pick = TonePhaseW'(pick_hot(PickMax'(pick_phase_q), phase_set));
  assign psi_pick = TonePhaseW'(pick_hot(PickMax'(pick_psi_q), psi_set));

  assign ref_hit = ref_valid && ref_chan == pick_chan_q && ref_tone == pick_tone_q;

  always_ff @(posedge clk_i) begin
    phase_pick_q <= phase_pick;
    psi_pick_q   <= ref_hit ? ref_phase : psi_pick;
    theta_q      <= phase_pick_q + angle;
    psi_new_q    <= psi_pick_q - theta_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psi_valid_q <= 1'b0;
      psi_chan_q  <= '0;
      psi_tone_q  <= '0;
    end else begin
      psi_valid_q <= theta_valid_q;
      psi_chan_q  <= theta_chan_q;
      psi_tone_q  <= theta_tone_q;
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_hold_chan
    for (genvar k = 0; k < NumTone; k++) begin : g_hold_tone
      logic [NumLane-1:0] open_we;
      logic [TonePhaseW-1:0] open_nco;
      logic ref_we;
      logic theta_we;
      logic psi_we;
      logic amp_we;

      always_comb begin
        open_nco = open_phase_q[0];
        for (int l = 0; l < NumLane; l++) begin
          open_we[l] = open_valid_q[l] && open_chan_q[l] == ChanW'(c) && open_tone_q[l] == ToneW'(k);
          if (open_we[l]) begin
            open_nco = open_phase_q[l];
          end
        end
      end

      assign ref_we   = ref_valid && ref_chan == ChanW'(c) && ref_tone == ToneW'(k);
      assign theta_we = theta_valid_q && theta_chan_q == ChanW'(c) && theta_tone_q == ToneW'(k);
      assign psi_we   = psi_valid_q && psi_chan_q == ChanW'(c) && psi_tone_q == ToneW'(k);
      assign amp_we   = polar_valid && polar_chan == ChanW'(c) && polar_tone == ToneW'(k);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hold_phase_q[c][k]   <= '0;
          hold_psi_q[c][k]     <= '0;
          hold_amp_q[c][k]     <= '0;
          hold_present_q[c][k] <= 1'b0;
          ref_ready_q[c][k]    <= 1'b0;
        end else begin
          if (ref_start) begin
            ref_ready_q[c][k] <= 1'b0;
          end else if (ref_we) begin
            ref_ready_q[c][k] <= 1'b1;
          end
          if (theta_we) begin
            hold_phase_q[c][k] <= theta_q;
          end else if (|open_we) begin
            hold_phase_q[c][k] <= open_nco;
          end
          if (ref_we) begin
            hold_psi_q[c][k] <= ref_phase;
          end else if (psi_we) begin
            hold_psi_q[c][k] <= psi_new_q;
          end
          if (amp_we) begin
            hold_amp_q[c][k] <= polar_amp;
            hold_present_q[c][k] <= cfg_i[c].tone.enable[k] && (polar_amp >= cfg_i[c].tone.amp_thr[k]);
          end
        end
      end

      `TG_ASSERT_IMPL(a_ref_ready, theta_we, ref_ready_q[c][k])
    end
  end

  // ===========================================================================
  // Ambiguity resolution
  // ===========================================================================

  tone_cfg_t [NumChan-1:0] tone_cfg;
  logic                    chain_busy;
  logic                    chain_valid;
  logic      [  ChanW-1:0] chain_chan;
  logic                    chain_ambiguous;
  logic      [ RangeW-1:0] chain_range;

  for (genvar c = 0; c < NumChan; c++) begin : g_tone_cfg
    assign tone_cfg[c] = cfg_i[c].tone;
  end

  tg_rng_chain u_chain (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (tones_done_q),
      .chan_i     (tones_chan_q),
      .psi_i      (hold_psi_q),
      .present_i  (hold_present_q),
      .cfg_i      (tone_cfg),
      .busy_o     (chain_busy),
      .valid_o    (chain_valid),
      .chan_o     (chain_chan),
      .ambiguous_o(chain_ambiguous),
      .range_o    (chain_range)
  );

  // ===========================================================================
  // Release at the fixed latency
  // ===========================================================================

  // Each channel's result waits until Latency cycles after its flagged
  // sample, so the queue in front of the polar unit never shows in the timing.
  logic [NumChan-1:0]             flag;
  logic [NumChan-1:0]             armed_q;
  logic [NumChan-1:0][  AgeW-1:0] age_q;
  logic [NumChan-1:0]             due;
  logic [NumChan-1:0]             done_q;
  logic [NumChan-1:0]             done_ambiguous_q;
  logic [NumChan-1:0][RangeW-1:0] done_range_q;
  logic [  ChanW-1:0]             due_chan;

  for (genvar c = 0; c < NumChan; c++) begin : g_release
    logic chain_we;

    assign flag[c]  = pm_i.valid && pm_i.epoch && pm_i.chan == ChanW'(c);
    assign due[c]   = armed_q[c] && age_q[c] == AgeW'(Latency - 1);
    assign chain_we = chain_valid && chain_chan == ChanW'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q[c]          <= 1'b0;
        age_q[c]            <= '0;
        done_q[c]           <= 1'b0;
        done_ambiguous_q[c] <= 1'b0;
        done_range_q[c]     <= '0;
      end else begin
        if (flag[c]) begin
          armed_q[c] <= 1'b1;
          age_q[c]   <= AgeW'(1);
        end else if (due[c]) begin
          armed_q[c] <= 1'b0;
        end else if (armed_q[c]) begin
          age_q[c] <= age_q[c] + AgeW'(1);
        end
        if (chain_we) begin
          done_q[c]           <= 1'b1;
          done_ambiguous_q[c] <= chain_ambiguous;
          done_range_q[c]     <= chain_range;
        end else if (due[c]) begin
          done_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    due_chan = '0;
    for (int c = 0; c < NumChan; c++) begin
      if (due[c]) begin
        due_chan = ChanW'(c);
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  rng_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q.valid <= |due;
      if (|due) begin
        result_q.chan      <= due_chan;
        result_q.present   <= hold_present_q[due_chan];
        result_q.phase     <= hold_phase_q[due_chan];
        result_q.amplitude <= hold_amp_q[due_chan];
        result_q.ambiguous <= done_ambiguous_q[due_chan];
        result_q.range     <= done_range_q[due_chan];
      end
    end
  end

  assign result_o = result_q;

  `TG_ASSERT_INIT(a_lane_fits_slot, MainTones <= CyclesPerSlot)
  `TG_ASSERT_INIT(a_age_fits, Latency < (1 << AgeW))
  `TG_ASSERT_ONEHOT0(a_one_due, due)
  `TG_ASSERT_IMPL(a_lanes_aligned, close_valid[1], close_valid[0])
  `TG_ASSERT_IMPL(a_chain_free, tones_done_q, !chain_busy)
  `TG_ASSERT_IMPL(a_no_range_when_ambiguous, result_o.valid && result_o.ambiguous,
                  result_o.range == '0)
  `TG_ASSERT_KNOWN(a_result_valid_known, result_o.valid)

  // ===========================================================================
  // Latency check
  // ===========================================================================

  // A free-running stamp, kept apart from the release counters, tags each
  // flagged sample, and its result must leave exactly Latency cycles later.
  logic [   AgeW-1:0]           stamp_q;
  logic [NumChan-1:0][AgeW-1:0] flag_stamp_q;
  logic [NumChan-1:0]           pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + AgeW'(1);
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_latency_check
    logic out;
    logic on_time;

    assign out     = result_o.valid && result_o.chan == ChanW'(c);
    assign on_time = pending_q[c] && (stamp_q - flag_stamp_q[c] == AgeW'(Latency));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flag_stamp_q[c] <= '0;
        pending_q[c]    <= 1'b0;
      end else if (flag[c]) begin
        flag_stamp_q[c] <= stamp_q;
        pending_q[c]    <= 1'b1;
      end else if (out) begin
        pending_q[c] <= 1'b0;
      end
    end

    `TG_ASSERT_IMPL(a_epoch_apart, flag[c], !armed_q[c])
    `TG_ASSERT_IMPL(a_result_ready, due[c], done_q[c])
    `TG_ASSERT_IMPL(a_phase_latency, out, on_time)
    `TG_ASSERT_IMPL(a_phase_on_time, on_time, out)
  end

endmodule

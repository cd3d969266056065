// -----------------------------------------------------------------------------
// tg_rng.sv : ranging-tone correlators and ambiguity resolution
// -----------------------------------------------------------------------------

module tg_rng
  import tg_pkg::*;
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
  localparam int unsigned QueueDepth = NumChan;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  localparam logic [TonePhaseW-1:0] QuarterLag = TonePhaseW'(3) << (TonePhaseW - 2);

  // ===========================================================================
  // Input and epoch lengths
  // ===========================================================================

  pm_sample_t                         pm_q;
  logic       [NumChan-1:0][LenW-1:0] count_q;
  logic       [NumChan-1:0][LenW-1:0] len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_q <= '0;
    end else begin
      pm_q <= pm_i;
    end
  end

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
  logic                                              ref_busy;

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
      .valid_o     (ref_valid),
      .chan_o      (ref_chan),
      .tone_o      (ref_tone),
      .ref_o       (ref_phase),
      .busy_o      (ref_busy)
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
        .pm_i         (pm_q),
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

  // ===========================================================================
  // Polar conversion schedule
  // ===========================================================================

  // Lane 0 owns the polar unit on the cycles it closes a sum. The tone 4 sums
  // wait in a queue and take the free cycles. A burst of one flag per channel
  // in consecutive slots delays the first tone 4 sum by 16 cycles, which the
  // chain absorbs because it reads tone presence only at its last stage.
  logic [ QueueDepth-1:0][ChanW-1:0] queue_chan_q;
  logic [ QueueDepth-1:0][ AccW-1:0] queue_re_q;
  logic [ QueueDepth-1:0][ AccW-1:0] queue_im_q;
  logic [  QueuePtrW-1:0]            queue_wr_q;
  logic [  QueuePtrW-1:0]            queue_rd_q;
  logic [QueueCountW-1:0]            queue_count_q;
  logic                              queue_push;
  logic                              queue_pop;
  logic                              unused_queue_tone;

  // every sum in the queue is tone 4
  assign unused_queue_tone = ^close_tone[1];

  assign queue_push = close_valid[1];
  assign queue_pop = !close_valid[0] && (queue_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_q <= queue_wr_q + QueuePtrW'(1);
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + QueuePtrW'(1);
      end
      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + QueueCountW'(1);
      end else if (queue_pop && !queue_push) begin
        queue_count_q <= queue_count_q - QueueCountW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_chan_q[queue_wr_q] <= close_chan[1];
      queue_re_q[queue_wr_q]   <= close_re[1];
      queue_im_q[queue_wr_q]   <= close_im[1];
    end
  end

  logic             polar_in_valid;
  logic [ChanW-1:0] polar_in_chan;
  logic [ToneW-1:0] polar_in_tone;
  logic [ AccW-1:0] polar_in_re;
  logic [ AccW-1:0] polar_in_im;

  always_comb begin
    polar_in_valid = close_valid[0] || queue_pop;
    if (close_valid[0]) begin
      polar_in_chan = close_chan[0];
      polar_in_tone = close_tone[0];
      polar_in_re   = close_re[0];
      polar_in_im   = close_im[0];
    end else begin
      polar_in_chan = queue_chan_q[queue_rd_q];
      polar_in_tone = ToneW'(MainTones);
      polar_in_re   = queue_re_q[queue_rd_q];
      polar_in_im   = queue_im_q[queue_rd_q];
    end
  end

  // ===========================================================================
  // Polar unit
  // ===========================================================================

  logic                  angle_valid;
  logic [     ChanW-1:0] angle_chan;
  logic [     ToneW-1:0] angle_tone;
  logic [TonePhaseW-1:0] angle;
  logic                  polar_valid;
  logic [     ChanW-1:0] polar_chan;
  logic [     ToneW-1:0] polar_tone;
  logic [      AmpW-1:0] polar_amp;

  tg_rng_polar #(
      .AccW(AccW),
      .LenW(LenW)
  ) u_polar (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (polar_in_valid),
      .chan_i       (polar_in_chan),
      .tone_i       (polar_in_tone),
      .re_i         (polar_in_re),
      .im_i         (polar_in_im),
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
  logic                                               theta_valid_q;
  logic [     ChanW-1:0]                              theta_chan_q;
  logic [     ToneW-1:0]                              theta_tone_q;
  logic [TonePhaseW-1:0]                              theta_q;
  logic                                               pres_valid_q;
  logic [     ChanW-1:0]                              pres_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_valid_q <= 1'b0;
      theta_chan_q  <= '0;
      theta_tone_q  <= '0;
    end else begin
      theta_valid_q <= angle_valid;
      theta_chan_q  <= angle_chan;
      theta_tone_q  <= angle_tone;
    end
  end

  always_ff @(posedge clk_i) begin
    theta_q <= hold_phase_q[angle_chan][angle_tone] + angle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_present_q <= '0;
      hold_phase_q   <= '0;
      hold_psi_q     <= '0;
      hold_amp_q     <= '0;
      pres_valid_q   <= 1'b0;
      pres_chan_q    <= '0;
    end else begin
      for (int l = 0; l < NumLane; l++) begin
        if (epoch_valid[l]) begin
          hold_phase_q[epoch_chan[l]][epoch_tone[l]] <= epoch_nco[l] + QuarterLag;
        end
      end
      if (ref_valid) begin
        hold_psi_q[ref_chan][ref_tone] <= ref_phase;
      end
      if (theta_valid_q) begin
        hold_phase_q[theta_chan_q][theta_tone_q] <= theta_q;
        hold_psi_q[theta_chan_q][theta_tone_q] <= hold_psi_q[theta_chan_q][theta_tone_q] - theta_q;
      end
      if (polar_valid) begin
        hold_amp_q[polar_chan][polar_tone] <= polar_amp;
        hold_present_q[polar_chan][polar_tone] <= cfg_i[polar_chan].tone.enable[polar_tone]
            && (polar_amp >= cfg_i[polar_chan].tone.amp_thr[polar_tone]);
      end
      pres_valid_q <= polar_valid && (polar_tone == ToneW'(2));
      pres_chan_q  <= polar_chan;
    end
  end

  // ===========================================================================
  // Ambiguity resolution
  // ===========================================================================

  tone_cfg_t [NumChan-1:0] tone_cfg;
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
      .valid_i    (pres_valid_q),
      .chan_i     (pres_chan_q),
      .psi_i      (hold_psi_q),
      .present_i  (hold_present_q),
      .cfg_i      (tone_cfg),
      .valid_o    (chain_valid),
      .chan_o     (chain_chan),
      .ambiguous_o(chain_ambiguous),
      .range_o    (chain_range)
  );

  // ===========================================================================
  // Result
  // ===========================================================================

  rng_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q.valid     <= chain_valid;
      result_q.chan      <= chain_chan;
      result_q.present   <= hold_present_q[chain_chan];
      result_q.phase     <= hold_phase_q[chain_chan];
      result_q.amplitude <= hold_amp_q[chain_chan];
      result_q.ambiguous <= chain_ambiguous;
      result_q.range     <= chain_range;
    end
  end

  assign result_o = result_q;

  `TG_ASSERT_INIT(a_lane_fits_slot, MainTones <= CyclesPerSlot)
  `TG_ASSERT_IMPL(a_queue_room, queue_push, queue_count_q != QueueCountW'(QueueDepth))
  `TG_ASSERT_IMPL(a_lanes_aligned, close_valid[1], close_valid[0])
  `TG_ASSERT_IMPL(a_ref_ready, theta_valid_q, !ref_busy)
  `TG_ASSERT_IMPL(a_no_range_when_ambiguous, result_o.valid && result_o.ambiguous,
                  result_o.range == '0)
  `TG_ASSERT_KNOWN(a_result_valid_known, result_o.valid)

endmodule

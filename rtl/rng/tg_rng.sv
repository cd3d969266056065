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

  // ===========================================================================
  // Input and epoch lengths
  // ===========================================================================

  pm_sample_t                         pm_q;
  logic       [NumChan-1:0][LenW-1:0] count_q;
  logic       [NumChan-1:0][LenW-1:0] len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_q    <= '0;
      count_q <= '0;
      len_q   <= '0;
    end else begin
      pm_q <= pm_i;
      if (pm_i.valid) begin
        if (pm_i.epoch) begin
          len_q[pm_i.chan]   <= count_q[pm_i.chan];
          count_q[pm_i.chan] <= LenW'(1);
        end else if (!(&count_q[pm_i.chan])) begin
          count_q[pm_i.chan] <= count_q[pm_i.chan] + LenW'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Aided frequencies and reference phases
  // ===========================================================================

  logic [NumTone-1:0][NumChan-1:0][ ToneFreqW-1:0] tone_freq;
  logic [NumTone-1:0][NumChan-1:0][TonePhaseW-1:0] ref_phase;
  logic                                            ref_busy;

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
      .ref_o       (ref_phase),
      .busy_o      (ref_busy)
  );

  // ===========================================================================
  // Tone correlators
  // ===========================================================================

  logic [NumTone-1:0]                              close_valid;
  logic [NumTone-1:0][  ChanW-1:0]                 close_chan;
  logic [NumTone-1:0][   AccW-1:0]                 close_re;
  logic [NumTone-1:0][   AccW-1:0]                 close_im;
  logic [NumTone-1:0][NumChan-1:0][TonePhaseW-1:0] epoch_nco;

  for (genvar k = 0; k < NumTone; k++) begin : g_tone
    tg_rng_corr #(
        .AccW(AccW)
    ) u_corr (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .pm_i         (pm_q),
        .freq_i       (tone_freq[k]),
        .close_valid_o(close_valid[k]),
        .close_chan_o (close_chan[k]),
        .close_re_o   (close_re[k]),
        .close_im_o   (close_im[k]),
        .epoch_nco_o  (epoch_nco[k])
    );
  end

  // ===========================================================================
  // Polar conversion schedule
  // ===========================================================================

  // Flags of different channels are at least one slot (4 cycles) apart, so
  // unit A converts tones 0 to 2 and unit B tones 3 and 4 in the three cycles
  // after a close without ever meeting the next channel.
  logic                       second_q;
  logic                       third_q;
  logic [ChanW-1:0]           second_chan_q;
  logic [ChanW-1:0]           third_chan_q;
  logic [ AccW-1:0]           tone1_re_q;
  logic [ AccW-1:0]           tone1_im_q;
  logic [ AccW-1:0]           tone4_re_q;
  logic [ AccW-1:0]           tone4_im_q;
  logic [      1:0][AccW-1:0] tone2_re_q;
  logic [      1:0][AccW-1:0] tone2_im_q;
  logic                       unused_close;

  assign unused_close = ^{close_valid[NumTone-1:1], close_chan[NumTone-1:1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q      <= 1'b0;
      third_q       <= 1'b0;
      second_chan_q <= '0;
      third_chan_q  <= '0;
    end else begin
      second_q      <= close_valid[0];
      third_q       <= second_q;
      second_chan_q <= close_chan[0];
      third_chan_q  <= second_chan_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tone1_re_q    <= close_re[1];
    tone1_im_q    <= close_im[1];
    tone4_re_q    <= close_re[4];
    tone4_im_q    <= close_im[4];
    tone2_re_q[0] <= close_re[2];
    tone2_im_q[0] <= close_im[2];
    tone2_re_q[1] <= tone2_re_q[0];
    tone2_im_q[1] <= tone2_im_q[0];
  end

  logic             a_valid;
  logic [ChanW-1:0] a_chan;
  logic [ToneW-1:0] a_tone;
  logic [ AccW-1:0] a_re;
  logic [ AccW-1:0] a_im;
  logic             b_valid;
  logic [ChanW-1:0] b_chan;
  logic [ToneW-1:0] b_tone;
  logic [ AccW-1:0] b_re;
  logic [ AccW-1:0] b_im;

  always_comb begin
    a_valid = close_valid[0] || second_q || third_q;
    b_valid = close_valid[0] || second_q;
    if (close_valid[0]) begin
      a_chan = close_chan[0];
      a_tone = ToneW'(0);
      a_re   = close_re[0];
      a_im   = close_im[0];
      b_chan = close_chan[0];
      b_tone = ToneW'(3);
      b_re   = close_re[3];
      b_im   = close_im[3];
    end else if (second_q) begin
      a_chan = second_chan_q;
      a_tone = ToneW'(1);
      a_re   = tone1_re_q;
      a_im   = tone1_im_q;
      b_chan = second_chan_q;
      b_tone = ToneW'(4);
      b_re   = tone4_re_q;
      b_im   = tone4_im_q;
    end else begin
      a_chan = third_chan_q;
      a_tone = ToneW'(2);
      a_re   = tone2_re_q[1];
      a_im   = tone2_im_q[1];
      b_chan = third_chan_q;
      b_tone = ToneW'(4);
      b_re   = tone4_re_q;
      b_im   = tone4_im_q;
    end
  end

  // ===========================================================================
  // Polar units
  // ===========================================================================

  logic [1:0]                 polar_valid;
  logic [1:0][     ChanW-1:0] polar_chan;
  logic [1:0][     ToneW-1:0] polar_tone;
  logic [1:0][TonePhaseW-1:0] polar_phase;
  logic [1:0][TonePhaseW-1:0] polar_psi;
  logic [1:0][      AmpW-1:0] polar_amp;

  tg_rng_polar #(
      .AccW(AccW),
      .LenW(LenW)
  ) u_polar_a (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (a_valid),
      .chan_i       (a_chan),
      .tone_i       (a_tone),
      .re_i         (a_re),
      .im_i         (a_im),
      .epoch_nco_i  (epoch_nco),
      .ref_i        (ref_phase),
      .len_i        (len_q),
      .valid_o      (polar_valid[0]),
      .chan_o       (polar_chan[0]),
      .tone_o       (polar_tone[0]),
      .phase_o      (polar_phase[0]),
      .range_phase_o(polar_psi[0]),
      .amp_o        (polar_amp[0])
  );

  tg_rng_polar #(
      .AccW(AccW),
      .LenW(LenW)
  ) u_polar_b (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (b_valid),
      .chan_i       (b_chan),
      .tone_i       (b_tone),
      .re_i         (b_re),
      .im_i         (b_im),
      .epoch_nco_i  (epoch_nco),
      .ref_i        (ref_phase),
      .len_i        (len_q),
      .valid_o      (polar_valid[1]),
      .chan_o       (polar_chan[1]),
      .tone_o       (polar_tone[1]),
      .phase_o      (polar_phase[1]),
      .range_phase_o(polar_psi[1]),
      .amp_o        (polar_amp[1])
  );

  // ===========================================================================
  // Per-channel results and presence
  // ===========================================================================

  logic [NumChan-1:0][NumTone-1:0]                 hold_present_q;
  logic [NumChan-1:0][NumTone-1:0][TonePhaseW-1:0] hold_phase_q;
  logic [NumChan-1:0][NumTone-1:0][TonePhaseW-1:0] hold_psi_q;
  logic [NumChan-1:0][NumTone-1:0][      AmpW-1:0] hold_amp_q;
  logic                                            pres_valid_q;
  logic [  ChanW-1:0]                              pres_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_present_q <= '0;
      hold_phase_q   <= '0;
      hold_psi_q     <= '0;
      hold_amp_q     <= '0;
      pres_valid_q   <= 1'b0;
      pres_chan_q    <= '0;
    end else begin
      for (int u = 0; u < 2; u++) begin
        if (polar_valid[u]) begin
          hold_phase_q[polar_chan[u]][polar_tone[u]] <= polar_phase[u];
          hold_psi_q[polar_chan[u]][polar_tone[u]] <= polar_psi[u];
          hold_amp_q[polar_chan[u]][polar_tone[u]] <= polar_amp[u];
          hold_present_q[polar_chan[u]][polar_tone[u]] <=
              cfg_i[polar_chan[u]].tone.enable[polar_tone[u]]
              && (polar_amp[u] >= cfg_i[polar_chan[u]].tone.amp_thr[polar_tone[u]]);
        end
      end
      pres_valid_q <= polar_valid[0] && (polar_tone[0] == ToneW'(2));
      pres_chan_q  <= polar_chan[0];
    end
  end

  // ===========================================================================
  // Ambiguity resolution
  // ===========================================================================

  logic              chain_valid;
  logic [ ChanW-1:0] chain_chan;
  logic              chain_ambiguous;
  logic [RangeW-1:0] chain_range;

  tg_rng_chain u_chain (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (pres_valid_q),
      .chan_i     (pres_chan_q),
      .psi_i      (hold_psi_q[pres_chan_q]),
      .present_i  (hold_present_q[pres_chan_q]),
      .cfg_i      (cfg_i[pres_chan_q].tone),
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

  `TG_ASSERT(a_closes_aligned, close_valid == '0 || close_valid == '1)
  `TG_ASSERT_ONEHOT0(a_schedule_free, {close_valid[0], second_q, third_q})
  `TG_ASSERT_IMPL(a_ref_ready, polar_valid[0], !ref_busy)
  `TG_ASSERT_IMPL(a_no_range_when_ambiguous, result_o.valid && result_o.ambiguous,
                  result_o.range == '0)
  `TG_ASSERT_KNOWN(a_result_valid_known, result_o.valid)

endmodule

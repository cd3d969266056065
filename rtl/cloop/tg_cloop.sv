// -----------------------------------------------------------------------------
// tg_cloop.sv : time-shared carrier loop engine
// -----------------------------------------------------------------------------

module tg_cloop
  import tg_pkg::*;
  import tg_cloop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input loop_sample_t                loop_i,
    input sym_iq_t                     sym_i,
    input demod_status_t [NumChan-1:0] demod_i,
    input chan_cfg_t     [NumChan-1:0] cfg_i,
    input loop_cmd_t     [NumChan-1:0] cmd_i,
    input logic          [  TimeW-1:0] time_i,

    output nco_update_t                nco_o,
    output loop_status_t [NumChan-1:0] status_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Schedule
  // ===========================================================================

  // cycles after the sample register, cycles after the sample register
  localparam logic [5:0] CycStart = 6'd0;
  localparam logic [5:0] CycSetup = 6'd1;
  localparam logic [5:0] CycBw = 6'd2;
  localparam logic [5:0] CycRecall = 6'd2;
  localparam logic [5:0] CycTable = 6'd3;
  localparam logic [5:0] CycRestore = 6'd6;
  localparam logic [5:0] CycWord = 6'd20;
  localparam logic [5:0] CycSmooth = 6'd22;
  localparam logic [5:0] CycPsiLeak = 6'd26;
  localparam logic [5:0] CycHist = 6'd27;

  // ===========================================================================
  // Sequencer and sample register
  // ===========================================================================

  logic                      busy_q;
  logic        [        5:0] cyc_q;
  logic        [  ChanW-1:0] chan_q;
  logic signed [  LoopW-1:0] re_q;
  logic signed [  LoopW-1:0] im_q;
  loop_cmd_t                 cmd_q;
  loop_bw_e                  target_q;
  logic        [       15:0] dwell_limit_q;
  logic signed [MetricW-1:0] lock_thr_q;
  logic signed [MetricW-1:0] flock_thr_q;
  logic        [  TimeW-1:0] time_q;
  logic                      sc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      cyc_q  <= '0;
      chan_q <= '0;
      cmd_q  <= '0;
    end else if (loop_i.valid) begin
      busy_q <= 1'b1;
      cyc_q  <= '0;
      chan_q <= loop_i.chan;
      cmd_q  <= cmd_i[loop_i.chan];
    end else if (busy_q) begin
      cyc_q  <= cyc_q + 1'b1;
      busy_q <= cyc_q != 6'(CycLast);
    end
  end

  always_ff @(posedge clk_i) begin
    if (loop_i.valid) begin
      re_q          <= loop_i.re;
      im_q          <= loop_i.im;
      target_q      <= cfg_i[loop_i.chan].loop.bw;
      dwell_limit_q <= cfg_i[loop_i.chan].loop.narrow_dwell;
      lock_thr_q    <= cfg_i[loop_i.chan].loop.lock_thr;
      flock_thr_q   <= cfg_i[loop_i.chan].loop.flock_thr;
      time_q        <= time_i;
      sc_q          <= cfg_i[loop_i.chan].modulation != ModPm;
    end
  end

  logic step;
  logic strobe;

  assign step   = busy_q;
  assign strobe = cmd_q.load || cmd_q.restore || cmd_q.step;

  // ===========================================================================
  // Per-channel loop state
  // ===========================================================================

  logic        [NumChan-1:0][ IntW-1:0] freq_q;
  logic        [NumChan-1:0][ IntW-1:0] rate_q;
  logic        [NumChan-1:0][ IntW-1:0] fs_q;
  logic        [NumChan-1:0][ IntW-1:0] rs_q;
  logic        [NumChan-1:0][ PsiW-1:0] psi_q;
  loop_mode_e  [NumChan-1:0]            mode_q;
  loop_bw_e    [NumChan-1:0]            bw_q;
  logic        [NumChan-1:0][     15:0] dwell_q;
  logic        [NumChan-1:0][TimeW-1:0] tick_time_q;

  // working copy of the channel, read at the start of its update
  logic signed [   IntW-1:0]            freq_w_q;
  logic signed [   IntW-1:0]            rate_w_q;
  logic signed [   IntW-1:0]            fs_w_q;
  logic signed [   IntW-1:0]            rs_w_q;
  logic signed [   PsiW-1:0]            psi_w_q;
  loop_mode_e                           mode_w_q;
  loop_bw_e                             bw_w_q;
  logic        [       15:0]            dwell_w_q;
  logic                                 entry_q;
  logic                                 pll_entry;

  assign pll_entry = is_pll(cmd_q.mode) && !is_pll(mode_q[chan_q]);

  always_ff @(posedge clk_i) begin
    if (step && cyc_q == CycStart) begin
      freq_w_q  <= freq_q[chan_q];
      rate_w_q  <= rate_q[chan_q];
      fs_w_q    <= fs_q[chan_q];
      rs_w_q    <= rs_q[chan_q];
      psi_w_q   <= psi_q[chan_q];
      mode_w_q  <= mode_q[chan_q];
      bw_w_q    <= bw_q[chan_q];
      dwell_w_q <= dwell_q[chan_q];
      entry_q   <= pll_entry;
    end
  end

  // ===========================================================================
  // Bandwidth control
  // ===========================================================================

  loop_bw_e        bw_floor;
  loop_bw_e        bw_new_q;
  logic     [15:0] dwell_new_q;
  logic     [15:0] dwell_next_q;
  logic     [15:0] settle_q;
  logic            reseed_q;

  assign bw_floor = (target_q > Bw300) ? target_q : Bw300;

  // Each step waits for the applied loop to settle, whatever the dwell. Only
  // the settle field of this lookup is used. The dwell counts ticks since the
  // applied code last changed in PLL or COSTAS, so a narrower command that
  // arrives late steps at once if the loop has already held long enough.
  /* verilator lint_off UNUSEDSIGNAL */
  shift_t dwell_least;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_cloop_shift_rom u_dwell_rom (
      .bw_i   (bw_w_q),
      .shift_o(dwell_least)
  );

  logic dwell_done;

  assign dwell_done = dwell_next_q >= dwell_limit_q && dwell_next_q >= settle_q;

  always_ff @(posedge clk_i) begin
    if (step && cyc_q == CycSetup) begin
      dwell_next_q <= (dwell_w_q == '1) ? dwell_w_q : dwell_w_q + 1'b1;
      settle_q     <= dwell_least.settle;
    end
    if (step && cyc_q == CycBw) begin
      reseed_q    <= 1'b0;
      dwell_new_q <= dwell_next_q;
      if (!is_pll(cmd_q.mode) || !is_pll(mode_w_q)) begin
        bw_new_q    <= bw_floor;
        dwell_new_q <= '0;
      end else if (target_q > bw_w_q) begin
        bw_new_q    <= target_q;
        dwell_new_q <= '0;
      end else if (target_q < bw_w_q) begin
        if (dwell_done) begin
          bw_new_q    <= loop_bw_e'(bw_w_q - 1'b1);
          reseed_q    <= !strobe;
          dwell_new_q <= '0;
        end else begin
          bw_new_q <= bw_w_q;
        end
      end else begin
        bw_new_q <= bw_w_q;
      end
    end
  end

  gain_t  gain;
  gain_t  gain_q;
  shift_t shift;
  // the settle field is taken from the dwell lookup instead
  /* verilator lint_off UNUSEDSIGNAL */
  shift_t shift_q;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_cloop_gain_rom u_gain_rom (
      .mode_i(cmd_q.mode),
      .bw_i  (bw_new_q),
      .gain_o(gain)
  );

  tg_cloop_shift_rom u_shift_rom (
      .bw_i   (bw_new_q),
      .shift_o(shift)
  );

  always_ff @(posedge clk_i) begin
    if (step && cyc_q == CycTable) begin
      gain_q  <= gain;
      shift_q <= shift;
    end
  end

  // ===========================================================================
  // Discriminators and lock detectors
  // ===========================================================================

  logic        [ BlockW-1:0]              block;
  logic signed [   ErrW-1:0]              err_pll;
  logic signed [   ErrW-1:0]              err_wide;
  logic signed [   ErrW-1:0]              err_narrow;
  logic                                   end8;
  logic                                   end32;
  logic        [NumChan-1:0]              freq_lock;
  logic        [NumChan-1:0]              phase_lock;
  logic        [NumChan-1:0][MetricW-1:0] lock_metric;
  logic        [NumChan-1:0][       15:0] phase_var;
  logic        [NumChan-1:0][       15:0] amplitude;

  tg_cloop_disc u_disc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .busy_i       (busy_q),
      .cyc_i        (cyc_q),
      .chan_i       (chan_q),
      .re_i         (re_q),
      .im_i         (im_q),
      .mode_i       (cmd_q.mode),
      .restart_i    (cmd_q.load),
      .lock_start_i (cmd_q.load || entry_q),
      .lock_shift_i (shift_q.lock),
      .lock_thr_i   (lock_thr_q),
      .flock_thr_i  (flock_thr_q),
      .block_o      (block),
      .err_pll_o    (err_pll),
      .err_wide_o   (err_wide),
      .err_narrow_o (err_narrow),
      .end8_o       (end8),
      .end32_o      (end32),
      .freq_lock_o  (freq_lock),
      .phase_lock_o (phase_lock),
      .lock_metric_o(lock_metric),
      .phase_var_o  (phase_var),
      .amplitude_o  (amplitude)
  );

  // ===========================================================================
  // Symbol-rate discriminators
  // ===========================================================================

  logic signed  [   ErrW-1:0]               err_sym;
  mod_e         [NumChan-1:0]               modulation;
  loop_mode_e   [NumChan-1:0]               cmd_mode;
  logic         [NumChan-1:0][ MetricW-1:0] sym_lock_thr;
  logic         [NumChan-1:0][ MetricW-1:0] sym_flock_thr;
  logic         [NumChan-1:0][SymRateW-1:0] sym_rate;
  logic         [NumChan-1:0][SymRateW-1:0] line_rate;
  logic         [NumChan-1:0]               sym_restart;
  logic         [NumChan-1:0]               sym_handover;
  logic         [NumChan-1:0]               sym_fresh;
  logic         [NumChan-1:0]               sym_ready;
  logic         [NumChan-1:0]               sym_lock_start;
  logic         [NumChan-1:0]               sym_freq_lock;
  logic         [NumChan-1:0]               sym_phase_lock;
  logic         [NumChan-1:0][ MetricW-1:0] sym_lock_metric;
  logic         [NumChan-1:0][        15:0] sym_phase_var;
  logic         [NumChan-1:0][        15:0] sym_amplitude;
  sym_contrib_t                             contrib;

  for (genvar c = 0; c < NumChan; c++) begin : g_sym_cfg
    assign modulation[c] = cfg_i[c].modulation;
    assign cmd_mode[c] = cmd_i[c].mode;
    assign sym_lock_thr[c] = cfg_i[c].loop.lock_thr;
    assign sym_flock_thr[c] = cfg_i[c].loop.flock_thr;
    assign sym_rate[c] = cfg_i[c].demod.sym_rate;
    assign line_rate[c] = cfg_i[c].acq.line_min_rate;
    assign sym_restart[c] = step && cyc_q == CycStart && cmd_q.load && chan_q == ChanW'(c);
    assign sym_lock_start[c] = step && cyc_q == CycStart && pll_entry && chan_q == ChanW'(c);
    assign sym_handover[c]   = step && cyc_q == CycStart && !cmd_q.load &&
        cmd_q.mode == LoopCostas && mode_q[chan_q] == LoopPll && chan_q == ChanW'(c);
    assign sym_fresh[c] = sym_restart[c] || sym_handover[c];
  end

  tg_cloop_sym u_sym (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sym_i        (sym_i),
      .demod_i      (demod_i),
      .mod_i        (modulation),
      .mode_i       (cmd_mode),
      .lock_thr_i   (sym_lock_thr),
      .flock_thr_i  (sym_flock_thr),
      .sym_rate_i   (sym_rate),
      .restart_i    (sym_fresh),
      .lock_start_i (sym_lock_start),
      .contrib_o    (contrib),
      .ready_o      (sym_ready),
      .freq_lock_o  (sym_freq_lock),
      .phase_lock_o (sym_phase_lock),
      .lock_metric_o(sym_lock_metric),
      .phase_var_o  (sym_phase_var)
  );

  tg_cloop_symerr u_symerr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .contrib_i  (contrib),
      .demod_i    (demod_i),
      .mod_i      (modulation),
      .sym_rate_i (sym_rate),
      .line_rate_i(line_rate),
      .restart_i  (sym_restart),
      .busy_i     (busy_q),
      .cyc_i      (cyc_q),
      .chan_i     (chan_q),
      .mode_i     (cmd_q.mode),
      .change_i   (cmd_q.mode != mode_w_q),
      .end8_i     (end8),
      .end32_i    (end32),
      .err_o      (err_sym),
      .amplitude_o(sym_amplitude)
  );

  // ===========================================================================
  // Coast memory
  // ===========================================================================

  logic signed [    IntW-1:0] hist_freq;
  logic signed [   RateW-1:0] hist_rate;
  logic        [     HistW:0] hist_count;
  logic                       hist_write;
  logic                       hist_clear;
  logic signed [   RateW-1:0] rm_rate_q;
  logic signed [      AgeW:0] rm_age_q;
  logic signed [    IntW-1:0] rm_freq_q;
  logic signed [RateW+AgeW:0] rm_prod;
  logic signed [    IntW-1:0] restore_freq_q;
  logic signed [    IntW-1:0] restore_rate_q;
  logic signed [    IntW-1:0] fs_new;
  logic signed [    IntW-1:0] rs_new;

  // With an empty ring the smoother values are used with zero age.
  always_ff @(posedge clk_i) begin
    if (step && cyc_q == CycRecall) begin
      if (hist_count == '0) begin
        rm_rate_q <= RateW'(rs_w_q >>> RateFracW);
        rm_age_q  <= '0;
        rm_freq_q <= fs_w_q;
      end else begin
        rm_rate_q <= hist_rate;
        rm_age_q  <= (AgeW + 1)'({hist_count - 1'b1, BlockW'(0)}) + (AgeW + 1)'(block) + 1'b1;
        rm_freq_q <= hist_freq;
      end
    end
    if (step && cyc_q == CycRestore) begin
      restore_freq_q <= add_sat(rm_freq_q, IntW'(rm_prod));
      restore_rate_q <= IntW'(rm_rate_q) <<< RateFracW;
    end
  end

  tg_mul #(
      .AW    (RateW),
      .BW    (AgeW + 1),
      .Stages(3)
  ) u_restore_mul (
      .clk_i(clk_i),
      .a_i  (rm_rate_q),
      .b_i  (rm_age_q),
      .p_o  (rm_prod)
  );

  assign hist_write = step && cyc_q == CycHist && block == '1 && !strobe;
  assign hist_clear = step && cyc_q == CycHist && (cmd_q.load || cmd_q.step);

  tg_cloop_hist u_hist (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .chan_i (chan_q),
      .load_i (step && cyc_q == CycStart),
      .pick_i (step && cyc_q == CycSetup),
      .write_i(hist_write),
      .clear_i(hist_clear),
      .freq_i (fs_new),
      .rate_i (RateW'(rs_new >>> RateFracW)),
      .freq_o (hist_freq),
      .rate_o (hist_rate),
      .count_o(hist_count)
  );

  // ===========================================================================
  // Loop filter, smoother and phase deviation
  // ===========================================================================

  logic signed [          IntW-1:0] rate_new;
  logic signed [          IntW-1:0] freq_new;
  logic        [IntW-FreqFracW-1:0] word;
  logic signed [          IntW-1:0] fs_next;
  logic signed [          IntW-1:0] rs_next;
  logic signed [          PsiW-1:0] psi_add;
  logic signed [          PsiW-1:0] psi_leak;

  tg_cloop_filt u_filt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (step),
      .cyc_i         (cyc_q),
      .cmd_i         (cmd_q),
      .strobe_i      (strobe),
      .reseed_i      (reseed_q),
      .sc_i          (sc_q),
      .gain_i        (gain_q),
      .smooth_i      (shift_q.smooth),
      .leak_i        (shift_q.leak),
      .err_pll_i     (err_pll),
      .err_sym_i     (err_sym),
      .err_wide_i    (err_wide),
      .err_narrow_i  (err_narrow),
      .end8_i        (end8),
      .end32_i       (end32),
      .freq_w_i      (freq_w_q),
      .rate_w_i      (rate_w_q),
      .fs_w_i        (fs_w_q),
      .rs_w_i        (rs_w_q),
      .psi_w_i       (psi_w_q),
      .restore_freq_i(restore_freq_q),
      .restore_rate_i(restore_rate_q),
      .freq_new_o    (freq_new),
      .rate_new_o    (rate_new),
      .word_o        (word),
      .fs_next_o     (fs_next),
      .rs_next_o     (rs_next),
      .fs_new_o      (fs_new),
      .rs_new_o      (rs_new),
      .psi_add_o     (psi_add),
      .psi_leak_o    (psi_leak)
  );

  // ===========================================================================
  // State write-back
  // ===========================================================================

  for (genvar c = 0; c < NumChan; c++) begin : g_state
    logic we;

    assign we = step && chan_q == ChanW'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        freq_q[c]      <= '0;
        rate_q[c]      <= '0;
        fs_q[c]        <= '0;
        rs_q[c]        <= '0;
        psi_q[c]       <= '0;
        mode_q[c]      <= LoopHold;
        bw_q[c]        <= Bw100;
        dwell_q[c]     <= '0;
        tick_time_q[c] <= '0;
      end else if (we) begin
        unique case (cyc_q)
          CycStart: tick_time_q[c] <= time_q;
          CycWord: begin
            freq_q[c]  <= freq_new;
            rate_q[c]  <= rate_new;
            mode_q[c]  <= cmd_q.mode;
            bw_q[c]    <= bw_new_q;
            dwell_q[c] <= dwell_new_q;
          end
          CycSmooth: begin
            fs_q[c] <= fs_next;
            rs_q[c] <= rs_next;
          end
          CycPsiLeak: begin
            if (strobe) begin
              psi_q[c] <= '0;
            end else begin
              psi_q[c] <= psi_add - psi_leak;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_o <= '0;
    end else begin
      nco_o.valid <= step && cyc_q == 6'(CycNco);
      if (step && cyc_q == 6'(CycNco)) begin
        nco_o.chan <= chan_q;
        nco_o.freq <= word;
      end
    end
  end

  // Indicator source per channel. After a switch from PLL to COSTAS the
  // carrier-path indicators are kept until the symbol filters, which restart
  // at the switch, have reached full length. The symbol indicators would
  // otherwise read unlocked for the first 256 symbols and drop TRACK.
  logic [NumChan-1:0] sc_mod_q;
  logic [NumChan-1:0] carry_q;
  logic [NumChan-1:0] use_sym;

  for (genvar c = 0; c < NumChan; c++) begin : g_source
    logic mode_we;

    assign mode_we = step && cyc_q == CycStart && chan_q == ChanW'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sc_mod_q[c] <= 1'b0;
        carry_q[c]  <= 1'b0;
      end else begin
        sc_mod_q[c] <= cfg_i[c].modulation != ModPm;
        if (sym_handover[c]) begin
          carry_q[c] <= 1'b1;
        end else if (mode_we && (cmd_q.load || cmd_q.mode != LoopCostas)) begin
          carry_q[c] <= 1'b0;
        end else if (sym_ready[c]) begin
          carry_q[c] <= 1'b0;
        end
      end
    end

    assign use_sym[c] = sc_mod_q[c] && !carry_q[c];
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_status
    assign status_o[c].mode        = mode_q[c];
    assign status_o[c].bw          = bw_q[c];
    assign status_o[c].freq_lock   = use_sym[c] ? sym_freq_lock[c] : freq_lock[c];
    assign status_o[c].phase_lock  = use_sym[c] ? sym_phase_lock[c] : phase_lock[c];
    assign status_o[c].freq        = freq_q[c];
    assign status_o[c].rate        = RateW'($signed(rate_q[c]) >>> RateFracW);
    assign status_o[c].lock_metric = use_sym[c] ? sym_lock_metric[c] : lock_metric[c];
    assign status_o[c].phase_var   = use_sym[c] ? sym_phase_var[c] : phase_var[c];
    assign status_o[c].phase_dev   = 16'($signed(psi_q[c]) >>> 16);
    assign status_o[c].amplitude   = sc_mod_q[c] ? sym_amplitude[c] : amplitude[c];
    assign status_o[c].t_tick      = tick_time_q[c];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_no_overlap, !(loop_i.valid && busy_q))
  `TG_ASSERT(a_one_strobe, !busy_q || $onehot0({cmd_q.load, cmd_q.restore, cmd_q.step}))
  `TG_ASSERT(a_nco_slot, !nco_o.valid || (busy_q && cyc_q == 6'(CycNco + 1)))
  `TG_ASSERT_KNOWN(a_nco_known, nco_o)
  `TG_ASSERT_KNOWN(a_status_known, status_o)

endmodule

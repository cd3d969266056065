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
  localparam logic [5:0] CycPsiLeak = 6'd26;
  localparam logic [5:0] CycHist = 6'd27;
  localparam logic [5:0] CycAdvance = 6'd27;
  localparam logic [5:0] CycRotate = 6'd28;

  // ===========================================================================
  // Channel select copies
  // ===========================================================================

  localparam int unsigned CmdW = $bits(loop_cmd_t);
  localparam int unsigned CopyCmd = 0;
  localparam int unsigned CopyCfg = 3;
  localparam int unsigned CopyLocal = 4;
  localparam int unsigned CopyDisc = 5;
  localparam int unsigned CopySymErr = 6;
  localparam int unsigned SelCopies = 9;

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

  logic                      step;
  logic                      strobe;

  assign step   = busy_q;
  assign strobe = cmd_q.load || cmd_q.restore || cmd_q.step;

  // The channels arrive in the fixed slot order, so the channel at the head
  // of the state bank is known before its sample. Its one-hot code is held
  // in copies, one per group of loads, kept apart by the flow.
  logic [    ChanW-1:0]              head_q;
  logic [SelCopies-1:0][NumChan-1:0] head_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (step && cyc_q == CycRotate) begin
      head_q <= head_q + 1'b1;
    end
  end

  for (genvar k = 0; k < SelCopies; k++) begin : g_head_sel
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_sel_q[k] <= NumChan'(1);
      end else if (step && cyc_q == CycRotate) begin
        head_sel_q[k] <= {head_sel_q[k][NumChan-2:0], head_sel_q[k][NumChan-1]};
      end
    end
  end

  logic [NumChan-1:0] serve;

  assign serve = head_sel_q[CopyLocal];

  // command and setting of the head channel
  typedef struct packed {
    loop_bw_e                  bw;
    logic [15:0]               dwell;
    logic signed [MetricW-1:0] lock_thr;
    logic signed [MetricW-1:0] flock_thr;
    logic                      sc;
  } cfg_pick_t;

  localparam int unsigned CfgW = $bits(cfg_pick_t);

  logic      [NumChan-1:0][CmdW-1:0] cmd_term;
  cfg_pick_t [NumChan-1:0]           cfg_term;
  logic      [   CmdW-1:0]           cmd_pick;
  cfg_pick_t                         cfg_pick;

  for (genvar c = 0; c < NumChan; c++) begin : g_pick_term
    assign cmd_term[c] = cmd_i[c];
    assign cfg_term[c] = '{
            bw: cfg_i[c].loop.bw,
            dwell: cfg_i[c].loop.narrow_dwell,
            lock_thr: cfg_i[c].loop.lock_thr,
            flock_thr: cfg_i[c].loop.flock_thr,
            sc: cfg_i[c].modulation != ModPm
        };
  end

  tg_cloop_pick #(
      .Width (CmdW),
      .Ways  (NumChan),
      .Copies(3)
  ) u_cmd_pick (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .term_i(cmd_term),
      .sel_i (head_sel_q[CopyCmd+:3]),
      .pick_o(cmd_pick)
  );

  tg_cloop_pick #(
      .Width (CfgW),
      .Ways  (NumChan),
      .Copies(1)
  ) u_cfg_pick (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .term_i(cfg_term),
      .sel_i (head_sel_q[CopyCfg]),
      .pick_o(cfg_pick)
  );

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
      cmd_q  <= loop_cmd_t'(cmd_pick);
    end else if (busy_q) begin
      cyc_q  <= cyc_q + 1'b1;
      busy_q <= cyc_q != 6'(CycLast);
    end
  end

  always_ff @(posedge clk_i) begin
    if (loop_i.valid) begin
      re_q          <= loop_i.re;
      im_q          <= loop_i.im;
      target_q      <= cfg_pick.bw;
      dwell_limit_q <= cfg_pick.dwell;
      lock_thr_q    <= cfg_pick.lock_thr;
      flock_thr_q   <= cfg_pick.flock_thr;
      time_q        <= time_i;
      sc_q          <= cfg_pick.sc;
    end
  end

  // ===========================================================================
  // Per-channel loop state
  // ===========================================================================

  // The head entry is the state of the channel in service. It is read in
  // place until the bank rotates at CycRotate, which stores the new state
  // at the tail.
  localparam loop_state_t StateInit = '{
      freq: '0,
      rate: '0,
      fs: '0,
      rs: '0,
      psi: '0,
      mode: LoopHold,
      bw: Bw100,
      dwell: '0
  };

  loop_state_t            head;
  loop_state_t            tail;
  logic signed [IntW-1:0] freq_w;
  logic signed [IntW-1:0] rate_w;
  logic signed [IntW-1:0] fs_w;
  logic signed [IntW-1:0] rs_w;
  logic signed [PsiW-1:0] psi_w;
  loop_mode_e             mode_w;
  loop_bw_e               bw_w;
  logic        [    15:0] dwell_w;
  logic                   entry_q;
  logic                   pll_entry;

  tg_cloop_bank #(
      .Width($bits(loop_state_t)),
      .Depth(NumChan),
      .Init (StateInit)
  ) u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(step && cyc_q == CycAdvance),
      .tail_i   (tail),
      .head_o   (head)
  );

  assign freq_w  = head.freq;
  assign rate_w  = head.rate;
  assign fs_w    = head.fs;
  assign rs_w    = head.rs;
  assign psi_w   = head.psi;
  assign mode_w  = head.mode;
  assign bw_w    = head.bw;
  assign dwell_w = head.dwell;

  assign pll_entry = is_pll(cmd_q.mode) && !is_pll(head.mode);

  always_ff @(posedge clk_i) begin
    if (step && cyc_q == CycStart) begin
      entry_q <= pll_entry;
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
      .bw_i   (bw_w),
      .shift_o(dwell_least)
  );

  logic dwell_done;

  assign dwell_done = dwell_next_q >= dwell_limit_q && dwell_next_q >= settle_q;

  always_ff @(posedge clk_i) begin
    if (step && cyc_q == CycSetup) begin
      dwell_next_q <= (dwell_w == '1) ? dwell_w : dwell_w + 1'b1;
      settle_q     <= dwell_least.settle;
    end
    if (step && cyc_q == CycBw) begin
      reseed_q    <= 1'b0;
      dwell_new_q <= dwell_next_q;
      if (!is_pll(cmd_q.mode) || !is_pll(mode_w)) begin
        bw_new_q    <= bw_floor;
        dwell_new_q <= '0;
      end else if (target_q > bw_w) begin
        bw_new_q    <= target_q;
        dwell_new_q <= '0;
      end else if (target_q < bw_w) begin
        if (dwell_done) begin
          bw_new_q    <= loop_bw_e'(bw_w - 1'b1);
          reseed_q    <= !strobe;
          dwell_new_q <= '0;
        end else begin
          bw_new_q <= bw_w;
        end
      end else begin
        bw_new_q <= bw_w;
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
      .sel_i        (head_sel_q[CopyDisc]),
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
    assign sym_restart[c] = step && cyc_q == CycStart && cmd_q.load && serve[c];
    assign sym_lock_start[c] = step && cyc_q == CycStart && pll_entry && serve[c];
    assign sym_handover[c]   = step && cyc_q == CycStart && !cmd_q.load &&
        cmd_q.mode == LoopCostas && head.mode == LoopPll && serve[c];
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
      .sel_i      (head_sel_q[CopySymErr+:3]),
      .mode_i     (cmd_q.mode),
      .change_i   (cmd_q.mode != mode_w),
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
        rm_rate_q <= RateW'(rs_w >>> RateFracW);
        rm_age_q  <= '0;
        rm_freq_q <= fs_w;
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
      .load_i   (step && cyc_q == CycStart),
      .pick_i   (step && cyc_q == CycSetup),
      .write_i  (hist_write),
      .clear_i  (hist_clear),
      .advance_i(step && cyc_q == CycAdvance),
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
      .freq_w_i      (freq_w),
      .rate_w_i      (rate_w),
      .fs_w_i        (fs_w),
      .rs_w_i        (rs_w),
      .psi_w_i       (psi_w),
      .restore_freq_i(restore_freq_q),
      .restore_rate_i(restore_rate_q),
      .freq_new_o    (freq_new),
      .rate_new_o    (rate_new),
      .word_o        (word),
      .fs_new_o      (fs_new),
      .rs_new_o      (rs_new),
      .psi_add_o     (psi_add),
      .psi_leak_o    (psi_leak)
  );

  // ===========================================================================
  // State write-back and status
  // ===========================================================================

  logic signed [PsiW-1:0] psi_new;

  assign psi_new = strobe ? '0 : psi_add - psi_leak;

  always_comb begin
    tail = '{
        freq: freq_new,
        rate: rate_new,
        fs: fs_new,
        rs: rs_new,
        psi: psi_new,
        mode: cmd_q.mode,
        bw: bw_new_q,
        dwell: dwell_new_q
    };
  end

  loop_mode_e  [NumChan-1:0]            mode_q;
  loop_bw_e    [NumChan-1:0]            bw_q;
  logic signed [NumChan-1:0][FreqW-1:0] freq_q;
  logic signed [NumChan-1:0][RateW-1:0] rate_q;
  logic signed [NumChan-1:0][     15:0] dev_q;
  logic        [NumChan-1:0][TimeW-1:0] tick_time_q;

  for (genvar c = 0; c < NumChan; c++) begin : g_status_q
    logic we;

    assign we = step && serve[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode_q[c]      <= LoopHold;
        bw_q[c]        <= Bw100;
        freq_q[c]      <= '0;
        rate_q[c]      <= '0;
        dev_q[c]       <= '0;
        tick_time_q[c] <= '0;
      end else if (we) begin
        unique case (cyc_q)
          CycStart:   tick_time_q[c] <= time_q;
          CycWord: begin
            mode_q[c] <= cmd_q.mode;
            bw_q[c]   <= bw_new_q;
            freq_q[c] <= FreqW'(freq_new);
            rate_q[c] <= RateW'(rate_new >>> RateFracW);
          end
          CycPsiLeak: dev_q[c] <= 16'(psi_new >>> 16);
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

    assign mode_we = step && cyc_q == CycStart && serve[c];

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
    assign status_o[c].rate        = rate_q[c];
    assign status_o[c].lock_metric = use_sym[c] ? sym_lock_metric[c] : lock_metric[c];
    assign status_o[c].phase_var   = use_sym[c] ? sym_phase_var[c] : phase_var[c];
    assign status_o[c].phase_dev   = dev_q[c];
    assign status_o[c].amplitude   = sc_mod_q[c] ? sym_amplitude[c] : amplitude[c];
    assign status_o[c].t_tick      = tick_time_q[c];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TG_ASSERT(a_no_overlap, !(loop_i.valid && busy_q))
  `TG_ASSERT(a_slot_order, !loop_i.valid || loop_i.chan == head_q)
  `TG_ASSERT(a_head_copy, !(busy_q && cyc_q <= CycRotate) || serve == NumChan'(1) << chan_q)
  `TG_ASSERT(a_one_strobe, !busy_q || $onehot0({cmd_q.load, cmd_q.restore, cmd_q.step}))
  `TG_ASSERT(a_nco_slot, !nco_o.valid || (busy_q && cyc_q == 6'(CycNco + 1)))
  `TG_ASSERT_KNOWN(a_nco_known, nco_o)
  `TG_ASSERT_KNOWN(a_status_known, status_o)

endmodule

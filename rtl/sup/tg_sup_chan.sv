// -----------------------------------------------------------------------------
// tg_sup_chan.sv : supervisor state machine of one channel
// -----------------------------------------------------------------------------

module tg_sup_chan
  import tg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      tick_i,
    // the acquisition fields are read by tg_acq and tg_sup_band
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_cfg_t                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // the status and result structs carry fields for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input loop_status_t              loop_i,
    input logic                      grant_i,
    input logic                      result_valid_i,
    input acq_result_t               result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [TimeW-1:0] time_i,
    // timing lock and symbol amplitude only
    /* verilator lint_off UNUSEDSIGNAL */
    input demod_status_t             demod_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                       band_step_i,
    input logic signed [NcoFreqW-1:0] band_centre_i,
    input logic                       partner_near_i,

    input logic                    false_lock_i,
    input logic        [      7:0] fit_code_i,
    input logic signed [FreqW-1:0] fit_step_i,

    input  logic [15:0]       event_ack_i,
    output logic [15:0]       event_pending_o,
    output logic [15:0][15:0] event_arg_o,

    output loop_cmd_t         cmd_o,
    output acq_req_t          acq_req_o,
    output claim_t            claim_o,
    output power_law_e        power_law_o,
    output sup_state_e        state_o,
    output logic              sbt_eligible_o,
    output logic       [15:0] slips_o,
    output logic       [15:0] false_locks_o
);

  `include "tg_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam logic [1:0] CentreWait = 2'd2;

  // The power filters of the loop hold the old carrier for a few time
  // constants, so a return from COAST waits until the power test has failed
  // once or this many ticks have passed.
  localparam logic [TickW-1:0] CoastGuard = TickW'(8192);

  localparam int unsigned StageW = TickW;

  typedef enum logic [1:0] {
    PullWide   = 2'd0,
    PullNarrow = 2'd1,
    PullPhase  = 2'd2
  } pull_e;

  // ===========================================================================
  // Derived configuration
  // ===========================================================================

  logic       [       7:0] lc;
  logic                    psk;
  loop_mode_e              phase_mode;
  logic       [StageW-1:0] phase_limit;
  logic       [StageW-1:0] wide_min;
  logic       [StageW-1:0] narrow_min;

  tg_sup_chan_cfg u_cfg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .lc_o         (lc),
      .psk_o        (psk),
      .phase_mode_o (phase_mode),
      .phase_limit_o(phase_limit),
      .wide_min_o   (wide_min),
      .narrow_min_o (narrow_min),
      .power_law_o  (power_law_o)
  );

  // ===========================================================================
  // Detection extrapolation
  // ===========================================================================

  logic                    ext_busy_q;
  logic                    ext_done;
  logic        [FreqW-1:0] ext_sum_q;
  logic signed [RateW-1:0] ext_rate_q;
  logic                    ext_start;
  logic                    result_take;

  tg_sup_ext u_ext (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(cfg_i.enable),
      .take_i  (result_take),
      .start_i (ext_start),
      .result_i(result_i),
      .time_i  (time_i),
      .busy_o  (ext_busy_q),
      .done_o  (ext_done),
      .freq_o  (ext_sum_q),
      .rate_o  (ext_rate_q)
  );

  // ===========================================================================
  // Setting generation
  // ===========================================================================

  // Results, extrapolations and verdicts count only under the generation
  // they were made for. renewed marks the first cycle of a new generation.
  logic [GenW-1:0] gen_q;
  logic [GenW-1:0] ext_gen_q;
  logic [GenW-1:0] look_gen_q;
  logic            renewed;
  logic            result_current;
  logic            ext_current;
  logic            verdict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q     <= '0;
      ext_gen_q <= '0;
    end else begin
      gen_q <= cfg_i.gen;
      if (ext_start) begin
        ext_gen_q <= cfg_i.gen;
      end
    end
  end

  assign renewed        = cfg_i.gen != gen_q;
  assign result_current = result_valid_i && result_i.gen == cfg_i.gen;
  assign result_take    = result_current;
  assign ext_current    = ext_done && ext_gen_q == cfg_i.gen;

  // The verdict registered in the cycle a new generation arrives comes from a
  // test of the old setting. Later ones cannot, because sbt_eligible_o falls
  // in that cycle and aborts any test of the channel.
  assign verdict        = false_lock_i && !renewed;

  // ===========================================================================
  // State
  // ===========================================================================

  sup_state_e                 state_q;
  pull_e                      pull_q;
  logic        [         4:0] block_q;
  logic        [   TickW-1:0] timer_q;
  logic        [         7:0] good_q;
  logic        [         7:0] bad_q;
  logic        [         7:0] miss_q;
  logic        [  StageW-1:0] stage_q;
  logic                       reacq_q;
  logic        [         1:0] centre_wait_q;
  logic                       look_q;
  logic                       granted_q;
  mod_e                       mod_q;
  logic signed [NcoFreqW-1:0] centre_q;
  logic        [        15:0] ref_amp_q;

  logic                       update;
  logic                       acq_mine;
  logic                       timed_out;
  logic        [   TickW-1:0] limit;

  assign update   = tick_i && block_q == 5'd31;
  assign acq_mine = result_current && state_q == SupSearch;

  always_comb begin
    unique case (state_q)
      SupSearch: limit = cfg_i.acq.search_timeout;
      SupPullIn: limit = cfg_i.loop.pullin_timeout;
      SupCoast:  limit = cfg_i.loop.coast_timeout;
      default:   limit = '0;
    endcase
  end

  assign timed_out = tick_i && limit != '0 && timer_q + 1'b1 >= limit;

  // run of lock updates, saturating
  function automatic logic [7:0] count_up(input logic [7:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  function automatic logic reached(input logic [7:0] count, input logic [7:0] target);
    return {1'b0, count} + 9'd1 >= {1'b0, target};
  endfunction

  // ===========================================================================
  // Events
  // ===========================================================================

  logic [15:0]       raise;
  logic [15:0][15:0] raise_arg;
  logic [15:0]       raise_all;
  logic [15:0][15:0] raise_all_arg;
  logic [15:0]       pending_q;
  logic [15:0][15:0] arg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      arg_q     <= '0;
    end else if (!cfg_i.enable) begin
      // the transition to IDLE is still reported, every other event is dropped
      for (int e = 0; e < 16; e++) begin
        if (e == int'(EvState) && state_q != SupIdle) begin
          pending_q[e] <= 1'b1;
          arg_q[e]     <= state_arg(state_q, SupIdle);
        end else if (e != int'(EvState) || event_ack_i[e]) begin
          pending_q[e] <= 1'b0;
        end
      end
    end else begin
      for (int e = 0; e < 16; e++) begin
        if (raise_all[e]) begin
          pending_q[e] <= 1'b1;
          arg_q[e]     <= raise_all_arg[e];
        end else if (event_ack_i[e]) begin
          pending_q[e] <= 1'b0;
        end
      end
    end
  end

  assign event_pending_o = pending_q;
  assign event_arg_o     = arg_q;

  // ===========================================================================
  // Transitions
  // ===========================================================================

  sup_state_e        state_d;
  pull_e             pull_d;
  loop_cmd_t         cmd_d;
  logic       [ 7:0] good_d;
  logic       [ 7:0] bad_d;
  logic       [ 7:0] miss_d;
  logic              reacq_d;
  logic       [ 1:0] centre_wait_d;
  logic              faded_d;
  logic              faded_q;
  logic       [15:0] false_locks_d;

  loop_cmd_t         cmd_q;
  logic       [15:0] false_locks_q;

  // loads the NCO at the nominal word with zero rate
  function automatic loop_cmd_t park(input loop_cmd_t cmd, input logic signed [NcoFreqW-1:0] word);
    loop_cmd_t c;
    c         = cmd;
    c.mode    = LoopHold;
    c.load    = 1'b1;
    c.restore = 1'b0;
    c.step    = 1'b0;
    c.freq    = {word, {FreqFracW{1'b0}}};
    c.rate    = '0;
    return c;
  endfunction

  // loop mode of a PULL_IN sub-mode
  function automatic loop_mode_e pull_mode(input pull_e pull, input mod_e modulation);
    unique case (pull)
      PullWide:   return LoopFllWide;
      PullNarrow: return LoopFllNarrow;
      default:    return (modulation == ModPm) ? LoopPll : LoopCostas;
    endcase
  endfunction

  function automatic logic [15:0] state_arg(input sup_state_e from, input sup_state_e to);
    return {10'd0, from, to};
  endfunction

  // The wide FLL's 8-tick blocks pass a carrier a few kHz away almost
  // unattenuated, so with another channel's nominal that close the loop would
  // settle between the two carriers. FLL_NARROW stands in for FLL_WIDE there,
  // because its 32-tick blocks suppress a carrier near the block rate.
  logic near_pm;
  pull_e first_pull;
  loop_mode_e first_mode;

  assign near_pm    = partner_near_i && !psk;
  assign first_pull = near_pm ? PullNarrow : PullWide;
  assign first_mode = near_pm ? LoopFllNarrow : LoopFllWide;

  // TRACK is entered and held on the same indicator
  logic locked;

  assign locked = loop_i.phase_lock && loop_i.freq_lock;

  // The FLLs of the suppressed-carrier modes work on symbols, so their stages
  // hold only while symbol timing is locked.
  logic fll_hold;

  assign fll_hold = loop_i.freq_lock && (!psk || demod_i.timing_lock);

  // carrier present: amplitude at least 3/4 of the last locked value, from
  // the symbol amplitude in the suppressed-carrier modes
  logic [15:0] amp_now;
  logic        power_ok;

  assign amp_now  = psk ? demod_i.amp : loop_i.amplitude;
  assign power_ok = {amp_now, 2'b00} >= {2'b00, ref_amp_q} + {1'b0, ref_amp_q, 1'b0};

  // modulation committed in this cycle, taken silently in IDLE where the
  // channel has just been enabled
  logic commit;

  assign commit = cfg_i.modulation != mod_q && state_q != SupIdle;

  always_comb begin
    state_d       = state_q;
    pull_d        = pull_q;
    cmd_d         = cmd_q;
    good_d        = good_q;
    bad_d         = bad_q;
    miss_d        = miss_q;
    reacq_d       = reacq_q;
    centre_wait_d = centre_wait_q;
    faded_d       = faded_q;
    false_locks_d = false_locks_q;
    ext_start     = 1'b0;
    raise         = '0;
    raise_arg     = '0;

    // strobes seen by the loop at this tick
    if (tick_i) begin
      cmd_d.load    = 1'b0;
      cmd_d.restore = 1'b0;
      cmd_d.step    = 1'b0;
      if (centre_wait_q != '0) begin
        centre_wait_d = centre_wait_q - 1'b1;
      end
    end

    // The new modulation reaches tg_cloop at the tick after the commit, so
    // the mode is switched in the cycle after the commit to arrive with it.
    if (commit) begin
      raise[EvCommit]     = 1'b1;
      raise_arg[EvCommit] = {12'd0, mod_q, cfg_i.modulation};
      if (state_q == SupTrack || (state_q == SupPullIn && pull_q == PullPhase)) begin
        cmd_d.mode = phase_mode;
      end
    end

    unique case (state_q)
      SupIdle: begin
        if (tick_i) begin
          state_d       = SupSearch;
          cmd_d         = park(cmd_d, cfg_i.nominal);
          centre_wait_d = CentreWait;
          reacq_d       = 1'b0;
        end
      end

      SupSearch: begin
        if (renewed) begin
          cmd_d         = park(cmd_d, cfg_i.nominal);
          centre_wait_d = CentreWait;
        end else if (acq_mine && result_i.kind == AcqRecentre) begin
          cmd_d         = park(cmd_d, NcoFreqW'(result_i.freq >>> FreqFracW));
          centre_wait_d = CentreWait;
        end else if (acq_mine && result_i.kind == AcqNone && band_step_i) begin
          cmd_d         = park(cmd_d, band_centre_i);
          centre_wait_d = CentreWait;
        end else if (acq_mine && result_i.kind == AcqDetect) begin
          ext_start = 1'b1;
        end
        if (ext_current && !renewed) begin
          state_d    = SupPullIn;
          pull_d     = first_pull;
          good_d     = '0;
          miss_d     = '0;
          cmd_d.mode = first_mode;
          cmd_d.load = 1'b1;
          cmd_d.freq = ext_sum_q;
          cmd_d.rate = ext_rate_q;
        end else if (timed_out) begin
          raise[EvAcqTimeout] = 1'b1;
        end
      end

      SupPullIn: begin
        if (timed_out) begin
          state_d       = SupSearch;
          cmd_d         = park(cmd_d, cfg_i.nominal);
          centre_wait_d = CentreWait;
          reacq_d       = 1'b1;
        end else if (update) begin
          miss_d = fll_hold ? '0 : count_up(miss_q);
          unique case (pull_q)
            PullWide: begin
              good_d = fll_hold ? count_up(good_q) : '0;
              if (fll_hold && reached(good_q, lc) && stage_q >= wide_min) begin
                good_d     = '0;
                miss_d     = '0;
                pull_d     = PullNarrow;
                cmd_d.mode = LoopFllNarrow;
              end
            end
            PullNarrow: begin
              good_d = fll_hold ? count_up(good_q) : '0;
              if (!fll_hold && reached(miss_q, lc) && !near_pm) begin
                miss_d     = '0;
                pull_d     = PullWide;
                cmd_d.mode = LoopFllWide;
              end else if (fll_hold && reached(good_q, lc) && stage_q >= narrow_min) begin
                good_d     = '0;
                pull_d     = PullPhase;
                cmd_d.mode = phase_mode;
              end
            end
            default: begin
              good_d = locked ? count_up(good_q) : '0;
              if (locked && reached(good_q, lc)) begin
                state_d         = SupTrack;
                bad_d           = '0;
                cmd_d.step      = 1'b1;
                cmd_d.step_freq = '0;
              end else if ((!fll_hold && reached(miss_q, lc)) || stage_q >= phase_limit) begin
                good_d     = '0;
                miss_d     = '0;
                pull_d     = first_pull;
                cmd_d.mode = first_mode;
              end
            end
          endcase
        end
      end

      SupTrack: begin
        if (update && !(loop_i.phase_lock && loop_i.freq_lock)) begin
          bad_d = bad_q + 1'b1;
          if (bad_q + 1'b1 >= lc) begin
            state_d               = SupCoast;
            faded_d               = 1'b0;
            cmd_d.mode            = LoopHold;
            cmd_d.restore         = 1'b1;
            raise[EvLockLoss]     = 1'b1;
            raise_arg[EvLockLoss] = {14'd0, loop_i.freq_lock, loop_i.phase_lock};
          end
        end else if (update) begin
          bad_d = '0;
        end
        if (state_d == SupTrack && verdict) begin
          state_d                = SupPullIn;
          pull_d                 = PullNarrow;
          good_d                 = '0;
          miss_d                 = '0;
          cmd_d.mode             = LoopFllNarrow;
          cmd_d.step             = 1'b1;
          cmd_d.step_freq        = fit_step_i;
          raise[EvFalseLock]     = 1'b1;
          raise_arg[EvFalseLock] = {8'd0, fit_code_i};
          if (false_locks_q != '1) begin
            false_locks_d = false_locks_q + 1'b1;
          end
        end
      end

      SupCoast: begin
        if (timed_out) begin
          state_d       = SupSearch;
          cmd_d         = park(cmd_d, cfg_i.nominal);
          centre_wait_d = CentreWait;
          reacq_d       = 1'b1;
        end else if (update) begin
          good_d = power_ok ? good_q + 1'b1 : '0;
          if (!power_ok) begin
            faded_d = 1'b1;
          end
          if (power_ok && good_q + 1'b1 >= lc && (faded_q || timer_q >= CoastGuard)) begin
            state_d    = SupPullIn;
            pull_d     = PullNarrow;
            good_d     = '0;
            miss_d     = '0;
            cmd_d.mode = LoopFllNarrow;
          end
        end
      end

      default: begin
        state_d = SupIdle;
      end
    endcase

    if (state_d != state_q) begin
      raise[EvState]     = 1'b1;
      raise_arg[EvState] = state_arg(state_q, state_d);
    end
  end

  // ===========================================================================
  // Cycle slips
  // ===========================================================================

  logic slip;
  logic slip_positive;

  tg_sup_chan_slip u_slip (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (cfg_i.enable),
      .tick_i      (tick_i),
      .track_i     (state_q == SupTrack && state_d == SupTrack),
      .commit_i    (commit),
      .seed_i      (cmd_q.load || cmd_q.restore),
      .bw_i        (loop_i.bw),
      .modulation_i(cfg_i.modulation),
      .phase_dev_i (loop_i.phase_dev),
      .phase_lock_i(loop_i.phase_lock),
      .slip_o      (slip),
      .positive_o  (slip_positive),
      .slips_o     (slips_o)
  );

  always_comb begin
    raise_all     = raise;
    raise_all_arg = raise_arg;
    if (slip) begin
      raise_all[EvSlip]     = 1'b1;
      raise_all_arg[EvSlip] = {15'd0, slip_positive};
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SupIdle;
      pull_q        <= PullWide;
      block_q       <= '0;
      timer_q       <= '0;
      good_q        <= '0;
      bad_q         <= '0;
      miss_q        <= '0;
      stage_q       <= '0;
      reacq_q       <= 1'b0;
      centre_wait_q <= '0;
      faded_q       <= 1'b0;
      mod_q         <= ModPm;
      cmd_q         <= '0;
      false_locks_q <= '0;
    end else if (!cfg_i.enable) begin
      state_q       <= SupIdle;
      pull_q        <= PullWide;
      timer_q       <= '0;
      good_q        <= '0;
      bad_q         <= '0;
      miss_q        <= '0;
      stage_q       <= '0;
      reacq_q       <= 1'b0;
      centre_wait_q <= '0;
      faded_q       <= 1'b0;
      mod_q         <= cfg_i.modulation;
      cmd_q         <= park('0, cfg_i.nominal);
      cmd_q.load    <= 1'b0;
      if (tick_i) begin
        block_q <= block_q + 1'b1;
      end
    end else begin
      state_q       <= state_d;
      pull_q        <= pull_d;
      good_q        <= good_d;
      bad_q         <= (state_d == SupTrack) ? bad_d : '0;
      miss_q        <= (state_d == SupPullIn) ? miss_d : '0;
      mod_q         <= cfg_i.modulation;
      reacq_q       <= reacq_d;
      centre_wait_q <= centre_wait_d;
      faded_q       <= faded_d;
      cmd_q         <= cmd_d;
      false_locks_q <= false_locks_d;
      if (tick_i) begin
        block_q <= block_q + 1'b1;
      end
      if (state_d != state_q || pull_d != pull_q) begin
        stage_q <= '0;
      end else if (tick_i && stage_q != '1) begin
        stage_q <= stage_q + 1'b1;
      end
      if (state_d != state_q) begin
        timer_q <= '0;
      end else if (tick_i && timed_out) begin
        timer_q <= '0;
      end else if (tick_i && timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Carrier power reference
  // ===========================================================================

  // amplitude at the last TRACK update with the lock indicator high
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_amp_q <= '0;
    end else if (!cfg_i.enable) begin
      ref_amp_q <= '0;
    end else if (update && state_q == SupTrack && locked) begin
      ref_amp_q <= amp_now;
    end
  end

  // ===========================================================================
  // Look requests
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q     <= 1'b0;
      granted_q  <= 1'b0;
      look_gen_q <= '0;
      centre_q   <= '0;
    end else begin
      if (result_current || renewed || state_d != SupSearch || !cfg_i.enable) begin
        look_q <= 1'b0;
      end else if (!look_q && centre_wait_d == '0 && !ext_busy_q && !ext_start) begin
        look_q     <= 1'b1;
        look_gen_q <= cfg_i.gen;
        centre_q   <= cmd_q.freq[FreqW-1:FreqFracW];
      end
      if (result_valid_i || renewed || !cfg_i.enable) begin
        granted_q <= 1'b0;
      end else if (grant_i) begin
        granted_q <= 1'b1;
      end
    end
  end

  assign acq_req_o.pending   = look_q;
  assign acq_req_o.reacq     = reacq_q;
  assign acq_req_o.centre    = centre_q;
  assign acq_req_o.power_law = power_law_o;
  assign acq_req_o.gen       = look_gen_q;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic signed [NcoFreqW-1:0] claim_freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_freq_q <= '0;
    end else begin
      claim_freq_q <= loop_i.freq[FreqW-1:FreqFracW];
    end
  end

  assign cmd_o          = cmd_q;
  assign state_o        = state_q;
  assign false_locks_o  = false_locks_q;
  assign claim_o.valid  = state_q == SupPullIn || state_q == SupTrack || state_q == SupCoast;
  assign claim_o.freq   = claim_freq_q;
  assign sbt_eligible_o = state_q == SupTrack && !psk && cfg_i.tone.enable != '0 && !renewed;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Consecutive lock updates with the indicator low while in TRACK, counted
  // from the ports' view for the exit bound.
  logic [8:0] low_run_q;

  // The counts are bounded by the lock count of the last update, because a
  // commit can lower lock_count between updates. The proof holds lock_count
  // constant, so it takes lc itself.
  logic [7:0] lc_used;

`ifdef FORMAL
  assign lc_used = lc;
`else
  logic [7:0] lc_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lc_used_q <= '1;
    end else if (update) begin
      lc_used_q <= lc;
    end
  end

  assign lc_used = lc_used_q;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_run_q <= '0;
    end else if (state_q != SupTrack || !cfg_i.enable) begin
      low_run_q <= '0;
    end else if (update) begin
      low_run_q <= (loop_i.phase_lock && loop_i.freq_lock) ? '0 : low_run_q + 1'b1;
    end
  end

  `TG_ASSERT(a_exit_count, low_run_q <= 9'(lc_used))
  `TG_ASSERT(a_exit_bound, low_run_q < 9'(lc_used) || state_q != SupTrack)
  `TG_ASSERT(a_exit_match, state_q != SupTrack || 9'(bad_q) == low_run_q)
`endif

`ifndef FORMAL
  // the extrapolation holds the operands of one result
  `TG_ASSERT(a_one_result_in_ext, !(ext_busy_q && result_current))
  `TG_ASSERT(a_one_strobe, $onehot0({cmd_q.load, cmd_q.restore, cmd_q.step}))
  `TG_ASSERT(a_pull_mode, state_q != SupPullIn || cmd_q.mode == pull_mode(pull_q, mod_q))
  `TG_ASSERT(a_track_mode, state_q != SupTrack || cmd_q.mode == pull_mode(PullPhase, mod_q))
  `TG_ASSERT_KNOWN(a_state_known, state_q)
`endif
  `TG_ASSERT(a_pending_search, !look_q || state_q == SupSearch)
  `TG_ASSERT(a_no_load_in_look,
             !(granted_q && !result_valid_i && !renewed && cmd_d.load && !cmd_q.load))
  `TG_ASSERT(a_request_gen, !look_q || renewed || look_gen_q == cfg_i.gen)
  `TG_ASSERT(a_track_bound, state_q != SupTrack || bad_q < lc_used)
  `TG_ASSERT(a_event_overrun, (raise_all & pending_q & ~event_ack_i) == '0)

endmodule

// -----------------------------------------------------------------------------
// tb_backend_stale.svh : commits over running looks and sideband tests
// -----------------------------------------------------------------------------

// ===========================================================================
// Case state
// ===========================================================================

typedef enum int {
  StaleNone,
  StaleRetune,
  StaleTone,
  StaleNominal,
  StaleLook
} stale_kind_e;

localparam real StaleRetuneHz = 40.0e3;  // nominal moved by the retune
localparam real StaleToneHz = 104.0e3;  // tone 0 after the tone commit
localparam real StaleLookJumpHz = 120.0e3;  // carrier moved with the look retune
localparam longint StaleSoftResetCycles = 1100;  // disable to enable
localparam longint StaleLookCycles = 4096 * 128;  // one look of one frame
localparam longint StaleWindowCycles = 2_333_333;  // sideband test window, 25 ms
localparam longint StaleFitCycles = 100_000;  // longest fit

// The first test of a channel that enters TRACK alone starts with that entry
// and integrates for 2,333,328 cycles (25 ms). In a run with the commit 25.3
// ms after the entry, the false-lock step of that test came 2,334,952 cycles
// after the entry. A tone commit 400 cycles before the step falls between the
// end of the window and the step. A disable 1500 cycles before it is followed
// by the enable 1100 cycles later, so the verdict would reach the new setting.
localparam longint StaleToneInFitCycles = 2_334_552;
localparam longint StaleRetuneInFitCycles = 2_333_452;
localparam longint StaleRetuneInWindowCycles = 1_120_000;  // 12 ms into the window

// The look retune comes after the third look of a lone channel, once the
// fourth look has captured its frame and while it is transformed. Its result
// would be the detection, which comes about 68,000 cycles after the capture.
localparam int StaleLookAfter = 3;
localparam longint StaleLookInTransformCycles = StaleLookCycles + 24_000;

stale_kind_e stale_kind[NumChan];
real stale_after_s[NumChan];  // after the force, or after TRACK
bit stale_from_track[NumChan];  // timed from the first TRACK entry after the force
longint stale_track_at[NumChan];
longint stale_disable_at[NumChan];
longint stale_enable_at[NumChan];
longint stale_decide_at[NumChan];
longint stale_on_carrier[NumChan];
longint stale_look_at[NumChan];
int stale_looks[NumChan];
bit stale_done[NumChan];
real stale_forced_hz[NumChan];
real stale_jump_hz[NumChan];
bit stale_jump_due[NumChan];
real stale_hold_s;  // on the carrier after the decision, 0 none
real stale_watch_s;  // after a tone commit
bit stale_commit;  // 0 leaves the commit out
int stale_fd;

// ===========================================================================
// Setup
// ===========================================================================

function automatic void stale_defaults();
  stale_fd = 0;
  for (int c = 0; c < NumChan; c++) begin
    stale_kind[c]       = StaleNone;
    stale_after_s[c]    = -1.0;
    stale_from_track[c] = 1'b0;
  end
endfunction

function automatic void stale_open(real hold_s, real watch_s);
  stale_hold_s  = tb_real_arg("stale_hold_ms", hold_s * 1.0e3) * 1.0e-3;
  stale_watch_s = tb_real_arg("stale_watch_ms", watch_s * 1.0e3) * 1.0e-3;
  stale_commit  = tb_int_arg("stale_commit", 1) != 0;
  stale_fd      = $fopen({dir, "/stale.txt"}, "w");
  $fdisplay(stale_fd, "form %0d %0d %0d", longint'(stale_hold_s * Fs),
            longint'(stale_watch_s * Fs), stale_commit);
endfunction

// Channel 0 alone, forced in PULL_IN onto the upper sideband of one tone of
// 1.4 rad at 60 dB-Hz, so that it enters TRACK on that line and its first test
// starts at once. A lock count of 4 shortens the pull-in, which is most of the
// run.
function automatic void stale_lone_forced(tb_random rng);
  for (int c = 0; c < NumChan; c++) begin
    bad_tones(c, 1'b0, 1.4);
    signal[c].cn0_db = 60.0;
    pm_doppler(rng, c, 60.0e3, 10.0e3);
    cfg[c].loop.lock_count = 8'd4;
  end
  bad_force_state[0]   = SupPullIn;
  bad_force_after_s[0] = 0.004;
  bad_force_n[0][0]    = 1;
  stale_from_track[0]  = 1'b1;
endfunction

// Returns 1 when the case is known here and sets it up.
function automatic bit configure_stale(string name, tb_random rng, inout real run_ms);
  case (name)
    // A forced lock in TRACK on the upper or lower sideband of one tone of
    // 1.4 rad at 60 dB-Hz. Channels 0 and 1 are disabled, retuned and enabled
    // again 6 and 14 ms after the force, while the sideband test of the forced
    // line runs. Channels 2 and 3 take a commit of tone 0 at 104 kHz 8 and 18
    // ms after the force.
    "stale": begin
      run_ms      = 400.0;
      case_k_log2 = 0;
      for (int c = 0; c < NumChan; c++) begin
        bad_tones(c, 1'b0, 1.4);
        signal[c].cn0_db       = 60.0;
        cfg[c].loop.sbt_window = 16'(ShortSbtTicks);
        pm_doppler(rng, c, 60.0e3, 10.0e3);
        bad_force_state[c]   = SupTrack;
        bad_force_after_s[c] = 0.01;
        bad_force_n[c][0]    = c % 2 == 0 ? 1 : -1;
        stale_kind[c]        = c < 2 ? StaleRetune : StaleTone;
      end
      stale_after_s = '{0.006, 0.014, 0.008, 0.018};
      stale_open(0.03, 0.08);
    end
    // The lone forced channel is disabled, retuned and enabled while its
    // first test integrates, or retuned there without a disable, or disabled
    // and enabled inside the fit of that test, or it takes tone 0 at 104 kHz
    // inside that fit.
    "stale_window": begin
      run_ms      = 400.0;
      case_k_log2 = 0;
      stale_lone_forced(rng);
      stale_kind[0]    = StaleRetune;
      stale_after_s[0] = real'(StaleRetuneInWindowCycles) / Fs;
      stale_open(0.0, 0.0);
    end
    "stale_nominal": begin
      run_ms      = 400.0;
      case_k_log2 = 0;
      stale_lone_forced(rng);
      stale_kind[0]    = StaleNominal;
      stale_after_s[0] = real'(StaleRetuneInWindowCycles) / Fs;
      stale_open(0.0, 0.0);
    end
    "stale_fit_retune", "stale_fit_tone": begin
      run_ms      = 400.0;
      case_k_log2 = 0;
      stale_lone_forced(rng);
      stale_kind[0] = name == "stale_fit_retune" ? StaleRetune : StaleTone;
      stale_after_s[0]     = real'(name == "stale_fit_retune" ? StaleRetuneInFitCycles :
                                   StaleToneInFitCycles) / Fs;
      stale_open(0.0, 0.002);
    end
    // Channel 0 alone on a carrier at 60 dB-Hz with no tone. While its fourth
    // look is transformed, the nominal moves by 40 kHz and the carrier by
    // 120 kHz, without a disable.
    "stale_look": begin
      run_ms      = 100.0;
      case_k_log2 = 0;
      for (int c = 0; c < NumChan; c++) begin
        signal[c].cn0_db = 60.0;
        pm_doppler(rng, c, 60.0e3, 10.0e3);
      end
      stale_kind[0] = StaleLook;
      stale_open(0.0, 0.0);
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ===========================================================================
// Commits
// ===========================================================================

// Every change of enable, nominal or tone fields is a new setting, so each
// advances the channel's generation as the commit path does.
function automatic void stale_disable(int c);
  cfg[c].enable = 1'b0;
  cfg[c].gen    = cfg[c].gen + 1'b1;
  stale_disable_at[c] = now + 1;
endfunction

function automatic void stale_enable(int c);
  cfg[c].nominal     = nco_word(nominal_bb(c) + StaleRetuneHz);
  cfg[c].enable      = 1'b1;
  cfg[c].gen         = cfg[c].gen + 1'b1;
  stale_enable_at[c] = now + 1;
  $fdisplay(stale_fd, "retune %0d %0d %0d %.17g", c, stale_disable_at[c], stale_enable_at[c],
            stale_forced_hz[c]);
endfunction

function automatic void stale_tone_commit(int c);
  cfg[c].tone.freq[0] = per_ch_word(StaleToneHz);
  cfg[c].gen          = cfg[c].gen + 1'b1;
  stale_enable_at[c]  = now + 1;
  $fdisplay(stale_fd, "tone %0d %0d %.17g %.17g %.17g", c, now + 1, signal[c].tone_freq[0],
            StaleToneHz, stale_forced_hz[c]);
endfunction

// a new nominal without a disable, which leaves a lock in TRACK where it is
function automatic void stale_nominal_commit(int c);
  cfg[c].nominal     = nco_word(nominal_bb(c) + StaleRetuneHz);
  cfg[c].gen         = cfg[c].gen + 1'b1;
  stale_enable_at[c] = now + 1;
  $fdisplay(stale_fd, "nominal %0d %0d %.17g", c, now + 1, stale_forced_hz[c]);
endfunction

// The carrier jump is made on the channel's next sample, as the force is.
function automatic void stale_look_commit(int c);
  cfg[c].nominal     = nco_word(nominal_bb(c) + StaleRetuneHz);
  cfg[c].gen         = cfg[c].gen + 1'b1;
  stale_enable_at[c] = now + 1;
  stale_jump_hz[c]   = StaleLookJumpHz;
  stale_jump_due[c]  = 1'b1;
  $fdisplay(stale_fd, "look %0d %0d %0d %0d %0d", c, now + 1, stale_look_at[c], stale_looks[c],
            chan_status[c].state);
endfunction

// called by make_cs before the plant makes the sample
function automatic void stale_apply(int c);
  real step_s;
  if (!stale_jump_due[c]) return;
  step_s = real'(DecCh) * Ts;
  signal[c].rate_time.push_back(plant[c].t + 0.5 * step_s);
  signal[c].rate_value.push_back(plant[c].doppler_rate + stale_jump_hz[c] / step_s);
  signal[c].rate_time.push_back(plant[c].t + 1.5 * step_s);
  signal[c].rate_value.push_back(plant[c].doppler_rate);
  stale_jump_due[c] = 1'b0;
  $fdisplay(stale_fd, "jump %0d %0d %.17g", c, now, stale_jump_hz[c]);
endfunction

// ===========================================================================
// Triggers and the early end
// ===========================================================================

function automatic bit stale_due(int c);
  if (stale_kind[c] == StaleNone || stale_disable_at[c] >= 0 || stale_enable_at[c] >= 0) begin
    return 1'b0;
  end
  if (stale_kind[c] == StaleLook) begin
    return stale_look_at[c] >= 0 && stale_looks[c] == StaleLookAfter &&
        now - stale_look_at[c] >= StaleLookInTransformCycles;
  end
  if (!bad_force_done[c]) return 1'b0;
  if (stale_from_track[c]) begin
    return stale_track_at[c] >= 0 && now - stale_track_at[c] >= longint'(stale_after_s[c] * Fs);
  end
  return now - bad_force_cycle[c] >= longint'(stale_after_s[c] * Fs);
endfunction

// The cycle by which a stale result or verdict would have been seen: a look
// of the new setting can end, and a test running at the commit has ended.
function automatic longint stale_decision(int c);
  longint verdict;
  longint look;
  verdict = stale_track_at[c] >= 0 && stale_from_track[c] ?
      stale_track_at[c] + StaleWindowCycles + StaleFitCycles :
      (stale_disable_at[c] >= 0 ? stale_disable_at[c] : stale_enable_at[c]) +
      StaleWindowCycles + StaleFitCycles;
  look = stale_enable_at[c] + StaleLookCycles;
  if (stale_kind[c] == StaleLook) return look;
  if (stale_kind[c] != StaleRetune) return verdict;
  return verdict > look ? verdict : look;
endfunction

function automatic void stale_check_done(int c);
  real offset;
  if (stale_enable_at[c] < 0 || stale_done[c]) return;
  if (stale_decide_at[c] < 0) stale_decide_at[c] = stale_decision(c);
  if (now < stale_decide_at[c]) return;
  if (stale_kind[c] == StaleTone || stale_kind[c] == StaleNominal) begin
    stale_done[c] = now - stale_enable_at[c] >= longint'(stale_watch_s * Fs);
  end else if (stale_hold_s == 0.0) begin
    stale_done[c] = 1'b1;
  end else begin
    offset = bad_nco_offset_hz(c);
    if (chan_status[c].state == SupTrack && chan_status[c].loop.phase_lock &&
        offset <= LineToleranceHz && offset >= -LineToleranceHz) begin
      if (stale_on_carrier[c] < 0) stale_on_carrier[c] = now;
      stale_done[c] = now - stale_on_carrier[c] >= longint'(stale_hold_s * Fs);
    end else begin
      stale_on_carrier[c] = -1;
    end
  end
endfunction

// Configuration changes are made on the falling edge, as the other cases do.
always @(negedge clk) begin
  bit all_done;
  if (!rst_n) begin
    for (int c = 0; c < NumChan; c++) begin
      stale_disable_at[c] = -1;
      stale_enable_at[c]  = -1;
      stale_decide_at[c]  = -1;
      stale_track_at[c]   = -1;
      stale_on_carrier[c] = -1;
      stale_look_at[c]    = -1;
      stale_looks[c]      = 0;
      stale_done[c]       = 1'b0;
      stale_forced_hz[c]  = 0.0;
      stale_jump_hz[c]    = 0.0;
      stale_jump_due[c]   = 1'b0;
    end
  end else if (stale_fd != 0) begin
    all_done = 1'b1;
    for (int c = 0; c < NumChan; c++) begin
      if (bad_force_done[c] && stale_track_at[c] < 0 && chan_status[c].state == SupTrack) begin
        stale_track_at[c] = now;
        $fdisplay(stale_fd, "track %0d %0d", c, now);
      end
      if (stale_kind[c] == StaleLook && int'(chan_status[c].looks) != stale_looks[c]) begin
        stale_looks[c]   = int'(chan_status[c].looks);
        stale_look_at[c] = now;
        $fdisplay(stale_fd, "looks %0d %0d %0d", c, now, stale_looks[c]);
      end

      if (stale_due(c)) begin
        if (!stale_commit) begin
          // calibration run: the commit is left out and the case is watched
          // for as long as the commit would have been
          stale_enable_at[c] = now + 1;
          $fdisplay(stale_fd, "skipped %0d %0d", c, now + 1);
        end else begin
          stale_forced_hz[c] = bad_offset_hz(c);
          case (stale_kind[c])
            StaleRetune:  stale_disable(c);
            StaleTone:    stale_tone_commit(c);
            StaleNominal: stale_nominal_commit(c);
            default:      stale_look_commit(c);
          endcase
        end
      end else if (stale_kind[c] == StaleRetune && stale_disable_at[c] >= 0 &&
                   stale_enable_at[c] < 0 && now >= stale_disable_at[c] + StaleSoftResetCycles) begin
        stale_enable(c);
      end

      stale_check_done(c);
      if (stale_kind[c] != StaleNone && !stale_done[c]) all_done = 1'b0;
    end
    if (all_done) bad_stop = 1'b1;
  end
end

function automatic void stale_close();
  if (stale_fd == 0) return;
  for (int c = 0; c < NumChan; c++) begin
    if (stale_kind[c] == StaleNone) continue;
    $fdisplay(stale_fd, "end %0d %0d %0d %0d %0d", c, stale_done[c], stale_on_carrier[c],
              chan_status[c].state, stale_decide_at[c]);
  end
  $fdisplay(stale_fd, "stop %0d", now);
  $fclose(stale_fd);
endfunction

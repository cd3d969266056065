// -----------------------------------------------------------------------------
// tb_backend_stale.svh : commits over a running sideband test
// -----------------------------------------------------------------------------

// ===========================================================================
// Case state
// ===========================================================================

typedef enum int {
  StaleNone,
  StaleRetune,
  StaleTone
} stale_kind_e;

localparam real StaleRetuneHz = 40.0e3;  // nominal moved by the retune
localparam real StaleToneHz = 104.0e3;  // tone 0 after the tone commit
localparam longint StaleSoftResetCycles = 1100;  // disable to enable
localparam real StaleHoldS = 0.03;  // on the carrier before the early end
localparam real StaleToneWatchS = 0.08;  // after a tone commit

// The first test of a channel that enters TRACK alone starts with that entry
// and integrates for 2,333,328 cycles (25 ms). In a run with the commit 25.3
// ms after the entry, the false-lock step of that test came 2,334,952 cycles
// after the entry. A tone commit 400 cycles before the step falls between the
// end of the window and the step. A disable 1500 cycles before it is followed
// by the enable 1100 cycles later, so the verdict would reach the new setting.
localparam longint StaleToneInFitCycles = 2_334_552;
localparam longint StaleRetuneInFitCycles = 2_333_452;

stale_kind_e stale_kind      [NumChan];
real         stale_after_s   [NumChan];  // after the force, or after TRACK
bit          stale_from_track[NumChan];  // timed from the first TRACK entry after the force
longint      stale_track_at  [NumChan];
longint      stale_disable_at[NumChan];
longint      stale_enable_at [NumChan];
longint      stale_on_carrier[NumChan];
bit          stale_done      [NumChan];
real         stale_forced_hz [NumChan];
int          stale_fd;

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
      stale_fd      = $fopen({dir, "/stale.txt"}, "w");
    end
    // Channel 0 alone, forced in PULL_IN onto the upper sideband of one tone
    // of 1.4 rad at 60 dB-Hz, so that it enters TRACK on that line and its
    // first test starts at once. The commit falls inside the fit of that test:
    // a disable, retune and enable, or tone 0 at 104 kHz.
    "stale_fit_retune", "stale_fit_tone": begin
      run_ms      = 400.0;
      case_k_log2 = 0;
      for (int c = 0; c < NumChan; c++) begin
        bad_tones(c, 1'b0, 1.4);
        signal[c].cn0_db = 60.0;
        pm_doppler(rng, c, 60.0e3, 10.0e3);
      end
      bad_force_state[0] = SupPullIn;
      bad_force_after_s[0] = 0.004;
      bad_force_n[0][0] = 1;
      stale_kind[0] = name == "stale_fit_retune" ? StaleRetune : StaleTone;
      stale_after_s[0]     = real'(name == "stale_fit_retune" ? StaleRetuneInFitCycles :
                                   StaleToneInFitCycles) / Fs;
      stale_from_track[0] = 1'b1;
      stale_fd = $fopen({dir, "/stale.txt"}, "w");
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

// Configuration changes are made on the falling edge, as the other cases do.
always @(negedge clk) begin
  bit  all_done;
  real offset;
  if (!rst_n) begin
    for (int c = 0; c < NumChan; c++) begin
      stale_disable_at[c] = -1;
      stale_enable_at[c]  = -1;
      stale_track_at[c]   = -1;
      stale_on_carrier[c] = -1;
      stale_done[c]       = 1'b0;
      stale_forced_hz[c]  = 0.0;
    end
  end else if (stale_fd != 0) begin
    all_done = 1'b1;
    for (int c = 0; c < NumChan; c++) begin
      if (bad_force_done[c] && stale_track_at[c] < 0 && chan_status[c].state == SupTrack) begin
        stale_track_at[c] = now;
      end
      if (stale_kind[c] != StaleNone && bad_force_done[c] && stale_disable_at[c] < 0 &&
          stale_enable_at[c] < 0 && (stale_from_track[c] ? stale_track_at[c] >= 0 &&
          now - stale_track_at[c] >= longint'(stale_after_s[c] * Fs) :
          now - bad_force_cycle[c] >= longint'(stale_after_s[c] * Fs))) begin
        stale_forced_hz[c] = bad_offset_hz(c);
        if (stale_from_track[c]) $fdisplay(stale_fd, "track %0d %0d", c, stale_track_at[c]);
        if (stale_kind[c] == StaleRetune) stale_disable(c);
        else stale_tone_commit(c);
      end else if (stale_kind[c] == StaleRetune && stale_disable_at[c] >= 0 &&
                   stale_enable_at[c] < 0 && now >= stale_disable_at[c] + StaleSoftResetCycles) begin
        stale_enable(c);
      end

      // the early end: a retuned channel held on the carrier, a tone commit
      // watched for a while
      if (stale_enable_at[c] >= 0 && !stale_done[c]) begin
        if (stale_kind[c] == StaleTone) begin
          stale_done[c] = now - stale_enable_at[c] >= longint'(StaleToneWatchS * Fs);
        end else begin
          offset = bad_nco_offset_hz(c);
          if (chan_status[c].state == SupTrack && chan_status[c].loop.phase_lock &&
              offset <= LineToleranceHz && offset >= -LineToleranceHz) begin
            if (stale_on_carrier[c] < 0) stale_on_carrier[c] = now;
            stale_done[c] = now - stale_on_carrier[c] >= longint'(StaleHoldS * Fs);
          end else begin
            stale_on_carrier[c] = -1;
          end
        end
      end
      if (stale_kind[c] != StaleNone && !stale_done[c]) all_done = 1'b0;
    end
    if (all_done) bad_stop = 1'b1;
  end
end

function automatic void stale_close();
  if (stale_fd == 0) return;
  for (int c = 0; c < NumChan; c++) begin
    if (stale_kind[c] == StaleNone) continue;
    $fdisplay(stale_fd, "end %0d %0d %0d %0d", c, stale_done[c], stale_on_carrier[c],
              chan_status[c].state);
  end
  $fclose(stale_fd);
endfunction

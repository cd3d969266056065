// -----------------------------------------------------------------------------
// tb_backend_bad.svh : bad lock, forced false locks, fades and slips
// -----------------------------------------------------------------------------

// ===========================================================================
// Case state
// ===========================================================================

localparam real BinHz = RateCh / 8.0 / 4096.0;  // acquisition FFT bin
localparam real SingleCn0 = 45.0;  // one tone, total C/N0
localparam real PairCn0 = 55.0;  // two tones of 1.8 rad, total C/N0
localparam real PairIndex = 1.8;
localparam real ToneAHz = 100.0e3;
localparam real ToneBHz = 30.0e3;
localparam int unsigned ShortSbtTicks = 2304;  // 25 ms per sideband test
localparam real LineToleranceHz = 1500.0;  // half the spacing of the closest lines
localparam real ClearLimitS = 1.0;  // force to carrier, use case 2

// forced line: NCO offset sum n_k f_k from the carrier, in the NCO's sense
int bad_force_n[NumChan][MaxTone];
sup_state_e bad_force_state[NumChan];
real bad_force_after_s[NumChan];  // after the first entry to the state, -1 none
longint bad_force_enter[NumChan];
bit bad_force_due[NumChan];
bit bad_force_done[NumChan];
longint bad_force_flagged[NumChan];  // cycle of the first false lock after the force
longint bad_force_cycle[NumChan];
longint bad_carrier_since[NumChan];  // TRACK with phase lock on the carrier line
int bad_false_locks0[NumChan];

// one cycle of baseband phase over a triangular frequency pulse
real bad_slip_after_s[NumChan];  // after the first TRACK entry, -1 none
int bad_slip_sign[NumChan];
int bad_slip_steps;  // plant steps per half of the pulse
longint bad_slip_enter[NumChan];
bit bad_slip_due[NumChan];
bit bad_slip_done[NumChan];
longint bad_slip_end[NumChan];
real bad_slip_jump[NumChan];  // cycles, 1/P of the modulation at the pulse
bit bad_slip_clean;  // the pulse is timed and noted but not applied

// modulation commit a set time after the first TRACK entry, the slip then timed
// from the commit
mod_e bad_commit_mod[NumChan];
real bad_commit_after_s[NumChan];  // -1 none
longint bad_commit_enter[NumChan];
bit bad_commit_due[NumChan];
longint bad_commit_cycle[NumChan];

// 50 ms fade once the configured bandwidth has been applied for a while
real bad_fade_after_s[NumChan];  // -1 none
real bad_fade_len_s;
longint bad_fade_enter[NumChan];
bit bad_fade_done[NumChan];
longint bad_fade_end[NumChan];

// early end once every channel has held TRACK with phase lock
real bad_stop_hold_s;  // 0 runs to run_ms
longint bad_locked_since[NumChan];
bit bad_stop;

// ===========================================================================
// Helpers
// ===========================================================================

function automatic void bad_defaults();
  bad_stop_hold_s = tb_real_arg("stop_ms", 0.0) * 1.0e-3;
  bad_fade_len_s  = 0.05;
  bad_slip_steps  = int'(tb_real_arg("slip_half_ms", 2.0) * 1.0e-3 * RateCh + 0.5);
  bad_slip_clean  = $test$plusargs("slip_clean");
  bad_stop        = 1'b0;
  for (int c = 0; c < NumChan; c++) begin
    bad_force_after_s[c]  = -1.0;
    bad_force_state[c]    = SupTrack;
    bad_slip_after_s[c]   = -1.0;
    bad_slip_sign[c]      = 1;
    bad_slip_jump[c]      = 1.0;
    bad_commit_after_s[c] = -1.0;
    bad_commit_mod[c]     = ModPm;
    bad_fade_after_s[c]   = -1.0;
    for (int k = 0; k < MaxTone; k++) bad_force_n[c][k] = 0;
  end
endfunction

// hypothesis code of the supervisor for an offset vector (sideband test section)
function automatic int bad_code(int c);
  int code;
  int first;
  int second;
  int pair;
  int used;
  code  = 0;
  first = -1;
  used  = 0;
  for (int k = 0; k < signal[c].tones; k++) begin
    if (bad_force_n[c][k] != 0) begin
      used++;
      if (first < 0) first = k;
      else second = k;
    end
  end
  if (used == 1 && (bad_force_n[c][first] == 2 || bad_force_n[c][first] == -2)) begin
    code = bad_force_n[c][first] > 0 ? 56 + 2 * first : 57 + 2 * first;
  end else if (used == 1) begin
    code = bad_force_n[c][first] > 0 ? 1 + 2 * first : 2 + 2 * first;
  end else if (used == 2) begin
    pair = 0;
    for (int j = 0; j < first; j++) pair += MaxTone - 1 - j;
    pair += second - first - 1;
    code = 16 + 4 * pair + (bad_force_n[c][first] > 0 ? 0 : 2) +
        (bad_force_n[c][second] > 0 ? 0 : 1);
  end
  return code;
endfunction

// NCO frequency less the true carrier, in the sense of the tracking log
function automatic real bad_nco_offset_hz(int c);
  real loop_hz;
  real true_hz;
  loop_hz = real'($signed(chan_status[c].loop.freq)) / 256.0 * RateBb / TwoP40;
  true_hz = -(signal[c].nominal - IfRef + plant[c].doppler);
  return loop_hz - true_hz;
endfunction

function automatic real bad_offset_hz(int c);
  real value;
  value = 0.0;
  for (int k = 0; k < signal[c].tones; k++)
  value += real'(bad_force_n[c][k]) * signal[c].tone_freq[k];
  return value;
endfunction

// one tone at index_rad, or tones A and B at 1.8 rad, with the C/N0 of the set
function automatic void bad_tones(int c, bit pair, real index_rad);
  if (pair) begin
    add_tone(c, 0, ToneAHz, PairIndex);
    add_tone(c, 1, ToneBHz, PairIndex);
    signal[c].cn0_db = PairCn0;
  end else begin
    add_tone(c, 0, ToneAHz, index_rad);
    signal[c].cn0_db = SingleCn0;
  end
endfunction

// C/N0 of the line n of the channel's tones, dB-Hz
function automatic real bad_line_cn0(int c, int n[MaxTone]);
  real power;
  power = 1.0;
  for (int k = 0; k < signal[c].tones; k++) begin
    power *= pm_bessel(n[k] < 0 ? -n[k] : n[k], signal[c].tone_index[k]) ** 2;
  end
  return signal[c].cn0_db + 10.0 * $log10(power);
endfunction

// A random first sideband, 2f line or cross-product of the channel's tones. A 2f
// line below 30 dB-Hz is too weak to hold a lock, and a first sideband is taken
// in its place.
function automatic void bad_pick_line(tb_random rng, int c);
  int sign;
  int tone;
  sign = rng.uniform() < 0.5 ? 1 : -1;
  tone = signal[c].tones > 1 && rng.uniform() < 0.5 ? 1 : 0;
  if (signal[c].tones > 1 && rng.uniform() < 0.5) begin
    bad_force_n[c][0] = sign;
    bad_force_n[c][1] = rng.uniform() < 0.5 ? 1 : -1;
  end else begin
    bad_force_n[c][tone] = rng.uniform() < 0.5 ? sign : 2 * sign;
    if (bad_line_cn0(c, bad_force_n[c]) < 30.0) bad_force_n[c][tone] = sign;
  end
endfunction

`include "tb_backend_falselock.svh"

// modulation named by a plusarg, PM when absent
function automatic mod_e bad_mod_arg(string name, mod_e fallback);
  string text;
  if (!$value$plusargs({name, "=%s"}, text)) return fallback;
  case (text)
    "pm":    return ModPm;
    "bpsk":  return ModBpsk;
    "qpsk":  return ModQpsk;
    "uqpsk": return ModUqpsk;
    default: tb_error($sformatf("unknown modulation %s in +%s", text, name));
  endcase
  return fallback;
endfunction

// slip of the modulation: one cycle in PM, 1/P cycle in COSTAS
function automatic real bad_jump(mod_e modulation);
  case (modulation)
    ModPm:   return 1.0;
    ModQpsk: return 0.25;
    default: return 0.5;
  endcase
endfunction

// ===========================================================================
// Cases
// ===========================================================================

// Returns 1 when the case is known here and sets it up.
function automatic bit configure_bad(string name, tb_random rng, inout real run_ms);
  int trial;
  case (name)
    // use case 2 acquisition: one tone of 0.8 to 1.4 rad (channels 0 and 1) or two
    // tones of 1.8 rad (2 and 3), carrier at one of eight positions across a bin,
    // no rate
    "uc2": begin
      run_ms      = 600.0;
      case_k_log2 = 1;
      if (bad_stop_hold_s == 0.0) bad_stop_hold_s = 0.06;
      for (int c = 0; c < NumChan; c++) begin
        trial = int'(seed) * NumChan + c;
        bad_tones(c, c >= 2, 0.8 + 0.1 * real'(trial % 7));
        signal[c].offset =
            -(real'($floor((2.0 * rng.uniform() - 1.0) * 500.0)) + real'(trial % 8) / 8.0) * BinHz;
        signal[c].rate = 0.0;
        signal[c].phase0 = rng.uniform();
        pm_note($sformatf("uc2 %0d %.17g %.17g", c, signal[c].offset / BinHz, BinHz));
      end
    end

    // lock forced onto a first sideband or 2f line of one tone of 0.8, 1.0 or 1.4
    // rad (channels 0 and 2), or onto a first sideband, 2f line or cross-product of
    // two tones of 1.8 rad (1 and 3), in TRACK (0 and 1) or in PULL_IN (2 and 3),
    // at the set's C/N0 in even trials and at 60 dB-Hz in odd ones
    "falselock": begin
      run_ms      = 1500.0;
      case_k_log2 = 1;
      if (bad_stop_hold_s == 0.0) bad_stop_hold_s = 0.06;
      for (int c = 0; c < NumChan; c++) begin
        trial = int'(seed) * NumChan + c;
        bad_tones(c, c % 2 == 1, trial % 3 == 0 ? 0.8 : trial % 3 == 1 ? 1.0 : 1.4);
        if (seed % 2 == 1) signal[c].cn0_db = 60.0;
        pm_doppler(rng, c, 60.0e3, 10.0e3);
        bad_pick_line(rng, c);
        bad_force_state[c]   = c < 2 ? SupTrack : SupPullIn;
        bad_force_after_s[c] = c < 2 ? 0.03 : 0.004;
      end
    end

    // make test: forces in TRACK with one frame per look, the lower sideband of one
    // tone of 1.4 rad at 45 dB-Hz, the +2f line of one tone of 1.4 rad, and +f1+f2
    // and -2f2 of two tones of 1.8 rad, at 60 dB-Hz
    "falselock_short": begin
      run_ms      = 450.0;
      case_k_log2 = 0;
      if (bad_stop_hold_s == 0.0) bad_stop_hold_s = 0.05;
      for (int c = 0; c < NumChan; c++) begin
        bad_tones(c, c >= 2, 1.4);
        signal[c].cn0_db       = c == 0 ? 45.0 : 60.0;
        cfg[c].loop.sbt_window = 16'(ShortSbtTicks);
        pm_doppler(rng, c, 60.0e3, 10.0e3);
        bad_force_state[c]   = SupTrack;
        bad_force_after_s[c] = 0.01;
      end
      bad_force_n[0][0] = -1;
      bad_force_n[1][0] = 2;
      bad_force_n[2][0] = 1;
      bad_force_n[2][1] = 1;
      bad_force_n[3][1] = -2;
    end

    // One slip of the modulation's jump while locked in the 1 kHz loop, positive
    // on channels 0 and 2, negative on 1 and 3, so +chans=2 keeps both
    // directions. PM carries one tone of 1 rad at 60 dB-Hz. +slip_mod picks
    // BPSK or QPSK at 256 ksym/s (60 and 70 dB-Hz), +commit_mod a commit
    // +commit_after_ms after the first TRACK entry, and the slip then follows
    // the commit by +slip_after_ms. +slip_sign=-1 turns every direction round.
    "slip": begin
      run_ms      = 300.0;
      case_k_log2 = 0;
      if (bad_stop_hold_s == 0.0) bad_stop_hold_s = 0.06;
      for (int c = 0; c < NumChan; c++) begin
        mod_e first;
        mod_e last;
        first = bad_mod_arg("slip_mod", ModPm);
        last  = bad_mod_arg("commit_mod", first);
        pm_doppler(rng, c, 60.0e3, 10.0e3);
        if (first != ModPm || last != ModPm) begin
          sc_channel(c, rng, first == ModPm ? last : first, ScHighRate,
                     first == ModQpsk || last == ModQpsk ? 70.0 : 60.0);
          signal[c].modulation = first;
          cfg[c].modulation    = first;
        end else begin
          signal[c].cn0_db = 60.0;
        end
        if (first == ModPm) add_tone(c, 0, ToneAHz, 1.0);
        cfg[c].loop.bw      = Bw1000;
        bad_slip_after_s[c] = tb_real_arg("slip_after_ms", 20.0) * 1.0e-3;
        bad_slip_sign[c]    = (c % 2 == 0 ? 1 : -1) * tb_int_arg("slip_sign", 1);
        if (last != first) begin
          bad_commit_mod[c]     = last;
          bad_commit_after_s[c] = tb_real_arg("commit_after_ms", 10.0) * 1.0e-3;
        end
      end
    end

    // 50 ms fade with the rate continuing in the 10 Hz, 100 Hz, 300 Hz and 1 kHz
    // loops at 45, 45, 45 and 48 dB-Hz, started 60 ms after the configured bandwidth
    // is applied
    "fade": begin
      run_ms      = 1000.0;
      case_k_log2 = 1;
      if (bad_stop_hold_s == 0.0) bad_stop_hold_s = 0.05;
      for (int c = 0; c < NumChan; c++) begin
        pm_doppler(rng, c, 100.0e3, 10.0e3);
        cfg[c].loop.bw   = c == 0 ? Bw10 : c == 1 ? Bw100 : c == 2 ? Bw300 : Bw1000;
        signal[c].cn0_db = c == 3 ? 48.0 : 45.0;
        add_tone(c, 0, ToneAHz, 1.0);
        bad_fade_after_s[c] = 0.06;
      end
      // the least dwell of each step still applies
      cfg[0].loop.narrow_dwell = '0;
    end

    default: return configure_falselock(name, rng, run_ms);
  endcase
  return 1'b1;
endfunction

// ===========================================================================
// Plant changes, made on the channel's own sample
// ===========================================================================

// Moves the carrier so that the chosen line lands on the NCO's frequency with
// the NCO's phase. The carrier jumps within one plant step, and a phase step at
// the end of that step lines the target line up with the carrier the NCO held.
function automatic void bad_apply_force(int c);
  real step_s;
  real shift;
  real scale;
  real jump;
  real phase;
  real tone_end;
  int  upper;

  step_s = real'(DecCh) * Ts;
  shift  = 0.0;
  scale  = 1.0;
  upper  = 0;
  phase  = 0.0;
  for (int k = 0; k < signal[c].tones; k++) begin
    shift += real'(bad_force_n[c][k]) * (signal[c].tone_freq[k] + signal[c].tone_aid[k] *
                                          plant[c].doppler);
    scale -= real'(bad_force_n[c][k]) * signal[c].tone_aid[k];
  end
  jump = shift / scale;

  // tone phases two steps on, where the first sample after the jump is taken
  for (int k = 0; k < signal[c].tones; k++) begin
    tone_end = plant[c].tone_phase[k] + 2.0 * step_s *
        (signal[c].tone_freq[k] + signal[c].tone_aid[k] * plant[c].doppler) +
        0.5 * step_s * signal[c].tone_aid[k] * jump;
    phase += real'(bad_force_n[c][k]) * tone_end;
    if (bad_force_n[c][k] > 0 && bad_force_n[c][k] % 2 != 0) upper++;
  end
  phase = phase + 0.5 * real'(upper % 2) - 0.5 * step_s * jump;
  phase = phase - $floor(phase + 0.5);

  signal[c].rate_time.push_back(plant[c].t + 0.5 * step_s);
  signal[c].rate_value.push_back(plant[c].doppler_rate + jump / step_s);
  signal[c].rate_time.push_back(plant[c].t + 1.5 * step_s);
  signal[c].rate_value.push_back(plant[c].doppler_rate);
  signal[c].step_time = plant[c].t + 1.5 * step_s;
  signal[c].step_rad  = TwoPi * phase;
  bad_force_cycle[c]  = now;

  pm_note($sformatf(
          "force %0d %.17g %0d %0d %.17g %0d %.17g",
          c,
          plant[c].t + 2.0 * step_s,
          now,
          chan_status[c].state,
          bad_offset_hz(
              c
          ),
          bad_code(
              c
          ),
          jump
          ));
endfunction

// One cycle of baseband phase in the NCO's sense, which is minus the carrier
// phase of the plant because the band is inverted.
function automatic void bad_apply_slip(int c);
  real step_s;
  real half_s;
  real rate;
  int  sign;
  step_s = real'(DecCh) * Ts;
  half_s = real'(bad_slip_steps) * step_s;
  sign = bad_slip_clean ? 0 : bad_slip_sign[c];
  bad_slip_jump[c] = bad_jump(cfg[c].modulation);
  rate = -real'(sign) * bad_slip_jump[c] / (half_s * half_s);
  if (sign != 0) begin
    signal[c].rate_time.push_back(plant[c].t + 0.5 * step_s);
    signal[c].rate_value.push_back(plant[c].doppler_rate + rate);
    signal[c].rate_time.push_back(plant[c].t + 0.5 * step_s + half_s);
    signal[c].rate_value.push_back(plant[c].doppler_rate - rate);
    signal[c].rate_time.push_back(plant[c].t + 0.5 * step_s + 2.0 * half_s);
    signal[c].rate_value.push_back(plant[c].doppler_rate);
  end
  bad_slip_end[c] = now + longint'(2.0 * half_s * Fs);
  pm_note($sformatf(
          "slip %0d %.17g %.17g %0d %0d %0d %.17g %0d %0d",
          c,
          plant[c].t + step_s,
          half_s,
          sign,
          now,
          chan_status[c].slips,
          bad_slip_jump[c],
          cfg[c].modulation,
          bad_commit_cycle[c]
          ));
endfunction

function automatic void bad_apply_fade(int c);
  real start_s;
  start_s = plant[c].t + real'(DecCh) * Ts;
  signal[c].fade_start.push_back(start_s);
  signal[c].fade_end.push_back(start_s + bad_fade_len_s);
  signal[c].fade_depth_db.push_back(60.0);
  bad_fade_end[c] = now + longint'(bad_fade_len_s * Fs);
  pm_note($sformatf("fade %0d %.17g %.17g", c, start_s, start_s + bad_fade_len_s));
endfunction

// called by make_cs before the plant makes the sample
function automatic void bad_apply(int c);
  if (bad_force_due[c] && !bad_force_done[c]) begin
    bad_apply_force(c);
    bad_force_done[c] = 1'b1;
  end
  if (bad_slip_due[c] && !bad_slip_done[c]) begin
    bad_apply_slip(c);
    bad_slip_done[c] = 1'b1;
  end
  if (bad_fade_after_s[c] >= 0.0 && bad_fade_enter[c] >= 0 && !bad_fade_done[c] &&
      now - bad_fade_enter[c] >= longint'(bad_fade_after_s[c] * Fs)) begin
    bad_apply_fade(c);
    bad_fade_done[c] = 1'b1;
  end
endfunction

// ===========================================================================
// Triggers and the early end
// ===========================================================================

function automatic bit bad_channel_done(int c);
  longint from;
  if (!cfg[c].enable) return 1'b1;

  // forced channel past its limit
  if (bad_force_after_s[c] >= 0.0 && bad_force_done[c] &&
      now - bad_force_cycle[c] >= longint'(ClearLimitS * Fs))
    return 1'b1;

  if (bad_locked_since[c] < 0) return 1'b0;
  from = bad_locked_since[c];

  // A lock on another line also shows phase lock, so a forced channel only
  // counts once it holds the carrier line after its first flag.
  if (bad_force_after_s[c] >= 0.0) begin
    if (bad_force_flagged[c] < 0 || bad_carrier_since[c] < 0 ||
        bad_carrier_since[c] < bad_force_flagged[c])
      return 1'b0;
    from = bad_carrier_since[c];
  end
  if (bad_slip_after_s[c] >= 0.0) begin
    if (!bad_slip_done[c]) return 1'b0;
    if (bad_slip_end[c] > from) from = bad_slip_end[c];
  end
  if (bad_fade_after_s[c] >= 0.0) begin
    if (!bad_fade_done[c]) return 1'b0;
    if (bad_fade_end[c] + longint'(0.1 * Fs) > from) from = bad_fade_end[c] + longint'(0.1 * Fs);
  end
  return now - from >= longint'(bad_stop_hold_s * Fs);
endfunction

always @(negedge clk) begin
  bit  all_done;
  real nco_offset;
  if (!rst_n) begin
    for (int c = 0; c < NumChan; c++) begin
      bad_force_enter[c]   = -1;
      bad_force_due[c]     = 1'b0;
      bad_force_done[c]    = 1'b0;
      bad_force_flagged[c] = -1;
      bad_force_cycle[c]   = -1;
      bad_carrier_since[c] = -1;
      bad_false_locks0[c]  = 0;
      bad_slip_enter[c]    = -1;
      bad_slip_due[c]      = 1'b0;
      bad_slip_done[c]     = 1'b0;
      bad_slip_end[c]      = -1;
      bad_commit_enter[c]  = -1;
      bad_commit_due[c]    = 1'b0;
      bad_commit_cycle[c]  = -1;
      bad_fade_enter[c]    = -1;
      bad_fade_done[c]     = 1'b0;
      bad_fade_end[c]      = -1;
      bad_locked_since[c]  = -1;
    end
  end else begin
    all_done = 1'b1;
    for (int c = 0; c < NumChan; c++) begin
      // forced line a set time after the first entry to the chosen state
      if (bad_force_after_s[c] >= 0.0 && !bad_force_due[c]) begin
        if (bad_force_enter[c] < 0 && chan_status[c].state == bad_force_state[c]) begin
          bad_force_enter[c] = now;
        end else if (bad_force_enter[c] >= 0 &&
                     now - bad_force_enter[c] >= longint'(bad_force_after_s[c] * Fs)) begin
          bad_force_due[c]    = 1'b1;
          bad_false_locks0[c] = int'(chan_status[c].false_locks);
        end
      end
      if (bad_force_done[c] && bad_force_flagged[c] < 0 &&
          int'(chan_status[c].false_locks) != bad_false_locks0[c]) begin
        bad_force_flagged[c] = now;
      end

      // slip a set time after the first TRACK entry, on every enabled channel
      if (now == 0 && bad_slip_after_s[c] >= 0.0) begin
        pm_note($sformatf("slip_chan %0d %0d", c, cfg[c].enable));
      end
      // commit a set time after the first TRACK entry, through the switch queue
      // of the suppressed-carrier cases, so it is applied after the loop tick
      if (bad_commit_after_s[c] >= 0.0 && !bad_commit_due[c]) begin
        if (bad_commit_enter[c] < 0 && chan_status[c].state == SupTrack) begin
          bad_commit_enter[c] = now;
        end else if (bad_commit_enter[c] >= 0 &&
                     now - bad_commit_enter[c] >= longint'(bad_commit_after_s[c] * Fs)) begin
          sc_switch_t entry;
          entry.chan       = ChanW'(c);
          entry.cycle      = 64'(now);
          entry.modulation = bad_commit_mod[c];
          sc_switches.push_back(entry);
          bad_commit_due[c] = 1'b1;
        end
      end
      if (bad_commit_due[c] && bad_commit_cycle[c] < 0 && cfg[c].modulation == bad_commit_mod[c])
      begin
        bad_commit_cycle[c] = now;
        pm_note($sformatf("commit %0d %0d %0d %0d", c, now, chan_status[c].state, bad_commit_mod[c]
                ));
      end

      // slip a set time after the first TRACK entry, or after the commit
      if (bad_slip_after_s[c] >= 0.0 && !bad_slip_due[c]) begin
        if (bad_slip_enter[c] < 0 && (bad_commit_after_s[c] >= 0.0 ? bad_commit_cycle[c] >= 0 :
                                      chan_status[c].state == SupTrack)) begin
          bad_slip_enter[c] = now;
        end else if (bad_slip_enter[c] >= 0 &&
                     now - bad_slip_enter[c] >= longint'(bad_slip_after_s[c] * Fs)) begin
          bad_slip_due[c] = 1'b1;
        end
      end

      // fade timed from the first tick in TRACK at the configured bandwidth
      if (bad_fade_after_s[c] >= 0.0 && bad_fade_enter[c] < 0 &&
          chan_status[c].state == SupTrack && chan_status[c].loop.bw == cfg[c].loop.bw) begin
        bad_fade_enter[c] = now;
      end

      // TRACK with phase lock held since
      if (chan_status[c].state == SupTrack && chan_status[c].loop.phase_lock) begin
        if (bad_locked_since[c] < 0) bad_locked_since[c] = now;
      end else begin
        bad_locked_since[c] = -1;
      end
      if (bad_locked_since[c] >= 0) nco_offset = bad_nco_offset_hz(c);
      if (bad_locked_since[c] >= 0 && nco_offset <= LineToleranceHz &&
          nco_offset >= -LineToleranceHz) begin
        if (bad_carrier_since[c] < 0) bad_carrier_since[c] = now;
      end else begin
        bad_carrier_since[c] = -1;
      end
      if (!bad_channel_done(c)) all_done = 1'b0;
    end
    if (bad_stop_hold_s > 0.0 && all_done) bad_stop = 1'b1;
  end
end

// counters at the end of the run
function automatic void bad_close();
  for (int c = 0; c < NumChan; c++) begin
    pm_note($sformatf(
            "counters %0d %0d %0d %0d %0d",
            c,
            chan_status[c].slips,
            chan_status[c].false_locks,
            chan_status[c].state,
            bad_force_flagged[c]
            ));
  end
endfunction

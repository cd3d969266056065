// -----------------------------------------------------------------------------
// tb_top_uc.svh : forced false lock of the top-level run
// -----------------------------------------------------------------------------

// ===========================================================================
// Settings
// ===========================================================================

localparam logic [15:0] StaFreqLo = 16'h0004;
localparam logic [15:0] StaFreqHi = 16'h0008;
localparam real LineToleranceHz = 1500.0;  // half the spacing of the closest lines
localparam real ClearLimitS = 1.0;
localparam real ForceAfterMs = 30.0;
localparam real ForceNotBeforeS = 0.13;

int force_n[MaxTone];

// ===========================================================================
// Helpers
// ===========================================================================

// NCO frequency of one channel less the true baseband carrier
task automatic nco_offset_hz(int chan, output real offset);
  logic        [31:0] low;
  logic        [31:0] high;
  logic signed [47:0] freq;
  master.read(set_addr(StatusBase, chan, StaFreqLo), low);
  master.read(set_addr(StatusBase, chan, StaFreqHi), high);
  freq = {high[15:0], low};
  offset = real'(freq) / 256.0 * RateBb / TwoP40 +
      (signals[chan].nominal - IfRef + plants[chan].doppler);
endtask

// NCO offset of the forced line from the carrier, in the NCO's sense
function automatic real forced_offset_hz();
  real value;
  value = 0.0;
  for (int k = 0; k < signals[0].tones; k++) value += real'(force_n[k]) * signals[0].tone_freq[k];
  return value;
endfunction

// hypothesis code of the sideband test for the forced first sideband
function automatic int forced_code();
  for (int k = 0; k < signals[0].tones; k++) begin
    if (force_n[k] != 0) return force_n[k] > 0 ? 1 + 2 * k : 2 + 2 * k;
  end
  return 0;
endfunction

// Moves the carrier of spacecraft 0 so that the chosen line lands on the
// frequency and phase the carrier held. The carrier jumps within one ADC
// sample, two samples on, and a phase step in the sample after the jump lines
// the target line up with the old carrier, so the loop stays locked on it.
function automatic void force_line();
  real step_s;
  real shift;
  real scale;
  real jump;
  real phase;
  real tone_end;
  int  upper;

  step_s = Ts;
  shift  = 0.0;
  scale  = 1.0;
  upper  = 0;
  phase  = 0.0;
  for (int k = 0; k < signals[0].tones; k++) begin
    shift += real'(force_n[k]) * (signals[0].tone_freq[k] + signals[0].tone_aid[k] *
                                  plants[0].doppler);
    scale -= real'(force_n[k]) * signals[0].tone_aid[k];
  end
  jump = shift / scale;

  for (int k = 0; k < signals[0].tones; k++) begin
    tone_end = plants[0].tone_phase[k] + 2.0 * step_s *
        (signals[0].tone_freq[k] + signals[0].tone_aid[k] * plants[0].doppler) +
        0.5 * step_s * signals[0].tone_aid[k] * jump;
    phase += real'(force_n[k]) * tone_end;
    if (force_n[k] > 0) upper++;
  end
  phase = phase + 0.5 * real'(upper % 2) - 0.5 * step_s * jump;
  phase = phase - $floor(phase + 0.5);

  signals[0].rate_time.push_back(plants[0].t + 0.5 * step_s);
  signals[0].rate_value.push_back(plants[0].doppler_rate + jump / step_s);
  signals[0].rate_time.push_back(plants[0].t + 1.5 * step_s);
  signals[0].rate_value.push_back(plants[0].doppler_rate);
  signals[0].step_time = plants[0].t + 1.5 * step_s;
  signals[0].step_rad  = TwoPi * phase;
endfunction

// ===========================================================================
// Setup and run
// ===========================================================================

// One tone of 0.8 to 1.4 rad, Doppler within 60 kHz at 10 kHz/s towards zero,
// and a random first sideband to force.
task automatic setup_falselock(tb_random rng, output real run_ms);
  run_ms = 1600.0;
  signals[0] = spacecraft(70.0e6, (2.0 * rng.uniform() - 1.0) * 60.0e3, 0.0,
                          tb_real_arg("cn0_db", 60.0), rng.uniform());
  signals[0].rate = signals[0].offset > 0.0 ? -10.0e3 : 10.0e3;
  signals[0].tone_index[0] = 0.8 + 0.6 * rng.uniform();
  for (int k = 0; k < MaxTone; k++) force_n[k] = 0;
  force_n[0] = rng.uniform() < 0.5 ? 1 : -1;
  num_plants = 1;
endtask

// Locks channel 0, forces the line 30 ms later, then waits for the false-lock
// count to rise and for TRACK with phase lock on the carrier. The run ends
// after a hold on the carrier, or at the clearing limit.
task automatic run_falselock(output longint start_cycle, output longint locked_at);
  logic   [31:0] counts;
  logic   [31:0] state;
  logic   [15:0] false_locks;
  real           offset;
  longint        force_at;
  longint        flagged_at;
  longint        cleared_at;
  longint        limit;

  configure_channel(0, Bw100, 5'b00001, 1'b0);
  master.write(set_addr(ShadowBase, 0, SetLoopDwell), {16'(SidebandWindow), 16'(NarrowDwellTicks)});
  start_one(0, 400, start_cycle, locked_at);
  if (locked_at < 0) return;
  wait_ms(ForceAfterMs);

  // The first epoch falls at the reset step of 100 ms, so the force waits
  // until three records can show the carrier lock.
  while (cycle < longint'(ForceNotBeforeS * Fs)) @(negedge clk);

  // locked on the carrier before the force
  expect_state(0, SupTrack, LoopPll, 1'b1, "before the force");
  nco_offset_hz(0, offset);
  tb_check(offset <= LineToleranceHz && offset >= -LineToleranceHz, $sformatf(
           "falselock: NCO %.0f Hz from the carrier before the force", offset));
  master.read(set_addr(StatusBase, 0, StaCounts), counts);
  false_locks = counts[31:16];

  // force
  force_line();
  force_at = cycle;
  $fdisplay(marks_fd, "%0d force_code %0d", cycle, forced_code());
  mark("force");
  tb_info($sformatf(
          "falselock: line %0d forced, %.0f Hz from the carrier", forced_code(), forced_offset_hz()
          ));

  // the loop holds the forced line
  wait_ms(1.0);
  nco_offset_hz(0, offset);
  tb_check(
      offset - forced_offset_hz() <= LineToleranceHz &&
               offset - forced_offset_hz() >= -LineToleranceHz,
      $sformatf(
      "falselock: NCO %.0f Hz from the carrier 1 ms after the force, line at %.0f Hz",
      offset,
      forced_offset_hz()
      ));
  mark("on_line");

  // flag, then the carrier
  limit      = force_at + longint'(ClearLimitS * Fs);
  flagged_at = -1;
  cleared_at = -1;
  while (cycle < limit && cleared_at < 0) begin
    master.read(set_addr(StatusBase, 0, StaCounts), counts);
    if (flagged_at < 0 && counts[31:16] != false_locks) begin
      flagged_at = cycle;
      mark("flagged");
    end
    if (flagged_at >= 0) begin
      master.read(set_addr(StatusBase, 0, StaState), state);
      if (state[2:0] == SupTrack && state[13]) begin
        nco_offset_hz(0, offset);
        if (offset <= LineToleranceHz && offset >= -LineToleranceHz) begin
          cleared_at = cycle;
          mark("cleared");
        end
      end
    end
    repeat (PollCycles / 4) @(negedge clk);
  end
  tb_check(flagged_at >= 0, "falselock: false lock not flagged within 1 s of the force");
  tb_check(cleared_at >= 0, "falselock: carrier not regained within 1 s of the force");
  if (cleared_at < 0) return;
  tb_info($sformatf(
          "falselock: flagged %.1f ms and on the carrier %.1f ms after the force",
          real'(flagged_at - force_at) / Fs * 1.0e3,
          real'(cleared_at - force_at) / Fs * 1.0e3
          ));

  // held on the carrier
  wait_ms(tb_real_arg("hold_ms", 50.0));
  expect_state(0, SupTrack, LoopPll, 1'b1, "at the end");
  nco_offset_hz(0, offset);
  tb_check(offset <= LineToleranceHz && offset >= -LineToleranceHz, $sformatf(
           "falselock: NCO %.0f Hz from the carrier at the end", offset));
endtask

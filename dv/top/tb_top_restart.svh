// -----------------------------------------------------------------------------
// tb_top_restart.svh : epoch schedule stopped and restarted after an epoch
// -----------------------------------------------------------------------------

// ===========================================================================
// Settings
// ===========================================================================

localparam logic [31:0] RestartStepLo = 32'h8000_0000;  // 2^15 cycles, the least step
localparam longint RestartStepCycles = 32_768;
localparam real RestartAdcAmplitude = 3000.0;
localparam real RestartCn0 = 85.0;
localparam logic [11:0] RestartDacWord = 12'd2048;
localparam real RestartToneIndex = 0.3;
localparam logic [15:0] RestartAmpThr = 16'd1000;
localparam int RestartWriteLead = 12;
localparam int unsigned RestartDelayCount = 11;

// The last four delays put the start on either side of E + S_min - 32 and
// the stop on either side of the old schedule's epoch E + S_min.
localparam int RestartDelays[RestartDelayCount] = '{
    20,
    60,
    100,
    300,
    500,
    700,
    1000,
    32_730,
    32_740,
    32_773,
    32_774
};

// tone frequency words in units of 2^21, so the chain ratios are exact
localparam int RestartToneUnits[MaxTone] = '{35, 7, 8, 25, 114};

// Eight frames per look and the M-window of 8 looks put the first look far
// beyond the end of the run, so every channel holds its nominal word of 0.
localparam logic [31:0] RestartAcqCtrl = 32'h0013_057D;

longint restart_count_lo;
longint restart_count_index;
int restart_fd;
bit own_epoch_check = 1'b0;

// ===========================================================================
// Helpers
// ===========================================================================

function automatic logic [31:0] chain_word(bit enable, int tone_a, int tone_b, bit diff, int ratio);
  return {7'd0, enable, 7'd0, diff, 1'b0, 3'(tone_b), 1'b0, 3'(tone_a), 8'(ratio)};
endfunction

// Every transfer has one wait state, so PREADY is high in its second access
// cycle. This gives the ADC index of that cycle for a transfer that returned
// at time t, from the sample count read at the start of the run.
function automatic longint ready_index(longint t);
  return t / ClockPeriod - 3 - restart_count_index + restart_count_lo;
endfunction

// Returns at the falling edge after which a transfer has its setup cycle at
// ADC index first.
task automatic wait_setup_at(longint first);
  longint at;
  at = (first + 1 + restart_count_index - restart_count_lo) * ClockPeriod;
  @(negedge clk);
  if ($time > at) begin
    tb_error($sformatf("restart: setup at ADC index %0d already passed", first));
    return;
  end
  repeat ((at - $time) / ClockPeriod) @(negedge clk);
endtask

// The low word is held until the high word is written, so the schedule
// stops at the second write and starts again at the fourth.
task automatic restart_schedule(output longint stop_index, output longint start_index);
  longint returned[4];
  master.write(RegStepLo, 32'd0);
  returned[0] = $time;
  master.write(RegStepHi, 32'd0);
  returned[1] = $time;
  master.write(RegStepLo, RestartStepLo);
  returned[2] = $time;
  master.write(RegStepHi, 32'd0);
  returned[3] = $time;
  for (int k = 1; k < 4; k++) begin
    tb_check(returned[k] - returned[k-1] == 4 * ClockPeriod, $sformatf(
             "restart: write %0d took %0d cycles, 4 expected",
             k,
             (returned[k] - returned[k-1]) / ClockPeriod
             ));
  end
  stop_index  = ready_index(returned[1]);
  start_index = ready_index(returned[3]);
endtask

function automatic longint frame_ceil(longint value);
  return ((value + 15) / 16) * 16;
endfunction

// ===========================================================================
// Setup and run
// ===========================================================================

// One carrier on the IF reference, so nominal word 0 holds it at 0 Hz on
// NCO phase 0, with five tones whose phases share one delay.
task automatic setup_restart(tb_random rng, output real run_ms);
  real delay;
  run_ms           = 40.0;
  delay            = rng.uniform();
  signals[0]       = spacecraft(IfRef, 0.0, 0.0, RestartCn0, 0.0);
  signals[0].tones = MaxTone;
  for (int k = 0; k < MaxTone; k++) begin
    signals[0].tone_freq[k]   = real'(RestartToneUnits[k]) * 2097152.0 / TwoP32 * RateCh;
    signals[0].tone_index[k]  = RestartToneIndex;
    signals[0].tone_aid[k]    = 0.0;
    signals[0].tone_phase0[k] = wrap01(real'(RestartToneUnits[k]) * delay);
  end
  num_plants      = 1;
  own_epoch_check = 1'b1;
endtask

task automatic configure_restart_channel(int chan);
  logic [15:0] tone;
  master.write(set_addr(ShadowBase, chan, SetNominalLo), 32'd0);
  master.write(set_addr(ShadowBase, chan, SetNominalHi), 32'd0);
  master.write(set_addr(ShadowBase, chan, SetAcqCtrl), RestartAcqCtrl);
  for (int k = 0; k < MaxTone; k++) begin
    tone = 16'(k * 16'h0020);
    master.write(set_addr(ShadowBase, chan, SetToneFreq + tone), 32'(RestartToneUnits[k]) << 21);
    master.write(set_addr(ShadowBase, chan, SetToneAid + tone), 32'd0);
    master.write(set_addr(ShadowBase, chan, SetToneLevel + tone), {
                 RestartAmpThr, 16'(longint'($floor(RestartToneIndex * 8192.0 + 0.5)))});
  end
  master.write(set_addr(ShadowBase, chan, SetToneChain + 16'h0000), chain_word(1'b1, 2, 1, 1'b1, 1
               ));
  master.write(set_addr(ShadowBase, chan, SetToneChain + 16'h0020), chain_word(1'b1, 1, 0, 1'b0, 7
               ));
  master.write(set_addr(ShadowBase, chan, SetToneChain + 16'h0040), chain_word(1'b1, 0, 0, 1'b0, 5
               ));
  master.write(set_addr(ShadowBase, chan, SetMode), live_mode_word(ModPm, Bw100, 5'b11111, 5'b00111
               ));

  $fdisplay(restart_fd, "chain_en %0d %0d", chan, 7);
  $fdisplay(restart_fd, "tone_en %0d %0d", chan, 31);
  $fdisplay(restart_fd, "consist %0d %0d", chan, 4096);
  $fdisplay(restart_fd, "step %0d 0 1 2 1 1 1", chan);
  $fdisplay(restart_fd, "step %0d 1 1 1 0 0 7", chan);
  $fdisplay(restart_fd, "step %0d 2 1 0 0 0 5", chan);
  $fdisplay(restart_fd, "step %0d 3 0 0 0 0 0", chan);
  $fdisplay(restart_fd, "step %0d 4 0 0 0 0 0", chan);
  for (int k = 0; k < MaxTone; k++) begin
    $fdisplay(restart_fd, "amp_thr %0d %0d %0d", chan, k, RestartAmpThr);
  end
endtask

// The first schedule of the least step starts far from every earlier epoch.
// Each trial then waits for the second epoch E after the last start and
// writes the stop and restart from E + d - 12 on, so the stop falls at
// E + d - 6 and the start at E + d + 2. Epochs are placed by the
// restart rule of the specification, and the check recomputes them from the
// logged stop and start cycles.
task automatic run_restart(logic [31:0] count_lo, longint count_index, output longint start_cycle);
  longint stop_index;
  longint start_index;
  longint first_epoch;
  longint epoch;
  longint position;
  longint last_issued;
  restart_count_lo    = longint'(count_lo);
  restart_count_index = count_index;
  restart_fd          = $fopen({dir, "/meas_case.txt"}, "w");
  $fdisplay(restart_fd, "case restart");

  plants[0].cfg.amplitude = RestartAdcAmplitude / 8192.0 / vga.gain(RestartDacWord);

  // The fs/4 conversion counts from ADC index 0, which is plant index
  // count_index - count_lo, so 3/4 of a cycle per sample of that offset is
  // taken off the carrier to put it on baseband phase 0.
  plants[0].carrier_phase = wrap01(-0.75 * real'(restart_count_index - restart_count_lo));
  master.write(RegAgcCtrl, {4'd0, RestartDacWord, 3'd0, 5'd12, 8'd0});
  for (int c = 0; c < NumChan; c++) configure_restart_channel(c);
  $fclose(restart_fd);
  start_all(4'b1111, start_cycle);
  mark("channels_started");

  restart_fd = $fopen({dir, "/restarts.txt"}, "w");
  $fdisplay(restart_fd, "adc_amplitude %0d", longint'(RestartAdcAmplitude));
  $fdisplay(restart_fd, "step_cycles %0d", RestartStepCycles);
  while (cycle < 2 * longint'(MinEpochCycles)) @(negedge clk);
  restart_schedule(stop_index, start_index);
  $fdisplay(restart_fd, "first %0d %0d", stop_index, start_index);
  first_epoch = frame_ceil(start_index + 32);

  for (int i = 0; i < RestartDelayCount; i++) begin
    epoch = first_epoch + 2 * RestartStepCycles;
    wait_setup_at(epoch + RestartDelays[i] - RestartWriteLead);
    restart_schedule(stop_index, start_index);
    $fdisplay(restart_fd, "trial %0d %0d %0d %0d", RestartDelays[i], epoch, stop_index,
              start_index);
    tb_check(stop_index == epoch + RestartDelays[i] - RestartWriteLead + 6, $sformatf(
             "restart: stop at ADC index %0d, planned %0d",
             stop_index,
             epoch + RestartDelays[i] - RestartWriteLead + 6
             ));
    last_issued = epoch + (stop_index - epoch) / RestartStepCycles * RestartStepCycles;
    position = start_index + 32;
    if (position < last_issued + RestartStepCycles) position = last_issued + RestartStepCycles;
    first_epoch = frame_ceil(position);
    tb_info($sformatf(
            "restart: d = %0d after epoch %0d, start %0d, next epoch %0d",
            RestartDelays[i],
            epoch,
            start_index,
            first_epoch
            ));
  end

  // two epochs of the last schedule, then the records drain
  wait_setup_at(first_epoch + 2 * RestartStepCycles + 1000);
  $fdisplay(restart_fd, "end %0d", first_epoch + 2 * RestartStepCycles + 1000);
  $fclose(restart_fd);
endtask

// -----------------------------------------------------------------------------
// tb_top_live.svh : live commits, output stalls and corner cases
// -----------------------------------------------------------------------------

// ===========================================================================
// Registers and settings of these cases
// ===========================================================================

localparam logic [15:0] RegIrqEnable = 16'h0054;
localparam logic [15:0] RegClipSamples = 16'h0104;
localparam logic [15:0] RegClipBursts = 16'h0108;
localparam logic [15:0] RegFifoLevel = 16'h0128;
localparam logic [15:0] SetSearchTimeout = 16'h0018;
localparam logic [15:0] SetLoopDwell = 16'h002C;
localparam logic [15:0] SetSymRate = 16'h0034;
localparam logic [15:0] SetRefTimeLo = 16'h0040;
localparam logic [15:0] SetRefTimeHi = 16'h0044;
localparam logic [15:0] SetToneRefPhase = 16'h006C;
localparam logic [15:0] SetToneRefFreqLo = 16'h0070;
localparam logic [15:0] SetToneRefFreqHi = 16'h0074;
localparam logic [15:0] SetToneChain = 16'h0078;
localparam logic [15:0] StaCounts = 16'h0020;

localparam logic [31:0] IrqOverflowBit = 32'h0000_0040;
localparam int unsigned NarrowDwellTicks = 1823;  // 20 ms per narrowing step
localparam int unsigned SidebandWindow = 1920;  // 60 blocks, 21 ms per sideband test
localparam real CostasSymbolRate = 20.0e3;  // whole cycles of both tones per symbol
localparam longint StallShortCycles = 466_667;  // 5 ms
localparam longint StallLongCycles = 1_400_000;  // 15 ms
localparam real RangeDelaySamples = 10_000.37;  // two-way delay of the range case
localparam real RangeToneHz = 100.0125e3;
localparam real FadeDepthDb = 40.0;
localparam int unsigned MinEpochCycles = 32_768;
localparam int unsigned EpochsPerSecond = 100;
localparam real EpochMs = real'(EpochStep) / 65536.0 / Fs * 1.0e3;

real    range_phase0  [MaxTone];
longint range_ref_freq[MaxTone];
int     marks_fd;

// ===========================================================================
// Helpers
// ===========================================================================

function automatic logic [31:0] live_mode_word(mod_e modulation, loop_bw_e bw, logic [4:0] tone_en,
                                               logic [4:0] chain_en = '0);
  return {3'd0, chain_en, 3'd0, tone_en, 5'd0, bw, 3'd0, 1'b0, 1'b0, modulation, 1'b1};
endfunction

function automatic logic [31:0] symbol_rate_word(real rate);
  return 32'(longint'($floor(rate / RateCh * TwoP32 + 0.5)));
endfunction

// one line per bench event that the checks place the records against
function automatic void mark(string name);
  $fdisplay(marks_fd, "%0d %s", cycle, name);
  tb_info($sformatf("mark %s", name));
endfunction

task automatic wait_ms(real ms);
  repeat (longint'(ms * 1.0e-3 * Fs)) @(negedge clk);
endtask

// State, loop mode, applied bandwidth and phase lock of one channel
task automatic expect_state(int chan, sup_state_e state, loop_mode_e mode, bit locked, string when);
  logic [31:0] value;
  master.read(set_addr(StatusBase, chan, StaState), value);
  check_lock_bits(value[2:0], value[12], value[13], $sformatf("%s: channel %0d status", when, chan
                  ));
  tb_check(value[2:0] == state && value[6:4] == mode && (!locked || value[13]), $sformatf(
           "%s: channel %0d STATE 0x%08h, expected state %0d, loop mode %0d%s",
           when,
           chan,
           value,
           state,
           mode,
           locked ? ", phase lock" : ""
           ));
endtask

task automatic wait_state(int chan, sup_state_e state, bit locked, longint limit,
                          output longint seen_at);
  logic [31:0] value;
  seen_at = -1;
  while (cycle < limit) begin
    master.read(set_addr(StatusBase, chan, StaState), value);
    check_lock_bits(value[2:0], value[12], value[13], $sformatf("channel %0d status", chan));
    if (value[2:0] == state && (!locked || value[13])) begin
      seen_at = cycle;
      return;
    end
    repeat (PollCycles / 4) @(negedge clk);
  end
endtask

task automatic wait_bandwidth(int chan, loop_bw_e bw, longint limit, output longint seen_at);
  logic [31:0] value;
  seen_at = -1;
  while (cycle < limit) begin
    master.read(set_addr(StatusBase, chan, StaState), value);
    if (value[10:8] == bw) begin
      seen_at = cycle;
      return;
    end
    repeat (PollCycles / 4) @(negedge clk);
  end
endtask

// Commit of shadow words already written, logged like commit_mode. It
// returns in the cycle after the channel's PENDING bit reads 0, so at most a
// few cycles after the apply.
task automatic commit_written(int chan, string what);
  logic [31:0] pending;
  master.write(RegCommit, 32'(1 << chan));
  $fdisplay(commit_fd, "%0d %0d %s", chan, cycle, what);
  tb_info($sformatf("commit on channel %0d: %s", chan, what));
  master.read(RegCommit, pending);
  while (pending[chan]) master.read(RegCommit, pending);
endtask

// A commit is applied at the channel's tick and the loop takes the new mode
// at the tick after it, so mode checks wait two ticks after the write.
task automatic commit_live(int chan, logic [31:0] mode, string what);
  commit_mode(chan, mode, what);
  repeat (1100) @(negedge clk);
endtask

// A step below the minimum stops the epoch schedule, and the next valid step
// starts it again from that write, so the first record of the 100 ms reset
// step is not waited for. The restart keeps the least epoch spacing of the
// specification after the first epoch, which falls just after reset.
// EPOCH_COUNT is set to the 100 epochs per second of the step.
task automatic restart_epochs();
  while (cycle < longint'(MinEpochCycles) * 2) @(negedge clk);
  master.write(RegMeasCtrl, {17'd0, 7'(EpochsPerSecond), 8'd0});
  master.write(RegStepLo, 32'd0);
  master.write(RegStepHi, 32'd0);
  master.write(RegStepLo, EpochStep[31:0]);
  master.write(RegStepHi, {16'd0, EpochStep[47:32]});
  mark("epochs_restarted");
endtask

task automatic start_one(int chan, longint limit_ms, output longint start_cycle,
                         output longint locked_at);
  start_all(NumChan'(1 << chan), start_cycle);
  wait_locked(NumChan'(1 << chan), start_cycle + longint'(real'(limit_ms) * 1.0e-3 * Fs),
              locked_at);
  if (locked_at < 0) begin
    tb_error($sformatf("%s: channel %0d not locked within %0d ms", case_name, chan, limit_ms));
  end else begin
    tb_info($sformatf(
            "%s: channel %0d locked %.1f ms after the start",
            case_name,
            chan,
            real'(locked_at - start_cycle) / Fs * 1.0e3
            ));
    mark("locked");
  end
endtask

// ===========================================================================
// Setup of the spacecraft
// ===========================================================================

task automatic setup_live(tb_random rng, output real run_ms);
  real cn0;
  cn0    = tb_real_arg("cn0_db", 50.0);
  run_ms = 800.0;
  case (case_name)
    // a second tone that a commit enables, and Doppler at 10 kHz/s
    "commits": begin
      signals[0] = spacecraft(70.0e6, -60.0e3, 10.0e3, cn0, rng.uniform());
      signals[0].tones = 2;
      signals[0].tone_freq[1] = 20.0e3;
      signals[0].tone_index[1] = 0.4;
      signals[0].tone_aid[1] = 20.0e3 / CarrierRf;
    end
    "corners": begin
      signals[0] = spacecraft(70.0e6, 80.0e3, -5.0e3, cn0, rng.uniform());
    end
    // three spacecraft tones that are the uplink tones delayed by a fixed
    // two-way time, no Doppler
    "range": begin
      signals[0] = spacecraft(70.0e6, 0.0, 0.0, cn0, rng.uniform());
      signals[0].tones = 3;
      for (int k = 0; k < 3; k++) begin
        real nominal_hz;
        nominal_hz = RangeToneHz / $pow(5.0, real'(k));
        range_ref_freq[k] = longint'($floor(nominal_hz / Fs * 281474976710656.0 + 0.5));
        range_phase0[k] = rng.uniform();
        signals[0].tone_freq[k] = real'(range_ref_freq[k]) / 281474976710656.0 * Fs;
        signals[0].tone_index[k] = k == 0 ? 1.0 : 0.4;
        signals[0].tone_aid[k] = signals[0].tone_freq[k] / CarrierRf;
        signals[0].tone_phase0[k] =
            wrap01(range_phase0[k] - signals[0].tone_freq[k] * RangeDelaySamples / Fs);
      end
    end
    // one spacecraft, three more channels searching empty bands
    default: begin
      signals[0] = spacecraft(70.0e6, 37.0e3, 2.0e3, 60.0, rng.uniform());
    end
  endcase
  num_plants = 1;
endtask

// ===========================================================================
// Live commits on channel 0 in TRACK and in COAST
// ===========================================================================

task automatic run_commits(output longint start_cycle, output longint locked_at);
  bit     quick;
  bit     tone_set;
  real    hold_ms;
  longint seen_at;
  real    fade_start;
  quick    = tb_int_arg("quick", 0) != 0;
  tone_set = tb_int_arg("tone_set", 1) != 0;
  hold_ms  = quick ? 10.0 : 30.0;
  configure_channel(0, quick ? Bw100 : Bw300, 5'b00001, 1'b0);
  master.write(set_addr(ShadowBase, 0, SetLoopDwell), {16'(SidebandWindow), 16'(NarrowDwellTicks)});
  master.write(set_addr(ShadowBase, 0, SetSymRate), symbol_rate_word(CostasSymbolRate));
  restart_epochs();
  start_one(0, 400, start_cycle, locked_at);
  if (locked_at < 0) return;

  // at least one locked record before the first commit
  wait_ms(hold_ms);

  // Narrowing in steps, each held for the dwell but never for less than four
  // time constants of the loop it leaves, so 300 Hz to 10 Hz takes 312 ms.
  if (!quick) begin
    commit_live(0, live_mode_word(ModPm, Bw10, 5'b00001), "bandwidth 300 Hz to 10 Hz");
    wait_bandwidth(0, Bw10, cycle + longint'(0.4 * Fs), seen_at);
    tb_check(seen_at >= 0, "commits: 10 Hz loop not applied within 400 ms");
    if (seen_at >= 0) mark("narrowed");
    expect_state(0, SupTrack, LoopPll, 1'b1, "after narrowing");
    wait_ms(hold_ms);
  end

  // PLL to Costas and back in TRACK
  commit_live(0, live_mode_word(ModBpsk, quick ? Bw100 : Bw10, 5'b00001),
              "modulation PM to BPSK in TRACK");
  expect_state(0, SupTrack, LoopCostas, 1'b0, "after PM to BPSK in TRACK");
  wait_ms(hold_ms);
  expect_state(0, SupTrack, LoopCostas, 1'b1, "in BPSK");
  commit_live(0, live_mode_word(ModPm, quick ? Bw100 : Bw10, 5'b00001),
              "modulation BPSK to PM in TRACK");
  expect_state(0, SupTrack, LoopPll, 1'b0, "after BPSK to PM in TRACK");
  wait_ms(hold_ms);
  expect_state(0, SupTrack, LoopPll, 1'b1, "back in PM");
  if (quick && !tone_set) return;

  // tone set
  commit_live(0, live_mode_word(ModPm, quick ? Bw100 : Bw10, 5'b00011), "tone set: tone 1 enabled");
  wait_ms(hold_ms);
  expect_state(0, SupTrack, LoopPll, 1'b1, "after the tone-set commit");

  // The tone check reads the epochs that open after the commit, so the quick
  // form runs on until three of them have closed.
  if (quick) begin
    wait_ms(3.0 * EpochMs - hold_ms);
    return;
  end

  // widening at once
  commit_live(0, live_mode_word(ModPm, Bw300, 5'b00011), "bandwidth 10 Hz to 300 Hz");
  expect_state(0, SupTrack, LoopPll, 1'b1, "after widening");
  wait_ms(20.0);

  // A fade takes the channel to COAST, where two modulation commits must
  // change neither state nor loop mode. Each waits 12 ms, so that a pair of
  // records in COAST surrounds it. The second one restores PM before the
  // carrier returns, so the return test compares like amplitudes.
  fade_start = real'(cycle) / Fs + 1.0e-3;
  signals[0].fade_start.push_back(fade_start);
  signals[0].fade_end.push_back(fade_start + 0.1);
  signals[0].fade_depth_db.push_back(FadeDepthDb);
  mark("fade_start");
  wait_state(0, SupCoast, 1'b0, cycle + longint'(0.06 * Fs), seen_at);
  tb_check(seen_at >= 0, "commits: no COAST within 60 ms of a 40 dB fade");
  if (seen_at < 0) return;
  mark("coast");
  wait_ms(12.0);
  commit_live(0, live_mode_word(ModBpsk, Bw300, 5'b00011), "modulation PM to BPSK in COAST");
  expect_state(0, SupCoast, LoopHold, 1'b0, "after PM to BPSK in COAST");
  wait_ms(12.0);
  commit_live(0, live_mode_word(ModPm, Bw300, 5'b00011), "modulation BPSK to PM in COAST");
  expect_state(0, SupCoast, LoopHold, 1'b0, "after BPSK to PM in COAST");
  wait_state(0, SupTrack, 1'b1, longint'((fade_start + 0.1 + 0.15) * Fs), seen_at);
  tb_check(seen_at >= 0, "commits: TRACK not regained within 150 ms of the fade's end");
  if (seen_at >= 0) mark("regained");
  wait_ms(hold_ms);
  expect_state(0, SupTrack, LoopPll, 1'b1, "at the end");
endtask

// ===========================================================================
// Output stalls
// ===========================================================================

// Channel 0 follows a spacecraft. Channels 1 to 3 search empty bands with
// SEARCH time-outs of 2, 2 and 3 ticks, so their events fill the FIFO at
// about 95 % of the largest aggregate rate of the interface document.
task automatic run_stall(output longint start_cycle);
  logic        [        31:0] level;
  logic        [        31:0] overflow;
  real                        if_hz    [NumChan];
  int                         timeout  [NumChan];
  logic signed [NcoFreqW-1:0] nominal;
  if_hz   = '{70.0e6, 62.5e6, 66.5e6, 75.5e6};
  timeout = '{0, 2, 2, 3};
  configure_channel(0, Bw100, 5'b00001, 1'b0);
  for (int c = 1; c < NumChan; c++) begin
    nominal = NcoFreqW'(longint'($floor((IfRef - if_hz[c]) / RateBb * TwoP40 + 0.5)));
    master.write(set_addr(ShadowBase, c, SetNominalLo), nominal[31:0]);
    master.write(set_addr(ShadowBase, c, SetNominalHi), {24'd0, nominal[39:32]});
    master.write(set_addr(ShadowBase, c, SetSearchTimeout), 32'(timeout[c]));
    master.write(set_addr(ShadowBase, c, SetMode), live_mode_word(ModPm, Bw100, 5'b00000));
  end
  start_all('1, start_cycle);
  wait_ms(10.0);

  // a stall of 5 ms loses nothing
  sink.hold = 1'b1;
  mark("stall_short_start");
  repeat (StallShortCycles - 8) @(negedge clk);
  master.read(RegFifoLevel, level);
  master.read(RegOverflow, overflow);
  sink.hold = 1'b0;
  mark("stall_short_end");
  tb_info($sformatf("stall of 5 ms: FIFO level %0d rows, overflow %0d", level[11:0], overflow));
  tb_check(overflow == 0, $sformatf("stall: %0d records dropped in a 5 ms stall", overflow));
  $fdisplay(marks_fd, "%0d level_short %0d", cycle, level[11:0]);
  wait_ms(5.0);

  // a longer one drops whole records and counts them
  sink.hold = 1'b1;
  mark("stall_long_start");
  repeat (StallLongCycles - 8) @(negedge clk);
  master.read(RegFifoLevel, level);
  master.read(RegOverflow, overflow);
  sink.hold = 1'b0;
  mark("stall_long_end");
  tb_info($sformatf("stall of 15 ms: FIFO level %0d rows, overflow %0d", level[11:0], overflow));
  tb_check(overflow > 0, "stall: nothing dropped in a 15 ms stall");
  tb_check(irq === 1'b1, "stall: overflow interrupt not raised");
  $fdisplay(marks_fd, "%0d level_long %0d", cycle, level[11:0]);
  wait_ms(6.0);
endtask

// ===========================================================================
// Corner cases
// ===========================================================================

// The bench counts overrange samples and bursts as the clip counters of the
// front-end specification define them.
task automatic check_clip_counters();
  logic [31:0] samples;
  logic [31:0] bursts;
  master.read(RegClipSamples, samples);
  master.read(RegClipBursts, bursts);
  tb_info($sformatf(
          "clip counters: %0d samples, %0d bursts; bench %0d samples, %0d bursts",
          samples,
          bursts,
          clip_samples_seen,
          clip_bursts_seen
          ));
  tb_check(longint'(samples) == clip_samples_seen, "corners: CLIP_SAMPLES differs from the bench");
  tb_check(longint'(bursts) == clip_bursts_seen, "corners: CLIP_BURSTS differs from the bench");
endtask

task automatic run_corners(output longint start_cycle, output longint locked_at);
  bit          quick;
  logic [31:0] counts;
  quick = tb_int_arg("quick", 0) != 0;
  configure_channel(0, Bw100, 5'b00001, 1'b0);
  master.write(set_addr(ShadowBase, 0, SetLoopDwell), {16'(SidebandWindow), 16'(NarrowDwellTicks)});
  restart_epochs();
  start_one(0, 400, start_cycle, locked_at);
  if (locked_at < 0) return;
  wait_ms(tb_real_arg("index_after_ms", 20.0));

  // Modulation index raised to 1.4 rad. The spacecraft changes its index
  // once the commit of the new index is applied, so the channel never sees
  // the new index under the old setting generation.
  master.write(set_addr(ShadowBase, 0, SetToneLevel), {
               16'd0, 16'(longint'($floor(1.4 * 8192.0 + 0.5)))});
  commit_written(0, "tone 0 index 1.4 rad");
  signals[0].index_time   = real'(cycle) / Fs;
  signals[0].index_new[0] = 1.4;
  mark("index_14");
  wait_ms(tb_real_arg("index_hold_ms", quick ? 45.0 : 70.0));
  expect_state(0, SupTrack, LoopPll, 1'b1, "at 1.4 rad");
  master.read(set_addr(StatusBase, 0, StaCounts), counts);
  tb_check(counts == 0, $sformatf("corners: COUNTS 0x%08h after the index change", counts));
  if (quick) return;

  // 30 dB steps of the whole input, down and back up
  input_gain = $pow(10.0, -30.0 / 20.0);
  mark("agc_down");
  wait_ms(30.0);
  expect_state(0, SupTrack, LoopPll, 1'b1, "30 ms after a 30 dB step down");
  input_gain = 1.0;
  mark("agc_up");
  wait_ms(30.0);
  expect_state(0, SupTrack, LoopPll, 1'b1, "30 ms after a 30 dB step up");

  // clipping bursts of 200 samples at +26 dB, one per millisecond
  mark("bursts_start");
  for (int k = 0; k < 10; k++) begin
    input_gain = 20.0;
    repeat (200) @(negedge clk);
    input_gain = 1.0;
    repeat (PollCycles - 200) @(negedge clk);
  end
  mark("bursts_end");
  wait_ms(40.0);
  expect_state(0, SupTrack, LoopPll, 1'b1, "40 ms after the clipping bursts");
  check_clip_counters();
  clipping_expected = 1'b1;
endtask

// ===========================================================================
// Range from three tones with the uplink reference (DR11)
// ===========================================================================

// The uplink reference of each tone is its transmitted phase at the ADC
// index of the sample count read at the start.
task automatic run_range(logic [31:0] count_lo, longint count_index, output longint start_cycle,
                         output longint locked_at);
  logic     [15:0] tone;
  real             phase;
  loop_bw_e        bw;
  bw = loop_bw_e'(tb_int_arg("loop_bw", Bw100));
  configure_channel(0, bw, 5'b00111, 1'b0);
  master.write(set_addr(ShadowBase, 0, SetRefTimeLo), count_lo);
  master.write(set_addr(ShadowBase, 0, SetRefTimeHi), 32'd0);
  for (int k = 0; k < 3; k++) begin
    tone = 16'(k * 16'h0020);
    phase =
        wrap01(range_phase0[k] + real'(range_ref_freq[k]) / 281474976710656.0 * real'(count_index));
    master.write(set_addr(ShadowBase, 0, SetToneRefPhase + tone), 32'(longint'($floor(
                 phase * TwoP32 + 0.5)) & 64'hFFFF_FFFF));
    master.write(set_addr(ShadowBase, 0, SetToneRefFreqLo + tone), range_ref_freq[k][31:0]);
    master.write(set_addr(ShadowBase, 0, SetToneRefFreqHi + tone), {16'd0, range_ref_freq[k][47:32]
                 });
  end

  // chain from 4 kHz to 100 kHz in two steps of 5
  master.write(set_addr(ShadowBase, 0, SetToneChain + 16'h0000), {
               7'd0, 1'b1, 7'd0, 1'b0, 1'b0, 3'd0, 1'b0, 3'd2, 8'd1});
  master.write(set_addr(ShadowBase, 0, SetToneChain + 16'h0020), {
               7'd0, 1'b1, 7'd0, 1'b0, 1'b0, 3'd0, 1'b0, 3'd1, 8'd5});
  master.write(set_addr(ShadowBase, 0, SetToneChain + 16'h0040), {
               7'd0, 1'b1, 7'd0, 1'b0, 1'b0, 3'd0, 1'b0, 3'd0, 8'd5});
  master.write(set_addr(ShadowBase, 0, SetMode), live_mode_word(ModPm, bw, 5'b00111, 5'b00111));
  $fdisplay(marks_fd, "%0d range_delay_x100 %0d", cycle, longint'(RangeDelaySamples * 100.0));
  restart_epochs();
  start_one(0, 400, start_cycle, locked_at);
  if (locked_at < 0) return;
  wait_ms(tb_real_arg("hold_ms", 120.0));
  expect_state(0, SupTrack, LoopPll, 1'b1, "at the end");
endtask

// ===========================================================================
// Stream invariants at the port
// ===========================================================================

// Sequence numbers at the port never step back, and they skip numbers only
// once the overflow interrupt (the only one enabled) has been raised. The
// skipped numbers are summed for the end-of-run comparison with OUT_OVERFLOW.
int unsigned        stream_beat;
logic        [31:0] stream_expected;
longint             stream_skipped;
logic               axis_beat;
logic               sequence_beat;
logic        [31:0] sequence_gap;

assign axis_beat     = axis.tvalid === 1'b1 && axis.tready === 1'b1;
assign sequence_beat = axis_beat && stream_beat == 1;
assign sequence_gap  = axis.tdata - stream_expected;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    stream_beat     <= 0;
    stream_expected <= '0;
    stream_skipped  <= 0;
  end else if (axis_beat) begin
    stream_beat <= axis.tlast === 1'b1 ? 0 : stream_beat + 1;
    if (sequence_beat) begin
      stream_expected <= axis.tdata + 32'd1;
      stream_skipped  <= stream_skipped + longint'(sequence_gap);
    end
  end
end

property p_sequence_forward;
  @(posedge clk) disable iff (!rst_n) sequence_beat |-> sequence_gap < 32'h8000_0000;
endproperty

property p_skip_after_overflow;
  @(posedge clk) disable iff (!rst_n) sequence_beat && sequence_gap != 0 |-> irq === 1'b1;
endproperty

a_sequence_forward :
assert property (p_sequence_forward)
else
  tb_error($sformatf("stream: sequence number 0x%08h after 0x%08h", axis.tdata, stream_expected));

a_skip_after_overflow :
assert property (p_skip_after_overflow)
else tb_error($sformatf("stream: %0d sequence numbers skipped with no overflow", sequence_gap));

// After the drain, the numbers skipped at the port plus those taken after
// the last record received equal OUT_OVERFLOW.
function automatic void check_skipped(logic [31:0] overflow, logic [31:0] sequence_next);
  longint after_last;
  after_last = longint'(sequence_next - stream_expected);
  tb_check(stream_skipped + after_last == longint'(overflow), $sformatf(
           "stream: %0d numbers skipped and %0d after the last record, OUT_OVERFLOW %0d",
           stream_skipped,
           after_last,
           overflow
           ));
endfunction

// -----------------------------------------------------------------------------
// tb_top_stale.svh : setting commits over queued and running work
// -----------------------------------------------------------------------------

// ===========================================================================
// Settings
// ===========================================================================

localparam real StaleOffsetHz = 37.0e3;  // carrier Doppler, no rate
localparam real StaleCn0 = 55.0;
localparam real StaleFirstIf = 70.187e6;  // setting A, carrier at -150 kHz
localparam real StaleSecondIf = 69.950e6;  // setting B, carrier at +87 kHz
localparam real StaleThirdIf = 69.900e6;  // setting C, carrier at +137 kHz
localparam longint StaleLockLimitMs = 250;
localparam real StaleHoldMs = 40.0;
localparam real StaleRunningMs = 3.0;  // into the first look of a lone channel
localparam real StaleQueuedMs = 1.0;
localparam real StaleSidebandMs = 3.0;  // after the force, inside the running test

// empty bands searched by channels 1 to 3, so that channel 0 waits in the queue
localparam real StaleEmptyIf[NumChan] = '{0.0, 64.0e6, 67.0e6, 76.0e6};

// The look commit moves the nominal from setting D to setting B without a
// disable, after the third look of a lone channel has ended and once the
// fourth look has captured its frame. That look's result would be the
// detection, which comes about 68,000 cycles after its capture.
localparam real StaleNearIf = 70.0e6;  // setting D, carrier at +37 kHz
localparam logic [15:0] StaleStaLooks = 16'h0024;
localparam int StaleLookAfter = 3;
localparam longint StaleLookCycles = 4096 * 128;  // one look of one frame
localparam longint StaleLookInTransformCycles = StaleLookCycles + 24_000;
localparam int unsigned StaleLookPollCycles = 2_000;

// ===========================================================================
// Helpers
// ===========================================================================

function automatic logic [31:0] stale_mode(bit enable, logic [4:0] tone_en);
  return {11'd0, tone_en, 5'd0, Bw300, 3'd0, 1'b0, 1'b0, ModPm, enable};
endfunction

// nominal and tones of one setting in the shadow set, mode written last
task automatic stale_program(int chan, real if_hz, logic [4:0] tone_en, bit enable);
  logic signed [NcoFreqW-1:0] nominal;
  logic        [        15:0] tone;
  nominal = NcoFreqW'(longint'($floor((IfRef - if_hz) / RateBb * TwoP40 + 0.5)));
  master.write(set_addr(ShadowBase, chan, SetNominalLo), nominal[31:0]);
  master.write(set_addr(ShadowBase, chan, SetNominalHi), {24'd0, nominal[39:32]});
  for (int k = 0; k < signals[0].tones; k++) begin
    tone = 16'(k * 16'h0020);
    master.write(set_addr(ShadowBase, chan, SetToneFreq + tone), 32'(longint'($floor(
                 signals[0].tone_freq[k] / RateCh * TwoP32 + 0.5))));
    master.write(set_addr(ShadowBase, chan, SetToneAid + tone), 32'(longint'($floor(
                 signals[0].tone_aid[k] * TwoP32 + 0.5))));
    master.write(set_addr(ShadowBase, chan, SetToneLevel + tone), {
                 16'd0, 16'(longint'($floor(signals[0].tone_index[k] * 8192.0 + 0.5)))});
  end
  master.write(set_addr(ShadowBase, chan, SetLoopDwell), {16'(SidebandWindow), 16'(NarrowDwellTicks)
               });
  master.write(set_addr(ShadowBase, chan, SetMode), stale_mode(enable, tone_en));
endtask

task automatic stale_wait_applied(logic [NumChan-1:0] mask);
  logic [31:0] pending;
  master.read(RegCommit, pending);
  while ((pending[NumChan-1:0] & mask) != '0) master.read(RegCommit, pending);
endtask

// Disable, retune and enable channel 0. The disable waits for the channel's
// tick, and the enable of a channel in soft reset is applied in the next
// cycle, so the whole change takes about 11 us.
task automatic stale_retune(string phase, real if_hz, logic [4:0] tone_en);
  mark({phase, "_disable"});
  master.write(set_addr(ShadowBase, 0, SetMode), stale_mode(1'b0, tone_en));
  master.write(RegCommit, 32'h1);
  stale_wait_applied(4'b0001);
  mark({phase, "_disabled"});
  stale_program(0, if_hz, tone_en, 1'b1);
  master.write(RegCommit, 32'h1);
  $fdisplay(commit_fd, "%0d %0d %s", 0, cycle, {phase, " retune"});
  mark({phase, "_commit"});
  stale_wait_applied(4'b0001);
  master.read_check(set_addr(ActiveBase, 0, SetMode), stale_mode(1'b1, tone_en));
endtask

task automatic stale_lock(string phase);
  longint locked_at;
  wait_locked(4'b0001, cycle + longint'(real'(StaleLockLimitMs) * 1.0e-3 * Fs), locked_at);
  if (locked_at < 0) begin
    tb_error($sformatf(
             "stale: channel 0 not locked within %0d ms of the %s retune", StaleLockLimitMs, phase
             ));
  end else begin
    mark({phase, "_locked"});
    wait_ms(StaleHoldMs);
  end
endtask

// ===========================================================================
// Setup and run
// ===========================================================================

// one spacecraft with tones at 100 kHz (1.0 rad) and 20 kHz (0.4 rad)
task automatic setup_stale(tb_random rng, output real run_ms);
  run_ms = 1000.0;
  signals[0] = spacecraft(70.0e6, StaleOffsetHz, 0.0, StaleCn0, rng.uniform());
  signals[0].tones = 2;
  signals[0].tone_freq[1] = 20.0e3;
  signals[0].tone_index[1] = 0.4;
  signals[0].tone_aid[1] = 20.0e3 / CarrierRf;
  for (int k = 0; k < MaxTone; k++) force_n[k] = 0;
  force_n[0] = 1;
  num_plants = 1;
endtask

// Channel 0 alone under setting D. While its fourth look is transformed, a
// commit moves it to setting B, and the run ends 1 ms after a look of the new
// setting can have ended.
task automatic run_stale_look(output longint start_cycle, output longint locked_at);
  logic   [31:0] looks;
  longint        third_at;
  longint        applied_at;

  stale_program(0, StaleNearIf, 5'b00001, 1'b1);
  master.write(RegCommit, 32'h1);
  start_cycle = cycle;
  stale_wait_applied(4'b0001);
  mark("look_start");

  // end of the third look
  looks = '0;
  while (looks[15:0] < 16'(StaleLookAfter)) begin
    repeat (StaleLookPollCycles) @(negedge clk);
    master.read(set_addr(StatusBase, 0, StaleStaLooks), looks);
  end
  third_at = cycle;
  mark("look_third");
  tb_check(looks[15:0] == 16'(StaleLookAfter), $sformatf(
           "stale: %0d looks at the first poll after the third", looks[15:0]));

  // setting B in the shadow set, committed while the fourth look is transformed
  stale_program(0, StaleSecondIf, 5'b00001, 1'b1);
  if (cycle - third_at < StaleLookInTransformCycles) begin
    repeat (StaleLookInTransformCycles - (cycle - third_at)) @(negedge clk);
  end
  master.write(RegCommit, 32'h1);
  $fdisplay(commit_fd, "%0d %0d %s", 0, cycle, "look retune");
  mark("look_commit");
  stale_wait_applied(4'b0001);
  applied_at = cycle;
  mark("look_applied");
  master.read(set_addr(StatusBase, 0, StaleStaLooks), looks);
  tb_check(looks[15:0] == 16'(StaleLookAfter), $sformatf(
           "stale: the fourth look ended before the commit was applied, %0d looks", looks[15:0]));

  repeat (StaleLookCycles + PollCycles - (cycle - applied_at)) @(negedge clk);
  mark("look_end");

  // The disable gives the stream its second record, which the sequence check
  // needs, because an abandoned look raises no event.
  master.write(set_addr(ShadowBase, 0, SetMode), stale_mode(1'b0, 5'b00001));
  master.write(RegCommit, 32'h1);
  stale_wait_applied(4'b0001);
  wait_ms(0.2);
  locked_at = -1;
endtask

task automatic run_stale(output longint start_cycle, output longint locked_at);
  real offset;

  if (tb_int_arg("stale_look", 0) != 0) begin
    run_stale_look(start_cycle, locked_at);
    return;
  end

  // queued: channels 1 to 3 hold the engine when channel 0 asks
  for (int c = 1; c < NumChan; c++) stale_program(c, StaleEmptyIf[c], 5'b00000, 1'b1);
  stale_program(0, StaleFirstIf, 5'b00001, 1'b1);
  master.write(RegCommit, 32'hE);
  stale_wait_applied(4'b1110);
  wait_ms(2.0);
  master.write(RegCommit, 32'h1);
  start_cycle = cycle;
  stale_wait_applied(4'b0001);
  mark("queued_start");
  wait_ms(StaleQueuedMs);
  stale_retune("queued", StaleSecondIf, 5'b00011);
  for (int c = 1; c < NumChan; c++) begin
    master.write(set_addr(ShadowBase, c, SetMode), stale_mode(1'b0, 5'b00000));
  end
  master.write(RegCommit, 32'hE);
  stale_wait_applied(4'b1110);
  stale_lock("queued");

  // running: the lone channel's first look under A is cut by the retune
  stale_retune("restart", StaleFirstIf, 5'b00001);
  wait_ms(StaleRunningMs);
  stale_retune("running", StaleThirdIf, 5'b00001);
  stale_lock("running");

  // sideband test: a forced lock on the upper sideband of tone 0, retuned
  // while the test of that lock runs
  nco_offset_hz(0, offset);
  tb_check(offset <= LineToleranceHz && offset >= -LineToleranceHz, $sformatf(
           "stale: NCO %.0f Hz from the carrier before the force", offset));
  force_line();
  mark("force");
  wait_ms(1.0);
  nco_offset_hz(0, offset);
  tb_check(
      offset - forced_offset_hz() <= LineToleranceHz &&
               offset - forced_offset_hz() >= -LineToleranceHz,
      $sformatf(
      "stale: NCO %.0f Hz from the carrier 1 ms after the force, line at %.0f Hz",
      offset,
      forced_offset_hz()
      ));
  wait_ms(StaleSidebandMs - 1.0);
  stale_retune("sideband", StaleSecondIf, 5'b00011);
  stale_lock("sideband");
  locked_at = cycle;
endtask

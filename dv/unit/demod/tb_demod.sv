// -----------------------------------------------------------------------------
// tb_demod.sv : tg_demod unit testbench
// -----------------------------------------------------------------------------

module tb_demod;

  import tg_pkg::*;
  import tb_pkg::*;
  import tb_plant_pkg::*;

  localparam real TotalDbfs = -12.0;  // AGC target at the ADC
  localparam int unsigned ResetCycles = 20;
  // channel 0 slots fall where the channel unit puts them against time_i
  localparam int unsigned FirstFrame = ChanLatency + 3 * DecCh;
  localparam int unsigned MaxRuns = 3;

  // gear case, in symbols of each channel's own rate
  localparam int unsigned GearRise = 576;  // end of the search level, 6 dB down
  localparam int unsigned GearFade = 720;  // start of the fade
  localparam int unsigned GearBack = 880;  // end of the fade
  localparam int unsigned GearLogEnd = 1024;
  localparam int unsigned GearEntryDelay = 2;  // level change to PULL_IN
  localparam int unsigned GearCoastDelay = 16;  // fade to COAST
  localparam int unsigned GearTrackDelay = 136;  // PULL_IN to TRACK
  localparam real GearDepthDb = 6.0;
  localparam int unsigned MaxEvents = 8;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  localparam longint ClockPeriod = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(ClockPeriod / 2) clk = ~clk;

  // a falling edge before the first clock edge, so the reset acts at once
  initial #1 rst_n = 1'b0;

  tb_watchdog #(.MaxCycles(64'd100_000_000)) u_watchdog (.clk(clk));

  cs_sample_t                  cs;
  chan_cfg_t     [NumChan-1:0] cfg;
  sup_state_e    [NumChan-1:0] state;
  loop_status_t  [NumChan-1:0] loop_status;
  logic          [  TimeW-1:0] time_now;
  pm_sample_t                  pm;
  sym_iq_t                     sym;
  soft_sym_t                   soft_sym;
  snr_t                        snr;
  demod_status_t [NumChan-1:0] status;

  tg_demod u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cs_i    (cs),
      .cfg_i   (cfg),
      .state_i (state),
      .loop_i  (loop_status),
      .time_i  (time_now),
      .pm_o    (pm),
      .sym_o   (sym),
      .soft_o  (soft_sym),
      .snr_o   (snr),
      .status_o(status)
  );

  // ===========================================================================
  // Bench state
  // ===========================================================================

  tb_signal_cfg signal       [NumChan];
  tb_plant      plant        [NumChan];
  bit           used         [NumChan];
  int unsigned  soft_target  [NumChan];
  string        dir;
  string        case_name;
  int unsigned  seed;
  int unsigned  runs;
  longint       run_cycles;
  longint       epoch_frames;
  longint       cycle;

  int           soft_fd      [NumChan];
  int           sym_fd       [NumChan];
  int           snr_fd       [NumChan];
  int           status_fd    [NumChan];
  longint       soft_count   [NumChan];
  longint       sym_count    [NumChan];
  longint       snr_count    [NumChan];

  // supervisor states driven by the gear case
  bit           gear;
  longint       event_cycle  [NumChan] [MaxEvents];
  sup_state_e   event_state  [NumChan] [MaxEvents];
  int unsigned  event_count  [NumChan];
  int unsigned  event_next   [NumChan];
  longint       log_end      [NumChan];

  // ===========================================================================
  // Cases
  // ===========================================================================

  function automatic logic [31:0] per_ch_word(real hertz);
    return 32'(longint'($floor(hertz / RateCh * TwoP32 + 0.5)));
  endfunction

  // carrier exactly on the nominal IF with zero phase, so symbols are unrotated
  function automatic tb_signal_cfg base_signal(mod_e modulation, real sym_rate, real esn0_db);
    tb_signal_cfg value;
    value            = new();
    value.modulation = modulation;
    value.nominal    = IfRef;
    value.sym_rate   = sym_rate;
    value.q_aligned  = 1'b1;
    value.cn0_db     = esn0_db + 10.0 * $log10(sym_rate);
    return value;
  endfunction

  // BPSK on four channels, timing phases spread, symbol clocks 1e-4 off
  function automatic void case_bpsk(real sym_rate, real run_ms);
    for (int c = 0; c < NumChan; c++) begin
      signal[c]             = base_signal(ModBpsk, sym_rate, 15.0);
      signal[c].sym_phase0  = 0.1 + 0.25 * real'(c);
      signal[c].sym_doppler = c % 2 == 0 ? 1.0e-4 : -1.0e-4;
      soft_target[c]        = 48;
    end
    run_cycles = longint'(run_ms * 1.0e-3 * Fs);
  endfunction

  function automatic void case_qpsk();
    for (int c = 0; c < NumChan; c++) begin
      signal[c]             = base_signal(ModQpsk, 64.0e3, 15.0);
      signal[c].sym_phase0  = 0.2 + 0.2 * real'(c);
      signal[c].sym_doppler = c < 2 ? 1.0e-4 : -1.0e-4;
      soft_target[c]        = 40;
    end
    run_cycles = longint'(30.0e-3 * Fs);
  endfunction

  // Q 10 dB below I. The first run has every offset at a ratio of 4, the
  // second both offsets at 2, ratio 1, and a ratio of 4 again from a late
  // Q start. The third repeats a ratio of 4 with the offsets turned by two,
  // so the early and late timing phases each meet every offset.
  function automatic void case_uqpsk(int unsigned run);
    int unsigned ratio_log2[NumChan];
    int unsigned offset    [NumChan];
    if (run == 0) begin
      ratio_log2 = '{2, 2, 2, 2};
      offset     = '{0, 1, 2, 3};
    end else if (run == 1) begin
      ratio_log2 = '{1, 1, 0, 2};
      offset     = '{0, 1, 0, 3};
    end else begin
      ratio_log2 = '{2, 2, 2, 2};
      offset     = '{2, 3, 0, 1};
    end
    for (int c = 0; c < NumChan; c++) begin
      signal[c]             = base_signal(ModUqpsk, 64.0e3, 25.0);
      signal[c].q_power_db  = -10.0;
      signal[c].q_rate_log2 = ratio_log2[c];
      signal[c].q_offset    = offset[c];
      signal[c].sym_phase0  = 0.15 + 0.2 * real'(c);
      signal[c].sym_doppler = c % 2 == 0 ? 1.0e-4 : -1.0e-4;
      soft_target[c]        = 48;
    end
    run_cycles = longint'(30.0e-3 * Fs);
  endfunction

  // three Es/N0 on BPSK and one QPSK, soft targets all different, long
  // enough for the symbol moments to settle
  function automatic void case_snr();
    real esn0_db[NumChan] = '{3.0, 10.0, 17.0, 10.0};
    for (int c = 0; c < NumChan; c++) begin
      signal[c]             = base_signal(c == 3 ? ModQpsk : ModBpsk, 256.0e3, esn0_db[c]);
      signal[c].sym_phase0  = 0.3 + 0.15 * real'(c);
      signal[c].sym_doppler = 1.0e-4;
      soft_target[c]        = 24 + 16 * c;
    end
    run_cycles = longint'(150.0e-3 * Fs);
  endfunction

  // PM without tones, BPSK on a sine subcarrier
  function automatic void case_subcarrier();
    real sc_freq[NumChan] = '{256.0e3, 128.0e3, 64.0e3, 256.0e3};
    for (int c = 0; c < NumChan; c++) begin
      signal[c]             = base_signal(ModPm, 8.0e3, 0.0);
      signal[c].sym_rate    = 0.0;
      signal[c].subcarrier  = 1'b1;
      signal[c].sc_freq     = sc_freq[c];
      signal[c].sc_index    = c == 3 ? 0.6 : 1.0;
      signal[c].sc_sym_rate = 8.0e3;
      signal[c].cn0_db      = 65.0;
      signal[c].sym_doppler = c % 2 == 0 ? 1.0e-4 : -1.0e-4;
      soft_target[c]        = 48;
    end
    run_cycles = longint'(60.0e-3 * Fs);
  endfunction

  // cycle of channel c's sample at plant time t
  function automatic longint plant_cycle(int c, real t);
    return FirstFrame + CyclesPerSlot * c + longint'($floor(t * RateCh + 0.5)) * DecCh;
  endfunction

  function automatic void add_event(int c, real t, sup_state_e next);
    event_cycle[c][event_count[c]] = plant_cycle(c, t);
    event_state[c][event_count[c]] = next;
    event_count[c]++;
  endfunction

  // BPSK and QPSK at 256 ksym/s, BPSK and UQPSK at 1 ksym/s, 12 dB Es/N0. The
  // search level is 6 dB down, the detection follows its end, and a 6 dB fade
  // is entered as COAST and left as PULL_IN.
  function automatic void case_gear();
    mod_e modulation[NumChan] = '{ModBpsk, ModQpsk, ModBpsk, ModUqpsk};
    real  sym_rate  [NumChan] = '{256.0e3, 256.0e3, 1.0e3, 1.0e3};
    real  period;
    gear = 1'b1;
    for (int c = 0; c < NumChan; c++) begin
      signal[c]             = base_signal(modulation[c], sym_rate[c], 12.0);
      signal[c].q_power_db  = -10.0;
      signal[c].sym_phase0  = 0.35 + 0.15 * real'(c);
      signal[c].sym_doppler = c % 2 == 0 ? 1.0e-4 : -1.0e-4;
      soft_target[c]        = 48;
      period                = 1.0 / sym_rate[c];
      signal[c].fade_start.push_back(0.0);
      signal[c].fade_end.push_back(GearRise * period);
      signal[c].fade_depth_db.push_back(GearDepthDb);
      signal[c].fade_start.push_back(GearFade * period);
      signal[c].fade_end.push_back(GearBack * period);
      signal[c].fade_depth_db.push_back(GearDepthDb);
      event_count[c] = 0;
      add_event(c, (GearRise + GearEntryDelay) * period, SupPullIn);
      add_event(c, (GearRise + GearEntryDelay + GearTrackDelay) * period, SupTrack);
      add_event(c, (GearFade + GearCoastDelay) * period, SupCoast);
      add_event(c, (GearBack + GearEntryDelay) * period, SupPullIn);
      add_event(c, (GearBack + GearEntryDelay + GearTrackDelay) * period, SupTrack);
      log_end[c] = plant_cycle(c, GearLogEnd * period);
    end
    run_cycles = plant_cycle(NumChan - 1, (GearLogEnd + 16) * 1.0e-3) - FirstFrame;
  endfunction

  function automatic void configure(int unsigned run);
    runs = 1;
    gear = 1'b0;
    foreach (event_count[c]) begin
      event_count[c] = 0;
      event_next[c]  = 0;
      log_end[c]     = 0;
    end
    epoch_frames = longint'(10.0e-3 * RateCh);
    case (case_name)
      "bpsk_1k": case_bpsk(1.0e3, 360.0);
      "bpsk_16k": case_bpsk(16.0e3, 60.0);
      "bpsk_256k": case_bpsk(256.0e3, 12.0);
      "qpsk": case_qpsk();
      "uqpsk": begin
        runs = 3;
        case_uqpsk(run);
      end
      "snr": case_snr();
      "subc": case_subcarrier();
      "gear": case_gear();
      default: begin
        tb_error($sformatf("unknown case %s", case_name));
        runs = 0;
      end
    endcase
    run_cycles = longint'(tb_real_arg("run_ms", real'(run_cycles) / Fs * 1.0e3) * 1.0e-3 * Fs);

    for (int c = 0; c < NumChan; c++) begin
      used[c]                   = signal[c] != null;
      cfg[c]                    = '0;
      cfg[c].enable             = used[c];
      state[c]                  = gear ? SupSearch : SupTrack;
      loop_status[c]            = '0;
      loop_status[c].freq_lock  = 1'b1;
      loop_status[c].phase_lock = 1'b1;
      if (!used[c]) continue;
      cfg[c].modulation = signal[c].modulation;
      cfg[c].demod.subcarrier = signal[c].subcarrier;
      cfg[c].demod.sc_freq = per_ch_word(signal[c].sc_freq);
      cfg[c].demod.sym_rate =
          per_ch_word(signal[c].subcarrier ? signal[c].sc_sym_rate : signal[c].sym_rate);
      cfg[c].demod.q_rate_log2 = 3'(signal[c].q_rate_log2);
      cfg[c].demod.soft_target = 8'(soft_target[c]);
      loop_status[c].mode = signal[c].modulation == ModPm ? LoopPll : LoopCostas;
      signal[c].amplitude = cs_amplitude(signal[c].cn0_db, TotalDbfs);
    end
  endfunction

  // ===========================================================================
  // Files
  // ===========================================================================

  function automatic string stem(int unsigned run, int c);
    return $sformatf("r%0dc%0d", run, c);
  endfunction

  function automatic void open_run(int unsigned run, int case_fd);
    int fd;
    for (int c = 0; c < NumChan; c++) begin
      if (!used[c]) continue;
      plant[c] = new(signal[c], longint'(seed) * 8 + run * NumChan + c);
      plant[c].open_files(dir, stem(run, c));
      soft_fd[c]    = $fopen({dir, "/", stem(run, c), "_soft.txt"}, "w");
      sym_fd[c]     = $fopen({dir, "/", stem(run, c), "_sym.txt"}, "w");
      snr_fd[c]     = $fopen({dir, "/", stem(run, c), "_snr.txt"}, "w");
      status_fd[c]  = $fopen({dir, "/", stem(run, c), "_status.txt"}, "w");
      soft_count[c] = 0;
      sym_count[c]  = 0;
      snr_count[c]  = 0;

      // bench timing and the programmed words, for the checks
      fd            = $fopen({dir, "/", stem(run, c), "_demod.txt"}, "w");
      $fdisplay(fd, "chan %0d", c);
      $fdisplay(fd, "first_cycle %0d", FirstFrame + CyclesPerSlot * c);
      $fdisplay(fd, "index_offset %0d", FirstFrame - ChanLatency);
      $fdisplay(fd, "run_cycles %0d", run_cycles);
      $fdisplay(fd, "epoch_frames %0d", epoch_frames);
      $fdisplay(fd, "sym_rate_word %0d", cfg[c].demod.sym_rate);
      $fdisplay(fd, "sc_freq_word %0d", cfg[c].demod.sc_freq);
      $fdisplay(fd, "q_rate_log2 %0d", cfg[c].demod.q_rate_log2);
      $fdisplay(fd, "soft_target %0d", cfg[c].demod.soft_target);
      foreach (signal[c].fade_start[k]) begin
        $fdisplay(fd, "fade %.17g %.17g %.17g", signal[c].fade_start[k], signal[c].fade_end[k],
                  signal[c].fade_depth_db[k]);
      end
      for (int k = 0; k < event_count[c]; k++) begin
        $fdisplay(fd, "state %0d %0d", event_cycle[c][k], int'(event_state[c][k]));
      end
      if (gear) $fdisplay(fd, "log_end %0d", log_end[c]);
      $fclose(fd);
      $fdisplay(case_fd, "stem %s", stem(run, c));
      tb_info($sformatf(
              "run %0d chan %0d: %s sym %g q_log2 %0d offset %0d",
              run,
              c,
              signal[c].describe(),
              signal[c].sym_rate,
              signal[c].q_rate_log2,
              signal[c].q_offset
              ));
    end
  endfunction

  function automatic void close_run();
    for (int c = 0; c < NumChan; c++) begin
      if (!used[c]) continue;
      plant[c].close_files();
      $fclose(soft_fd[c]);
      $fclose(sym_fd[c]);
      $fclose(snr_fd[c]);
      $fclose(status_fd[c]);
      tb_info($sformatf(
              "chan %0d: %0d soft, %0d symbols, %0d snr, %0d plant symbols",
              c,
              soft_count[c],
              sym_count[c],
              snr_count[c],
              plant[c].symbols
              ));
    end
  endfunction

  // ===========================================================================
  // Channel stream
  // ===========================================================================

  function automatic logic signed [CsW-1:0] to_cs(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > 32767.0) rounded = 32767.0;
    if (rounded < -32768.0) rounded = -32768.0;
    return CsW'(longint'(rounded));
  endfunction

  // sample of channel c for frame index frame, channel carrier left at zero
  function automatic cs_sample_t make_cs(int c, longint frame);
    cs_sample_t sample;
    real        re;
    real        im;
    sample = '0;
    if (!used[c]) return sample;
    plant[c].bb_sample(0.0, re, im);
    plant[c].advance(DecCh);
    sample.valid = 1'b1;
    sample.chan  = ChanW'(c);
    sample.epoch = frame > 0 && frame % epoch_frames == 0;
    sample.re    = to_cs(re);
    sample.im    = to_cs(im);
    return sample;
  endfunction

  // ===========================================================================
  // Output capture
  // ===========================================================================

  demod_status_t last_status[NumChan];

  function automatic void write_status(int c);
    $fdisplay(status_fd[c], "%0d %0d %0d %0d %0d", cycle, int'(status[c].timing_lock),
              int'(status[c].sc_lock), int'(status[c].amp), int'(status[c].q_offset));
    last_status[c] = status[c];
  endfunction

  // every output is read in the cycle after it is presented, fields cast
  // one by one so that each is printed with its own width and sign
  function automatic void capture(bit epoch_now);
    int c;
    if (soft_sym.valid) begin
      c = int'(soft_sym.chan);
      tb_check(!$isunknown(soft_sym), "soft_o has unknown bits");
      tb_check(used[c], $sformatf("soft symbol on unused chan %0d", c));
      if (used[c]) begin
        $fdisplay(soft_fd[c], "%0d %0d %0d", cycle, int'(soft_sym.q_branch), int'(soft_sym.value));
        soft_count[c]++;
      end
    end
    if (sym.valid) begin
      c = int'(sym.chan);
      tb_check(!$isunknown(sym), "sym_o has unknown bits");
      tb_check(used[c], $sformatf("symbol on unused chan %0d", c));
      if (used[c]) begin
        $fdisplay(sym_fd[c], "%0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, int'(sym.timing_lock),
                  int'(sym.i), int'(sym.q), int'(sym.h1_i), int'(sym.h1_q), int'(sym.h2_i),
                  int'(sym.h2_q), longint'(sym.t_end));
        sym_count[c]++;
      end
    end
    if (snr.valid) begin
      c = int'(snr.chan);
      tb_check(!$isunknown(snr), "snr_o has unknown bits");
      tb_check(used[c], $sformatf("snr on unused chan %0d", c));
      if (used[c]) begin
        $fdisplay(snr_fd[c], "%0d %0d", cycle, int'(snr.snr));
        snr_count[c]++;
      end
    end
    for (int k = 0; k < NumChan; k++) begin
      if (!used[k]) continue;
      if (status[k].timing_lock !== last_status[k].timing_lock ||
          status[k].sc_lock !== last_status[k].sc_lock ||
          status[k].q_offset !== last_status[k].q_offset || epoch_now ||
          (gear && cycle <= log_end[k] && status[k].amp !== last_status[k].amp)) begin
        write_status(k);
      end
    end
  endfunction

  // ===========================================================================
  // Runs
  // ===========================================================================

  // outputs are judged from the second edge of the reset on
  task automatic reset_design();
    cs       = '0;
    time_now = '0;
    if (rst_n !== 1'b0) begin
      @(negedge clk);
      rst_n = 1'b0;
    end
    @(posedge clk);
    repeat (ResetCycles) begin
      @(posedge clk);
      tb_check(soft_sym.valid !== 1'b1 && sym.valid !== 1'b1 && snr.valid !== 1'b1,
               "output valid in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_once(int unsigned run, int case_fd);
    longint slot;
    longint frame;
    int     c;
    configure(run);
    if (runs == 0) return;
    open_run(run, case_fd);
    reset_design();
    cycle = 0;
    for (int k = 0; k < NumChan; k++) begin
      if (used[k]) write_status(k);
    end

    while (cycle < run_cycles + FirstFrame) begin
      @(posedge clk);
      capture(cycle >= FirstFrame && (cycle - FirstFrame) % (epoch_frames * DecCh) == 0);

      // inputs for the coming cycle, time counts ADC samples from reset release
      cycle++;
      time_now <= TimeW'(cycle);
      for (int k = 0; k < NumChan; k++) begin
        if (event_next[k] < event_count[k] && cycle >= event_cycle[k][event_next[k]]) begin
          state[k] <= event_state[k][event_next[k]];
          event_next[k]++;
        end
      end
      slot = cycle - FirstFrame;
      if (slot >= 0 && slot % CyclesPerSlot == 0) begin
        c     = int'((slot / CyclesPerSlot) % NumChan);
        frame = slot / DecCh;
        cs <= make_cs(c, frame);
      end else begin
        cs <= '0;
      end
    end

    // each used channel produced symbols, the post check judges them
    for (int k = 0; k < NumChan; k++) begin
      if (!used[k]) continue;
      tb_check(sym_count[k] > 0, $sformatf("run %0d chan %0d: no sym_o symbol", run, k));
      tb_check(soft_count[k] > 0, $sformatf("run %0d chan %0d: no soft symbol", run, k));
    end
    close_run();
  endtask

  initial begin
    int case_fd;
    dir       = tb_test_dir();
    seed      = tb_seed(1);
    case_name = tb_case("bpsk_16k");
    tb_info($sformatf("demod case %s, seed %0d, files in %s", case_name, seed, dir));
    case_fd = $fopen({dir, "/case.txt"}, "w");
    $fdisplay(case_fd, "case %s", case_name);
    runs = 1;
    for (int unsigned run = 0; run < runs && run < MaxRuns; run++) begin
      foreach (signal[c]) signal[c] = null;
      run_once(run, case_fd);
    end
    $fclose(case_fd);
    tb_finish();
  end

endmodule

// -----------------------------------------------------------------------------
// tb_backend.sv : channel back end driven at channel rate
// -----------------------------------------------------------------------------

module tb_backend;

  import tg_pkg::*;
  import tb_pkg::*;
  import tb_plant_pkg::*;

  // ===========================================================================
  // Timing of the missing wideband section
  // ===========================================================================

  localparam int unsigned FrontLat = 15;
  localparam int unsigned CsLat = FrontLat + 28;
  localparam int unsigned GroupDelay = 52;  // channel filter, cycles
  localparam int unsigned EpochLat = FrontLat + 3;
  localparam real TotalDbfs = -12.0;  // AGC target at the ADC
  localparam real ChanSpacing = 1.5e6;  // nominal carriers, baseband
  localparam int unsigned LogEvery = 64;  // channel samples per logged sample
  localparam int unsigned TruthEvery = 16;  // logged samples per truth record
  localparam int WeakKLog2 = 2;  // four frames per look below 45 dB-Hz

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  localparam longint ClockPeriod = 10;
  localparam longint ReportCycles = 2_333_333;
  localparam longint StopCycles = 466_667;  // early-end poll, 5 ms

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(ClockPeriod / 2) clk = ~clk;

  // a falling edge before the first clock edge, so the reset acts at once
  initial #1 rst_n = 1'b0;

  tb_watchdog #(.MaxCycles(64'd200_000_000)) u_watchdog (.clk(clk));

  cs_sample_t                                  cs;
  acq_sample_t                                 acq;
  loop_sample_t                                loop_smp;
  nco_update_t                                 nco;
  power_law_e   [ NumChan-1:0]                 power_law;
  logic                                        epoch_req;
  logic         [ NumChan-1:0][CarrPhaseW-1:0] epoch_phase;
  logic                                        epoch_phase_valid;
  meas_cfg_t                                   meas_cfg;
  chan_cfg_t    [ NumChan-1:0]                 cfg;
  logic         [    DacW-1:0]                 agc_word;
  logic                                        pps;
  logic         [        31:0]                 dds_word;
  logic                                        dds_valid;
  rec_word_t                                   meas_rec;
  soft_sym_t                                   soft_sym;
  event_t       [NumEvSrc-1:0]                 events;
  chan_status_t [ NumChan-1:0]                 chan_status;
  meas_status_t                                meas_status;
  logic         [   TimeW-1:0]                 time_now;

  tg_chan_branch #(
      .CsLat(CsLat)
  ) u_branch (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cs_i       (cs),
      .power_law_i(power_law),
      .acq_o      (acq),
      .loop_o     (loop_smp)
  );

  tg_core u_core (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cs_i               (cs),
      .acq_i              (acq),
      .loop_i             (loop_smp),
      .epoch_phase_i      (epoch_phase),
      .epoch_phase_valid_i(epoch_phase_valid),
      .pps_i              (pps),
      .meas_cfg_i         (meas_cfg),
      .cfg_i              (cfg),
      .agc_word_i         (agc_word),
      .nco_o              (nco),
      .power_law_o        (power_law),
      .epoch_req_o        (epoch_req),
      .dds_word_o         (dds_word),
      .dds_valid_o        (dds_valid),
      .meas_rec_o         (meas_rec),
      .soft_o             (soft_sym),
      .event_o            (events),
      .chan_status_o      (chan_status),
      .meas_status_o      (meas_status),
      .time_o             (time_now)
  );

  // ===========================================================================
  // Bench state
  // ===========================================================================

  tb_signal_cfg    signal       [NumChan];
  tb_plant         plant        [NumChan];
  tb_nco_model     nco_model    [NumChan];
  tb_record_parser parser;
  string           dir;
  string           case_name;
  int unsigned     seed;
  longint          run_cycles;
  longint          now;
  longint          epoch_index;
  longint          epochs;
  longint          nco_words;
  int              log_fd       [NumChan];
  int              record_fd;
  int              event_fd;
  int              epoch_fd;
  longint          cs_count     [NumChan];
  bit              time_checked;
  int              case_k_log2;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function automatic logic signed [NcoFreqW-1:0] nco_word(real hertz);
    return NcoFreqW'(longint'($floor(hertz / RateBb * TwoP40 + 0.5)));
  endfunction

  function automatic logic [31:0] per_ch_word(real hertz);
    return 32'(longint'($floor(hertz / RateCh * TwoP32 + 0.5)));
  endfunction

  function automatic real nominal_bb(int c);
    return (real'(c) - 1.5) * ChanSpacing;
  endfunction

  // register reset values, enabled, PM
  function automatic chan_cfg_t default_cfg(int c);
    chan_cfg_t value;
    value                     = '0;
    value.enable              = 1'b1;
    value.modulation          = ModPm;
    value.nominal             = nco_word(nominal_bb(c));
    value.acq.search_bins     = 12'd1405;
    value.acq.k_log2          = 2'd0;
    value.acq.m8              = 1'b0;
    value.acq.ratio_thr       = 16'h0300;
    value.acq.var_thr         = 16'h0400;
    value.acq.search_timeout  = 20'd91146;
    value.loop.bw             = Bw100;
    value.loop.lock_thr       = 16'h2000;
    value.loop.flock_thr      = 16'h2000;
    value.loop.lock_count     = 8'd16;
    value.loop.pullin_timeout = 20'd45573;
    value.loop.coast_timeout  = 20'd91146;
    value.loop.narrow_dwell   = 16'd9115;
    value.loop.sbt_window     = 16'd9115;
    value.demod.soft_target   = 8'd64;
    value.tone.consist_thr    = 16'h1000;
    return value;
  endfunction

  // one PM tone in both the plant and the channel configuration
  function automatic void add_tone(int c, int k, real hertz, real index_rad);
    signal[c].tones         = k + 1;
    signal[c].tone_freq[k]  = hertz;
    signal[c].tone_index[k] = index_rad;
    signal[c].tone_aid[k]   = hertz / 2.2e9;
    cfg[c].tone.enable[k]   = 1'b1;
    cfg[c].tone.freq[k]     = per_ch_word(hertz);
    cfg[c].tone.index[k]    = 16'(longint'($floor(index_rad * 8192.0 + 0.5)));
    cfg[c].tone.aid[k]      = 32'(longint'($floor(hertz / 2.2e9 * TwoP32 + 0.5)));
  endfunction

  function automatic loop_bw_e bw_code(int code);
    return loop_bw_e'(code[2:0]);
  endfunction

  function automatic real bw_hertz(loop_bw_e code);
    case (code)
      Bw10:    return 10.0;
      Bw30:    return 30.0;
      Bw100:   return 100.0;
      Bw300:   return 300.0;
      Bw1000:  return 1000.0;
      default: return 2000.0;
    endcase
  endfunction

  // Doppler offset and rate that keep the carrier inside +-250 kHz for the run
  function automatic void draw_doppler(tb_random rng, tb_signal_cfg s, real span_s);
    real sign;
    s.offset = (2.0 * rng.uniform() - 1.0) * 250.0e3;
    sign     = rng.uniform() < 0.5 ? -1.0 : 1.0;
    if (s.offset + sign * 10.0e3 * span_s > 250.0e3 || s.offset + sign * 10.0e3 * span_s < -250.0e3) begin
      sign = -sign;
    end
    s.rate   = sign * 10.0e3;
    s.phase0 = rng.uniform();
  endfunction

  // C/N0 per bandwidth that gives a loop SNR near 15 dB with a 1.0 rad tone
  function automatic real rms_cn0(loop_bw_e code);
    case (code)
      Bw10, Bw30, Bw100: return 38.0;
      Bw300:             return 43.0;
      Bw1000:            return 48.0;
      default:           return 51.0;
    endcase
  endfunction

  // suppressed-carrier cases, then further PM cases
  `include "tb_backend_sc.svh"
  `include "tb_backend_pm.svh"
  `include "tb_backend_bad.svh"
  `include "tb_backend_stale.svh"

  task automatic configure(string name);
    tb_random rng;
    int       bw_arg;
    real      run_ms;
    bit       known;
    rng                    = new(seed);

    meas_cfg               = '0;
    meas_cfg.epoch_count   = 7'd10;
    meas_cfg.epoch_step    = 48'(longint'($floor(65536.0 * Fs / 100.0 + 0.5)));
    meas_cfg.pps_tolerance = 16'd933;
    meas_cfg.dds_chan      = '0;
    meas_cfg.dds_scale     = 32'(longint'($floor(TwoP32 * Fs / DdsClock + 0.5)));
    agc_word               = 12'd2048;
    case_k_log2            = WeakKLog2;
    pm_defaults();
    bad_defaults();
    stale_defaults();

    for (int c = 0; c < NumChan; c++) begin
      signal[c]            = new();
      signal[c].nominal    = IfRef - nominal_bb(c);
      signal[c].modulation = ModPm;
      cfg[c]               = default_cfg(c);
    end

    bw_arg = tb_int_arg("bw", -1);
    case (name)
      // use case 1: 38 dB-Hz, Doppler within +-250 kHz at 10 kHz/s, 1.0 rad tone
      "uc1": begin
        run_ms = 450.0;
        for (int c = 0; c < NumChan; c++) begin
          draw_doppler(rng, signal[c], run_ms * 1.0e-3);
          signal[c].cn0_db = 38.0;
          add_tone(c, 0, 100.0e3, 1.0);
          if (bw_arg >= 0) cfg[c].loop.bw = bw_code(bw_arg);
        end
      end

      // short run for make test: 50 dB-Hz, Doppler within +-200 kHz at 10 kHz/s
      "quick": begin
        run_ms      = 200.0;
        case_k_log2 = 0;
        for (int c = 0; c < NumChan; c++) begin
          draw_doppler(rng, signal[c], run_ms * 1.0e-3);
          signal[c].offset = 0.8 * signal[c].offset;
          signal[c].cn0_db = 50.0;
          add_tone(c, 0, 100.0e3, 1.0);
        end
      end

      // phase error against theory, one bandwidth on every channel
      "rms": begin
        run_ms = 1500.0;
        for (int c = 0; c < NumChan; c++) begin
          signal[c].offset = (2.0 * rng.uniform() - 1.0) * 100.0e3;
          signal[c].phase0 = rng.uniform();
          cfg[c].loop.bw   = bw_code(bw_arg >= 0 ? bw_arg : 2);
          signal[c].cn0_db = rms_cn0(cfg[c].loop.bw);
          add_tone(c, 0, 100.0e3, 1.0);
        end
      end

      // lock held at 35 dB-Hz in the 10 Hz loop, acquired at 41 dB-Hz first
      "hold35": begin
        run_ms = 2500.0;
        for (int c = 0; c < NumChan; c++) begin
          signal[c].offset = (2.0 * rng.uniform() - 1.0) * 100.0e3;
          signal[c].phase0 = rng.uniform();
          signal[c].cn0_db = 41.0;
          signal[c].fade_start.push_back(1.0);
          signal[c].fade_end.push_back(1.0e9);
          signal[c].fade_depth_db.push_back(6.0);
          cfg[c].loop.bw = Bw10;
          add_tone(c, 0, 100.0e3, 1.0);
        end
      end

      // loop gain by a phase injection near the loop's natural frequency
      "gain": begin
        run_ms = 4500.0;
        for (int c = 0; c < NumChan; c++) begin
          signal[c].offset      = (2.0 * rng.uniform() - 1.0) * 100.0e3;
          signal[c].phase0      = rng.uniform();
          signal[c].cn0_db      = c == 0 ? 35.0 : c == 1 ? 38.0 : 60.0;
          cfg[c].loop.bw        = bw_code(bw_arg >= 0 ? bw_arg : 2);
          signal[c].inject_rad  = tb_real_arg("inject_rad", 0.25);
          signal[c].inject_freq = tb_real_arg("inject_hz", 0.14 * bw_hertz(cfg[c].loop.bw));
          add_tone(c, 0, 100.0e3, 1.0);
        end
      end

      default: begin
        known = configure_sc(name, rng, run_ms) || configure_pm(name, rng, run_ms) ||
            configure_bad(name, rng, run_ms) || configure_stale(name, rng, run_ms);
        if (!known) begin
          tb_error($sformatf("unknown case %s", name));
          run_ms = 1.0;
        end
      end
    endcase

    // acquisition settings and enabled channels for every case
    for (int c = 0; c < NumChan; c++) begin
      cfg[c].acq.k_log2 = 2'(tb_int_arg("k_log2", case_k_log2));
      cfg[c].enable     = c < tb_int_arg("chans", NumChan);
    end

    // directed C/N0 and Doppler for every channel
    if ($test$plusargs("cn0_db")) begin
      for (int c = 0; c < NumChan; c++) signal[c].cn0_db = tb_real_arg("cn0_db", 0.0);
    end
    if ($test$plusargs("offset_hz")) begin
      for (int c = 0; c < NumChan; c++) begin
        signal[c].offset = tb_real_arg("offset_hz", 0.0);
        signal[c].rate   = tb_real_arg("rate_hz", 0.0);
      end
    end

    run_ms     = tb_real_arg("run_ms", run_ms);
    run_cycles = longint'(run_ms * 1.0e-3 * Fs);

    for (int c = 0; c < NumChan; c++) begin
      signal[c].amplitude = cs_amplitude(signal[c].cn0_db, TotalDbfs);
      plant[c]            = new(signal[c], longint'(seed) * 4 + c);
      plant[c].start_at(-longint'(GroupDelay));
      plant[c].open_files(dir, $sformatf("ch%0d", c));
      nco_model[c] = new(c % 2, FrontLat);
      log_fd[c]    = $fopen($sformatf("%s/ch%0d_track.bin", dir, c), "wb");
      tb_info($sformatf("chan %0d: %s bw %0d", c, signal[c].describe(), cfg[c].loop.bw));
    end
  endtask

  // ===========================================================================
  // Channel stream and NCO emulation
  // ===========================================================================

  function automatic logic signed [CsW-1:0] to_cs(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > 32767.0) rounded = 32767.0;
    if (rounded < -32768.0) rounded = -32768.0;
    return CsW'(longint'(rounded));
  endfunction

  // one tracking log sample: index, phase error, true and loop frequency, status
  function automatic void log_track(int c, longint index, real error_cycles);
    real loop_hz;
    real true_hz;
    loop_hz = real'($signed(chan_status[c].loop.freq)) / 256.0 * RateBb / TwoP40;
    true_hz = -(signal[c].nominal - IfRef + plant[c].doppler);
    write_double(log_fd[c], real'(index));
    write_double(log_fd[c], error_cycles);
    write_double(log_fd[c], true_hz);
    write_double(log_fd[c], loop_hz);
    write_double(log_fd[c], real'(chan_status[c].state));
    write_double(log_fd[c], real'(chan_status[c].loop.mode));
    write_double(log_fd[c], real'(chan_status[c].loop.bw));
    write_double(log_fd[c], real'({chan_status[c].loop.phase_lock, chan_status[c].loop.freq_lock}));
  endfunction

  // sample of channel c with ADC index n for the coming cycle
  function automatic cs_sample_t make_cs(int c, longint index);
    cs_sample_t sample;
    real        nco_phase;
    real        re;
    real        im;
    real        error_cycles;
    longint     signal_index;

    signal_index = index - GroupDelay;
    if (plant[c].n != signal_index) begin
      tb_error($sformatf("chan %0d plant at %0d, expected %0d", c, plant[c].n, signal_index));
    end
    nco_phase = nco_model[c].phase_at(signal_index);
    bad_apply(c);
    stale_apply(c);
    plant[c].bb_sample(nco_phase, re, im);

    if (cs_count[c] % LogEvery == 0) begin
      error_cycles = wrap_cycles(plant[c].bb_carrier_phase() - nco_phase);
      log_track(c, signal_index, error_cycles);
      if (cs_count[c] % (LogEvery * TruthEvery) == 0) plant[c].write_truth();
    end
    cs_count[c]++;

    sample.valid = 1'b1;
    sample.chan  = ChanW'(c);
    sample.epoch = index == epoch_index;
    sample.re    = to_cs(re);
    sample.im    = to_cs(im);
    plant[c].advance(DecCh);
    return sample;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    longint next;
    longint slot;
    int     c;
    if (!rst_n) begin
      // the edge that ends cycle -1 is the first one out of reset
      now               <= -1;
      cs                <= '0;
      epoch_phase_valid <= 1'b0;
    end else begin
      next = now + 1;

      // time base agrees with the design's sample counter
      if (now >= 0 && (!time_checked || now % 1_000_000 == 0)) begin
        tb_check(time_now == TimeW'(now), $sformatf("time_o %0d in bench cycle %0d", time_now, now
                 ));
        time_checked = 1'b1;
      end

      // frequency words and soft resets
      if (nco.valid && cfg[nco.chan].enable) begin
        nco_model[nco.chan].update(now, longint'($signed(nco.freq)));
        nco_words++;
      end
      for (int k = 0; k < NumChan; k++) begin
        if (!cfg[k].enable) nco_model[k].clear(now - FrontLat);
      end

      // epoch strobe: flag and carrier phase snapshot
      if (epoch_req) begin
        tb_check(now % 16 == 0, $sformatf("epoch at %0d, not a frame boundary", now));
        epoch_index = now;
        epochs++;
      end
      if (epochs > 0 && next == epoch_index + EpochLat) begin
        $fwrite(epoch_fd, "%0d", epoch_index);
        for (int k = 0; k < NumChan; k++) begin
          epoch_phase[k] <= nco_model[k].integrated_at(epoch_index);
          $fwrite(epoch_fd, " %0d", nco_model[k].integrated_at(epoch_index));
        end
        $fwrite(epoch_fd, "\n");
        epoch_phase_valid <= 1'b1;
      end else begin
        epoch_phase_valid <= 1'b0;
      end

      // channel stream for the coming cycle
      slot = next - CsLat;
      if (slot >= 0 && slot % CyclesPerSlot == 0) begin
        c = int'((slot / CyclesPerSlot) % NumChan);
        cs <= make_cs(c, slot - CyclesPerSlot * c);
      end else begin
        cs <= '0;
      end

      now <= next;
    end
  end

  // ===========================================================================
  // Records and events
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (meas_rec.valid) begin
        $fdisplay(record_fd, "%0d %0d %0d %08h", now, meas_rec.chan, meas_rec.last, meas_rec.data);
        parser.push(meas_rec.data, meas_rec.last, now);
        if (meas_rec.last) begin
          tb_check(parser.done[$].header.chan == meas_rec.chan,
                   "record header channel differs from rec_o.chan");
        end
      end
      for (int s = 0; s < NumEvSrc; s++) begin
        if (events[s].valid) begin
          $fdisplay(event_fd, "%0d %0d %0d %0d %0d", now, s, events[s].chan, events[s].code,
                    events[s].arg);
        end
      end
    end
  end

  // ===========================================================================
  // Run speed
  // ===========================================================================

  // Process CPU time and monotonic wall time in ms, by Verilator's inline C++.
  // The wall clock is taken modulo 10^6 s, so a run crossing the wrap is
  // corrected by the caller.
  function automatic int cpu_ms();
    return $c("(int)(std::clock() / (CLOCKS_PER_SEC / 1000))");
  endfunction

  function automatic int wall_ms();
    return $c(
        "[] { timespec t; clock_gettime(CLOCK_MONOTONIC, &t); ",
        "return (int)((t.tv_sec % 1000000) * 1000 + t.tv_nsec / 1000000); }()"
    );
  endfunction

  function automatic string speed_text(int cpu_start, int wall_start);
    real signal_ms;
    real cpu_min;
    real wall_min;
    int  wall_spent;
    signal_ms  = real'(now) / Fs * 1.0e3;
    cpu_min    = real'(cpu_ms() - cpu_start) / 60.0e3;
    wall_spent = wall_ms() - wall_start;
    if (wall_spent < 0) wall_spent += 1_000_000_000;
    wall_min = real'(wall_spent) / 60.0e3;
    if (cpu_min <= 0.0) cpu_min = 1.0e-6;
    if (wall_min <= 0.0) wall_min = 1.0e-6;
    return $sformatf(
        "speed: %.1f ms of signal in %.1f s CPU and %.1f s wall, %.2f ms per CPU minute, %.2f ms per wall minute",
        signal_ms,
        cpu_min * 60.0,
        wall_min * 60.0,
        signal_ms / cpu_min,
        signal_ms / wall_min
    );
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int fd;
    int cpu_start;
    int wall_start;
    cpu_start   = cpu_ms();
    wall_start  = wall_ms();
    dir         = tb_test_dir();
    seed        = tb_seed(1);
    case_name   = tb_case("uc1");
    parser      = new(1'b0);
    pps         = 1'b0;
    epoch_phase = '0;
    epoch_index = -1;
    record_fd   = $fopen({dir, "/records.txt"}, "w");
    event_fd    = $fopen({dir, "/events.txt"}, "w");
    epoch_fd    = $fopen({dir, "/epochs.txt"}, "w");
    configure(case_name);

    fd = $fopen({dir, "/bench.txt"}, "w");
    $fdisplay(fd, "case %s", case_name);
    $fdisplay(fd, "seed %0d", seed);
    $fdisplay(fd, "run_cycles %0d", run_cycles);
    $fdisplay(fd, "log_every %0d", LogEvery);
    $fdisplay(fd, "total_dbfs %.17g", TotalDbfs);
    for (int c = 0; c < NumChan; c++) begin
      $fdisplay(fd, "chan %0d bw %0d nominal_bb %.17g inject %.17g %.17g", c, cfg[c].loop.bw,
                nominal_bb(c), signal[c].inject_rad, signal[c].inject_freq);
    end
    $fclose(fd);

    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    tb_info($sformatf("case %s seed %0d, %0d cycles", case_name, seed, run_cycles));

    // wait in long steps, because waking on every edge costs run time
    while (now < run_cycles && !bad_stop) begin
      #(ClockPeriod * (run_cycles - now < StopCycles ? run_cycles - now : StopCycles));
      if (now % ReportCycles >= StopCycles && now < run_cycles && !bad_stop) continue;
      tb_info($sformatf(
              "%0d ms: states %0d %0d %0d %0d, looks %0d %0d %0d %0d, epochs %0d",
              now / 93333,
              chan_status[0].state,
              chan_status[1].state,
              chan_status[2].state,
              chan_status[3].state,
              chan_status[0].looks,
              chan_status[1].looks,
              chan_status[2].looks,
              chan_status[3].looks,
              epochs
              ));
    end
    @(negedge clk);

    for (int c = 0; c < NumChan; c++) begin
      plant[c].close_files();
      $fclose(log_fd[c]);
    end
    $fclose(record_fd);
    $fclose(event_fd);
    $fclose(epoch_fd);
    bad_close();
    pm_close();
    stale_close();

    // the wideband section's work was done, and the core answered it
    tb_check(nco_words > 0, "no NCO word from the core");
    tb_check(epochs > 0, "no epoch from the core");
    tb_check(parser.done.size() > 0, "no measurement record from the core");
    tb_info($sformatf(
            "%0d NCO words, %0d epochs, %0d records", nco_words, epochs, parser.done.size()));
    tb_info(speed_text(cpu_start, wall_start));
    tb_finish();
  end

endmodule

// -----------------------------------------------------------------------------
// tb_backend_pm.svh : further PM back-end cases
// -----------------------------------------------------------------------------

// ===========================================================================
// Case state
// ===========================================================================

localparam real DdsClock = 400.0e6;
localparam int unsigned SidebandTestTicks = 2304;  // 72 blocks, 25 ms per test

real pm_dds_dwell_s;  // dds_chan rotation period, 0 keeps channel 0
real pm_commit_hold_s;  // time in TRACK at the configured bandwidth before the commit
loop_bw_e pm_commit_bw;
real pm_index_time_s[NumChan];  // programmed tone index change, -1 none
real pm_index_rad[NumChan];
int pm_case_fd;
int pm_dds_fd;
longint pm_ready_cycle[NumChan];
bit pm_committed[NumChan];
bit pm_bw_request[NumChan];
bit pm_index_request[NumChan];
bit pm_commit_tick[NumChan];
bit pm_index_done[NumChan];

// ===========================================================================
// Helpers
// ===========================================================================

// Bessel function of the first kind by its power series, enough below 4 rad
function automatic real pm_bessel(int order, real x);
  real term;
  real sum;
  term = 1.0;
  for (int k = 1; k <= order; k++) term = term * (x / 2.0) / real'(k);
  sum = 0.0;
  for (int k = 0; k < 30; k++) begin
    sum  = sum + term;
    term = -term * (x / 2.0) * (x / 2.0) / (real'(k + 1) * real'(k + 1 + order));
  end
  return sum;
endfunction

// expected tone amplitude on the PM quadrature output, channel-stream LSB, before
// the carrier level of the run is set
function automatic real pm_tone_amplitude(int c, int k);
  real value;
  value = 2.0 * cs_amplitude(signal[c].cn0_db, TotalDbfs) * pm_bessel(1, signal[c].tone_index[k]);
  for (int i = 0; i < signal[c].tones; i++) begin
    if (i != k) value = value * pm_bessel(0, signal[c].tone_index[i]);
  end
  return value;
endfunction

function automatic void pm_note(string text);
  if (pm_case_fd != 0) $fdisplay(pm_case_fd, "%s", text);
endfunction

// Doppler within +-span Hz, rate of 10 kHz/s moving inwards
function automatic void pm_doppler(tb_random rng, int c, real span_hz, real rate_hz);
  signal[c].offset = (2.0 * rng.uniform() - 1.0) * span_hz;
  signal[c].rate   = signal[c].offset > 0.0 ? -rate_hz : rate_hz;
  signal[c].phase0 = rng.uniform();
endfunction

// settings of the built-in cases, and the case file of every run
function automatic void pm_defaults();
  pm_dds_dwell_s   = 0.0;
  pm_commit_hold_s = -1.0;
  pm_commit_bw     = Bw10;
  pm_dds_fd        = 0;
  for (int c = 0; c < NumChan; c++) begin
    pm_index_time_s[c] = -1.0;
    pm_index_rad[c]    = 0.0;
  end
  pm_case_fd = $fopen({dir, "/pm_case.txt"}, "w");
endfunction

function automatic void pm_close();
  $fclose(pm_case_fd);
  if (pm_dds_fd != 0) $fclose(pm_dds_fd);
  pm_case_fd = 0;
  pm_dds_fd  = 0;
endfunction

// ===========================================================================
// Cases
// ===========================================================================

// Returns 1 when the case is known here and sets it up.
function automatic bit configure_pm(string name, tb_random rng, inout real run_ms);
  real reverse_s;

  case (name)
    // DDS word against the true IF, 10 Hz loops at 60 dB-Hz, 2 kHz loops without noise
    "dds": begin
      run_ms         = 1700.0;
      case_k_log2    = 0;
      pm_dds_dwell_s = 5.0e-3;
      pm_dds_fd      = $fopen({dir, "/dds.txt"}, "w");
      pm_note($sformatf("dds_clock %.17g", DdsClock));
      for (int c = 0; c < NumChan; c++) begin
        pm_doppler(rng, c, 100.0e3, c >= 2 ? 10.0e3 : 0.0);
        signal[c].cn0_db = 60.0;
        signal[c].noise  = c % 2 == 0;
        cfg[c].loop.bw   = c % 2 == 0 ? Bw10 : Bw2000;
        add_tone(c, 0, 100.0e3, 1.0);
      end
    end

    // tone phase deviation at 45, 55 and 65 dB-Hz, 1.25 ms epochs
    "tonedev": begin
      run_ms               = 600.0;
      case_k_log2          = 1;
      meas_cfg.epoch_count = 7'd100;
      meas_cfg.epoch_step  = 48'(longint'($floor(65536.0 * Fs / 800.0 + 0.5)));
      for (int c = 0; c < NumChan; c++) begin
        pm_doppler(rng, c, 100.0e3, 0.0);
        signal[c].cn0_db = c == 1 ? 55.0 : c == 2 ? 65.0 : 45.0;
        add_tone(c, 0, 100.0e3, 1.0);
      end
    end

    // ranging chain of a 20 kHz minor and a 100 kHz major tone at 60 dB-Hz, channel 1
    // without its minor tone and channel 2 with the minor tone 0.06 cycles off
    "ambig": begin
      run_ms      = 300.0;
      case_k_log2 = 0;
      for (int c = 0; c < NumChan; c++) begin
        pm_doppler(rng, c, 100.0e3, c == 3 ? 10.0e3 : 0.0);
        signal[c].cn0_db = 60.0;
        add_tone(c, 0, 100.0e3, 1.0);
        add_tone(c, 1, 20.0e3, 0.8);
        if (c == 2) signal[c].tone_phase0[1] = 0.06;
        cfg[c].tone.chain_en        = 5'b00011;
        cfg[c].tone.chain[0].enable = 1'b1;
        cfg[c].tone.chain[0].tone_a = 3'd1;
        cfg[c].tone.chain[0].ratio  = 8'd1;
        cfg[c].tone.chain[1].enable = 1'b1;
        cfg[c].tone.chain[1].tone_a = 3'd0;
        cfg[c].tone.chain[1].ratio  = 8'd5;
        for (int k = 0; k < 2; k++) begin
          cfg[c].tone.amp_thr[k] = 16'(longint'($floor(0.5 * pm_tone_amplitude(c, k))));
        end
        if (c == 1) signal[c].tones = 1;
      end
    end

    // bandwidth commit to 10 Hz from 300 Hz and from 100 Hz, each 30 ms after the
    // loop has applied the configured bandwidth in TRACK
    "narrow": begin
      run_ms           = 1100.0;
      case_k_log2      = 1;
      pm_commit_hold_s = 0.03;
      pm_commit_bw     = Bw10;
      for (int c = 0; c < NumChan; c++) begin
        pm_doppler(rng, c, 100.0e3, 10.0e3);
        signal[c].cn0_db = 38.0;
        cfg[c].loop.bw   = c < 2 ? Bw300 : Bw100;
        add_tone(c, 0, 100.0e3, 1.0);
      end
    end

    // carriers at the band edge: guard band at +-290 kHz with the upper or lower
    // sideband outside the usable band, and +-250 kHz with 100 and 200 kHz tones
    "edge": begin
      run_ms      = 450.0;
      case_k_log2 = 1;
      for (int c = 0; c < NumChan; c++) begin
        signal[c].offset       = (c % 2 == 0 ? 1.0 : -1.0) * (c < 2 ? 290.0e3 : 250.0e3);
        signal[c].rate         = 0.0;
        signal[c].phase0       = rng.uniform();
        signal[c].cn0_db       = 45.0;
        cfg[c].acq.search_bins = 12'd1792;
        add_tone(c, 0, 100.0e3, 1.0);
        if (c >= 2) add_tone(c, 1, 200.0e3, 0.5);
      end
    end

    // sweep reversing at 20, 35, 50 and 65 ms, inside the first M-window
    "sweep": begin
      run_ms      = 450.0;
      case_k_log2 = 1;
      for (int c = 0; c < NumChan; c++) begin
        reverse_s = 0.02 + 0.015 * real'(c);
        pm_doppler(rng, c, 200.0e3, 10.0e3);
        signal[c].cn0_db = 45.0;
        signal[c].rate_time.push_back(reverse_s);
        signal[c].rate_value.push_back(-signal[c].rate);
        add_tone(c, 0, 100.0e3, 1.0);
        pm_note($sformatf("reverse %0d %.17g", c, reverse_s));
      end
    end

    // tone index from 1.0 to 1.4 rad at 350 ms, programmed on channels 2 and 3 only
    "index14": begin
      run_ms      = 700.0;
      case_k_log2 = 1;
      for (int c = 0; c < NumChan; c++) begin
        pm_doppler(rng, c, 100.0e3, 10.0e3);
        signal[c].cn0_db       = 45.0;
        cfg[c].loop.sbt_window = 16'(SidebandTestTicks);
        add_tone(c, 0, 100.0e3, 1.0);
        signal[c].index_time   = 0.35;
        signal[c].index_new[0] = 1.4;
        if (c >= 2) begin
          pm_index_time_s[c] = 0.35;
          pm_index_rad[c]    = 1.4;
        end
        pm_note($sformatf("index %0d %.17g %.17g %0d", c, 0.35, 1.4, c >= 2));
      end
    end

    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ===========================================================================
// Run-time actions and logs
// ===========================================================================

// DDS words with the channel selected when they leave
always @(posedge clk) begin
  if (rst_n && dds_valid && pm_dds_fd != 0) begin
    $fdisplay(pm_dds_fd, "%0d %0d %0d", now, meas_cfg.dds_chan, dds_word);
  end
end

// Configuration changes are made on the falling edge, so the design takes them
// at the next rising edge without a race.
always @(negedge clk) begin
  if (!rst_n) begin
    for (int c = 0; c < NumChan; c++) begin
      pm_ready_cycle[c] = -1;
      pm_committed[c]   = 1'b0;
      pm_index_done[c]  = 1'b0;
    end
  end else begin
    // dds_chan stepped through the channels
    if (pm_dds_dwell_s > 0.0 && now > 0 && now % longint'(pm_dds_dwell_s * Fs) == 0) begin
      meas_cfg.dds_chan = meas_cfg.dds_chan + 1'b1;
      $fdisplay(pm_dds_fd, "%0d switch %0d", now + 1, meas_cfg.dds_chan);
    end

    for (int c = 0; c < NumChan; c++) begin
      // Time the commit from the applied bandwidth in the status, because the
      // loop enters PLL at 300 Hz and reaches a narrower configured bandwidth
      // only at its own step. The hold starts again whenever it is lost.
      if (pm_commit_hold_s >= 0.0 && !pm_committed[c]) begin
        if (chan_status[c].state != SupTrack || chan_status[c].loop.bw != cfg[c].loop.bw) begin
          pm_ready_cycle[c] = -1;
        end else if (pm_ready_cycle[c] < 0) begin
          pm_ready_cycle[c] = now;
        end else if (now - pm_ready_cycle[c] >= longint'(pm_commit_hold_s * Fs)) begin
          pm_bw_request[c] = 1'b1;
          pm_committed[c]  = 1'b1;
        end
      end

      // programmed tone index change at a set time
      if (pm_index_time_s[c] >= 0.0 && !pm_index_done[c] &&
          now >= longint'(pm_index_time_s[c] * Fs)) begin
        pm_index_request[c] = 1'b1;
        pm_index_done[c]    = 1'b1;
      end
    end
  end
end

// ===========================================================================
// Bandwidth and tone-index commits
// ===========================================================================

// A request waits for the channel's loop tick and is applied in the next
// cycle, as a commit through the registers is. A new tone index is a new
// setting, so it advances the channel's generation, while a bandwidth
// commit does not.
always @(negedge clk) begin
  if (!rst_n) begin
    for (int c = 0; c < NumChan; c++) begin
      pm_bw_request[c]    = 1'b0;
      pm_index_request[c] = 1'b0;
      pm_commit_tick[c]   = 1'b0;
    end
  end else begin
    for (int c = 0; c < NumChan; c++) begin
      if (pm_commit_tick[c]) begin
        if (pm_bw_request[c]) begin
          cfg[c].loop.bw   = pm_commit_bw;
          pm_bw_request[c] = 1'b0;
          pm_note($sformatf("commit %0d %0d %0d", c, now + 1, pm_commit_bw));
        end
        if (pm_index_request[c]) begin
          cfg[c].tone.index[0] = 16'(longint'($floor(pm_index_rad[c] * 8192.0 + 0.5)));
          cfg[c].gen           = cfg[c].gen + 1'b1;
          pm_index_request[c]  = 1'b0;
          pm_note($sformatf("index_commit %0d %0d", c, now + 1));
        end
      end
      pm_commit_tick[c] = (pm_bw_request[c] || pm_index_request[c]) &&
                          loop_smp.valid && int'(loop_smp.chan) == c;
    end
  end
end

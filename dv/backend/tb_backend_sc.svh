// -----------------------------------------------------------------------------
// tb_backend_sc.svh : suppressed-carrier back-end cases
// -----------------------------------------------------------------------------

// ===========================================================================
// Settings shared by the cases
// ===========================================================================

localparam real ScCrossover = 64.0e3;  // line search at and above, sym/s
localparam real ScHighRate = 256.0e3;
localparam real ScLowRate = 1.0e3;
localparam int unsigned ScStatusEvery = 4096;  // cycles per status row
localparam int unsigned ScStatusFields = 5;  // per channel
localparam real ScLockWithin = 0.4;  // line search, s
localparam real ScLineHold = 0.07;  // settling and 40 ms of symbols, s
localparam real ScTemplateHold = 2.0;
localparam real ScTemplateLockWithin = 1.5;  // template search, s
localparam real ScStepAt = 0.45;  // UQPSK phase step, s
localparam real ScStepHold = 0.125;  // settling, the 100 ms end window and a margin, s
localparam real ScStepReturnBy = 0.8;  // latest TRACK return after the step, s
localparam longint ScSoftGrace = 256;  // cycles after a mode change
localparam real ScBerEbN0 = 6.79;  // BER 1e-3 in theory, channel 1, dB
localparam real ScBerStep = 0.5;  // channel 0 below it, channels 2 and 3 above, dB
localparam real ScBerRun = 0.8;  // s
localparam longint ScStreamCycles = longint'(0.18 * Fs);  // stream kept at the end of a BER run

typedef struct packed {
  logic [ChanW-1:0] chan;
  logic [63:0]      cycle;
  mod_e             modulation;
} sc_switch_t;

bit               sc_active = 1'b0;
int               sc_soft_fd;
int               sc_status_fd;
int               sc_case_fd;
sc_switch_t       sc_switches                  [      $];
longint           sc_switch_tick               [NumChan];
real              sc_stop_hold_s = 0.0;
longint           sc_stop_every = ReportCycles;
longint           sc_cap_cycles = -1;
longint           sc_hold_from = 0;
longint           sc_good_from                 [NumChan];
logic       [3:0] sc_soft_mode                 [NumChan];
longint           sc_mode_changed              [NumChan];
longint           sc_soft_count                [NumChan] [2];
bit               sc_stream_on = 1'b0;
int               sc_stream_fd;

// the measurement-record cases share the case file and the stop rule
`include "tb_backend_meas.svh"

// ===========================================================================
// Case helpers
// ===========================================================================

// one suppressed-carrier channel in both the plant and the configuration
function automatic void sc_channel(int c, tb_random rng, mod_e modulation, real sym_rate,
                                   real cn0_db);
  signal[c].modulation     = modulation;
  signal[c].sym_rate       = sym_rate;
  signal[c].cn0_db         = cn0_db;
  signal[c].q_rate_log2    = 0;
  signal[c].q_power_db     = 0.0;
  cfg[c].modulation        = modulation;
  cfg[c].demod.sym_rate    = per_ch_word(sym_rate);
  cfg[c].demod.q_rate_log2 = '0;
  cfg[c].acq.line_min_rate = per_ch_word(ScCrossover);
  cfg[c].loop.bw           = sym_rate >= ScCrossover ? Bw100 : Bw30;

  // template thresholds of the specification at 1 ksym/s
  if (sym_rate < ScCrossover) begin
    cfg[c].acq.ratio_thr = 16'h0140;
    cfg[c].acq.var_thr   = 16'h0400;
  end

  // symbol clock coherent with a 2.2 GHz carrier
  signal[c].sym_aid    = 1.0 / 2.2e9;
  signal[c].sym_phase0 = rng.uniform();

  // Q 10 dB below I at half the I rate, starting on either I boundary
  if (modulation == ModUqpsk) begin
    signal[c].q_rate_log2    = 1;
    signal[c].q_power_db     = -10.0;
    signal[c].q_aligned      = 1'b1;
    signal[c].q_offset       = rng.below(2);
    cfg[c].demod.q_rate_log2 = 3'd1;
  end
endfunction

// total C/N0 that gives a symbol energy to noise density, dB
function automatic real sc_cn0_for(real es_n0_db, real sym_rate);
  return es_n0_db + 10.0 * $log10(sym_rate);
endfunction

function automatic void sc_switch_at(int c, real time_s, mod_e modulation);
  sc_switch_t entry;
  int         position;
  entry.chan       = ChanW'(c);
  entry.cycle      = 64'(longint'(time_s * Fs));
  entry.modulation = modulation;

  // kept in time order, because the cases add each channel's switches together
  position         = 0;
  while (position < sc_switches.size() && sc_switches[position].cycle <= entry.cycle) begin
    position++;
  end
  sc_switches.insert(position, entry);
  $fdisplay(sc_case_fd, "switch %0d %.17g %0d", c, time_s, modulation);
endfunction

// ===========================================================================
// Cases
// ===========================================================================

// Returns 1 when the case is known here and sets it up.
function automatic bit configure_sc(string name, tb_random rng, inout real run_ms);
  real angle;
  real commit_s;
  real ebn0;
  real first_deg;
  real spacing_deg;
  int  trial;

  sc_case_fd = $fopen({dir, "/sc_case.txt"}, "w");
  $fdisplay(sc_case_fd, "case %s", name);
  $fdisplay(sc_case_fd, "crossover %.17g", ScCrossover);

  case (name)
    // Line search at 256 ksym/s from +-250 kHz at 10 kHz/s. With the
    // bench's noise white over R_CH the x^2 line is lost below about
    // 55 dB-Hz and the x^4 line below about 67 dB-Hz in one-frame looks, and
    // the symbol path is specified from Es/N0 5 dB (59 dB-Hz), so these runs
    // sit at 60 and 70 dB-Hz. +cn0_db sets a weaker case.
    "bpsk_line", "uqpsk_line": begin
      run_ms         = 1.0e3 * (ScLockWithin + ScLineHold);
      sc_stop_hold_s = tb_real_arg("hold_ms", 1.0e3 * ScLineHold) * 1.0e-3;
      sc_stop_every  = StopCycles;
      for (int c = 0; c < NumChan; c++) begin
        draw_doppler(rng, signal[c], run_ms * 1.0e-3);
        sc_channel(c, rng, name == "bpsk_line" ? ModBpsk : ModUqpsk, ScHighRate, 60.0);
      end
    end

    "qpsk_line": begin
      run_ms         = 1.0e3 * (ScLockWithin + ScLineHold);
      sc_stop_hold_s = tb_real_arg("hold_ms", 1.0e3 * ScLineHold) * 1.0e-3;
      sc_stop_every  = StopCycles;
      for (int c = 0; c < NumChan; c++) begin
        draw_doppler(rng, signal[c], run_ms * 1.0e-3);
        sc_channel(c, rng, ModQpsk, ScHighRate, 70.0);
      end
    end

    // template search at 1 ksym/s and 35 dB-Hz
    "bpsk_template", "qpsk_template", "uqpsk_template": begin
      run_ms         = 3500.0;
      sc_stop_hold_s = ScTemplateHold;
      for (int c = 0; c < NumChan; c++) begin
        draw_doppler(rng, signal[c], run_ms * 1.0e-3);
        sc_channel(c, rng,
                   name == "bpsk_template" ? ModBpsk : name == "qpsk_template" ? ModQpsk : ModUqpsk,
                   ScLowRate, 35.0);
      end
    end

    // UQPSK Q rate ratios 1, 2, 4 and 4, Q data from I boundaries 0 to 3
    "uqpsk_ratio": begin
      run_ms = 500.0;
      for (int c = 0; c < NumChan; c++) begin
        draw_doppler(rng, signal[c], run_ms * 1.0e-3);
        sc_channel(c, rng, ModUqpsk, ScHighRate, 60.0);
        signal[c].q_rate_log2    = c < 2 ? c : 2;
        signal[c].q_offset       = c;
        cfg[c].demod.q_rate_log2 = 3'(signal[c].q_rate_log2);
      end
    end

    // UQPSK Q arm before any lock: Q rate ratios 1, 2, 4 and 8, 20 ms
    "uqpsk_arm": begin
      run_ms = 20.0;
      for (int c = 0; c < NumChan; c++) begin
        draw_doppler(rng, signal[c], run_ms * 1.0e-3);
        sc_channel(c, rng, ModUqpsk, ScHighRate, 60.0);
        signal[c].q_rate_log2    = c;
        cfg[c].demod.q_rate_log2 = 3'(c);
      end
    end

    // BER points at the Eb/N0 of 1e-3 in theory, 0.5 dB below it on channel 0
    // and 0.5 dB above it on channels 2 and 3, which have the lowest rate
    "bpsk_ber": begin
      run_ms = 1.0e3 * ScBerRun;
      ebn0   = tb_real_arg("ebn0_db", ScBerEbN0);
      for (int c = 0; c < NumChan; c++) begin
        draw_doppler(rng, signal[c], run_ms * 1.0e-3);
        sc_channel(c, rng, ModBpsk, ScHighRate, sc_cn0_for(
                   ebn0 + ScBerStep * (c == 0 ? -1.0 : c == 1 ? 0.0 : 1.0), ScHighRate));
      end
      sc_stream_on = 1'b1;
      sc_stream_fd = $fopen({dir, "/sc_stream.bin"}, "wb");
    end

    // Wide FLL held by an unreachable frequency-lock threshold and no
    // pull-in time-out, with a phase sinusoid for the gain measurement.
    "bpsk_fll", "qpsk_fll": begin
      run_ms = 3000.0;
      for (int c = 0; c < NumChan; c++) begin
        signal[c].offset = (2.0 * rng.uniform() - 1.0) * 100.0e3;
        signal[c].phase0 = rng.uniform();
        sc_channel(c, rng, name == "bpsk_fll" ? ModBpsk : ModQpsk, ScLowRate,
                   c == 0 ? 35.0 : c == 1 ? 45.0 : 60.0);
        cfg[c].loop.flock_thr      = 16'h7fff;
        cfg[c].loop.pullin_timeout = '0;
        signal[c].inject_freq      = tb_real_arg("inject_hz", 8.0);
        signal[c].inject_rad       = tb_real_arg("inject_dev_hz", 30.0) / signal[c].inject_freq;
      end
    end

    // Phase steps in UQPSK track at Es/N0 20 dB. By default they fall at 16
    // angles across 0 to 180 degrees, four per seed, and +step_first_deg with
    // +step_spacing_deg place them on another grid.
    "uqpsk_step": begin
      run_ms         = 1.0e3 * (ScStepReturnBy + ScStepHold);
      sc_stop_hold_s = ScStepHold;
      sc_hold_from   = longint'(ScStepAt * Fs);
      first_deg      = tb_real_arg("step_first_deg", 180.0 * 0.5 / 16.0);
      spacing_deg    = tb_real_arg("step_spacing_deg", 180.0 / 16.0);
      for (int c = 0; c < NumChan; c++) begin
        draw_doppler(rng, signal[c], run_ms * 1.0e-3);
        sc_channel(c, rng, ModUqpsk, ScHighRate, sc_cn0_for(20.0, ScHighRate));
        trial               = int'(seed) - 1;
        angle               = first_deg + spacing_deg * real'(NumChan * trial + c);
        angle               = angle - 180.0 * $floor(angle / 180.0);
        signal[c].step_time = ScStepAt;
        signal[c].step_rad  = angle * Pi / 180.0;
      end
    end

    // QPSK held in track at 35 dB-Hz and 1 ksym/s, channel 3 faded at the end
    "qpsk_hold": begin
      run_ms = 13500.0;
      for (int c = 0; c < NumChan; c++) begin
        draw_doppler(rng, signal[c], run_ms * 1.0e-3);
        sc_channel(c, rng, ModQpsk, ScLowRate, 35.0);
      end
      signal[3].fade_start.push_back(12.0);
      signal[3].fade_end.push_back(1.0e9);
      signal[3].fade_depth_db.push_back(30.0);
    end

    // BPSK to QPSK and back while in track, plant and channel together
    "sc_commit": begin
      commit_s = tb_real_arg("commit_s", 0.45);
      run_ms   = 1.0e3 * commit_s + 300.0;
      for (int c = 0; c < NumChan; c++) begin
        draw_doppler(rng, signal[c], run_ms * 1.0e-3);
        sc_channel(c, rng, ModBpsk, ScHighRate, 60.0);
        sc_switch_at(c, commit_s + 0.01 * real'(c), ModQpsk);
        sc_switch_at(c, commit_s + 0.15 + 0.01 * real'(c), ModBpsk);
      end
    end

    default: begin
      if (configure_meas(name, rng, run_ms)) begin
        $fclose(sc_case_fd);
        return 1'b1;
      end
      $fclose(sc_case_fd);
      return 1'b0;
    end
  endcase

  // A run that may end early states its lock limit, unless +run_ms sets the length.
  if (sc_stop_hold_s > 0.0) begin
    $fdisplay(sc_case_fd, "stop_hold %.17g", sc_stop_hold_s);
    if (name inside {"bpsk_line", "qpsk_line", "uqpsk_line"} && !$test$plusargs("run_ms")) begin
      $fdisplay(sc_case_fd, "lock_within %.17g", ScLockWithin);
    end
    if (name inside {"bpsk_template", "qpsk_template", "uqpsk_template"} && !$test$plusargs(
            "run_ms"
        )) begin
      $fdisplay(sc_case_fd, "lock_within %.17g", ScTemplateLockWithin);
    end
    if (name == "uqpsk_step" && !$test$plusargs("run_ms")) begin
      $fdisplay(sc_case_fd, "return_by %.17g", ScStepReturnBy);
    end
  end

  for (int c = 0; c < NumChan; c++) begin
    $fdisplay(sc_case_fd, "chan %0d bw %0d step %.17g %.17g inject %.17g %.17g", c, cfg[c].loop.bw,
              signal[c].step_time, signal[c].step_rad, signal[c].inject_rad, signal[c].inject_freq);
  end
  $fclose(sc_case_fd);

  sc_active    = 1'b1;
  sc_soft_fd   = $fopen({dir, "/sc_soft.bin"}, "wb");
  sc_status_fd = $fopen({dir, "/sc_status.bin"}, "wb");
  return 1'b1;
endfunction

// ===========================================================================
// Soft symbols and status
// ===========================================================================

// One double per soft symbol: ((cycle * 8 + chan * 2 + q) * 256 + value + 128).
// The packing keeps the file at 8 bytes per symbol for the BER runs.
always @(posedge clk) begin
  int fd;
  if (rst_n && sc_active) begin
    // enabled channels, known once the whole configuration has been made
    if (now == 0) begin
      fd = $fopen({dir, "/sc_case.txt"}, "a");
      for (int k = 0; k < NumChan; k++) $fdisplay(fd, "enable %0d %0d", k, cfg[k].enable);
      $fclose(fd);
    end

    if (soft_sym.valid) begin
      write_double(sc_soft_fd,
                   (real'(now) * 8.0 + real'(soft_sym.chan) * 2.0 +
                                real'(soft_sym.q_branch)) * 256.0 +
                               real'($signed(
                   soft_sym.value)) + 128.0);
    end

    if (now >= 0 && now % ScStatusEvery == 0) begin
      write_double(sc_status_fd, real'(now));
      for (int k = 0; k < NumChan; k++) begin
        write_double(sc_status_fd, real'(chan_status[k].state));
        write_double(sc_status_fd, real'(chan_status[k].loop.mode));
        write_double(sc_status_fd, real'($signed(chan_status[k].loop.lock_metric)) / 16384.0);
        write_double(sc_status_fd, real'({
                     chan_status[k].loop.phase_lock, chan_status[k].loop.freq_lock}));
        write_double(sc_status_fd, real'(chan_status[k].loop.amplitude));
      end
    end

    if (now == run_cycles - 1) begin
      $fclose(sc_soft_fd);
      $fclose(sc_status_fd);
      sc_active = 1'b0;
    end
  end
end

// ===========================================================================
// Modulation commits
// ===========================================================================

// A commit requested in cycle A is applied at the end of the first cycle
// t >= A+1 that presents the channel's loop tick, or at the end of A+1 on a
// disabled channel, and the units see the new set from t+1. The bench writes
// cfg at the falling edge in t+1, so the design's flops take it at the edge
// that ends t+1, as they would take the active set.
always @(negedge clk) begin
  int         c;
  int         position;
  sc_switch_t entry;
  if (!rst_n) begin
    for (int k = 0; k < NumChan; k++) sc_switch_tick[k] = -1;
  end else if (sc_switches.size() > 0) begin
    for (int k = 0; k < sc_switches.size(); k++) begin
      c = int'(sc_switches[k].chan);
      if (sc_switch_tick[c] < 0 && longint'(sc_switches[k].cycle) + 1 <= now &&
          ((loop_smp.valid && int'(loop_smp.chan) == c) || !cfg[c].enable)) begin
        sc_switch_tick[c] = now;
      end
    end

    // the apply clears the channel's tick, so its later requests wait for their own
    position = 0;
    while (position < sc_switches.size()) begin
      c = int'(sc_switches[position].chan);
      if (sc_switch_tick[c] >= 0 && now == sc_switch_tick[c] + 1) begin
        entry = sc_switches[position];
        sc_switches.delete(position);
        sc_apply_switch(c, entry.modulation);
      end else begin
        position++;
      end
    end
  end
end

// A change of modulation is a new setting, so it advances the generation.
function automatic void sc_apply_switch(int c, mod_e modulation);
  tb_info($sformatf(
          "chan %0d: modulation %0d to %0d from cycle %0d, tick %0d",
          c,
          cfg[c].modulation,
          modulation,
          now,
          sc_switch_tick[c]
          ));
  if (cfg[c].modulation != modulation) cfg[c].gen = cfg[c].gen + 1'b1;
  cfg[c].modulation    = modulation;
  signal[c].modulation = modulation;
  sc_switch_tick[c]    = -1;
endfunction

// ===========================================================================
// Channel stream of the BER case
// ===========================================================================

// The last ScStreamCycles of the stream as the design receives it, one double
// per sample: (chan * 65536 + re + 32768) * 65536 + im + 32768.
always @(posedge clk) begin
  real lane;
  if (rst_n && sc_stream_on) begin
    if (cs.valid && now >= run_cycles - ScStreamCycles) begin
      lane = real'(cs.chan) * 65536.0 + real'($signed(cs.re)) + 32768.0;
      write_double(sc_stream_fd, lane * 65536.0 + real'($signed(cs.im)) + 32768.0);
    end
    if (now == run_cycles - 1) begin
      $fclose(sc_stream_fd);
      sc_stream_on = 1'b0;
    end
  end
end

// ===========================================================================
// Early end of a run
// ===========================================================================

// The run ends at the next wake-up of the main loop, which falls when now
// reaches sc_stop_every - 1 modulo sc_stop_every, once every enabled
// channel has held TRACK in COSTAS (PLL with phase lock in PM) for the hold
// time, or once the lock limit has passed with a channel outside it. In the
// phase-step case the hold is counted from the step at the earliest, so a
// channel that left TRACK after its step is judged only after its return.
always @(posedge clk) begin
  longint latest;
  bit     all_good;
  int     fd;
  if (!rst_n) begin
    for (int k = 0; k < NumChan; k++) sc_good_from[k] = 0;
  end else if (sc_stop_hold_s > 0.0 && now >= 0) begin
    if (sc_cap_cycles < 0) sc_cap_cycles = run_cycles;
    latest   = sc_hold_from;
    all_good = 1'b1;
    for (int k = 0; k < NumChan; k++) begin
      if (cfg[k].enable) begin
        if (chan_status[k].state != SupTrack || (cfg[k].modulation == ModPm ?
            chan_status[k].loop.mode != LoopPll || !chan_status[k].loop.phase_lock :
            chan_status[k].loop.mode != LoopCostas)) begin
          sc_good_from[k] = now + 1;
          all_good        = 1'b0;
        end
        if (sc_good_from[k] > latest) latest = sc_good_from[k];
      end
    end

    if (now % sc_stop_every == sc_stop_every - 3 && now + 2 < run_cycles &&
        ((all_good && now - latest >= longint'(sc_stop_hold_s * Fs)) ||
         (!all_good && now >= sc_cap_cycles - longint'(sc_stop_hold_s * Fs)))) begin
      run_cycles = now + 2;
      fd         = $fopen({dir, "/sc_stop.txt"}, "w");
      $fdisplay(fd, "stop %0d %0d", run_cycles, all_good);
      $fclose(fd);
      tb_info($sformatf("run ends at cycle %0d, every channel in TRACK: %0d", run_cycles, all_good
              ));
    end
  end
end

// ===========================================================================
// Soft-symbol sources
// ===========================================================================

// PM without a subcarrier and disabled channels produce no soft value, BPSK
// and the subcarrier produce no Q value, and a Q value never comes before the
// channel's first I value. A mode change is given a grace period for the
// values still in flight.
always @(posedge clk) begin
  logic [3:0] mode;
  int         c;
  bit         allowed;
  if (!rst_n) begin
    for (int k = 0; k < NumChan; k++) begin
      sc_soft_mode[k]     = {cfg[k].enable, cfg[k].modulation, cfg[k].demod.subcarrier};
      sc_mode_changed[k]  = -ScSoftGrace - 1;
      sc_soft_count[k][0] = 0;
      sc_soft_count[k][1] = 0;
    end
  end else begin
    for (int k = 0; k < NumChan; k++) begin
      mode = {cfg[k].enable, cfg[k].modulation, cfg[k].demod.subcarrier};
      if (mode != sc_soft_mode[k]) begin
        sc_soft_mode[k]    = mode;
        sc_mode_changed[k] = now;
      end
    end

    if (soft_sym.valid) begin
      c       = int'(soft_sym.chan);
      allowed = cfg[c].enable && (cfg[c].modulation != ModPm || cfg[c].demod.subcarrier);
      if (soft_sym.q_branch) begin
        allowed = allowed && cfg[c].modulation inside {ModQpsk, ModUqpsk} &&
            sc_soft_count[c][0] > 0;
      end
      // the message is formatted only on a failure, because this runs for every symbol
      if (now - sc_mode_changed[c] >= ScSoftGrace) begin
        tb_checks++;
        if (!allowed)
          tb_error($sformatf(
                   "chan %0d: soft value of branch %0d in mode %0d, subcarrier %0d, enable %0d",
                   c,
                   soft_sym.q_branch,
                   cfg[c].modulation,
                   cfg[c].demod.subcarrier,
                   cfg[c].enable
                   ));
      end
      sc_soft_count[c][soft_sym.q_branch]++;
    end
  end
end

// -----------------------------------------------------------------------------
// tb_cloop.sv : tg_cloop unit testbench
// -----------------------------------------------------------------------------

module tb_cloop;
  import tg_pkg::*;
  import tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam real ClockPeriod = 10.714;
  localparam real TickPeriod = real'(DecLoop) / Fs;
  localparam int NcoLatency = 64;
  localparam int FirstSample = 32;
  localparam int SampleMax = (1 << (LoopW - 1)) - 1;
  // A word issued after sample n is seen in 0.824 of the step to sample n + 2
  // and fully from sample n + 3, the loop delay of 1.176 ticks.
  localparam real LateShare = 0.176;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                        clk;
  logic                        rst_n;
  loop_sample_t                loop_smp;
  sym_iq_t                     sym;
  demod_status_t [NumChan-1:0] demod;
  chan_cfg_t     [NumChan-1:0] cfg;
  loop_cmd_t     [NumChan-1:0] cmd;
  logic          [  TimeW-1:0] time_count;
  nco_update_t                 nco;
  loop_status_t  [NumChan-1:0] status;

  tg_cloop u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .loop_i  (loop_smp),
      .sym_i   (sym),
      .demod_i (demod),
      .cfg_i   (cfg),
      .cmd_i   (cmd),
      .time_i  (time_count),
      .nco_o   (nco),
      .status_o(status)
  );

  tb_watchdog #(.MaxCycles(400_000_000)) u_watchdog (.clk(clk));

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  `include "tb_case_files.svh"

  // ===========================================================================
  // Per-channel carrier and schedule
  // ===========================================================================
  // Schedule entries are keyed by the channel's own sample index and carry
  // the channel as the last character of the name.

  longint   chan_at      [NumChan]                                               [$];
  string    chan_name    [NumChan]                                               [$];
  longint   chan_value   [NumChan]                                               [$];

  real      carrier_hz   [NumChan];
  real      carrier_rate [NumChan];  // Hz/s
  real      phase_error  [NumChan];  // carrier against NCO, cycles
  real      word_hz      [NumChan]                                               [3];
  bit       open_loop    [NumChan];
  real      noise_sigma  [NumChan];
  longint   sample_count [NumChan];
  tb_random noise        [NumChan];
  real      amplitude;

  // symbols of tg_demod, halves of the symbol integral
  real      symbol_period[NumChan];  // cycles, 0 for none
  real      symbol_due   [NumChan];
  real      symbol_sigma [NumChan];  // per half and part
  real      symbol_share [NumChan];  // UQPSK Q arm share of the power
  real      offset_hz    [NumChan];  // carrier against NCO since the last sample
  tb_random symbol_source[NumChan];
  real      symbol_amp;

  // sample waiting for its NCO word
  longint   pending_cycle[NumChan];
  longint   pending_index[NumChan];
  int       pending_re   [NumChan];
  int       pending_im   [NumChan];
  real      pending_error[NumChan];
  bit       pending      [NumChan];

  function automatic void split_schedule();
    while (sched_cycle.size() != 0) begin
      int c;
      c = sched_name[0].getc(sched_name[0].len() - 1) - "0";
      if (c < 0 || c >= NumChan) $fatal(1, "schedule entry %s names no channel", sched_name[0]);
      chan_at[c].push_back(sched_cycle[0]);
      chan_name[c].push_back(sched_name[0].substr(0, sched_name[0].len() - 2));
      chan_value[c].push_back(sched_value[0]);
      next_entry();
    end
  endfunction

  function automatic real sigma_of(longint centi_db);
    if (centi_db <= 0) return 0.0;
    return amplitude * $sqrt(RateLoop / db_to_lin(real'(centi_db) / 100.0) / 2.0);
  endfunction

  function automatic void apply(int c, string name, longint value);
    case (name)
      "mode":    cmd[c].mode = loop_mode_e'(value[2:0]);
      "freq":    cmd[c].freq = value[FreqW-1:0];
      "rate":    cmd[c].rate = value[RateW-1:0];
      "load":    cmd[c].load = 1'b1;
      "restore": cmd[c].restore = 1'b1;
      "step": begin
        cmd[c].step      = 1'b1;
        cmd[c].step_freq = value[FreqW-1:0];
      end
      "bw":      cfg[c].loop.bw = loop_bw_e'(value[2:0]);
      "dwell":   cfg[c].loop.narrow_dwell = value[15:0];
      "carrier": carrier_hz[c] = real'(value) * 1.0e-6;
      "drift":   carrier_rate[c] = real'(value) * 1.0e-6;
      "phase":   phase_error[c] = real'(value) * 1.0e-6;
      "open":    open_loop[c] = value != 0;
      "cn0":     noise_sigma[c] = sigma_of(value);
      "mod":     cfg[c].modulation = mod_e'(value[1:0]);
      "symrate": begin
        symbol_period[c] = Fs / real'(value);
        symbol_due[c] = real'(cycle) + symbol_period[c];
        cfg[c].demod.sym_rate = SymRateW'(longint'(real'(value) / RateCh * TwoP32 + 0.5));
      end
      "esn0":    symbol_sigma[c] = symbol_amp / 2.0 / $sqrt(db_to_lin(real'(value) / 100.0));
      "qdown":   symbol_share[c] = 1.0 / (1.0 + db_to_lin(real'(value) / 100.0));
      default: begin
        $display("TEST FAILED: unknown schedule entry %s", name);
        errors++;
      end
    endcase
  endfunction

  function automatic int to_sample(real x);
    int value;
    value = int'($floor(x + 0.5));
    if (value > SampleMax) return SampleMax;
    if (value < -SampleMax - 1) return -SampleMax - 1;
    return value;
  endfunction

  // advance channel c to its next sample and present it
  function automatic void drive_sample(int c);
    longint n;
    real    nco_hz;
    real    re;
    real    im;
    n = sample_count[c];
    while (chan_at[c].size() != 0 && chan_at[c][0] <= n) begin
      apply(c, chan_name[c][0], chan_value[c][0]);
      void'(chan_at[c].pop_front());
      void'(chan_name[c].pop_front());
      void'(chan_value[c].pop_front());
    end

    // carrier ramp, the rate taken over the whole tick
    carrier_hz[c] += carrier_rate[c] * TickPeriod;

    nco_hz = open_loop[c] ? 0.0 : LateShare * word_hz[c][2] + (1.0 - LateShare) * word_hz[c][1];
    offset_hz[c] = carrier_hz[c] - nco_hz;
    phase_error[c] += offset_hz[c] * TickPeriod;
    phase_error[c] -= $floor(phase_error[c] + 0.5);

    re = amplitude * $cos(TwoPi * phase_error[c]);
    im = amplitude * $sin(TwoPi * phase_error[c]);
    if (noise_sigma[c] > 0.0) begin
      re += noise_sigma[c] * noise[c].gauss();
      im += noise_sigma[c] * noise[c].gauss();
    end

    loop_smp.valid   = 1'b1;
    loop_smp.chan    = ChanW'(c);
    loop_smp.re      = LoopW'(to_sample(re));
    loop_smp.im      = LoopW'(to_sample(im));
    pending_cycle[c] = cycle;
    pending_index[c] = n;
    pending_re[c]    = to_sample(re);
    pending_im[c]    = to_sample(im);
    pending_error[c] = phase_error[c];
    pending[c]       = 1'b1;
    sample_count[c]++;
  endfunction

  function automatic int to_symbol(real x);
    int value;
    value = int'($floor(x + 0.5));
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // symbol log for the model, cycle, channel and halves
  int sym_fd;

  // one symbol per cycle at most, the first channel that is due
  function automatic void drive_symbol();
    sym.valid = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      real data_re;
      real data_im;
      real phase;
      real turn;
      real h1_phase;
      real h2_phase;
      int  h1_re;
      int  h1_im;
      int  h2_re;
      int  h2_im;
      if (symbol_period[c] == 0.0 || real'(cycle) < symbol_due[c]) continue;

      // data at unit symbol energy
      data_re = real'(symbol_source[c].sign());
      data_im = 0.0;
      if (cfg[c].modulation == ModQpsk) begin
        data_re = data_re / $sqrt(2.0);
        data_im = real'(symbol_source[c].sign()) / $sqrt(2.0);
      end else if (cfg[c].modulation == ModUqpsk) begin
        data_re = data_re * $sqrt(1.0 - symbol_share[c]);
        data_im = real'(symbol_source[c].sign()) * $sqrt(symbol_share[c]);
      end

      // The symbol ends now, so its halves are centred 3Ts/4 and Ts/4 back.
      phase = phase_error[c] + offset_hz[c] * real'(cycle - pending_cycle[c]) / Fs;
      turn = offset_hz[c] * symbol_period[c] / Fs;
      h1_phase = TwoPi * (phase - 0.75 * turn);
      h2_phase = TwoPi * (phase - 0.25 * turn);
      h1_re = to_symbol(
          symbol_amp / 2.0 * (data_re * $cos(
              h1_phase
          ) - data_im * $sin(
              h1_phase)) + symbol_sigma[c] * symbol_source[c].gauss()
      );
      h1_im = to_symbol(
          symbol_amp / 2.0 * (data_re * $sin(
              h1_phase
          ) + data_im * $cos(
              h1_phase)) + symbol_sigma[c] * symbol_source[c].gauss()
      );
      h2_re = to_symbol(
          symbol_amp / 2.0 * (data_re * $cos(
              h2_phase
          ) - data_im * $sin(
              h2_phase)) + symbol_sigma[c] * symbol_source[c].gauss()
      );
      h2_im = to_symbol(
          symbol_amp / 2.0 * (data_re * $sin(
              h2_phase
          ) + data_im * $cos(
              h2_phase)) + symbol_sigma[c] * symbol_source[c].gauss()
      );

      sym.valid = 1'b1;
      sym.chan = ChanW'(c);
      sym.timing_lock = 1'b1;
      sym.h1_i = SymIqW'(h1_re);
      sym.h1_q = SymIqW'(h1_im);
      sym.h2_i = SymIqW'(h2_re);
      sym.h2_q = SymIqW'(h2_im);
      sym.i = SymIqW'(to_symbol(real'(h1_re + h2_re)));
      sym.q = SymIqW'(to_symbol(real'(h1_im + h2_im)));
      sym.t_end = 32'(cycle);
      symbol_due[c] += symbol_period[c];
      if (sym_fd != 0) begin
        $fwrite(sym_fd, "%u%u%u%u%u%u", 32'(cycle), 32'(c), 32'(h1_re), 32'(h1_im), 32'(h2_re),
                32'(h2_im));
      end
      return;
    end
  endfunction

  // ===========================================================================
  // Recording and port checks
  // ===========================================================================
  // One record of 14 words per update, written when the NCO word arrives.

  int log_fd;
  longint updates;

  function automatic void put(logic [31:0] word);
    $fwrite(log_fd, "%u", word);
  endfunction

  function automatic void record(int c);
    loop_status_t s;
    logic [63:0] freq;
    logic [63:0] word;
    logic [63:0] error_bits;
    s          = status[c];
    freq       = 64'(signed'(s.freq));
    word       = 64'(signed'(nco.freq));
    error_bits = $realtobits(pending_error[c]);
    put(32'(pending_index[c]));
    put({18'd0, s.phase_lock, s.freq_lock, 1'b0, s.bw, 1'b0, s.mode, 2'd0, 2'(c)});
    put(freq[31:0]);
    put(freq[63:32]);
    put(32'(signed'(s.rate)));
    put(word[31:0]);
    put(word[63:32]);
    put(32'(pending_re[c]));
    put(32'(pending_im[c]));
    put(error_bits[31:0]);
    put(error_bits[63:32]);
    put(32'(signed'(s.lock_metric)));
    put({16'd0, s.amplitude});
    put(32'(signed'(s.phase_dev)));
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1 && cycle > 0) begin
      if ($isunknown(nco.valid)) tb_error($sformatf("nco_o.valid unknown at cycle %0d", cycle));
      if (nco.valid === 1'b1) begin
        int c;
        c = int'(nco.chan);
        tb_check(!$isunknown({nco.chan, nco.freq}), $sformatf("nco_o unknown at cycle %0d", cycle));
        if (!pending[c]) begin
          tb_error($sformatf("nco_o for channel %0d without a sample at cycle %0d", c, cycle));
        end else begin
          tb_check(cycle - pending_cycle[c] == NcoLatency, $sformatf(
                   "nco_o of channel %0d %0d cycles after its sample, not %0d",
                   c,
                   cycle - pending_cycle[c],
                   NcoLatency
                   ));
          tb_check(status[c].t_tick == TimeW'(pending_cycle[c]), $sformatf(
                   "status t_tick of channel %0d is %0d, sample at %0d",
                   c,
                   status[c].t_tick,
                   pending_cycle[c]
                   ));
          tb_check(!$isunknown(status[c]), $sformatf(
                   "status of channel %0d unknown at cycle %0d", c, cycle));
          tb_check(
              status[c].mode == cmd[c].mode, $sformatf(
              "status mode of channel %0d is %0d, commanded %0d", c, status[c].mode, cmd[c].mode));
          record(c);
          word_hz[c][2] = word_hz[c][1];
          word_hz[c][1] = word_hz[c][0];
          word_hz[c][0] = real'(signed'(nco.freq)) / TwoP40 * RateBb;
          pending[c]    = 1'b0;
          updates++;
        end
      end
    end
  end

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    longint ticks;
    longint slot;
    int     seed;
    if (!$value$plusargs("test_dir=%s", test_dir)) $fatal(1, "no +test_dir");
    read_settings();
    read_schedule();
    split_schedule();
    ticks      = get("ticks", 0);
    amplitude  = real'(get("amp", 4000));
    symbol_amp = real'(get("sym_amp", 4096));
    seed       = int'(get("seed", tb_seed(1)));
    if (ticks <= 0) $fatal(1, "settings give no tick count");
    log_fd = $fopen({test_dir, "/updates.bin"}, "wb");
    if (log_fd == 0) $fatal(1, "cannot open updates.bin");
    sym_fd = 0;
    if (get("sym_log", 0) != 0) begin
      sym_fd = $fopen({test_dir, "/symbols.bin"}, "wb");
      if (sym_fd == 0) $fatal(1, "cannot open symbols.bin");
    end

    errors     = 0;
    updates    = 0;
    cycle      = -8;
    rst_n      = 1'b0;
    loop_smp   = '0;
    sym        = '0;
    demod      = '0;
    cfg        = '0;
    cmd        = '0;
    time_count = '0;
    for (int c = 0; c < NumChan; c++) begin
      cfg[c].enable            = 1'b1;
      cfg[c].modulation        = ModPm;
      cfg[c].loop.bw           = Bw300;
      cfg[c].loop.lock_thr     = 16'd8192;
      cfg[c].loop.flock_thr    = 16'd11469;
      cfg[c].loop.lock_count   = 8'd4;
      cfg[c].acq.line_min_rate = '1;
      cmd[c].mode              = LoopHold;
      carrier_hz[c]            = 0.0;
      carrier_rate[c]          = 0.0;
      phase_error[c]           = 0.0;
      word_hz[c]               = '{0.0, 0.0, 0.0};
      open_loop[c]             = 1'b0;
      noise_sigma[c]           = 0.0;
      sample_count[c]          = 0;
      pending[c]               = 1'b0;
      noise[c]                 = new(longint'(seed) * 64'd1000 + longint'(c));
      symbol_source[c]         = new(longint'(seed) * 64'd1000 + longint'(c) + 64'd100);
      symbol_period[c]         = 0.0;
      symbol_sigma[c]          = 0.0;
      symbol_share[c]          = 1.0 / 11.0;
      offset_hz[c]             = 0.0;
      demod[c].amp             = SymIqW'(longint'(symbol_amp));
      demod[c].timing_lock     = 1'b1;
    end

    while (sample_count[NumChan-1] < ticks || pending[NumChan-1]) begin
      @(negedge clk);
      cycle++;
      time_count = TimeW'(cycle);
      if (cycle == 0) rst_n = 1'b1;

      // strobes last for the tick that samples them
      if (loop_smp.valid) begin
        cmd[loop_smp.chan].load    = 1'b0;
        cmd[loop_smp.chan].restore = 1'b0;
        cmd[loop_smp.chan].step    = 1'b0;
        loop_smp.valid             = 1'b0;
      end

      drive_symbol();

      slot = cycle - FirstSample;
      if (slot >= 0 && slot % CyclesPerTick == 0) begin
        int c;
        c = int'((slot / CyclesPerTick) % NumChan);
        if (sample_count[c] < ticks) drive_sample(c);
      end
    end

    @(posedge clk);
    $fclose(log_fd);
    if (sym_fd != 0) $fclose(sym_fd);
    tb_check(updates == ticks * NumChan, $sformatf(
             "%0d updates recorded, %0d samples sent", updates, ticks * NumChan));
    tb_check(errors == 0, $sformatf("%0d bench errors", errors));
    tb_info($sformatf("%0d ticks per channel, %0d updates", ticks, updates));
    tb_finish();
  end

endmodule

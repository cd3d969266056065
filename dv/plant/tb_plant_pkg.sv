// -----------------------------------------------------------------------------
// tb_plant_pkg.sv : spacecraft signal plant and outside models
// -----------------------------------------------------------------------------

package tb_plant_pkg;

  import tg_pkg::*;
  import tb_pkg::*;

  localparam int unsigned MaxTone = 5;

  // fixed stream names, mixed with the run seed
  localparam longint unsigned SeedNoise = 64'h6e6f_6973_6500_0001;
  localparam longint unsigned SeedData = 64'h6461_7461_0000_0002;
  localparam longint unsigned SeedVga = 64'h7667_6100_0000_0003;
  localparam longint unsigned SeedSink = 64'h7369_6e6b_0000_0004;

  function automatic real wrap01(real x);
    return x - $floor(x);
  endfunction

  // ===========================================================================
  // Signal options
  // ===========================================================================

  class tb_signal_cfg;
    mod_e modulation = ModPm;
    real amplitude = 0.5;  // IF peak, or baseband magnitude
    real nominal = 70.0e6;  // IF of zero Doppler
    real offset = 0.0;  // Doppler at t = 0, Hz
    real rate = 0.0;  // Hz/s
    real rate_time[$];  // rate changes, s
    real rate_value[$];
    real phase0 = 0.0;  // cycles

    // PM tones, peak index in rad, aiding ratio scales the carrier Doppler
    int unsigned tones = 0;
    real tone_freq[MaxTone];
    real tone_index[MaxTone];
    real tone_phase0[MaxTone];
    real tone_aid[MaxTone];
    real index_time = -1.0;  // index change, s
    real index_new[MaxTone];

    // PSK subcarrier on PM
    bit subcarrier = 1'b0;
    real sc_freq = 0.0;
    real sc_index = 0.0;
    real sc_sym_rate = 0.0;

    // suppressed carrier data
    real sym_rate = 0.0;
    int unsigned q_rate_log2 = 0;
    real q_power_db = 0.0;  // Q relative to I, UQPSK
    bit q_aligned = 1'b0;  // Q boundaries from the I boundary count
    int unsigned q_offset = 0;  // with q_aligned, Q boundaries at I boundaries k = q_offset mod 2^n
    real sym_phase0 = 0.0;  // I symbols

    // Symbol clocks and subcarrier run at (1 + sym_doppler) times nominal,
    // plus sym_aid times the carrier Doppler in relative terms (1/Hz).
    real sym_doppler = 0.0;
    real sym_aid = 0.0;

    // fades, depth in dB
    real fade_start[$];
    real fade_end[$];
    real fade_depth_db[$];

    // noise over the whole sampled band
    bit noise = 1'b1;
    real cn0_db = 60.0;

    // phase disturbances for loop measurements
    real inject_rad = 0.0;
    real inject_freq = 0.0;
    real step_time = -1.0;
    real step_rad = 0.0;

    function new();
      foreach (tone_freq[i]) begin
        tone_freq[i]   = 0.0;
        tone_index[i]  = 0.0;
        tone_phase0[i] = 0.0;
        tone_aid[i]    = 0.0;
        index_new[i]   = 0.0;
      end
    endfunction

    function real rms_index();
      real sum;
      sum = 0.0;
      for (int i = 0; i < tones; i++) sum += tone_index[i] * tone_index[i];
      return $sqrt(sum / 2.0);
    endfunction

    function string describe();
      string text;
      text = $sformatf(
          "mod %0d amp %g nominal %g offset %g rate %g cn0 %g tones %0d",
          modulation,
          amplitude,
          nominal,
          offset,
          rate,
          cn0_db,
          tones
      );
      for (int i = 0; i < tones; i++) begin
        text = {text, $sformatf(" [%g Hz %g rad]", tone_freq[i], tone_index[i])};
      end
      return text;
    endfunction
  endclass

  // ===========================================================================
  // Plant
  // ===========================================================================

  // Carrier phase is kept in cycles relative to the nominal IF, unwrapped, so
  // the truth written to file and the phase applied to the samples are one
  // number. The nominal part is carried as a wrapped fraction.
  class tb_plant;
    tb_signal_cfg cfg;
    tb_random     noise_rng;
    tb_random     data_rng;

    // time
    longint       n;
    real          t;

    // truth
    real          carrier_phase;  // cycles relative to nominal
    real          doppler;  // Hz
    real          doppler_rate;  // Hz/s
    real          nominal_phase;  // wrapped cycles of the nominal IF
    real          ref_phase;  // wrapped cycles of nominal minus IF reference
    real          tone_phase                                                 [MaxTone];
    real          tone_index_now                                             [MaxTone];
    real          sc_phase;
    real          fade_gain;

    // data
    real          sym_phase;
    real          q_sym_phase;
    real          sc_sym_phase;
    int           sym_i;
    int           sym_q;
    int           sym_sc;
    real          sym_i_avg;
    real          sym_q_avg;
    real          sym_sc_avg;
    longint       symbols;
    longint       q_symbols;
    longint       sc_symbols;

    protected int next_rate;
    protected int truth_fd;
    protected int symbol_fd;
    protected int q_symbol_fd;
    protected int sc_symbol_fd;

    function new(tb_signal_cfg cfg, longint unsigned seed);
      this.cfg      = cfg;
      noise_rng     = new(seed ^ SeedNoise);
      data_rng      = new(seed ^ SeedData);
      n             = 0;
      t             = 0.0;
      carrier_phase = cfg.phase0;
      doppler       = cfg.offset;
      doppler_rate  = cfg.rate;
      nominal_phase = 0.0;
      ref_phase     = 0.0;
      sc_phase      = 0.0;
      fade_gain     = 1.0;
      next_rate     = 0;
      for (int i = 0; i < MaxTone; i++) begin
        tone_phase[i]     = cfg.tone_phase0[i];
        tone_index_now[i] = cfg.tone_index[i];
      end
      sym_phase    = wrap01(cfg.sym_phase0);
      q_sym_phase  = wrap01(cfg.sym_phase0 / real'(1 << cfg.q_rate_log2));
      sc_sym_phase = 0.0;
      sym_i        = data_rng.sign();
      sym_q        = data_rng.sign();
      sym_sc       = data_rng.sign();
      sym_i_avg    = sym_i;
      sym_q_avg    = sym_q;
      sym_sc_avg   = sym_sc;
      symbols      = 0;
      q_symbols    = 0;
      sc_symbols   = 0;
      truth_fd     = 0;
      symbol_fd    = 0;
      q_symbol_fd  = 0;
      sc_symbol_fd = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Time step
    // -------------------------------------------------------------------------

    // moves the start of the run to ADC index first, before any advance
    function void start_at(longint first);
      n = first;
      t = real'(first) * Ts;
    endfunction

    // Advances by a whole number of ADC samples. Phase is integrated exactly
    // for a constant rate within the step.
    function void advance(int unsigned samples);
      real dt;
      real dphase;
      real clock_time;
      dt = real'(samples) * Ts;

      while (next_rate < cfg.rate_time.size() && cfg.rate_time[next_rate] <= t) begin
        doppler_rate = cfg.rate_value[next_rate];
        next_rate++;
      end

      dphase        = doppler * dt + 0.5 * doppler_rate * dt * dt;
      carrier_phase = carrier_phase + dphase;
      doppler       = doppler + doppler_rate * dt;
      nominal_phase = wrap01(nominal_phase + cfg.nominal * dt);
      ref_phase     = wrap01(ref_phase + (cfg.nominal - IfRef) * dt);
      for (int i = 0; i < cfg.tones; i++) begin
        tone_phase[i] = tone_phase[i] + cfg.tone_freq[i] * dt + cfg.tone_aid[i] * dphase;
      end
      clock_time = dt * (1.0 + cfg.sym_doppler) + cfg.sym_aid * dphase;
      sc_phase = wrap01(sc_phase + cfg.sc_freq * clock_time);

      n = n + samples;
      t = real'(n) * Ts;

      if (cfg.index_time >= 0.0 && t >= cfg.index_time) begin
        for (int i = 0; i < MaxTone; i++) tone_index_now[i] = cfg.index_new[i];
      end
      fade_gain = fade_at(t);
      step_symbols(clock_time, real'(samples));
    endfunction

    // Every stream advances by spacecraft clock time, which is ADC time under
    // symbol-clock Doppler. With q_aligned a Q boundary is taken from the I
    // boundary count, so it falls exactly on an I boundary. Without it the Q
    // clock runs on its own, which can put a Q boundary one step away from
    // its I boundary where both fall on a step edge.
    protected function void step_symbols(real clock_time, real samples);
      real after;
      real q_rate;
      bit  q_change;
      int  old_symbol;
      sym_i_avg = real'(sym_i);
      sym_q_avg = real'(sym_q);
      q_change  = 1'b0;
      if (cfg.sym_rate > 0.0 && crossed(sym_phase, cfg.sym_rate * clock_time, after)) begin
        old_symbol = sym_i;
        sym_i      = data_rng.sign();
        sym_i_avg  = mixed(after, sym_i, old_symbol);
        symbols++;
        if (symbol_fd != 0) $fwrite(symbol_fd, "%0d %0d\n", n, sym_i);
        q_change = cfg.q_aligned && (symbols - cfg.q_offset) % (1 << cfg.q_rate_log2) == 0;
      end
      q_rate = cfg.sym_rate / real'(1 << cfg.q_rate_log2);
      if (!cfg.q_aligned && q_rate > 0.0)
        q_change = crossed(q_sym_phase, q_rate * clock_time, after);

      if (q_change) begin
        old_symbol = sym_q;
        sym_q      = data_rng.sign();
        sym_q_avg  = mixed(after, sym_q, old_symbol);
        q_symbols++;
        write_boundary(q_symbol_fd, sym_q, after, samples);
      end

      sym_sc_avg = real'(sym_sc);
      if (cfg.sc_sym_rate > 0.0 && crossed(sc_sym_phase, cfg.sc_sym_rate * clock_time, after)) begin
        old_symbol = sym_sc;
        sym_sc     = data_rng.sign();
        sym_sc_avg = mixed(after, sym_sc, old_symbol);
        sc_symbols++;
        write_boundary(sc_symbol_fd, sym_sc, after, samples);
      end
    endfunction

    // after is the fraction of the step past the boundary
    protected function bit crossed(inout real phase, input real cycles, output real after);
      after = 0.0;
      phase = phase + cycles;
      if (phase < 1.0) return 1'b0;
      phase = phase - $floor(phase);
      after = phase / cycles;
      if (after > 1.0) after = 1.0;
      return 1'b1;
    endfunction

    // Mean of the symbol over the step, so a boundary inside the step is
    // weighted by its fraction as an integrating receiver sees it.
    protected function real mixed(real after, int symbol, int old_symbol);
      return after * real'(symbol) + (1.0 - after) * real'(old_symbol);
    endfunction

    // ADC index at the end of the step, symbol, exact ADC time of the boundary
    protected function void write_boundary(int fd, int symbol, real after, real samples);
      if (fd != 0) $fwrite(fd, "%0d %0d %.6f\n", n, symbol, real'(n) - after * samples);
    endfunction

    protected function real fade_at(real time_s);
      real gain;
      gain = 1.0;
      foreach (cfg.fade_start[k]) begin
        if (time_s >= cfg.fade_start[k] && time_s < cfg.fade_end[k]) begin
          gain = gain * $pow(10.0, -cfg.fade_depth_db[k] / 20.0);
        end
      end
      return gain;
    endfunction

    // -------------------------------------------------------------------------
    // Modulation
    // -------------------------------------------------------------------------

    // phase disturbances added to the carrier, rad
    function real disturbance();
      real value;
      value = 0.0;
      if (cfg.inject_rad != 0.0) value += cfg.inject_rad * $sin(TwoPi * cfg.inject_freq * t);
      if (cfg.step_time >= 0.0 && t >= cfg.step_time) value += cfg.step_rad;
      return value;
    endfunction

    // complex envelope of the modulation, unit power, fade applied
    function void envelope(output real re, output real im);
      real psi;
      real i_amp;
      real q_amp;
      real ratio;
      case (cfg.modulation)
        ModPm: begin
          psi = 0.0;
          for (int i = 0; i < cfg.tones; i++) begin
            psi += tone_index_now[i] * $sin(TwoPi * tone_phase[i]);
          end
          if (cfg.subcarrier) psi += cfg.sc_index * sym_sc_avg * $sin(TwoPi * sc_phase);
          re = $cos(psi);
          im = $sin(psi);
        end
        ModBpsk: begin
          re = sym_i_avg;
          im = 0.0;
        end
        ModQpsk: begin
          re = sym_i_avg / $sqrt(2.0);
          im = sym_q_avg / $sqrt(2.0);
        end
        default: begin
          ratio = $pow(10.0, cfg.q_power_db / 10.0);
          i_amp = $sqrt(1.0 / (1.0 + ratio));
          q_amp = $sqrt(ratio / (1.0 + ratio));
          re    = i_amp * sym_i_avg;
          im    = q_amp * sym_q_avg;
        end
      endcase
      re = re * fade_gain;
      im = im * fade_gain;
    endfunction

    // -------------------------------------------------------------------------
    // Samples
    // -------------------------------------------------------------------------

    // real IF sample at fs, amplitude cfg.amplitude, before the VGAs
    function real if_sample();
      real re;
      real im;
      real theta;
      real sigma;
      real value;
      envelope(re, im);
      theta = TwoPi * (nominal_phase + carrier_phase - $floor(carrier_phase)) + disturbance();
      value = cfg.amplitude * (re * $cos(theta) - im * $sin(theta));
      if (cfg.noise) begin
        sigma = if_noise_sigma();
        value = value + sigma * noise_rng.gauss();
      end
      return value;
    endfunction

    function real if_noise_sigma();
      real power;
      power = cfg.amplitude * cfg.amplitude / 2.0;
      return $sqrt(power / db_to_lin(cfg.cn0_db) * Fs / 2.0);
    endfunction

    // Complex baseband at R_CH as the front and channel mixer deliver it. The
    // band is inverted, so modulation and Doppler change sign. nco_phase is
    // the channel NCO phase in cycles.
    function void bb_sample(input real nco_phase, output real re, output real im);
      real env_re;
      real env_im;
      real theta;
      real rot_re;
      real rot_im;
      real sigma;
      envelope(env_re, env_im);
      theta = -TwoPi * (ref_phase + carrier_phase - $floor(carrier_phase) + nco_phase) -
          disturbance();
      rot_re = $cos(theta);
      rot_im = $sin(theta);

      // conj(envelope) times the rotation
      re = cfg.amplitude * (env_re * rot_re + env_im * rot_im);
      im = cfg.amplitude * (env_re * rot_im - env_im * rot_re);
      if (cfg.noise) begin
        sigma = $sqrt(cfg.amplitude * cfg.amplitude / db_to_lin(cfg.cn0_db) * RateCh / 2.0);
        re    = re + sigma * noise_rng.gauss();
        im    = im + sigma * noise_rng.gauss();
      end
    endfunction

    // carrier phase at baseband in cycles, inverted band, without the NCO
    function real bb_carrier_phase();
      return -(ref_phase + carrier_phase) - disturbance() / TwoPi;
    endfunction

    // -------------------------------------------------------------------------
    // Files
    // -------------------------------------------------------------------------

    function void open_files(string dir, string stem);
      int fd;
      truth_fd  = $fopen({dir, "/", stem, "_truth.bin"}, "wb");
      symbol_fd = $fopen({dir, "/", stem, "_symbols.txt"}, "w");
      if (cfg.sym_rate > 0.0 && cfg.modulation inside {ModQpsk, ModUqpsk}) begin
        q_symbol_fd = $fopen({dir, "/", stem, "_qsymbols.txt"}, "w");
      end
      if (cfg.subcarrier && cfg.sc_sym_rate > 0.0) begin
        sc_symbol_fd = $fopen({dir, "/", stem, "_scsymbols.txt"}, "w");
      end
      fd = $fopen({dir, "/", stem, "_plant.txt"}, "w");
      $fdisplay(fd, "fs %.17g", Fs);
      $fdisplay(fd, "modulation %0d", cfg.modulation);
      $fdisplay(fd, "amplitude %.17g", cfg.amplitude);
      $fdisplay(fd, "nominal %.17g", cfg.nominal);
      $fdisplay(fd, "offset %.17g", cfg.offset);
      $fdisplay(fd, "rate %.17g", cfg.rate);
      $fdisplay(fd, "phase0 %.17g", cfg.phase0);
      $fdisplay(fd, "tones %0d", cfg.tones);
      for (int i = 0; i < cfg.tones; i++) begin
        $fdisplay(fd, "tone %0d %.17g %.17g %.17g %.17g", i, cfg.tone_freq[i], cfg.tone_index[i],
                  cfg.tone_phase0[i], cfg.tone_aid[i]);
      end
      $fdisplay(fd, "subcarrier %0d %.17g %.17g %.17g", cfg.subcarrier, cfg.sc_freq, cfg.sc_index,
                cfg.sc_sym_rate);
      $fdisplay(fd, "sym_rate %.17g", cfg.sym_rate);
      $fdisplay(fd, "q_rate_log2 %0d", cfg.q_rate_log2);
      $fdisplay(fd, "q_power_db %.17g", cfg.q_power_db);
      $fdisplay(fd, "noise %0d", cfg.noise);
      $fdisplay(fd, "cn0_db %.17g", cfg.cn0_db);

      // written only when set, so older runs read the same
      if (cfg.q_aligned) $fdisplay(fd, "q_aligned %0d", cfg.q_aligned);
      if (cfg.q_offset != 0) $fdisplay(fd, "q_offset %0d", cfg.q_offset);
      if (cfg.sym_phase0 != 0.0) $fdisplay(fd, "sym_phase0 %.17g", cfg.sym_phase0);
      if (cfg.sym_doppler != 0.0) $fdisplay(fd, "sym_doppler %.17g", cfg.sym_doppler);
      if (cfg.sym_aid != 0.0) $fdisplay(fd, "sym_aid %.17g", cfg.sym_aid);
      $fclose(fd);
    endfunction

    // one truth record: n, carrier phase, Doppler, rate, fade gain, tones
    function void write_truth();
      if (truth_fd == 0) return;
      write_double(truth_fd, real'(n));
      write_double(truth_fd, carrier_phase + disturbance() / TwoPi);
      write_double(truth_fd, doppler);
      write_double(truth_fd, doppler_rate);
      write_double(truth_fd, fade_gain);
      for (int i = 0; i < MaxTone; i++) write_double(truth_fd, tone_phase[i]);
    endfunction

    function void close_files();
      if (truth_fd != 0) $fclose(truth_fd);
      if (symbol_fd != 0) $fclose(symbol_fd);
      if (q_symbol_fd != 0) $fclose(q_symbol_fd);
      if (sc_symbol_fd != 0) $fclose(sc_symbol_fd);
      truth_fd     = 0;
      symbol_fd    = 0;
      q_symbol_fd  = 0;
      sc_symbol_fd = 0;
    endfunction
  endclass

  // ===========================================================================
  // Levels
  // ===========================================================================

  // ADC-level carrier amplitude and noise rms (codes) that put the total
  // power at the AGC target with the noise density set by C/N0
  function automatic void adc_levels(input real cn0_db, input real total_dbfs,
                                     output real amplitude, output real noise_rms);
    real total;
    real ratio;
    total     = 67108864.0 * $pow(10.0, total_dbfs / 10.0);
    ratio     = db_to_lin(cn0_db) / (Fs / 2.0);
    noise_rms = $sqrt(total / (1.0 + ratio));
    amplitude = $sqrt(2.0 * ratio) * noise_rms;
  endfunction

  // The front gives a baseband amplitude of twice the ADC amplitude and the
  // channel filter has unity gain, so a channel-stream plant uses this.
  function automatic real cs_amplitude(real cn0_db, real total_dbfs);
    real amplitude;
    real noise_rms;
    adc_levels(cn0_db, total_dbfs, amplitude, noise_rms);
    return 2.0 * amplitude;
  endfunction

  // ===========================================================================
  // Channel NCO
  // ===========================================================================

  // Exact model of one channel's 40-bit NCO and its cycle counter against
  // the even ADC index. Every frequency word starts a segment at the index
  // where the channel first uses it, so the phase at any index is one
  // multiply from the start of its segment.
  class tb_nco_model;
    typedef struct {
      longint          first;  // even ADC index
      longint unsigned phase;  // Q0.40
      longint unsigned turns;  // cycle counter, 32 bits used
      longint          freq;   // signed word
    } segment_t;

    protected segment_t segments      [$];
    int unsigned        lane_slot;
    int unsigned        front_latency;

    function new(int unsigned lane_slot, int unsigned front_latency);
      segment_t first;
      this.lane_slot     = lane_slot;
      this.front_latency = front_latency;
      first              = '{first: 0, phase: 0, turns: 0, freq: 0};
      segments.push_back(first);
    endfunction

    // word seen on nco_o in cycle t
    function void update(longint cycle, longint freq);
      segment_t next;
      longint   first;
      first = cycle - front_latency - lane_slot;
      if (first[0]) first++;
      if (first < segments[$].first) first = segments[$].first;
      state_at(first, next.phase, next.turns);
      next.first = first;
      next.freq  = freq;
      if (segments[$].first == first) segments[$] = next;
      else segments.push_back(next);
      if (segments.size() > 512) void'(segments.pop_front());
    endfunction

    // soft reset of the channel from index first on
    function void clear(longint first);
      segment_t next;
      longint unsigned phase;
      longint unsigned turns;
      if (first[0]) first++;
      if (first < segments[$].first) first = segments[$].first;

      // already cleared and idle
      state_at(first, phase, turns);
      if (phase == 0 && turns == 0 && segments[$].freq == 0) return;

      next = '{first: first, phase: 0, turns: 0, freq: 0};
      if (segments[$].first == first) segments[$] = next;
      else segments.push_back(next);
    endfunction

    function void state_at(longint index, output longint unsigned phase,
                           output longint unsigned turns);
      int                  k;
      logic signed [127:0] total;
      longint              steps;
      k = segments.size() - 1;
      while (k > 0 && segments[k].first > index) k--;
      steps = (index - segments[k].first) >>> 1;
      if (steps < 0) steps = 0;
      total = $signed({64'd0, segments[k].phase}) +
          $signed(128'(segments[k].freq)) * $signed(128'(steps));
      phase = longint'(total[39:0]);
      turns = (segments[k].turns + longint'(total >>> 40)) & 64'hffff_ffff;
    endfunction

    // phase in cycles at an even ADC index
    function real phase_at(longint index);
      longint unsigned phase;
      longint unsigned turns;
      state_at(index, phase, turns);
      return real'(phase) / TwoP40;
    endfunction

    // integrated carrier phase {N, P[39:24]}, cycles Q32.16
    function logic [47:0] integrated_at(longint index);
      longint unsigned phase;
      longint unsigned turns;
      state_at(index, phase, turns);
      return {turns[31:0], phase[39:24]};
    endfunction

    function longint freq_now();
      return segments[$].freq;
    endfunction
  endclass

  // ===========================================================================
  // VGA pair
  // ===========================================================================

  // Two cascaded VGAs, together linear in dB over 80 dB of the 12-bit AGC
  // word, each with a sinusoidal gain ripple against its own control.
  class tb_vga_pair;
    real min_gain_db;
    real span_db;
    real ripple_db;
    real ripple_period_db;
    real ripple_phase[2];
    bit gain_rises;

    function new(longint unsigned seed);
      tb_random rng;
      rng              = new(seed ^ SeedVga);
      min_gain_db      = -40.0;
      span_db          = 80.0;
      ripple_db        = 0.25;
      ripple_period_db = 7.0;
      ripple_phase[0]  = rng.uniform();
      ripple_phase[1]  = rng.uniform();
      gain_rises       = 1'b1;
    endfunction

    function real nominal_db(logic [DacW-1:0] word);
      real fraction;
      fraction = real'(word) / real'((1 << DacW) - 1);
      if (!gain_rises) fraction = 1.0 - fraction;
      return min_gain_db + span_db * fraction;
    endfunction

    function real gain_db(logic [DacW-1:0] word);
      real each;
      real total;
      each  = (nominal_db(word) - min_gain_db) / 2.0;
      total = nominal_db(word);
      for (int k = 0; k < 2; k++) begin
        total += ripple_db * $sin(TwoPi * (each / ripple_period_db + ripple_phase[k]));
      end
      return total;
    endfunction

    function real gain(logic [DacW-1:0] word);
      return $pow(10.0, gain_db(word) / 20.0);
    endfunction
  endclass

  // ===========================================================================
  // ADC
  // ===========================================================================

  // 14-bit two's complement, full scale +-1.0, overrange on clipping
  class tb_adc;
    real    full_scale;
    longint overrange_count;

    function new();
      full_scale      = 1.0;
      overrange_count = 0;
    endfunction

    function void convert(input real value, output logic [AdcW-1:0] code, output logic overrange);
      real    scaled;
      longint level;
      longint top;
      top       = (longint'(1) << (AdcW - 1)) - 1;
      scaled    = value / full_scale * real'(top + 1);
      level     = longint'($floor(scaled + 0.5));
      overrange = 1'b0;
      if (level > top) begin
        level     = top;
        overrange = 1'b1;
      end else if (level < -top - 1) begin
        level     = -top - 1;
        overrange = 1'b1;
      end
      if (overrange) overrange_count++;
      code = level[AdcW-1:0];
    endfunction
  endclass

  // ===========================================================================
  // Coherent-reference DDS
  // ===========================================================================

  // accumulates the tuning word at its reference clock
  class tb_dds;
    real             ref_clock;
    longint unsigned accumulator;
    longint unsigned updates;

    function new(real ref_clock);
      this.ref_clock = ref_clock;
      accumulator    = 0;
      updates        = 0;
    endfunction

    function real frequency(logic [31:0] word);
      return real'(word) * ref_clock / TwoP32;
    endfunction

    function void clock(logic [31:0] word, int unsigned ref_cycles);
      accumulator = (accumulator + longint'(word) * ref_cycles) & 64'hffff_ffff;
      updates++;
    endfunction

    function real phase();
      return real'(accumulator) / TwoP32;
    endfunction
  endclass

endpackage

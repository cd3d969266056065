// -----------------------------------------------------------------------------
// tb_backend_meas.svh : measurement-record and PPS back-end cases
// -----------------------------------------------------------------------------

// ===========================================================================
// Case state
// ===========================================================================

localparam real MeasEpochRate = 200.0;  // epochs per second
localparam real MeasToneHold = 0.04;  // loop settling and four epochs, s
localparam int unsigned MeasHeldEpoch = 2;  // epoch whose phase snapshot is withheld
localparam int unsigned MeasPpsEdges = 3;
localparam real MeasNominalRun = 31.0;  // seven epochs, ms
localparam longint MeasAlignAt = 50_000;  // after every nominal word, cycles

int          meas_case_fd;
bit          meas_events_case = 1'b0;
bit          meas_nominal_case = 1'b0;
longint      meas_pps_rise            [MeasPpsEdges];
int unsigned meas_epochs_seen;
longint      meas_release_at = -1;

// ===========================================================================
// Helpers
// ===========================================================================

function automatic amb_step_t meas_step(bit enable, int tone_a, int tone_b, bit diff, int ratio);
  amb_step_t step;
  step.enable = enable;
  step.tone_a = ToneW'(tone_a);
  step.tone_b = ToneW'(tone_b);
  step.diff   = diff;
  step.ratio  = 8'(ratio);
  return step;
endfunction

function automatic void meas_note_chain(int c);
  $fdisplay(meas_case_fd, "chain_en %0d %0d", c, cfg[c].tone.chain_en);
  $fdisplay(meas_case_fd, "tone_en %0d %0d", c, cfg[c].tone.enable);
  $fdisplay(meas_case_fd, "consist %0d %0d", c, cfg[c].tone.consist_thr);
  for (int k = 0; k < NumTone; k++) begin
    $fdisplay(meas_case_fd, "step %0d %0d %0d %0d %0d %0d %0d", c, k, cfg[c].tone.chain[k].enable,
              cfg[c].tone.chain[k].tone_a, cfg[c].tone.chain[k].tone_b, cfg[c].tone.chain[k].diff,
              cfg[c].tone.chain[k].ratio);
    $fdisplay(meas_case_fd, "amp_thr %0d %0d %0d", c, k, cfg[c].tone.amp_thr[k]);
  end
endfunction

// ===========================================================================
// Cases
// ===========================================================================

// Returns 1 when the case is known here and sets it up.
function automatic bit configure_meas(string name, tb_random rng, inout real run_ms);
  real expected[NumTone];

  case (name)
    // Five tones on every channel, each chain step ending on an integer
    // ratio: 4 kHz, 20 kHz and 100 kHz on channels 0 to 2, and 4 kHz, the
    // 44 kHz less 4 kHz difference and 280 kHz on channel 3. Channel 1 lacks
    // its 20 kHz tone, channel 2 has its 4 kHz tone 0.03 cycles off, so 0.15
    // cycles out at the second step, and tone 4 disabled. The carriers lie 5
    // to 20 kHz from their nominals.
    //
    // meas_tones_nominal puts every carrier on its nominal frequency and,
    // once the searching channels hold their nominal NCO words, on the NCO
    // phase, so the tones are measured from the second epoch on without an
    // acquisition.
    "meas_tones", "meas_tones_nominal": begin
      meas_nominal_case    = name == "meas_tones_nominal";
      run_ms               = meas_nominal_case ? MeasNominalRun : 220.0;
      case_k_log2          = 0;
      sc_stop_hold_s       = meas_nominal_case ? 0.0 : MeasToneHold;
      meas_cfg.epoch_step  = 48'(longint'($floor(65536.0 * Fs / MeasEpochRate + 0.5)));
      meas_cfg.epoch_count = 7'd100;
      meas_case_fd         = $fopen({dir, "/meas_case.txt"}, "w");
      $fdisplay(meas_case_fd, "case %s", name);
      for (int c = 0; c < NumChan; c++) begin
        signal[c].offset = (rng.uniform() < 0.5 ? -1.0 : 1.0) * (5.0e3 + 15.0e3 * rng.uniform());
        signal[c].rate   = 0.0;
        if (meas_nominal_case) signal[c].offset = 0.0;
        signal[c].phase0 = rng.uniform();
        signal[c].cn0_db = 70.0;
        cfg[c].loop.bw   = Bw300;
        add_tone(c, 0, 100.0e3, 0.5);
        add_tone(c, 1, 20.0e3, 0.3);
        add_tone(c, 2, 4.0e3, 0.3);
        add_tone(c, 3, 44.0e3, 0.3);
        add_tone(c, 4, 280.0e3, 0.3);

        // Initial phases that keep every step consistent and every range
        // phase away from the wrap, where noise would move the range by
        // the product of the ratios.
        signal[c].tone_phase0 = '{0.25, 0.85, 0.37, 0.07, 0.9};
        for (int k = 0; k < NumTone; k++) expected[k] = pm_tone_amplitude(c, k);
        for (int k = 0; k < NumTone; k++) begin
          cfg[c].tone.amp_thr[k] = 16'(longint'($floor(0.5 * expected[k])));
        end

        if (c < 3) begin
          cfg[c].tone.chain_en = 5'b01111;
          cfg[c].tone.chain[0] = meas_step(1'b1, 2, 0, 1'b0, 1);
          cfg[c].tone.chain[1] = meas_step(1'b1, 1, 0, 1'b0, 5);
          cfg[c].tone.chain[2] = meas_step(1'b1, 0, 0, 1'b0, 5);
          cfg[c].tone.chain[3] = meas_step(1'b0, 3, 0, 1'b0, 1);
          cfg[c].tone.chain[4] = meas_step(1'b1, 7, 0, 1'b0, 9);
        end else begin
          // the first active step is step 1, and its ratio is not used
          cfg[c].tone.chain_en = 5'b01110;
          cfg[c].tone.chain[0] = meas_step(1'b1, 6, 0, 1'b0, 1);
          cfg[c].tone.chain[1] = meas_step(1'b1, 2, 0, 1'b0, 0);
          cfg[c].tone.chain[2] = meas_step(1'b1, 3, 2, 1'b1, 10);
          cfg[c].tone.chain[3] = meas_step(1'b1, 4, 0, 1'b0, 7);
          cfg[c].tone.chain[4] = meas_step(1'b1, 0, 0, 1'b0, 3);
        end
        if (c == 1) signal[c].tone_index[1] = 0.0;
        if (c == 2) begin
          signal[c].tone_phase0[2] = 0.4;
          cfg[c].tone.enable[4]    = 1'b0;
        end
        meas_note_chain(c);
      end
      $fclose(meas_case_fd);
      return 1'b1;
    end

    // Free-running epochs with the PPS enabled: a first edge and two early
    // ones, and the phase snapshot of one epoch withheld so that every
    // channel's record waits for the time-out.
    "meas_events": begin
      run_ms                 = 27.0;
      case_k_log2            = 0;
      meas_events_case       = 1'b1;
      meas_cfg.pps_enable    = 1'b1;
      meas_cfg.epoch_step    = 48'(longint'($floor(65536.0 * Fs / MeasEpochRate + 0.5)));
      meas_cfg.epoch_count   = 7'd100;
      meas_cfg.pps_tolerance = 16'd933;
      meas_pps_rise          = '{100_000, 300_000, 1_500_000 + rng.below(16)};
      meas_case_fd           = $fopen({dir, "/meas_case.txt"}, "w");
      $fdisplay(meas_case_fd, "case %s", name);
      $fdisplay(meas_case_fd, "epoch_step %0d", meas_cfg.epoch_step);
      $fdisplay(meas_case_fd, "held_epoch %0d", MeasHeldEpoch);
      foreach (meas_pps_rise[k]) $fdisplay(meas_case_fd, "pps_rise %0d", meas_pps_rise[k]);
      for (int c = 0; c < NumChan; c++) begin
        signal[c].offset = (2.0 * rng.uniform() - 1.0) * 100.0e3;
        signal[c].phase0 = rng.uniform();
        signal[c].cn0_db = 60.0;
        add_tone(c, 0, 100.0e3, 1.0);
      end
      $fclose(meas_case_fd);
      return 1'b1;
    end

    default: return 1'b0;
  endcase
endfunction

// ===========================================================================
// Carrier held on the NCO
// ===========================================================================

// The carrier phase is moved once onto the phase of the NCO, which then holds
// the nominal word of the search, so the quadrature output carries the tones
// as it would under phase lock.
always @(posedge clk) begin
  real error;
  if (rst_n && meas_nominal_case && now == MeasAlignAt) begin
    for (int c = 0; c < NumChan; c++) begin
      error = wrap_cycles(plant[c].bb_carrier_phase() - nco_model[c].phase_at(plant[c].n));
      plant[c].carrier_phase += error;
    end
  end
end

// ===========================================================================
// PPS pulses and the withheld phase snapshot
// ===========================================================================

// PPS pulses of 16 cycles, changed on the falling edge
always @(negedge clk) begin
  if (rst_n && meas_events_case) begin
    pps = 1'b0;
    foreach (meas_pps_rise[k]) begin
      if (now >= meas_pps_rise[k] && now < meas_pps_rise[k] + 16) pps = 1'b1;
    end
  end
end

// The snapshot that the wideband section would give for the withheld epoch
// is forced low, so no snapshot of that epoch reaches the core.
always @(negedge clk) begin
  if (!rst_n) begin
    meas_epochs_seen = 0;
  end else if (meas_events_case) begin
    if (epoch_req) begin
      if (meas_epochs_seen == MeasHeldEpoch) begin
        force epoch_phase_valid = 1'b0;
        meas_release_at = now + longint'(EpochLat) + 2;
      end
      meas_epochs_seen++;
    end
    if (now == meas_release_at) release epoch_phase_valid;
  end
end

// PPS status at the end of the run
always @(posedge clk) begin
  int fd;
  if (rst_n && meas_events_case && now == run_cycles - 1) begin
    fd = $fopen({dir, "/meas_status.txt"}, "w");
    $fdisplay(fd, "pps_valid %0d", meas_status.pps_valid);
    $fdisplay(fd, "pps_missing %0d", meas_status.pps_missing);
    $fdisplay(fd, "pps_early %0d", meas_status.pps_early);
    $fdisplay(fd, "sample_count %0d %0d", meas_status.sample_count, now);
    $fclose(fd);
  end
end

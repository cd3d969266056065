// -----------------------------------------------------------------------------
// tb_backend_falselock.svh : forced false locks and carrier locks by plusarg
// -----------------------------------------------------------------------------

// ===========================================================================
// Channel settings
// ===========================================================================

// A channel alone is tested from its TRACK entry on, one test after the other,
// so its tests end at most one window, read-out and fit apart. Among four
// tracking channels the first ends at most one test and its own after the
// entry, and the later ones at most four tests and fits apart.
localparam real FlAloneTestS = 0.0262;
localparam real FlHoldMarginS = 0.002;  // past the last test, so the log holds it whole
localparam real FlFirstTestS = 0.053;
localparam real FlTestPeriodS = 0.105;

// Each channel reads its own plusargs, suffixed with the channel number:
//   fl_tones  1 or 2       fl_fa, fl_fb  tone frequencies, Hz
//   fl_index  peak, rad    fl_cn0        total C/N0, dB-Hz
//   fl_na, fl_nb  orders of the forced line, fl_state 3 TRACK, 2 PULL_IN, 0 none
function automatic void fl_channel(tb_random rng, int c, real track_after_s);
  int  tones;
  int  state;
  real index_rad;
  tones     = tb_int_arg($sformatf("fl_tones%0d", c), 1);
  index_rad = tb_real_arg($sformatf("fl_index%0d", c), 1.0);
  add_tone(c, 0, tb_real_arg($sformatf("fl_fa%0d", c), ToneAHz), index_rad);
  if (tones > 1) add_tone(c, 1, tb_real_arg($sformatf("fl_fb%0d", c), ToneBHz), index_rad);
  signal[c].cn0_db = tb_real_arg($sformatf("fl_cn0%0d", c), SingleCn0);
  pm_doppler(rng, c, 60.0e3, 10.0e3);

  state = tb_int_arg($sformatf("fl_state%0d", c), 0);
  if (state == int'(SupTrack) || state == int'(SupPullIn)) begin
    bad_force_n[c][0]    = tb_int_arg($sformatf("fl_na%0d", c), 0);
    bad_force_n[c][1]    = tones > 1 ? tb_int_arg($sformatf("fl_nb%0d", c), 0) : 0;
    bad_force_state[c]   = sup_state_e'(state[2:0]);
    bad_force_after_s[c] = state == int'(SupTrack) ? track_after_s : 0.004;
  end
  pm_note($sformatf("fl_chan %0d %0d %.17g %0d", c, tones, index_rad, state));
endfunction

// ===========================================================================
// Cases
// ===========================================================================

// Returns 1 when the case is known here and sets it up.
function automatic bit configure_falselock(string name, tb_random rng, inout real run_ms);
  real hold_s;
  int  tests;
  int  chans;
  chans = tb_int_arg("chans", NumChan);
  case (name)
    // forced lines, ended 50 ms after every forced channel holds the carrier
    // after its flag
    "fl_force": begin
      run_ms      = 1600.0;
      case_k_log2 = 1;
      if (bad_stop_hold_s == 0.0) bad_stop_hold_s = 0.05;
      for (int c = 0; c < NumChan; c++) begin
        fl_channel(rng, c, tb_real_arg("fl_track_after_ms", 30.0) * 1.0e-3);
      end
      pm_note($sformatf("fl_chans %0d", chans));
    end

    // carrier locks, ended once every channel has held TRACK long enough for
    // fl_tests finished sideband tests
    "fl_carrier": begin
      run_ms      = 1800.0;
      case_k_log2 = 1;
      tests       = tb_int_arg("fl_tests", 10);
      if (chans == 1) hold_s = real'(tests) * FlAloneTestS + FlHoldMarginS;
      else hold_s = FlFirstTestS + real'(tests - 1) * FlTestPeriodS;
      if (bad_stop_hold_s == 0.0) bad_stop_hold_s = hold_s;
      for (int c = 0; c < NumChan; c++) fl_channel(rng, c, 0.0);
      pm_note($sformatf("fl_chans %0d", chans));
      pm_note($sformatf("fl_hold %.17g", bad_stop_hold_s));
    end

    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// -----------------------------------------------------------------------------
// tb_plant.sv : plant and outside models checked against the model
// -----------------------------------------------------------------------------

module tb_plant;

  import tg_pkg::*;
  import tb_pkg::*;
  import tb_plant_pkg::*;

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  logic clk = 1'b0;
  always #5 clk = ~clk;

  tb_watchdog #(.MaxCycles(4_000_000)) u_watchdog (.clk(clk));

  // ===========================================================================
  // Runs
  // ===========================================================================

  localparam int unsigned IfSamples = 1 << 18;
  localparam int unsigned BbSamples = 1 << 14;
  localparam logic [DacW-1:0] AgcWord = 12'd2600;

  // PM with two tones and a PSK subcarrier through the VGAs and the ADC
  task automatic run_if(string dir, int unsigned seed);
    tb_signal_cfg            cfg;
    tb_plant                 plant;
    tb_vga_pair              vga;
    tb_adc                   adc;
    logic         [AdcW-1:0] code      [2];
    logic                    overrange;
    int                      fd;
    real                     gain;
    real                     value;
    real                     power;
    real                     expected;

    cfg                = new();
    cfg.modulation     = ModPm;
    cfg.amplitude      = 0.01;
    cfg.offset         = 180.0e3;
    cfg.rate           = 10.0e3;
    cfg.phase0         = 0.3;
    cfg.tones          = 2;
    cfg.tone_freq[0]   = 100.0e3;
    cfg.tone_index[0]  = 1.0;
    cfg.tone_phase0[0] = 0.1;
    cfg.tone_aid[0]    = 100.0e3 / 2.2e9;
    cfg.tone_freq[1]   = 20.0e3;
    cfg.tone_index[1]  = 0.4;
    cfg.tone_phase0[1] = 0.7;
    cfg.tone_aid[1]    = 20.0e3 / 2.2e9;
    cfg.subcarrier     = 1'b1;
    cfg.sc_freq        = 330.0e3;
    cfg.sc_index       = 0.5;
    cfg.sc_sym_rate    = 2.0e3;
    cfg.cn0_db         = 85.0;

    plant              = new(cfg, seed);
    vga                = new(seed);
    adc                = new();
    gain               = vga.gain(AgcWord);
    plant.open_files(dir, "if");
    fd    = $fopen({dir, "/if_adc.bin"}, "wb");
    power = 0.0;

    for (int k = 0; k < IfSamples; k++) begin
      @(posedge clk);
      plant.write_truth();
      value = gain * plant.if_sample();
      power += value * value;
      adc.convert(value, code[k%2], overrange);
      if (k % 2 == 1)
        $fwrite(fd, "%u", {code[1][13], code[1][13], code[1], code[0][13], code[0][13], code[0]});
      plant.advance(1);
    end
    $fclose(fd);
    plant.close_files();

    fd = $fopen({dir, "/if_outside.txt"}, "w");
    $fdisplay(fd, "agc_word %0d", AgcWord);
    $fdisplay(fd, "gain_db %.17g", vga.gain_db(AgcWord));
    $fdisplay(fd, "nominal_db %.17g", vga.nominal_db(AgcWord));
    $fdisplay(fd, "adc_bits %0d", AdcW);
    $fdisplay(fd, "samples %0d", IfSamples);
    $fclose(fd);

    // bench-side checks, the spectrum checks are the model's
    power = power / real'(IfSamples);
    expected = gain * gain * (cfg.amplitude * cfg.amplitude / 2.0
               + plant.if_noise_sigma() * plant.if_noise_sigma());
    tb_check_near("if power / expected", power / expected, 1.0, 0.02);
    tb_check(adc.overrange_count == 0, "adc overrange in the level run");
    tb_check_near("vga ripple", vga.gain_db(AgcWord) - vga.nominal_db(AgcWord), 0.0,
                  2.0 * vga.ripple_db);
    tb_check_near("vga span", vga.nominal_db(12'hfff) - vga.nominal_db(12'h000), 80.0, 1e-9);
    tb_info($sformatf(
            "if run: %0d samples, gain %.3f dB, power ratio %.4f",
            IfSamples,
            vga.gain_db(
                AgcWord
            ),
            power / expected
            ));
  endtask

  // ADC clipping and overrange on a tone above full scale
  task automatic run_clip();
    tb_adc            adc;
    logic  [AdcW-1:0] code;
    logic             overrange;
    int               clipped;
    adc     = new();
    clipped = 0;
    for (int k = 0; k < 1000; k++) begin
      adc.convert(1.5 * $sin(TwoPi * real'(k) * 0.0123), code, overrange);
      if (overrange) begin
        clipped++;
        tb_check(code == 14'h1fff || code == 14'h2000, "clipped code not at full scale");
      end
    end
    // a sine at 1.5 times full scale clips where |sin| > 2/3
    tb_check_near("clip fraction", real'(clipped) / 1000.0, 1.0 - 2.0 / Pi * $asin(2.0 / 3.0),
                  0.03);
  endtask

  // complex baseband at R_CH under a fixed NCO, written with the NCO phase
  task automatic run_baseband(string dir, string stem, tb_signal_cfg cfg, int unsigned seed,
                              real nco_freq, int unsigned samples);
    tb_plant plant;
    int      fd;
    real     re;
    real     im;
    real     nco_phase;

    plant = new(cfg, seed);
    plant.open_files(dir, stem);
    fd        = $fopen({dir, "/", stem, "_samples.bin"}, "wb");
    nco_phase = 0.0;

    for (int k = 0; k < samples; k++) begin
      @(posedge clk);
      plant.write_truth();
      plant.bb_sample(nco_phase, re, im);
      write_double(fd, re);
      write_double(fd, im);
      write_double(fd, nco_phase);
      nco_phase = wrap01(nco_phase + nco_freq / RateCh);
      plant.advance(DecCh);
    end
    $fclose(fd);
    plant.close_files();
    tb_check(plant.symbols > 0 || plant.sc_symbols > 0, {stem, ": no symbols produced"});
    if (cfg.modulation inside {ModQpsk, ModUqpsk}) begin
      tb_check(plant.q_symbols > 0, {stem, ": no Q symbols produced"});
    end
  endtask

  // UQPSK at baseband under a fixed NCO
  task automatic run_bb(string dir, int unsigned seed);
    tb_signal_cfg cfg;
    cfg             = new();
    cfg.modulation  = ModUqpsk;
    cfg.amplitude   = 0.25;
    cfg.offset      = -120.0e3;
    cfg.rate        = -10.0e3;
    cfg.sym_rate    = 64.0e3;
    cfg.q_rate_log2 = 2;
    cfg.q_power_db  = -10.0;
    cfg.cn0_db      = 70.0;
    run_baseband(dir, "bb", cfg, seed + 1, 115.0e3, BbSamples);
  endtask

  // UQPSK under symbol-clock Doppler with the Q data started late
  task automatic run_clock(string dir, int unsigned seed);
    tb_signal_cfg cfg;
    cfg             = new();
    cfg.modulation  = ModUqpsk;
    cfg.amplitude   = 0.25;
    cfg.offset      = 200.0e3;
    cfg.rate        = -8.0e3;
    cfg.sym_rate    = 100.0e3;
    cfg.sym_phase0  = 0.3;
    cfg.q_rate_log2 = 2;
    cfg.q_aligned   = 1'b1;
    cfg.q_offset    = 3;
    cfg.q_power_db  = -6.0;
    cfg.cn0_db      = 75.0;
    cfg.sym_doppler = 2.0e-3;
    cfg.sym_aid     = 1.0 / 2.2e9;
    run_baseband(dir, "clk", cfg, seed + 2, 195.0e3, BbSamples);
  endtask

  // PM with a BPSK subcarrier and no tones, subcarrier clock scaled
  task automatic run_subcarrier(string dir, int unsigned seed);
    tb_signal_cfg cfg;
    cfg             = new();
    cfg.modulation  = ModPm;
    cfg.amplitude   = 0.25;
    cfg.subcarrier  = 1'b1;
    cfg.sc_freq     = 100.0e3;
    cfg.sc_index    = 1.0;
    cfg.sc_sym_rate = 10.0e3;
    cfg.cn0_db      = 80.0;
    cfg.sym_doppler = 1.0e-3;
    run_baseband(dir, "sc", cfg, seed + 3, 0.0, BbSamples);
  endtask

  initial begin
    string       dir;
    int unsigned seed;
    dir  = tb_test_dir();
    seed = tb_seed(5);
    tb_info($sformatf("plant check, seed %0d, files in %s", seed, dir));
    run_if(dir, seed);
    run_clip();
    run_bb(dir, seed);
    run_clock(dir, seed);
    run_subcarrier(dir, seed);
    tb_finish();
  end

endmodule

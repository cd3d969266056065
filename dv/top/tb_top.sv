// -----------------------------------------------------------------------------
// tb_top.sv : top level driven from the ADC port
// -----------------------------------------------------------------------------

module tb_top;

  import tg_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_plant_pkg::*;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegAgcCtrl = 16'h0010;
  localparam logic [15:0] RegAgcLoop = 16'h0014;
  localparam logic [15:0] RegMeasCtrl = 16'h0020;
  localparam logic [15:0] RegStepLo = 16'h0024;
  localparam logic [15:0] RegStepHi = 16'h0028;
  localparam logic [15:0] RegDdsScale = 16'h0030;
  localparam logic [15:0] RegOutCtrl = 16'h0034;
  localparam logic [15:0] RegCommit = 16'h0040;
  localparam logic [15:0] RegCountLo = 16'h0118;
  localparam logic [15:0] RegOverflow = 16'h0120;
  localparam logic [15:0] RegSequence = 16'h0124;
  localparam logic [15:0] ShadowBase = 16'h1000;
  localparam logic [15:0] ActiveBase = 16'h2000;
  localparam logic [15:0] StatusBase = 16'h3000;
  localparam logic [15:0] StaState = 16'h0000;
  localparam logic [15:0] SetMode = 16'h0000;
  localparam logic [15:0] SetNominalLo = 16'h0004;
  localparam logic [15:0] SetNominalHi = 16'h0008;
  localparam logic [15:0] SetAcqCtrl = 16'h000C;
  localparam logic [15:0] SetToneFreq = 16'h0060;
  localparam logic [15:0] SetToneAid = 16'h0064;
  localparam logic [15:0] SetToneLevel = 16'h0068;

  localparam longint EpochStep = 64'd61_166_933_333;  // 100 epochs per second
  localparam real ToneHz = 100.0e3;
  localparam real RangingToneHz = 1.0e6;
  localparam real CarrierRf = 2.2e9;
  localparam int unsigned MaxPlant = NumChan;
  localparam real NoiseRms = 0.1;  // before the VGAs
  localparam real DdsRef = 400.0e6;
  localparam logic [31:0] AcqCtrlWeak = 32'h0002_057D;  // 1405 bins, four frames per look
  localparam real Uc1LockMs = 400.0;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  localparam longint ClockPeriod = 10;
  localparam longint ReportCycles = 9_333_333;
  localparam int unsigned PollCycles = 93_333;  // 1 ms

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(ClockPeriod / 2) clk = ~clk;

  // a falling edge before the first clock edge, so the reset acts at once
  initial #1 rst_n = 1'b0;

  tb_watchdog #(.MaxCycles(64'd100_000_000)) u_watchdog (.clk(clk));

  tb_apb_if apb (.clk(clk));
  tb_axis_if axis (.clk(clk));

  logic [AdcW-1:0] adc_data;
  logic            adc_or;
  logic [DacW-1:0] agc_dac;
  logic            pps;
  logic [    31:0] dds_word;
  logic            dds_valid;
  logic            irq;

  tg_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_data_i   (adc_data),
      .adc_or_i     (adc_or),
      .agc_dac_o    (agc_dac),
      .pps_i        (pps),
      .dds_word_o   (dds_word),
      .dds_valid_o  (dds_valid),
      .apb_paddr_i  (apb.paddr),
      .apb_psel_i   (apb.psel),
      .apb_penable_i(apb.penable),
      .apb_pwrite_i (apb.pwrite),
      .apb_pwdata_i (apb.pwdata),
      .apb_pstrb_i  (apb.pstrb),
      .apb_pprot_i  (apb.pprot),
      .apb_prdata_o (apb.prdata),
      .apb_pready_o (apb.pready),
      .apb_pslverr_o(apb.pslverr),
      .irq_o        (irq),
      .axis_tdata_o (axis.tdata),
      .axis_tvalid_o(axis.tvalid),
      .axis_tready_i(axis.tready),
      .axis_tlast_o (axis.tlast)
  );

  tb_pps u_pps (
      .clk      (clk),
      .enable   (1'b0),
      .period   (64'd93_333_333),
      .width    (16),
      .skip_next(1'b0),
      .early_by (64'd0),
      .pps      (pps)
  );

  // ===========================================================================
  // Outside models
  // ===========================================================================

  tb_signal_cfg            signal;
  tb_plant                 plant;
  tb_signal_cfg            signals                  [MaxPlant];
  tb_plant                 plants                   [MaxPlant];
  int unsigned             num_plants;
  tb_vga_pair              vga;
  tb_adc                   adc;
  tb_apb_master            master;
  tb_axis_sink             sink;
  string                   dir;
  string                   case_name;
  int unsigned             seed;
  longint                  cycle;
  longint                  run_cycles;
  int                      dac_fd;
  logic         [DacW-1:0] last_dac;
  real                     gain;
  tb_dds                   dds;
  tb_scoreboard            board;
  tb_record                earlier                  [       $];
  int                      dds_fd;
  int                      commit_fd;
  longint                  start_cycle;
  real                     input_gain = 1.0;
  longint                  clip_samples_seen = 0;
  longint                  clip_bursts_seen = 0;
  int unsigned             clean_run = 16;
  bit                      clipping_expected = 1'b0;
  bit                      drops_expected = 1'b0;
  bit                      early_epochs;

  // The ADC word for edge n is driven half a cycle before it, and the plant
  // is sampled at the VGA gain of the DAC word in force. Every spacecraft of
  // the beam adds its own signal, and only the first one adds noise. The
  // input gain scales the whole input for the AGC step and clipping cases.
  always @(negedge clk) begin
    logic [AdcW-1:0] code;
    logic            over;
    real             sample;
    if (plant != null) begin
      if (agc_dac !== last_dac) begin
        $fdisplay(dac_fd, "%0d %0d", cycle, agc_dac);
        last_dac = agc_dac;
        gain     = vga.gain(agc_dac);
      end
      sample = 0.0;
      for (int k = 0; k < num_plants; k++) sample += plants[k].if_sample();
      adc.convert(gain * input_gain * sample, code, over);
      adc_data = rst_n ? code : '0;
      adc_or   = rst_n ? over : 1'b0;
      if (rst_n && over) begin
        clip_samples_seen++;
        if (clean_run >= 16) clip_bursts_seen++;
        clean_run = 0;
      end else if (rst_n && clean_run < 16) begin
        clean_run++;
      end
      for (int k = 0; k < num_plants; k++) begin
        if (plants[k].n % 16 == 0) plants[k].write_truth();
        plants[k].advance(1);
      end
    end
    cycle++;
  end

  // DDS updates, written as the frequency the reference would produce
  always @(negedge clk) begin
    if (dds != null && rst_n && dds_valid === 1'b1) begin
      dds.clock(dds_word, 1);
      $fdisplay(dds_fd, "%0d %0d %.6f", cycle, dds_word, dds.frequency(dds_word));
    end
  end

  // ===========================================================================
  // Configuration through APB
  // ===========================================================================

  function automatic logic [15:0] set_addr(logic [15:0] base, int chan, logic [15:0] offset);
    return base + 16'(chan * 16'h0100) + offset;
  endfunction

  task automatic check_registers();
    logic [31:0] value;
    master.read_check(RegId, 32'h5447_5454);
    master.read_check(RegVersion, 32'h0100_0405);
    master.read_refused(16'h0008);
    master.read_refused(16'h0102);
    master.write_refused(RegId, 32'h0);

    // byte strobes: only byte 1 of MANUAL is written
    master.write(RegAgcCtrl, 32'h0800_0C00);
    master.write(RegAgcCtrl, 32'hFFFF_5AFF, 4'b0010);
    master.read_check(RegAgcCtrl, 32'h0800_1A00, 32'hFFFF_FFFF);
    master.write(RegAgcCtrl, 32'h0800_0C01);

    master.read(RegCountLo, value);
    tb_check(value != 0, "sample counter not running");
  endtask

  function automatic logic [31:0] mode_word(loop_bw_e bw, logic [4:0] tone_en,
                                            bit subcarrier = 1'b0);
    return {11'd0, tone_en, 5'd0, bw, 3'd0, subcarrier, 1'b0, ModPm, 1'b1};
  endfunction

  // one PM channel at the nominal IF of its own spacecraft, every tone of
  // the spacecraft programmed, the tones in tone_en enabled
  task automatic configure_channel(int chan, loop_bw_e bw, logic [4:0] tone_en = 5'b00001,
                                   bit commit = 1'b1);
    logic signed  [NcoFreqW-1:0] nominal;
    tb_signal_cfg                sig;
    logic         [        15:0] tone;
    sig     = signals[chan];
    nominal = NcoFreqW'(longint'($floor((IfRef - sig.nominal) / RateBb * TwoP40 + 0.5)));
    master.write(set_addr(ShadowBase, chan, SetNominalLo), nominal[31:0]);
    master.write(set_addr(ShadowBase, chan, SetNominalHi), {24'd0, nominal[39:32]});
    for (int k = 0; k < sig.tones; k++) begin
      tone = 16'(k * 16'h0020);
      master.write(set_addr(ShadowBase, chan, SetToneFreq + tone), 32'(longint'($floor(
                   sig.tone_freq[k] / RateCh * TwoP32 + 0.5))));
      master.write(set_addr(ShadowBase, chan, SetToneAid + tone), 32'(longint'($floor(
                   sig.tone_aid[k] * TwoP32 + 0.5))));
      master.write(set_addr(ShadowBase, chan, SetToneLevel + tone), {
                   16'd0, 16'(longint'($floor(sig.tone_index[k] * 8192.0 + 0.5)))});
    end
    master.write(set_addr(ShadowBase, chan, SetMode), mode_word(bw, tone_en));
    if (commit) begin
      master.write(RegCommit, 32'(1 << chan));
      repeat (1100) @(negedge clk);
      master.read_check(RegCommit, 32'h0, 32'h0000_000F);
      master.read_check(set_addr(ActiveBase, chan, SetMode), mode_word(bw, tone_en));
    end
  endtask

  // one commit starts every channel of mask in the same cycle
  task automatic start_all(logic [NumChan-1:0] mask, output longint start_cycle);
    master.write(RegCommit, 32'(mask));
    start_cycle = cycle;
    repeat (1100) @(negedge clk);
    master.read_check(RegCommit, 32'h0, 32'h0000_000F);
  endtask

  // Reads the sample counter. The count is that of the first access cycle,
  // which follows the edge that took the ADC word driven at the falling edge
  // of the setup phase, four falling edges before the read returns. So the
  // plant index of the count follows from the time alone.
  task automatic read_count(output logic [31:0] count_lo, output longint count_cycle,
                            output longint count_index);
    master.read(RegCountLo, count_lo);
    count_cycle = cycle;
    count_index = $time / ClockPeriod - 4;
  endtask

  // commits a new MODE word on one channel and logs the cycle of the write
  task automatic commit_mode(int chan, logic [31:0] mode, string what);
    master.write(set_addr(ShadowBase, chan, SetMode), mode);
    master.write(RegCommit, 32'(1 << chan));
    $fdisplay(commit_fd, "%0d %0d %s", chan, cycle, what);
    tb_info($sformatf("commit on channel %0d: %s", chan, what));
    repeat (1100) @(negedge clk);
    master.read_check(set_addr(ActiveBase, chan, SetMode), mode);
  endtask

  // The lock bits are low in IDLE and SEARCH, in the channel status and in
  // the records alike.
  function automatic void check_lock_bits(logic [2:0] state, logic freq_lock, logic phase_lock,
                                          string where);
    tb_check(!(state inside {SupIdle, SupSearch}) || !(freq_lock || phase_lock), $sformatf(
             "%s: lock bits %0d%0d in supervisor state %0d", where, freq_lock, phase_lock, state));
  endfunction

  // Polls the channel states until every channel of mask is in TRACK with
  // phase lock, and gives the bench cycle of the poll that saw it.
  task automatic wait_locked(logic [NumChan-1:0] mask, longint limit, output longint locked_at);
    logic        [31:0] state;
    bit                 all;
    int unsigned        polls;
    string              states;
    locked_at = -1;
    polls     = 0;
    while (cycle < limit) begin
      all    = 1'b1;
      states = "";
      for (int c = 0; c < NumChan; c++) begin
        if (mask[c]) begin
          master.read(set_addr(StatusBase, c, StaState), state);
          check_lock_bits(state[2:0], state[12], state[13], $sformatf("channel %0d status", c));
          all &= state[2:0] == 3'd3 && state[13];
          states = {states, $sformatf(" %0d:%0d/%0d", c, state[2:0], state[6:4])};
        end
      end
      if (polls++ % 50 == 0) tb_info($sformatf("channel state/loop mode:%s", states));
      if (all) begin
        locked_at = cycle;
        return;
      end
      repeat (PollCycles) @(negedge clk);
    end
  endtask

  // The scheduler places its first epoch 32 cycles after reset and the
  // second one a step later, so a step written in those cycles moves the
  // first records from the reset step of 100 ms to 10 ms.
  task automatic write_epoch_step();
    master.write(RegStepLo, EpochStep[31:0]);
    master.write(RegStepHi, {16'd0, EpochStep[47:32]});
  endtask

  task automatic configure_global();
    // -18 dBFS puts full scale 7.9 sigma above Gaussian noise, where the
    // reset target of -12 dBFS clips a noise-dominated input about 6000 times
    // a second; gain stays at its reset value 0.125
    master.write(RegAgcLoop, {8'd0, 8'd32, 16'hEE00});
    master.write(RegStepLo, EpochStep[31:0]);
    master.write(RegStepHi, {16'd0, EpochStep[47:32]});
    master.write(RegMeasCtrl, 32'h0000_0A00);
    master.write(RegDdsScale, 32'(longint'($floor(TwoP32 * Fs / DdsRef + 0.5))));
    master.write(RegOutCtrl, 32'h0000_0007);
    master.write(RegIrqEnable, IrqOverflowBit);
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it and the
  // reset values of the registers the run depends on.
  task automatic reset_in_traffic(output logic [31:0] count_lo, output longint count_cycle,
                                  output longint count_index);
    earlier = sink.parser.done;
    sink.parser.done.delete();
    sink.in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    sink.in_reset = 1'b0;
    master.read_check(RegId, 32'h5447_5454);
    if (early_epochs) write_epoch_step();
    master.read_check(RegOutCtrl, 32'h0000_0007);
    master.read_check(RegSequence, 32'h0000_0000);
    master.read_check(set_addr(ActiveBase, 0, SetMode), 32'h0000_0200);
    read_count(count_lo, count_cycle, count_index);
    configure_global();
    configure_channel(0, Bw100);
    tb_info($sformatf("reset in traffic after %0d records", earlier.size()));
  endtask

  `include "tb_top_live.svh"
  `include "tb_top_sc.svh"
  `include "tb_top_uc.svh"
  `include "tb_top_stale.svh"
  `include "tb_top_restart.svh"

  // ===========================================================================
  // Run
  // ===========================================================================

  // one spacecraft with a 1.0 rad tone at ToneHz
  function automatic tb_signal_cfg spacecraft(real nominal, real offset, real rate, real cn0_db,
                                              real phase0);
    tb_signal_cfg sig;
    sig               = new();
    sig.modulation    = ModPm;
    sig.nominal       = nominal;
    sig.offset        = offset;
    sig.rate          = rate;
    sig.cn0_db        = cn0_db;
    sig.phase0        = phase0;
    sig.tones         = 1;
    sig.tone_freq[0]  = ToneHz;
    sig.tone_index[0] = 1.0;
    sig.tone_aid[0]   = ToneHz / CarrierRf;
    return sig;
  endfunction

  // Group delay points: four carriers across the IF band at 60 dB-Hz (or
  // +cn0_db), each at the Doppler limit with the sign of +doppler_sign,
  // alternating between channels. The ranging tone sits at 1 MHz, where 2 ns
  // is 0.002 cycles. +chans keeps only the first carriers.
  task automatic setup_delay(tb_random rng);
    real if_hz[NumChan];
    int  sign;
    real cn0;
    if_hz = '{60.3e6, 66.7e6, 73.3e6, 79.7e6};
    sign  = tb_int_arg("doppler_sign", 1) < 0 ? -1 : 1;
    cn0   = tb_real_arg("cn0_db", 60.0);
    for (int c = 0; c < NumChan; c++) begin
      signals[c] =
          spacecraft(if_hz[c], (c % 2 == 0 ? sign : -sign) * 245.0e3, 0.0, cn0, rng.uniform());
      signals[c].tone_freq[0] = RangingToneHz;
      signals[c].tone_aid[0] = RangingToneHz / CarrierRf;
      signals[c].noise = c == 0;
    end
    num_plants = tb_int_arg("chans", NumChan);
  endtask

  // Four spacecraft in one beam. Channels 0 and 1 are 3 kHz apart with the
  // same Doppler, and +imbalance_db makes channel 1 the stronger one.
  // Channel 3 carries a second tone that a commit later enables.
  task automatic setup_four(tb_random rng);
    real cn0;
    cn0 = tb_real_arg("cn0_db", 50.0);
    signals[0] = spacecraft(70.000e6, 52.0e3, -2.0e3, cn0, rng.uniform());
    signals[1] =
        spacecraft(70.003e6, 52.0e3, -2.0e3, cn0 + tb_real_arg("imbalance_db", 0.0), rng.uniform());
    signals[2] = spacecraft(64.000e6, -131.0e3, 5.0e3, cn0, rng.uniform());
    signals[3] = spacecraft(76.000e6, 188.0e3, -10.0e3, cn0, rng.uniform());
    signals[3].tones = 2;
    signals[3].tone_freq[1] = 20.0e3;
    signals[3].tone_index[1] = 0.4;
    signals[3].tone_aid[1] = 20.0e3 / CarrierRf;
    for (int c = 1; c < NumChan; c++) signals[c].noise = 1'b0;
    num_plants = NumChan;
  endtask

  // Commits on one channel while all four track: a narrowing and a widening
  // bandwidth commit, a tone-set commit and a PM option commit.
  task automatic live_commits();
    int unsigned gap;
    gap = PollCycles * tb_int_arg("gap_ms", 30);
    repeat (gap) @(negedge clk);
    commit_mode(2, mode_word(Bw30, 5'b00001), "bandwidth 100 Hz to 30 Hz");
    repeat (3 * gap) @(negedge clk);
    commit_mode(3, mode_word(Bw100, 5'b00011), "second tone enabled");
    repeat (gap) @(negedge clk);
    commit_mode(0, mode_word(Bw100, 5'b00001, 1'b1), "subcarrier option set");
    repeat (gap) @(negedge clk);
    commit_mode(2, mode_word(Bw100, 5'b00001), "bandwidth 30 Hz to 100 Hz");
    repeat (gap) @(negedge clk);
  endtask

  initial begin
    int                     fd;
    real                    run_ms;
    real                    level;
    logic     [       31:0] count_lo;
    logic     [       31:0] overflow;
    logic     [       31:0] sequence_next;
    longint                 count_cycle;
    longint                 count_index;
    longint                 locked_at;
    longint                 limit;
    tb_random               rng;
    logic     [NumChan-1:0] enabled;
    longint                 overrange_before;
    longint                 next_report;

    dir          = tb_test_dir();
    seed         = tb_seed(1);
    case_name    = tb_case("smoke");
    early_epochs = tb_int_arg("early_epochs", 0) != 0;
    rng          = new(seed);
    adc_data     = '0;
    adc_or       = 1'b0;
    cycle        = 0;
    dac_fd       = $fopen({dir, "/dac.txt"}, "w");
    dds_fd       = $fopen({dir, "/dds.txt"}, "w");
    commit_fd    = $fopen({dir, "/commits.txt"}, "w");
    marks_fd     = $fopen({dir, "/marks.txt"}, "w");
    dds          = new(DdsRef);
    board        = new();
    num_plants   = 1;
    locked_at    = -1;

    case (case_name)
      "smoke": begin
        run_ms     = 120.0;
        signals[0] = spacecraft(70.0e6, 37.0e3, 2.0e3, 60.0, rng.uniform());
      end
      "reset": begin
        run_ms     = 170.0;
        signals[0] = spacecraft(70.0e6, -52.0e3, -3.0e3, 60.0, rng.uniform());
      end
      "uc1": begin
        run_ms = 450.0;
        signals[0] =
            spacecraft(70.0e6, (2.0 * rng.uniform() - 1.0) * 246.0e3, 0.0, 38.0, rng.uniform());
        signals[0].rate = signals[0].offset > 0.0 ? -10.0e3 : 10.0e3;
      end
      "delay": begin
        run_ms = 400.0;
        setup_delay(rng);
      end
      "four": begin
        run_ms = 2000.0;
        setup_four(rng);
      end
      "subc", "bpsk": begin
        setup_telemetry(rng, run_ms);
      end
      "commits", "stall", "corners", "range": begin
        setup_live(rng, run_ms);
      end
      "falselock": begin
        setup_falselock(rng, run_ms);
      end
      "stale": begin
        setup_stale(rng, run_ms);
      end
      "restart": begin
        setup_restart(rng, run_ms);
      end
      default: begin
        tb_error($sformatf("unknown case %s", case_name));
        run_ms     = 1.0;
        signals[0] = spacecraft(70.0e6, 0.0, 0.0, 60.0, 0.0);
      end
    endcase
    run_ms     = tb_real_arg("run_ms", run_ms);
    run_cycles = longint'(run_ms * 1.0e-3 * Fs);

    // amplitudes from each C/N0 against the noise of the first spacecraft,
    // all scaled by +level_db to move the AGC through its range
    level      = $sqrt(db_to_lin(tb_real_arg("level_db", 0.0)));
    for (int k = 0; k < num_plants; k++) begin
      signals[k].amplitude = level * NoiseRms *
          $sqrt(2.0 * db_to_lin(signals[k].cn0_db) / (Fs / 2.0));
    end
    signal                   = signals[0];

    vga                      = new(seed);
    adc                      = new();
    master                   = new(apb);
    sink                     = new(axis, seed ^ SeedSink);
    sink.stall_probability   = 0.3;
    sink.long_stall_cycles   = 20_000;
    sink.long_stall_interval = 1_000_000;
    for (int k = 0; k < num_plants; k++) begin
      plants[k] = new(signals[k], seed + 64'(k));
      plants[k].open_files(dir, k == 0 ? "top" : $sformatf("top%0d", k));
      tb_info($sformatf(
              "case %s seed %0d, spacecraft %0d: %s", case_name, seed, k, signals[k].describe()));
    end
    plant = plants[0];

    // reset, then the first access right after it
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    fork
      sink.run();
    join_none
    if (early_epochs) begin
      master.read_check(RegId, 32'h5447_5454);
      write_epoch_step();
    end
    check_registers();
    read_count(count_lo, count_cycle, count_index);
    configure_global();

    enabled          = NumChan'((1 << num_plants) - 1);
    overrange_before = 0;
    case (case_name)
      "delay": begin
        // the AGC settles from its reset word before the channels start, so
        // the clipping of a strong input in that time is not counted
        repeat (longint'(tb_real_arg("settle_ms", 20.0) * real'(PollCycles))) @(negedge clk);
        overrange_before = adc.overrange_count;
        for (int c = 0; c < num_plants; c++) configure_channel(c, Bw100, 5'b00000, 1'b0);
        restart_epochs();
        start_all(enabled, start_cycle);
        wait_locked(enabled, start_cycle + run_cycles, locked_at);
        if (locked_at < 0) begin
          tb_error($sformatf("delay: channels not all locked within %.0f ms", run_ms));
          run_cycles = cycle;
        end else begin
          tb_info($sformatf(
                  "delay: all locked %.1f ms after the start",
                  real'(locked_at - start_cycle) / Fs * 1.0e3
                  ));
          for (int c = 0; c < num_plants; c++) begin
            commit_mode(c, mode_word(Bw100, 5'b00001), "ranging tone enabled");
          end
          run_cycles = cycle + longint'(tb_real_arg("hold_ms", 260.0) * 1.0e-3 * Fs);
        end
      end
      "four": begin
        for (int c = 0; c < NumChan; c++) configure_channel(c, Bw100, 5'b00001, 1'b0);
        start_all(enabled, start_cycle);
        wait_locked(enabled, start_cycle + run_cycles, locked_at);
        if (locked_at < 0) begin
          tb_error($sformatf("four: channels not all locked within %.0f ms", run_ms));
          run_cycles = cycle;
        end else begin
          tb_info($sformatf(
                  "four: all locked %.1f ms after the start",
                  real'(locked_at - start_cycle) / Fs * 1.0e3
                  ));
          live_commits();
          run_cycles = cycle;
        end
      end
      "commits": begin
        run_commits(start_cycle, locked_at);
        run_cycles = cycle;
      end
      "stall": begin
        drops_expected = 1'b1;
        run_stall(start_cycle);
        run_cycles = cycle;
      end
      "corners": begin
        run_corners(start_cycle, locked_at);
        run_cycles = cycle;
      end
      "range": begin
        run_range(count_lo, count_index, start_cycle, locked_at);
        run_cycles = cycle;
      end
      "falselock": begin
        run_falselock(start_cycle, locked_at);
        run_cycles = cycle;
      end
      "stale": begin
        run_stale(start_cycle, locked_at);
        run_cycles = cycle;
      end
      "restart": begin
        run_restart(count_lo, count_index, start_cycle);
        run_cycles = cycle;
      end
      "uc1": begin
        // four frames per look, as in the back-end use case 1 trials
        configure_channel(0, Bw100, 5'b00001, 1'b0);
        master.write(set_addr(ShadowBase, 0, SetAcqCtrl), AcqCtrlWeak);
        start_all(4'b0001, start_cycle);
        master.read_check(set_addr(ActiveBase, 0, SetAcqCtrl), AcqCtrlWeak);

        // the run ends at the lock limit, or a hold after the lock
        limit = start_cycle + longint'(Uc1LockMs * 1.0e-3 * Fs);
        if (limit > run_cycles) limit = run_cycles;
        wait_locked(4'b0001, limit, locked_at);
        if (locked_at < 0) begin
          tb_info($sformatf("uc1: no lock within %.0f ms", real'(limit - start_cycle) / Fs * 1.0e3
                  ));
          run_cycles = cycle;
        end else begin
          tb_info($sformatf(
                  "uc1: locked %.1f ms after the start", real'(locked_at - start_cycle) / Fs * 1.0e3
                  ));
          run_cycles = cycle + longint'(tb_real_arg("hold_ms", 50.0) * 1.0e-3 * Fs);
        end
      end
      default: begin
        configure_channel(0, Bw100);
        start_cycle = cycle;
      end
    endcase
    tb_info("configured");

    if (case_name == "reset") begin
      #(ClockPeriod * (longint'(tb_real_arg("reset_ms", 50.0) * 1.0e-3 * Fs)));
      reset_in_traffic(count_lo, count_cycle, count_index);
    end

    // A forked check can end the run early by lowering run_cycles, so the
    // wait wakes every millisecond.
    next_report = cycle + ReportCycles;
    while (cycle < run_cycles) begin
      #(ClockPeriod * (run_cycles - cycle < PollCycles ? run_cycles - cycle : PollCycles));
      if (cycle >= next_report || cycle >= run_cycles) begin
        tb_info($sformatf(
                "%0d ms: %0d records, DAC %0d", cycle / 93333, sink.parser.done.size(), agc_dac));
        next_report += ReportCycles;
      end
    end

    // drain and read the counters the stream is checked against
    sink.stall_probability   = 0.0;
    sink.long_stall_interval = 0;
    repeat (20_000) @(negedge clk);
    master.read(RegOverflow, overflow);
    master.read(RegSequence, sequence_next);

    fd = $fopen({dir, "/axis.txt"}, "w");
    foreach (sink.parser.done[k]) begin
      foreach (sink.parser.done[k].words[w]) begin
        $fdisplay(fd, "%0d %0d %0d %08h", sink.parser.done[k].cycle,
                  sink.parser.done[k].header.chan, w == sink.parser.done[k].words.size() - 1,
                  sink.parser.done[k].words[w]);
      end
    end
    $fclose(fd);
    fd = $fopen({dir, "/axis_before.txt"}, "w");
    foreach (earlier[k]) begin
      foreach (earlier[k].words[w]) begin
        $fdisplay(fd, "%0d %0d %0d %08h", earlier[k].cycle, earlier[k].header.chan,
                  w == earlier[k].words.size() - 1, earlier[k].words[w]);
      end
    end
    $fclose(fd);
    fd = $fopen({dir, "/top_outside.txt"}, "w");
    $fdisplay(fd, "epoch_step %0d", EpochStep);
    $fdisplay(fd, "run_cycles %0d", run_cycles);
    $fdisplay(fd, "channels %0d", num_plants);
    $fdisplay(fd, "start_cycle %0d", start_cycle);
    $fdisplay(fd, "locked_cycle %0d", locked_at);
    $fdisplay(fd, "level_db_x100 %0d", longint'(tb_real_arg("level_db", 0.0) * 100.0));
    $fclose(fd);
    fd = $fopen({dir, "/top_counters.txt"}, "w");
    $fdisplay(fd, "count_lo %0d", count_lo);
    $fdisplay(fd, "count_bench_cycle %0d", count_cycle);
    $fdisplay(fd, "count_plant_index %0d", count_index);
    $fdisplay(fd, "overflow %0d", overflow);
    $fdisplay(fd, "sequence_next %0d", sequence_next);
    $fdisplay(fd, "records %0d", sink.parser.done.size());
    $fclose(fd);
    for (int k = 0; k < num_plants; k++) plants[k].close_files();
    $fclose(dac_fd);
    $fclose(commit_fd);
    $fclose(marks_fd);

    // one record per channel and epoch between its first and its last, where
    // no record is dropped and the case does not check its own epochs
    for (int c = 0; c < (drops_expected || own_epoch_check ? 0 : num_plants); c++) begin
      int     meas_records;
      longint first_epoch;
      longint last_epoch;
      meas_records = 0;
      first_epoch  = 0;
      last_epoch   = 0;
      foreach (sink.parser.done[k]) begin
        if (sink.parser.done[k].header.rtype == RecMeas && sink.parser.done[k].header.chan == c)
        begin
          last_epoch = {sink.parser.done[k].words[3], sink.parser.done[k].words[2]};
          if (meas_records == 0) first_epoch = last_epoch;
          meas_records++;
        end
      end
      // The reset step places the first epoch after reset at 100 ms, so a
      // shorter run has no record to count.
      if (meas_records == 0 && run_cycles < longint'(0.1 * Fs)) begin
        tb_info($sformatf("channel %0d: run ends before the first epoch, no record counted", c));
        continue;
      end
      board.expect_value($sformatf("channel %0d measurement records", c), $floor(
                         real'(last_epoch - first_epoch) * 65536.0 / real'(EpochStep) + 0.5) + 1.0,
                         0.0);
      if (meas_records > 0) begin
        board.observe($sformatf("channel %0d measurement records", c), real'(meas_records));
      end
    end
    foreach (sink.parser.done[k]) begin
      if (sink.parser.done[k].header.rtype == RecMeas) begin
        check_lock_bits(sink.parser.done[k].words[9][15:13], sink.parser.done[k].words[9][6],
                        sink.parser.done[k].words[9][5], $sformatf(
                        "record %0d of channel %0d", k, sink.parser.done[k].header.chan));
      end
    end
    board.expect_value("next sequence number", real'(sink.parser.done.size() + overflow), 0.0);
    board.observe("next sequence number", real'(sequence_next));
    board.final_check();
    check_skipped(overflow, sequence_next);
    $fclose(dds_fd);
    tb_check(dds.updates > 0, "no DDS word update");
    tb_check(sink.parser.done.size() > 0, "no record at the output");
    tb_check(clipping_expected || adc.overrange_count == overrange_before, $sformatf(
             "%0d ADC overrange samples in a run without clipping",
             adc.overrange_count - overrange_before
             ));
    tb_info($sformatf(
            "%0d records, %0d beats, overflow %0d", sink.parser.done.size(), sink.beats, overflow));
    tb_finish();
  end

endmodule

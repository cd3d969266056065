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
  localparam logic [15:0] SetMode = 16'h0000;
  localparam logic [15:0] SetNominalLo = 16'h0004;
  localparam logic [15:0] SetNominalHi = 16'h0008;
  localparam logic [15:0] SetToneFreq = 16'h0060;
  localparam logic [15:0] SetToneAid = 16'h0064;
  localparam logic [15:0] SetToneLevel = 16'h0068;

  localparam longint EpochStep = 64'd61_166_933_333;  // 100 epochs per second
  localparam real ToneHz = 100.0e3;
  localparam real CarrierRf = 2.2e9;
  localparam real NoiseRms = 0.1;  // before the VGAs
  localparam real DdsRef = 400.0e6;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  localparam longint ClockPeriod = 10;
  localparam longint ReportCycles = 9_333_333;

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
  tb_record                earlier    [$];
  int                      dds_fd;

  // The ADC word for edge n is driven half a cycle before it, and the plant
  // is sampled at the VGA gain of the DAC word in force.
  always @(negedge clk) begin
    logic [AdcW-1:0] code;
    logic            over;
    if (plant != null) begin
      if (agc_dac !== last_dac) begin
        $fdisplay(dac_fd, "%0d %0d", cycle, agc_dac);
        last_dac = agc_dac;
        gain     = vga.gain(agc_dac);
      end
      adc.convert(gain * plant.if_sample(), code, over);
      adc_data = rst_n ? code : '0;
      adc_or   = rst_n ? over : 1'b0;
      if (plant.n % 16 == 0) plant.write_truth();
      plant.advance(1);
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

  // one PM channel at the plant's nominal IF with one tone
  task automatic configure_channel(int chan, loop_bw_e bw);
    logic signed [NcoFreqW-1:0] nominal;
    nominal = NcoFreqW'(longint'($floor((IfRef - signal.nominal) / RateBb * TwoP40 + 0.5)));
    master.write(set_addr(ShadowBase, chan, SetNominalLo), nominal[31:0]);
    master.write(set_addr(ShadowBase, chan, SetNominalHi), {24'd0, nominal[39:32]});
    master.write(set_addr(ShadowBase, chan, SetToneFreq), 32'(longint'($floor(
                 ToneHz / RateCh * TwoP32 + 0.5))));
    master.write(set_addr(ShadowBase, chan, SetToneAid), 32'(longint'($floor(
                 ToneHz / CarrierRf * TwoP32 + 0.5))));
    master.write(set_addr(ShadowBase, chan, SetToneLevel), {16'd0, 16'(8192)});
    master.write(set_addr(ShadowBase, chan, SetMode), {11'd0, 5'b00001, 5'd0, bw, 5'd0, ModPm, 1'b1
                 });
    master.write(RegCommit, 32'(1 << chan));
    repeat (1100) @(negedge clk);
    master.read_check(RegCommit, 32'h0, 32'h0000_000F);
    master.read_check(set_addr(ActiveBase, chan, SetMode), {
                      11'd0, 5'b00001, 5'd0, bw, 5'd0, ModPm, 1'b1});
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
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it and the
  // reset values of the registers the run depends on.
  task automatic reset_in_traffic(output logic [31:0] count_lo, output longint count_cycle);
    earlier = sink.parser.done;
    sink.parser.done.delete();
    sink.in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    sink.in_reset = 1'b0;
    master.read_check(RegId, 32'h5447_5454);
    master.read_check(RegOutCtrl, 32'h0000_0007);
    master.read_check(RegSequence, 32'h0000_0000);
    master.read_check(set_addr(ActiveBase, 0, SetMode), 32'h0000_0200);
    master.read(RegCountLo, count_lo);
    count_cycle = cycle;
    configure_global();
    configure_channel(0, Bw100);
    tb_info($sformatf("reset in traffic after %0d records", earlier.size()));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int              fd;
    real             run_ms;
    logic     [31:0] count_lo;
    logic     [31:0] overflow;
    logic     [31:0] sequence_next;
    longint          count_cycle;
    tb_random        rng;

    dir                  = tb_test_dir();
    seed                 = tb_seed(1);
    case_name            = tb_case("smoke");
    rng                  = new(seed);
    adc_data             = '0;
    adc_or               = 1'b0;
    cycle                = 0;
    dac_fd               = $fopen({dir, "/dac.txt"}, "w");
    dds_fd               = $fopen({dir, "/dds.txt"}, "w");
    dds                  = new(DdsRef);
    board                = new();

    signal               = new();
    signal.modulation    = ModPm;
    signal.nominal       = 70.0e6;
    signal.tones         = 1;
    signal.tone_freq[0]  = ToneHz;
    signal.tone_index[0] = 1.0;
    signal.tone_aid[0]   = ToneHz / CarrierRf;
    signal.phase0        = rng.uniform();
    case (case_name)
      "smoke": begin
        run_ms        = 120.0;
        signal.cn0_db = 60.0;
        signal.offset = 37.0e3;
        signal.rate   = 2.0e3;
      end
      "reset": begin
        run_ms        = 170.0;
        signal.cn0_db = 60.0;
        signal.offset = -52.0e3;
        signal.rate   = -3.0e3;
      end
      "uc1": begin
        run_ms        = 450.0;
        signal.cn0_db = 38.0;
        signal.offset = (2.0 * rng.uniform() - 1.0) * 246.0e3;
        signal.rate   = signal.offset > 0.0 ? -10.0e3 : 10.0e3;
      end
      default: begin
        tb_error($sformatf("unknown case %s", case_name));
        run_ms = 1.0;
      end
    endcase
    run_ms                   = tb_real_arg("run_ms", run_ms);
    run_cycles               = longint'(run_ms * 1.0e-3 * Fs);
    signal.amplitude         = NoiseRms * $sqrt(2.0 * db_to_lin(signal.cn0_db) / (Fs / 2.0));

    vga                      = new(seed);
    adc                      = new();
    master                   = new(apb);
    sink                     = new(axis, seed ^ SeedSink);
    sink.stall_probability   = 0.3;
    sink.long_stall_cycles   = 20_000;
    sink.long_stall_interval = 1_000_000;
    plant                    = new(signal, seed);
    plant.open_files(dir, "top");
    tb_info($sformatf("case %s seed %0d: %s", case_name, seed, signal.describe()));

    fd = $fopen({dir, "/top_outside.txt"}, "w");
    $fdisplay(fd, "epoch_step %0d", EpochStep);
    $fdisplay(fd, "run_cycles %0d", run_cycles);
    $fclose(fd);

    // reset, then the first access right after it
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    fork
      sink.run();
    join_none
    check_registers();
    master.read(RegCountLo, count_lo);
    count_cycle = cycle;
    configure_global();
    configure_channel(0, Bw100);
    tb_info("configured");

    if (case_name == "reset") begin
      #(ClockPeriod * (longint'(50.0e-3 * Fs)));
      reset_in_traffic(count_lo, count_cycle);
    end

    while (cycle < run_cycles) begin
      #(ClockPeriod * (run_cycles - cycle < ReportCycles ? run_cycles - cycle : ReportCycles));
      tb_info($sformatf(
              "%0d ms: %0d records, DAC %0d", cycle / 93333, sink.parser.done.size(), agc_dac));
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
    fd = $fopen({dir, "/top_counters.txt"}, "w");
    $fdisplay(fd, "count_lo %0d", count_lo);
    $fdisplay(fd, "count_bench_cycle %0d", count_cycle);
    $fdisplay(fd, "overflow %0d", overflow);
    $fdisplay(fd, "sequence_next %0d", sequence_next);
    $fdisplay(fd, "records %0d", sink.parser.done.size());
    $fclose(fd);
    plant.close_files();
    $fclose(dac_fd);

    // one record per epoch between the first and the last, none lost
    begin
      int     meas_records;
      longint first_epoch;
      longint last_epoch;
      meas_records = 0;
      foreach (sink.parser.done[k]) begin
        if (sink.parser.done[k].header.rtype == RecMeas) begin
          last_epoch = {sink.parser.done[k].words[3], sink.parser.done[k].words[2]};
          if (meas_records == 0) first_epoch = last_epoch;
          meas_records++;
        end
      end
      if (meas_records > 0) begin
        board.expect_value("measurement records", $floor(
                           real'(last_epoch - first_epoch) * 65536.0 / real'(EpochStep) + 0.5
                           ) + 1.0, 0.0);
        board.observe("measurement records", real'(meas_records));
      end
      board.expect_value("next sequence number", real'(sink.parser.done.size() + overflow), 0.0);
      board.observe("next sequence number", real'(sequence_next));
      board.final_check();
    end
    $fclose(dds_fd);
    tb_check(dds.updates > 0, "no DDS word update");
    tb_check(sink.parser.done.size() > 0, "no record at the output");
    tb_check(adc.overrange_count == 0, "ADC overrange in a run without clipping");
    tb_info($sformatf(
            "%0d records, %0d beats, overflow %0d", sink.parser.done.size(), sink.beats, overflow));
    tb_finish();
  end

endmodule

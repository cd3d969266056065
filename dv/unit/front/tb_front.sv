// -----------------------------------------------------------------------------
// tb_front.sv : tg_front unit testbench
// -----------------------------------------------------------------------------

module tb_front;
  import tg_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam real ClockPeriod = 10.714;
  localparam int AdcMax = (1 << (AdcW - 1)) - 1;
  localparam int AdcMin = -(1 << (AdcW - 1));

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                     clk;
  logic                     rst_n;
  logic          [AdcW-1:0] adc_data;
  logic                     adc_or;
  front_cfg_t               cfg;
  bb_sample_t               bb;
  logic          [DacW-1:0] agc_dac;
  front_status_t            status;

  tg_front u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .adc_data_i(adc_data),
      .adc_or_i  (adc_or),
      .cfg_i     (cfg),
      .bb_o      (bb),
      .agc_dac_o (agc_dac),
      .status_o  (status)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  tb_speed u_speed (.clk(clk));

  `include "tb_case_files.svh"

  function automatic void apply_cfg(string name, longint value);
    case (name)
      "agc_enable":     cfg.agc_enable = value[0];
      "agc_hold":       cfg.agc_hold = value[0];
      "agc_manual":     cfg.agc_manual = value[DacW-1:0];
      "agc_target":     cfg.agc_target = value[15:0];
      "agc_gain":       cfg.agc_gain = value[7:0];
      "agc_step_limit": cfg.agc_step_limit = value[DacW-1:0];
      "agc_block_log2": cfg.agc_block_log2 = value[4:0];
      "agc_or_limit":   cfg.agc_or_limit = value[15:0];
      default:          ;
    endcase
  endfunction

  // ===========================================================================
  // VGA and ADC model
  // ===========================================================================
  // Two dB-linear VGAs share the DAC word and each adds its own gain ripple.
  // The ADC clips at full scale and raises overrange for any clipped sample.

  real tone_freq;
  real tone_amp_db;
  real tone_phase;
  real vga_min_db;
  real vga_span_db;
  real ripple_db    [2];
  real ripple_period[2];

  function automatic real vga_gain_db(int word);
    real gain;
    gain = vga_min_db + vga_span_db * real'(word) / real'((1 << DacW) - 1);
    for (int k = 0; k < 2; k++) begin
      gain += ripple_db[k] * $sin(2.0 * 3.14159265358979 * real'(word) / ripple_period[k]);
    end
    return gain;
  endfunction

  function automatic void adc_convert(real volts, output logic [AdcW-1:0] code, output logic over);
    longint value;
    value = longint'($floor(volts + 0.5));
    over  = 1'b0;
    if (value > AdcMax) begin
      value = AdcMax;
      over  = 1'b1;
    end else if (value < AdcMin) begin
      value = AdcMin;
      over  = 1'b1;
    end
    code = value[AdcW-1:0];
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int adc_fd;
  int loop_mode;

  task automatic drive_sample();
    int data;
    int over;
    real volts;
    logic [AdcW-1:0] code;
    logic flag;
    if (loop_mode != 0) begin
      volts = 10.0 ** ((tone_amp_db + vga_gain_db(int'(agc_dac))) / 20.0) * $cos(
          2.0 * 3.14159265358979 * tone_freq * real'(cycle) * ClockPeriod * 1.0e-9 + tone_phase);
      adc_convert(volts, code, flag);
      adc_data <= code;
      adc_or   <= flag;
    end else if ($fscanf(adc_fd, "%d %d", data, over) == 2) begin
      adc_data <= data[AdcW-1:0];
      adc_or   <= over[0];
    end else begin
      $display("TEST FAILED: ADC input file ended at cycle %0d", cycle);
      errors++;
      adc_data <= '0;
      adc_or   <= 1'b0;
    end
  endtask

  // ===========================================================================
  // Recording
  // ===========================================================================

  int bb_fd;
  int dac_fd;
  int status_fd;
  int in_fd;
  front_status_t last_status;
  logic [DacW-1:0] last_dac;

  // struct members are cast one by one, because the simulator prints a
  // signed member of a packed struct wrongly
  always @(posedge clk) begin
    if (bb.valid === 1'b1 && rst_n === 1'b1) begin
      $fwrite(bb_fd, "%0d %0d %0d\n", cycle, int'(bb.re), int'(bb.im));
    end
    if (agc_dac !== last_dac) begin
      $fwrite(dac_fd, "%0d %0d %0d\n", cycle, rst_n, agc_dac);
      last_dac = agc_dac;
    end
    if (status !== last_status) begin
      $fwrite(status_fd, "%0d %0d %0d %0d %0d %0d\n", cycle, rst_n, int'(status.agc_word),
              int'(status.power_db), longint'(status.clip_samples), int'(status.clip_bursts));
      last_status = status;
    end
    if (loop_mode != 0) begin
      $fwrite(in_fd, "%0d %0d %0d\n", cycle, $signed(adc_data), adc_or);
    end
  end

  // no output sample may leave the unit while it is held in reset, checked
  // from the second edge of a reset because the first one applies it
  logic reset_seen;

  always @(posedge clk) begin
    if (rst_n === 1'b0 && reset_seen === 1'b1 && bb.valid !== 1'b0) begin
      $display("TEST FAILED: bb_o.valid %b in reset at cycle %0d", bb.valid, cycle);
      errors++;
    end
    if (rst_n === 1'b1 && $isunknown(bb.valid)) begin
      $display("TEST FAILED: bb_o.valid unknown at cycle %0d", cycle);
      errors++;
    end
    reset_seen <= !rst_n;
  end

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    longint watchdog;
    if (!$value$plusargs("test_dir=%s", test_dir)) $fatal(1, "no +test_dir");
    read_settings();
    read_schedule();

    num_cycles       = get("cycles", 0);
    loop_mode        = get("loop", 0);
    tone_freq        = real'(get("tone_freq_hz", 0));
    tone_amp_db      = real'(get("tone_amp_cdb", 0)) / 100.0;
    tone_phase       = 0.0;
    vga_min_db       = real'(get("vga_min_cdb", 0)) / 100.0;
    vga_span_db      = real'(get("vga_span_cdb", 8000)) / 100.0;
    ripple_db[0]     = real'(get("ripple0_cdb", 0)) / 100.0;
    ripple_db[1]     = real'(get("ripple1_cdb", 0)) / 100.0;
    ripple_period[0] = real'(get("ripple0_period", 512));
    ripple_period[1] = real'(get("ripple1_period", 700));
    watchdog         = num_cycles + 1000;
    if (num_cycles <= 0) $fatal(1, "settings give no cycle count");

    cfg = '0;
    foreach (setting[name]) apply_cfg(name, setting[name]);

    if (loop_mode == 0) begin
      adc_fd = $fopen({test_dir, "/adc_in.txt"}, "r");
      if (adc_fd == 0) $fatal(1, "cannot open adc_in.txt");
    end
    bb_fd     = $fopen({test_dir, "/bb_out.txt"}, "w");
    dac_fd    = $fopen({test_dir, "/dac_out.txt"}, "w");
    status_fd = $fopen({test_dir, "/status_out.txt"}, "w");
    in_fd     = $fopen({test_dir, "/adc_loop.txt"}, "w");

    errors    = 0;
    cycle     = -get("reset_cycles", 8);
    rst_n     = 1'b0;
    adc_data  = '0;
    adc_or    = 1'b0;

    fork
      begin : run
        // reset, then one ADC sample per cycle from cycle 0
        while (cycle < num_cycles) begin
          @(negedge clk);
          cycle++;
          if (cycle == 0) rst_n = 1'b1;
          while (sched_cycle.size() != 0 && sched_cycle[0] <= cycle) begin
            case (sched_name[0])
              "reset":   rst_n = sched_value[0] == 0;
              "amp_cdb": tone_amp_db = real'(sched_value[0]) / 100.0;
              default:   apply_cfg(sched_name[0], sched_value[0]);
            endcase
            next_entry();
          end
          if (cycle >= 0) drive_sample();
        end
      end
      begin : dog
        repeat (watchdog + 100) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", watchdog);
        $finish;
      end
    join_any
    disable dog;

    @(posedge clk);
    $fclose(bb_fd);
    $fclose(dac_fd);
    $fclose(status_fd);
    $fclose(in_fd);
    if (errors == 0) $display("TEST PASSED: %0d cycles run, outputs in %s", cycle, test_dir);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

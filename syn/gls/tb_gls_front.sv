// -----------------------------------------------------------------------------
// tb_gls_front.sv : tg_front netlist start-up from unknown state
// -----------------------------------------------------------------------------

module tb_gls_front;
  timeunit 1ns; timeprecision 1ps;

  import tg_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam real ClockPeriod = 10.714;
  localparam int ResetCycles = 8;
  localparam int FlushCycles = 64;  // longest datapath without reset
  localparam int RunCycles = 3000;  // several AGC blocks of 256 samples
  localparam int ToneStep = 1237;  // ADC test tone, phase units of 2^-16

  // ===========================================================================
  // Netlist under test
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

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // AGC loop on, shortest block, so several updates fall inside the run
  initial begin
    cfg                = '0;
    cfg.agc_enable     = 1'b1;
    cfg.agc_manual     = DacW'(1 << (DacW - 1));
    cfg.agc_target     = -16'sd3072;
    cfg.agc_gain       = 8'd32;
    cfg.agc_step_limit = DacW'(16);
    cfg.agc_block_log2 = 5'd8;
    cfg.agc_or_limit   = 16'd4;
  end

  // square-ish tone from a phase accumulator, clipped near full scale
  logic [15:0] tone_phase;

  always @(posedge clk) begin
    tone_phase <= tone_phase + 16'(ToneStep);
  end

  always_comb begin
    adc_data = {~tone_phase[15], tone_phase[14:2]};
    adc_or   = (tone_phase[15:12] == 4'hf);
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int control_errors;
  int data_errors;
  int cycle;

  // The valid flag, the DAC word and the status must be known from the first
  // edge after reset, and the samples once the unreset datapath has taken in
  // known ones.
  task automatic check_outputs(input int after_release);
    if ($isunknown(bb.valid) || $isunknown(agc_dac) || $isunknown(status)) begin
      control_errors++;
      if (control_errors <= 5) begin
        $display("cycle %0d: valid, DAC or status unknown, valid %b dac %h status %h",
                 after_release, bb.valid, agc_dac, status);
      end
    end
    if (after_release >= FlushCycles && $isunknown(bb)) begin
      data_errors++;
      if (data_errors <= 5) begin
        $display("cycle %0d: baseband output unknown, re %h im %h", after_release, bb.re, bb.im);
      end
    end
  endtask

  initial begin
    control_errors = 0;
    data_errors    = 0;
    tone_phase     = 16'h0000;
    rst_n          = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_outputs(cycle);
    end

    $display("agc word at end %0d, power %0d", agc_dac, $signed(status.power_db));
    if (control_errors == 0 && data_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display(
          "TEST FAILED: %0d cycles with unknown valid, DAC or status, %0d with unknown samples",
          control_errors, data_errors);
    end
    $finish;
  end

endmodule

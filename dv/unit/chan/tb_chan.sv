// -----------------------------------------------------------------------------
// tb_chan.sv : tg_chan unit testbench
// -----------------------------------------------------------------------------

module tb_chan;
  import tg_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam real ClockPeriod = 10.714;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                       clk;
  logic                                       rst_n;
  bb_sample_t                                 bb;
  nco_update_t                                nco;
  logic         [NumChan-1:0]                 chan_enable;
  logic                                       epoch_req;
  power_law_e   [NumChan-1:0]                 power_law;
  cs_sample_t                                 cs;
  acq_sample_t                                acq;
  loop_sample_t                               loop_smp;
  logic         [NumChan-1:0][CarrPhaseW-1:0] epoch_phase;
  logic                                       epoch_phase_valid;

  tg_chan u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .bb_i               (bb),
      .nco_i              (nco),
      .chan_enable_i      (chan_enable),
      .epoch_req_i        (epoch_req),
      .power_law_i        (power_law),
      .cs_o               (cs),
      .acq_o              (acq),
      .loop_o             (loop_smp),
      .epoch_phase_o      (epoch_phase),
      .epoch_phase_valid_o(epoch_phase_valid)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  tb_speed u_speed (.clk(clk));

  `include "tb_case_files.svh"

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Entries named nco<c>, enable<c> and power<c> address channel c. An NCO
  // update is a one-cycle strobe, and the schedule keeps them in distinct
  // cycles.

  int bb_fd;

  function automatic void apply(string name, longint value);
    int c;
    c = name.len() > 0 ? name.getc(name.len() - 1) - "0" : 0;
    if (name == "reset") begin
      rst_n = value == 0;
    end else if (name == "epoch") begin
      epoch_req = 1'b1;
    end else if (name.substr(0, 2) == "nco") begin
      nco.valid = 1'b1;
      nco.chan  = c[ChanW-1:0];
      nco.freq  = value[NcoFreqW-1:0];
    end else if (name.substr(0, 5) == "enable") begin
      chan_enable[c] = value[0];
    end else if (name.substr(0, 4) == "power") begin
      power_law[c] = power_law_e'(value[1:0]);
    end else begin
      $display("TEST FAILED: unknown schedule entry %s", name);
      errors++;
    end
  endfunction

  task automatic drive_bb();
    int re;
    int im;
    bb.valid = 1'b0;
    if (cycle < get("bb_start", 0) || cycle[0] != 1'(get("bb_start", 0))) return;
    if ($fscanf(bb_fd, "%d %d", re, im) == 2) begin
      bb.valid = 1'b1;
      bb.re    = re[BbW-1:0];
      bb.im    = im[BbW-1:0];
    end else begin
      $display("TEST FAILED: baseband input file ended at cycle %0d", cycle);
      errors++;
    end
  endtask

  // ===========================================================================
  // Recording
  // ===========================================================================

  int cs_fd;
  int acq_fd;
  int loop_fd;
  int epoch_fd;

  // struct members are cast one by one, because the simulator prints a
  // signed member of a packed struct wrongly
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (cs.valid === 1'b1) begin
        $fwrite(cs_fd, "%0d %0d %0d %0d %0d\n", cycle, int'(cs.chan), int'(cs.epoch), int'(cs.re),
                int'(cs.im));
      end
      if (acq.valid === 1'b1) begin
        $fwrite(acq_fd, "%0d %0d %0d %0d\n", cycle, int'(acq.chan), int'(acq.re), int'(acq.im));
      end
      if (loop_smp.valid === 1'b1) begin
        $fwrite(loop_fd, "%0d %0d %0d %0d\n", cycle, int'(loop_smp.chan), int'(loop_smp.re),
                int'(loop_smp.im));
      end
      if (epoch_phase_valid === 1'b1) begin
        $fwrite(epoch_fd, "%0d %0d %0d %0d %0d\n", cycle, epoch_phase[0], epoch_phase[1],
                epoch_phase[2], epoch_phase[3]);
      end
    end
  end

  // no stream may carry a sample while the unit is held in reset, checked
  // from the second edge of a reset because the first one applies it
  logic reset_seen;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (rst_n === 1'b0 && reset_seen === 1'b1 && (cs.valid !== 1'b0 || acq.valid !== 1'b0 ||
                           loop_smp.valid !== 1'b0 || epoch_phase_valid !== 1'b0)) begin
      $display("TEST FAILED: output valid in reset at cycle %0d", cycle);
      errors++;
    end
    if (rst_n === 1'b1 && $isunknown(
            {cs.valid, acq.valid, loop_smp.valid, epoch_phase_valid}
        )) begin
      $display("TEST FAILED: unknown output valid at cycle %0d", cycle);
      errors++;
    end
  end

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    longint watchdog;
    if (!$value$plusargs("test_dir=%s", test_dir)) $fatal(1, "no +test_dir");
    read_settings();
    read_schedule();
    num_cycles = get("cycles", 0);
    watchdog   = num_cycles + 1000;
    if (num_cycles <= 0) $fatal(1, "settings give no cycle count");

    bb_fd = $fopen({test_dir, "/bb_in.txt"}, "r");
    if (bb_fd == 0) $fatal(1, "cannot open bb_in.txt");
    cs_fd       = $fopen({test_dir, "/cs_out.txt"}, "w");
    acq_fd      = $fopen({test_dir, "/acq_out.txt"}, "w");
    loop_fd     = $fopen({test_dir, "/loop_out.txt"}, "w");
    epoch_fd    = $fopen({test_dir, "/epoch_out.txt"}, "w");

    errors      = 0;
    cycle       = -get("reset_cycles", 8);
    rst_n       = 1'b0;
    bb          = '0;
    nco         = '0;
    epoch_req   = 1'b0;
    chan_enable = '0;
    power_law   = {NumChan{PowerX1}};

    fork
      begin : run
        while (cycle < num_cycles) begin
          @(negedge clk);
          cycle++;
          if (cycle == get("release_cycle", 0)) rst_n = 1'b1;
          nco.valid = 1'b0;
          epoch_req = 1'b0;
          while (sched_cycle.size() != 0 && sched_cycle[0] <= cycle) begin
            apply(sched_name[0], sched_value[0]);
            next_entry();
          end
          drive_bb();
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
    $fclose(cs_fd);
    $fclose(acq_fd);
    $fclose(loop_fd);
    $fclose(epoch_fd);
    if (errors == 0) $display("TEST PASSED: %0d cycles run, outputs in %s", cycle, test_dir);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

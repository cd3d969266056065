// -----------------------------------------------------------------------------
// tb_acq.sv : tg_acq unit testbench
// -----------------------------------------------------------------------------

module tb_acq;
  import tg_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam real ClockPeriod = 10.714;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                            clk;
  logic                            rst_n;
  acq_sample_t                     acq;
  chan_cfg_t   [NumChan-1:0]       cfg;
  acq_req_t    [NumChan-1:0]       req;
  claim_t      [NumChan-1:0]       claim;
  logic        [  TimeW-1:0]       time_now;
  logic        [NumChan-1:0]       grant;
  logic        [NumChan-1:0][15:0] looks;
  acq_result_t                     result;
  event_t                          event_out;

  tg_acq u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .acq_i   (acq),
      .cfg_i   (cfg),
      .req_i   (req),
      .claim_i (claim),
      .time_i  (time_now),
      .grant_o (grant),
      .looks_o (looks),
      .result_o(result),
      .event_o (event_out)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  tb_speed u_speed (.clk(clk));

  `include "tb_case_files.svh"

  function automatic longint chan_get(int c, string name, longint fallback);
    return get($sformatf("c%0d_%s", c, name), fallback);
  endfunction

  function automatic void load_cfg();
    cfg = '0;
    for (int c = 0; c < NumChan; c++) begin
      cfg[c].enable            = chan_get(c, "enable", 0) != 0;
      cfg[c].modulation        = mod_e'(chan_get(c, "mod", 0));
      cfg[c].nominal           = chan_get(c, "nominal", 0);
      cfg[c].acq.search_bins   = chan_get(c, "search_bins", 1792);
      cfg[c].acq.k_log2        = chan_get(c, "k_log2", 0);
      cfg[c].acq.m8            = chan_get(c, "m8", 0) != 0;
      cfg[c].acq.ratio_thr     = chan_get(c, "ratio_thr", 1024);
      cfg[c].acq.var_thr       = chan_get(c, "var_thr", 768);
      cfg[c].acq.line_min_rate = chan_get(c, "line_min_rate", 0);
      cfg[c].demod.sym_rate    = chan_get(c, "sym_rate", 0);
      cfg[c].tone.enable       = chan_get(c, "tone_en", 0);
      for (int i = 0; i < NumTone; i++) begin
        cfg[c].tone.freq[i]  = chan_get(c, $sformatf("tone%0d_freq", i), 0);
        cfg[c].tone.index[i] = chan_get(c, $sformatf("tone%0d_index", i), 0);
      end
    end
  endfunction

  // ===========================================================================
  // Supervisor stand-in
  // ===========================================================================
  // Each channel requests its programmed number of looks from its start cycle.
  // Pending stays high across results and falls in the cycle after the last
  // one, while the schedule pauses it, and in reset.

  // The generation of a request is the channel's generation when the schedule
  // last renewed it, so a generation step leaves the request stale until then.
  int                looks_left [NumChan];
  int                looks_seen [NumChan];
  bit                paused     [NumChan];
  logic   [GenW-1:0] req_gen    [NumChan];

  // A channel with c<n>_follow set moves its request centre to every recentre
  // it reports, and its samples are turned by the offset from its first
  // centre, as the mixer would turn them after the NCO step.
  longint            centre_now [NumChan];
  longint            turn_bins  [NumChan];
  longint            sample_num [NumChan];
  bit                follow_any;

  task automatic update_requests();
    for (int c = 0; c < NumChan; c++) begin
      req[c].gen = req_gen[c];
      if (rst_n && !paused[c] && cycle >= chan_get(
              c, "req_start", 100
          ) && looks_seen[c] < looks_left[c]) begin
        req[c].pending   = 1'b1;
        req[c].reacq     = chan_get(c, "reacq", 0) != 0;
        req[c].centre    = centre_now[c][NcoFreqW-1:0];
        req[c].power_law = power_law_e'(chan_get(c, "power", 0));
      end else begin
        req[c].pending = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1 && result.valid === 1'b1) looks_seen[result.chan]++;
    if (rst_n === 1'b1 && result.valid === 1'b1 && result.kind == AcqRecentre && chan_get(
            int'(result.chan), "follow", 0
        ) != 0) begin
      centre_now[result.chan] = longint'(result.freq) >>> FreqFracW;
      turn_bins[result.chan] =
          wrap_nco(centre_now[result.chan] - chan_get(int'(result.chan), "centre", 0)) >>> 22;
    end
  end

  function automatic longint wrap_nco(longint value);
    longint low;
    low = value & ((64'sd1 <<< NcoFreqW) - 1);
    return low[NcoFreqW-1] ? low - (64'sd1 <<< NcoFreqW) : low;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int acq_fd;
  int drive_fd;

  function automatic int round_clip(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > 32767.0) return 32767;
    if (rounded < -32768.0) return -32768;
    return int'(rounded);
  endfunction

  task automatic drive_acq();
    int  chan;
    int  re;
    int  im;
    real angle;
    acq.valid = 1'b0;
    if (cycle < get(
            "acq_start", 64
        ) || (cycle - get(
            "acq_start", 64
        )) % get(
            "acq_spacing", 32
        ) != 0)
      return;
    if ($fscanf(acq_fd, "%d %d %d", chan, re, im) == 3) begin
      if (turn_bins[chan] != 0) begin
        angle = -2.0 * 3.141592653589793 * real'(turn_bins[chan])
              * real'(sample_num[chan] % FftN) / real'(FftN);
        {re, im} = {
          round_clip(re * $cos(angle) - im * $sin(angle)),
          round_clip(re * $sin(angle) + im * $cos(angle))
        };
      end
      sample_num[chan]++;
      if (follow_any) $fwrite(drive_fd, "%0d %0d %0d\n", chan, re, im);
      acq.valid = 1'b1;
      acq.chan  = chan[ChanW-1:0];
      acq.re    = re[AcqW-1:0];
      acq.im    = im[AcqW-1:0];
    end else begin
      $display("TEST FAILED: acquisition input file ended at cycle %0d", cycle);
      errors++;
    end
  endtask

  function automatic void apply(string name, longint value);
    int c;
    c = name.getc(name.len() - 1) - "0";
    if (name == "reset") begin
      rst_n = value == 0;
    end else if (name.substr(0, 4) == "claim") begin
      claim[c].valid = 1'b1;
      claim[c].freq  = value[NcoFreqW-1:0];
    end else if (name.substr(0, 6) == "unclaim") begin
      claim[c].valid = 1'b0;
    end else if (name.substr(0, 3) == "drop") begin
      paused[c] = 1'b1;
    end else if (name.substr(0, 4) == "raise") begin
      paused[c] = 1'b0;
    end else if (name.substr(0, 2) == "gen") begin
      cfg[c].gen = value[GenW-1:0];
    end else if (name.substr(0, 4) == "regen") begin
      req_gen[c] = cfg[c].gen;
    end else if (name.substr(0, 5) == "enable") begin
      cfg[c].enable = value[0];
    end else begin
      $display("TEST FAILED: unknown schedule entry %s", name);
      errors++;
    end
  endfunction

  // ===========================================================================
  // Recording
  // ===========================================================================

  int grant_fd;
  int result_fd;
  int event_fd;
  int req_fd;
  logic [NumChan-1:0] last_grant;
  acq_req_t [NumChan-1:0] last_req;

  always @(posedge clk) begin
    if (grant !== last_grant && !$isunknown(grant)) begin
      $fwrite(grant_fd, "%0d %0d\n", cycle, int'(grant));
      last_grant = grant;
    end
    if (rst_n === 1'b1) begin
      if (result.valid === 1'b1) begin
        $fwrite(result_fd, "%0d %0d %0d %0d %0d %0d %0d\n", cycle, int'(result.chan),
                int'(result.kind), longint'(result.freq), longint'(result.rate),
                longint'(result.t_ref), int'(result.gen));
      end
      if (event_out.valid === 1'b1) begin
        $fwrite(event_fd, "%0d %0d %0d %0d\n", cycle, int'(event_out.chan), int'(event_out.code),
                int'(event_out.arg));
      end
      for (int c = 0; c < NumChan; c++) begin
        if (req[c].pending !== last_req[c].pending || req[c].reacq !== last_req[c].reacq) begin
          $fwrite(req_fd, "%0d %0d %0d %0d\n", cycle, c, int'(req[c].pending), int'(req[c].reacq));
        end
      end
      last_req = req;
    end
  end

  // no grant or result while the unit is held in reset, checked from the
  // second edge of a reset because the first one applies it
  logic reset_seen;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (rst_n === 1'b1 && $isunknown({grant, result.valid, event_out.valid})) begin
      $display("TEST FAILED: unknown grant or valid at cycle %0d", cycle);
      errors++;
    end
    if (rst_n === 1'b0 && reset_seen === 1'b1 &&
        (grant !== '0 || result.valid !== 1'b0 || event_out.valid !== 1'b0)) begin
      $display("TEST FAILED: grant or result in reset at cycle %0d", cycle);
      errors++;
    end
  end

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    longint watchdog;
    int     looks_fd;
    if (!$value$plusargs("test_dir=%s", test_dir)) $fatal(1, "no +test_dir");
    read_settings();
    read_schedule();
    num_cycles = get("cycles", 0);
    watchdog   = num_cycles + 1000;
    if (num_cycles <= 0) $fatal(1, "settings give no cycle count");

    acq_fd = $fopen({test_dir, "/acq_in.txt"}, "r");
    if (acq_fd == 0) $fatal(1, "cannot open acq_in.txt");
    grant_fd   = $fopen({test_dir, "/grant_out.txt"}, "w");
    result_fd  = $fopen({test_dir, "/result_out.txt"}, "w");
    event_fd   = $fopen({test_dir, "/event_out.txt"}, "w");
    req_fd     = $fopen({test_dir, "/req_out.txt"}, "w");

    errors     = 0;
    cycle      = -8;
    rst_n      = 1'b0;
    acq        = '0;
    req        = '0;
    claim      = '0;
    last_grant = '0;
    last_req   = '0;
    load_cfg();
    follow_any = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      looks_left[c] = int'(chan_get(c, "looks", 0));
      looks_seen[c] = 0;
      paused[c]     = 1'b0;
      req_gen[c]    = '0;
      centre_now[c] = chan_get(c, "centre", 0);
      turn_bins[c]  = 0;
      sample_num[c] = 0;
      follow_any    = follow_any || (chan_get(c, "follow", 0) != 0);
    end
    if (follow_any) begin
      drive_fd = $fopen({test_dir, "/acq_drive.txt"}, "w");
      if (drive_fd == 0) $fatal(1, "cannot open acq_drive.txt");
    end
    time_now = '0;

    fork
      begin : run
        while (cycle < num_cycles) begin
          @(negedge clk);
          cycle++;
          if (cycle == 0) rst_n = 1'b1;
          time_now = cycle + get("time_offset", 0);
          while (sched_cycle.size() != 0 && sched_cycle[0] <= cycle) begin
            apply(sched_name[0], sched_value[0]);
            next_entry();
          end
          update_requests();
          drive_acq();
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
    looks_fd = $fopen({test_dir, "/looks_out.txt"}, "w");
    for (int c = 0; c < NumChan; c++) $fwrite(looks_fd, "%0d %0d\n", c, int'(looks[c]));
    $fclose(looks_fd);
    $fclose(grant_fd);
    $fclose(result_fd);
    $fclose(event_fd);
    $fclose(req_fd);
    if (follow_any) $fclose(drive_fd);
    for (int c = 0; c < NumChan; c++) begin
      if (looks_seen[c] != looks_left[c]) begin
        $display("TEST FAILED: channel %0d got %0d of %0d looks", c, looks_seen[c], looks_left[c]);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED: %0d cycles run, outputs in %s", cycle, test_dir);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// -----------------------------------------------------------------------------
// tb_sup_sbt.sv : tg_sup_sbt testbench on a synthetic channel stream
// -----------------------------------------------------------------------------

// ===========================================================================
// Shared state of the bench and the fit probe
// ===========================================================================

package tb_sup_sbt_pkg;
  import tg_pkg::*;
  import tg_sup_fit_pkg::*;
  longint sent = 0;
  longint cycle = 0;
  int start_fd = 0;
  int fit_starts = 0;
  sbt_tone_t fit_tone;
  int read_starts = 0;
  int read_chan = 0;
endpackage

// Records the powers that reach the pattern fit. It is bound to the fit's
// module, so that the bench reads them without naming the engine's instance.
module tb_sup_sbt_probe
  import tg_pkg::*;
  import tg_sup_fit_pkg::*;
#(
    parameter int unsigned NumPos = 4 * NumTone + 9,
    parameter int unsigned PowW   = 48
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             start_i,
    input sbt_tone_t                        tone_i,
    input logic      [NumPos-1:0][PowW-1:0] pow_i
);

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && start_i === 1'b1 && tb_sup_sbt_pkg::start_fd != 0) begin
      $fwrite(tb_sup_sbt_pkg::start_fd, "%0d %0d %0d", tb_sup_sbt_pkg::cycle, tb_sup_sbt_pkg::sent,
              tone_i.enable);
      for (int p = 0; p < NumPos; p++) $fwrite(tb_sup_sbt_pkg::start_fd, " %0d", pow_i[p]);
      for (int k = 0; k < NumTone; k++) $fwrite(tb_sup_sbt_pkg::start_fd, " %0d", tone_i.index[k]);
      $fwrite(tb_sup_sbt_pkg::start_fd, "\n");
      tb_sup_sbt_pkg::fit_tone = tone_i;
      tb_sup_sbt_pkg::fit_starts++;
    end
  end

endmodule

bind tg_sup_fit tb_sup_sbt_probe #(
    .NumPos(NumPos),
    .PowW  (PowW)
) u_probe (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(start_i),
    .tone_i (tone_i),
    .pow_i  (pow_i)
);

// Counts read-outs of the accumulator bank, so that the bench can discard a
// test while its powers are written, a window of about forty cycles that a
// schedule drawn in frames would almost never hit.
module tb_sup_sbt_read_probe
  import tg_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             read_i,
    input logic [ChanW-1:0] chan_i
);

  logic read_last;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && read_i === 1'b1 && read_last !== 1'b1) begin
      tb_sup_sbt_pkg::read_chan = int'(chan_i);
      tb_sup_sbt_pkg::read_starts++;
    end
    read_last <= read_i;
  end

endmodule

bind tg_sup_sbt tb_sup_sbt_read_probe u_read_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .read_i(read_busy_q),
    .chan_i(chan_q)
);

module tb_sup_sbt;
  import tg_pkg::*;
  import tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam real ClockPeriod = 10.714;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                      clk;
  logic                      rst_n;
  cs_sample_t                cs;
  chan_cfg_t   [NumChan-1:0] cfg;
  logic        [NumChan-1:0] eligible;
  logic        [NumChan-1:0] false_lock;
  logic        [        7:0] fit_code;
  logic signed [  FreqW-1:0] fit_step;

  tg_sup_sbt u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cs_i        (cs),
      .cfg_i       (cfg),
      .eligible_i  (eligible),
      .false_lock_o(false_lock),
      .fit_code_o  (fit_code),
      .fit_step_o  (fit_step)
  );

  tb_watchdog #(.MaxCycles(64'd40_000_000)) u_watchdog (.clk(clk));

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  `include "tb_case_files.svh"

  // ===========================================================================
  // Stream and configuration
  // ===========================================================================

  tb_random rng;

  int stream_re[NumChan][$];
  int stream_im[NumChan][$];

  task automatic read_stream();
    int fd;
    int re;
    int im;
    int count;
    fd = $fopen({test_dir, "/cs_in.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cs_in.txt", test_dir);
    count = 0;
    while ($fscanf(
        fd, "%d %d", re, im
    ) == 2) begin
      stream_re[count%NumChan].push_back(re);
      stream_im[count%NumChan].push_back(im);
      count++;
    end
    $fclose(fd);
    if (count != NumChan * get("samples", -1)) begin
      $fatal(1, "cs_in.txt holds %0d samples, settings %0d per channel", count, get("samples", -1));
    end
  endtask

  function automatic longint chan_get(int c, string name, longint fallback);
    return get($sformatf("c%0d_%s", c, name), fallback);
  endfunction

  function automatic void load_cfg();
    for (int c = 0; c < NumChan; c++) begin
      for (int w = 0; w < $bits(chan_cfg_t) / 32 + 1; w++) begin
        cfg[c] = (cfg[c] << 32) | chan_cfg_t'(rng.next64());
      end
      cfg[c].enable          = 1'b1;
      cfg[c].modulation      = ModPm;
      cfg[c].loop.sbt_window = 16'(get("sbt_window", 0));
      cfg[c].tone.enable     = NumTone'(chan_get(c, "tone_en", 0));
      for (int k = 0; k < NumTone; k++) begin
        if (cfg[c].tone.enable[k]) begin
          cfg[c].tone.freq[k]  = ToneFreqW'(chan_get(c, $sformatf("tone%0d_freq", k), 0));
          cfg[c].tone.index[k] = 16'(chan_get(c, $sformatf("tone%0d_index", k), 0));
        end
      end
    end
  endfunction

  // one sample every fourth cycle, channel c in slot c of the 16-cycle frame
  task automatic drive_stream(longint t);
    int c;
    cs = '0;
    if (t % 4 != 0) return;
    c        = int'((t / 4) % NumChan);
    cs.valid = 1'b1;
    cs.chan  = ChanW'(c);
    cs.epoch = rng.below(64) == 0;
    cs.re    = CsW'(stream_re[c][tb_sup_sbt_pkg::sent]);
    cs.im    = CsW'(stream_im[c][tb_sup_sbt_pkg::sent]);
    if (c == NumChan - 1) tb_sup_sbt_pkg::sent++;
  endtask

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  int     elig_fd;
  int     starts_seen;
  longint drop_at     [$];
  int     drop_chan   [$];
  int     drop_value  [$];

  task automatic set_eligible(int c, bit value);
    if (eligible[c] == value) return;
    eligible[c] = value;
    $fwrite(elig_fd, "%0d %0d %0d %0d\n", cycle, tb_sup_sbt_pkg::sent, c, value);
  endtask

  function automatic int fit_channel();
    for (int c = 0; c < NumChan; c++) begin
      if (cfg[c].tone.enable != tb_sup_sbt_pkg::fit_tone.enable) continue;
      for (int k = 0; k < NumTone; k++) begin
        if (cfg[c].tone.enable[k] && (cfg[c].tone.freq[k] != tb_sup_sbt_pkg::fit_tone.freq[k] ||
                                      cfg[c].tone.index[k] != tb_sup_sbt_pkg::fit_tone.index[k]))
          return -1;
      end
      return c;
    end
    return -1;
  endfunction

  // With react_drop per mille, the channel of a fit just started leaves
  // TRACK within 600 cycles, mostly while its fit runs, for 1000 to 5000
  // frames. The tone sets of the channels must differ for this.
  task automatic react_to_fit();
    int c;
    int frames;
    if (tb_sup_sbt_pkg::fit_starts == starts_seen) return;
    starts_seen = tb_sup_sbt_pkg::fit_starts;
    c = fit_channel();
    if (c < 0 || rng.below(1000) >= get("react_drop", 0)) return;
    frames = 1000 + rng.below(4000);
    drop_at.push_back(cycle + rng.below(600));
    drop_chan.push_back(c);
    drop_value.push_back(0);
    drop_at.push_back(drop_at[$] + 16 * frames);
    drop_chan.push_back(c);
    drop_value.push_back(1);
  endtask

  // With react_read per mille, the channel of a read-out just started leaves
  // TRACK within 40 cycles, while its powers are written, for 1000 frames.
  int reads_seen;

  task automatic react_to_read();
    if (tb_sup_sbt_pkg::read_starts == reads_seen) return;
    reads_seen = tb_sup_sbt_pkg::read_starts;
    if (rng.below(1000) >= get("react_read", 0)) return;
    drop_at.push_back(cycle + rng.below(40));
    drop_chan.push_back(tb_sup_sbt_pkg::read_chan);
    drop_value.push_back(0);
    drop_at.push_back(drop_at[$] + 16 * 1000);
    drop_chan.push_back(tb_sup_sbt_pkg::read_chan);
    drop_value.push_back(1);
  endtask

  task automatic apply_drops();
    for (int i = 0; i < drop_at.size(); i++) begin
      if (drop_at[i] <= cycle) begin
        set_eligible(drop_chan[i], drop_value[i] != 0);
        drop_at.delete(i);
        drop_chan.delete(i);
        drop_value.delete(i);
        i--;
      end
    end
  endtask

  // ===========================================================================
  // Setting generation
  // ===========================================================================

  // A new generation with the same tone set is recorded as an exit from TRACK
  // and a return in the same cycle, which discards a test in progress.
  task automatic next_generation(int c);
    cfg[c].gen = cfg[c].gen + 1'b1;
    $fwrite(elig_fd, "%0d %0d %0d 0\n", cycle, tb_sup_sbt_pkg::sent, c);
    $fwrite(elig_fd, "%0d %0d %0d 1\n", cycle, tb_sup_sbt_pkg::sent, c);
  endtask

  // With react_commit, a flagged channel leaves TRACK in the next cycle, as
  // after a false-lock step, and its tone set is moved by a commit. The
  // step of the verdict must hold until the next fit ends.
  int                      flags_seen;
  int                      flags_done;
  int                      flag_chan;
  logic signed [FreqW-1:0] held_step;
  longint                  hold_until;

  task automatic react_to_flag();
    if (flags_seen == flags_done || get("react_commit", 0) == 0) return;
    flags_done = flags_seen;
    set_eligible(flag_chan, 1'b0);
    cfg[flag_chan].tone.freq[0] = cfg[flag_chan].tone.freq[0] + ToneFreqW'(4_000_000);
    cfg[flag_chan].gen = cfg[flag_chan].gen + 1'b1;
    held_step = fit_step;
    hold_until = cycle + 4096;
  endtask

  // ===========================================================================
  // Outputs
  // ===========================================================================

  int                 false_fd;
  logic [NumChan-1:0] false_prev;

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      for (int c = 0; c < NumChan; c++) begin
        if (false_lock[c] === 1'b1 && false_prev[c] !== 1'b1) begin
          $fwrite(false_fd, "%0d %0d %0d %0d\n", cycle, c, fit_code, $unsigned(fit_step));
          flag_chan = c;
          flags_seen++;
        end
      end
      tb_check(!$isunknown(false_lock), "false_lock_o unknown");
      if (cycle < hold_until) begin
        tb_check(fit_step == held_step,
                 "fit_step_o moved after a commit that followed its verdict");
      end
      false_prev <= false_lock;
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    test_dir = tb_test_dir();
    rng      = new(tb_seed(64));
    read_settings();
    read_schedule();
    read_stream();
    cycle      = 0;
    cs         = '0;
    eligible   = '0;
    false_prev = '0;
    load_cfg();
    tb_sup_sbt_pkg::start_fd = $fopen({test_dir, "/fit_start.txt"}, "w");
    false_fd = $fopen({test_dir, "/false_out.txt"}, "w");
    elig_fd = $fopen({test_dir, "/eligible_out.txt"}, "w");
    starts_seen = 0;
    flags_seen = 0;
    flags_done = 0;
    hold_until = 0;

    // reset with the stream running, no false lock from the second edge on
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    for (int k = 0; k < 16; k++) begin
      cs.valid = 1'b1;
      cs.re    = CsW'(rng.next64());
      cs.im    = CsW'(rng.next64());
      tb_check(false_lock === '0, "false lock in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;

    // each channel is eligible from its first sample to the end of the
    // stream, less the frames of the schedule (first column a frame number)
    for (int c = 0; c < NumChan; c++) set_eligible(c, chan_get(c, "eligible", 0) != 0);
    while (tb_sup_sbt_pkg::sent < get(
        "samples", 0
    )) begin
      while (sched_cycle.size() > 0 && sched_cycle[0] <= tb_sup_sbt_pkg::sent &&
             cycle % 16 == 0) begin
        if (sched_name[0].substr(3, sched_name[0].len() - 1) == "gen") begin
          next_generation(sched_name[0].substr(1, 1).atoi());
        end else begin
          set_eligible(sched_name[0].substr(1, 1).atoi(), sched_value[0] != 0);
        end
        next_entry();
      end
      react_to_flag();
      react_to_fit();
      react_to_read();
      apply_drops();
      drive_stream(cycle);
      @(negedge clk);
      cycle++;
      tb_sup_sbt_pkg::cycle = cycle;
    end
    cs = '0;
    repeat (int'(get(
        "tail_cycles", 50_000
    ))) begin
      @(negedge clk);
      cycle++;
      tb_sup_sbt_pkg::cycle = cycle;
      react_to_flag();
      apply_drops();
    end
    $fclose(tb_sup_sbt_pkg::start_fd);
    tb_sup_sbt_pkg::start_fd = 0;
    $fclose(false_fd);
    $fclose(elig_fd);

    tb_info($sformatf("%0d frames, %0d checks, %0d errors", get("samples", 0), tb_checks, tb_errors
            ));
    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// -----------------------------------------------------------------------------
// tb_sup_fit.sv : tg_sup_fit unit testbench
// -----------------------------------------------------------------------------

module tb_sup_fit;
  import tg_pkg::*;
  import tg_sup_fit_pkg::*;
  import tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam real ClockPeriod = 10.714;
  localparam int unsigned NumPos = 4 * NumTone + 9;
  localparam int unsigned PowW = 48;
  localparam int unsigned FitCycles = 100_000;
  localparam int unsigned SetupCycles = 2_000_000;
  localparam int unsigned MaxLate = 1;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                               clk;
  logic                               rst_n;
  logic                               setup;
  logic                               setup_busy;
  logic                               start;
  sbt_tone_t                          tone;
  sbt_pair_t                          duo;
  logic        [NumPos-1:0][PowW-1:0] pow;
  logic                               done;
  logic                               false_lock;
  logic        [       7:0]           code;
  logic signed [ FreqW-1:0]           step;

  tg_sup_fit #(
      .NumPos(NumPos),
      .PowW  (PowW)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .setup_i     (setup),
      .start_i     (start),
      .tone_i      (tone),
      .pair_i      (duo),
      .pow_i       (pow),
      .setup_busy_o(setup_busy),
      .done_o      (done),
      .false_o     (false_lock),
      .code_o      (code),
      .step_o      (step)
  );

  tb_watchdog #(.MaxCycles(64'd200_000_000)) u_watchdog (.clk(clk));

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  `include "tb_case_files.svh"

  // ===========================================================================
  // Cases
  // ===========================================================================

  tb_random rng;

  longint   case_enable[$];
  longint   case_field [$];

  task automatic read_cases();
    int     fd;
    longint value;
    int     count;
    fd = $fopen({test_dir, "/fit_in.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fit_in.txt", test_dir);
    count = 0;
    while ($fscanf(
        fd, "%d", value
    ) == 1) begin
      if (count % (1 + 2 * NumTone + NumPos) == 0) case_enable.push_back(value);
      else case_field.push_back(value);
      count++;
    end
    $fclose(fd);
    if (count != case_enable.size() * (1 + 2 * NumTone + NumPos)) begin
      $fatal(1, "fit_in.txt: %0d values do not fill whole cases", count);
    end
  endtask

  // The two enabled tones of largest index, the lower number first on a tie,
  // given in tone order. Random tone and order fields when there is no pair.
  function automatic sbt_pair_t pair_of(sbt_tone_t set);
    sbt_pair_t result;
    int        best   [2];
    result = sbt_pair_t'(rng.next64());
    best   = '{-1, -1};
    for (int k = 0; k < NumTone; k++) begin
      if (!set.enable[k]) continue;
      if (best[0] < 0 || set.index[k] > set.index[best[0]]) begin
        best[1] = best[0];
        best[0] = k;
      end else if (best[1] < 0 || set.index[k] > set.index[best[1]]) begin
        best[1] = k;
      end
    end
    result.valid = best[1] >= 0;
    if (result.valid) begin
      result.first  = 3'(best[0] < best[1] ? best[0] : best[1]);
      result.second = 3'(best[0] < best[1] ? best[1] : best[0]);
    end
    return result;
  endfunction

  // random fields first, so that only the enables, frequencies and indices
  // of the case are defined
  function automatic void load_case(int number);
    int base;
    base = number * (2 * NumTone + NumPos);
    tone = sbt_tone_t'({rng.next64(), rng.next64(), rng.next64(), rng.next64(), rng.next64()});
    tone.enable = NumTone'(case_enable[number]);
    for (int k = 0; k < NumTone; k++) begin
      tone.freq[k]  = ToneFreqW'(case_field[base+2*k]);
      tone.index[k] = 16'(case_field[base+2*k+1]);
    end
    for (int p = 0; p < NumPos; p++) begin
      pow[p] = PowW'(case_field[base+2*NumTone+p]);
    end
    duo = pair_of(tone);
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  int out_fd;
  int late;

  task automatic run_case(int number);
    longint started;
    longint setup_cycles;
    bit     low_seen;
    bit     finished;
    load_case(number);

    // position setup on the case's tone set, then the fit
    setup = 1'b1;
    @(negedge clk);
    setup   = 1'b0;
    started = cycle;
    @(negedge clk);
    tb_check(setup_busy === 1'b1, $sformatf("case %0d: setup not busy after its start", number));
    while (setup_busy !== 1'b0 && cycle - started <= longint'(SetupCycles)) @(negedge clk);
    setup_cycles = cycle - started;
    if (setup_busy !== 1'b0) begin
      tb_error($sformatf("case %0d: setup not done within %0d cycles", number, SetupCycles));
      late++;
      return;
    end
    repeat (rng.below(4)) @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start    = 1'b0;
    started  = cycle;
    low_seen = 1'b0;
    finished = 1'b0;
    while (!finished && cycle - started <= longint'(FitCycles)) begin
      if (done === 1'b1 && low_seen) begin
        finished = 1'b1;
      end else begin
        if (done === 1'b0) low_seen = 1'b1;
        @(negedge clk);
      end
    end
    if (!finished) begin
      tb_error($sformatf("case %0d: no done within %0d cycles of the start", number, FitCycles));
      late++;
      return;
    end
    tb_check(!$isunknown({false_lock, code, step}), $sformatf("case %0d: unknown verdict", number));
    $fwrite(out_fd, "%0d %0d %0d %0d %0d %0d\n", number, false_lock, code, $unsigned(step),
            cycle - started, setup_cycles);
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1) cycle <= cycle + 1;
  end

  initial begin
    int gap;
    test_dir = tb_test_dir();
    rng      = new(tb_seed(61));
    read_settings();
    read_cases();
    cycle = 0;
    late  = 0;
    start = rng.next64() & 1;
    setup = rng.next64() & 1;
    tone  = sbt_tone_t'(rng.next64());
    duo   = sbt_pair_t'(rng.next64());
    pow   = '0;
    rst_n = 1'b0;

    // reset with random inputs, no done from the second edge on
    repeat (2) @(negedge clk);
    for (int k = 0; k < 8; k++) begin
      start = rng.next64() & 1;
      setup = rng.next64() & 1;
      pow   = {NumPos{PowW'(rng.next64())}};
      tb_check(done !== 1'b1, "done high in reset");
      @(negedge clk);
    end
    start = 1'b0;
    setup = 1'b0;
    rst_n = 1'b1;
    repeat (4) begin
      @(negedge clk);
      tb_check(done !== 1'b1, "done high before the first start");
    end

    out_fd = $fopen({test_dir, "/fit_out.txt"}, "w");
    for (int n = 0; n < case_enable.size() && late < MaxLate; n++) begin
      run_case(n);
      gap = rng.below(8);
      repeat (gap) @(negedge clk);
      pow = {NumPos{PowW'(rng.next64())}};
      @(negedge clk);
    end
    $fclose(out_fd);

    tb_info($sformatf("%0d cases, %0d checks, %0d errors", case_enable.size(), tb_checks, tb_errors
            ));
    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

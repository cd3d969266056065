// -----------------------------------------------------------------------------
// tb_top_sc.svh : telemetry cases of the top-level run
// -----------------------------------------------------------------------------

// The common sequence commits channel 0 in PM, and the forked block then
// commits the telemetry mode once that sequence has set start_cycle and left
// the bus.

// PM with a BPSK sine subcarrier, and BPSK at the line-search crossover
task automatic setup_telemetry(tb_random rng, output real run_ms);
  logic [31:0] mode;
  logic [31:0] sym_word;
  logic [31:0] subc_word;
  int          fd;
  bit          subc;
  subc = case_name == "subc";
  run_ms = subc ? 150.0 : 250.0;
  signals[0] =
      spacecraft(70.0e6, (subc ? 37.0e3 : -52.0e3), (subc ? 2.0e3 : -3.0e3), 60.0, rng.uniform());
  signals[0].sym_aid = 1.0 / CarrierRf;
  signals[0].sym_phase0 = rng.uniform();
  if (subc) begin
    signals[0].tones       = 0;
    signals[0].subcarrier  = 1'b1;
    signals[0].sc_freq     = 128.0e3;
    signals[0].sc_index    = 1.0;
    signals[0].sc_sym_rate = 8.0e3;
    subc_word              = 32'(longint'($floor(128.0e3 / RateCh * TwoP32 + 0.5)));
    sym_word               = 32'(longint'($floor(8.0e3 / RateCh * TwoP32 + 0.5)));
    mode                   = mode_word(Bw100, 5'b00000, 1'b1);
  end else begin
    signals[0].modulation = ModBpsk;
    signals[0].tones      = 0;
    signals[0].sym_rate   = 64.0e3;
    subc_word             = '0;
    sym_word              = 32'(longint'($floor(64.0e3 / RateCh * TwoP32 + 0.5)));
    mode                  = {21'd0, Bw100, 5'd0, ModBpsk, 1'b1};
  end
  fd = $fopen({dir, "/top_sc.txt"}, "w");
  $fdisplay(fd, "case %s", case_name);
  $fdisplay(fd, "sym_rate %.17g", subc ? 8.0e3 : 64.0e3);
  $fclose(fd);

  fork
    begin
      wait (start_cycle > 0);
      master.write(set_addr(ShadowBase, 0, 16'h0014), sym_word);  // LINE_MIN_RATE
      master.write(set_addr(ShadowBase, 0, 16'h0030), subc_word);  // SC_FREQ
      master.write(set_addr(ShadowBase, 0, 16'h0034), sym_word);  // SYM_RATE
      master.write(set_addr(ShadowBase, 0, SetMode), mode);
      master.write(RegCommit, 32'h1);
      $fdisplay(commit_fd, "0 %0d telemetry mode", cycle);
      tb_info($sformatf("channel 0 committed to telemetry mode %08h", mode));
      repeat (1100) @(negedge clk);
      master.read_check(set_addr(ActiveBase, 0, SetMode), mode);
    end
  join_none
endtask

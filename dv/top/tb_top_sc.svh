// -----------------------------------------------------------------------------
// tb_top_sc.svh : telemetry cases of the top-level run
// -----------------------------------------------------------------------------

// The common sequence commits channel 0 in PM, and the forked block then
// commits the telemetry mode once that sequence has set start_cycle and left
// the bus.

localparam real TelemetrySettleMs = 20.0;  // settling after TRACK, as in the model
localparam int unsigned SymbolsPerRecord = 32;

int unsigned decide_symbols;

function automatic int unsigned soft_records();
  int unsigned count;
  count = 0;
  foreach (sink.parser.done[k]) begin
    if (sink.parser.done[k].header.rtype == RecSymbol && sink.parser.done[k].header.chan == 0)
      count++;
  end
  return count;
endfunction

// The model checks the second half of the soft-symbol records, so the run
// ends once the records received after the settled lock are at least as many
// as those before it and hold decide_symbols symbols. A lock lost on the way
// starts the wait again, and the run limit still ends an undecided run.
task automatic end_when_decided();
  logic        [31:0] state;
  longint             locked_at;
  longint             settled_at;
  int unsigned        records_before;
  int unsigned        records_after;
  locked_at      = -1;
  settled_at     = -1;
  records_before = 0;
  while (cycle + 2 * PollCycles < run_cycles) begin
    master.read(set_addr(StatusBase, 0, StaState), state);
    if (!(state[2:0] == SupTrack && state[13])) begin
      locked_at  = -1;
      settled_at = -1;
    end else if (locked_at < 0) begin
      locked_at = cycle;
    end else if (settled_at < 0 && cycle - locked_at >= longint'(TelemetrySettleMs * 1.0e-3 * Fs))
    begin
      settled_at     = cycle;
      records_before = soft_records();
    end else if (settled_at >= 0) begin
      records_after = soft_records() - records_before;
      if (records_after >= records_before && records_after * SymbolsPerRecord >= decide_symbols) begin
        tb_info($sformatf(
                "%s: decided %.1f ms after the start, lock %.1f ms, %0d soft-symbol records before the settled lock and %0d after it",
                case_name,
                real'(cycle - start_cycle) / Fs * 1.0e3,
                real'(locked_at - start_cycle) / Fs * 1.0e3,
                records_before,
                records_after
                ));
        run_cycles = cycle;
        return;
      end
    end
    repeat (PollCycles) @(negedge clk);
  end
  tb_info($sformatf("%s: undecided at the run limit", case_name));
endtask

// PM with a BPSK sine subcarrier, and BPSK at the line-search crossover
task automatic setup_telemetry(tb_random rng, output real run_ms);
  logic [31:0] mode;
  logic [31:0] sym_word;
  logic [31:0] subc_word;
  int          fd;
  bit          subc;
  subc = case_name == "subc";
  run_ms = subc ? 150.0 : 250.0;
  decide_symbols = tb_int_arg("decide_symbols", subc ? 0 : 4096);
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
      if (decide_symbols > 0) end_when_decided();
    end
  join_none
endtask

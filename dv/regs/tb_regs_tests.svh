// -----------------------------------------------------------------------------
// tb_regs_tests.svh : test cases of the register bench
// -----------------------------------------------------------------------------

// ============================================================================
// Shared steps
// ============================================================================

// status that is fixed while no channel runs and no PPS edge arrives
function automatic void know_idle_status();
  model.know_status(AddrOutOverflow, 32'h0);
  model.know_status(AddrOutSequence, 32'h0);
  model.know_status(AddrOutLevel, 32'h0);
  model.know_status(AddrPpsStatus, 32'h0);
  model.know_status(AddrPpsCounts, 32'h0);
  model.know_status(AddrClipSamples, 32'h0);
  model.know_status(AddrClipBursts, 32'h0);
  for (int c = 0; c < NumChan; c++) begin
    model.know_status(StatusBase + ChanStride * c + StaState, 32'h0, 32'h0000_0007);
  end
endfunction

function automatic void forget_traffic_status();
  model.forget_status(AddrOutOverflow);
  model.forget_status(AddrOutSequence);
  model.forget_status(AddrOutLevel);
  for (int c = 0; c < NumChan; c++) model.forget_status(StatusBase + ChanStride * c + StaState);
  model.irq_known = 8'h00;
endfunction

function automatic logic [15:0] bad_addr();
  logic [15:0] addr;
  if (rng.chance(0.3)) begin
    addr = mapped_addr() | 16'(1 + rng.below(3));
  end else begin
    do begin
      case (rng.below(
          5
      ))
        0:       addr = 16'(rng.below(16'h400));
        1:       addr = ShadowBase + ChanStride * rng.below(4) + 16'h48 + 16'(rng.below(24));
        2:       addr = StatusBase + ChanStride * rng.below(4) + 16'h28 + 16'(rng.below(16'hD8));
        3:       addr = 16'h4000 + 16'(rng.below(16'hC000));
        default: addr = 16'(rng.next64());
      endcase
    end while (model.mapped(
        addr
    ));
  end
  return addr;
endfunction

// every unused word that the map names
task automatic check_named_holes();
  logic [15:0] holes [$];
  logic [31:0] rdata;
  bit          error;
  holes = '{
      16'h0008,
      16'h000C,
      16'h001C,
      16'h0038,
      16'h003C,
      16'h0044,
      16'h0048,
      16'h004C,
      16'h0058,
      16'h005C,
      16'h0060,
      16'h00FC,
      16'h010C,
      16'h012C,
      16'h0130,
      16'h0FFC,
      16'h1400,
      16'h1FFC,
      16'h2400,
      16'h2FFC,
      16'h3400,
      16'h3FFC,
      16'hFFFC
  };
  for (int c = 0; c < NumChan; c++) begin
    for (int off = 'h48; off <= 'h5C; off += 4) begin
      holes.push_back(ShadowBase + ChanStride * c + 16'(off));
      holes.push_back(ActiveBase + ChanStride * c + 16'(off));
    end
    for (int k = 0; k < NumTone; k++) begin
      holes.push_back(ShadowBase + ChanStride * c + 16'h7C + 16'h20 * k);
      holes.push_back(ActiveBase + ChanStride * c + 16'h7C + 16'h20 * k);
    end
    holes.push_back(StatusBase + ChanStride * c + 16'h28);
    holes.push_back(StatusBase + ChanStride * c + 16'hFC);
  end
  foreach (holes[i]) begin
    tb_check(!model.mapped(holes[i]), $sformatf("bench: 0x%04h in the model", holes[i]));
    reg_access(holes[i], 1'b0, '0, 4'h0, 0, rdata, error);
    reg_access(holes[i], 1'b1, pattern(), strobe(), 0, rdata, error);
  end
endtask

// ============================================================================
// Reset values and access types
// ============================================================================

task automatic test_access();
  logic        [31:0] rdata;
  bit                 error;
  logic        [15:0] addr;
  bit                 write;
  logic        [31:0] data;
  int unsigned        ops;

  ops             = tb_int_arg("ops", 3000);
  irq_must_be_low = 1'b1;
  know_idle_status();

  tb_info("reset values");
  sweep_all();
  check_named_holes();

  tb_info("every word of the global, set and status blocks");
  sweep_blocks();

  tb_info($sformatf("%0d random accesses", ops));
  for (int i = 0; i < ops; i++) begin
    case (rng.below(
        20
    ))
      0:       addr = bad_addr();
      1, 2, 3: addr = mapped_addr();
      default: addr = mapped_addr(1'b1);
    endcase
    write = rng.chance(0.6);
    if (rng.below(40) == 0) addr = rng.chance(0.5) ? AddrCommit : AddrIrqStatus;
    data = legal(addr, pattern());
    reg_access(addr, write, data, strobe(), asap() + rng.below(3), rdata, error);
  end

  tb_info("final read-back and a commit of every channel");
  sweep_all();
  reg_write(AddrCommit, 32'hF);
  sweep_all();

  tb_info("every set word written with its own value");
  sweep_sets();

  tb_info("interrupt status set by events, cleared by W1C");
  irq_must_be_low = 1'b0;
  access_irq_status();

  tb_info("upper-word holding register with a running channel");
  access_holding();
endtask

// Reads and writes every word address from 0x0000 to 0x3FFC, mapped or not,
// each against the model, with the set writes kept legal.
task automatic sweep_blocks();
  logic [31:0] rdata;
  bit          error;
  for (int addr = 0; addr < 'h4000; addr += 4) begin
    reg_access(16'(addr), 1'b0, '0, 4'h0, 0, rdata, error);
    reg_access(16'(addr), 1'b1, legal(16'(addr), pattern()), 4'hF, 0, rdata, error);
  end
  sweep_all();
endtask

// Writes a fresh value into every shadow word of every channel, then reads
// both sets back, so that a write reaching a second word is seen.
task automatic sweep_sets();
  logic [31:0] data;
  for (int round = 0; round < 34; round++) begin
    foreach (model.info[addr]) begin
      if (model.info[addr].kind == KindShadow) begin
        case (round)
          0:       data = 32'hFFFF_FFFF;
          1:       data = 32'h0000_0000;
          default: data = round % 2 == 0 ? 32'h1 << (round / 2 - 1) : 32'(rng.next64());
        endcase
        reg_write(addr, legal(addr, data));
      end
    end
    if (round % 8 == 7) reg_write(AddrCommit, 32'hF);
    foreach (model.info[addr]) begin
      if (model.info[addr].kind inside {KindShadow, KindActive}) reg_check(addr);
    end
  end
endtask

// random W1C writes against the bits the model knows
task automatic w1c_round(int unsigned writes);
  logic [31:0] data;
  repeat (writes) begin
    if (rng.chance(0.2)) reg_write(AddrIrqEnable, pattern(), strobe());
    data = rng.chance(0.5) ? pattern() : ~model.irq_status;
    reg_write(AddrIrqStatus, data, strobe());
    reg_check(AddrIrqStatus);
  end
endtask

task automatic access_irq_status();
  logic [31:0] status;

  // one early PPS edge sets the PPS bit
  reg_write(AddrOutCtrl, 32'h7);
  reg_write(AddrIrqEnable, 32'h0);
  reg_write(AddrMeasCtrl, 32'h0000_0A01);
  pps_pulse();
  idle(3000);
  reg_check(AddrIrqStatus);
  pps_pulse();
  wait_irq(8'h20, 2000, status);
  model.irq_status = 32'h20;
  model.know_status(AddrPpsCounts, 32'h0001_0000);
  model.forget_status(AddrOutSequence);
  model.forget_status(AddrOutLevel);
  reg_check(AddrIrqStatus);

  // bits left out of the write, or behind a low strobe, stay set
  reg_write(AddrIrqStatus, 32'hFFFF_FFDF);
  reg_check(AddrIrqStatus);
  reg_write(AddrIrqStatus, 32'hFFFF_FFFF, 4'hE);
  reg_check(AddrIrqStatus);
  reg_write(AddrIrqEnable, 32'h20);
  reg_check(AddrIrqStatus);
  tb_check(irq === 1'b1, "irq: irq_o low with the PPS bit set and enabled");
  reg_write(AddrIrqStatus, 32'h20, 4'h1);
  tb_check(last_irq_access === 1'b1 && last_irq_ready === 1'b0,
           "irq: W1C of the last enabled bit does not lower irq_o in its PREADY cycle");
  reg_check(AddrIrqStatus);

  // a second early edge, then random clears
  pps_pulse();
  wait_irq(8'h20, 2000, status);
  model.irq_status = 32'h20;
  model.know_status(AddrPpsCounts, 32'h0002_0000);
  reg_check(AddrPpsCounts);
  w1c_round(30);
  reg_write(AddrMeasCtrl, 32'h0000_0A00);
endtask

// a global status register outside the sample counter pair
function automatic logic [15:0] other_status();
  logic [15:0] list[$];
  list = '{
      AddrFrontAgc,
      AddrClipSamples,
      AddrClipBursts,
      AddrPpsStatus,
      AddrPpsCounts,
      AddrOutOverflow,
      AddrOutSequence,
      AddrOutLevel
  };
  return list[rng.below(list.size())];
endfunction

task automatic access_holding();
  logic signed [39:0] nominal;
  logic signed [47:0] freq;
  logic        [15:0] state_addr;
  logic        [15:0] freq_lo;
  logic        [15:0] reads      [$];
  logic        [31:0] status;

  // channel 0 in SEARCH holds the nominal frequency, below -1 MHz so that
  // the upper word is neither zero nor all ones
  nominal = -40'sd23_571_234_567;
  freq = 48'(nominal) <<< 8;
  foreach (model.info[addr]) begin
    if (model.info[addr].kind == KindShadow && model.info[addr].chan == 0) begin
      reg_write(addr, model.info[addr].reset);
    end
  end
  reg_write(model.set_addr(1'b0, 0, SetNominalLo), nominal[31:0]);
  reg_write(model.set_addr(1'b0, 0, SetNominalHi), {24'h0, nominal[39:32]});
  reg_write(model.set_addr(1'b0, 0, SetSearchTimeout), 32'h0);
  reg_write(model.set_addr(1'b0, 0, SetMode), 32'h0000_0201);
  reg_write(AddrIrqEnable, 32'h01);
  forget_traffic_status();
  reg_write(AddrCommit, 32'h1);
  idle(3 * TickCycles);

  // IDLE to SEARCH sets the STATE bit, which W1C then clears
  model.irq_known = 8'hFF;
  wait_irq(8'h01, 1000, status);
  model.irq_status |= 32'h01;
  reg_check(AddrIrqStatus);
  w1c_round(20);

  state_addr = StatusBase + StaState;
  freq_lo    = StatusBase + StaFreqLo;
  model.know_status(state_addr, 32'h1, 32'h7);
  model.know_status(freq_lo, freq[31:0]);
  model.upper_known[freq_lo] = 32'(freq[47:32]);
  reg_check(state_addr);

  // fixed orders first, then random ones
  reads = '{
      freq_lo,
      freq_lo + 16'h4,
      freq_lo,
      AddrOutSequence,
      freq_lo + 16'h4,
      freq_lo,
      AddrSampleLo,
      AddrSampleHi,
      freq_lo + 16'h4,
      AddrSampleLo,
      freq_lo,
      AddrSampleHi,
      freq_lo,
      StatusBase + StaTTickLo,
      freq_lo + 16'h4,
      freq_lo,
      AddrClipSamples,
      AddrPpsStatus,
      AddrFrontAgc,
      StatusBase + StaTTickHi
  };
  foreach (reads[i]) reg_check(reads[i]);
  repeat (200) begin
    case (rng.below(
        8
    ))
      0, 1:    reg_check(freq_lo);
      2:       reg_check(AddrSampleLo);
      3:       reg_check(StatusBase + StaTTickLo);
      4:       reg_check(other_status());
      default: reg_check(rng.chance(0.5) ? AddrSampleHi : freq_lo + 16'h4);
    endcase
  end
  reg_check(state_addr);
  model.upper_known.delete();
  disable_channels(4'b0001);
endtask

// ============================================================================
// PSLVERR cases
// ============================================================================

task automatic test_errors();
  logic   [31:0] rdata;
  bit            error;
  logic   [15:0] addr;
  logic   [31:0] data;
  longint        commit_at;
  int            chan;

  irq_must_be_low = 1'b1;
  know_idle_status();

  // move every writable register off its reset value
  foreach (model.info[a]) begin
    if (model.info[a].kind inside {KindRw, KindShadow}) reg_write(a, legal(a, 32'(rng.next64())));
  end

  tb_info("unmapped and unaligned addresses");
  check_named_holes();
  repeat (400) begin
    reg_access(bad_addr(), rng.chance(0.5), pattern(), strobe(), asap() + rng.below(2), rdata,
               error);
  end
  sweep_all();

  tb_info("writes to read-only registers");
  foreach (model.info[a]) begin
    if (model.info[a].kind inside {KindRo, KindStatus, KindActive}) begin
      reg_access(a, 1'b1, pattern(), strobe(), 0, rdata, error);
    end
  end

  tb_info("empty strobes and W1C of clear bits");
  repeat (40) reg_write(mapped_addr(1'b1), pattern(), 4'h0);
  reg_write(AddrIrqStatus, 32'hFFFF_FFFF);
  reg_write(AddrCommit, 32'hF, 4'h0);
  sweep_all();

  tb_info("writes while a commit is pending");
  irq_must_be_low = 1'b0;
  forget_traffic_status();
  enable_channels(4'b0011);
  repeat (tb_int_arg(
      "rounds", 6
  )) begin
    chan = rng.below(2);
    addr = model.set_addr(1'b0, chan, 8'(4 * (1 + rng.below(17))));
    reg_write(addr, legal(addr, pattern()));

    // commit just after a tick, so that the window is nearly a whole period
    commit_at = model.next_tick(chan, asap() + 8) + 1 + rng.below(40);
    reg_write(AddrCommit, 32'(1 << chan), 4'hF, commit_at);
    while (asap() + 8 < model.apply_cycle[chan]) begin
      case (rng.below(
          7
      ))
        0: begin
          addr = model.set_addr(1'b0, chan, 8'(4 * rng.below(40)));
          data = pattern();
          if (model.mapped(addr) && model.info[addr].offset == SetMode) data[0] = 1'b1;
          reg_access(addr, 1'b1, data, strobe(), 0, rdata, error);
        end
        1: reg_access(AddrCommit, 1'b1, 32'(1 << chan) | 32'(rng.below(16)), 4'hF, 0, rdata, error);
        2: reg_access(AddrCommit, 1'b1, 32'hF, 4'hE, 0, rdata, error);
        3: reg_check(model.set_addr(1'b0, chan, 8'(4 * rng.below(18))));
        4: reg_check(StatusBase + ChanStride * chan + StaState);
        5: reg_check(AddrCommit);
        default: begin
          addr = model.set_addr(1'b0, 2 + rng.below(2), 8'(4 * (1 + rng.below(17))));
          reg_write(addr, legal(addr, pattern()));
        end
      endcase
    end
    wait_for_pending_clear();
    for (int off = 0; off < 'h100; off += 4) begin
      if (model.mapped(model.set_addr(1'b1, chan, 8'(off)))) begin
        reg_check(model.set_addr(1'b1, chan, 8'(off)));
      end
    end
  end
  sweep_all();
endtask

// ============================================================================
// Commit timing
// ============================================================================

// Finds the sample-count phase of channel chan's tick from the pins alone.
task automatic locate_tick(int chan, output int phase);
  logic   [31:0] rdata;
  bit            error;
  longint        first;
  longint        low;
  longint        high;
  longint        probe;
  longint        k;
  longint        candidate;
  bit            found;

  first = asap();
  apb_at(first, AddrCommit, 1'b1, 32'(1 << chan), 4'hF, rdata, error);
  tb_check(!error, "locate: commit refused");
  low = first + 1;
  k   = first + 3;
  forever begin
    apb_at(k, AddrCommit, 1'b0, '0, 4'h0, rdata, error);
    if (!rdata[chan]) break;
    low = k;
    k += 3;
    if (k > first + 1100) begin
      tb_error($sformatf("locate: channel %0d pending for over 1100 cycles", chan));
      break;
    end
  end
  high  = k - 1;

  // pin the tick among the remaining candidates, one commit each
  found = 1'b0;
  for (candidate = low; candidate < high && !found; candidate++) begin
    probe = candidate + 1 + 1024 * ((asap() + 80 - candidate) / 1024 + 1);
    apb_at(probe - 50, AddrCommit, 1'b1, 32'(1 << chan), 4'hF, rdata, error);
    apb_at(probe, AddrCommit, 1'b0, '0, 4'h0, rdata, error);
    if (!rdata[chan]) found = 1'b1;
    do apb_at(asap(), AddrCommit, 1'b0, '0, 4'h0, rdata, error); while (rdata[chan]);
    if (found) high = candidate;
  end
  phase = int'((high - model.zero_cycle) % 1024);
  model.pending[chan] = 1'b0;
endtask

task automatic test_commit();
  int            phase      [NumChan];
  logic   [15:0] addr;
  logic   [31:0] data;
  logic   [31:0] rdata;
  bit            error;
  longint        commit_at;
  longint        apply_at;
  longint        probes     [      $];
  logic   [ 3:0] mask;
  logic   [15:0] probe_addr;
  int            chan;

  know_idle_status();

  tb_info("commits of disabled channels");
  repeat (16) begin
    chan = rng.below(NumChan);
    addr = model.set_addr(1'b0, chan, 8'(4 * rng.below(18)));
    reg_write(addr, legal(addr, pattern()));
    reg_write(AddrCommit, 32'(1 << chan), 4'hF, asap() + rng.below(3));
    reg_check(model.set_addr(1'b1, chan, addr[7:0]));
    reg_check(AddrCommit);
  end

  tb_info("enable every channel in one commit");
  forget_traffic_status();
  enable_channels(4'hF);
  for (int c = 0; c < NumChan; c++) reg_check(model.set_addr(1'b1, c, SetMode));

  tb_info("tick phase of each channel");
  for (int c = 0; c < NumChan; c++) begin
    locate_tick(c, phase[c]);
    tb_info($sformatf("channel %0d: tick at sample count %0d mod 1024", c, phase[c]));
    tb_check(phase[c] == (phase[0] + 256 * c) % 1024, $sformatf(
             "commit: channel %0d tick phase %0d, channel 0 at %0d", c, phase[c], phase[0]));
    tb_check(phase[c] == model.tick_phase[c], $sformatf(
             "commit: channel %0d tick phase %0d, loop branch timing gives %0d",
             c,
             phase[c],
             model.tick_phase[c]
             ));
  end
  for (int c = 0; c < NumChan; c++) model.tick_phase[c] = phase[c];

  tb_info("commits of running channels");
  repeat (tb_int_arg(
      "rounds", 60
  )) begin
    mask = rng.chance(0.25) ? 4'(1 + rng.below(15)) : 4'(1 << rng.below(NumChan));
    chan = 0;
    while (!mask[chan]) chan++;

    // one changed register per committed channel
    for (int c = 0; c < NumChan; c++) begin
      if (mask[c]) begin
        addr = model.set_addr(1'b0, c, 8'(4 * (1 + rng.below(17))));
        reg_write(addr, legal(addr, pattern()));
      end
    end
    addr = model.set_addr(1'b1, chan, addr[7:0]);

    // now and then the commit stops the channel
    if (rng.chance(0.15)) begin
      data    = model.value[model.set_addr(1'b0, chan, SetMode)];
      data[0] = 1'b0;
      reg_write(model.set_addr(1'b0, chan, SetMode), data);
    end

    // commit near a tick, on it, or anywhere
    case (rng.below(
        4
    ))
      0: commit_at = model.next_tick(chan, asap() + 3) - 3 + rng.below(7);
      1: commit_at = model.next_tick(chan, asap());
      default: commit_at = asap() + rng.below(1024);
    endcase
    if (commit_at < asap()) commit_at += 1024;
    reg_write(AddrCommit, 32'(mask), 4'hF, commit_at);
    apply_at = model.apply_cycle[chan];

    // probes around the apply cycle, at least three cycles apart
    probes.delete();
    probes.push_back(commit_at + 3 + rng.below(2));
    if (apply_at > commit_at + 12)
      probes.push_back(commit_at + 6 + rng.below(apply_at - commit_at - 12));
    probes.push_back(apply_at - 3 + rng.below(6));
    probes.push_back(probes[$] + 3 + rng.below(3));
    foreach (probes[i]) begin
      if (probes[i] < asap()) continue;
      case (rng.below(
          6
      ))
        0: reg_check(AddrCommit, probes[i]);
        1: reg_check(StatusBase + ChanStride * chan + StaState, probes[i]);
        2: reg_check(addr, probes[i]);
        3: begin
          probe_addr = model.set_addr(1'b0, chan, 8'(4 * rng.below(18)));
          data       = legal(probe_addr, pattern());
          if (probe_addr[7:0] == SetMode) data[0] = 1'b1;
          reg_access(probe_addr, 1'b1, data, 4'hF, probes[i], rdata, error);
        end
        4:
        reg_access(AddrCommit, 1'b1, 32'(mask | 4'(rng.below(16))), 4'hF, probes[i], rdata, error);
        default: reg_check(model.set_addr(1'b0, chan, addr[7:0]), probes[i]);
      endcase
    end
    wait_for_pending_clear();
    reg_check(addr);

    // a channel that a commit disabled is enabled again at once
    for (int c = 0; c < NumChan; c++) begin
      if (!model.chan_enabled(c)) enable_channels(4'(1 << c));
    end
  end
  sweep_all();
endtask

// ============================================================================
// Interrupts
// ============================================================================

task automatic pps_pulse();
  @(negedge clk);
  pps = 1'b1;
  repeat (20) @(negedge clk);
  pps = 1'b0;
  @(posedge clk);
  #1;
endtask

// polls IRQ_STATUS until every bit of want is set
task automatic wait_irq(logic [7:0] want, int unsigned limit, output logic [31:0] status);
  longint start;
  start = cycle;
  do begin
    raw_read(AddrIrqStatus, status);
    if ((status[7:0] & want) != want) idle(20);
  end while ((status[7:0] & want) != want && cycle - start < limit);
  tb_check((status[7:0] & want) == want, $sformatf(
           "irq: bits %h not set within %0d cycles, status %h", want, limit, status));
endtask

function automatic int count_events(int code, int chan = -1);
  int n;
  n = 0;
  foreach (events[i]) begin
    if (events[i].code == code && (chan < 0 || events[i].chan == chan)) n++;
  end
  return n;
endfunction

function automatic bit has_event(int code, int chan, int source, logic [15:0] arg);
  foreach (events[i]) begin
    if (events[i].code == code && events[i].chan == chan && events[i].source == source &&
        events[i].arg == arg)
      return 1'b1;
  end
  return 1'b0;
endfunction

task automatic test_irq();
  logic [31:0] status;
  logic [31:0] data;
  logic [63:0] stamps        [$];
  int          events_before;

  know_idle_status();
  irq_must_be_low = 1'b1;

  tb_info("enable register with no status");
  repeat (24) begin
    reg_write(AddrIrqEnable, pattern(), strobe());
    reg_check(AddrIrqEnable);
  end
  reg_write(AddrIrqEnable, 32'h0);
  irq_must_be_low = 1'b0;

  tb_info("PPS early edge");
  reg_write(AddrMeasCtrl, 32'h0000_0A01);
  pps_pulse();
  idle(3000);

  // first edge only becomes the reference, so no event and no record
  reg_check(AddrIrqStatus);
  reg_check(AddrPpsCounts);
  reg_check(AddrOutSequence);
  tb_check(events.size() == 0, "irq: event record after the first PPS edge");

  pps_pulse();
  wait_irq(8'h20, 2000, status);
  tb_check(status[7:0] == 8'h20, $sformatf("irq: status %h after one early PPS", status));
  model.irq_status = 32'h20;
  model.know_status(AddrPpsCounts, 32'h0001_0000);

  // the early edge is one event record
  model.know_status(AddrOutSequence, 32'h1);
  sweep_all();
  tb_check(irq === 1'b0, "irq: irq_o high with the PPS bit masked");

  tb_info("enable, mask and W1C against irq_o");
  reg_write(AddrIrqEnable, 32'h20);
  tb_check(last_irq_access === 1'b0 && last_irq_ready === 1'b1,
           "irq: irq_o does not follow the enable in the PREADY cycle");
  reg_write(AddrIrqEnable, 32'hDF);
  tb_check(last_irq_access === 1'b1 && last_irq_ready === 1'b0,
           "irq: masking write does not lower irq_o in its PREADY cycle");
  reg_write(AddrIrqEnable, 32'hFF);
  reg_write(AddrIrqStatus, 32'hFF, 4'hE);
  tb_check(last_irq_ready === 1'b1, "irq: W1C with byte 0 strobe low cleared the bit");
  reg_check(AddrIrqStatus);
  reg_write(AddrIrqStatus, 32'h20);
  tb_check(last_irq_access === 1'b1 && last_irq_ready === 1'b0,
           "irq: W1C of the last bit does not lower irq_o in its PREADY cycle");
  reg_check(AddrIrqStatus);

  idle(200);
  tb_check(has_event(EvPpsEarly, 0, EvSrcMeas, 16'd1), "irq: no EvPpsEarly record with count 1");

  tb_info("second early edge with the bit enabled");
  pps_pulse();
  wait_irq(8'h20, 2000, status);
  model.irq_status = 32'h20;
  model.know_status(AddrPpsCounts, 32'h0002_0000);
  model.know_status(AddrOutSequence, 32'h2);
  reg_check(AddrPpsCounts);
  reg_check(AddrOutSequence);
  reg_check(AddrIrqStatus);
  tb_check(irq === 1'b1, "irq: irq_o low with an enabled bit set");
  idle(200);
  tb_check(has_event(EvPpsEarly, 0, EvSrcMeas, 16'd2), "irq: no EvPpsEarly record with count 2");
  reg_write(AddrIrqStatus, 32'h20);

  tb_info("PPS check disabled");
  reg_write(AddrMeasCtrl, 32'h0000_0A00);
  events_before = events.size();
  pps_pulse();
  idle(3000);
  pps_pulse();
  idle(2000);
  reg_check(AddrPpsCounts);
  reg_check(AddrIrqStatus);
  reg_check(AddrOutSequence);
  tb_check(events.size() == events_before, "irq: event record with the PPS check disabled");

  tb_info("event records disabled, interrupt status still set");
  reg_write(AddrOutCtrl, 32'h3);
  reg_write(AddrMeasCtrl, 32'h0000_0A01);
  pps_pulse();
  idle(3000);
  pps_pulse();
  wait_irq(8'h20, 2000, status);
  idle(200);
  tb_check(events.size() == events_before, "irq: event record with EVENT_EN clear");

  // discarded events take no sequence number
  reg_check(AddrOutSequence);
  model.irq_status = 32'h20;
  raw_read(AddrPpsCounts, data);
  tb_check(data inside {32'h0003_0000, 32'h0004_0000}, $sformatf(
           "irq: PPS_COUNTS %h after two more early edges", data));
  reg_write(AddrIrqStatus, 32'hFF);
  reg_write(AddrOutCtrl, 32'h7);
  reg_write(AddrMeasCtrl, 32'h0000_0A00);

  tb_info("state change and acquisition time-out");
  forget_traffic_status();
  reg_write(AddrIrqEnable, 32'h11);
  enable_channels(4'b0001, 20'd1);
  wait_irq(8'h11, 4096, status);
  tb_check(last_irq_access === 1'b1, "irq: irq_o low with STATE and ACQ_TIMEOUT set");
  idle(4200);
  tb_check(has_event(EvState, 0, EvSrcSup, 16'h0001), "irq: no EvState record IDLE to SEARCH");
  foreach (events[i]) begin
    if (events[i].code == EvAcqTimeout && events[i].chan == 0) stamps.push_back(events[i].stamp);
  end
  tb_check(stamps.size() >= 3, $sformatf("irq: %0d EvAcqTimeout records in 4 ms", stamps.size()));
  for (int i = 1; i < stamps.size(); i++) begin
    tb_check(
        stamps[i] - stamps[i-1] >= 1024 - 12 && stamps[i] - stamps[i-1] <= 1024 + 12, $sformatf(
        "irq: time-outs %0d cycles apart with a time-out of one tick", stamps[i] - stamps[i-1]));
  end
  reg_write(AddrIrqStatus, 32'h10);
  wait_irq(8'h10, 1100, status);
  disable_channels(4'b0001);
  idle(2048);
  tb_check(has_event(EvState, 0, EvSrcSup, 16'h0008), "irq: no EvState record SEARCH to IDLE");

  tb_info("output overflow with the sink stalled");
  reg_write(AddrIrqStatus, 32'hFF);
  reg_write(AddrIrqEnable, 32'h40);
  hold_tready = 1'b1;
  enable_channels(4'hF, 20'd1);
  wait_irq(8'h40, 600_000, status);
  tb_check(last_irq_access === 1'b1, "irq: irq_o low with OVERFLOW set and enabled");
  raw_read(AddrOutOverflow, data);
  tb_check(data != 0, "irq: OVERFLOW set with OUT_OVERFLOW zero");
  disable_channels(4'hF);
  hold_tready = 1'b0;
  drain_and_account();
endtask

// ============================================================================
// Output stream
// ============================================================================

// stops every source, lets the FIFO drain and checks the sequence accounting
task automatic drain_and_account();
  logic [31:0] sequence_now;
  logic [31:0] overflow_now;
  logic [31:0] level;
  reg_write(AddrOutCtrl, 32'h0);
  hold_tready = 1'b0;
  idle(20_000);
  raw_read(AddrOutLevel, level);
  raw_read(AddrOutSequence, sequence_now);
  raw_read(AddrOutOverflow, overflow_now);
  tb_check(level == 0, $sformatf("stream: FIFO level %0d after the drain", level));
  tb_check(current.size() == 0, "stream: partial record after the drain");
  tb_check(seq_gaps + (sequence_now - next_seq) == overflow_now, $sformatf(
           "stream: sequence gaps %0d and %0d trailing, OUT_OVERFLOW %0d",
           seq_gaps,
           sequence_now - next_seq,
           overflow_now
           ));
  tb_check(
      records + overflow_now == sequence_now, $sformatf(
      "stream: %0d records plus %0d dropped, OUT_SEQUENCE %0d", records, overflow_now, sequence_now
      ));
  tb_info(
      $sformatf(
      "accounting: %0d records, %0d dropped, next sequence %0d", records, overflow_now, sequence_now
      ));
endtask

task automatic test_stream();
  logic        [31:0] level;
  logic        [31:0] overflow_now;
  longint             start;
  longint             gaps_before;
  int unsigned        target_rows;
  int unsigned        drop_target;

  target_rows       = tb_int_arg("rows", 1952);
  drop_target       = tb_int_arg("drops", 60);
  stall_probability = 0.3;

  tb_info("fastest free-running epochs on four channels");
  set_fastest_epochs();
  reg_write(AddrMeasCtrl, 32'h0000_0A00);
  reg_write(AddrOutCtrl, 32'h7);
  forget_traffic_status();
  enable_channels(4'hF, 20'd1);
  idle(tb_int_arg("warmup", 70_000));
  tb_check(records_by_type[RecMeas] >= 4, $sformatf(
           "stream: %0d measurement records in warm-up", records_by_type[RecMeas]));
  tb_check(seq_gaps == 0, "stream: sequence gap with short stalls only");

  tb_info($sformatf("stall until the FIFO holds %0d rows", target_rows));
  hold_tready = 1'b1;
  start       = cycle;
  do begin
    idle(256);
    raw_read(AddrOutLevel, level);
  end while (level < target_rows && cycle - start < 1_000_000);
  tb_check(level >= target_rows, $sformatf("stream: FIFO level %0d after the stall", level));
  tb_check(level <= 2048, $sformatf("stream: FIFO level %0d above the depth", level));
  raw_read(AddrOutOverflow, overflow_now);
  tb_check(overflow_now == 0, $sformatf(
           "stream: %0d records dropped in a %0d-cycle stall", overflow_now, cycle - start));
  tb_info($sformatf("no-loss stall: %0d cycles, level %0d rows", cycle - start, level));
  hold_tready = 1'b0;
  idle(40_000);
  tb_check(seq_gaps == 0, $sformatf("stream: %0d sequence gaps after the no-loss stall", seq_gaps));

  tb_info("stall past the FIFO capacity");
  gaps_before = seq_gaps;
  hold_tready = 1'b1;
  start       = cycle;
  do begin
    idle(1000);
    raw_read(AddrOutOverflow, overflow_now);
  end while (overflow_now < drop_target && cycle - start < 1_500_000);
  tb_check(overflow_now >= drop_target, $sformatf(
           "stream: %0d dropped after %0d cycles", overflow_now, cycle - start));
  tb_info($sformatf("overflow stall: %0d cycles, %0d dropped", cycle - start, overflow_now));
  hold_tready = 1'b0;
  idle(40_000);
  tb_check(seq_gaps > gaps_before, "stream: no sequence gap after the overflow stall");
  drain_and_account();
  tb_check(records_by_type[RecMeas] > 0 && records_by_type[RecEvent] > 0,
           "stream: both record types seen");
endtask

// ============================================================================
// Reset in mid-traffic
// ============================================================================

// drives a transfer up to point (0 setup, 1 first access, 2 second access)
// and asserts the reset in the middle of that cycle
task automatic write_cut_by_reset(logic [15:0] addr, logic [31:0] data, int point);
  @(negedge clk);
  paddr   = addr;
  pwrite  = 1'b1;
  pwdata  = data;
  pstrb   = 4'hF;
  psel    = 1'b1;
  penable = 1'b0;
  if (point >= 1) begin
    @(negedge clk);
    penable = 1'b1;
  end
  if (point >= 2) @(negedge clk);
  #(1 + rng.below(3));
  rst_ni  = 1'b0;
  psel    = 1'b0;
  penable = 1'b0;
  repeat (1 + rng.below(6)) @(posedge clk);
  @(negedge clk);
  rst_ni        = 1'b1;
  release_cycle = cycle + 1;
  model.reset();
  model.zero_cycle = release_cycle + 3;
  sink_reset();
  @(posedge clk);
  #1;
endtask

task automatic check_after_reset();
  know_idle_status();
  irq_must_be_low = 1'b1;
  sweep_all();
  irq_must_be_low = 1'b0;
endtask

task automatic test_reset();
  logic   [31:0] rdata;
  logic   [31:0] mask;
  bit            error;
  logic   [31:0] value;
  longint        first;

  tb_info("reset cutting a write");
  for (int round = 0; round < 9; round++) begin
    reg_write(AddrAgcLoop, 32'h0012_3456);
    write_cut_by_reset(AddrDdsScale, 32'hA5A5_0001 + round, round % 3);
    reg_check(AddrAgcLoop);
    reg_check(AddrDdsScale);
  end

  tb_info("access phase held through the reset");
  value = 32'(rng.next64());
  @(negedge clk);
  paddr   = AddrDdsScale;
  pwrite  = 1'b1;
  pwdata  = value;
  pstrb   = 4'hF;
  psel    = 1'b1;
  penable = 1'b0;
  @(negedge clk);
  penable = 1'b1;
  #2;
  rst_ni = 1'b0;
  repeat (3) @(posedge clk);
  @(negedge clk);
  rst_ni        = 1'b1;
  release_cycle = cycle + 1;
  model.reset();
  model.zero_cycle = release_cycle + 3;
  sink_reset();
  model.access(release_cycle + 2, AddrDdsScale, 1'b1, value, 4'hF, error, rdata, mask);
  while (pready !== 1'b1 && cycle < release_cycle + 8) @(negedge clk);
  tb_check(cycle == release_cycle + 2, $sformatf(
           "reset: held write completed after edge %0d, expected edge %0d", cycle, release_cycle + 2
           ));
  tb_check(pslverr === 1'b0, "reset: held write refused");
  @(posedge clk);
  #1;
  psel    = 1'b0;
  penable = 1'b0;
  reg_check(AddrDdsScale);

  tb_info("access in the first cycle after reset");
  for (int round = 0; round < 4; round++) begin
    pulse_reset(1 + rng.below(5));
    first = release_cycle + 3;
    if (round % 2 == 0) reg_check(AddrId, first);
    else reg_check(AddrSampleLo, first);
    reg_write(AddrIrqEnable, 32'hFF, 4'hF, first + 3);
    reg_check(AddrIrqEnable);
  end

  tb_info("reset glitch without a clock edge");
  reg_write(AddrAgcLoop, 32'h0012_3456);
  pulse_reset(0);
  check_after_reset();

  tb_info("reset during output traffic");
  for (int round = 0; round < 3; round++) begin
    stall_probability = 0.5;
    forget_traffic_status();
    enable_channels(4'hF, 20'd1);
    hold_tready = 1'b1;
    idle(20_000);
    hold_tready = 1'b0;
    first = cycle;
    while (!(tvalid === 1'b1 && current.size() > 0) && cycle - first < 100_000) idle(1);
    tb_check(tvalid === 1'b1 && current.size() > 0, "reset: no record in progress to cut");
    pulse_reset(rng.below(20), 1 + rng.below(8));
    stall_probability = 0.0;
    check_after_reset();
    idle(3000);
    tb_check(!seq_started, "reset: record after reset with every channel disabled");
    enable_channels(4'b0001);
    idle(3000);
    tb_check(seq_started && next_seq >= 1, "reset: no record from sequence 0 after reset");
    disable_channels(4'b0001);
    idle(2000);
    pulse_reset(2);
  end
  check_after_reset();
endtask

// ============================================================================
// DDS word
// ============================================================================

// Word of a channel whose smoothed frequency equals its integrator with no
// rate: f >> 8 is the NCO word, g = 3 * 2^39 - f >> 8 and the word is
// sat32((g * DDS_SCALE + 2^40) >> 41).
function automatic logic [31:0] dds_expect(logic signed [39:0] nominal, logic [31:0] scale);
  logic signed [95:0] g;
  logic signed [95:0] word;
  g    = (96'sd3 <<< 39) - 96'(nominal);
  word = (g * $signed({64'd0, scale}) + (96'sd1 <<< 40)) >>> 41;
  if (word < 0) return 32'h0;
  if (word > 96'sh0_FFFF_FFFF) return 32'hFFFF_FFFF;
  return word[31:0];
endfunction

// checks every word since cycle from against one expected value
function automatic int dds_check_since(longint from, logic [31:0] expected, string label);
  int n;
  n = 0;
  foreach (dds_cycles[i]) begin
    if (dds_cycles[i] >= from) begin
      n++;
      tb_check(
          dds_words[i] == expected, $sformatf(
          "dds: %s word %h in cycle %0d, expected %h", label, dds_words[i], dds_cycles[i], expected
          ));
    end
  end
  return n;
endfunction

// first update at or after cycle from, -1 if none
function automatic longint dds_first_after(longint from);
  foreach (dds_cycles[i]) if (dds_cycles[i] >= from) return dds_cycles[i];
  return -1;
endfunction

task automatic dds_select(int chan);
  reg_write(AddrMeasCtrl, 32'h0000_0A00 | (32'(chan) << 16));
endtask

task automatic test_dds();
  logic signed [39:0] nominal[NumChan];
  logic        [31:0] scales [      $];
  logic        [31:0] scale;
  longint             start;
  longint             first;
  int                 n;

  nominal = '{
      -40'sd23_571_234_567,
      40'sd17_000_000_001,
      -40'sd400_000_000_000,
      40'sd123_456_789_012
  };
  scales = '{32'hB000_0000, 32'h0000_0000, 32'hFFFF_FFFF, 32'h0000_0001, 32'h8000_0000};
  forget_traffic_status();

  tb_info("word of a channel that never ran, after reset");
  tb_check(dds_word === 32'h0, $sformatf("dds: word %h after reset", dds_word));
  scale = scales[0];
  reg_write(AddrDdsScale, scale);
  dds_select(2);
  start = last_access_cycle;
  idle(3 * TickCycles);
  n = dds_check_since(start, dds_expect(40'sd0, scale), "idle channel 2");
  tb_check(n >= 1, "dds: no word after selecting an idle channel");

  tb_info("four channels in SEARCH, each at its own nominal frequency");
  for (int c = 0; c < NumChan; c++) begin
    reg_write(model.set_addr(1'b0, c, SetNominalLo), nominal[c][31:0]);
    reg_write(model.set_addr(1'b0, c, SetNominalHi), {24'h0, nominal[c][39:32]});
    reg_write(model.set_addr(1'b0, c, SetSearchTimeout), 32'h0);
    reg_write(model.set_addr(1'b0, c, SetMode), 32'h0000_0201);
  end
  reg_write(AddrCommit, 32'hF);
  wait_for_pending_clear();
  idle(4 * TickCycles);

  for (int round = 0; round < 2; round++) begin
    for (int c = 0; c < NumChan; c++) begin
      dds_select(c);
      start = last_access_cycle;
      idle(32);
      first = dds_first_after(start);
      tb_check(first > start && first <= start + 16, $sformatf(
               "dds: first word %0d cycles after selecting channel %0d", first - start, c));
      idle(3 * TickCycles);
      n = dds_check_since(start + 1, dds_expect(nominal[c], scale), $sformatf("channel %0d", c));
      tb_check(n >= 3, $sformatf("dds: %0d words in three ticks on channel %0d", n, c));
    end
  end

  tb_info("every scale, one channel each");
  foreach (scales[i]) begin
    scale = scales[i];
    reg_write(AddrDdsScale, scale);
    dds_select(i % NumChan);
    start = last_access_cycle;
    idle(3 * TickCycles);
    n = dds_check_since(start + 1, dds_expect(nominal[i%NumChan], scale),
                        $sformatf("scale %h", scale));
    tb_check(n >= 3, $sformatf("dds: %0d words in three ticks with scale %h", n, scale));
  end

  tb_info("reset clears the word");
  pulse_reset(3);
  tb_check(dds_word === 32'h0, $sformatf("dds: word %h after reset", dds_word));
  start = cycle;
  idle(3 * TickCycles);
  n = dds_check_since(start, 32'h0, "after reset");
  tb_info($sformatf("%0d DDS words checked", dds_words.size()));
endtask

// ============================================================================
// Epoch step limit
// ============================================================================

task automatic test_epoch();
  longint meas_before;
  longint start;

  forget_traffic_status();
  reg_write(AddrMeasCtrl, 32'h0000_0A00);
  reg_write(AddrOutCtrl, 32'h7);

  tb_info("EPOCH_STEP one below 2^31, no epoch");
  reg_write(AddrEpochStepLo, 32'h7FFF_FFFF);
  reg_write(AddrEpochStepHi, 32'h0000_0000);
  enable_channels(4'b0011);
  meas_before = records_by_type[RecMeas];
  idle(150_000);
  tb_check(records_by_type[RecMeas] == meas_before, $sformatf(
           "epoch: %0d measurement records with EPOCH_STEP below 2^31",
           records_by_type[RecMeas] - meas_before
           ));

  tb_info("low word alone, held until the high word is written");
  reg_write(AddrEpochStepLo, 32'h8000_0000);
  reg_check(AddrEpochStepLo);
  idle(100_000);
  tb_check(records_by_type[RecMeas] == meas_before, "epoch: EPOCH_STEP_LO took effect on its own");

  tb_info("EPOCH_STEP of exactly 2^31, one epoch per 2^15 cycles");
  reg_write(AddrEpochStepHi, 32'h0000_0000);
  epoch_step_cycles = 32768;
  start = cycle;
  idle(200_000);
  tb_check(records_by_type[RecMeas] - meas_before >= 2 * ((cycle - start) / 32768 - 1), $sformatf(
           "epoch: %0d measurement records of two channels in %0d cycles",
           records_by_type[RecMeas] - meas_before,
           cycle - start
           ));

  tb_info("back below 2^31");
  reg_write(AddrEpochStepLo, 32'h7FFF_0000);
  reg_write(AddrEpochStepHi, 32'h0000_0000);
  epoch_step_cycles = 0;
  idle(40_000);
  meas_before = records_by_type[RecMeas];
  idle(150_000);
  tb_check(records_by_type[RecMeas] == meas_before, $sformatf(
           "epoch: %0d measurement records after EPOCH_STEP fell below 2^31",
           records_by_type[RecMeas] - meas_before
           ));
  disable_channels(4'b0011);
  drain_and_account();
endtask

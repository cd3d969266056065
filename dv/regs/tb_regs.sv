// -----------------------------------------------------------------------------
// tb_regs.sv : top-level register, interrupt and stream bench
// -----------------------------------------------------------------------------

module tb_regs;

  import tg_pkg::*;
  import tb_pkg::*;
  import tb_regs_pkg::*;

  localparam int unsigned HalfPeriod = 5;

  // ===========================================================================
  // Clock, reset and pins
  // ===========================================================================

  logic clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  logic            rst_ni;
  logic [AdcW-1:0] adc_data;
  logic            adc_or;
  logic [DacW-1:0] agc_dac;
  logic            pps;
  logic [    31:0] dds_word;
  logic            dds_valid;
  logic [    15:0] paddr;
  logic            psel;
  logic            penable;
  logic            pwrite;
  logic [    31:0] pwdata;
  logic [     3:0] pstrb;
  logic [     2:0] pprot;
  logic [    31:0] prdata;
  logic            pready;
  logic            pslverr;
  logic            irq;
  logic [    31:0] tdata;
  logic            tvalid;
  logic            tready;
  logic            tlast;

  tg_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .adc_data_i   (adc_data),
      .adc_or_i     (adc_or),
      .agc_dac_o    (agc_dac),
      .pps_i        (pps),
      .dds_word_o   (dds_word),
      .dds_valid_o  (dds_valid),
      .apb_paddr_i  (paddr),
      .apb_psel_i   (psel),
      .apb_penable_i(penable),
      .apb_pwrite_i (pwrite),
      .apb_pwdata_i (pwdata),
      .apb_pstrb_i  (pstrb),
      .apb_pprot_i  (pprot),
      .apb_prdata_o (prdata),
      .apb_pready_o (pready),
      .apb_pslverr_o(pslverr),
      .irq_o        (irq),
      .axis_tdata_o (tdata),
      .axis_tvalid_o(tvalid),
      .axis_tready_i(tready),
      .axis_tlast_o (tlast)
  );

  tb_watchdog #(.MaxCycles(4_000_000)) u_watchdog (.clk(clk));

  tb_reg_model model;
  tb_random    rng;
  string       test_case;

  // ===========================================================================
  // Cycle count and reference reset synchronizer
  // ===========================================================================

  // cycle k is the clock period whose inputs the design samples at rising edge k
  longint      cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // run_q is high after every edge at which the logic behind the synchronizer acted
  logic sync_q;
  logic release_q;
  logic run_q;
  logic ref_ready_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q      <= 1'b0;
      release_q   <= 1'b0;
      run_q       <= 1'b0;
      ref_ready_q <= 1'b0;
    end else begin
      sync_q      <= 1'b1;
      release_q   <= sync_q;
      run_q       <= release_q;
      ref_ready_q <= release_q && psel && penable && !ref_ready_q;
    end
  end

  // ===========================================================================
  // Pin monitors
  // ===========================================================================

  bit     irq_must_be_low;
  longint reset_checks;

  task automatic check_reset_outputs(string when);
    reset_checks++;
    tb_check(pready === 1'b0 && pslverr === 1'b0 && prdata === '0, $sformatf(
             "reset %s: APB outputs ready %b err %b data %h", when, pready, pslverr, prdata));
    tb_check(tvalid === 1'b0 && tlast === 1'b0, $sformatf(
             "reset %s: TVALID %b TLAST %b", when, tvalid, tlast));
    tb_check(irq === 1'b0 && dds_valid === 1'b0, $sformatf(
             "reset %s: irq_o %b dds_valid_o %b", when, irq, dds_valid));
  endtask

  // outputs settle half a cycle after the edge that set them
  always @(negedge clk) begin
    if (!run_q) begin
      check_reset_outputs($sformatf("cycle %0d", cycle));
    end else begin
      tb_check(pready === ref_ready_q, $sformatf(
               "apb: PREADY %b in cycle %0d, expected %b", pready, cycle + 1, ref_ready_q));
      tb_check(!$isunknown(tvalid) && !$isunknown(irq), "pins: TVALID or irq_o unknown");
      if (irq_must_be_low) tb_check(irq === 1'b0, $sformatf("irq_o high in cycle %0d", cycle + 1));
    end
  end

  // asynchronous assertion reaches the outputs without a clock edge
  always @(negedge rst_ni) begin
    #1;
    if (!rst_ni) check_reset_outputs("assertion");
  end

  // every DDS word update with the cycle in which dds_valid_o was high
  longint        dds_cycles[$];
  logic   [31:0] dds_words [$];

  always @(posedge clk) begin
    if (run_q && dds_valid === 1'b1) begin
      dds_cycles.push_back(cycle);
      dds_words.push_back(dds_word);
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================

  logic   last_irq_access;  // irq_o in the first access cycle
  logic   last_irq_ready;  // irq_o in the cycle with PREADY high
  longint last_access_cycle;

  // earliest first access cycle for a transfer started now, just after an edge
  function automatic longint asap();
    return cycle + 2;
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic wait_cycle(longint target);
    while (cycle < target) begin
      @(posedge clk);
      #1;
    end
  endtask

  // One transfer whose first access cycle is k. Callers run just after a
  // rising edge, and so does this task on return.
  task automatic apb_at(longint k, logic [15:0] addr, bit write, logic [31:0] wdata,
                        logic [3:0] strb, output logic [31:0] rdata, output bit error);
    int unsigned waited;
    if (k - 2 < cycle) begin
      tb_error($sformatf("bench: transfer for cycle %0d scheduled late at %0d", k, cycle));
      k = asap();
    end
    wait_cycle(k - 2);
    @(negedge clk);
    paddr   = addr;
    pwrite  = write;
    pwdata  = write ? wdata : 32'(rng.next64());
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'(rng.below(8));
    psel    = 1'b1;
    penable = 1'b0;

    @(negedge clk);
    penable         = 1'b1;
    last_irq_access = irq;

    @(negedge clk);
    waited = 0;
    while (pready !== 1'b1 && waited < 16) begin
      @(negedge clk);
      waited++;
    end
    tb_check(waited == 0, $sformatf(
             "apb: 0x%04h completed after %0d extra wait states", addr, waited));
    rdata             = prdata;
    error             = pslverr === 1'b1;
    last_irq_ready    = irq;
    last_access_cycle = k;
    tb_check(!$isunknown(pslverr) && !$isunknown(prdata), $sformatf(
             "apb: unknown response at 0x%04h", addr));

    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // irq_o in the first access cycle against the status read in that cycle
  function automatic void check_irq_pin(logic [31:0] status);
    logic expected;
    expected = |(status[7:0] & model.value[AddrIrqEnable][7:0]);
    tb_check(last_irq_access === expected, $sformatf(
             "irq: irq_o %b with IRQ_STATUS %h and IRQ_ENABLE %h in cycle %0d",
             last_irq_access,
             status,
             model.value[AddrIrqEnable],
             last_access_cycle
             ));
  endfunction

  // read outside the model, for status the model does not know
  task automatic raw_read(logic [15:0] addr, output logic [31:0] data, input longint k = 0);
    bit error;
    if (k == 0) k = asap();
    apb_at(k, addr, 1'b0, '0, 4'h0, data, error);
    tb_check(!error, $sformatf("apb: PSLVERR on read of 0x%04h", addr));
    if (addr == AddrIrqStatus) check_irq_pin(data);
  endtask

  // transfer checked against the register model
  task automatic reg_access(logic [15:0] addr, bit write, logic [31:0] wdata = '0,
                            logic [3:0] strb = 4'hF, longint k = 0, output logic [31:0] rdata,
                            output bit error);
    bit          exp_error;
    logic [31:0] expected;
    logic [31:0] check_mask;
    if (k == 0) k = asap();
    model.access(k, addr, write, wdata, strb, exp_error, expected, check_mask);
    apb_at(k, addr, write, wdata, strb, rdata, error);
    tb_check(error == exp_error, $sformatf(
             "apb: %s %s data %h strb %h in cycle %0d, PSLVERR %b expected %b",
             write ? "write" : "read",
             model.name(
                 addr
             ),
             wdata,
             strb,
             k,
             error,
             exp_error
             ));
    if (error) begin
      tb_check(write || rdata == '0, $sformatf(
               "apb: refused read of 0x%04h returned %h", addr, rdata));
    end else if (!write) begin
      if (addr == AddrIrqStatus) check_irq_pin(rdata);
      tb_check((rdata & check_mask) == (expected & check_mask), $sformatf(
               "apb: read %s in cycle %0d: %h, expected %h mask %h",
               model.name(
                   addr
               ),
               k,
               rdata,
               expected,
               check_mask
               ));
    end
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           longint k = 0);
    logic [31:0] rdata;
    bit          error;
    reg_access(addr, 1'b1, data, strb, k, rdata, error);
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data, input longint k = 0);
    bit error;
    reg_access(addr, 1'b0, '0, 4'h0, k, data, error);
  endtask

  task automatic reg_check(logic [15:0] addr, longint k = 0);
    logic [31:0] data;
    reg_read(addr, data, k);
  endtask

  // reads every mapped register once and compares with the model
  task automatic sweep_all();
    foreach (model.info[addr]) reg_check(addr);
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  longint release_cycle;  // first edge after rst_ni rose

  // Asserts rst_ni a little after the current edge and releases it at a
  // falling edge after low_cycles edges.
  task automatic pulse_reset(int unsigned low_cycles, int unsigned assert_delay = 2);
    #(assert_delay);
    rst_ni = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    repeat (low_cycles) @(posedge clk);
    @(negedge clk);
    rst_ni        = 1'b1;
    release_cycle = cycle + 1;
    model.reset();
    model.zero_cycle = release_cycle + 3;
    sink_reset();
    @(posedge clk);
    #1;
  endtask

  // ===========================================================================
  // AXI4-Stream sink and record checks
  // ===========================================================================

  real           stall_probability;
  bit            hold_tready;
  logic   [31:0] current           [        $];
  bit            held_beat;
  logic   [31:0] held_data;
  logic          held_last;

  bit            seq_gaps_allowed;
  longint        records;
  longint        records_by_type   [        4];
  longint        seq_gaps;
  logic   [31:0] next_seq;
  bit            seq_started;
  longint        beats;
  longint        epoch_step_cycles;
  bit            chan_seen         [  NumChan];
  logic   [63:0] last_epoch        [  NumChan];
  logic   [ 7:0] last_epoch_index  [  NumChan];
  longint        gaps_at_epoch     [  NumChan];
  bit            symbol_seen       [2*NumChan];
  logic   [14:0] symbol_count      [2*NumChan];
  longint        gaps_at_symbol    [2*NumChan];

  // last records of each type, for directed checks
  logic   [31:0] last_event        [        $];

  // every event record in arrival order, with its words
  typedef struct {
    logic [1:0]  chan;
    logic [3:0]  code;
    logic [1:0]  source;
    logic [15:0] arg;
    logic [63:0] stamp;
    logic [31:0] seq;
  } event_rec_t;
  event_rec_t events[$];

  function automatic void sink_reset();
    current.delete();
    held_beat   = 1'b0;
    seq_started = 1'b0;
    next_seq    = '0;
    for (int c = 0; c < NumChan; c++) chan_seen[c] = 1'b0;
    foreach (symbol_seen[p]) symbol_seen[p] = 1'b0;
  endfunction

  always @(negedge clk) begin
    if (hold_tready) tready = 1'b0;
    else tready = !rng.chance(stall_probability);
  end

  function automatic int source_of(logic [3:0] code);
    case (code)
      EvRecentre, EvDetect:                    return EvSrcAcq;
      EvPpsMissing, EvPpsEarly, EvPpsRestored: return EvSrcMeas;
      default:                                 return EvSrcSup;
    endcase
  endfunction

  function automatic void check_record();
    rec_header_t        header;
    logic        [31:0] seq;
    logic        [31:0] gap;
    int                 expected_len;
    header = rec_header_t'(current[0]);
    records++;
    tb_check(current.size() >= 2, $sformatf("stream: record of %0d words", current.size()));
    if (current.size() < 2) return;
    seq = current[1];

    // framing
    tb_check(header.length == current.size(), $sformatf(
             "stream: header %h LENGTH %0d, TLAST after %0d words",
             current[0],
             header.length,
             current.size()
             ));
    tb_check(header.reserved == 2'b00, $sformatf("stream: header %h bits 25:24 set", current[0]));
    case (header.rtype)
      RecMeas:   expected_len = 23;
      RecSymbol: expected_len = 12;
      RecEvent:  expected_len = 5;
      default:   expected_len = -1;
    endcase
    tb_check(expected_len > 0, $sformatf("stream: header %h type unknown", current[0]));
    if (expected_len > 0) begin
      records_by_type[header.rtype]++;
      tb_check(current.size() == expected_len, $sformatf(
               "stream: type %0d record of %0d words", header.rtype, current.size()));
    end

    // sequence
    if (!seq_started) begin
      tb_check(seq == '0 || seq_gaps_allowed, $sformatf(
               "stream: first record after reset has sequence %0d", seq));
      gap = seq;
    end else begin
      gap = seq - next_seq;
    end
    tb_check(gap < 32'h8000_0000, $sformatf("stream: sequence %0d after %0d", seq, next_seq - 1));
    if (gap < 32'h8000_0000) seq_gaps += gap;
    next_seq    = seq + 1;
    seq_started = 1'b1;

    // per type
    if (header.rtype == RecEvent && current.size() == 5) begin
      event_rec_t ev;
      ev.chan   = header.chan;
      ev.code   = header.info[3:0];
      ev.source = header.info[9:8];
      ev.arg    = current[4][15:0];
      ev.stamp  = {current[3], current[2]};
      ev.seq    = seq;
      events.push_back(ev);
      tb_check(header.info[7:4] == 0 && header.info[15:10] == 0 && current[4][31:16] == 0,
               $sformatf("stream: event record reserved bits %h %h", current[0], current[4]));
      tb_check(ev.code <= 4'd10, $sformatf("stream: event code %0d", ev.code));
      tb_check(ev.source == source_of(ev.code), $sformatf(
               "stream: event code %0d from source %0d", ev.code, ev.source));
      tb_check(ev.stamp <= 64'(cycle - model.zero_cycle), $sformatf(
               "stream: event time %0d in the future", ev.stamp));
    end
    if (header.rtype == RecSymbol) check_symbol_count(header);
    if (header.rtype == RecMeas && current.size() == 23) check_meas(header);
  endfunction

  // The record count of a channel and branch rises by one per record, and a
  // record dropped in between also counts, so only a sequence gap excuses a
  // jump. Setting SYMBOL_EN again restarts the count at 0.
  function automatic void check_symbol_count(rec_header_t header);
    int packer;
    packer = 2 * int'(header.chan) + int'(header.info[0]);
    if (symbol_seen[packer] && gaps_at_symbol[packer] == seq_gaps && header.info[15:1] != 0) begin
      tb_check(header.info[15:1] == symbol_count[packer] + 15'd1, $sformatf(
               "stream: channel %0d branch %0d record count %0d after %0d",
               header.chan,
               header.info[0],
               header.info[15:1],
               symbol_count[packer]
               ));
    end
    symbol_seen[packer]    = 1'b1;
    symbol_count[packer]   = header.info[15:1];
    gaps_at_symbol[packer] = seq_gaps;
  endfunction

  function automatic void check_meas(rec_header_t header);
    logic [63:0] epoch;
    logic [63:0] delta;
    int          chan;
    chan  = header.chan;
    epoch = {current[3], current[2]};
    tb_check(header.info[7:5] == 0, $sformatf("stream: measurement flags %h", header.info));
    tb_check(epoch[3:0] == 0, $sformatf("stream: epoch time %0d off the frame grid", epoch));
    if (epoch_step_cycles > 0) begin
      tb_check(header.info[0] == 1'b1, "stream: free-running epoch without FREE_RUN flag");
      if (chan_seen[chan]) begin
        delta = epoch - last_epoch[chan];
        tb_check(delta > 0 && delta % epoch_step_cycles == 0, $sformatf(
                 "stream: channel %0d epochs %0d and %0d not %0d apart",
                 chan,
                 last_epoch[chan],
                 epoch,
                 epoch_step_cycles
                 ));
        if (gaps_at_epoch[chan] == seq_gaps) begin
          tb_check(delta == epoch_step_cycles, $sformatf(
                   "stream: channel %0d epoch skipped without a drop (%0d to %0d)",
                   chan,
                   last_epoch[chan],
                   epoch
                   ));
        end
        if (last_epoch_index[chan] < 8'd255 && delta == epoch_step_cycles) begin
          tb_check(header.info[15:8] == last_epoch_index[chan] + 8'd1, $sformatf(
                   "stream: channel %0d epoch index %0d after %0d",
                   chan,
                   header.info[15:8],
                   last_epoch_index[chan]
                   ));
        end
      end
    end
    chan_seen[chan]        = 1'b1;
    last_epoch[chan]       = epoch;
    last_epoch_index[chan] = header.info[15:8];
    gaps_at_epoch[chan]    = seq_gaps;
  endfunction

  // beats are taken at the rising edge, from the values set up before it
  always @(posedge clk) begin
    if (rst_ni && run_q) begin
      if (held_beat) begin
        tb_check(tvalid === 1'b1 && tdata === held_data && tlast === held_last,
                 "stream: beat changed or withdrawn while stalled");
      end
      if (tvalid === 1'b1 && tready) begin
        beats++;
        current.push_back(tdata);
        if (tlast === 1'b1) begin
          check_record();
          current.delete();
        end else if (current.size() > 40) begin
          tb_error("stream: no TLAST within 40 words");
          current.delete();
        end
        held_beat = 1'b0;
      end else if (tvalid === 1'b1) begin
        held_beat = 1'b1;
        held_data = tdata;
        held_last = tlast;
      end else begin
        held_beat = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic logic [31:0] pattern();
    case (rng.below(
        6
    ))
      0:       return 32'hFFFF_FFFF;
      1:       return 32'h0000_0000;
      2:       return 32'h1 << rng.below(32);
      3:       return ~(32'h1 << rng.below(32));
      default: return 32'(rng.next64());
    endcase
  endfunction

  function automatic logic [3:0] strobe();
    case (rng.below(
        4
    ))
      0:       return 4'hF;
      1:       return 4'h0;
      default: return 4'(rng.below(16));
    endcase
  endfunction

  // Keeps random writes inside the field ranges the map gives, and keeps
  // every channel disabled so that no event is raised.
  function automatic logic [31:0] legal(logic [15:0] addr, logic [31:0] data);
    reg_info_t entry;
    if (!model.mapped(addr)) return data;
    entry = model.info[addr];
    if (addr == AddrAgcCtrl) data[12:8] = 5'(8 + rng.below(13));
    if (entry.kind == KindShadow && entry.offset == SetMode) begin
      data[0]    = 1'b0;
      data[10:8] = 3'(rng.below(6));
    end
    return data;
  endfunction

  function automatic logic [15:0] unmapped_addr();
    logic [15:0] addr;
    case (rng.below(
        5
    ))
      0: addr = 16'h0000 + 16'(rng.below(16'h400));
      1: addr = ShadowBase + ChanStride * rng.below(4) + 16'h48 + 16'(rng.below(24));
      2: addr = StatusBase + ChanStride * rng.below(4) + 16'h28 + 16'(rng.below(16'hD8));
      3: addr = 16'h4000 + 16'(rng.below(16'hC000));
      default: addr = 16'(rng.next64());
    endcase
    return addr;
  endfunction

  function automatic logic [15:0] mapped_addr(bit rw_only = 1'b0);
    logic [15:0] list[$];
    foreach (model.info[addr]) begin
      if (!rw_only || model.info[addr].kind inside {KindRw, KindShadow}) list.push_back(addr);
    end
    return list[rng.below(list.size())];
  endfunction

  task automatic wait_for_pending_clear();
    logic [31:0] data;
    int unsigned tries;
    do begin
      reg_read(AddrCommit, data);
      tries++;
    end while (data[3:0] != 0 && tries < 1000);
    tb_check(data[3:0] == 0, "commit: PENDING never cleared");
  endtask

  // enables the channels in mask with the given search time-out
  task automatic enable_channels(logic [3:0] mask, logic [19:0] timeout = 20'h1640A);
    logic [31:0] mode;
    for (int c = 0; c < NumChan; c++) begin
      if (mask[c]) begin
        reg_write(model.set_addr(1'b0, c, SetSearchTimeout), 32'(timeout));
        mode    = model.value[model.set_addr(1'b0, c, SetMode)];
        mode[0] = 1'b1;
        reg_write(model.set_addr(1'b0, c, SetMode), mode);
      end
    end
    reg_write(AddrCommit, 32'(mask));
    wait_for_pending_clear();
  endtask

  task automatic disable_channels(logic [3:0] mask);
    logic [31:0] mode;
    for (int c = 0; c < NumChan; c++) begin
      if (mask[c]) begin
        mode    = model.value[model.set_addr(1'b0, c, SetMode)];
        mode[0] = 1'b0;
        reg_write(model.set_addr(1'b0, c, SetMode), mode);
      end
    end
    reg_write(AddrCommit, 32'(mask));
    wait_for_pending_clear();
  endtask

  task automatic set_fastest_epochs();
    // 2^15 cycles, the smallest step the schedule accepts
    reg_write(AddrEpochStepLo, 32'h8000_0000);
    reg_write(AddrEpochStepHi, 32'h0000_0000);
    epoch_step_cycles = 32768;
  endtask

  `include "tb_regs_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    // a falling edge, so that the asynchronous reset acts before the first clock
    rst_ni = 1'b1;
    #1;
    rst_ni            = 1'b0;
    adc_data          = '0;
    adc_or            = 1'b0;
    pps               = 1'b0;
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pprot             = '0;
    tready            = 1'b1;
    stall_probability = 0.0;
    hold_tready       = 1'b0;
    irq_must_be_low   = 1'b0;
    seq_gaps_allowed  = 1'b0;
    epoch_step_cycles = 0;

    model             = new();
    rng               = new(tb_seed(1));
    test_case         = tb_case("access");
    tb_info($sformatf("case %s seed %0d", test_case, tb_seed(1)));

    repeat (3) @(posedge clk);
    #1;
    pulse_reset(4);

    case (test_case)
      "access": test_access();
      "errors": test_errors();
      "commit": test_commit();
      "irq":    test_irq();
      "stream": test_stream();
      "reset":  test_reset();
      "dds":    test_dds();
      "epoch":  test_epoch();
      default:  tb_error($sformatf("unknown case %s", test_case));
    endcase

    tb_info($sformatf(
            "records %0d (meas %0d, symbol %0d, event %0d), sequence gaps %0d",
            records,
            records_by_type[RecMeas],
            records_by_type[RecSymbol],
            records_by_type[RecEvent],
            seq_gaps
            ));
    tb_finish();
  end

endmodule

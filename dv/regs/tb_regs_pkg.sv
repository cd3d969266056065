// -----------------------------------------------------------------------------
// tb_regs_pkg.sv : register model of the APB map
// -----------------------------------------------------------------------------

package tb_regs_pkg;

  // ===========================================================================
  // Map constants
  // ===========================================================================

  localparam int unsigned NumChan = 4;
  localparam int unsigned NumTone = 5;
  localparam int unsigned TickCycles = 1024;

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrAgcCtrl = 16'h0010;
  localparam logic [15:0] AddrAgcLoop = 16'h0014;
  localparam logic [15:0] AddrAgcLimit = 16'h0018;
  localparam logic [15:0] AddrMeasCtrl = 16'h0020;
  localparam logic [15:0] AddrEpochStepLo = 16'h0024;
  localparam logic [15:0] AddrEpochStepHi = 16'h0028;
  localparam logic [15:0] AddrPpsTol = 16'h002C;
  localparam logic [15:0] AddrDdsScale = 16'h0030;
  localparam logic [15:0] AddrOutCtrl = 16'h0034;
  localparam logic [15:0] AddrCommit = 16'h0040;
  localparam logic [15:0] AddrIrqStatus = 16'h0050;
  localparam logic [15:0] AddrIrqEnable = 16'h0054;

  localparam logic [15:0] AddrFrontAgc = 16'h0100;
  localparam logic [15:0] AddrClipSamples = 16'h0104;
  localparam logic [15:0] AddrClipBursts = 16'h0108;
  localparam logic [15:0] AddrPpsStatus = 16'h0110;
  localparam logic [15:0] AddrPpsCounts = 16'h0114;
  localparam logic [15:0] AddrSampleLo = 16'h0118;
  localparam logic [15:0] AddrSampleHi = 16'h011C;
  localparam logic [15:0] AddrOutOverflow = 16'h0120;
  localparam logic [15:0] AddrOutSequence = 16'h0124;
  localparam logic [15:0] AddrOutLevel = 16'h0128;

  localparam logic [15:0] ShadowBase = 16'h1000;
  localparam logic [15:0] ActiveBase = 16'h2000;
  localparam logic [15:0] StatusBase = 16'h3000;
  localparam logic [15:0] ChanStride = 16'h0100;

  // set offsets
  localparam logic [7:0] SetMode = 8'h00;
  localparam logic [7:0] SetNominalLo = 8'h04;
  localparam logic [7:0] SetNominalHi = 8'h08;
  localparam logic [7:0] SetAcqCtrl = 8'h0C;
  localparam logic [7:0] SetSearchTimeout = 8'h18;
  localparam logic [7:0] SetLockCtrl = 8'h20;
  localparam logic [7:0] SetRefTimeLo = 8'h40;

  // channel status offsets
  localparam logic [7:0] StaState = 8'h00;
  localparam logic [7:0] StaFreqLo = 8'h04;
  localparam logic [7:0] StaFreqHi = 8'h08;
  localparam logic [7:0] StaTTickLo = 8'h18;
  localparam logic [7:0] StaTTickHi = 8'h1C;

  localparam logic [31:0] StatePendingBit = 32'h0001_0000;

  typedef enum int {
    KindRw,
    KindRo,
    KindCmd,
    KindW1c,
    KindStatus,
    KindShadow,
    KindActive
  } reg_kind_e;

  typedef struct {
    string       name;
    reg_kind_e   kind;
    logic [31:0] reset;
    logic [31:0] mask;    // defined bits, every other bit reads zero
    int          chan;    // -1 for global registers
    logic [7:0]  offset;  // offset inside a channel block
  } reg_info_t;

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // ===========================================================================
  // Register model
  // ===========================================================================

  // Mirrors every register that software controls and the commit state of
  // each channel. A commit's apply cycle comes from the tick schedule, given
  // as the sample count phase of each channel's tick and the bench cycle in
  // which the sample counter reads zero.
  class tb_reg_model;
    reg_info_t info[logic [15:0]];
    logic [31:0] value[logic [15:0]];

    logic [31:0] irq_status;
    logic [7:0] irq_known;  // status bits whose value the bench knows
    bit pending[NumChan];
    longint apply_cycle[NumChan];
    int unsigned commits_applied[NumChan];

    longint zero_cycle;  // bench cycle in which the sample counter is 0, -1 unknown
    int unsigned tick_phase[NumChan];

    // shared holding register of the _LO and _HI status pairs
    logic [31:0] holding;
    bit holding_known;

    // status values a test knows, by address
    logic [31:0] status_known[logic [15:0]];
    logic [31:0] status_known_mask[logic [15:0]];

    // upper words a test knows, by the address of their _LO register
    logic [31:0] upper_known[logic [15:0]];

    function new();
      build();
      for (int c = 0; c < NumChan; c++) tick_phase[c] = (67 + 256 * c) % TickCycles;
      zero_cycle = -1;
      reset();
    endfunction

    // -------------------------------------------------------------------------
    // Map
    // -------------------------------------------------------------------------

    protected function void add(logic [15:0] addr, string name, reg_kind_e kind,
                                logic [31:0] reset_value, logic [31:0] mask, int chan = -1,
                                logic [7:0] offset = 0);
      reg_info_t entry;
      entry.name   = name;
      entry.kind   = kind;
      entry.reset  = reset_value;
      entry.mask   = mask;
      entry.chan   = chan;
      entry.offset = offset;
      info[addr]   = entry;
    endfunction

    protected function void add_set(logic [7:0] offset, string name, logic [31:0] reset_value,
                                    logic [31:0] mask);
      for (int c = 0; c < NumChan; c++) begin
        add(ShadowBase + ChanStride * c + offset, $sformatf("SHADOW%0d.%s", c, name), KindShadow,
            reset_value, mask, c, offset);
        add(ActiveBase + ChanStride * c + offset, $sformatf("ACTIVE%0d.%s", c, name), KindActive,
            reset_value, mask, c, offset);
      end
    endfunction

    protected function void add_status(logic [7:0] offset, string name, logic [31:0] mask);
      for (int c = 0; c < NumChan; c++) begin
        add(StatusBase + ChanStride * c + offset, $sformatf("STATUS%0d.%s", c, name), KindStatus,
            32'h0, mask, c, offset);
      end
    endfunction

    protected function void build();
      // global
      add(AddrId, "ID", KindRo, 32'h5447_5454, 32'hFFFF_FFFF);
      add(AddrVersion, "VERSION", KindRo, 32'h0100_0405, 32'hFFFF_FFFF);
      add(AddrAgcCtrl, "AGC_CTRL", KindRw, 32'h0800_0C01, 32'h0FFF_1F03);
      add(AddrAgcLoop, "AGC_LOOP", KindRw, 32'h0020_F400, 32'h00FF_FFFF);
      add(AddrAgcLimit, "AGC_LIMIT", KindRw, 32'h0010_0010, 32'hFFFF_0FFF);
      add(AddrMeasCtrl, "MEAS_CTRL", KindRw, 32'h0000_0A00, 32'h0003_7F01);
      add(AddrEpochStepLo, "EPOCH_STEP_LO", KindRw, 32'h6A55_5555, 32'hFFFF_FFFF);
      add(AddrEpochStepHi, "EPOCH_STEP_HI", KindRw, 32'h0000_008E, 32'h0000_FFFF);
      add(AddrPpsTol, "PPS_TOL", KindRw, 32'h0000_03A5, 32'h0000_FFFF);
      add(AddrDdsScale, "DDS_SCALE", KindRw, 32'h0000_0000, 32'hFFFF_FFFF);
      add(AddrOutCtrl, "OUT_CTRL", KindRw, 32'h0000_0007, 32'h0000_0007);
      add(AddrCommit, "COMMIT", KindCmd, 32'h0000_0000, 32'h0000_000F);
      add(AddrIrqStatus, "IRQ_STATUS", KindW1c, 32'h0000_0000, 32'h0000_00FF);
      add(AddrIrqEnable, "IRQ_ENABLE", KindRw, 32'h0000_0000, 32'h0000_00FF);

      // global status
      add(AddrFrontAgc, "FRONT_AGC", KindStatus, 0, 32'hFFFF_0FFF);
      add(AddrClipSamples, "CLIP_SAMPLES", KindStatus, 0, 32'hFFFF_FFFF);
      add(AddrClipBursts, "CLIP_BURSTS", KindStatus, 0, 32'h0000_FFFF);
      add(AddrPpsStatus, "PPS_STATUS", KindStatus, 0, 32'h0000_0001);
      add(AddrPpsCounts, "PPS_COUNTS", KindStatus, 0, 32'hFFFF_FFFF);
      add(AddrSampleLo, "SAMPLE_COUNT_LO", KindStatus, 0, 32'hFFFF_FFFF);
      add(AddrSampleHi, "SAMPLE_COUNT_HI", KindStatus, 0, 32'hFFFF_FFFF);
      add(AddrOutOverflow, "OUT_OVERFLOW", KindStatus, 0, 32'hFFFF_FFFF);
      add(AddrOutSequence, "OUT_SEQUENCE", KindStatus, 0, 32'hFFFF_FFFF);
      add(AddrOutLevel, "OUT_FIFO_LEVEL", KindStatus, 0, 32'h0000_0FFF);

      // channel sets
      add_set(8'h00, "MODE", 32'h0000_0200, 32'h1F1F_7717);
      add_set(8'h04, "NOMINAL_LO", 32'h0000_0000, 32'hFFFF_FFFF);
      add_set(8'h08, "NOMINAL_HI", 32'h0000_0000, 32'h0000_00FF);
      add_set(8'h0C, "ACQ_CTRL", 32'h0000_057D, 32'h0013_0FFF);
      add_set(8'h10, "ACQ_THR", 32'h0400_0300, 32'hFFFF_FFFF);
      add_set(8'h14, "LINE_MIN_RATE", 32'h0000_0000, 32'hFFFF_FFFF);
      add_set(8'h18, "SEARCH_TIMEOUT", 32'h0001_640A, 32'h000F_FFFF);
      add_set(8'h1C, "LOCK_THR", 32'h2000_2000, 32'hFFFF_FFFF);
      add_set(8'h20, "LOCK_CTRL", 32'h0000_0010, 32'h0000_00FF);
      add_set(8'h24, "PULLIN_TIMEOUT", 32'h0000_B205, 32'h000F_FFFF);
      add_set(8'h28, "COAST_TIMEOUT", 32'h0001_640A, 32'h000F_FFFF);
      add_set(8'h2C, "LOOP_DWELL", 32'h239B_239B, 32'hFFFF_FFFF);
      add_set(8'h30, "SC_FREQ", 32'h0000_0000, 32'hFFFF_FFFF);
      add_set(8'h34, "SYM_RATE", 32'h0000_0000, 32'hFFFF_FFFF);
      add_set(8'h38, "SOFT_CTRL", 32'h0000_0040, 32'h0000_00FF);
      add_set(8'h3C, "CONSIST_THR", 32'h0000_1000, 32'h0000_FFFF);
      add_set(8'h40, "REF_TIME_LO", 32'h0000_0000, 32'hFFFF_FFFF);
      add_set(8'h44, "REF_TIME_HI", 32'h0000_0000, 32'hFFFF_FFFF);
      for (int k = 0; k < NumTone; k++) begin
        logic [7:0] base;
        base = 8'h60 + 8'h20 * k;
        add_set(base + 8'h00, $sformatf("TONE%0d_FREQ", k), 0, 32'hFFFF_FFFF);
        add_set(base + 8'h04, $sformatf("TONE%0d_AID", k), 0, 32'hFFFF_FFFF);
        add_set(base + 8'h08, $sformatf("TONE%0d_LEVEL", k), 0, 32'hFFFF_FFFF);
        add_set(base + 8'h0C, $sformatf("TONE%0d_REF_PHASE", k), 0, 32'hFFFF_FFFF);
        add_set(base + 8'h10, $sformatf("TONE%0d_REF_FREQ_LO", k), 0, 32'hFFFF_FFFF);
        add_set(base + 8'h14, $sformatf("TONE%0d_REF_FREQ_HI", k), 0, 32'h0000_FFFF);
        add_set(base + 8'h18, $sformatf("TONE%0d_CHAIN", k), 0, 32'h0101_77FF);
      end

      // channel status
      add_status(8'h00, "STATE", 32'h0001_3777);
      add_status(8'h04, "FREQ_LO", 32'hFFFF_FFFF);
      add_status(8'h08, "FREQ_HI", 32'h0000_FFFF);
      add_status(8'h0C, "RATE", 32'hFFFF_FFFF);
      add_status(8'h10, "LOCK", 32'hFFFF_FFFF);
      add_status(8'h14, "AMPLITUDE", 32'h0000_FFFF);
      add_status(8'h18, "T_TICK_LO", 32'hFFFF_FFFF);
      add_status(8'h1C, "T_TICK_HI", 32'hFFFF_FFFF);
      add_status(8'h20, "COUNTS", 32'hFFFF_FFFF);
      add_status(8'h24, "LOOKS", 32'h0000_FFFF);
    endfunction

    // -------------------------------------------------------------------------
    // State
    // -------------------------------------------------------------------------

    function void reset();
      foreach (info[addr]) value[addr] = info[addr].reset;
      irq_status = '0;
      irq_known  = 8'hFF;
      for (int c = 0; c < NumChan; c++) begin
        pending[c]     = 1'b0;
        apply_cycle[c] = 0;
      end
      status_known.delete();
      status_known_mask.delete();
      upper_known.delete();
      holding       = '0;
      holding_known = 1'b1;
    endfunction

    function bit mapped(logic [15:0] addr);
      return addr[1:0] == 2'b00 && info.exists(addr);
    endfunction

    function string name(logic [15:0] addr);
      return mapped(addr) ? info[addr].name : $sformatf("unmapped 0x%04h", addr);
    endfunction

    function logic [15:0] set_addr(bit active, int chan, logic [7:0] offset);
      return (active ? ActiveBase : ShadowBase) + ChanStride * chan + offset;
    endfunction

    function bit chan_enabled(int chan);
      return value[set_addr(1'b1, chan, SetMode)][0];
    endfunction

    // first bench cycle at or after from in which channel chan's tick is presented
    function longint next_tick(int chan, longint from);
      longint phase;
      phase = (from - zero_cycle - tick_phase[chan]) % TickCycles;
      if (phase < 0) phase += TickCycles;
      return phase == 0 ? from : from + (TickCycles - phase);
    endfunction

    // applies every commit whose apply cycle ended before cycle
    function void advance(longint cycle);
      for (int c = 0; c < NumChan; c++) begin
        if (pending[c] && apply_cycle[c] < cycle) apply(c);
      end
    endfunction

    function void apply(int chan);
      foreach (info[addr]) begin
        if (info[addr].kind == KindShadow && info[addr].chan == chan) begin
          value[set_addr(1'b1, chan, info[addr].offset)] = value[addr];
        end
      end
      pending[chan] = 1'b0;
      commits_applied[chan]++;
    endfunction

    function logic [3:0] pending_mask();
      logic [3:0] mask;
      for (int c = 0; c < NumChan; c++) mask[c] = pending[c];
      return mask;
    endfunction

    function void know_status(logic [15:0] addr, logic [31:0] expected,
                              logic [31:0] mask = 32'hFFFF_FFFF);
      status_known[addr]      = expected;
      status_known_mask[addr] = mask;
    endfunction

    function void forget_status(logic [15:0] addr);
      status_known.delete(addr);
      status_known_mask.delete(addr);
    endfunction

    // -------------------------------------------------------------------------
    // Access prediction
    // -------------------------------------------------------------------------

    // Predicts one transfer whose first access cycle is cycle, and updates the
    // mirror for a write. check_mask marks the read bits that the model knows.
    function void access (longint cycle, logic [15:0] addr, bit write, logic [31:0] wdata,
                          logic [3:0] strb, output bit error, output logic [31:0] expected,
                          output logic [31:0] check_mask);
      reg_info_t entry;
      logic [31:0] bytes;
      logic [3:0] commit_bits;

      advance(cycle);
      error      = 1'b0;
      expected   = '0;
      check_mask = 32'hFFFF_FFFF;
      bytes      = strobe_mask(strb);

      if (!mapped(addr)) begin
        error = 1'b1;
        return;
      end
      entry = info[addr];

      // write
      if (write) begin
        case (entry.kind)
          KindRo, KindStatus, KindActive: error = 1'b1;
          KindRw: value[addr] = ((value[addr] & ~bytes) | (wdata & bytes)) & entry.mask;
          KindShadow: begin
            if (pending[entry.chan]) error = 1'b1;
            else value[addr] = ((value[addr] & ~bytes) | (wdata & bytes)) & entry.mask;
          end
          KindCmd: begin
            commit_bits = wdata[3:0] & bytes[3:0];
            for (int c = 0; c < NumChan; c++) begin
              if (commit_bits[c] && pending[c]) error = 1'b1;
            end
            if (!error) begin
              for (int c = 0; c < NumChan; c++) begin
                if (commit_bits[c]) begin
                  pending[c]     = 1'b1;
                  apply_cycle[c] = chan_enabled(c) ? next_tick(c, cycle + 1) : cycle + 1;
                end
              end
            end
          end
          KindW1c: irq_status &= ~(wdata & bytes & entry.mask);
          default: ;
        endcase
        return;
      end

      // read
      case (entry.kind)
        KindCmd: expected = {28'h0, pending_mask()};
        KindW1c: begin
          expected   = irq_status;
          check_mask = ~entry.mask | {24'h0, irq_known};
        end
        KindStatus: begin
          check_mask = ~entry.mask;
          if (status_known.exists(addr)) begin
            expected   = status_known[addr];
            check_mask = check_mask | status_known_mask[addr];
          end
          if (entry.chan >= 0 && entry.offset == StaState) begin
            expected   = (expected & ~StatePendingBit) |
                         (pending[entry.chan] ? StatePendingBit : 32'h0);
            check_mask = check_mask | StatePendingBit;
          end
          if (addr == AddrSampleLo && zero_cycle >= 0) begin
            expected   = 32'(cycle - zero_cycle);
            check_mask = 32'hFFFF_FFFF;
          end

          // upper words
          if (addr == AddrSampleHi || (entry.chan >= 0 && entry.offset inside {StaFreqHi, StaTTickHi}))
          begin
            if (holding_known) begin
              expected   = holding;
              check_mask = 32'hFFFF_FFFF;
            end
          end
          if (addr == AddrSampleLo || (entry.chan >= 0 && entry.offset == StaTTickLo)) begin
            holding       = '0;
            holding_known = 1'b1;
          end
          if (entry.chan >= 0 && entry.offset == StaFreqLo) begin
            holding_known = upper_known.exists(addr);
            if (holding_known) holding = upper_known[addr];
          end
        end
        default: expected = value[addr];
      endcase
    endfunction
  endclass

endpackage

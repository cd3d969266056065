// -----------------------------------------------------------------------------
// tg_csr_pkg.sv : register offsets, reset values and field maps
// -----------------------------------------------------------------------------

package tg_csr_pkg;

  import tg_pkg::*;

  // ===========================================================================
  // Blocks
  // ===========================================================================

  localparam int unsigned RegW = ApbDataW;
  localparam int unsigned SetWordW = 6;
  localparam int unsigned OffsetW = 12;  // byte offset inside a block
  localparam int unsigned BlockW = 4;
  localparam int unsigned ToneSelW = 3;  // 64 words per channel block

  localparam logic [BlockW-1:0] BlockGlobal = 4'h0;
  localparam logic [BlockW-1:0] BlockShadow = 4'h1;
  localparam logic [BlockW-1:0] BlockActive = 4'h2;
  localparam logic [BlockW-1:0] BlockStatus = 4'h3;

  // ===========================================================================
  // Global register offsets
  // ===========================================================================

  localparam logic [OffsetW-1:0] RegId = 12'h000;
  localparam logic [OffsetW-1:0] RegVersion = 12'h004;
  localparam logic [OffsetW-1:0] RegAgcCtrl = 12'h010;
  localparam logic [OffsetW-1:0] RegAgcLoop = 12'h014;
  localparam logic [OffsetW-1:0] RegAgcLimit = 12'h018;
  localparam logic [OffsetW-1:0] RegMeasCtrl = 12'h020;
  localparam logic [OffsetW-1:0] RegEpochLo = 12'h024;
  localparam logic [OffsetW-1:0] RegEpochHi = 12'h028;
  localparam logic [OffsetW-1:0] RegPpsTol = 12'h02C;
  localparam logic [OffsetW-1:0] RegDdsScale = 12'h030;
  localparam logic [OffsetW-1:0] RegOutCtrl = 12'h034;
  localparam logic [OffsetW-1:0] RegCommit = 12'h040;
  localparam logic [OffsetW-1:0] RegIrqStatus = 12'h050;
  localparam logic [OffsetW-1:0] RegIrqEnable = 12'h054;

  localparam logic [OffsetW-1:0] RegFrontAgc = 12'h100;
  localparam logic [OffsetW-1:0] RegClipSmp = 12'h104;
  localparam logic [OffsetW-1:0] RegClipBurst = 12'h108;
  localparam logic [OffsetW-1:0] RegPpsStatus = 12'h110;
  localparam logic [OffsetW-1:0] RegPpsCounts = 12'h114;
  localparam logic [OffsetW-1:0] RegSampleLo = 12'h118;
  localparam logic [OffsetW-1:0] RegSampleHi = 12'h11C;
  localparam logic [OffsetW-1:0] RegOutOvf = 12'h120;
  localparam logic [OffsetW-1:0] RegOutSeq = 12'h124;
  localparam logic [OffsetW-1:0] RegOutLevel = 12'h128;

  localparam logic [RegW-1:0] IdValue = 32'h5447_5454;
  localparam logic [RegW-1:0] VersionValue = {8'd1, 8'd0, 8'(NumChan), 8'(NumTone)};

  // ===========================================================================
  // Channel set word offsets
  // ===========================================================================

  localparam logic [SetWordW-1:0] SetMode = 6'h00;
  localparam logic [SetWordW-1:0] SetNominalLo = 6'h01;
  localparam logic [SetWordW-1:0] SetNominalHi = 6'h02;
  localparam logic [SetWordW-1:0] SetAcqCtrl = 6'h03;
  localparam logic [SetWordW-1:0] SetAcqThr = 6'h04;
  localparam logic [SetWordW-1:0] SetLineRate = 6'h05;
  localparam logic [SetWordW-1:0] SetSearchTo = 6'h06;
  localparam logic [SetWordW-1:0] SetLockThr = 6'h07;
  localparam logic [SetWordW-1:0] SetLockCtrl = 6'h08;
  localparam logic [SetWordW-1:0] SetPullinTo = 6'h09;
  localparam logic [SetWordW-1:0] SetCoastTo = 6'h0A;
  localparam logic [SetWordW-1:0] SetDwell = 6'h0B;
  localparam logic [SetWordW-1:0] SetScFreq = 6'h0C;
  localparam logic [SetWordW-1:0] SetSymRate = 6'h0D;
  localparam logic [SetWordW-1:0] SetSoftCtrl = 6'h0E;
  localparam logic [SetWordW-1:0] SetConsist = 6'h0F;
  localparam logic [SetWordW-1:0] SetRefTimeLo = 6'h10;
  localparam logic [SetWordW-1:0] SetRefTimeHi = 6'h11;

  // tone k occupies words 0x18 + 8k to 0x1E + 8k
  localparam logic [ToneSelW-1:0] ToneBase = 3'd3;
  localparam logic [ToneSelW-1:0] ToneFreq = 3'd0;
  localparam logic [ToneSelW-1:0] ToneAid = 3'd1;
  localparam logic [ToneSelW-1:0] ToneLevel = 3'd2;
  localparam logic [ToneSelW-1:0] ToneRefPhase = 3'd3;
  localparam logic [ToneSelW-1:0] ToneRefFreqLo = 3'd4;
  localparam logic [ToneSelW-1:0] ToneRefFreqHi = 3'd5;
  localparam logic [ToneSelW-1:0] ToneChain = 3'd6;

  // channel status word offsets
  localparam logic [SetWordW-1:0] StaState = 6'h00;
  localparam logic [SetWordW-1:0] StaFreqLo = 6'h01;
  localparam logic [SetWordW-1:0] StaFreqHi = 6'h02;
  localparam logic [SetWordW-1:0] StaRate = 6'h03;
  localparam logic [SetWordW-1:0] StaLock = 6'h04;
  localparam logic [SetWordW-1:0] StaAmplitude = 6'h05;
  localparam logic [SetWordW-1:0] StaTickLo = 6'h06;
  localparam logic [SetWordW-1:0] StaTickHi = 6'h07;
  localparam logic [SetWordW-1:0] StaCounts = 6'h08;
  localparam logic [SetWordW-1:0] StaLooks = 6'h09;

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam logic [TickW-1:0] OneSecondTicks = 20'd91146;
  localparam logic [TickW-1:0] HalfSecondTicks = 20'd45573;
  localparam logic [15:0] TenthSecondTicks = 16'd9115;

  localparam front_cfg_t FrontReset = '{
      agc_enable: 1'b1,
      agc_hold: 1'b0,
      agc_manual: 12'h800,
      agc_target: -16'sd3072,
      agc_gain: 8'd32,
      agc_step_limit: 12'd16,
      agc_block_log2: 5'd12,
      agc_or_limit: 16'd16
  };

  localparam meas_cfg_t MeasReset = '{
      pps_enable: 1'b0,
      epoch_count: 7'd10,
      epoch_step: 48'h008E_6A55_5555,
      pps_tolerance: 16'd933,
      dds_chan: '0,
      dds_scale: '0
  };

  localparam out_cfg_t OutReset = '{meas_enable: 1'b1, symbol_enable: 1'b1, event_enable: 1'b1};

  localparam global_cfg_t GlobalReset = '{front: FrontReset, meas: MeasReset, out: OutReset};

  localparam acq_cfg_t AcqReset = '{
      search_bins: 12'd1405,
      k_log2: 2'd0,
      m8: 1'b0,
      ratio_thr: 16'h0300,
      var_thr: 16'h0400,
      line_min_rate: '0,
      search_timeout: OneSecondTicks
  };

  localparam loop_cfg_t LoopReset = '{
      bw: Bw100,
      lock_thr: 16'h2000,
      flock_thr: 16'h2000,
      lock_count: 8'd16,
      pullin_timeout: HalfSecondTicks,
      coast_timeout: OneSecondTicks,
      narrow_dwell: TenthSecondTicks,
      sbt_window: TenthSecondTicks
  };

  localparam demod_cfg_t DemodReset = '{
      subcarrier: 1'b0,
      sc_freq: '0,
      sym_rate: '0,
      q_rate_log2: '0,
      soft_target: 8'd64
  };

  localparam tone_cfg_t ToneReset = '{consist_thr: 16'h1000, default: '0};

  localparam chan_cfg_t ChanReset = '{
      gen: '0,
      enable: 1'b0,
      modulation: ModPm,
      nominal: '0,
      acq: AcqReset,
      loop: LoopReset,
      demod: DemodReset,
      tone: ToneReset
  };

  // ===========================================================================
  // Byte strobes
  // ===========================================================================

  function automatic logic [RegW-1:0] strobe_mask(logic [RegW/8-1:0] strb);
    logic [RegW-1:0] mask;
    for (int b = 0; b < RegW / 8; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // ===========================================================================
  // Channel set field map
  // ===========================================================================

  function automatic logic set_word_mapped(logic [SetWordW-1:0] word);
    logic [ToneSelW-1:0] tone_group;
    tone_group = word[5:3];
    if (tone_group >= ToneBase) begin
      return (tone_group - ToneBase < 3'(NumTone)) && (word[2:0] <= ToneChain);
    end
    return word <= SetRefTimeHi;
  endfunction

  // The generation has no register, so reads leave it out.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RegW-1:0] set_read(chan_cfg_t cfg, logic [SetWordW-1:0] word);
    /* verilator lint_on UNUSEDSIGNAL */
    logic        [RegW-1:0] value;
    logic        [     2:0] tone_group;
    int unsigned            k;

    value      = '0;
    tone_group = word[5:3];
    k          = 32'(tone_group - ToneBase);

    if (tone_group >= ToneBase) begin
      if (k < NumTone) begin
        case (word[2:0])
          ToneFreq:      value = cfg.tone.freq[k];
          ToneAid:       value = cfg.tone.aid[k];
          ToneLevel:     value = {cfg.tone.amp_thr[k], cfg.tone.index[k]};
          ToneRefPhase:  value = cfg.tone.ref_phase[k];
          ToneRefFreqLo: value = cfg.tone.ref_freq[k][31:0];
          ToneRefFreqHi: value[15:0] = cfg.tone.ref_freq[k][47:32];
          ToneChain: begin
            value[7:0]   = cfg.tone.chain[k].ratio;
            value[10:8]  = cfg.tone.chain[k].tone_a;
            value[14:12] = cfg.tone.chain[k].tone_b;
            value[16]    = cfg.tone.chain[k].diff;
            value[24]    = cfg.tone.chain[k].enable;
          end
          default:       value = '0;
        endcase
      end
    end else begin
      case (word)
        SetMode: begin
          value[0]     = cfg.enable;
          value[2:1]   = cfg.modulation;
          value[4]     = cfg.demod.subcarrier;
          value[10:8]  = cfg.loop.bw;
          value[14:12] = cfg.demod.q_rate_log2;
          value[20:16] = cfg.tone.enable;
          value[28:24] = cfg.tone.chain_en;
        end
        SetNominalLo: value = cfg.nominal[31:0];
        SetNominalHi: value[7:0] = cfg.nominal[39:32];
        SetAcqCtrl: begin
          value[11:0]  = cfg.acq.search_bins;
          value[17:16] = cfg.acq.k_log2;
          value[20]    = cfg.acq.m8;
        end
        SetAcqThr:    value = {cfg.acq.var_thr, cfg.acq.ratio_thr};
        SetLineRate:  value = cfg.acq.line_min_rate;
        SetSearchTo:  value[TickW-1:0] = cfg.acq.search_timeout;
        SetLockThr:   value = {cfg.loop.flock_thr, cfg.loop.lock_thr};
        SetLockCtrl:  value[7:0] = cfg.loop.lock_count;
        SetPullinTo:  value[TickW-1:0] = cfg.loop.pullin_timeout;
        SetCoastTo:   value[TickW-1:0] = cfg.loop.coast_timeout;
        SetDwell:     value = {cfg.loop.sbt_window, cfg.loop.narrow_dwell};
        SetScFreq:    value = cfg.demod.sc_freq;
        SetSymRate:   value = cfg.demod.sym_rate;
        SetSoftCtrl:  value[7:0] = cfg.demod.soft_target;
        SetConsist:   value[15:0] = cfg.tone.consist_thr;
        SetRefTimeLo: value = cfg.tone.ref_time[31:0];
        SetRefTimeHi: value = cfg.tone.ref_time[63:32];
        default:      value = '0;
      endcase
    end
    return value;
  endfunction

  function automatic chan_cfg_t set_write(chan_cfg_t cfg, logic [SetWordW-1:0] word,
                                          logic [RegW-1:0] value);
    chan_cfg_t next;
    logic [ToneSelW-1:0] tone_group;
    int unsigned k;

    next       = cfg;
    tone_group = word[5:3];
    k          = 32'(tone_group - ToneBase);

    if (tone_group >= ToneBase) begin
      if (k < NumTone) begin
        case (word[2:0])
          ToneFreq:      next.tone.freq[k] = value;
          ToneAid:       next.tone.aid[k] = value;
          ToneLevel: begin
            next.tone.index[k]   = value[15:0];
            next.tone.amp_thr[k] = value[31:16];
          end
          ToneRefPhase:  next.tone.ref_phase[k] = value;
          ToneRefFreqLo: next.tone.ref_freq[k][31:0] = value;
          ToneRefFreqHi: next.tone.ref_freq[k][47:32] = value[15:0];
          ToneChain: begin
            next.tone.chain[k].ratio  = value[7:0];
            next.tone.chain[k].tone_a = value[10:8];
            next.tone.chain[k].tone_b = value[14:12];
            next.tone.chain[k].diff   = value[16];
            next.tone.chain[k].enable = value[24];
          end
          default:       next = cfg;
        endcase
      end
    end else begin
      case (word)
        SetMode: begin
          next.enable            = value[0];
          next.modulation        = mod_e'(value[2:1]);
          next.demod.subcarrier  = value[4];
          next.loop.bw           = loop_bw_e'(value[10:8]);
          next.demod.q_rate_log2 = value[14:12];
          next.tone.enable       = value[20:16];
          next.tone.chain_en     = value[28:24];
        end
        SetNominalLo: next.nominal[31:0] = value;
        SetNominalHi: next.nominal[39:32] = value[7:0];
        SetAcqCtrl: begin
          next.acq.search_bins = value[11:0];
          next.acq.k_log2      = value[17:16];
          next.acq.m8          = value[20];
        end
        SetAcqThr: begin
          next.acq.ratio_thr = value[15:0];
          next.acq.var_thr   = value[31:16];
        end
        SetLineRate:  next.acq.line_min_rate = value;
        SetSearchTo:  next.acq.search_timeout = value[TickW-1:0];
        SetLockThr: begin
          next.loop.lock_thr  = value[15:0];
          next.loop.flock_thr = value[31:16];
        end
        SetLockCtrl:  next.loop.lock_count = value[7:0];
        SetPullinTo:  next.loop.pullin_timeout = value[TickW-1:0];
        SetCoastTo:   next.loop.coast_timeout = value[TickW-1:0];
        SetDwell: begin
          next.loop.narrow_dwell = value[15:0];
          next.loop.sbt_window   = value[31:16];
        end
        SetScFreq:    next.demod.sc_freq = value;
        SetSymRate:   next.demod.sym_rate = value;
        SetSoftCtrl:  next.demod.soft_target = value[7:0];
        SetConsist:   next.tone.consist_thr = value[15:0];
        SetRefTimeLo: next.tone.ref_time[31:0] = value;
        SetRefTimeHi: next.tone.ref_time[63:32] = value;
        default:      next = cfg;
      endcase
    end
    return next;
  endfunction

  // ===========================================================================
  // Global field map
  // ===========================================================================

  function automatic logic [RegW-1:0] global_read(global_cfg_t cfg, logic [RegW-1:0] epoch_hold,
                                                  logic [OffsetW-1:0] offset);
    logic [RegW-1:0] value;
    value = '0;
    case (offset)
      RegId:       value = IdValue;
      RegVersion:  value = VersionValue;
      RegAgcCtrl: begin
        value[0]     = cfg.front.agc_enable;
        value[1]     = cfg.front.agc_hold;
        value[12:8]  = cfg.front.agc_block_log2;
        value[27:16] = cfg.front.agc_manual;
      end
      RegAgcLoop: begin
        value[15:0]  = cfg.front.agc_target;
        value[23:16] = cfg.front.agc_gain;
      end
      RegAgcLimit: begin
        value[11:0]  = cfg.front.agc_step_limit;
        value[31:16] = cfg.front.agc_or_limit;
      end
      RegMeasCtrl: begin
        value[0]     = cfg.meas.pps_enable;
        value[14:8]  = cfg.meas.epoch_count;
        value[17:16] = cfg.meas.dds_chan;
      end
      RegEpochLo:  value = epoch_hold;
      RegEpochHi:  value[15:0] = cfg.meas.epoch_step[47:32];
      RegPpsTol:   value[15:0] = cfg.meas.pps_tolerance;
      RegDdsScale: value = cfg.meas.dds_scale;
      RegOutCtrl: begin
        value[0] = cfg.out.meas_enable;
        value[1] = cfg.out.symbol_enable;
        value[2] = cfg.out.event_enable;
      end
      default:     value = '0;
    endcase
    return value;
  endfunction

  function automatic logic global_rw(logic [OffsetW-1:0] offset);
    case (offset)
      RegAgcCtrl, RegAgcLoop, RegAgcLimit, RegMeasCtrl, RegEpochLo, RegEpochHi, RegPpsTol,
      RegDdsScale, RegOutCtrl:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic global_known(logic [OffsetW-1:0] offset);
    case (offset)
      RegId, RegVersion, RegCommit, RegIrqStatus, RegIrqEnable: return 1'b1;
      default: return global_rw(offset);
    endcase
  endfunction

  function automatic logic global_writable(logic [OffsetW-1:0] offset);
    return global_known(offset) && offset != RegId && offset != RegVersion;
  endfunction

  function automatic global_cfg_t global_write(global_cfg_t cfg, logic [RegW-1:0] epoch_hold,
                                               logic [OffsetW-1:0] offset, logic [RegW-1:0] value);
    global_cfg_t next;
    next = cfg;
    case (offset)
      RegAgcCtrl: begin
        next.front.agc_enable     = value[0];
        next.front.agc_hold       = value[1];
        next.front.agc_block_log2 = value[12:8];
        next.front.agc_manual     = value[27:16];
      end
      RegAgcLoop: begin
        next.front.agc_target = value[15:0];
        next.front.agc_gain   = value[23:16];
      end
      RegAgcLimit: begin
        next.front.agc_step_limit = value[11:0];
        next.front.agc_or_limit   = value[31:16];
      end
      RegMeasCtrl: begin
        next.meas.pps_enable  = value[0];
        next.meas.epoch_count = value[14:8];
        next.meas.dds_chan    = value[17:16];
      end
      RegEpochHi:  next.meas.epoch_step = {value[15:0], epoch_hold};
      RegPpsTol:   next.meas.pps_tolerance = value[15:0];
      RegDdsScale: next.meas.dds_scale = value;
      RegOutCtrl: begin
        next.out.meas_enable   = value[0];
        next.out.symbol_enable = value[1];
        next.out.event_enable  = value[2];
      end
      default:     next = cfg;
    endcase
    return next;
  endfunction

endpackage

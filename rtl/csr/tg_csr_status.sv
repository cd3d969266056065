// -----------------------------------------------------------------------------
// tg_csr_status.sv : status register read-back and wide-value holding
// -----------------------------------------------------------------------------

module tg_csr_status
  import tg_pkg::*;
  import tg_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                global_sel_i,
    input logic                chan_sel_i,
    input logic [ OffsetW-1:0] offset_i,
    input logic [   ChanW-1:0] chan_i,
    input logic [SetWordW-1:0] word_i,
    input logic                read_i,

    input front_status_t               front_status_i,
    input chan_status_t  [NumChan-1:0] chan_status_i,
    input meas_status_t                meas_status_i,
    input out_status_t                 out_status_i,
    input logic          [NumChan-1:0] pending_i,

    output logic            mapped_o,
    output logic [RegW-1:0] rdata_o
);

  `include "tg_assert.svh"

  chan_status_t            chan;
  logic         [RegW-1:0] global_rdata;
  logic         [RegW-1:0] chan_rdata;
  logic                    global_mapped;
  logic                    chan_mapped;
  logic                    load_hold;
  logic         [RegW-1:0] hold_d;
  logic         [RegW-1:0] hold_q;

  logic         [SeqW-1:0] out_sequence;

  assign chan         = chan_status_i[chan_i];
  assign out_sequence = out_status_i.next_seq;

  // ===========================================================================
  // Global status
  // ===========================================================================

  always_comb begin
    global_rdata  = '0;
    global_mapped = 1'b1;
    case (offset_i)
      RegFrontAgc: begin
        global_rdata[DacW-1:0] = front_status_i.agc_word;
        global_rdata[31:16]    = front_status_i.power_db;
      end
      RegClipSmp:   global_rdata = front_status_i.clip_samples;
      RegClipBurst: global_rdata[15:0] = front_status_i.clip_bursts;
      RegPpsStatus: global_rdata[0] = meas_status_i.pps_valid;
      RegPpsCounts: global_rdata = {meas_status_i.pps_early, meas_status_i.pps_missing};
      RegSampleLo:  global_rdata = meas_status_i.sample_count[31:0];
      RegSampleHi:  global_rdata = hold_q;
      RegOutOvf:    global_rdata = out_status_i.overflow;
      RegOutSeq:    global_rdata = out_sequence;
      RegOutLevel:  global_rdata[11:0] = out_status_i.fifo_words;
      default:      global_mapped = 1'b0;
    endcase
  end

  // ===========================================================================
  // Channel status
  // ===========================================================================

  always_comb begin
    chan_rdata  = '0;
    chan_mapped = 1'b1;
    case (word_i)
      StaState: begin
        chan_rdata[2:0]  = chan.state;
        chan_rdata[6:4]  = chan.loop.mode;
        chan_rdata[10:8] = chan.loop.bw;
        chan_rdata[12]   = chan.loop.freq_lock;
        chan_rdata[13]   = chan.loop.phase_lock;
        chan_rdata[16]   = pending_i[chan_i];
      end
      StaFreqLo:    chan_rdata = chan.loop.freq[31:0];
      StaFreqHi:    chan_rdata = hold_q;
      StaRate:      chan_rdata = chan.loop.rate;
      StaLock:      chan_rdata = {chan.loop.phase_var, chan.loop.lock_metric};
      StaAmplitude: chan_rdata[15:0] = chan.loop.amplitude;
      StaTickLo:    chan_rdata = chan.loop.t_tick[31:0];
      StaTickHi:    chan_rdata = hold_q;
      StaCounts:    chan_rdata = {chan.false_locks, chan.slips};
      StaLooks:     chan_rdata[15:0] = chan.looks;
      default:      chan_mapped = 1'b0;
    endcase
  end

  // ===========================================================================
  // Holding register for upper words
  // ===========================================================================

  always_comb begin
    load_hold = read_i;
    hold_d    = '0;
    if (global_sel_i && offset_i == RegSampleLo) begin
      hold_d = meas_status_i.sample_count[63:32];
    end else if (chan_sel_i && word_i == StaFreqLo) begin
      hold_d[FreqW-33:0] = chan.loop.freq[FreqW-1:32];
    end else if (chan_sel_i && word_i == StaTickLo) begin
      hold_d = chan.loop.t_tick[63:32];
    end else begin
      load_hold = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (load_hold) begin
      hold_q <= hold_d;
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  assign mapped_o = (global_sel_i && global_mapped) || (chan_sel_i && chan_mapped);
  assign rdata_o  = global_sel_i ? global_rdata : chan_rdata;

  `TG_ASSERT_IMPL(a_one_select, global_sel_i, !chan_sel_i)

endmodule

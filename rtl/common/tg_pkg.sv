// -----------------------------------------------------------------------------
// tg_pkg.sv : rates, widths, types and record formats
// -----------------------------------------------------------------------------

package tg_pkg;

  // ===========================================================================
  // Rates and time sharing
  // ===========================================================================

  localparam int unsigned NumChan = 4;
  localparam int unsigned ChanW = 2;

  localparam int unsigned DecBb = 2;  // fs to R_BB
  localparam int unsigned DecCh = 16;  // fs to R_CH
  localparam int unsigned DecAcq = 128;  // fs to R_ACQ
  localparam int unsigned DecLoop = 1024;  // fs to R_LOOP

  localparam int unsigned CyclesPerSlot = DecCh / NumChan;  // 4
  localparam int unsigned CyclesPerTick = DecLoop / NumChan;  // 256

  // fixed latencies from the ADC port, in cycles
  localparam int unsigned FrontLatency = 15;  // to bb_o
  localparam int unsigned ChanLatency = FrontLatency + 28;  // to cs_o, channel 0

  // fs = FsNum / FsDen Hz
  localparam longint unsigned FsNum = 64'd280_000_000;
  localparam longint unsigned FsDen = 64'd3;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned AdcW = 14;
  localparam int unsigned BbW = 16;  // front output, I and Q
  localparam int unsigned CsW = 16;  // channel stream, I and Q
  localparam int unsigned AcqW = 16;  // acquisition branch
  localparam int unsigned LoopW = 18;  // loop branch
  localparam int unsigned DacW = 12;

  localparam int unsigned NcoPhaseW = 40;  // cycles, Q0.40, per R_BB sample
  localparam int unsigned NcoFreqW = 40;  // signed, cycles per R_BB sample, Q0.40
  localparam int unsigned NcoCycleW = 32;  // whole cycles
  localparam int unsigned CarrPhaseW = 48;  // integrated phase, cycles Q32.16

  localparam int unsigned FreqW = 48;  // signed, NCO LSB Q40.8
  localparam int unsigned FreqFracW = 8;  // extra bits below the NCO word
  localparam int unsigned RateW = 32;  // signed, frequency units per loop tick

  localparam int unsigned TimeW = 64;  // ADC sample count
  localparam int unsigned TickW = 20;  // programmed intervals in loop ticks

  localparam int unsigned FftLog2N = 12;
  localparam int unsigned FftN = 1 << FftLog2N;
  localparam int unsigned BinW = FftLog2N;

  localparam int unsigned NumTone = 5;
  localparam int unsigned GenW = 4;
  localparam int unsigned ToneW = 3;  // tone index width
  localparam int unsigned ToneFreqW = 32;  // tone NCO word, cycles per R_CH sample Q0.32
  localparam int unsigned TonePhaseW = 32;  // cycles Q0.32
  localparam int unsigned RefFreqW = 48;  // uplink tone, cycles per ADC sample Q0.48
  localparam int unsigned RangeW = 48;  // resolved major-tone phase, cycles Q16.32

  localparam int unsigned SymRateW = 32;  // symbol NCO word, cycles per R_CH sample Q0.32
  localparam int unsigned SoftW = 8;
  localparam int unsigned SymIqW = 16;
  localparam int unsigned PmW = 16;

  localparam int unsigned SeqW = 32;
  localparam int unsigned WordW = 32;  // record word and AXI4-Stream TDATA
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;

  // ===========================================================================
  // Common module latencies
  // ===========================================================================

  localparam int unsigned RamReadLat = 2;  // macro read plus output register
  localparam int unsigned SinCosLat = 4;
  localparam int unsigned SinCosPhaseW = 18;
  localparam int unsigned SinCosW = 16;
  localparam int unsigned CordicIter = 16;
  localparam int unsigned CordicLat = CordicIter + 2;

  // ===========================================================================
  // CORDIC constants
  // ===========================================================================

  // atan(2^-i) in cycles Q0.32, i = 1 to CordicIter + 1
  localparam logic [CordicIter:0][31:0] CordicAtan = {
    32'd5215,
    32'd10430,
    32'd20861,
    32'd41722,
    32'd83443,
    32'd166886,
    32'd333772,
    32'd667544,
    32'd1335087,
    32'd2670163,
    32'd5340245,
    32'd10679838,
    32'd21354465,
    32'd42667331,
    32'd85004756,
    32'd167458907,
    32'd316933406
  };

  // 2^17 over the gain of iterations 1 to 14, 1.16443534
  localparam logic signed [17:0] CordicMagConst = 18'sd112563;

  // The last step turns z by atan(2^-(CordicIter+1)) toward the sign of y
  // without rotating x and y, and then unfolds the octant. Where the unfold
  // negates the angle the sum takes ~z and adds the 1 into the constant, so
  // the output stage is one adder after a table of constants.
  function automatic logic [31:0] cordic_unfold_offset(input logic [3:0] key);
    logic neg_x;
    logic neg_y;
    logic swapped;
    logic last_up;
    logic [31:0] base;
    logic [31:0] offset;
    {neg_x, neg_y, swapped, last_up} = key;
    base = swapped ? 32'h4000_0000 : '0;
    if (neg_x) begin
      base = 32'h8000_0000 - base;
    end
    if (neg_y) begin
      base = -base;
    end
    if ((neg_x ^ neg_y ^ swapped) == last_up) begin
      offset = base - CordicAtan[CordicIter];
    end else begin
      offset = base + CordicAtan[CordicIter];
    end
    if (neg_x ^ neg_y ^ swapped) begin
      offset = offset + 32'd1;
    end
    return offset;
  endfunction

  function automatic logic [15:0][31:0] cordic_unfold_table();
    for (int k = 0; k < 16; k++) begin
      cordic_unfold_table[k] = cordic_unfold_offset(4'(k));
    end
  endfunction

  // angle offset by octant and last step, {neg_x, neg_y, swapped, last_up}
  localparam logic [15:0][31:0] CordicUnfold = cordic_unfold_table();

  // ===========================================================================
  // Enums
  // ===========================================================================

  typedef enum logic [1:0] {
    ModPm    = 2'd0,
    ModBpsk  = 2'd1,
    ModQpsk  = 2'd2,
    ModUqpsk = 2'd3
  } mod_e;

  typedef enum logic [2:0] {
    SupIdle   = 3'd0,
    SupSearch = 3'd1,
    SupPullIn = 3'd2,
    SupTrack  = 3'd3,
    SupCoast  = 3'd4
  } sup_state_e;

  typedef enum logic [2:0] {
    LoopHold      = 3'd0,
    LoopFllWide   = 3'd1,
    LoopFllNarrow = 3'd2,
    LoopPll       = 3'd3,
    LoopCostas    = 3'd4
  } loop_mode_e;

  // one-sided noise bandwidth
  typedef enum logic [2:0] {
    Bw10   = 3'd0,
    Bw30   = 3'd1,
    Bw100  = 3'd2,
    Bw300  = 3'd3,
    Bw1000 = 3'd4,
    Bw2000 = 3'd5
  } loop_bw_e;

  typedef enum logic [1:0] {
    PowerX1 = 2'd0,
    PowerX2 = 2'd1,
    PowerX4 = 2'd2
  } power_law_e;

  typedef enum logic [3:0] {
    RecMeas   = 4'd1,
    RecSymbol = 4'd2,
    RecEvent  = 4'd3
  } rec_type_e;

  typedef enum logic [3:0] {
    EvState       = 4'd0,  // arg: {old state, new state}
    EvFalseLock   = 4'd1,  // arg: fitted pattern
    EvSlip        = 4'd2,  // arg: direction
    EvAcqTimeout  = 4'd3,
    EvRecentre    = 4'd4,
    EvLockLoss    = 4'd5,
    EvPpsMissing  = 4'd6,
    EvPpsEarly    = 4'd7,
    EvPpsRestored = 4'd8,
    EvCommit      = 4'd9,
    EvDetect      = 4'd10
  } event_e;

  typedef enum logic [1:0] {
    AcqNone     = 2'd0,  // look done, no decision yet
    AcqDetect   = 2'd1,
    AcqRecentre = 2'd2
  } acq_kind_e;

  // event sources into tg_out and tg_csr
  localparam int unsigned EvSrcSup = 0;
  localparam int unsigned EvSrcAcq = 1;
  localparam int unsigned EvSrcMeas = 2;
  localparam int unsigned NumEvSrc = 3;

  // interrupt status bits
  localparam int unsigned IrqState = 0;
  localparam int unsigned IrqLockLoss = 1;
  localparam int unsigned IrqFalseLock = 2;
  localparam int unsigned IrqSlip = 3;
  localparam int unsigned IrqAcqTimeout = 4;
  localparam int unsigned IrqPps = 5;
  localparam int unsigned IrqOverflow = 6;
  localparam int unsigned IrqDetect = 7;
  localparam int unsigned NumIrq = 8;

  // ===========================================================================
  // Streams between units
  // ===========================================================================

  // front output, valid every other cycle
  typedef struct packed {
    logic                  valid;
    logic signed [BbW-1:0] re;
    logic signed [BbW-1:0] im;
  } bb_sample_t;

  // channel stream, one channel-sample per slot
  typedef struct packed {
    logic                  valid;
    logic [ChanW-1:0]      chan;
    logic                  epoch;
    logic signed [CsW-1:0] re;
    logic signed [CsW-1:0] im;
  } cs_sample_t;

  typedef struct packed {
    logic                   valid;
    logic [ChanW-1:0]       chan;
    logic signed [AcqW-1:0] re;
    logic signed [AcqW-1:0] im;
  } acq_sample_t;

  // a loop-branch sample of channel c is that channel's loop tick
  typedef struct packed {
    logic                    valid;
    logic [ChanW-1:0]        chan;
    logic signed [LoopW-1:0] re;
    logic signed [LoopW-1:0] im;
  } loop_sample_t;

  typedef struct packed {
    logic                       valid;
    logic [ChanW-1:0]           chan;
    logic signed [NcoFreqW-1:0] freq;
  } nco_update_t;

  // PM quadrature output of the residual-phase rotation
  typedef struct packed {
    logic                  valid;
    logic [ChanW-1:0]      chan;
    logic                  epoch;
    logic signed [PmW-1:0] value;
  } pm_sample_t;

  // One completed I-rate symbol of a channel, unrotated and complex. The
  // whole-symbol integral is the sum of the two half-symbol integrals, all in
  // one scale.
  typedef struct packed {
    logic                     valid;
    logic [ChanW-1:0]         chan;
    logic                     timing_lock;
    logic signed [SymIqW-1:0] i;
    logic signed [SymIqW-1:0] q;
    logic signed [SymIqW-1:0] h1_i;         // first half
    logic signed [SymIqW-1:0] h1_q;
    logic signed [SymIqW-1:0] h2_i;         // second half
    logic signed [SymIqW-1:0] h2_q;
    logic [31:0]              t_end;        // ADC sample index of the symbol end, low bits
  } sym_iq_t;

  // per-channel telemetry status from tg_demod, a level
  typedef struct packed {
    logic              timing_lock;
    logic              sc_lock;      // PSK subcarrier loop, PM only
    logic [SymIqW-1:0] amp;          // symbol amplitude S, scale of sym_iq_t.i
    logic [2:0]        q_offset;     // UQPSK Q boundary, I symbols mod 2^n
  } demod_status_t;

  typedef struct packed {
    logic                    valid;
    logic [ChanW-1:0]        chan;
    logic                    q_branch;
    logic signed [SoftW-1:0] value;
  } soft_sym_t;

  typedef struct packed {
    logic             valid;
    logic [ChanW-1:0] chan;
    event_e           code;
    logic [15:0]      arg;
  } event_t;

  // one record word, header first, no sequence word
  typedef struct packed {
    logic             valid;
    logic             last;
    logic [ChanW-1:0] chan;
    logic [WordW-1:0] data;
  } rec_word_t;

  // ===========================================================================
  // Acquisition, loop and supervisor interfaces inside tg_core
  // ===========================================================================

  typedef struct packed {
    logic                       pending;
    logic                       reacq;
    logic signed [NcoFreqW-1:0] centre;     // NCO word held during the look
    power_law_e                 power_law;
    logic [GenW-1:0]            gen;        // setting generation of the request
  } acq_req_t;

  typedef struct packed {
    logic                    valid;
    logic [ChanW-1:0]        chan;
    acq_kind_e               kind;
    logic signed [FreqW-1:0] freq;   // estimate at t_ref
    logic signed [RateW-1:0] rate;
    logic [TimeW-1:0]        t_ref;  // end of the last look
    logic [GenW-1:0]         gen;    // setting generation of the look
  } acq_result_t;

  typedef struct packed {
    logic                       valid;
    logic signed [NcoFreqW-1:0] freq;
  } claim_t;

  typedef struct packed {
    loop_mode_e              mode;
    logic                    load;       // load freq and rate
    logic                    restore;    // restore memory from D ticks back
    logic                    step;       // add step_freq, phase continuous
    logic signed [FreqW-1:0] freq;
    logic signed [RateW-1:0] rate;
    logic signed [FreqW-1:0] step_freq;
  } loop_cmd_t;

  typedef struct packed {
    loop_mode_e              mode;
    loop_bw_e                bw;           // bandwidth now applied
    logic                    freq_lock;
    logic                    phase_lock;
    logic signed [FreqW-1:0] freq;         // frequency integrator
    logic signed [RateW-1:0] rate;         // rate integrator
    logic signed [15:0]      lock_metric;  // normalized I^2 - Q^2, Q1.14
    logic [15:0]             phase_var;    // rad^2 Q4.12
    logic signed [15:0]      phase_dev;    // NCO phase against smoothed prediction, cycles Q4.12
    logic [15:0]             amplitude;    // slow in-phase amplitude
    logic [TimeW-1:0]        t_tick;       // sample count of the last tick
  } loop_status_t;

  typedef struct packed {
    logic                               valid;
    logic [ChanW-1:0]                   chan;
    logic [NumTone-1:0]                 present;
    logic [NumTone-1:0][TonePhaseW-1:0] phase;
    logic [NumTone-1:0][15:0]           amplitude;
    logic                               ambiguous;
    logic [RangeW-1:0]                  range;
  } rng_result_t;

  typedef struct packed {
    logic               valid;
    logic [ChanW-1:0]   chan;
    logic signed [15:0] snr;    // dB Q8.8
  } snr_t;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    logic               agc_enable;
    logic               agc_hold;
    logic [DacW-1:0]    agc_manual;      // DAC word while the loop is off
    logic signed [15:0] agc_target;      // dBFS Q8.8
    logic [7:0]         agc_gain;        // Q0.8 on the dB error
    logic [DacW-1:0]    agc_step_limit;  // DAC LSB per update
    logic [4:0]         agc_block_log2;  // 8 to 20
    logic [15:0]        agc_or_limit;    // overrange samples per block
  } front_cfg_t;

  typedef struct packed {
    logic             pps_enable;
    logic [6:0]       epoch_count;    // N epochs per PPS interval
    logic [47:0]      epoch_step;     // cycles per epoch Q32.16
    logic [15:0]      pps_tolerance;  // cycles
    logic [ChanW-1:0] dds_chan;
    logic [31:0]      dds_scale;      // Q0.32
  } meas_cfg_t;

  typedef struct packed {
    logic meas_enable;
    logic symbol_enable;
    logic event_enable;
  } out_cfg_t;

  typedef struct packed {
    front_cfg_t front;
    meas_cfg_t  meas;
    out_cfg_t   out;
  } global_cfg_t;

  typedef struct packed {
    logic             enable;
    logic [ToneW-1:0] tone_a;
    logic [ToneW-1:0] tone_b;
    logic             diff;    // tone_a minus tone_b
    logic [7:0]       ratio;   // to the previous step
  } amb_step_t;

  typedef struct packed {
    logic [11:0]         search_bins;     // window half-width in FFT bins
    logic [1:0]          k_log2;          // K = 1, 2, 4, 8 frames per look
    logic                m8;              // M = 8, else 4
    logic [15:0]         ratio_thr;       // peak to second peak, Q8.8
    logic [15:0]         var_thr;         // bins^2 Q8.8
    logic [SymRateW-1:0] line_min_rate;   // line search at or above this rate
    logic [TickW-1:0]    search_timeout;
  } acq_cfg_t;

  typedef struct packed {
    loop_bw_e         bw;
    logic [15:0]      lock_thr;        // Q1.14
    logic [15:0]      flock_thr;
    logic [7:0]       lock_count;      // updates below threshold
    logic [TickW-1:0] pullin_timeout;
    logic [TickW-1:0] coast_timeout;
    logic [15:0]      narrow_dwell;    // ticks per narrowing step
    logic [15:0]      sbt_window;      // ticks per sideband test
  } loop_cfg_t;

  typedef struct packed {
    logic                subcarrier;
    logic [31:0]         sc_freq;      // cycles per R_CH sample Q0.32
    logic [SymRateW-1:0] sym_rate;
    logic [2:0]          q_rate_log2;  // UQPSK Q rate divider
    logic [7:0]          soft_target;  // nominal soft amplitude
  } demod_cfg_t;

  typedef struct packed {
    logic [NumTone-1:0]                 enable;
    logic [NumTone-1:0][ToneFreqW-1:0]  freq;
    logic [NumTone-1:0][15:0]           index;        // peak index, rad Q3.13
    logic [NumTone-1:0][31:0]           aid;          // aiding ratio Q0.32
    logic [NumTone-1:0][15:0]           amp_thr;
    logic [NumTone-1:0][RefFreqW-1:0]   ref_freq;
    logic [NumTone-1:0][TonePhaseW-1:0] ref_phase;
    logic [TimeW-1:0]                   ref_time;
    logic [NumTone-1:0]                 chain_en;
    amb_step_t [NumTone-1:0]            chain;
    logic [15:0]                        consist_thr;  // cycles Q0.16
  } tone_cfg_t;

  typedef struct packed {
    logic [GenW-1:0]            gen;         // setting generation, not a register
    logic                       enable;
    mod_e                       modulation;
    logic signed [NcoFreqW-1:0] nominal;     // NCO word
    acq_cfg_t                   acq;
    loop_cfg_t                  loop;
    demod_cfg_t                 demod;
    tone_cfg_t                  tone;
  } chan_cfg_t;

  // ===========================================================================
  // Status
  // ===========================================================================

  typedef struct packed {
    logic [DacW-1:0]    agc_word;
    logic signed [15:0] power_db;      // dBFS Q8.8
    logic [31:0]        clip_samples;
    logic [15:0]        clip_bursts;
  } front_status_t;

  typedef struct packed {
    sup_state_e   state;
    loop_status_t loop;
    logic [15:0]  slips;
    logic [15:0]  false_locks;
    logic [15:0]  looks;
  } chan_status_t;

  typedef struct packed {
    logic             pps_valid;
    logic [15:0]      pps_missing;
    logic [15:0]      pps_early;
    logic [TimeW-1:0] sample_count;
  } meas_status_t;

  typedef struct packed {
    logic [31:0]     overflow;
    logic [SeqW-1:0] next_seq;
    logic [11:0]     fifo_words;
  } out_status_t;

  // ===========================================================================
  // Record header, word 0 of every record
  // ===========================================================================

  typedef struct packed {
    rec_type_e        rtype;
    logic [ChanW-1:0] chan;
    logic [1:0]       reserved;
    logic [7:0]       length;    // words, header and sequence included
    logic [15:0]      info;      // per record type
  } rec_header_t;

endpackage

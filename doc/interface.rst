=========================
Tregaron-TTC Interface
=========================

1 Ports
=======

Tregaron-TTC has one clock, the ADC sample clock clk_i at fs = 280/3 MHz (period 10.714 ns). Every
port is synchronous to the rising edge of clk_i except rst_ni and pps_i. Inputs are sampled at the
rising edge and outputs change after it. The following table lists the ports of tg_top.

=================  =====  =====  ================================================================
Port               Dir    Width  Description
=================  =====  =====  ================================================================
clk_i              in     1      ADC sample clock
rst_ni             in     1      Reset, active low, asserted asynchronously (section 2)
adc_data_i         in     14     ADC sample, two's complement, sampled every cycle
adc_or_i           in     1      ADC overrange, sampled with adc_data_i
agc_dac_o          out    12     AGC DAC word, linear in dB (section 3.1 of the specification)
pps_i              in     1      Pulse per second, asynchronous, synchronized inside
dds_word_o         out    32     Coherent-reference DDS tuning word (section 3.8)
dds_valid_o        out    1      High for one cycle when dds_word_o takes a new value
apb_paddr_i        in     16     APB4 address, byte address
apb_psel_i         in     1      APB4 select
apb_penable_i      in     1      APB4 enable
apb_pwrite_i       in     1      APB4 write
apb_pwdata_i       in     32     APB4 write data
apb_pstrb_i        in     4      APB4 write byte strobes
apb_pprot_i        in     3      APB4 protection, accepted and ignored
apb_prdata_o       out    32     APB4 read data
apb_pready_o       out    1      APB4 ready
apb_pslverr_o      out    1      APB4 slave error
irq_o              out    1      Interrupt, active high, level
axis_tdata_o       out    32     AXI4-Stream data
axis_tvalid_o      out    1      AXI4-Stream valid
axis_tready_i      in     1      AXI4-Stream ready
axis_tlast_o       out    1      AXI4-Stream last beat of a record
=================  =====  =====  ================================================================

1.1 Pin Timing
--------------

The ADC, the AGC DAC, the DDS, the APB host and the stream sink launch and capture against the
clock at the clk_i pin. The pin budget below assumes a board skew of at most 0.3 ns between clk_i
and any of these devices and a trace delay of 0.2 to 0.6 ns. The following table gives the device
timing that the budget is built from.

========================  ==================  ====================================================
Device                    Ports               Timing at the device
========================  ==================  ====================================================
ADC                       adc_data_i,         Clock to output 1.5 ns minimum, 5.0 ns maximum
                          adc_or_i
AGC DAC                   agc_dac_o           Setup 2.0 ns, hold 0.5 ns
DDS                       dds_word_o,         Setup 3.0 ns, hold 0 ns
                          dds_valid_o
APB host, stream sink     apb_*, irq_o,       Clock to output 1.0 ns minimum, 4.0 ns maximum,
                          axis_*              setup 2.5 ns, hold 0.5 ns
========================  ==================  ====================================================

An input delay is the time after the clk_i edge at which the pin may change (minimum) and is valid
(maximum). It is the device's clock to output plus the trace delay, with the skew added to the
maximum and taken from the minimum. An output delay is the device's setup plus the longest trace
and the skew (maximum), and the shortest trace less the skew and the device's hold (minimum). The
following table gives the resulting budget, referred to the rising edge at the clk_i pin. The
block must meet it with a setup uncertainty of 0.25 ns.

========================  =========  =========  ==================================================
Ports                     Max (ns)   Min (ns)   Requirement at the pin
========================  =========  =========  ==================================================
adc_data_i, adc_or_i      5.90       1.40       input setup 4.81 ns, hold 1.40 ns
apb_paddr_i to            4.90       0.90       input setup 5.81 ns, hold 0.90 ns
apb_pprot_i,
axis_tready_i
agc_dac_o                 2.90       -0.60      output valid 7.56 ns after the edge, held 0.60 ns
dds_word_o, dds_valid_o   3.90       -0.10      output valid 6.56 ns after the edge, held 0.10 ns
apb_prdata_o,             3.40       -0.60      output valid 7.06 ns after the edge, held 0.60 ns
apb_pready_o,
apb_pslverr_o, irq_o,
axis_tdata_o,
axis_tvalid_o,
axis_tlast_o
pps_i                     3.21       0          asynchronous, bounds only the wire to the first
                                                synchronizer stage
========================  =========  =========  ==================================================

2 Reset
=======

rst_ni is asserted asynchronously and released through a two-stage reset synchronizer, so the
logic leaves reset on the second rising edge of clk_i after rst_ni rises. While rst_ni is low and
during those two cycles the outputs hold the values below.

=================  =============================================================================
Port               Value in reset
=================  =============================================================================
apb_pready_o       0, so no APB transfer completes
apb_pslverr_o      0
apb_prdata_o       0
irq_o              0
axis_tvalid_o      0, so no beat is transferred
axis_tlast_o       0
agc_dac_o          Per section 3.1
dds_valid_o        0
=================  =============================================================================

A reset clears every register of section 4 to its reset value, empties the output FIFO and every
staging buffer, and restarts the sequence number and the overflow counter at zero. A transfer in
progress at the pins when rst_ni falls is abandoned. An APB transfer may start in the first cycle
after reset ends. A master that holds PSEL and PENABLE through the reset is answered in the normal
way once reset ends. Its access is decoded in the cycle after the second rising edge of clk_i
after rst_ni rises, and PREADY is high in the cycle after that (cycle 0 of the sample count,
specification 3.8.2).

3 APB Slave
===========

3.1 Timing
----------

Every transfer takes exactly one wait state. The first cycle of the access phase (PSEL and PENABLE
high, PREADY low) is the cycle in which the slave decodes the live address, write data and strobes.
A write takes effect at the end of that cycle. PREADY, PRDATA and PSLVERR are registered and valid
in the second cycle of the access phase, in which the transfer completes. PREADY is low in every
other cycle. Read data is the register contents during the first access cycle.

The following table shows a read and a write back to back (cycle numbers from the setup phase).

=====  =======  =======  ======  ================================================
Cycle  PSEL     PENABLE  PREADY  Action
=====  =======  =======  ======  ================================================
0      1        0        0       Setup phase
1      1        1        0       Access, decode, write applied at the end
2      1        1        1       Transfer completes, PRDATA and PSLVERR valid
3      1        0        0       Setup phase of the next transfer
4      1        1        0       Access
5      1        1        1       Completes
=====  =======  =======  ======  ================================================

3.2 Strobes, Errors and Protection
----------------------------------

PSTRB selects the bytes written, and bytes with a low strobe keep their value. In W1C and command
registers a byte with a low strobe acts as if written with zeros, so it clears or commits nothing.
A write with PSTRB = 0 completes with OKAY and changes nothing, unless it is an error below. PSTRB
is ignored on reads and PPROT is ignored on every transfer. Bits not listed in a register read zero
and ignore writes.

A transfer completes with PSLVERR high, and changes no state, in exactly these cases:

1. The address is not a register of section 4, including unused offsets inside a block and any
   address with paddr[1:0] not zero. This applies to reads and writes.
2. A write to a read-only register (RO in the tables).
3. A write to a channel's shadow set while that channel's commit is pending (section 5).
4. A write to COMMIT with a written bit set for a channel whose commit is pending (section 5). No
   channel is committed by that write.

An erroneous read returns PRDATA = 0.

4 Register Map
==============

4.1 Blocks
----------

Registers are 32 bits wide at word-aligned byte addresses. The address space is divided into the
blocks below. Channel c (0 to 3) owns three blocks at a stride of 0x100.

=================  =============  ======  ===========================================================
Block              Address        Access  Contents
=================  =============  ======  ===========================================================
Global             0x0000-0x005F  mixed   Identification, global settings, commit, interrupts
Global status      0x0100-0x012F  RO      Front end, PPS, sample counter, output counters
Shadow set c       0x1000+0x100c  RW      Channel configuration written by software (4.5)
Active set c       0x2000+0x100c  RO      Channel configuration in use, same layout as shadow (4.5)
Channel status c   0x3000+0x100c  RO      Supervisor and loop status (4.6)
=================  =============  ======  ===========================================================

4.2 Global Registers
--------------------

The global registers reach the units in the cycle in which the write's PREADY is high. They have no
shadow. The following table lists them.

=======  ==============  ======  ===========  ===========================================================
Offset   Register        Access  Reset        Fields
=======  ==============  ======  ===========  ===========================================================
0x0000   ID              RO      0x54475454   Identification, ASCII "TGTT"
0x0004   VERSION         RO      0x01000405   MAJOR [31:24] = 1, MINOR [23:16] = 0, CHANNELS [15:8] = 4,
                                              TONES [7:0] = 5
0x0010   AGC_CTRL        RW      0x08000C01   ENABLE [0], HOLD [1], BLOCK_LOG2 [12:8], MANUAL [27:16]
0x0014   AGC_LOOP        RW      0x0020F400   TARGET [15:0], GAIN [23:16]
0x0018   AGC_LIMIT       RW      0x00100010   STEP_LIMIT [11:0], OR_LIMIT [31:16]
0x0020   MEAS_CTRL       RW      0x00000A00   PPS_ENABLE [0], EPOCH_COUNT [14:8], DDS_CHAN [17:16]
0x0024   EPOCH_STEP_LO   RW      0x6A555555   EPOCH_STEP [31:0], held until EPOCH_STEP_HI is written
0x0028   EPOCH_STEP_HI   RW      0x0000008E   EPOCH_STEP [47:32] in [15:0]
0x002C   PPS_TOL         RW      0x000003A5   PPS_TOLERANCE [15:0]
0x0030   DDS_SCALE       RW      0x00000000   DDS_SCALE [31:0]
0x0034   OUT_CTRL        RW      0x00000007   MEAS_EN [0], SYMBOL_EN [1], EVENT_EN [2]
0x0040   COMMIT          CMD     0x00000000   Write: COMMIT [3:0], one bit per channel. Read: PENDING [3:0]
0x0050   IRQ_STATUS      W1C     0x00000000   Interrupt status [7:0] (4.4)
0x0054   IRQ_ENABLE      RW      0x00000000   Interrupt enable [7:0], same bit positions
=======  ==============  ======  ===========  ===========================================================

COMMIT is a command register (CMD). A write commits the channels whose bits are 1, and a read
returns the pending flags. The fields have the meanings and units below.

===============  =====  =========================================================================
Field            Bits   Meaning
===============  =====  =========================================================================
ENABLE           1      AGC loop on. When off, the DAC word is MANUAL
HOLD             1      AGC loop holds its DAC word
BLOCK_LOG2       5      Power detector block of 2^BLOCK_LOG2 samples, 8 to 20 (reset 12)
MANUAL           12     DAC word while the loop is off, DAC LSB (reset 0x800)
TARGET           16     Power target, dBFS, signed Q8.8 (reset -12.0 dBFS)
GAIN             8      Loop gain on the dB error, Q0.8 (reset 0.125)
STEP_LIMIT       12     Largest DAC step per update, DAC LSB (reset 16)
OR_LIMIT         16     Overrange samples per block that force the largest step down (reset 16)
PPS_ENABLE       1      Epochs follow PPS. When off, epochs free-run
EPOCH_COUNT      7      Epochs per PPS interval N, 1 to 100 (reset 10)
EPOCH_STEP       48     Cycles per epoch, unsigned Q32.16, program round(2^16 fs/N). Places the
                        epochs after each PPS and while free-running. Below 2^31 no epoch is
                        raised (reset fs/10)
PPS_TOLERANCE    16     PPS period tolerance, cycles (reset 933, 10 us)
DDS_CHAN         2      Channel whose carrier drives the DDS word
DDS_SCALE        32     DDS reference scale, Q0.32 (reset 0, so the DDS word is 0)
MEAS_EN          1      Measurement records are staged for output
SYMBOL_EN        1      Soft-symbol records are packed and staged for output
EVENT_EN         1      Event records are staged for output
===============  =====  =========================================================================

A write to EPOCH_STEP_LO is held in a holding register, and a read of EPOCH_STEP_LO returns the
holding register. A write to EPOCH_STEP_HI moves the held low word and the new high word into the
active 48-bit value together, so the units never see a value made of two different writes.

4.3 Global Status
-----------------

The global status registers are read-only and show the status inputs as sampled in the
first access cycle. The following table lists them.

=======  ================  =====================================================================
Offset   Register          Fields
=======  ================  =====================================================================
0x0100   FRONT_AGC         AGC_WORD [11:0] DAC word, POWER_DB [31:16] dBFS signed Q8.8
0x0104   CLIP_SAMPLES      Overrange samples [31:0], saturating
0x0108   CLIP_BURSTS       Clip bursts [15:0], saturating
0x0110   PPS_STATUS        PPS_VALID [0]
0x0114   PPS_COUNTS        PPS_MISSING [15:0], PPS_EARLY [31:16]
0x0118   SAMPLE_COUNT_LO   ADC sample counter [31:0], loads the upper word into the holding register
0x011C   SAMPLE_COUNT_HI   Holding register (see below)
0x0120   OUT_OVERFLOW      Records dropped since reset [31:0], wraps modulo 2^32
0x0124   OUT_SEQUENCE      Sequence number the next record will get [31:0]
0x0128   OUT_FIFO_LEVEL    FIFO entries in use [11:0], 64-bit entries, 0 to 2048
=======  ================  =====================================================================

Status values wider than 32 bits are read low word first. A read of any _LO status register
(SAMPLE_COUNT_LO here, FREQ_LO and T_TICK_LO in 4.6) loads the upper bits of that same value, as
sampled in the same cycle, into one shared holding register. A read of any _HI status register
returns the holding register, whatever value it was loaded from. The holding register resets to
zero.

4.4 Interrupts
--------------

IRQ_STATUS holds one bit per interrupt source. A bit is set by the input events below and cleared
by writing 1 to it. IRQ_ENABLE gates each bit onto irq_o. The following table gives the bits and
the events that set them.

===  ===============  =========================================================================
Bit  Name             Set by
===  ===============  =========================================================================
0    STATE            Event code 0, state change
1    LOCK_LOSS        Event code 5, loss of lock
2    FALSE_LOCK       Event code 1, false lock
3    SLIP             Event code 2, cycle slip
4    ACQ_TIMEOUT      Event code 3, acquisition time-out
5    PPS              Event codes 6, 7 and 8, PPS missing, early and restored
6    OVERFLOW         One or more records dropped by the output (section 6.5)
7    DETECT           Event code 10, detection
===  ===============  =========================================================================

Event codes 4 (recentre) and 9 (commit) set no bit. Interrupt status is set from every event
whatever the value of OUT_CTRL.EVENT_EN. An event presented in cycle t sets its bit from cycle t+1.
irq_o is registered and equals the OR of (IRQ_STATUS and IRQ_ENABLE) at all times, so it rises in
cycle t+1 for an enabled bit. A W1C write that clears the last enabled bit, or an IRQ_ENABLE write
that masks it, brings irq_o low in the cycle in which that write's PREADY is high. IRQ_STATUS bits
are set whether or not they are enabled.

4.5 Channel Sets
----------------

Each channel has a shadow set at 0x1000 + 0x100c and an active set at 0x2000 + 0x100c with the same
layout. Software writes the shadow set and commits it (section 5). The active set is read-only and
shows the configuration the units use. Both reset to the values in the table. The offsets below are
relative to the start of the set.

=======  ================  ===========  ==================================================================
Offset   Register          Reset        Fields
=======  ================  ===========  ==================================================================
0x00     MODE              0x00000200   ENABLE [0], MODULATION [2:1], SUBCARRIER [4], BW [10:8],
                                        Q_RATE_LOG2 [14:12], TONE_EN [20:16], CHAIN_EN [28:24]
0x04     NOMINAL_LO        0x00000000   NOMINAL [31:0]
0x08     NOMINAL_HI        0x00000000   NOMINAL [39:32] in [7:0]
0x0C     ACQ_CTRL          0x0000057D   SEARCH_BINS [11:0], K_LOG2 [17:16], M8 [20]
0x10     ACQ_THR           0x04000300   RATIO_THR [15:0], VAR_THR [31:16]
0x14     LINE_MIN_RATE     0x00000000   LINE_MIN_RATE [31:0]
0x18     SEARCH_TIMEOUT    0x0001640A   SEARCH_TIMEOUT [19:0]
0x1C     LOCK_THR          0x20002000   LOCK_THR [15:0], FLOCK_THR [31:16]
0x20     LOCK_CTRL         0x00000010   LOCK_COUNT [7:0]
0x24     PULLIN_TIMEOUT    0x0000B205   PULLIN_TIMEOUT [19:0]
0x28     COAST_TIMEOUT     0x0001640A   COAST_TIMEOUT [19:0]
0x2C     LOOP_DWELL        0x239B239B   NARROW_DWELL [15:0], SBT_WINDOW [31:16] (no effect)
0x30     SC_FREQ           0x00000000   SC_FREQ [31:0]
0x34     SYM_RATE          0x00000000   SYM_RATE [31:0]
0x38     SOFT_CTRL         0x00000040   SOFT_TARGET [7:0]
0x3C     CONSIST_THR       0x00001000   CONSIST_THR [15:0]
0x40     REF_TIME_LO       0x00000000   REF_TIME [31:0]
0x44     REF_TIME_HI       0x00000000   REF_TIME [63:32]
0x60+t   TONE_FREQ         0x00000000   FREQ [31:0] of tone k, t = 0x20k, k = 0 to 4
0x64+t   TONE_AID          0x00000000   AID [31:0]
0x68+t   TONE_LEVEL        0x00000000   INDEX [15:0], AMP_THR [31:16]
0x6C+t   TONE_REF_PHASE    0x00000000   REF_PHASE [31:0]
0x70+t   TONE_REF_FREQ_LO  0x00000000   REF_FREQ [31:0]
0x74+t   TONE_REF_FREQ_HI  0x00000000   REF_FREQ [47:32] in [15:0]
0x78+t   TONE_CHAIN        0x00000000   RATIO [7:0], TONE_A [10:8], TONE_B [14:12], DIFF [16], STEP_EN [24]
=======  ================  ===========  ==================================================================

Offsets 0x48 to 0x5C and 0x7C + 0x20k are unused (PSLVERR). The fields have the meanings below. Each
maps to one field of the channel configuration, named in the last column.

===============  =====  =============================================================  ========================
Field            Bits   Meaning and unit                                               Configuration field
===============  =====  =============================================================  ========================
ENABLE           1      Channel runs. 0 holds the channel in soft reset                enable
MODULATION       2      0 PM, 1 BPSK, 2 QPSK, 3 UQPSK                                  modulation
SUBCARRIER       1      PM carries a BPSK subcarrier                                   demod.subcarrier
BW               3      Loop bandwidth 0 to 5: 10, 30, 100, 300, 1000, 2000 Hz         loop.bw
Q_RATE_LOG2      3      UQPSK Q symbol rate is the I rate over 2^Q_RATE_LOG2           demod.q_rate_log2
TONE_EN          5      Tone k enabled, bit k                                          tone.enable
CHAIN_EN         5      Ambiguity chain step k enabled, bit k                          tone.chain_en
NOMINAL          40     Nominal carrier, NCO word, signed, cycles per R_BB sample      nominal
SEARCH_BINS      12     Search window half-width, FFT bins (178.03 Hz)                 acq.search_bins
K_LOG2           2      Frames per look K = 2^K_LOG2                                   acq.k_log2
M8               1      M-window of 8 looks, else 4                                    acq.m8
RATIO_THR        16     Peak to second peak threshold, Q8.8                            acq.ratio_thr
VAR_THR          16     Peak position variance threshold, bins^2 Q8.8                  acq.var_thr
LINE_MIN_RATE    32     Line search at or above this symbol rate, symbol NCO word      acq.line_min_rate
SEARCH_TIMEOUT   20     SEARCH time-out, loop ticks (10.971 us)                        acq.search_timeout
LOCK_THR         16     Phase-lock threshold, Q1.14                                    loop.lock_thr
FLOCK_THR        16     Frequency-lock threshold, Q1.14                                loop.flock_thr
LOCK_COUNT       8      Updates below threshold before lock is lost                    loop.lock_count
PULLIN_TIMEOUT   20     PULL_IN time-out, loop ticks                                   loop.pullin_timeout
COAST_TIMEOUT    20     COAST time-out, loop ticks                                     loop.coast_timeout
NARROW_DWELL     16     Loop ticks per narrowing step                                  loop.narrow_dwell
SBT_WINDOW       16     No effect. The sideband test window is fixed at 25 ms, and     loop.sbt_window
                        the field is kept for compatibility
SC_FREQ          32     Subcarrier frequency, cycles per R_CH sample Q0.32             demod.sc_freq
SYM_RATE         32     Symbol rate, cycles per R_CH sample Q0.32                      demod.sym_rate
SOFT_TARGET      8      Nominal soft-symbol amplitude                                  demod.soft_target
CONSIST_THR      16     Ambiguity consistency threshold, cycles Q0.16                  tone.consist_thr
REF_TIME         64     Uplink tone reference time, ADC samples                        tone.ref_time
FREQ             32     Tone k frequency, cycles per R_CH sample Q0.32                 tone.freq[k]
AID              32     Tone k Doppler aiding ratio, Q0.32                             tone.aid[k]
INDEX            16     Tone k peak modulation index, rad Q3.13                        tone.index[k]
AMP_THR          16     Tone k presence threshold                                      tone.amp_thr[k]
REF_PHASE        32     Tone k uplink phase at REF_TIME, cycles Q0.32                  tone.ref_phase[k]
REF_FREQ         48     Tone k uplink frequency, cycles per ADC sample Q0.48           tone.ref_freq[k]
RATIO            8      Chain step k ratio to the previous step                        tone.chain[k].ratio
TONE_A, TONE_B   3, 3   Chain step k tones                                             tone.chain[k].tone_a, b
DIFF             1      Chain step k uses TONE_A minus TONE_B                          tone.chain[k].diff
STEP_EN          1      Chain step k enabled flag of the step record                   tone.chain[k].enable
===============  =====  =============================================================  ========================

The reset values in the first table are: search window 1405 bins (±250 kHz), thresholds 3.0 and
4.0, the 100 Hz loop, lock thresholds 0.5, 16 updates, time-outs of 1.0 s (91146 ticks) for SEARCH
and COAST and 0.5 s (45573 ticks) for PULL_IN, a narrowing dwell of 0.1 s (9115 ticks) with the
same value in SBT_WINDOW, soft target 64 and consistency threshold 1/16 cycle. Every other field resets to zero, so every
channel is disabled and in PM mode after reset.

4.6 Channel Status
------------------

The channel status block of channel c at 0x3000 + 0x100c is read-only. The following table lists
its registers.

=======  ===========  =============================================================================
Offset   Register     Fields
=======  ===========  =============================================================================
0x00     STATE        STATE [2:0] (0 IDLE, 1 SEARCH, 2 PULL_IN, 3 TRACK, 4 COAST), LOOP_MODE [6:4]
                      (0 HOLD, 1 FLL_WIDE, 2 FLL_NARROW, 3 PLL, 4 COSTAS), BW [10:8] applied now,
                      FREQ_LOCK [12], PHASE_LOCK [13], COMMIT_PENDING [16]
0x04     FREQ_LO      Frequency integrator [31:0], loads [47:32] into the holding register
0x08     FREQ_HI      Holding register (4.3)
0x0C     RATE         Rate integrator [31:0], signed, frequency units per loop tick
0x10     LOCK         LOCK_METRIC [15:0] signed Q1.14, PHASE_VAR [31:16] rad^2 Q4.12
0x14     AMPLITUDE    Slow in-phase amplitude [15:0]
0x18     T_TICK_LO    Sample count of the last loop tick [31:0], loads [63:32] into the holding register
0x1C     T_TICK_HI    Holding register (4.3)
0x20     COUNTS       SLIPS [15:0], FALSE_LOCKS [31:16]
0x24     LOOKS        Acquisition looks [15:0]
=======  ===========  =============================================================================

The frequency integrator is signed, in NCO LSB units Q40.8. FREQ_HI therefore returns bits [47:32]
in [15:0] with [31:16] zero.

FREQ_LOCK and PHASE_LOCK are the frequency-lock and phase-lock indicators of the carrier loop in
PULL_IN, TRACK and COAST. In IDLE and SEARCH both read 0, whatever the indicators hold.

5 Commits
=========

5.1 Normal Operation
--------------------

A channel's configuration changes only by a commit. Software writes the shadow set, then writes 1 to
that channel's bit of COMMIT. Several channels can be committed by one write. Let the write's first
access cycle be cycle A. From cycle A+1 the channel's PENDING bit (COMMIT and STATE.COMMIT_PENDING)
reads 1. The commit is applied in the first cycle t >= A+1 in which the channel's loop tick is
presented (tick_valid_i high with tick_chan_i = c, once every 1024 cycles per channel). At the end
of cycle t every field of the active set takes the shadow value together, and from cycle t+1 the
units see the new set and PENDING reads 0. The interval is therefore at most 1025 cycles (11.0 us).

A channel whose active ENABLE is 0 is in soft reset and has no safe point to wait for, so its commit
is applied at the end of cycle A+1 and PENDING reads 1 for exactly one cycle. A commit that clears
ENABLE on a running channel waits for the tick like any other.

Nothing but a commit writes the active set. Clearing ENABLE holds the channel in soft reset without
changing any other register. A disabled channel keeps its loop tick, so T_TICK, its loop status and
its DDS smoother and word go on updating with the loop in HOLD at rate 0.

Every channel keeps a setting generation, a 4-bit count that is not a register. It is reset to 0
and advances by one with every commit that changes ENABLE, MODULATION, the nominal frequency, the
tone enables, a tone frequency or a tone index, so clearing and setting ENABLE advances it too. A
commit that changes only loop, demodulator or acquisition parameters keeps it. Acquisition requests
and looks, sideband tests and their verdicts carry the generation of the setting they were made
for. One whose generation no longer matches the channel's is discarded without a result, a step or
an event, and the supervisor requests again under the new setting. The NCO step of a false-lock
verdict is latched in frequency units when its fit ends, so a later tone commit cannot change it.

5.2 Requests That Meet
----------------------

The following table gives the outcome wherever two requests meet on one register or resource.

=================================================================  ==========================================================
Case                                                               Outcome
=================================================================  ==========================================================
Shadow write while the channel's commit is pending                 PSLVERR, shadow unchanged. The shadow set is the snapshot
                                                                   and stays frozen until the commit is applied
Shadow write whose first access cycle is the apply cycle t         PSLVERR (PENDING is still 1 in cycle t)
Second commit of a channel while its commit is pending             PSLVERR, no channel of that write is committed, the
                                                                   pending commit is applied once, unchanged
Commit write in the cycle of the channel's own tick                Accepted, applied at the following tick
Read of the active set or PENDING in the apply cycle t             Returns the values before the apply
Read of a shadow register while pending                            OKAY, returns the shadow value
Commits of different channels                                      Independent, each applied at its own tick
W1C write to IRQ_STATUS in the cycle a new event sets the bit      The bit stays set (set wins)
W1C write of 1 to a bit that is 0                                  No effect, OKAY
Write to IRQ_ENABLE                                                irq_o follows from the next cycle
Several events for one interrupt bit in one cycle                  The bit is set once
APB access to status in any cycle                                  Value during the first access cycle
=================================================================  ==========================================================

6 Record Stream
===============

6.1 Records
-----------

The AXI4-Stream output carries records of 32-bit words. Word 0 is the header, word 1 the sequence
number, and the rest the payload. axis_tlast_o is high on the last beat of every record and on no
other beat. Records are never interleaved. The following table gives the header fields.

=======  ========  ===========================================================================
Bits     Field     Meaning
=======  ========  ===========================================================================
31:28    RTYPE     1 measurement, 2 soft symbols, 3 event
27:26    CHAN      Channel
25:24    -         Zero
23:16    LENGTH    Record length in words, header and sequence word included
15:0     INFO      Per record type, below
=======  ========  ===========================================================================

Word 1 is the record's sequence number. Every record taken for output gets the next number, modulo
2^32, starting at 0 after reset. A record that is dropped also uses up its number (6.5), so the
sequence numbers seen at the output skip exactly the records counted in OUT_OVERFLOW.

6.2 Measurement Record
----------------------

A measurement record is produced by the measurement unit once per enabled channel per epoch. Its
payload format and its header INFO are given in section 3.8 of the specification. Its length is at
most 32 words. The output passes the header unchanged and inserts the sequence word after it.

The frequency-lock and phase-lock bits of word 9 follow the rule of 4.6 for the supervisor state in
the same word, so they are 0 in every record whose state is IDLE or SEARCH.

6.3 Soft-Symbol Record
----------------------

Soft symbols of one channel and one branch (I, or the UQPSK and QPSK Q branch) are packed 32 to a
record of 12 words, as the following table shows.

=======  ==================================================================================
Word     Contents
=======  ==================================================================================
0        Header, RTYPE 2, LENGTH 12, INFO [0] branch (0 I, 1 Q), INFO [15:1] record count
1        Sequence number
2        Timestamp [31:0], sample count when the record's first symbol reached the output
3        Timestamp [63:32]
4 to 11  Symbols 4(w-4) to 4(w-4)+3 of the record in word w, the earliest in bits [7:0], then
         [15:8], [23:16], [31:24]. Each is an 8-bit signed soft value
=======  ==================================================================================

The record count is the number of records of this channel and branch completed before this one
since SYMBOL_EN was set, modulo 2^15, so the record's first symbol is symbol 32 times that count
(modulo 2^20) of the channel and branch. A record dropped at the queue or at the FIFO still
advances the count, so a gap in the count shows the symbols lost.

A record is complete when its 32nd symbol arrives. A partial record waits for the rest of its
symbols. Clearing OUT_CTRL.SYMBOL_EN discards every partial record, and symbols arriving while it is
clear are discarded, so packing restarts at symbol 0 when it is set again.

6.4 Event Record
----------------

Each event becomes a record of 5 words, as the following table shows.

=======  ==================================================================================
Word     Contents
=======  ==================================================================================
0        Header, RTYPE 3, CHAN of the event, LENGTH 5, INFO [3:0] event code, INFO [9:8] source
         (0 supervisor, 1 acquisition, 2 measurement), other INFO bits zero
1        Sequence number
2        Timestamp [31:0], sample count in the cycle t in which the event is presented (4.4)
3        Timestamp [63:32]
4        Event argument in [15:0], [31:16] zero
=======  ==================================================================================

The event codes are: 0 state change, 1 false lock, 2 cycle slip, 3 acquisition time-out, 4 recentre,
5 loss of lock, 6 PPS missing, 7 PPS early, 8 PPS restored, 9 commit, 10 detection.

6.5 Ordering, Drops and Overflow
--------------------------------

Every source (measurement, soft symbols, events) has a staging buffer that holds whole records. A
round-robin arbiter takes one complete record at a time from the staging buffers in the order
measurement, soft symbols, events, starting after the source served last. Within one source,
records leave in the order they were completed. Soft-symbol records of different channels and
branches leave in the order their last symbols arrived. Events presented in the same cycle are
queued in source order (supervisor, acquisition, measurement).

A record is dropped, and counted in OUT_OVERFLOW, in these cases:

1. When the arbiter takes it and the output FIFO has less free space than the whole record. The
   FIFO is never written with part of a record.
2. When it arrives at a full staging buffer (measurement records at their header, soft-symbol
   records at their 32nd symbol, events when the event queue is full).

A dropped record consumes one sequence number, in the cycle it is dropped. When records are dropped
in the same cycle that another record is taken, the taken record gets the lower number. Each drop
also sets IRQ_STATUS.OVERFLOW. OUT_OVERFLOW counts modulo 2^32 like the sequence number, so the
difference of two sequence numbers seen at the output, minus one, equals the records counted between
them exactly.

The following table gives the outcome where requests meet on the output path.

=================================================================  ==========================================================
Case                                                               Outcome
=================================================================  ==========================================================
FIFO has less free space than the record when it is taken          Record dropped whole, counted, sequence number consumed
FIFO space freed by the sink in the cycle a record is taken        Not yet counted as free for that record
Record taken and staging drops in the same cycle                   Taken record gets the lowest number of the cycle
More events in one cycle than free queue entries                   Queued in source order, the rest dropped and counted
Sink stalled while the arbiter runs                                Arbiter continues, records dropped only for lack of space
OUT_CTRL enable changed while a measurement record arrives         The value at its header decides for the whole record
=================================================================  ==========================================================

Records of a source whose OUT_CTRL enable is 0 are discarded at the input. They use no sequence
number and are not counted. The enable is sampled at the header word of a measurement record, at
each soft symbol and at each event.

6.6 Capacity
------------

The FIFO holds 2048 entries of 64 bits. A record occupies ceil(LENGTH/2) entries, beginning at an
entry boundary. At the largest aggregate rate (four channels of QPSK at 256 ksym/s with I and Q
records, plus four 32-word measurement records per epoch at 100 epochs per second) records fill
390,400 entries per second, so a stalled sink loses no record for the first 5.24 ms of a stall
(the staging buffers add to this). Longer stalls drop records as in 6.5.

6.7 Output Timing
-----------------

axis_tvalid_o, axis_tdata_o and axis_tlast_o are registered. While TVALID is high and TREADY is low
they hold their values. TVALID does not wait for TREADY. With TREADY held high and the FIFO not
empty, one beat is transferred in every cycle, including across record boundaries. With the FIFO
empty and TREADY high, TVALID of a record's first beat rises 9 or 10 cycles after the cycle in which
the record's last input reaches tg_out (section 3.10 of the specification).

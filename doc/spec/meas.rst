3.8 tg_meas
===========

tg_meas keeps the block's time base. It counts ADC samples, checks the PPS
input, places the measurement epochs, assembles one measurement record per
enabled channel at each epoch and computes the coherent-reference DDS word.
It runs in the ADC clock domain like every other unit.

3.8.1 Ports
-----------

The ports are listed in the following table. Types are from ``tg_pkg``.

==================== ===== ================================ =====================================
Port                 Dir   Type                             Description
==================== ===== ================================ =====================================
clk_i                in    logic                            ADC sample clock
rst_ni               in    logic                            Asynchronous reset, active low
pps_i                in    logic                            PPS, asynchronous to clk_i
cfg_i                in    meas_cfg_t                       Global measurement configuration
chan_cfg_i           in    chan_cfg_t [NumChan]             Active channel configuration
loop_i               in    loop_status_t [NumChan]          Loop status from tg_cloop
state_i              in    sup_state_e [NumChan]            Supervisor states
rng_i                in    rng_result_t                     Tone results from tg_rng
snr_i                in    snr_t                            Symbol SNR from tg_demod
agc_word_i           in    logic [11:0]                     AGC DAC word
epoch_phase_i        in    logic [NumChan-1:0][47:0]        Integrated carrier phase at the epoch
epoch_phase_valid_i  in    logic                            epoch_phase_i holds a new snapshot
epoch_req_o          out   logic                            Epoch strobe to tg_chan
time_o               out   logic [63:0]                     ADC sample counter
epoch_time_o         out   logic [63:0]                     ADC index of the latest epoch
dds_word_o           out   logic [31:0]                     DDS tuning word
dds_valid_o          out   logic                            DDS word update strobe
rec_o                out   rec_word_t                       Measurement record words
event_o              out   event_t                          PPS events
status_o             out   meas_status_t                    PPS status and sample count
==================== ===== ================================ =====================================

3.8.2 Sample Counter
--------------------

``time_o`` reads n in cycle n, the period after edge n, where edge 0 is the
first rising edge at which rst_ni is high. It holds 0 at edge 0 and increases
by one at every later edge, so it also reads 0 in the cycle between the
release of rst_ni and edge 0. It is the time reference of the whole block, so the epoch
timestamp, ``t_tick`` and the acquisition look times are all ADC sample
indices. ``status_o.sample_count`` is a copy of ``time_o``. The counter is 64
bits wide and never wraps in practice (6,267 years).

An R_CH frame boundary is a sample index that is a multiple of 16.

3.8.3 PPS Checking
------------------

pps_i passes through the two-stage synchronizer and a rising-edge detector.
The edge time T_pps is the value of ``time_o`` in the cycle in which the edge
is detected. It is 2 cycles after the cycle in which pps_i rises, or 3 when
the first synchronizer stage resolves late.

The nominal PPS period is P = 93,333,333 cycles (fs is not an integer number
of hertz, so true intervals alternate between P and P + 1). P is the module
parameter ``PpsPeriod`` of tg_meas, which a unit bench can lower to shorten
its runs. The block uses the default. With the tolerance
t = ``cfg_i.pps_tolerance``, an interval I from the previous edge is handled as
follows.

============================ ========================================================
Condition                    Action
============================ ========================================================
no previous edge             the edge becomes the previous edge
I < P - t                    early: ``EvPpsEarly``, PPS invalid, previous edge kept
P - t <= I <= P + 1 + t      valid: PPS valid, epoch schedule restarts at this edge
                             by the restart rule of section 3.8.4,
                             ``EvPpsRestored`` if the PPS was invalid
no edge by I = P + 2 + t     missing: ``EvPpsMissing`` in that cycle, PPS invalid,
                             the previous edge is forgotten
============================ ========================================================

An early edge is ignored as a time reference, so a single glitch does not
disturb the schedule. After a missing PPS, two edges one period apart are
needed before the PPS is valid again. An edge that arrives in the same cycle
as the missing decision counts as the first edge after it.

While ``cfg_i.pps_enable`` is low the PPS input is ignored, the PPS is invalid,
no PPS event is raised and the counters hold. The following table lists the
PPS status fields.

================== ==================================================================
Field              Meaning
================== ==================================================================
pps_valid          the last edge was valid and the PPS is not missing
pps_missing        missing decisions, saturating at 65,535
pps_early          early edges, saturating at 65,535
sample_count       ``time_o``
================== ==================================================================

PPS events leave on ``event_o`` with ``chan`` 0. The argument is the new value
of the matching counter for ``EvPpsMissing`` and ``EvPpsEarly``, and 0 for
``EvPpsRestored``. At most one event is raised per cycle.

3.8.4 Epoch Schedule
--------------------

Epoch positions come from an exact fractional accumulator. The step
S = ``cfg_i.epoch_step`` is given in cycles per epoch, unsigned Q32.16, and
the minimum step is S_min = 2^15 cycles (2^31 in Q32.16, 351 us). A schedule
started in cycle T0 places its epochs at

    P_0 = max(T0 + 32, E_last + S_min)

    P_j+1 = P_j + S

    E_j = 16 * ceil(P_j / 16)

so every epoch falls on the first R_CH frame boundary at or after its exact
position. E_last is the last epoch issued before T0, and the second term of
P_0 is left out when no epoch has been issued since reset. The 32-cycle lead
gives the scheduler time to compute E_0. Software programs S = round(2^16 fs /
N) for N epochs per second (S = 61,166,933,333 for N = 100 and
6,116,693,333,333 for N = 1).

A schedule is started in the following cases, and every start uses the rule
above with j counting from 0. T0 is the value of ``time_o`` in the cycle
named in the table. A step written by software is present from the cycle in
which the write of EPOCH_STEP_HI has PREADY high.

=========================================== =====================================
Start                                       T0
=========================================== =====================================
first cycle after reset with S >= S_min     that cycle
first cycle with S >= S_min after a stop    that cycle
valid PPS edge with ``pps_enable`` set      T_pps, the cycle of the edge (3.8.3)
=========================================== =====================================

The E_last + S_min term keeps every pair of issued epochs at least S_min apart
across a restart. Within one schedule the spacing is at least S_min already,
because S >= S_min and S_min is a whole number of frames. The range unit
(section 3.7) and the record assembly (section 3.8.5) rely on this spacing,
so the first epoch of a schedule is delayed rather than dropped, and it gets
its records like any other. As an example, a schedule stopped and restarted
with T0 = E_last + 300 places E_0 at E_last + 32,768, not at about
E_last + 340. For T0 >= E_last + S_min - 32 the term has no effect and
E_0 = 16 * ceil((T0 + 32) / 16).

With ``pps_enable`` set and the PPS valid, every valid edge restarts the
schedule with T0 = T_pps. Epochs j = 0 to N - 1 are issued, where N is
``cfg_i.epoch_count`` (1 to 100, 0 is taken as 1). The schedule keeps running
past N - 1, but those epochs are suppressed while the PPS stays valid, because
the next edge restarts it. Once the PPS is missing they are issued as
free-running epochs, so at most one epoch is lost when the PPS disappears. A
suppressed epoch is not issued, so it is never E_last. When the last issued
epoch lies less than S_min - 32 cycles before the edge, as it can when the
first valid edge meets a free-running schedule, epoch j of that second falls
at 16 * ceil((E_last + S_min + j * S) / 16) rather than at
16 * ceil((T_pps + 32 + j * S) / 16), until the next valid edge. The PPS
offset field of the record gives E - T_pps in every case.

Without a valid PPS, or with ``pps_enable`` low, the epochs free-run at the
same step. An epoch issued while ``pps_enable`` is low, while the PPS is
invalid or with j >= N carries the free-running flag.

In any cycle in which S is below S_min the schedule stops at once. The epoch
that is already placed but not yet issued is dropped together with all later
ones, so E_j is issued only if S >= S_min in every cycle from T0 to E_j - 1.
A change of S between two valid values does not stop the schedule and takes
effect from the next epoch. The step that places E_j+1 is the value of ``cfg_i.epoch_step``
in the cycle before E_j, because the step is registered on entry to the
scheduler. A restart in cycle T0 drops an epoch E_j of the old schedule with
E_j > T0. An epoch with E_j = T0 is issued and is the E_last of the new
schedule.

In the cycle in which ``time_o`` equals E_j, ``epoch_req_o`` is high for one
cycle and ``epoch_time_o`` takes the value E_j, which it holds until the next
epoch. An epoch is issued in exactly the cycles in which ``epoch_req_o`` is
high.

3.8.5 Measurement Records
-------------------------

At each epoch every channel whose ``enable`` bit is set gets one record. The
record is sent once its tone results and the carrier phase snapshot have
arrived. The tone results are those of ``rng_i`` for that channel, the first
to arrive after the epoch, and the carrier phase is ``epoch_phase_i`` at the
first ``epoch_phase_valid_i`` after the epoch. If either is still missing
16,384 cycles after the epoch, the record is sent without it and the matching
flag is set. The loop status, supervisor state and AGC word are sampled in the
epoch cycle. The symbol SNR is the last ``snr_i`` value of the channel, and is
marked present only when one arrived since the previous epoch.

Records leave on ``rec_o`` one word per cycle. A record is contiguous, its
words carry the channel number in ``rec_o.chan`` and its last word has
``rec_o.last`` set. Channels waiting at the same time are sent in ascending
channel order. The sequence number is not part of ``rec_o``. tg_out inserts it
as word 1, so ``rec_o`` carries words 0 and 2 to 22, and the length field
counts the sequence word.

The record words are listed in the following table. Bit ranges not listed are
0.

==== ======= =================================================================
Word Bits    Field
==== ======= =================================================================
0    31:28   record type, ``RecMeas`` (1)
0    27:26   channel
0    23:16   length, 23
0    15:8    epoch index j, saturating at 255
0    7:0     flags (table below)
1    31:0    sequence number, inserted by tg_out
2    31:0    epoch time E, bits 31:0 (ADC sample index)
3    31:0    epoch time E, bits 63:32
4    31:0    PPS offset E - T_pps of the last edge that was not early, the
             first edge after reset or after a missing PPS included,
             saturating at 2^32 - 1, and 2^32 - 1 when there was none since
             reset
5    31:0    integrated carrier phase at E, bits 31:0 (cycles, unsigned Q32.16)
6    31:16   loop frequency, bits 47:32
6    15:0    integrated carrier phase at E, bits 47:32
7    31:0    loop frequency, bits 31:0 (signed, NCO LSB Q40.8)
8    31:0    loop rate (signed, frequency units per loop tick)
9    31:16   tick age E - t_tick (cycles, saturating at 65,535)
9    15:13   supervisor state (``sup_state_e``)
9    12:10   loop mode (``loop_mode_e``)
9    9:7     applied loop bandwidth (``loop_bw_e``)
9    6       frequency lock (0 in IDLE and SEARCH)
9    5       phase lock (0 in IDLE and SEARCH)
9    4:0     tone present, bit k for tone k
10   31:16   lock metric (signed Q1.14)
10   15:0    phase variance (rad^2 Q4.12)
11   31:16   loop in-phase amplitude
11   11:0    AGC word
12   31:16   symbol SNR (signed dB Q8.8), 0 when absent
13   31:0    tone 0 phase (cycles Q0.32)
14   31:0    tone 1 phase
15   31:0    tone 2 phase
16   31:0    tone 3 phase
17   31:0    tone 4 phase
18   31:16   tone 1 amplitude
18   15:0    tone 0 amplitude
19   31:16   tone 3 amplitude
19   15:0    tone 2 amplitude
20   15:0    tone 4 amplitude
21   31:0    range, bits 31:0 (cycles of the last chain step, Q16.32)
22   15:0    range, bits 47:32
==== ======= =================================================================

The loop frequency, rate, tick age and indicators are the ``loop_i`` fields of
the channel in the epoch cycle, so the carrier frequency at E is
freq + rate * (tick age) / 1024. Tone phase, amplitude, present bits and range
are defined in section 3.7.

The header flags are listed in the following table.

==== ============ ================================================================
Bit  Name         Meaning
==== ============ ================================================================
0    FREE_RUN     epoch not placed from a valid PPS (section 3.8.4)
1    AMBIGUOUS    range not resolved, range field 0
2    NO_TONE      no tone result arrived, tone fields 0, AMBIGUOUS also set
3    NO_PHASE     no carrier phase snapshot arrived, phase field 0
4    SNR          symbol SNR present
==== ============ ================================================================

Every record of epoch E has left within 16,500 cycles of E. Issued epochs are
at least S_min apart (section 3.8.4), so the records of one epoch never
overlap the next epoch.

3.8.6 DDS Word
--------------

The DDS word tunes the coherent reference for the channel selected by
``cfg_i.dds_chan``. It is computed from the loop's frequency integrator and
rate, not from the NCO word, whose proportional term jitters. A smoother
follows the frequency integrator of every channel, and the word of the
selected channel is recomputed after each smoother update of that channel
(every loop tick) and once after a change of ``dds_chan``. The word appears on
``dds_word_o`` with ``dds_valid_o`` high for one cycle and holds until the next
update.

Each channel's smoother is updated once per loop tick. The update reads
``loop_i[c]`` 64 cycles after the cycle in which a new ``t_tick`` is seen,
because the loop writes ``t_tick`` first and its frequency and rate within the
following 64 cycles. The smoother holds a frequency S (Q40.8 NCO units, like
the loop's frequency integrator) and a rate Q (frequency units per tick, 16
fraction bits). With F = ``loop_i[c].freq`` and R = ``loop_i[c].rate`` it is
updated as follows, in integer arithmetic (``>>`` is an arithmetic shift, so
it rounds down).

====== ============================================== ===========================================
Step   Value                                          Meaning
====== ============================================== ===========================================
1      p = sat48(S + (Q >> 16))                       prediction
2      e = F - p                                      residual, 49 bits
3      S = p + (e >> 6), Q = sat48(Q + e * 4)         update, alpha = 2^-6 and beta = 2^-14
3'     S = F, Q = R * 2^16                            instead of 3 when abs(e) >= 2^28
====== ============================================== ===========================================

``t_tick`` is stored with S and Q. The smoother is a second-order tracker, so
a constant rate passes without lag, and it filters the loop's deviations from
a ramp with a time constant of about 64 ticks (0.7 ms). A jump above about
44 Hz (2^28 units), such as a load or a step of the loop, is taken at once.
The smoother is there because the loop-branch CIC of tg_chan passes the
sidebands of a 100 kHz tone at -42 dB, aliased to 8.85 kHz. The frequency
integrator of the 2 kHz loop follows that ripple by about 2 LSB rms of the
DDS word, and its rate integrator too, so the smoother keeps its own rate and
does not predict with the loop's. By the linear model of the loop it leaves
about 0.05 LSB rms of the ripple.

With S, R = Q >> 16 and t_tick of the selected channel and t_v the value of
``time_o`` in the cycle in which ``dds_valid_o`` is high, the word is computed
as follows.

====== ========================================== ===========================================
Step   Value                                      Meaning
====== ========================================== ===========================================
1      d = clip(t_v - t_tick - 576)               cycles since the middle of the NCO word
2      f = sat48(S + ((((R * d) >> 9) + 1) >> 1)) frequency at t_v, Q40.8 NCO units
3      g = 3 * 2^39 - (f >> 8)                    true IF in NCO units, 3 fs/4 - f
4      W = sat32((g * dds_scale + 2^40) >> 41)    DDS word
====== ========================================== ===========================================

t_v - t_tick is taken modulo 2^32 as a signed value, and clip limits d to
-65536 .. 65535. The loop frequency of a tick is the NCO word that tg_chan
applies from 64 cycles after the tick for one tick of 1024 cycles. A loop
that tracks a frequency ramp without phase error sets that word to the
carrier frequency in the middle of its span, 64 + 512 = 576 cycles after the
tick, so d counts from there and f is the carrier frequency being removed by
the mixer in cycle t_v. Step 2 rounds R * d / 1024 to nearest, halves upward.
sat48 clips to the signed 48-bit range, and sat32 clips to 0 .. 2^32 - 1. One
NCO unit is fs / 2^41 Hz, so the true IF is f_IF = g * fs / 2^41.

The word of a tick leaves D_dds = 78 cycles after the cycle in which the new
``t_tick`` of the selected channel is seen on ``loop_i``, and the word after a
change of ``dds_chan`` leaves 10 cycles after the change, from the stored
values of the newly selected channel.

``cfg_i.dds_scale`` is unsigned Q0.32 and holds the ratio of fs to the DDS
reference clock f_ref:

    dds_scale = round(2^32 * fs / f_ref)

so that W = round(f_IF * 2^32 / f_ref). f_ref must exceed fs. Any frequency
ratio applied by the reference chain (a transponder turnaround ratio, for
example) can be folded into dds_scale in the same way. The arithmetic in steps
2 to 4 adds less than 0.01 LSB of error for f_ref up to 1 GHz, apart from the
final rounding. The scale factor itself is quantized to 2^-32 relative, which
gives at most g * 2^-42 (0.5 LSB at the top of the band) of systematic error,
so the word is within one LSB of the loop's carrier estimate.

This systematic error is the offset seen when the word is compared with the
true IF through the exact ratio. For f_ref = 400 MHz, dds_scale =
1,002,159,036 lies 0.267 above 2^32 fs / f_ref, so every word at the nominal
IF of 70 MHz (3 fs / 4) lies 0.200 LSB above f_IF * 2^32 / f_ref. The
truncation of f in step 3 adds less than 0.0005 LSB to this, and the rounding
in step 4 is to nearest, so the arithmetic adds no offset of its own.

3.8.7 Reset
-----------

A reset clears the sample counter, the PPS state and counters, the epoch
schedule, the pending records, the DDS smoothers and the DDS word.
``epoch_req_o``, ``rec_o.valid``, ``event_o.valid`` and ``dds_valid_o`` are low
during reset and in the first cycle after it. Records and epochs in progress are lost.

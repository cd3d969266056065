3.2 tg_chan
===========

tg_chan turns the complex baseband stream of tg_front into four channel
streams. Two mixer lanes each hold the numerically controlled oscillators
(NCOs) of two channels and one shared sine and cosine generator and complex
multiplier. A fourth-order CIC decimator with its integrators in the lanes and
a compensating FIR, both decimating, bring every channel from R_BB to R_CH.
The combs and the FIR are time-shared by the four channels. The branch section
(tg_chan_branch) takes the channel stream and produces the acquisition branch
at R_ACQ and the loop branch at R_LOOP. It is a separate module with its own
file list, so the back-end testbench can instantiate it without the wideband
section.

Every decimator free-runs from reset with a fixed phase. Every sample at every
rate therefore has a known ADC index, and the samples of all four channels at
one rate share the same ADC indices. Every filter is linear phase and no
pipeline depends on a mode, so every latency in this section is one fixed
number.

3.2.1 Ports
-----------

The ports of tg_chan are listed in the following table.

=====================  =====  ====================================  ==========================================
Port                   Dir    Type                                  Description
=====================  =====  ====================================  ==========================================
clk_i                  in     logic                                 ADC sample clock fs
rst_ni                 in     logic                                 Asynchronous reset, active low
bb_i                   in     bb_sample_t                           Baseband stream from tg_front
nco_i                  in     nco_update_t                          Frequency word update from tg_cloop
chan_enable_i          in     logic [NumChan-1:0]                   Channel enable, low is a soft reset
epoch_req_i            in     logic                                 Epoch request pulse from tg_meas
power_law_i            in     power_law_e [NumChan-1:0]             Acquisition power law per channel
cs_o                   out    cs_sample_t                           Channel stream
acq_o                  out    acq_sample_t                          Acquisition branch
loop_o                 out    loop_sample_t                         Loop branch, one sample is one loop tick
epoch_phase_o          out    logic [NumChan-1:0][CarrPhaseW-1:0]   Integrated carrier phase at the epoch
epoch_phase_valid_o    out    logic                                 Pulse when epoch_phase_o is updated
=====================  =====  ====================================  ==========================================

The ports of tg_chan_branch are listed in the following table.

=============  =====  ===========================  ==================================
Port           Dir    Type                         Description
=============  =====  ===========================  ==================================
clk_i          in     logic                        ADC sample clock fs
rst_ni         in     logic                        Asynchronous reset, active low
cs_i           in     cs_sample_t                  Channel stream
power_law_i    in     power_law_e [NumChan-1:0]    Acquisition power law per channel
acq_o          out    acq_sample_t                 Acquisition branch
loop_o         out    loop_sample_t                Loop branch
=============  =====  ===========================  ==================================

Both modules have one parameter that sets their timing. tg_chan has
``FrontLat``, which must equal the latency L_F of tg_front (3.2.2), and
tg_chan_branch has ``CsLat``, which tg_chan sets to L_CS = L_F + 28. The
values used by tg_top are the defaults, L_F = 15 and L_CS = 43
(tg_pkg FrontLatency and ChanLatency).

3.2.2 Sample Index and Timing Reference
---------------------------------------

Cycles are counted from reset as the specification's rates section defines.
Edge 0 is the first rising edge at which rst_ni is high, and cycle n is the
period that follows edge n. tg_meas's sample counter reads t in cycle t, and
the ADC sample with index n is the one held in tg_front's port register in
cycle n.

An R_BB sample on bb_i carries the ADC index of its in-phase part, which is
always even. tg_front presents the sample of ADC index n on bb_i in cycle
n + L_F, so bb_i.valid is high exactly in the cycles t for which t - L_F is
even. tg_chan takes bb_i.re and bb_i.im as zero in a sample cycle where
bb_i.valid is low.

The ADC index of a channel-stream sample is the index of the newest R_BB
sample in its computation. Channel-stream samples have indices that are
multiples of 16, acquisition samples multiples of 128 and loop samples of
channel c indices equal to 256c modulo 1024. The R_CH frame of index n is the
group of the four channel-stream samples with ADC index n.

The output timing of every stream is given in the following table, for the
sample with ADC index n of channel c. L_CS = L_F + 28 cycles.

=========================  ===========================  ========================
Event                      Cycle                        Index condition
=========================  ===========================  ========================
bb_i sample                n + L_F                      n even
NCO step of channel c      n + L_F + 1 + s_c            n even, n >= 0
cs_o sample                n + L_CS + 4c                n mod 16 = 0
acq_o sample               n + L_CS + 53 + 32c          n mod 128 = 0
loop_o sample              n + L_CS + 24                n mod 1024 = 256c
epoch_phase_valid_o        E + L_F + 3                  E mod 16 = 0
=========================  ===========================  ========================

Here s_c is 0 for channels 0 and 2 (first cycle of their lanes) and 1 for
channels 1 and 3. cs_o.valid is high in every fourth cycle from cycle L_CS
on, with channel c in slot c of the 16-cycle frame, so cs_o.chan equals
((t - L_CS) / 4) mod 4 in a valid cycle t. acq_o carries one sample every 32
cycles and loop_o one sample every 256 cycles, each channel in turn. Channel
c's loop sample appears in the cycles t with (t - L_CS) mod 1024 = 256c + 24.

tg_chan_branch expects exactly this cs_i timing. A testbench that drives
cs_i must present channel c's sample of index n in cycle n + CsLat + 4c.

3.2.3 NCO and Mixer
-------------------

Each channel c has a 40-bit phase accumulator P_c (cycles, Q0.40), a 40-bit
signed frequency word F_c (cycles per R_BB sample, Q0.40) and a 32-bit cycle
counter N_c. The R_BB sample x(n) is mixed with the accumulator value held in
the channel's NCO step cycle, and the accumulator then advances by the word
held in that cycle.

.. code-block:: text

   y(n)     = x(n) * exp(-j 2 pi P_c(n) / 2^40)
   P_c(n+2) = (P_c(n) + F_c) mod 2^40
   N_c(n+2) = N_c(n) + 1   if F_c >= 0 and P_c(n) + F_c >= 2^40
              N_c(n) - 1   if F_c <  0 and P_c(n) + F_c <  0
              N_c(n)       otherwise              (mod 2^32)

The accumulator starts at P_c(0) = 0 and N_c(0) = 0. The NCOs do not step
before sample 0 reaches bb_i, so the phase of a sample depends neither on L_F
nor on words written before sample 0.

A carrier at baseband frequency f therefore appears at f - F_c R_BB / 2^40.
The integrated carrier phase is the 48-bit value {N_c, P_c[39:24]}, cycles in
Q32.16. N_c wraps modulo 2^32 by design, because a phase count is only used as
a difference between epochs. P_c is never written except by a reset, so the
phase is continuous across every frequency word change.

A word presented on nco_i in cycle t (nco_i.valid high, channel nco_i.chan)
is stored at the end of cycle t. It is first used in the step from sample n to
sample n + 2, where n is the smallest even ADC index with n >= 0 and
n >= t - L_F - s_c. Sample n + 2 is the first sample whose phase contains it.

The phase drives tg_sincos with phase_i = P_c[39:22] (truncated), whose
outputs C and S have amplitude 32767. The mixer output for an input x = a + jb
is computed exactly as follows, with floor division.

.. code-block:: text

   m_re = floor((a C + b S + 2^14) / 2^15)
   m_im = floor((b C - a S + 2^14) / 2^15)

The mixer output never exceeds 46,341 in magnitude and is carried in 18 bits.

Chan_enable_i[c] low acts as the soft reset of channel c. In every cycle
where it is low, P_c, N_c and F_c are cleared at the end of the cycle and an
nco_i update for channel c is ignored. The filters of the channel keep
running, so a disabled channel carries bb_i filtered without a frequency
shift. rst_ni clears the same registers of all channels.

3.2.4 Channel Filters
---------------------

Each channel is decimated by 4 in a fourth-order CIC (differential delay 1)
and by 2 in an 11-tap FIR. The CIC output with ADC index n (n mod 8 = 0) is
defined as follows, with the coefficients of ((1 - z^-4)/(1 - z^-1))^4 at
R_BB.

.. code-block:: text

   b      = 1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1      (sum 256)
   v(n)   = sum over k = 0..12 of b_k m(n - 2k)
   u(n)   = floor((v(n) + 128) / 256)

The integrators and combs wrap modulo 2^26. This is exact, because the
result always fits. The FIR output for ADC index n (n mod 16 = 0) is defined
as follows.

.. code-block:: text

   acc(n) = sum over i = 0..10 of h_i u(n - 8i)
   cs(n)  = sat16(floor((acc(n) + 2^16) / 2^17))

sat16 limits each part to the range -32768 to 32767. The FIR coefficients
are symmetric (h_i = h_(10-i)) in Q0.17 and are given in the following table.

=========  =========
Tap        h_i
=========  =========
0, 10      1533
1, 9       376
2, 8       -9785
3, 7       -3991
4, 6       41028
5          72750
=========  =========

The coefficients sum to 2^17, so the channel filter has unity gain at DC. A
full-scale bb tone at DC (amplitude 32767 in re and im together) gives a
channel-stream tone of amplitude 32766. The filter response is given in the
following table, for the cascade of CIC and FIR from R_BB to R_CH.

================================================  =============
Property                                          Value
================================================  =============
Passband                                          +-1.0 MHz
Passband ripple within +-1.0 MHz (peak to peak)   0.004 dB
Response at +-1.5 MHz                             -0.20 dB
Response at +-2.0 MHz                             -1.2 dB
Alias rejection into +-1.0 MHz                    77.5 dB
Group delay                                       52 cycles
================================================  =============

The group delay is measured back from the newest sample, so a channel-stream
sample of ADC index n represents the signal at ADC index n - 52. The FIR
overshoots on wideband input, so an input with magnitude near full scale can
saturate the output.

3.2.5 Epochs
------------

tg_meas raises epoch_req_i for one cycle in cycle E, where E is a multiple of
16. tg_chan then does two things. It sets cs_o.epoch on the channel-stream
sample of ADC index E of every channel, which is the first sample of each
channel whose index is at least E. It also stores the integrated carrier
phase {N_c, P_c[39:24]} of every channel, as held in the step of the R_BB
sample of ADC index E, in epoch_phase_o[c]. epoch_phase_valid_o is high for
one cycle in cycle E + L_F + 3, and epoch_phase_o holds its value until the
next epoch.

The latency from ADC index n to the channel-stream sample of channel c, and
to its epoch flag, is L_CS + 4c cycles (43 + 4c with the default L_F). It is
the same in every mode.

3.2.6 Acquisition Branch
------------------------

The acquisition branch raises each channel-stream sample x = a + jb to the
power selected by power_law_i of its channel, and then decimates by 8 in
three half-band stages. The powers are computed exactly as follows, with
floor division and with sat16 and sat17 limiting to 16 and 17 signed bits.

.. code-block:: text

   y2 = (a + b)(a - b) + j 2ab                  x^2, exact
   x2 = sat16(floor((y2 + 2^11) / 2^12))         output for PowerX2
   w  = sat17(floor((y2 + 2^14) / 2^15))
   y4 = (w_re + w_im)(w_re - w_im) + j 2 w_re w_im
   x4 = sat16(floor((y4 + 2^7) / 2^8))           output for PowerX4

PowerX1 (and the unused code 3) passes x unchanged. Relative to full scale
(32768), x2 is (x/32768)^2 with a gain of 2^3 (18.1 dB), and x4 is
(x/32768)^4 with a gain of 2^7 (42.1 dB). The output saturates only where
abs(x) exceeds 0.354 of full scale (-9.0 dBFS) for x2 and 0.297 of full scale
(-10.5 dBFS) for x4. The scaling is chosen for a noise-dominated channel
stream near -22 dBFS rms, where x2 lies near -23 dBFS rms and x4 near
-32 dBFS rms, and for a strong constant-envelope signal up to -12 dBFS, which
gives -6 dBFS in both modes. The power law has the same latency in every
mode, and power_law_i is sampled when the channel's sample enters the branch.

Half-band stage k (k = 1, 2, 3) has 4K_k - 1 taps, K = 2, 4 and 16. Its
output for ADC index n is acc = sum of g_i s(n - 16 * 2^(k-1) * i) over all
taps, and the stage output is sat16(floor((acc + 2^16) / 2^17)). The taps
g_i are symmetric. The odd taps other than the centre are zero. The nonzero
coefficients are given in the following table in Q0.17, with tap index i
counted from the newest sample and the centre tap (i = 2K - 1) last.

=============  =============  =============  ============
Taps i         Stage 1        Stage 2        Stage 3
=============  =============  =============  ============
0              -4481          -376           -55
2              37226          2385           87
4                             -9088          -153
6                             39842          247
8                                            -379
10                                           556
12                                           -792
14                                           1101
16                                           -1505
18                                           2035
20                                           -2747
22                                           3742
24                                           -5240
26                                           7817
28                                           -13585
30                                           41613
centre         65536          65536          65536
=============  =============  =============  ============

Tap i equals tap 4K - 2 - i. Stage 1 runs on channel-stream samples, and the
output of stage k with index n exists when n mod 2^(k+4) = 0. Acquisition
samples therefore have indices that are multiples of 128, with all four
channels at the same index. The branch response, from R_CH to R_ACQ, is given
in the following table.

=============================================  ==============
Property                                       Value
=============================================  ==============
Passband                                       +-320 kHz
Passband ripple within +-320 kHz (p-p)         0.013 dB
DC gain                                        -0.007 dB
Alias rejection into +-320 kHz                 68.2 dB
Stopband of stages 1, 2 and 3 alone            69.1, 81.3, 68.0 dB
Group delay                                    2256 cycles
=============================================  ==============

3.2.7 Loop Branch
-----------------

The loop branch decimates each channel stream by 64 in a second-order CIC
(differential delay 1). Channel c's loop sample with ADC index n,
n mod 1024 = 256c, is defined as follows, where x is the channel-stream
sample and the CIC coefficients rise from 1 to 64 and fall to 1 again.

.. code-block:: text

   d_k    = 1, 2, ..., 63, 64, 63, ..., 2, 1        (127 taps, sum 4096)
   v(n)   = sum over k = 0..126 of d_k x(n - 16k)
   loop   = floor((v(n) + 512) / 1024)

The gain is 4, so a DC channel stream of value x gives a loop sample of 4x,
and the result always fits in LoopW = 18 bits. The integrators and combs wrap
modulo 2^28, which is exact. The group delay of the CIC is 63 R_CH samples
(1008 cycles, 10.8 us). The delay from the ADC to a loop sample, measured at
the group-delay centre, is 52 + 1008 + L_CS + 24 cycles (1127 cycles, 12.1 us
with the default L_F). loop_o of channel c is the loop tick of channel c.

3.2.8 Reset and Start-up
------------------------

rst_ni clears every control register, the NCO registers of all channels and
the frame counters. The control registers include every valid, channel,
sample-parity and epoch flag that travels with the data. The datapath
registers (samples, integrators, combs, filter lines and accumulators) are
not reset.

The start-up sequence is defined by the frame counters alone. The NCOs start
stepping with sample 0 (3.2.3). The hold registers after the integrators, the
comb slots and the parity of every sample entering the FIR are all taken from
the frame counter of tg_chan at fixed offsets. A filter (the FIR and each
half-band stage) takes the start of a channel only after that channel has
shifted its first even sample into its line. Until then no output of the
channel is computed, and every line is afterwards shifted exactly once per
output.

cs_o.valid is low until cycle L_CS, and so are acq_o.valid and
loop_o.valid. Their first samples then follow the schedule of 3.2.2. Samples
whose computation reaches back past reset are not defined. A
channel-stream sample is defined from ADC index 128 on, an acquisition
sample from ADC index 6144 on and a loop sample from ADC index 4096 on,
counting bb_i samples before ADC index 0 as zero.

3.2.9 Structure
---------------

The line of the third half-band is held in two single-port SRAM banks
behind tg_ram_sp, each mapped to one RM_IHPSG13_1P_64x64_c2_bm_bist macro
(3.2.9.1). Every other per-channel value is held in registers that are
written through the write enable of their channel or shift in a fixed
channel order, never through a channel index. Every time-shared step
selects the operands of one channel with a one-hot select before it
computes once. The per-channel storage is given in the following table, in
bits for all four channels.

=======================  ===================================  =====
Storage                  Contents per channel                 Bits
=======================  ===================================  =====
NCO                      P_c, F_c and N_c                     448
CIC integrators (lanes)  four stages, re and im, 26 bits      832
Integrator hold          one sample and its epoch flag        212
CIC combs                four stages of two, re and im        1,664
FIR line                 11 samples and one pending, 17 bits  1,632
Half-band 1 line         7 samples, 16 bits                   896
Half-band 2 line         13 samples, 16 bits                  1,664
Half-band 3 RAM          32 words of two samples, 16 bits     8,192
Half-band 3 registers    pending odd sample and newest word   384
Loop branch CIC          two integrators, two combs, 28 bits  896
=======================  ===================================  =====

A half-band line holds the 2K newest even samples, the K newest odd samples
and the pending odd sample. The register lines shift once per output of their
channel and are read at fixed taps. A circular buffer in registers would
need a read multiplexer over every entry of every channel, about three times
the size of the fixed-tap select, so only the RAM line of the third
half-band is circular.

The FIR and the half-band stages are one time-shared engine
(tg_chan_dec2). A start loads a one-hot slot register, one bit per channel
and term cycle, which moves one place per cycle and selects the two samples
of each term. The engine has one copy of the slot register for each
multiplier input, so a select bit drives the 16 or 17 bits of one operand
of one part. Synthesis must keep these copies (keep attribute), because it
would otherwise merge them into one register with several hundred loads.
The coefficient register is copied in the same way for the re and im
multipliers. The pipeline is given in the following table for a start in
cycle 0 and C term cycles. Each cycle is one in which the stage's register
holds a result.

====================  =============  ==========================================
Stage                 Cycle          Operation
====================  =============  ==========================================
Slot                  1 to C         one-hot slot of the channel and term
Select                2 to C + 1     two samples and the coefficient held
Pre-add               3 to C + 2     sample pair added into the multiplier
Half products         4 to C + 3     pre-add times the low and the high
                                     coefficient bits
Product               5 to C + 4     half products added
Accumulate            6 to C + 5     one running sum per multiplier, the
                                     first starting from the rounding constant
Output                C + 6          running sums added, saturated, valid
====================  =============  ==========================================

Every product of the block is formed in the same way (tg_chan_mul2),
because an 18 x 18 or 16 x 16 product of tg_mul does not fit one cycle at
the slow corner. The multiplicand is multiplied by the low half of the
other operand (unsigned) and by its high half (signed) in two tg_mul, and
the two half products are added in the following stage. In the filter
engines each half product reads its own copy of the two samples, kept apart
by the keep attribute, and has its own pre-add. Synthesis would otherwise
merge the operand registers of the two tg_mul into one register that drives
both arrays. The mixer lanes and the power law still feed both halves from
one net.

The products of the block are given in the following table. Each is formed
by two tg_mul, and the two correction products of tg_sincos in each mixer
lane come in addition.

====================  ========  =========================================
Part                  Products  Operands
====================  ========  =========================================
Mixer lanes           6         17 by 17 bits, sample or sum by trig value
FIR                   4         17-bit pre-add by 18-bit coefficient
Half-bands 1 to 3     6         17-bit pre-add by 18-bit coefficient
Power law             2         17 by 17 bits (x^2), 18 by 18 bits (x^4)
Total                 18        36 tg_mul
====================  ========  =========================================

A mixer lane forms the complex product with three real products,
p0 = C (a + b), p1 = a (S + C) and p2 = b (C - S), so that
a C + b S = p0 - p2 and b C - a S = p0 - p1 exactly. The pre-adds sit in
front of the multipliers' operand registers, and the sums, each with the
rounding constant, form one adder in the stage that followed the products
before they were split. The power law has one multiplier for x^2 and one
for x^4. A channel-stream sample arrives every fourth cycle, so each
multiplier forms the cross product in one cycle and the product
(re + im)(re - im) in the next. The half products are added in the
rounding stage.

The engine is used four times as given in the following table. The third
half-band uses the variant with its line in RAM (tg_chan_dec2_ram), whose
start to output is the same.

==============  ===========  =====  ========  ====================
Filter          Multipliers  Terms  C         Start to output
==============  ===========  =====  ========  ====================
FIR             2 per part   6      3         9 cycles
Half-band 1     1 per part   3      3         9 cycles
Half-band 2     1 per part   5      5         11 cycles
Half-band 3     1 per part   17     17        23 cycles
==============  ===========  =====  ========  ====================

The two channels of a lane alternate every cycle, so every integrator
stage of the lane keeps its two sums in a loop of two registers and adds to
the older one, with no channel select. The combs of the wideband section see
the four channels in a fixed round robin, one input every other cycle, so
every comb stage keeps its previous inputs in a line of eight registers that
shifts every cycle. The last register of the line holds the previous input
of the arriving channel. The line has no write enable, because an enable
that toggles every cycle would have to drive every register of every stage.
The hold register of the channel entering the combs is picked by a one-hot
select loaded one cycle ahead from the frame counter. The integrators and
combs of the loop branch pick the register of their channel one cycle
before the step, which is safe because a channel's register is written at
most once in 16 cycles. The step then adds once and writes the result back
through the channel's enable, and it also registers the result for the next
step.

The latency from bb_i to cs_o for channel 0 is 28 cycles, made up as given
in the following table. The FIR starts channel 0 in the cycle in which that
channel's even sample reaches it.

=========================================  ======
Path                                       Cycles
=========================================  ======
bb_i to the integrator output of the lane  13
Integrator hold                            1
CIC combs and gain removal                 5
FIR, even sample to cs_o                   9
Total, L_CS - L_F                          28
=========================================  ======

3.2.9.1 Third Half-Band Line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A RAM word holds an even sample and the odd sample that arrived before it,
as {odd im, odd re, even im, even re}, 64 bits. Channel c keeps its 32 newest
words in slots 0 to 31 of a circular line, and its head register (5 bits,
reset to 0) names the slot that its newest word will take. Slot s of channel
c is word 16c + s/2 of bank s mod 2. Term k of an output adds line[k] and
line[31 - k], which lie in slots head - k and head + 1 + k. Their sum is odd,
so the two slots always lie in different banks and every term reads one word
from each bank in one cycle. The word of line[15] also holds the odd sample
of the centre tap, which is held for the term after it.

The newest word of each channel is kept in a register (64 bits) together
with the pending odd sample (32 bits). Term 0 takes line[0] from that
register, and the word is written to the RAM in the cycle after the last read
of the output that used it, and the head then advances. The RAM therefore
holds line[1] to line[31] during the reads. Every port of both banks is
driven from a register, and the wrapper registers the read data before the
operand select.

start_i of the RAM variant comes two cycles ahead of the start of the
register engine, so the reads finish in time for the same select stage. The
following table gives the schedule for a start_i in cycle 0. The take
decision and every later stage are those of the register engine for a start
in cycle 2.

====================  =============  ==========================================
Stage                 Cycle          Operation
====================  =============  ==========================================
Read address          1 to 16        bank addresses of term k in cycle k + 1
Take                  2              start taken if the channel is primed
RAM output register   3 to 18        words of term k in cycle k + 3
Select                4 to 20        two samples of term k in cycle k + 4,
                                     the newest word for term 0 and the held
                                     odd sample for term 16
Write                 17             newest word into its bank, head + 1
Output                25             running sums added, saturated, valid
====================  =============  ==========================================

The third half-band starts one channel every 32 cycles, so the 16 reads and
the write of one output leave 15 free cycles before the next start. A
channel's next even sample arrives 128 cycles after its last, well after the
write. Every word carries an odd sample, so the RAM keeps 32 odd samples of a
channel where the centre tap reaches back 16. The surplus costs no macro
area, because the platform has no macro smaller than 64 x 64. rst_ni returns
every head to slot 0 and leaves the RAM as it was, so the samples that 3.2.8
leaves undefined after a reset differ from those of a register line.

3.2.10 Signal Levels
--------------------

For noise the channel stream lies 9.4 dB below the half-band output, and a
carrier in the passband keeps its amplitude. The following table gives the
levels for the input of 3.1.11 (reset AGC target of -12 dBFS at the ADC,
``make chan-levels``), with the carrier at the channel nominal. The rms is
per part in LSB, first at 35 and then at 60 dB-Hz, and the headroom is taken
at 60 dB-Hz. For x^2 and x^4 the carrier column gives the line that the
unmodulated carrier alone produces. The rounding noise, from the ADC to the
point given, is the difference from the same chain without rounding, against
the input noise at 35 dB-Hz.

======================  ==========  =============  ========  =============  ===========
Point                   Full scale  rms            Headroom  Carrier        Noise over
                                    35 / 60 dB-Hz            35 / 60 dB-Hz  rounding
======================  ==========  =============  ========  =============  ===========
Channel stream, cs_o    32768       1320 / 1435    27.2 dB   48.5 / 843     70.0 dB
Acquisition, x          32768       510 / 780      32.5 dB   48.5 / 843     61.9 dB
Acquisition, x^2        32768       305 / 383      38.6 dB   1.0 / 173      57.3 dB
Acquisition, x^4        32768       52.9 / 71.4    53.2 dB   0.0 / 1.4      42.2 dB
Loop branch, loop_o     131072      606 / 2457     34.5 dB   192 / 3372     64.8 dB
======================  ==========  =============  ========  =============  ===========

A noise-dominated channel stream therefore sits at -24.9 dBFS rms at the reset
target, 3 dB below the level for which the power-law scaling of 3.2.6 was
chosen. Nothing saturates at either C/N0. A lower AGC target moves the x and
loop levels down by the same number of dB, x^2 by twice and x^4 by four
times as much. At -18 dBFS the acquisition branch carries 256 LSB rms with x,
with the rounding 55.9 dB below the noise, but x^4 carries only 3.4 LSB rms,
with the rounding 18.5 dB below it. A receiver that acquires QPSK with x^4
should therefore keep the reset target.

3.2.11 Verification Notes
-------------------------

The branch section is bit-exact against the equations above, given its cs_i. The wideband
section is bit-exact when the model uses the same sine and cosine values as
tg_sincos. A model that uses round(32767 cos) and round(32767 sin) of the
18-bit phase differs from cs_o by at most 3 LSB in each part, provided that
tg_sincos is within 1 LSB of those values.

The following invariants are checked by assertions in the RTL: bb_i.valid
only in sample cycles, epochs on a multiple of 16, the lane outputs and
epoch flags in the slots given by the frame counter, the NCO cycle counter
consistent with the phase at every step, the phase advancing by exactly the
word held in the step cycle and holding between steps, each filter line used
once per output and never read while it is updated, one slot at a time in
every filter, the channels of the combs in round robin, every pair of half
products equal to the full product and their two operand copies equal, the
two reads of a RAM term in different banks, no start of the RAM line while
its reads or write are running, the newest word of a channel written before
its next even sample, and cs_i in its slot in the branch
section.

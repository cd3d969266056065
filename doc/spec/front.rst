3.1 tg_front
============

tg_front takes the 14-bit ADC samples at fs, converts them to complex baseband
by an exact fs/4 quadrature conversion and decimates by two to R_BB with a
half-band filter. It also measures the input power, closes the AGC loop in dB
through the 12-bit DAC word that drives the two cascaded VGAs, and counts
overrange samples and clip bursts. Every filter is linear phase and the
decimator free-runs from reset with a fixed phase, so the delay from the ADC
port to the baseband output is one fixed number of cycles.

3.1.1 Ports
-----------

The ports are listed in the following table. Types are from ``tg_pkg``.

============ ===== ====================== ===========================================
Port         Dir   Type                   Description
============ ===== ====================== ===========================================
clk_i        in    logic                  ADC sample clock
rst_ni       in    logic                  Asynchronous reset, active low
adc_data_i   in    logic [13:0]           ADC word, two's complement
adc_or_i     in    logic                  ADC overrange
cfg_i        in    front_cfg_t            AGC configuration
bb_o         out   bb_sample_t            Complex baseband at R_BB
agc_dac_o    out   logic [11:0]           AGC DAC word
status_o     out   front_status_t         Power, DAC word and clip counters
============ ===== ====================== ===========================================

3.1.2 Sample Timing
-------------------

Edge 0 is the first rising edge of clk_i at which rst_ni is high. ADC sample n
is the value of ``adc_data_i`` and ``adc_or_i`` at edge n, where both are
registered at the port. This agrees with the sample counter of tg_meas, which
reads n in the cycle that follows edge n. In what follows x[n] is sample n as
a signed integer (-8192 to 8191) and o[n] its overrange bit. A register said to
change at edge e holds its new value in the cycle that follows edge e.

While rst_ni is low the port registers are held at zero, so the ADC input is
ignored. No sample before sample 0 reaches any output.

3.1.3 Quadrature Conversion
---------------------------

The conversion multiplies sample n by exp(-jπn/2), the sequence 1, -j, -1, j,
with the sequence phase set by sample 0. The product y[n] is real for even n and
imaginary for odd n.

=========== ================== ==================
n mod 4     Re y[n]            Im y[n]
=========== ================== ==================
0           x[n]               0
1           0                  -x[n]
2           -x[n]              0
3           0                  x[n]
=========== ================== ==================

y is exact and 15 bits wide, because the negation of -8192 gives +8192. A
carrier at IF frequency f_IF in the 60 to 80 MHz band appears in y at
f_BB = 3fs/4 - f_IF = 70 MHz - f_IF with its spectrum inverted. A real input
x[n] = A·cos(2π·f_IF·n/fs + φ) gives the wanted component
(A/2)·exp(-j(2π(f_IF/fs + 1/4)·n + φ)) and an image of the same amplitude
centred on fs/2, which the half-band filter removes.

3.1.4 Half-Band Decimator
-------------------------

The decimator is a 19-tap half-band lowpass h[k], k = -9 to 9, applied to y and
evaluated at even n only. Because h[k] is zero for even k other than zero, the
real part sees only the centre tap, a pure delay, and the imaginary part sees
only the odd taps, one symmetric 10-tap filter at fs/2. The coefficients are
integers over 2^18, as given in the following table.

============ ================= ===========================
Tap k        2^18 · h[k]       h[k]
============ ================= ===========================
0            131072            0.5
±1           80345             0.306491851806640625
±3           -19678            -0.075065612792968750
±5           6165              0.023517608642578125
±7           -1493             -0.005695343017578125
±9           197               0.000751495361328125
others       0                 0
============ ================= ===========================

The odd taps sum to exactly 2^17, so the DC gain of h is exactly 1 on both
parts. The integers were taken from an equiripple design and then adjusted by
a few units to maximize the rejection after quantization.

The output for centre sample n (n even) is

    I(n) = 2 · Re y[n]

    A(n) = Σ c_i · (Im y[n - (2i+1)] + Im y[n + (2i+1)]),  i = 0 to 4,
    with c_0..c_4 = 80345, -19678, 6165, -1493, 197

    Q(n) = floor((A(n) + 2^15) / 2^16)

so the output carries a gain of exactly 4 relative to h applied to y. I is
exact, and Q is rounded half up from 16 fractional bits. A full-scale IF tone of
amplitude A codes gives a baseband tone of amplitude 2A LSB (16,382 for
A = 8191). abs(I) is at most 16,384 and abs(Q) at most 26,970, so the 16-bit output
never saturates and needs no clipping.

The response of h, referred to its DC gain, is given in the following table
for fs = 93.333 MHz. The band from fs/2 - 10 MHz to fs/2 folds onto ±10 MHz
after decimation.

=========================== ===================================
Band                        Response
=========================== ===================================
0 to 10 MHz                 within ±0.0001 dB
15 MHz                      -0.163 dB
20 MHz                      -2.10 dB
26.667 MHz (fs/2 - 20 MHz)  -13.4 dB
36.667 to 46.667 MHz        below -100.2 dB
=========================== ===================================

The passband is therefore flat well within the required 0.02 dB over the full
±10 MHz of the IF band, and the alias rejection is better than 100 dB against
the required 80 dB.

3.1.5 Baseband Output and Latency
---------------------------------

``bb_o`` carries one complex sample every other cycle. The sample with centre n
(n even, n >= 10) changes ``bb_o.re`` = I(n) and ``bb_o.im`` = Q(n) at edge
n + 15, and ``bb_o.valid`` is high for the one cycle after that edge. In the
other cycles ``bb_o.valid`` is low and ``re`` and ``im`` hold their values.

The first valid sample has centre 10, the first whose filter window (samples
1 to 19) holds only samples taken after reset. It appears at edge 25, and a
valid sample follows at every second edge after it. The R_BB sample index of
the sample with centre n is n/2 (the first one is index 5), and an R_CH frame
boundary (a multiple of 16) falls on R_BB samples whose centre is a multiple of
16.

The latency from the ADC port to ``bb_o`` is 15 cycles for every frequency,
because the filter is symmetric about its centre sample. This is the whole
group delay of tg_front.

3.1.6 Overrange
---------------

Data saturates on overrange because the ADC holds its word at full scale while
``adc_or_i`` is high, so tg_front passes the word unchanged. Overrange samples
are counted by the clip counters (3.1.9) and can force the AGC down (3.1.8).

3.1.7 Power Detector
--------------------

The detector squares every registered sample and sums the squares over blocks
of 2^k consecutive samples,

    S = Σ x[n]²  over the block,

where k is ``cfg_i.agc_block_log2`` clamped to the range 8 to 20. Block 0 starts
with sample 0 and each block starts with the sample after the end of the
previous one. k is sampled for each block from the configuration present at
edge n0 + 3, where n0 is the first sample of the block, so a change of
``agc_block_log2`` takes effect from the next block.

0 dBFS is a mean square of 2^26 (8192²), which a full-scale square wave
between codes -8192 and 8191 reads to within 0.0005 dB. A full-scale sine reads
-3.01 dBFS. The power in dBFS Q8.8 is computed exactly as follows.

1. If S = 0, the power is -32768.
2. Otherwise e = floor(log2 S), and f is the 6-bit field of S that follows its
   leading one (f = floor(S·2^(6-e)) - 64, with zeros appended when e < 6).
3. l = 1024·(e - k - 26) + T[f], with T[f] = round(1024·log2(1 + (2f+1)/128)).
4. ``power_db`` = floor((l·24660 + 2^14) / 2^15), limited to -32768 to 32767.

24660 is round(2^15 · 256 · 10·log10(2) / 1024). The fractional table holds the
following 64 values, T[0] first.

::

     11   34   57   79  100  122  143  164  184  204  224  244  264  283  302  320
    339  357  375  393  411  428  445  462  479  495  512  528  544  560  576  591
    607  622  637  652  667  681  696  710  724  738  752  766  780  793  807  820
    833  846  859  872  885  898  910  922  935  947  959  971  983  995 1007 1018

The table is centred on each sixty-fourth of an octave, so the error of the
logarithm is within ±0.034 dB. The result ``status_o.power_db`` changes at edge
n1 + 9, where n1 is the last sample of the block. It reads -32768 from reset
until the first block ends.

3.1.8 AGC Loop
--------------

The loop is first order in dB. One DAC LSB is 80/4096 = 5/256 dB, the word is
linear in dB and 4095 is the maximum gain. At the end of each block the step is
computed exactly as follows, where P is the block's ``power_db``.

1. err = ``agc_target`` - P (dB Q8.8, 17 bits).
2. e4 = floor((err·52429 + 2^15) / 2^16), the error in quarter DAC LSB
   (52429/2^16 stands for 4/5).
3. s = floor((e4·``agc_gain`` + 2^9) / 2^10), the step in DAC LSB, with
   ``agc_gain`` an unsigned Q0.8 factor.
4. The step is s limited to ±``agc_step_limit``. If the block held more than
   ``agc_or_limit`` overrange samples, the step is -``agc_step_limit`` instead.
5. Unless ``agc_hold`` is set, the word becomes word + step, limited to 0 and
   4095.

The new word appears on ``agc_dac_o`` at edge n1 + 18, where n1 is the last
sample of the block. A positive error (power below target) raises the gain.
The power measurement and the overrange count go on while ``agc_hold`` is set.

While ``agc_enable`` is 0 the word follows ``agc_manual`` with one cycle of
delay and the loop does not update it. When ``agc_enable`` is set the loop
starts from the word it holds, so enabling the loop causes no jump.

The configuration fields are read at these instants: ``agc_or_limit`` at edge
n1 + 3, ``agc_target`` at edge n1 + 10, ``agc_gain`` at edge n1 + 14,
``agc_step_limit`` at edge n1 + 17, and ``agc_enable`` and ``agc_hold`` at edge
n1 + 18. ``agc_step_limit`` must not exceed 4095. Each of these fields is used
only at its read instant, so a value that reaches the unit after that edge
applies from the next block. The step of a block is limited by the
``agc_step_limit`` read at n1 + 17, even when a smaller limit is present at
edge n1 + 18 when the word changes.

3.1.9 Clip Counters
-------------------

Two saturating counters are kept. They are listed in the following table.

============== ======= ===================================================
Field          Width   Counts
============== ======= ===================================================
clip_samples   32      samples with o[n] = 1, saturating at 2^32 - 1
clip_bursts    16      clip bursts, saturating at 65,535
============== ======= ===================================================

A burst is a run of overrange samples separated by fewer than 16 clean
samples. An overrange sample starts a new burst when it is the first overrange
sample since reset or when at least 16 consecutive clean samples precede it.
Both counters include sample n from edge n + 1. They are cleared only by
reset.

3.1.10 Reset
------------

The following table gives the state of the outputs in reset and after it.

================= =========================== ===========================================
Output            In reset                    After reset
================= =========================== ===========================================
bb_o.valid        0                           first high after edge 25
agc_dac_o         2048 (mid range, 40 dB)     ``agc_manual`` from edge 0 if agc_enable
                                              is 0, else 2048 until the first update
power_db          -32768                      first block result at edge 2^k - 1 + 9
agc_word          as agc_dac_o                as agc_dac_o
clip_samples      0                           counts from sample 0
clip_bursts       0                           counts from sample 0
================= =========================== ===========================================

The AGC block, the loop pipeline, the clip counters and the decimator phase all
restart with reset, so a reset in mid-traffic behaves like the first one.

3.1.11 Signal Levels
--------------------

The AGC holds the total power at the ADC at ``agc_target``. Below 60 dB-Hz the
input is dominated by noise, so the noise level at every point is set by the
target alone and the carrier lies far below it. The following table gives the
levels at the reset target of -12 dBFS for one unmodulated carrier at 35 and
at 60 dB-Hz in Gaussian noise (``make chan-levels``, reference model, 2^21
ADC samples). The rms is per part in LSB, and the headroom is that of full
scale above it. The rounding noise is the difference between the integer
datapath and the same filters without rounding, and it is given against the
input noise at the same point.

================  ==========  ==========  ==========  ============  ============  ===========
Point             Full scale  rms         Headroom    Carrier       Carrier       Noise over
                                                      35 dB-Hz      60 dB-Hz      rounding
================  ==========  ==========  ==========  ============  ============  ===========
ADC, x[n]         8192        2056        12.0 dB     24.0          421           77.1 dB
Half-band, bb_o   32768       3902        18.5 dB     49.2          844           76.5 dB
================  ==========  ==========  ==========  ============  ============  ===========

At -12 dBFS full scale lies 4.0 standard deviations above the noise. About
6,200 samples per second clip, and the clipping error lies 52 dB below the
noise. A target of -18 dBFS moves every level 6 dB down and puts full scale
7.9 standard deviations above the noise, where no sample of the run clips,
and the noise then lies 71.1 dB above the ADC rounding. The carrier amplitude
at the half-band output is twice the ADC amplitude at both targets.

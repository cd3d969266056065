3.6 tg_demod
============

tg_demod takes the channel stream at R_CH and rotates each channel's samples
by a residual-phase estimate. The rotated quadrature component is the PM
output ``pm_o``, which carries the ranging tones and any PSK subcarrier to
tg_rng. The rotation is one pipeline shared by the four channels in their
slots, and every sample passes through the same stages in every mode, so the
latency from ``cs_i`` to ``pm_o`` is fixed.

The telemetry path recovers symbols from the PSK subcarrier in PM, or from
the unrotated channel stream in BPSK, QPSK and UQPSK. A symbol synchronizer,
time-shared by the four channels, integrates each channel's symbols and sends
them to tg_cloop on ``sym_o``. The subcarrier loop, the UQPSK Q arm, the soft
symbols and the symbol SNR are built around it (3.6.4).

3.6.1 Ports
-----------

The ports are listed in the following table.

========= ===== ======================== ===============================================
Port      Dir   Type                     Description
========= ===== ======================== ===============================================
clk_i     in    logic                    ADC sample clock
rst_ni    in    logic                    Asynchronous reset, active low
cs_i      in    cs_sample_t              Channel stream from tg_chan
cfg_i     in    chan_cfg_t [NumChan]     Active channel configuration
state_i   in    sup_state_e [NumChan]    Supervisor states
loop_i    in    loop_status_t [NumChan]  Loop status from tg_cloop
time_i    in    logic [TimeW]            Sample counter of tg_meas, reads t in cycle t
pm_o      out   pm_sample_t              PM quadrature output, epoch flag carried along
sym_o     out   sym_iq_t                 Completed I-rate symbols (3.6.4.2)
soft_o    out   soft_sym_t               Soft symbols
snr_o     out   snr_t                    Symbol SNR per epoch
status_o  out   demod_status_t [NumChan] Telemetry status per channel (3.6.4.7)
========= ===== ======================== ===============================================

3.6.2 Residual-Phase Rotation
-----------------------------

Each channel has a residual phase phi (cycles, Q0.40). A sample x = re + j im
of the channel is rotated by -phi:

    y_re = (re * cos(2 pi phi) + im * sin(2 pi phi) + 2^14) >> 15

    y_im = (im * cos(2 pi phi) - re * sin(2 pi phi) + 2^14) >> 15

with sine and cosine of the top 18 bits of phi at amplitude 32,767, and both
results saturated to 16 bits. ``pm_o.value`` is y_im, and ``pm_o.chan`` and
``pm_o.epoch`` are those of the sample. ``pm_o`` is valid 8 cycles after the
sample on ``cs_i`` (one channel-sample per slot, as on the input).

3.6.3 Residual-Phase Loop
-------------------------

phi comes from a narrowband first-order loop with a tangent-type detector. The
rotated y_re and y_im of a channel are summed over blocks of 64 channel
samples (10.97 us). At the end of each block the CORDIC angle of the two sums
is folded into [-1/4, 1/4) cycles, which is arctan(Q/I) and ignores the sign of
the in-phase sum. The folded angle e (Q0.32) updates the channel's phase:

    phi = phi + e * 2^-13 mod 1

The update rate is R_CH / 64 = 91.15 kHz and the loop gain 2^-13, so the
noise bandwidth is 2.8 Hz and the time constant 90 ms. The loop removes the
static and slow phase error left by the carrier loop. It follows the tone
modulation only weakly, with a relative gain of about 2.8 Hz divided by the
tone frequency, and the rotation then moves the measured tone phase in
proportion. For a 4 kHz tone at 0.25 rad among five such tones the shift is
about 1e-4 cycles. The shift falls in inverse proportion to the tone
frequency, to about 4e-6 cycles (40 ps) for a 100 kHz major tone. The new phase
applies from the first sample of the channel that enters the rotation at
least 28 cycles after the last sample of the block.

The loop runs only when the channel is enabled, its modulation is PM, its
supervisor state is TRACK and its carrier loop is in PLL mode. Otherwise phi
and the block sums of the channel are held at 0.

In the suppressed-carrier modes (BPSK, QPSK and UQPSK) phi is therefore 0 and
the samples still pass the same pipeline with the same latency. The Costas
loop in tg_cloop must see the whole NCO phase error. A rotation that absorbed
part of it would leave the NCO off the carrier, and the Doppler, the
integrated carrier phase and the DDS word would all be wrong.

3.6.4 Symbol Path
-----------------

The symbol path forms complex half-symbol integrals of every telemetry
channel, tracks the symbol clock with a Gardner detector and sends each
completed symbol to tg_cloop, to the soft-symbol unit and to the SNR
estimate. The integrals are unrotated for the reason given in 3.6.3, so they
carry the whole carrier phase error that the Costas loop and the
suppressed-carrier FLLs of tg_cloop need.

3.6.4.1 Telemetry Input
~~~~~~~~~~~~~~~~~~~~~~~

The synchronizer takes one channel-sample per slot from one of two sources.
The source of each channel follows its configuration, as the following table
shows.

=================================  ==================================================
Configuration                      Synchronizer input of the channel
=================================  ==================================================
PM with ``demod.subcarrier`` set   ``tel_o`` of tg_demod_subc (3.6.4.4)
PM without subcarrier              none, the channel's synchronizer is idle
BPSK, QPSK, UQPSK                  the unrotated channel stream (``cs_i``)
``enable`` clear                   none, the channel's synchronizer is idle
=================================  ==================================================

tg_demod_subc works on ``pm_o`` and has a latency of SubcLatency = 8 cycles.
The unrotated stream is delayed by RotLatency + SubcLatency = 16 cycles, so
both sources arrive together, and the selected sample is registered once. The
channel-stream sample of channel c with ADC index n therefore reaches the
synchronizer input in cycle n + L_CS + 4c + 17 in every mode (tg_demod_pkg
TelDelay = 17). Because the rotation angle stays at zero in BPSK, QPSK and
UQPSK (3.6.3), the rotation pipeline has no part in the suppressed-carrier
symbols other than this delay.

An idle channel holds every synchronizer and Q-arm state of 3.6.4.2 and 3.6.4.3
at its reset value and emits nothing. When it becomes active (enable set, or
a mode change that selects a source, or a valid rate word) it starts from
that state. The synchronizer runs in every supervisor state, and a mode
change between two active configurations keeps its state.

3.6.4.2 Symbol Synchronizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

**Rate word.** W is ``cfg.demod.sym_rate``, the symbol rate in cycles per R_CH
sample, Q0.32. L is the position of its leading one (2^L <= W < 2^(L+1)). The
synchronizer runs for 2^18 <= W < 2^29, about 0.36 to 729 ksym/s, and the
channel is idle for other words. The specification's range is 1 to
256 ksym/s. A slow divider serves the four channels in turn and forms, for
each channel, the 18-bit mantissa N and its reciprocal R.

.. code-block:: text

   N = floor(W * 2^(17 - L))                 2^17 <= N < 2^18
   M = floor(N / 2)                          rate mantissa, 17 bits
   R = min(2^17 - 1, floor(2^34 / N))

W, L, M and R of a channel change together, at most 90 cycles after a new
word is committed. A changed word restarts the channel's synchronizer as if
the channel had just become active (3.6.4.1), so it takes timing afresh at the
new rate. The Q arm of 3.6.4.3 keeps its state.

**Timing NCO.** Each channel has a half-symbol phase psi (Q0.48 in half
symbols) and a rate offset r (signed, same unit). On each of the channel's
samples

.. code-block:: text

   inc = W * 2^17 + r
   psi = (psi + inc) mod 2^48

and a carry out of the sum is a half-symbol boundary inside that sample. The
boundaries alternate between the middle and the end of a symbol. A channel
starts with psi = 0, r = 0 and the first half of a symbol, so its first
boundary ends a first half. At most one boundary falls in a sample, because
inc < 2^48.

**Boundary split.** The channel-stream sample of index n is taken to cover the
ADC interval (n - 16, n]. In a sample with a boundary, the fraction
of the sample after the boundary is taken from the wrapped phase psi':

.. code-block:: text

   x = floor(psi' / 2^(L + 2)) mod 2^17
   f = min(2^16 - 1, floor(x * R / 2^16))       Q0.16, about psi' / inc

The nominal word stands in for inc, so f ignores r. The integral part of r is
within 2^-10 of inc, and the proportional part reaches a few percent only
while the loop acquires. The sample s (re and im alike) is split as

.. code-block:: text

   a = floor((s * f + 2^15) / 2^16)      added to the next half
   b = s - a                            added to the ending half

and a sample without a boundary is added whole to the running half. Each
half is accumulated exactly in 32 bits.

**Scale.** A completed half H (re and im) is scaled by a shift S = 32 - L and
saturated to 15 bits:

.. code-block:: text

   h = max(-16383, min(16383, floor((H + 2^(S - 1)) / 2^S)))

The first half of a symbol gives h1 and the second h2, and the symbol
integral is i + jq = h1 + h2, which fits in 16 bits. A half spans 2^31 / W
channel samples, so a constant complex sample A gives h = A 2^(L - 1) / W,
between A/4 and A/2, and a whole symbol between A/2 and A.

**Gardner detector.** For symbol k of a channel, with y_k = h1_k + h2_k:

.. code-block:: text

   m_k = h2_(k-1) + h1_k                 integral across the boundary k-1 to k
   d_k = y_k - y_(k-1)
   e_k = Re(m_k) Re(d_k) + Im(m_k) Im(d_k)

e_k is positive when the symbol boundaries are late. It does not depend on
the carrier phase, and a residual frequency offset df reduces its gain by
cos(pi df / Rs). The error is normalized by a power of two from a fast
symbol-power filter P:

.. code-block:: text

   P_k = P_(k-1) + floor((|y_k|^2 - P_(k-1)) / 16)
   g_k = sat18(floor(e_k * 2^16 / 2^lambda))      lambda = leading one of P_(k-2)

where sat18 limits to +-(2^17 - 1) and lambda is 0 while P is 0. P_(k-2) is
used because it holds neither y_k nor y_(k-1), which both enter e_k. A
normalization that held y_(k-1) would shift the lock point at low SNR. g_k /
2^16 is 2 tau A^2 / 2^lambda for a timing error of tau symbols at high SNR, so
the detector gain lies between 2 and 4 per symbol. P also holds the noise, so
at a symbol SNR rho the gain is lower by about rho / (rho + 1), which is 0.83
at 7 dB Es/N0. g_k is taken as 0 for the first 16 symbols after the channel
starts, while P settles.

**Loop filter.** The loop is second order and updates once per symbol. The
proportional term is a rate offset for the next symbol, and the integral term
a lasting rate offset:

.. code-block:: text

   p_k = g_k * M
   I_k = clamp(I_(k-1) + floor(p_k 2^16 / 2^(31 + b - L)), -W 2^7, W 2^7)
   r   = I_k + floor(p_k 2^16 / 2^(31 + a - L))

The gains follow the lock indicator and a count H of the symbols since it was
set, both as they stood before symbol k. H is 0 while the indicator is clear,
and each symbol that leaves the indicator set adds 1 to it, up to 2^9 - 1.
The following table gives the gains. The loop constants are K1 = Kd 2^-a and
K2 = Kd 2^-b per symbol. The table takes the detector gain Kd as 2.8, and
over its range of 2 to 4 the damping lies between 0.71 and 1.0.

==============  ============  =====  =====  =========  ========  ==============
Lock indicator  H             a      b      K1         Damping   B_L T (symbol)
==============  ============  =====  =====  =========  ========  ==============
clear           0             5      10     0.088      0.84      0.030
set             below 511     7      14     0.022      0.84      0.0075
set             511           9      18     0.0055     0.84      0.0019
==============  ============  =====  =====  =========  ========  ==============

The integrate-and-dump loses symbol energy in proportion to the magnitude of
the timing error, because a symbol next to a transition loses 2 |tau| of its
amplitude. The last step sets the timing jitter for that loss. Near a BER of
1e-3 (7 dB Es/N0) it holds the timing error to about 0.016 symbols rms,
against 0.033 symbols with a = 7 and b = 14. The middle step takes up the
rate error that the widest gains leave in the integral, which the last step
alone would turn into a timing error of a tenth of a symbol and a fall of
the lock indicator.

The clamp lets the integral follow a symbol-clock offset of up to 2^-10
(9.8e-4) of the nominal rate, well beyond the symbol-clock Doppler of about
1.2e-4 expected in use. The new
increment applies to the channel's samples that reach the synchronizer input
11 or more cycles after the symbol appears on ``sym_o``.

**Lock indicator.** Two slow filters compare the energy of the symbol
integrals with that of the integrals across the boundaries:

.. code-block:: text

   D_k = D_(k-1) + floor(((|y_k|^2 - |m_k|^2) - D_(k-1)) / 256)
   Q_k = Q_(k-1) + floor((|y_k|^2 - Q_(k-1)) / 256)

With exact timing D/Q tends to rho / (2 (rho + 1)) for a symbol SNR rho
(Es/N0), so 1/2 at high SNR, and timing jitter lowers it. Without timing
lock, or on noise alone, D/Q tends to 0. The indicator is set when D_k >
floor(Q_k / 4) and cleared when D_k < floor(Q_k / 8), so it needs rho above 1
(0 dB) even with exact timing. It stays clear for the first 255 symbols after
the channel starts, so the earliest symbol that can set it is the 256th. With
a symbol SNR of 3 dB or more, a symbol-clock offset within 1.2e-4 of the rate
word and any initial timing phase, it is set by the 512th symbol. The
indicator is ``status_o[c].timing_lock`` from 8 cycles after the ``sym_o`` of
the symbol that changed it, and ``sym_o.timing_lock`` is its value before
that symbol.

**Symbol output.** Every completed I-rate symbol of a running channel is
presented on ``sym_o`` for one cycle. The following table lists the fields.

=============  =========================================================
Field          Value
=============  =========================================================
chan           channel
timing_lock    lock indicator before this symbol
i, q           h1 + h2, real and imaginary parts
h1_i, h1_q     first half
h2_i, h2_q     second half
t_end          (n - floor((f + 2^11) / 2^12)) mod 2^32
=============  =========================================================

Here n is the ADC index of the channel-stream sample that holds the end
boundary and f its fraction, so t_end is the boundary in ADC samples on the
index scale of the channel stream (the channel filter's group delay of
3.2.4 is not removed). The symbol whose end falls in channel c's sample of
index n appears in cycle n + L_CS + 4c + 30 (TelDelay + SyncLatency, 17 + 13).
Symbols are at least 4 cycles apart, because the input carries one
channel-sample per slot.

3.6.4.3 UQPSK Q Arm
~~~~~~~~~~~~~~~~~~~

In UQPSK the Q data is carried at the I rate divided by 2^n, with n =
min(``demod.q_rate_log2``, 3). The Q arm uses the imaginary parts q_k of the
I-rate integrals on ``sym_o``, with the boundaries of the same timing NCO. The
Costas loop places the I data on the real part in TRACK, so q_k then holds
the Q data.

The I symbols of the channel are counted modulo 8 from 0 at the start of the
channel, and symbol k has the position p_k = k mod 2^n. In TRACK each symbol
updates the sum of its position:

.. code-block:: text

   C_p = C_p + floor((q_k q_(k-1) - C_p) / 256)        p = p_k

Successive integrals inside one Q symbol carry the same data and give a
positive mean, and integrals across a Q boundary give a mean of 0. The
offset o is therefore the position with the smallest C_p among positions 0
to 2^n - 1, the lower one on a tie, and is recomputed after every update in
TRACK. The sums are held in COAST and cleared in every other state. o is held
outside TRACK and is 0 after a start. ``status_o[c].q_offset`` is o.

The sums average over 256 updates of each position, so noise does not move
the offset once it has settled. A change of o in TRACK inserts or drops a Q
symbol, and every later Q symbol would then be paired with the wrong data.
With a Q-arm Es/N0 of -4.5 dB per I symbol, as in the line-search case at
60 dB-Hz with Q 10 dB below I at half the I rate, a filter of 64 updates
moved o a few times per second of 256 ksym/s symbols. The sums follow a
change of the true boundary, such as a slip of the I count, with a time
constant of 256 x 2^n I symbols.

A Q symbol starts at each I symbol with p_k = o and ends with the I symbol at
position (o - 1) mod 2^n. Its value is the rounded mean of its I-rate
integrals, floor((sum q_k + 2^(n-1)) / 2^n) for n > 0 and q_k for n = 0, so
it has the scale of ``sym_o.q``. The first Q symbol after a start, and the one
during which o changes, can hold fewer or more I symbols. Each Q symbol is
passed to tg_demod_soft as a ``qsym_t`` record 5 cycles after the ``sym_o`` of
its last I symbol (QarmLatency).

3.6.4.4 Subcarrier Loop
~~~~~~~~~~~~~~~~~~~~~~~

tg_demod_subc recovers a BPSK subcarrier from ``pm_o``. A channel is active when it is enabled, its
modulation is PM and ``demod.subcarrier`` is set. Every active channel has a subcarrier NCO. The
real PM sample is mixed with it into the complex telemetry sample that the symbol synchronizer
integrates (3.6.4.1), and a Costas loop is closed on the symbols of ``sym_o`` that come back. The
lock indicator of channel c is ``status_o[c].sc_lock``.

The ports are listed in the following table.

========= ===== ============================ ===============================================
Port      Dir   Type                         Description
========= ===== ============================ ===============================================
clk_i     in    logic                        ADC sample clock
rst_ni    in    logic                        Asynchronous reset, active low
pm_i      in    pm_sample_t                  PM output, one channel-sample per slot
sel_i     in    logic [4][NumChan]           One-hot copies of ``pm_i.chan`` (3.6.6)
cfg_i     in    chan_cfg_t [NumChan]         Active channel configuration
sym_i     in    sym_iq_t                     Completed symbols of the synchronizer
sym_sel_i in    logic [2][NumChan]           One-hot copies of ``sym_i.chan`` (3.6.6)
tel_o     out   tel_sample_t                 Mixed sample, in-phase arm in re, quadrature arm in im
lock_o    out   logic [NumChan]              Subcarrier lock per channel
========= ===== ============================ ===============================================

**NCO and mixer.** The phase phi of a channel is held in cycles, Q0.32. Each sample of the channel
advances it by ``cfg.demod.sc_freq`` plus bits 47:16 of the frequency integrator f (signed, cycles
per R_CH sample, Q0.48), so the phase stays continuous across every commit. The sample is mixed with
the phase before the advance:

.. code-block:: text

   tel.re = (pm * cos(2 pi phi) + 2^14) >> 15

   tel.im = (-pm * sin(2 pi phi) + 2^14) >> 15

with sine and cosine of the top 18 bits of phi at amplitude 32,767 and both results saturated to 16
bits. A subcarrier d cos(2 pi theta) thus gives symbols proportional to d exp(j 2 pi (theta - phi)).
``tel_o`` is valid exactly 8 cycles (SubcLatency) after ``pm_i``, with the same channel and epoch
flag, in every slot and every mode. An inactive channel keeps phi, f, its filters and its lock at 0,
so its ``tel_o.re`` is the PM sample scaled by 32,767/32,768 and ``tel_o.im`` is 0.

**Errors.** Each symbol of an active channel updates its loop. The arm amplitudes Ia and Qa are
means of abs(I) and abs(Q) with a time constant of 64 symbols. They start as running means and reach
the full constant at symbol 32, so the loop gain is right from the first symbol. A shared sequential
divider refreshes R = floor(1024 * 20861 / floor(Ia)) = 2^27 / (2 pi Ia) per channel every 128
cycles, saturated at 131,071. R saturates below an arm amplitude of 163 LSB, and the loop gain then
falls in proportion to the amplitude. The Costas error and the half-symbol frequency error are:

.. code-block:: text

   e = sign(I) Q R / 2^7, clipped to +-(2^17 - 1)      cycles Q0.20, +-0.125 cycles

   h = sat17(h R / 2^9) for each of h1_i, h1_q, h2_i, h2_q

   d = (h1_i h2_q - h1_q h2_i) / 2^14, clipped to +-20,860

The halves of one symbol carry the same data, so d measures the frequency offset without data or
phase dependence. It equals (4 pi)^-1 times the offset in cycles per symbol times 2^20 for a clean
signal.

**Loop filter.** With r = ``cfg.demod.sym_rate`` bits 27:11 (the symbol rate per sample, 2^21
units), the loop adds Ki e r 2^7 and, in the coarse state, Kf d r 2^7 to f, which saturates at 48
bits. The proportional term is a phase step Kp e, taken once by the channel's next sample. The gains
are in the following table. The damping is 0.707 in every state.

================ ========= ========= ========= ======================
Loop state       Kp        Ki        Kf        Noise bandwidth Bn T
================ ========= ========= ========= ======================
Coarse           2^-3      2^-7      0.0099    0.047
Unlocked         2^-3      2^-7      0         0.047
Locked           2^-5      2^-11     0         0.012
================ ========= ========= ========= ======================

Bn T is per symbol, so the bandwidth scales with the symbol rate (12 Hz locked at 1 ksym/s). The FLL
term Kf is 2^-3 / (4 pi) in the error's scale. sym_rate must be below 2^28 (364 ksym/s), which an
assertion checks.

**Lock.** ``lock_o`` is set when 8 Qa < 5 Ia after at least 127 symbols since the channel became
active, and cleared when 8 Qa > 7 Ia. A locked BPSK channel reads Qa/Ia near 0.18 at an Es/N0 of 10
dB, and an unlocked one near 1. The channel is in the coarse state while unlocked with 8 Qa >= 7 Ia,
as evaluated at its last symbol. The frequency term stops once the arms have separated that far,
because at low Es/N0 its noise would keep the wide loop from locking.

**Timing limits.** The loop reads a channel's state when its symbol arrives and writes it back up to
12 cycles later. Symbols of one channel must be at least 4 cycles apart, which the symbol rates
guarantee (at least 22 samples, 352 cycles, per symbol). The NCO writes a phase 2 cycles after
reading it, against 16 cycles between samples of one channel. Both limits carry assertions.

3.6.4.5 Soft Symbols
~~~~~~~~~~~~~~~~~~~~

tg_demod_soft scales each symbol by a per-channel gain and rounds it to an 8-bit soft value. The
gain holds the soft amplitude of a clean symbol at ``cfg.demod.soft_target`` (T):

.. code-block:: text

   G = floor(T K / S), saturated at 131,071

   soft = clip(round(v G / 2^16), -127, 127)

S is the channel's symbol amplitude from 3.6.4.6. K is 2^16 for BPSK, PM with subcarrier and UQPSK,
and 92,682 (2^16 sqrt 2) for QPSK, whose arms each carry S / sqrt 2. The shared sequential divider
refreshes G every 116 cycles per channel. While S is 0 the gain is at its maximum and every soft
value is +-127.

The values produced per symbol depend on the modulation, as the following table shows.

=============== =============================================== ==========
Modulation      Values, in order                                 q_branch
=============== =============================================== ==========
PM, subcarrier  ``sym_i.i``                                      0
BPSK            ``sym_i.i``                                      0
QPSK            ``sym_i.i``, then ``sym_i.q``                    0, 1
UQPSK           ``sym_i.i``, and the Q symbol of 3.6.4.3         0, 1
=============== =============================================== ==========

PM without a subcarrier and disabled channels produce none. UQPSK applies the same gain to both
arms, so each soft value is proportional to its arm's amplitude. Values wait in a queue of four
entries, which takes up to three per cycle in the order of the table, and ``soft_o`` carries at most
one per cycle. A value whose queue was empty leaves on ``soft_o`` 6 cycles after its symbol, so the
QPSK Q value follows one cycle after the I value.

3.6.4.6 Symbol SNR
~~~~~~~~~~~~~~~~~~

tg_demod_snr keeps two slow means per channel over the symbols y = I + jQ. M2 is the mean of
abs(y)^2 (Q32.12, LSB^2) and M4 is the mean of abs(y)^4 / 2^16. Each symbol updates both with

.. code-block:: text

   M = M + floor((x - M) 2^-k), k = min(12, bit length of n)

where n counts the channel's symbols since the last restart and stops at 4096. The first symbol
after a restart is loaded exactly (k = 0), and the following ones form a running mean whose shift
grows by one step per doubling of n. From symbol 2048 on the filter constant is 2^-12 with a time
constant of 4096 symbols, which the spread of the estimate at low Es/N0 needs.

A sequential unit, shared by the channels in turn (75 cycles each, 300 cycles per round), forms

.. code-block:: text

   m = min(floor(M2 / 2^8), 2^23 - 1)

   P = floor(sqrt(max(0, 2 m^2 - M4)))

   S = floor(sqrt(256 P))

in which m and P are in units of 256 LSB^2, and M4 is in the scale of m^2. For constant-envelope PSK
in Gaussian noise 2 M2^2 - M4 equals the fourth power of the symbol amplitude, so P estimates S^2
and m - P the noise power, both without bias down to the amplitudes given below. ``amp_o[c]`` is S
in the scale of ``sym_iq_t.i``. It serves the soft gain, the normalization of every
suppressed-carrier discriminator and FLL in tg_cloop, and fade detection in tg_sup.

**Restarts.** With the full filter a step in amplitude or noise takes 18,900 symbols to settle to 1%
(18.9 s at 1 ksym/s), so the means start again at each event that changes the amplitude of the
symbols. The events are listed in the following table.

==========================================  ====================================================
Event                                       Restart
==========================================  ====================================================
channel enabled                             n = 0, means cleared
first symbol with ``timing_lock`` set       at that symbol, because the symbols before timing
after one whose flag was clear              lock are not constant-envelope
``state_i[c]`` enters PULL_IN               n = 0 at once, the next symbol restarts, S = 0
                                            (template or line detection, return from COAST,
                                            false lock)
``state_i[c]`` enters COAST                 as for PULL_IN (fade)
==========================================  ====================================================

``amp_o[c]`` and the powers and ready flag of the SNR are published only once the means have taken
16 symbols since the restart. Until then they keep their values, except that an entry to PULL_IN or
COAST sets ``amp_o[c]`` to 0 in the cycle after the state changes. The loops of tg_cloop then make
no update on an amplitude from before the event (a symbol with S = 0 gives zero terms), and the
return test of tg_sup fails until the new S is published.

At an Es/N0 of 5 dB or more, a symbol amplitude of at least 256 LSB and with timing lock held, S is
within 20 % of the amplitude of the symbols 128 symbols after a restart, in at least 999 of 1000
restarts (0.81 to 1.14 of it at 5 dB and 0.94 to 1.06 at 12 dB, ``make demod-gear-model``). At
1 ksym/s this is 128 ms after the detection or the fade, and at 256 ksym/s 0.5 ms. The spread then
falls as the running mean grows.

M4 has no fraction bits, so for small symbols its steps of floor((x - M) 2^-k) stay at 0 or -1 once
x / 2^k is below one, and M4 then reads low. S is unbiased with the full filter down to about
181 LSB and reads high below it, by a factor of 1.08 at 128 LSB, 1.33 at 76 LSB and 1.24 at 34 LSB
at 5 dB Es/N0 (``make demod-gear-model``). At 1 ksym/s and 35 dB-Hz the symbol amplitude is about
34 LSB, so the SNR reads high and the gains normalized by S are low there once the shift exceeds
about 8. At that amplitude and 5 dB, S reads 1.03 to 1.32 of the amplitude 128 symbols after a
restart.

Before timing lock, a symbol that spans a transition of random data at a timing error of tau
symbols has abs(1 - 2 tau) times the amplitude of the others, so S^2 estimates abs(1 - 2 tau) times
the squared amplitude. This is also the mean product of the two halves of a symbol, so the
half-symbol FLL of tg_cloop keeps its gain while timing is acquired.

The symbol SNR is Es/N0 = P / (m - P). At the epoch of channel c (``epoch_i`` with ``epoch_chan_i``
= c, the epoch flag delayed to the timing of ``sym_o``), it is converted to dB as the difference of
two logarithms of the block power converter of tg_front (leading one and a 64-entry table, each
within 0.035 dB), and ``snr_o`` carries it in Q8.8 dB 9 cycles later. The value is saturated to the
Q8.8 range, P = 0 gives -128 dB and m - P <= 0 gives the maximum. An SNR is emitted only when the
channel is enabled, has completed at least one symbol since its previous epoch, and the sequential
unit has published its powers since the channel was enabled. A symbol in the epoch's own cycle ended
before the epoch, so it counts to the epoch that ends. A disabled channel clears its means, counts
and results.

A symbol is read 7 cycles after it arrives and written back 3 cycles later, so the symbols of one
channel must be at least 4 cycles apart. An assertion checks it.

The flag of channel c's sample of index E arrives at tg_demod_snr in cycle
E + L_CS + 4c + 30, together with any symbol that ends in that sample.

3.6.4.7 Status
~~~~~~~~~~~~~~

``status_o[c]`` is a level. The following table lists its fields.

============  ===============================================  ==========
Field         Source                                           Section
============  ===============================================  ==========
timing_lock   lock indicator of the synchronizer               3.6.4.2
sc_lock       tg_demod_subc                                    3.6.4.4
amp           tg_demod_snr, amplitude S in the scale of i      3.6.4.6
q_offset      Q-arm offset o                                   3.6.4.3
============  ===============================================  ==========

3.6.5 Reset
-----------

A reset sets every residual phase, block sum and block count to 0 and holds
every output valid low. The rotation pipeline carries no state across
samples other than the residual phase, so the first ``pm_o`` sample after
reset is a rotation by 0.

A reset also clears every state of the symbol path (timing phases, integrals,
loop integrators, filters, lock indicators, Q-arm sums and offsets) and the
rate table of the synchronizer. After reset a channel starts as 3.6.4.2
describes once the divider has served it, within 90 cycles.

The subcarrier loop, the soft-symbol gain and the SNR unit lose every phase, integrator, filter,
lock flag, queue entry, mean and result on reset, and ``soft_o`` and ``snr_o`` are held invalid.

3.6.6 Schedule and Resources
----------------------------

The rotation, the subcarrier NCO and mixer and the integrate-and-dump take one
channel-sample per 4-cycle slot in a fixed pipeline. The loops that follow
(residual phase, subcarrier Costas, Gardner timing, Q arm, soft gain and SNR)
take one symbol or block sum at a time in a fixed pipeline, and symbols of one
channel are at least 4 cycles apart. Every stage holds at most one multiplier
of up to 18 x 18 bits or one adder of up to 48 bits between registers.
Per-channel state is written through per-channel enables. The following table
gives the multipliers of each block.

============================ ============================================ ===========
Block                        Products                                     Multipliers
============================ ============================================ ===========
rotation                     re and im by cos and sin, and tg_sincos      4 + 3
residual-phase loop          CORDIC magnitude, high and low halves        2
subcarrier loop              mixer and tg_sincos, Costas error, four      2 + 3 + 9
                             normalized halves, two cross products, two
                             rate products
subcarrier reciprocal        scale of the shared sequential divider       1
integrate-and-dump           boundary fraction, split of re and im        3
Gardner detector and loop    m d, y y and m m (re and im), rate product   7
Q arm                        q_k q_(k-1)                                  1
soft symbols                 gain product, and the scale of the gain      2
                             divider
symbol SNR                   i i and q q, and the square of abs(y)^2 from 5
                             three half products
============================ ============================================ ===========

The unit holds 42 multipliers. The following table gives the state of each
block as flip-flops of the synthesized netlist (``make synth UNIT=tg_demod``).

=============================================== ==========
Block                                           Flip-flops
=============================================== ==========
symbol synchronizer (divider, dump and loop)    5,282
subcarrier loop                                 3,035
Q arm                                           2,668
symbol SNR                                      2,487
residual-phase loop                             1,795
soft symbols                                    395
rotation, telemetry input and epoch delay       1,379
total                                           17,041
=============================================== ==========

A register that selects a channel's state for
more than about 64 loads is held in copies, one per group of loads, which
synthesis keeps apart. The copies are loaded in the same cycle as the
register they follow, so no latency changes. The following table lists them.

=================================== ====== ==========================================
Register                            Copies Loads of each copy
=================================== ====== ==========================================
channel of ``pm_o``                 5      one-hot, the block sums of the residual
                                           loop, or one of the four NCO operands of
                                           the subcarrier loop
channel of ``sym_o``                4      one-hot, the previous halves or the
                                           previous symbol of the Gardner detector,
                                           or the reciprocal and rate or the arm
                                           amplitudes of the subcarrier loop
channel of the lock stage           3      lock filters D and Q, loop integrator
Q-arm channel and position          1      one-hot over the 32 sums, the sum to
                                           update
CORDIC direction, per stage         3      x, y or z adder of the next stage
subcarrier arm-filter shift         2      one-hot, in-phase or quadrature arm
multiplier operands                 1 each every product that shares an operand
                                           reads it from a register of its own
=================================== ====== ==========================================

Every read of per-channel state through a one-hot select is one AND-OR level
over the entries, written once in the math package (``pick_hot``) for both
units. The Q arm reads the sum to update in the same cycle as the channel's
eight sums, so the step subtracts registered operands. The SNR unit forms the
square of the mean by shift and add, and gates each addend a cycle ahead of
its sum, so the adder alone feeds the mean square register.

The word of the timing NCO increment is read one stage before the increment
is formed. A new word clears the channel's run flag in the cycle in which it
appears, and the increment written in that cycle is then the reset value
either way, so the increments are unchanged.

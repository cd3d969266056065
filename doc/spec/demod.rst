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
that state.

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
word is committed. A running channel keeps its increment until its next
symbol, and the new word applies from then on.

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

**Boundary split.** The channel-stream sample of index n integrates the signal
over the ADC interval (n - 16, n]. In a sample with a boundary, the fraction
of the sample after the boundary is taken from the wrapped phase psi':

.. code-block:: text

   x = floor(psi' / 2^(L + 2)) mod 2^17
   f = min(2^16 - 1, floor(x * R / 2^16))       Q0.16, about psi' / inc

The nominal word stands in for inc, so f ignores r (at most 1e-3 of inc). The
sample s (re and im alike) is split as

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
   g_k = sat18(floor(e_k * 2^16 / 2^lambda))      lambda = leading one of P_(k-1)

where sat18 limits to +-(2^17 - 1). g_k / 2^16 is 2 tau A^2 / 2^lambda for a
timing error of tau symbols at high SNR, so the detector gain lies between 2
and 4 per symbol. g_k is taken as 0 for the first 16 symbols after the
channel starts, while P settles.

**Loop filter.** The loop is second order and updates once per symbol. The
proportional term is a rate offset for the next symbol, and the integral term
a lasting rate offset:

.. code-block:: text

   p_k = g_k * M
   I_k = clamp(I_(k-1) + floor(p_k 2^16 / 2^(31 + b - L)), -W 2^7, W 2^7)
   r   = I_k + floor(p_k 2^16 / 2^(31 + a - L))

The gains follow the lock indicator as it stood before symbol k, as the
following table shows. The loop constants are K1 = Kd 2^-a and K2 = Kd 2^-b
per symbol, with a detector gain Kd near 2.8.

==============  =====  =====  =========  ==========  ===============
Lock indicator  a      b      K1         Damping     B_L T (symbol)
==============  =====  =====  =========  ==========  ===============
clear           5      10     0.088      0.84        0.030
set             7      14     0.022      0.84        0.0075
==============  =====  =====  =========  ==========  ===============

The clamp lets the integral follow a symbol-clock offset of up to 2^-10
(9.8e-4) of the nominal rate, well beyond the plant's 1.2e-4. The new
increment applies to the channel's samples that reach the synchronizer input
11 or more cycles after the symbol appears on ``sym_o``.

**Lock indicator.** Two slow filters compare the energy of the symbol
integrals with that of the integrals across the boundaries:

.. code-block:: text

   D_k = D_(k-1) + floor(((|y_k|^2 - |m_k|^2) - D_(k-1)) / 128)
   Q_k = Q_(k-1) + floor((|y_k|^2 - Q_(k-1)) / 128)

In timing lock D/Q is near 1/2 at high SNR (Es/N0 / (2 (Es/N0 + 1)) in
general), and near 0 without lock. The indicator is set when D_k > floor(Q_k /
8) and cleared when D_k < floor(Q_k / 16). It stays clear for the first 127
symbols after the channel starts, so the earliest symbol that can set it is
the 128th. The indicator is ``status_o[c].timing_lock`` from 8 cycles after
the ``sym_o`` of the symbol that changed it, and ``sym_o.timing_lock`` is its
value before that symbol.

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

   C_p = C_p + floor((q_k q_(k-1) - C_p) / 64)         p = p_k

Successive integrals inside one Q symbol carry the same data and give a
positive mean, and integrals across a Q boundary give a mean of 0. The
offset o is therefore the position with the smallest C_p among positions 0
to 2^n - 1, the lower one on a tie, and is recomputed after every update in
TRACK. The sums are held in COAST and cleared in every other state. o is held
outside TRACK and is 0 after a start. ``status_o[c].q_offset`` is o.

A Q symbol starts at each I symbol with p_k = o and ends with the I symbol at
position (o - 1) mod 2^n. Its value is the rounded mean of its I-rate
integrals, floor((sum q_k + 2^(n-1)) / 2^n) for n > 0 and q_k for n = 0, so
it has the scale of ``sym_o.q``. The first Q symbol after a start, and the one
during which o changes, can hold fewer or more I symbols. Each Q symbol is
presented on ``qsym_t`` to tg_demod_soft 3 cycles after the ``sym_o`` of its
last I symbol (QarmLatency).

3.6.4.4 Subcarrier Loop
~~~~~~~~~~~~~~~~~~~~~~~

tg_demod_subc recovers a BPSK subcarrier from ``pm_o`` in PM with
``demod.subcarrier`` set. It delivers the subcarrier-mixed samples on
``tel_o`` SubcLatency cycles after ``pm_o``, one channel-sample per slot, and
its lock indicator per channel, which is ``status_o[c].sc_lock``. It also
receives ``sym_o``.

3.6.4.5 Soft Symbols
~~~~~~~~~~~~~~~~~~~~

tg_demod_soft takes ``sym_o``, the Q symbols of 3.6.4.3 and the symbol
amplitude of 3.6.4.6, applies a per-channel digital gain towards
``demod.soft_target`` and drives ``soft_o``.

3.6.4.6 Symbol SNR
~~~~~~~~~~~~~~~~~~

tg_demod_snr forms the symbol moments, the amplitude S and the symbol SNR
from ``sym_o``. It drives ``snr_o`` and the amplitude of each channel, which
is ``status_o[c].amp``. It receives the epoch flag of the channel stream
delayed to the timing of ``sym_o``: the flag of channel c's sample of index
E arrives in cycle E + L_CS + 4c + 30, the cycle in which a symbol ending in
that sample would appear. That symbol ended before the epoch.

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

3.7 tg_rng
==========

tg_rng measures the phase and amplitude of up to five ranging tones per
channel on the PM quadrature stream ``pm_i`` and resolves the range ambiguity
down a programmed chain. Two correlator lanes serve the four channels in their
slots. Lane 0 mixes a sample with tones 0 to 3 on the four cycles of its slot,
one tone per cycle, and lane 1 mixes it with tone 4. Each lane holds the tone
NCOs and epoch accumulators of its tones for every channel, each written
through its own channel and tone enable.

At a channel's epoch flag the five closed sums are copied into a bank of
closed sums, and the channel joins a queue in front of one polar unit. The
polar unit takes one sum every 20 cycles through an iterative CORDIC (one
rotation per cycle) and a serial amplitude divider (one quotient bit per
cycle), so a channel's five tones take 100 cycles. When the last amplitude of
a channel is known, the channel enters the ambiguity chain, which runs its
five steps one after the other on one multiplier in 42 cycles. Each
channel's result then waits until a fixed count of cycles after its flagged
sample, so the latency is the same for every channel, every tone and every
mode, whatever the queue held.

The unit relies on the channel stream carrying at most one sample every 4
cycles and on the flags of one channel being at least 512 cycles apart, so
that at most four channels, one flag each, are in flight at a time.

3.7.1 Ports
-----------

The ports are listed in the following table.

============== ===== ======================== ===========================================
Port           Dir   Type                     Description
============== ===== ======================== ===========================================
clk_i          in    logic                    ADC sample clock
rst_ni         in    logic                    Asynchronous reset, active low
pm_i           in    pm_sample_t              PM quadrature stream from tg_demod
cfg_i          in    chan_cfg_t [NumChan]     Active channel configuration
loop_i         in    loop_status_t [NumChan]  Loop status, for Doppler aiding
epoch_time_i   in    logic [63:0]             ADC index E of the latest epoch
result_o       out   rng_result_t             One result per channel per epoch flag
============== ===== ======================== ===========================================

3.7.2 Tone NCO and Doppler Aiding
---------------------------------

Tone k of channel c has a 32-bit phase accumulator p (cycles, Q0.32). It
advances by the aided frequency w on every ``pm_i`` sample of the channel,
p[n+1] = p[n] + w mod 2^32, whether the tone is enabled or not. Only reset
writes it, so it is continuous across every commit.

The aided frequency adds the carrier Doppler, scaled by the tone's aiding
ratio, to the programmed tone frequency:

    w = freq_k + a

    a = -((sat44(loop_i.freq - nominal * 2^8) * aid_k) >> 45)

``freq_k`` is ``cfg_i.tone.freq[k]`` (cycles per R_CH sample, Q0.32),
``aid_k`` is ``cfg_i.tone.aid[k]`` (unsigned Q0.32) and ``nominal`` is the
channel's nominal NCO word. Both ``loop_i.freq`` and ``nominal`` are signed,
and a channel whose carrier lies at a negative baseband frequency has a
negative nominal word. sat44 clips to the signed 44-bit range (about
±1.46 MHz) and ``>>`` shifts arithmetically. One loop frequency unit is
fs / 2^49 Hz and one tone frequency unit is fs / 2^36 Hz, hence the shift of
45 = 32 + 13. The minus sign undoes the spectral inversion of the bandpass
sampling: a carrier Doppler of +x Hz at IF lowers the loop frequency by x Hz,
and the tone frequency rises by aid_k * x Hz. The 20 aided frequencies are
recomputed in turn from the current loop status on one 18 x 18 multiplier,
which forms the product from 15-bit digits in nine cycles, so each frequency
is refreshed every 180 cycles.

3.7.3 Correlation
-----------------

For each sample n the lane takes sine and cosine of the top 18 bits of p[n]
(amplitude 32,767) and forms

    u[n] = (pm[n] * cos(2 pi p[n]) + 2^14) >> 15

    v[n] = -((pm[n] * sin(2 pi p[n]) + 2^14) >> 15)

and adds them into the accumulators of the channel, C = sum (u + j v). The
sample that carries the epoch flag closes the sum of the samples before it and
is the first sample of the next sum. The number of samples L in the closed
sum is counted per channel (saturating at 2^24 - 1). The accumulators are 41
bits, enough for an epoch of 2^23 channel samples (1.44 s). Longer epochs
(an epoch step above 2^27 cycles) are not supported.

3.7.4 Tone Phase, Amplitude and Presence
----------------------------------------

The closed sum C goes to the CORDIC, which returns angle(C) in cycles (Q0.32)
and abs(C). Both components are first shifted right by the same number of bits
(0 to 9) so that they fit the 32-bit CORDIC input, which leaves the angle
unchanged and keeps 31 significant bits of the magnitude. The following table
gives the results of tone k at the flag of the epoch E.

=========== ============================================================ ==============
Result      Value                                                        Format
=========== ============================================================ ==============
phase       theta = angle(C) + p[n_E] + 3/4 mod 1                        cycles Q0.32
amplitude   A = min(65535, floor(2 * abs(C) / L)), 0 when L = 0          pm_i LSB
present     tone enabled and A >= ``amp_thr[k]``
=========== ============================================================ ==============

p[n_E] is the tone NCO phase used for the flagged sample. A tone that appears
on ``pm_i`` as a * cos(2 pi x[n]) reads A = a (less 1 part in 32,768) and
theta = x[n_E] - 1/4 if the NCO frequency matches the tone. The quarter cycle
makes theta the phase of the tone in the IF signal's phase modulation: the IF
carries m sin(2 pi theta), bandpass sampling conjugates it, and the rotated
quadrature output is then -A_c sin(m sin(2 pi theta)), whose fundamental is
a cosine a quarter cycle later. A tone NCO that is off by delta cycles per
sample biases theta by about delta * L / 2, so the aiding ratio must match the
ratio of the tone to the carrier.

Phase and amplitude are reported for all five tones, enabled or not.

3.7.5 Uplink Reference and Range Phase
--------------------------------------

The phase of the transmitted tone k is programmed as a phase ``ref_phase[k]``
(cycles Q0.32) at the ADC index ``ref_time`` and a frequency ``ref_freq[k]``
(cycles per ADC sample, Q0.48). It is evaluated at the epoch E:

    r_k = ref_phase[k] + ((((E - ref_time) mod 2^48) * ref_freq[k]) mod 2^48) >> 16

all modulo 2^32. The range phase of tone k is psi_k = r_k - theta_k mod 2^32.
For a spacecraft at fixed two-way delay tau (ADC samples),
psi_k = f_k * (tau + D), where f_k is the uplink tone frequency in cycles per
ADC sample and D is the receiver group delay of section 3.7.7. The range phase
is therefore the same at every epoch and for every epoch rate. The reference
values are computed once per epoch, when ``epoch_time_i`` changes, tone by
tone over the four channels on one multiplier, six cycles each. The value of
tone k of channel c is ready 12 + 6 (4k + c) cycles after the change, the last
one after 126 cycles. ``ref_time`` is registered on entry, so a new value is
used from the cycle after it is applied. Each value is written into the range phase register of
its tone, from which the tone phase theta_k is subtracted when it is known.
That happens at least 90 + 20k cycles after the change, because the flagged
samples reach ``pm_i`` at least 51 cycles after the epoch, and an assertion
checks that the reference was written first. ``epoch_time_i`` must change
once in every epoch, before the flagged samples of that epoch arrive, which
the epoch scheduler of tg_meas does.

3.7.6 Ambiguity Resolution
--------------------------

The chain has five steps, taken in index order. Step i is active when bit i
of ``chain_en`` and ``chain[i].enable`` are both set. Its effective phase is
psi of ``tone_a``, or psi of ``tone_a`` minus psi of ``tone_b`` (modulo 1)
when ``diff`` is set. Its effective frequency must be ``ratio`` times that of
the previous active step, and the ratio must be an integer from 1 to 255.

The resolved phase R is held as unsigned Q16.32 cycles. The first active step
sets R to its effective phase. Each later active step with effective phase phi
and ratio n does the following, all modulo 2^48.

====== ========================================= =========================================
Step   Value                                     Meaning
====== ========================================= =========================================
1      q = n * R                                 coarse estimate in this step's cycles
2      d = q - phi                               coarse minus fine
3      e = d[31:0] as signed Q0.32               residual, -1/2 <= e < 1/2
4      R = q - e                                 fine phase with the coarse integer cycles
====== ========================================= =========================================

The step is inconsistent when abs(e) > ``consist_thr`` / 2^16. The result is
ambiguous when any of the following holds, and then the range field is 0.

* No step is active.
* An active step uses a tone that is not present, or a tone index above 4.
* A later active step has ratio 0.
* An active step is inconsistent.

Otherwise the range field is R, in cycles of the last active step's effective
frequency. The product of the ratios must stay below 2^16 so that R does not
wrap.

The chain copies ``chain_en``, ``chain`` and ``consist_thr`` of the channel
when the channel enters it, and every step reads the copy, so a commit that
lands while the channel is in the chain applies from the next epoch. The
channel enters 138 cycles after its flagged sample on ``pm_i`` when the
queue is empty and at most 438 cycles after it with three channels ahead. Tone
presence is checked after the last step.

3.7.7 Latency and Group Delay
-----------------------------

The following table gives the fixed latencies of the tone path. They hold in
every mode. L_CS is the latency of tg_chan from ADC index to channel-stream
sample (section 3.2.5, 43 cycles with the default front latency).

===================================================== ==================
Path                                                  Cycles
===================================================== ==================
flagged sample on ``pm_i`` to ``result_o.valid``      512
flagged sample on ``cs_i`` of tg_demod to result      520
epoch E to ``result_o.valid`` of channel c            L_CS + 520 + 4c
===================================================== ==================

The latency is set by the worst case of three channels ahead in the queue,
which delays a channel by up to 300 cycles. Its chain result is then ready at
most 480 cycles after its flag (468 cycles when the four channels flag in
consecutive slots). Every result is held until 512 cycles after its flagged
sample, and an assertion checks this count against a separate time stamp
taken at the flag.

The reported phase refers to the flagged sample itself, so the pipeline
latency does not enter it. tg_demod and tg_rng delay the flag and the samples
alike and add no filtering, so the group delay from the ADC port to the
reported tone phase is that of tg_front and tg_chan alone. With the index
conventions of sections 3.1.5 and 3.2.4 the flagged sample of ADC index E
represents the ADC input at index E - 52, so theta_k is the tone phase of the
ADC input at sample E - 52 (557 ns before E). This delay is the same in every
mode and at every frequency, which is what the constant group delay of the
ranging use case relies on. It appears in the range as the constant D = 52 of
section 3.7.5.

3.7.8 Result
------------

One result leaves for every channel at every flagged sample, whether the
channel is enabled or not, in the order in which the flags arrived. The fields
of ``result_o`` are given in the following table.

=============== =====================================================
Field           Meaning
=============== =====================================================
valid           one-cycle strobe
chan            channel
present         present bit of each tone
phase           theta of each tone
amplitude       A of each tone
ambiguous       range not resolved
range           R, or 0 when ambiguous
=============== =====================================================

3.7.9 Reset
-----------

A reset clears the tone NCOs, accumulators, sample counts, aided
frequencies, the channel queue and the release counters. Each aided frequency
stays 0 until its first computation after reset, at most 192 cycles after
reset is released. ``result_o.valid`` is low during reset. The first sum
after reset runs from the first sample after reset to the first flag.

3.7.10 Schedule and Resources
-----------------------------

Every stage of the unit holds at most one multiplier of up to 18 x 18 bits or
one adder of up to 48 bits between registers. Per-channel state is written
through per-channel enables, and where one register would select for more
than about 64 loads it is held in copies, one per group of loads, which
synthesis keeps apart. The following table gives the schedule and the
multipliers of each block.

================== ============================================== ===========
Block              Schedule                                       Multipliers
================== ============================================== ===========
correlator lane    one tone per cycle, lane 0 tones 0 to 3 and    2 + 3 each
                   lane 1 tone 4, in the slot of the sample
polar unit         one closed sum every 20 cycles, one CORDIC     1
                   rotation and one quotient bit per cycle
ambiguity chain    five steps of 8 cycles after 2 entry cycles,   1
                   42 cycles per channel
Doppler aiding     one aided frequency every 9 cycles, 180 cycles 1
                   per round of 20
uplink reference   one tone of one channel every 6 cycles, 126    1
                   cycles per epoch
================== ============================================== ===========

The lane figure counts the two mixer products and the three products of its
sine and cosine generator, so the unit holds 14 multipliers. The following
table gives the state of each block as flip-flops of the synthesized netlist
(``make synth UNIT=tg_rng``).

================================= ===========
Block                             Flip-flops
================================= ===========
correlator lanes, both            4,050
polar unit with its queue         2,558
Doppler aiding                    1,032
uplink reference                  429
ambiguity chain                   481
sample counts and held results    2,567
total                             11,117
================================= ===========

The following table lists the select registers that are held in copies.

=============================== ========== ===================================
Register                        Copies     Loads of each copy
=============================== ========== ===================================
channel of the ambiguity chain  6          phase select of one tone, or the
                                           presence flags
CORDIC shift, per operand       3          one third of the shifter, one-hot
CORDIC sign fill, per operand   1          top 16 bits of the shifter
=============================== ========== ===================================

The CORDIC holds the shift of each rotation one-hot, so every shifter is one
AND-OR level with a select of its own slice. The bits that an arithmetic
shift fills with the sign are taken from a mask register of the top 16 bits,
which grows by one bit per rotation, so the sign bit of an operand drives
one gate per filled bit. The uplink reference detects a new epoch time as it
enters the unit, one cycle ahead of the sequencer, and in the same cycle
picks the reference time of the next load from the port (channel 0 for a new
epoch, else the next channel), so the subtraction of the elapsed time starts
at a register.

==========================================
Tregaron-TTC Receiver Core Specification
==========================================

.. sectnum::
   :depth: 3

Design
======

Tregaron-TTC is a four-channel digital TT&C receiver. It acquires and tracks
residual-carrier PM and suppressed-carrier BPSK, QPSK and UQPSK downlinks with
up to ±250 kHz of Doppler offset at 10 kHz/s, down to 35 dB-Hz. It measures
ranging-tone phase and Doppler with constant group delay, and it streams soft
symbols and measurement records over AXI4-Stream. Software programs it through
an APB4 slave.

The block runs in one clock domain, the ADC sample clock fs = 280/3 MHz
(93.333 MHz, period 10.714 ns). The 60 to 80 MHz IF band is bandpass sampled in
the second Nyquist zone, so it appears around fs/4 with its spectrum inverted.
A carrier at IF frequency f_IF appears at complex baseband frequency
f_BB = 3fs/4 - f_IF = 70 MHz - f_IF. The sampling scheme follows *Design of a
Digital IF Receiver and its Hardware Implementation* (NUDT thesis, 2004),
section 3.1.

The datapath is time-shared. One front end serves all channels. The channel
unit mixes and filters the four channels down to a common channel rate, after
which every unit processes the channels in turn in fixed slots. Nothing in the
signal path stalls. Backpressure exists only at the AXI4-Stream output, where a
FIFO absorbs it.

The following diagram shows the units and the main streams between them.

::

   adc ──► tg_front ──► tg_chan ──┬─ channel stream (R_CH) ──► tg_demod ─► tg_rng ──┐
     ▲       │ AGC        ▲ NCO   ├─ acquisition branch (R_ACQ) ─► tg_acq           │
   dac ◄─────┘            │       └─ loop branch (R_LOOP) ────► tg_cloop            ▼
                          └──── NCO frequency words ◄──── tg_cloop ◄──► tg_sup   tg_meas ─► dds
   pps ───────────────────────────────────────────────────────────────────────► tg_meas
   APB4 ◄──► tg_csr (shadow and active sets, interrupts) ──► every unit
   records (measurement, soft symbol, event) ──► tg_out ──► AXI4-Stream

tg_core groups tg_acq, tg_cloop, tg_sup, tg_demod, tg_rng and tg_meas, so that
the channel back end can be simulated alone at channel rate. tg_top holds the
reset synchronizer, tg_front, tg_chan, tg_core, tg_csr and tg_out.

Rates and Time Sharing
======================

All rates are fixed fractions of fs. The decimators free-run from reset with a
fixed phase, so every sample at every rate corresponds to a known ADC sample
index, and every channel's samples at one rate share the same instants.

The ADC sample index is the value of the 64-bit sample counter in tg_meas.
Edge 0 is the first rising edge of clk_i at which the internal reset is high,
and cycle n is the clock period that follows edge n. ADC sample n is the word
that the port register takes at edge n, and the counter reads n in cycle n.

The following table gives each rate and how the hardware is shared at it.

======== ================ ============= ==================================================
Name     Rate             Value         Sharing
======== ================ ============= ==================================================
fs       ADC, real        93.333 MS/s   one sample per cycle
R_BB     fs/2, complex    46.667 MS/s   front output, two mixer lanes of two channels each
R_CH     fs/16, complex   5.8333 MS/s   channel stream, one channel-sample every 4 cycles
R_ACQ    fs/128, complex  729.17 kS/s   acquisition branch, FFT bin 178.03 Hz
R_LOOP   fs/1024, complex 91.146 kS/s   loop tick, one channel update every 256 cycles
======== ================ ============= ==================================================

A 4096-point frame at R_ACQ lasts 5.617 ms. A loop-branch sample of channel c
is that channel's loop tick. The loop engine, the supervisor and the commit of
the channel's register set all act on it.

Numeric Units
=============

The units below are shared by every interface inside the block and by the
registers. tg_pkg holds the widths.

================== ========= ================================================================
Quantity           Width     Unit
================== ========= ================================================================
NCO word           40, s     cycles per R_BB sample, Q0.40 (LSB (fs/2)/2^40 = 42.44 uHz)
NCO phase          40, u     cycles, Q0.40
Carrier phase      48, u     integrated cycles, Q32.16
Frequency          48, s     NCO LSB, Q40.8 (NCO word = bits 47:8)
Rate               32, s     frequency LSB per loop tick (1024 ADC cycles)
Tone NCO word      32, u     cycles per R_CH sample, Q0.32
Tone phase         32, u     cycles, Q0.32
Uplink tone        48, u     cycles per ADC sample, Q0.48
Time               64, u     ADC sample index
Programmed times   20, u     loop ticks of the channel (10.971 us)
================== ========= ================================================================

The mixer multiplies by exp(-j2π·phase), so a carrier at baseband frequency f
appears at f - f_NCO in the channel stream. A tone NCO word w corresponds to an
offset of exactly w/2^17 FFT bins.

Units
=====

Each unit is specified in its own section.

.. include:: spec/front.rst
.. include:: spec/chan.rst
.. include:: spec/acq.rst
.. include:: spec/cloop.rst
.. include:: spec/sup.rst
.. include:: spec/demod.rst
.. include:: spec/rng.rst
.. include:: spec/meas.rst
.. include:: spec/csr.rst
.. include:: spec/out.rst

Configuration, Modes and Commits
================================

Each channel's active set holds the enable, the modulation (PM, BPSK, QPSK,
UQPSK), the nominal frequency, the acquisition parameters, the loop parameters,
the telemetry parameters and the tone set (tg_pkg chan_cfg_t). Software writes
the shadow set and commits it. The register map and the commit rules are given
in the interface specification.

A commit never writes NCO phase. A commit that changes bandwidth, tone set or
telemetry parameters keeps the channel in its state and lock, with narrowing
stepped as tg_cloop specifies. A commit that changes the carrier modulation
changes only the discriminator. In TRACK it switches between PLL and Costas on
one tick and keeps the integrators, and in other states it causes no state
change. The normal loss-of-lock rules then apply. A commit on one channel never
disturbs another.

The rms modulation index of a tone set is sqrt(Σ m_i²/2), where m_i is the peak
index of tone i. Two equal tones totalling 1.8 rad rms therefore have 1.8 rad
peak each, and the carrier is then 18.7 dB below the total power, weaker than
the first-order sidebands and the two-tone cross-products.

Timing Reference and Fixed Latency
==================================

tg_meas raises each epoch at an R_CH frame boundary. tg_chan attaches an epoch
flag to the first channel-stream sample of the new epoch on every channel. The
flag rides with the samples through tg_demod and tg_rng, and every per-epoch
accumulation closes on it. The latency from an ADC sample to the
channel-stream sample, and on to the tone correlator, is one fixed cycle count
in every mode. The unit sections give each part of it. The record timestamp is
the ADC index of the epoch.

Group delay is constant across the band because every filter is linear phase
and no mode changes a pipeline.

Memories
========

The following table lists the memories over 4,096 bits. Each sits behind the
RAM wrapper tg_ram_sp, which has a behavioral model for simulation and maps to
IHP SG13G2 SRAM macros when TG_IHP_SRAM is defined. Smaller arrays are flops.

================== ============== ==========================================
Memory             Size           Macro
================== ============== ==========================================
Capture bank A, B  2 x 4096 x 32  2 x RM_IHPSG13_1P_4096x16_c3_bm_bist each
Periodogram        4096 x 32      2 x RM_IHPSG13_1P_4096x16_c3_bm_bist
Output FIFO        2048 x 64      RM_IHPSG13_1P_2048x64_c2_bm_bist
================== ============== ==========================================

The wrapper ties the BIST port inactive (A_BIST_EN, A_BIST_MEN, A_BIST_WEN,
A_BIST_REN and A_BIST_CLK low), the bit mask high and A_DLY high, as the macro
datasheet recommends. The macro's clock-to-output is about 9 ns at the slow
corner, so the wrapper registers the read data. Read data appears two cycles
after the read request.

Errors and Reset
================

The following table gives the response to each error.

============================================== ================================================
Condition                                      Response
============================================== ================================================
ADC overrange                                  data saturates, clip counters count, AGC steps down
Arithmetic overflow                            saturation in every integrator and output
FIFO full                                      whole record dropped, overflow counter counts
APB unmapped or illegal access                 PSLVERR, no state change
PPS missing or early                           status flag and event, epochs free-run
Acquisition time-out, loss of lock,            event record, interrupt status, supervisor
false lock, cycle slip                         action
============================================== ================================================

rst_ni is asserted asynchronously and released through a two-stage reset
synchronizer. The block has one clock domain and one reset. During reset and
for the two release cycles PREADY and TVALID are low and the ADC input is
ignored. Every register that holds control state has a reset value, and
nothing relies on initial values. Each channel's enable bit acts as a soft
reset of that channel's state.

Budgets
=======

The following table lists the budgets that bind the design.

=============================== ===============================================================
Budget                          Figure
=============================== ===============================================================
Clock                           10.714 ns at the slow corner, one multiplier up to 18 x 18 or
                                one adder up to 48 bits per stage, registered in and out
Cycles per channel-sample       4
Cycles per channel loop update  256
FFT per frame with periodogram  within 5.617 ms, budget 0.7 ms
Loop delay                      at most two ticks (21.9 us) from NCO update to discriminator
Output FIFO                     at least 5 ms at the maximum aggregate record rate
=============================== ===============================================================

.. include:: spec/common.rst

References
==========

The following documents supply the algorithms that the design carries forward.
Their thresholds, bandwidths and sizes are not used.

* *Design of a Digital IF Receiver and its Hardware Implementation*, master's
  thesis, National University of Defense Technology, 2004 (in Chinese).
  Bandpass sampling (3.1), complex-FFT acquisition and sideband false-lock
  protection (3.2), the wide and narrow AFC (3.3), residual-phase rotation for
  tone demodulation (3.4), the cascaded AGC (4.2) and the DDS coherent
  reference (4.3).
* Wang Nuo and Dai Yi-min, *Performance Analysis of UQPSK Carrier Acquisition
  and Tracking Algorithm in Satellite Communications*, Acta Electronica Sinica,
  2004 (in Chinese). The FLL-aided Costas loop (2, 4) and the weighted
  phase-difference frequency estimator (3).

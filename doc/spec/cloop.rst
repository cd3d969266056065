3.4 tg_cloop
============

tg_cloop is the carrier loop engine of the four channels. It is one time-shared datapath that runs the
update of channel c in the 256 cycles after channel c's loop-branch sample (the loop tick, R_LOOP =
fs/1024 = 91.146 kHz, tick period T = 10.971 us). It keeps each channel's integrators, pre-integration
sums, power and lock filters, smoothed frequency and rate, and a short history. It is the only writer of
NCO frequency words. tg_sup selects the mode and issues loads, restores and steps through ``cmd_i``.

3.4.1 Ports
-----------

The following table lists the ports.

=========== ===== ======================== ==========================================================
Port        Dir   Type                     Description
=========== ===== ======================== ==========================================================
clk_i       in    logic                    ADC sample clock
rst_ni      in    logic                    Asynchronous reset, active low
loop_i      in    loop_sample_t            Loop-branch sample, one per channel every 1024 cycles
sym_i       in    sym_iq_t                 Symbol-rate I and Q from tg_demod (COSTAS)
cfg_i       in    chan_cfg_t [NumChan]     Active channel configuration
cmd_i       in    loop_cmd_t [NumChan]     Mode and strobes from tg_sup
time_i      in    logic [63:0]             ADC sample count
nco_o       out   nco_update_t             NCO frequency word, one per channel per tick
status_o    out   loop_status_t [NumChan]  Loop status per channel
=========== ===== ======================== ==========================================================

3.4.2 Units and Formats
-----------------------

Frequencies are held in frequency units of 1/256 NCO LSB, so one unit is fs/2^49 = 1.6579e-7 Hz
(Q40.8 of the NCO word). Rates are held internally with 16 fraction bits, and the rate port fields
carry whole frequency units per tick (1 unit per tick = 0.015112 Hz/s). Every integrator and filter
saturates at its width and never wraps.

The following table gives the internal and reported formats.

======================== ============ ================================================================
Quantity                 Format       Notes
======================== ============ ================================================================
Frequency integrator     s48, Q40.8   NCO LSB; ``status_o.freq``
Rate integrator          s48, Q32.16  frequency units per tick; ``status_o.rate`` is bits 47:16
Discriminator output     s18, Q4.13   radians, saturated to +-16 rad
Block means M8, M32      s18          mean of 8 and of 32 loop-branch samples (arithmetic shift)
Lag products X8, X32     s37          M(k) conj(M(k-1)), complex
NCO word                 s40          ``nco_o.freq`` = bits 47:8 of (frequency + K1 e), floor
lock_metric              s16, Q1.14   phase-lock metric, saturated to [-2, 2)
phase_var                u16, Q4.12   rad^2
phase_dev                s16, Q4.12   cycles, NCO phase against the smoothed prediction (3.4.7)
amplitude                u16          carrier amplitude in loop-branch LSB, saturated at 65535
t_tick                   u64          ``time_i`` in the cycle of the channel's loop sample
======================== ============ ================================================================

3.4.3 Timing
------------

The update of channel c starts in the cycle in which ``loop_i.valid`` is high with ``loop_i.chan`` = c.
``cmd_i[c]`` and ``cfg_i[c]`` are sampled in that cycle, and ``time_i`` is taken as ``t_tick``.
``nco_o`` for channel c is valid for one cycle exactly 64 cycles later. The fields of ``status_o[c]``
change within those 64 cycles and then hold until the next update of c. Updates of different channels never overlap,
so ``nco_o`` carries at most one word every 256 cycles.

The loop delay used for the gain design is the time from ``nco_o`` to the centre of the loop-branch
sample that first sees the new word, in ticks. It is the sum of the engine latency (64 cycles, 0.0625
tick), the NCO update latency of tg_chan (taken as 0.02 tick) and the loop-branch group delay (at most
12 us, 1.094 ticks), so 1.176 ticks. The word issued after sample n is seen in the share
clip(k - 1.176, 0, 1) of its phase increment by sample n + k, so sample n + 2 is the first to see it.
A shorter branch delay only improves the phase margin. If tg_chan's stated figures change, the generator
constant ``LOOP_DELAY`` is updated and the tables are regenerated.

3.4.4 Discriminators
--------------------

Every loop-branch sample z = I + jQ is added into two running sums per channel. Every 8 ticks the
8-sample sum gives the block mean M8, and every 32 ticks the 32-sample sum gives M32. Block boundaries
follow a per-channel tick counter that runs from reset, independent of the mode.

At each block end the lag product X = M(k) conj(M(k-1)) is formed, and the filtered values are updated
with a first-order filter x += (X - x) 2^-s. The table below lists the filtered quantities.

=========== ====================== ============== ========================================================
Name        Input                  Shift s        Use
=========== ====================== ============== ========================================================
xw          X8                     5              wide FLL normalization
tw          abs(M8)^2              5              wide floor
xn          X32                    4 (FLL, HOLD)  narrow FLL, PLL normalization, frequency lock
                                   8 (PLL,COSTAS)
tn          abs(M32)^2             as xn          narrow floor
lm          Re(M32)^2 - Im(M32)^2  per bandwidth  phase-lock metric (table 3.4.6)
=========== ====================== ============== ========================================================

After a load strobe the first three block ends of each length are not used. The first block holds
samples taken before the new word and the second is lagged against it, so neither enters a filter, and
the third fills the filters but gives no discriminator output because the normalizer still comes from
before the load. No FLL update is made and both lock flags are low until the third 32-tick block end.
The filters then start again as running means. The shift used for the k-th filled block is
min(s, number of bits of k), so the estimate follows a new carrier within a few blocks rather than one
time constant.

The signal power estimates are Pw = max(abs(xw), tw/16) and Pn = max(abs(xn), tn/4). The magnitude is
max(a, 7a/8 + b/2) with a and b the larger and smaller of the absolute parts, accurate to +0 / -3.0 %.
Because the noise of adjacent blocks is nearly uncorrelated, abs(xw) and abs(xn) are unbiased by noise
and carry only the carrier power. The floor keeps the normalization finite when no carrier is present.
1/P and 1/sqrt(P) come from 256-entry and 512-entry tables indexed by the 8 bits below the leading one
of P (and the parity of its position), accurate to 0.2 %.

The discriminators are listed in the following table, each with its gain for a small error.

============= ================================ ====================== ===================================
Mode          Discriminator                    Update                 Small-signal gain
============= ================================ ====================== ===================================
FLL_WIDE      Im(X8) / Pw                      every 8 ticks          2 pi df 8T rad per Hz error
FLL_NARROW    Im(X32) / Pn                     every 32 ticks         2 pi df 32T rad per Hz error
PLL           Q / sqrt(Pn)                     every tick             1 rad per rad
COSTAS        see 3.4.9                        every tick             1 rad per rad
HOLD          none                             none                   none
============= ================================ ====================== ===================================

In PLL tracking the lag product xn is real and positive, so sqrt(Pn) is the slowly filtered in-phase
amplitude of the carrier. The wide FLL is linear within 10 % for abs(df) up to 1.41 kHz and keeps the
correct sign up to 5.69 kHz, so its pull-in range covers +-1.5 kHz. The narrow FLL is linear within
10 % up to 352 Hz and keeps the sign up to 1.42 kHz.

The gain of every discriminator is independent of C/N0 within +-10 % over 35 to 60 dB-Hz of carrier
C/N0 for PLL and FLL_NARROW, and over 38 to 60 dB-Hz for FLL_WIDE. The limits come from the floors
(at 35 dB-Hz of carrier C/N0 the carrier-to-total ratio of a 32-tick block is 0.28, above 1/4) and from the noise of
the power estimate (at 35 dB-Hz, 9 % rms for xn with shift 8). Below these C/N0 values the gain falls
with the floor and the loops still converge.

3.4.5 Loop Filters
------------------

Every gain is an unsigned 17-bit mantissa m (2^16 <= m < 2^17) with a right shift rs, and the term
added for a discriminator output e (Q4.13) is ((e * m) << 16) >>> rs, so one gain K = m 2^(29 - rs)
units per radian. The integrators are updated as follows in each mode.

============= ============================================================================================
Mode          Update on a tick without a command
============= ============================================================================================
HOLD          freq += floor(rate)
FLL_WIDE      freq += floor(rate); at an 8-tick block end also rate += K3 e and freq += K2 e
FLL_NARROW    freq += floor(rate); at a 32-tick block end also rate += K3 e and freq += K2 e
PLL, COSTAS   rate += K3 e; freq += floor(rate) + K2 e (both from the old rate); word = freq + K1 e
============= ============================================================================================

Here floor(rate) is the rate in whole units (bits 47:16). The NCO word equals the frequency integrator
in every mode but PLL and COSTAS. The integrators are kept in absolute units, so changing the mode or
the bandwidth changes only the next terms and steps neither frequency nor phase.

The PLL is the third-order loop with the continuous prototype F(s) = b3 w0 + a3 w0^2/s + w0^3/s^2
(a3 = 2, b3 = 2), mapped to K1 = b3 w0/(2 pi) Hz/rad, K2 = a3 w0^2 T/(2 pi) Hz per tick per rad and
K3 = w0^3 T^2/(2 pi) Hz per tick^2 per rad. The generator ``rtl/cloop/gen/tg_cloop_gen.py`` solves for
w0 so that the discrete closed loop, with the loop delay of 3.4.3 and the quantized gains, has the
one-sided noise bandwidth B_L = (1/2T) sum h(n)^2 of the table below. The FLLs are second order
(a2 = 1.414, B = 0.53 w0) with K2 = a2 w0/(2 pi) Hz/rad and K3 = w0^2 T/(2 pi) Hz per tick per rad,
applied once per block.

The following table gives the generated gains. B_L is computed from the quantized gains.

======== ======== ========== =========== ============ ============ ============ ============ ==========
Mode     Code     w0 (rad/s) K1 (Hz/rad) K2           K3           k1 (m, rs)   k2 (m, rs)   B_L (Hz)
======== ======== ========== =========== ============ ============ ============ ============ ==========
PLL      Bw10     11.994     3.8179      5.0241e-4    3.3057e-8    89953, 21    96972, 34    10.000
PLL      Bw30     35.949     11.443      4.5132e-3    8.9003e-7    67401, 19    108888, 31   30.000
PLL      Bw100    119.435    38.017      4.9817e-2    3.2639e-5    111965, 18   75119, 27    100.000
PLL      Bw300    354.966    112.99      0.44004      8.5686e-4    83192, 16    82941, 24    300.000
PLL      Bw1000   1146.022   364.79      4.5867       2.8835e-2    67147, 14    108067, 21   1000.001
PLL      Bw2000   2194.284   698.46      16.815       0.20241      128566, 14   99045, 19    1999.999
======== ======== ========== =========== ============ ============ ============ ============ ==========

The k3 codes (m, rs) of the PLL rows are, from Bw10 to Bw2000: (104537, 32), (87954, 27),
(100796, 22), (82691, 17), (86962, 12), (76302, 9). The largest pole magnitudes are 0.999934,
0.999803, 0.999344, 0.998042, 0.993597 and 0.987524. The prototype places the closed-loop poles at
-w0 and at a pair with damping 0.5, so the slowest mode decays with w0/2. The commonly used
prototype a3 = 1.1, b3 = 2.4 leaves a pair with damping near 0.2 that decays with 0.15 w0, and the
error left by a narrowing step then takes several seconds to die out in the 10 Hz loop. The FLL rows
are given in the next table.

========== ===== ======== ============ ============= ============== ==============
Mode       N     B (Hz)   K2 (Hz/rad)  K3 (Hz/tick   k2 (m, rs)     k3 (m, rs)
                                       per rad)
========== ===== ======== ============ ============= ============== ==============
FLL_WIDE   8     40       16.987       9.9461e-3     100058, 19     119982, 14
FLL_NARROW 32    15       6.3702       1.3987e-3     75044, 20      67490, 16
========== ===== ======== ============ ============= ============== ==============

The FLL bandwidths trade noise against the rate error they absorb. A second-order FLL with natural
frequency w0 leaves a transient frequency error of about dr / w0 for a rate error dr, so the narrow
FLL keeps a 1 kHz/s error of the acquisition estimate within 35 Hz. Its rms frequency noise at 38 dB-Hz
of carrier C/N0 is about 50 Hz, within the pull-in range of the PLL entry bandwidth (3.4.6).

In PLL and COSTAS the rms phase error follows linear theory, sigma^2 = B_L / (C/N0) rad^2 with C the
carrier power, within the discriminator gain tolerance of 3.4.4, once the loop has settled. A loop
has settled 6 time constants of its slowest pole (6 / (1 - max|pole|) ticks) after its last
narrowing step or load. The following table gives the time constants.

========== ================== =====================
Code       Time constant      Settling time
           (ticks)            (6 time constants)
========== ================== =====================
Bw10       15150              1.00 s
Bw30       5080               334 ms
Bw100      1520               100 ms
Bw300      511                33.6 ms
Bw1000     156                10.3 ms
Bw2000     80                 5.3 ms
========== ================== =====================

3.4.6 Bandwidth Changes
-----------------------

``status_o.bw`` is the PLL bandwidth now applied. Outside PLL and COSTAS it is max(cfg bw, Bw300), and
a loop entering PLL or COSTAS from another mode starts at that value, because the 300 Hz loop pulls in
the residual error of the narrow FLL. In PLL and COSTAS a wider
configured bandwidth is applied on the next tick. A narrower one is approached one code per step. A step
is taken after the bandwidth has been applied for ``cfg.loop.narrow_dwell`` ticks, and on that tick the
rate integrator is reseeded from the smoothed rate (3.4.7) and the loop update of the tick is made with
the new gains. A step is never taken before the applied bandwidth has been held for 4 time constants
of its slowest pole (table in 3.4.5), so each step starts from a settled loop whatever the configured
dwell. The least dwell is 60787 ticks at Bw10, 20272 at Bw30, 6094 at Bw100, 2043 at Bw300, 625 at
Bw1000 and 321 at Bw2000, so a loop entering PLL at Bw300 reaches Bw10 after at least 28409 ticks
(312 ms) and has settled 1.0 s later. A switch between PLL and COSTAS keeps the applied bandwidth and
the integrators.

The per-bandwidth filter settings are listed below. The smoother and the phase deviation leak are
described in 3.4.7 and the lock filter in 3.4.8.

========== ============= ====================== =========== ===========
Code       Smoother a    Smoother B (Hz)        Leak shift  Lock shift
========== ============= ====================== =========== ===========
Bw10       14            1.74                   15          7
Bw30       13            3.48                   14          7
Bw100      11            13.9                   12          6
Bw300      10            27.8                   10          6
Bw1000     8             111                    9           6
Bw2000     7             223                    8           6
========== ============= ====================== =========== ===========

3.4.7 Smoothed Estimate, History and Phase Deviation
----------------------------------------------------

A critically damped alpha-beta smoother follows the frequency integrator on every tick, with
alpha = 2^-a and beta = 2^-(2a+2). It holds the smoothed frequency fs and smoothed rate rs (same formats
as the integrators) and is updated as p = fs + floor(rs), d = freq - p, fs = p + d alpha, rs += d beta.
Its noise bandwidth is about one eighth of the applied B_L.

Every 256 ticks (tick counter value 255) the pair (fs, rs in whole units) is written to a 16-entry
ring per channel, so the ring spans D = 4096 ticks (44.9 ms). The oldest entry is between 3841 and 4096
ticks old. D exceeds the detection delay of 3.5 (lock metric fall of 3.4.8, 28 ms, plus
``lock_count`` updates) for every bandwidth of 100 Hz and above with ``lock_count`` up to 40. A load or
step strobe empties the ring, and a restore with fewer entries uses the oldest entry written since.

The phase deviation psi is the NCO phase accumulated against the smoothed prediction, in cycles Q4.28:
psi += (word - fs) 2^-11 on every tick, then psi -= psi 2^-leak. A cycle slip moves psi by one cycle in
about one loop time constant, and the leak returns it to zero in 2^leak ticks. psi is reported in
``status_o.phase_dev`` (Q4.12).

3.4.8 Lock Detectors
--------------------

The detectors are updated at every 32-tick block end, which is one lock update (351 us). All three
metrics use the narrow normalizer Pn and are therefore independent of C/N0 while a carrier is present.

The shift of the lock filter lm sets the trade between the noise of the metric and the delay with
which a lost carrier is detected. At 35 dB-Hz of carrier C/N0 one 32-tick block gives the metric with
a standard deviation of 1.6, which the filter brings to 0.14 with shift 6 and 0.10 with shift 7. After
the carrier is lost lm decays with its own shift and Pn with shift 8, so the metric falls from 0.95 to
the release level of 0.375 (threshold 0.5) in 28 ms with shift 6 and in 84 ms with shift 7. Shift 7
is used in the 10 Hz and 30 Hz loops, which must hold lock at 35 dB-Hz, and shift 6 in the wider loops,
where the detection delay must stay within the history span of 3.4.7.

The lock filter starts again as a running mean at a load and on the tick at which the loop enters PLL
or COSTAS from another mode, so the metric describes the phase loop alone. phase_lock stays low until
the filter has reached its full length, that is for 2^(shift - 1) lock updates after such a restart
(32 updates, 11.2 ms, with shift 6).

================= ======================================= ==================================================
Output            Value                                   Asserted when
================= ======================================= ==================================================
lock_metric       lm / Pn, about cos(2 phi)               (phase_lock) see below
freq metric       Re(xn) / Pn, about cos(2 pi df 32T)     (freq_lock) metric >= cfg.loop.flock_thr
phase_var         max(0, 1 - lock_metric) / 2             not a flag
amplitude         sqrt(Pn)                                not a flag
================= ======================================= ==================================================

Thresholds are signed Q1.14. phase_lock is set when lock_metric >= ``cfg.loop.lock_thr`` and, once
set, is held while lock_metric >= lock_thr - (lock_thr >>> 2), that is 3/4 of a positive threshold.
The hysteresis keeps a locked 300 Hz loop at 35 dB-Hz (mean 0.83) 3.2 standard deviations above the
release level with a threshold of 0.5.

With a carrier absent, Pn stays at its floor tn/4 and both metrics fall towards zero. A freq_lock
threshold of 0.7 (11469) accepts abs(df) up to 360 Hz. The freq metric repeats every 2.85 kHz of error
(the block rate), so it is only meaningful once the error is known to be within +-1.42 kHz, and the
return of a carrier in COAST is detected from the amplitude instead (3.5.5). phase_var is the variance
of the phase error averaged over a 32-tick block, valid below about 0.3 rad^2.

3.4.9 Commands and Modes
------------------------

``cmd_i[c]`` is sampled at channel c's tick. The mode is a level. The strobes act once on the tick at
which they are seen, and tg_sup clears them after that tick. On a tick with a strobe the integrators are
set by the strobe and the discriminator output is not used.

========== ========================================================================================
Strobe     Action at the tick
========== ========================================================================================
load       freq = cmd.freq, rate = cmd.rate, smoother set to the same values, psi = 0, history cleared
restore    from the oldest history entry (fs0, rs0) of age A ticks: freq = fs0 + rs0 A, rate = rs0,
           smoother set to the same values, psi = 0. With the history empty the smoother values are
           used with A = 0. The power and lock filters are kept, so they follow the fade
step       freq += cmd.step_freq, fs += cmd.step_freq, rate and smoothed rate kept, psi = 0, history
           cleared. The NCO phase stays continuous, and a step of zero only clears the history
========== ========================================================================================

At most one strobe may be set at a time.

The COSTAS discriminator works on ``sym_i``. On every symbol of the channel it adds the symbol product,
sign(I) Q for BPSK and UQPSK and sign(I) Q - sign(Q) I for QPSK, and follows the symbol amplitude with a
first-order filter (shift 6) of abs(I), or of (abs(I) + abs(Q))/2 in QPSK. At the tick it takes the mean
of the products completed since the previous tick (up to 7 are counted) and divides it by the amplitude
through the reciprocal table. When no symbol completed, the previous output is held. The configured
bandwidth must not exceed one twentieth of the symbol rate; tg_cloop does not enforce this.

3.4.10 Suppressed-Carrier Frequency Loops
-----------------------------------------

In BPSK, QPSK and UQPSK the loop-branch samples span several symbols at the high symbol rates
(up to 256 ksym/s against R_LOOP = 91.1 kS/s), so their lag products carry no frequency information.
In these modes the FLLs run on the unrotated symbol-rate I and Q from tg_demod, once symbol timing is
acquired, raised to the second power (BPSK, UQPSK) or the fourth power (QPSK) to remove the data. The
discriminator output is then divided by 2 or 4 by a shift, and the power estimates are formed from the
same raised samples.

3.4.11 Limits and Assertions
----------------------------

Each integrator saturates at its width (frequency +-2^47 units, rate +-2^47 internal LSB, psi +-8 cycles).
The suppressed-carrier FLL of 3.4.10 is not built yet. Until it is, the FLL modes use the loop-branch
discriminators of 3.4.4 in every modulation.
The engine asserts that a loop-branch sample never arrives while an update is in progress, that
``nco_o.valid`` is high only 64 cycles after a sample, that at most one strobe is set in a sampled
command, and that ``nco_o`` and ``status_o`` are known out of reset.

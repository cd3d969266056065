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
sym_i       in    sym_iq_t                 Completed symbols from tg_demod, halves and whole
demod_i     in    demod_status_t [NumChan] Symbol amplitude S per channel from tg_demod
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
Symbol FLL_NARROW error  s18, Q6.11   radians, saturated to +-64 rad (3.4.11)
Block means M8, M32      s18          mean of 8 and of 32 loop-branch samples (arithmetic shift)
Lag products X8, X32     s37          M(k) conj(M(k-1)), complex
NCO word                 s40          ``nco_o.freq`` = bits 47:8 of (frequency + K1 e), floor
lock_metric              s16, Q1.14   phase-lock metric, saturated to [-2, 2)
phase_var                u16, Q4.12   rad^2
phase_dev                s16, Q4.12   cycles, NCO phase against the smoothed prediction (3.4.7)
amplitude                u16          PM: carrier amplitude in loop-branch LSB. BPSK, QPSK, UQPSK:
                                      symbol energy S^2 / 2^12 in sym_i LSB^2. Saturated at 65535
t_tick                   u64          ``time_i`` in the cycle of the channel's loop sample
======================== ============ ================================================================

3.4.3 Timing
------------

The update of channel c starts in the cycle in which ``loop_i.valid`` is high with ``loop_i.chan`` = c.
``cmd_i[c]`` and ``cfg_i[c]`` are sampled in that cycle, and ``time_i`` is taken as ``t_tick``.
The modulation that selects the source of the indicators in ``status_o`` is registered, so a change of
``cfg_i[c].modulation`` reaches ``status_o[c]`` one cycle later, and no path from ``cfg_i`` to ``status_o``
is combinational.
``nco_o`` for channel c is valid for one cycle exactly 64 cycles later. The fields of ``status_o[c]``
change within those 64 cycles and then hold until the next update of c. Updates of different channels never overlap,
so ``nco_o`` carries at most one word every 256 cycles.

The loop delay used for the gain design is the time from ``nco_o`` to the centre of the loop-branch
sample that first sees the new word, in ticks. It is the sum of the engine latency (64 cycles, 0.0625
tick), the NCO update latency of tg_chan (taken as 0.02 tick) and the loop-branch group delay (at most
12 us, 1.094 ticks), so 1.176 ticks. The word issued after sample n is seen in the share
clip(k - 1.176, 0, 1) of its phase increment by sample n + k, so sample n + 2 is the first to see it.
A shorter branch delay only improves the phase margin. The symbol-rate discriminators add the delay
given in 3.4.10.4. If tg_chan's stated figures change, the generator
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
max(a, 7a/8 + b/2) with a and b the larger and smaller of the absolute parts, accurate to +0.8 / -3.0 % (7a/8 + b/2 reads high between about 15 and 46 degrees).
Because the noise of adjacent blocks is nearly uncorrelated, abs(xw) and abs(xn) are unbiased by noise
and carry only the carrier power. The floor keeps the normalization finite when no carrier is present.
1/P and 1/sqrt(P) come from 256-entry and 512-entry tables indexed by the 8 bits below the leading one
of P (and the parity of its position), accurate to 0.2 %.

The FLL lag product Im(X) enters the normalizing multiply as Im(X) 2^12 / 2^n, where 2^n is the leading
power of two of P, and is saturated to s18 there. The operand thus holds ratios Im(X) / P up to 16 to
32, so every output below the limit of +-16 rad is formed exactly. At 35 dB-Hz of carrier C/N0 one
FLL_WIDE output has a noise of about 3 rad rms, and a limit near 4 rad would remove enough of its
tails to lower the mean gain by about 18 %.

The discriminators are listed in the following table, each with its gain for a small error.

============= ================================ ====================== ===================================
Mode          Discriminator                    Update                 Small-signal gain
============= ================================ ====================== ===================================
FLL_WIDE      Im(X8) / Pw                      every 8 ticks          2 pi df 8T rad per Hz error
FLL_NARROW    Im(X32) / Pn                     every 32 ticks         2 pi df 32T rad per Hz error
PLL           Q / sqrt(Pn)                     every tick             1 rad per rad
COSTAS        see 3.4.10                       every tick             1 rad per rad
HOLD          none                             none                   none
============= ================================ ====================== ===================================

In PLL tracking the lag product xn is real and positive, so sqrt(Pn) is the slowly filtered in-phase
amplitude of the carrier. The wide FLL is linear within 10 % for abs(df) up to 1.41 kHz and keeps the
correct sign up to 5.69 kHz, so its pull-in range covers +-1.5 kHz. The narrow FLL is linear within
10 % up to 352 Hz and keeps the sign up to 1.42 kHz.

In BPSK, QPSK and UQPSK the FLL and COSTAS discriminators are formed from symbols instead (3.4.10).

The gain of every discriminator is independent of C/N0 within +-10 % over 35 to 60 dB-Hz of carrier
C/N0. At 35 dB-Hz the carrier-to-total ratio of a 32-tick block is 0.28, above the floor of 1/4, and that
of an 8-tick block 0.22, above 1/16. The normalizers are then set by abs(xw) and abs(xn), whose noise
(at 35 dB-Hz about 0.4 of the carrier power per part for xw with shift 5, and 0.2 for xn with shift
4 in the FLL modes) raises the mean of 1/P. In the model this lifts the FLL_WIDE and FLL_NARROW gains at 35 dB-Hz by
about 5 % over their 60 dB-Hz values, and ``make cloop-gain`` measured 7 % (3.4.13). Below 35 dB-Hz the gain falls with
the floor and the loops still converge.

3.4.5 Loop Filters
------------------

Every gain is an unsigned 17-bit mantissa m (2^16 <= m < 2^17) with a right shift rs, and the term
added for a discriminator output e (Q4.13) is ((e * m) << 16) >>> rs, so one gain K = m 2^(29 - rs)
units per radian. The FLL_NARROW error of the symbol path is held in Q6.11, and its terms are
((e * m) << 18) >>> rs, so the gains are the same. The integrators are updated as follows in each mode.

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
is taken after the bandwidth has been applied for ``cfg.loop.narrow_dwell`` ticks, counted from the tick
on which the applied code last changed or the loop entered PLL or COSTAS, and on that tick the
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

A loop that tracks a constant rate leaves no standing deviation, because the smoother follows a
frequency ramp without lag. With the loop and the smoother settled at +10 or -10 kHz/s in the 100 Hz
loop, abs(psi) must stay below 0.01 cycle, a sixth of the smallest rearm level of the slip detector
(0.0625 cycle in QPSK, tg_sup 3.5.7). ``make cloop-ramp`` measured at most 0.00024 cycle, one LSB of
``phase_dev``, from 400 ms after a load with the carrier's rate (commit 55476dc).

A load whose rate differs from the carrier's leaves the difference to the smoother, and psi follows
the lag of fs behind the frequency integrator until the smoother has taken up the rate. The deviation
grows with the rate error and decays over a few hundred milliseconds in the 100 Hz loop. In the same
run a load rate error of 1 kHz/s at 10 kHz/s gave a peak of 0.48 cycle 87 ms after the load and
0.43 cycle at 120 ms, and abs(psi) stayed above 0.125 cycle until 235 ms. psi equalled a float replay
of the smoother and the leak from the recorded integrator and NCO word within one LSB.

3.4.8 Lock Detectors
--------------------

This section describes the detectors used in PM. BPSK, QPSK and UQPSK use those of 3.4.10.5.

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

A switch between PLL and COSTAS, and a modulation change between two of BPSK, QPSK and UQPSK, takes
effect on one tick and keeps the frequency and rate integrators, the smoother, the history and the
applied bandwidth. Only the discriminator changes (3.4.10). The indicators at a switch from PLL to
COSTAS are given in 3.4.10.6.

3.4.10 Suppressed-Carrier Discriminators
----------------------------------------

In BPSK, QPSK and UQPSK (``cfg.modulation``) the loop-branch samples span several symbols at the high
symbol rates, so the COSTAS, FLL_WIDE and FLL_NARROW discriminators and the lock indicators are formed
from the completed symbols on ``sym_i``. The loop-branch discriminators of 3.4.4 keep running and are
not used. The power of the data-removing nonlinearity is P = 2 in BPSK and UQPSK and P = 4 in QPSK.

3.4.10.1 Symbol Terms
~~~~~~~~~~~~~~~~~~~~~

Each symbol is first divided by its channel's amplitude S (``demod_i[c].amp``), through the reciprocal
table of 3.4.4. The normalized half-symbol integrals are u1 = h1/S and u2 = h2/S, and the whole symbol
is y = u1 + u2 (Q3.14, saturated at +-8). A symbol with S = 0 gives zero terms. From y the data-free
symbol z = y^2 (BPSK, UQPSK) or z = -y^4 (QPSK) is formed (Q9.8). The sign of the QPSK fourth power is
inverted because (+-1 +-j)^4 / 4 = -1, so z reads +1 in lock in every modulation. The lag product of
successive symbols of a channel is X = z(k) conj(z(k-1)) (Q8.9). It is formed only when both symbols
were taken in the same modulation and no load came between them.

The terms of one symbol are listed in the following table. Es/N0 is written rho, and r is the UQPSK
arm factor (P_I - P_Q)/(P_I + P_Q).

============= ========== ================================================= ===============================
Mode          Modulation Term                                              Mean for a small error
============= ========== ================================================= ===============================
COSTAS        BPSK       gB(rho) Im(y) sign(Re y)                          phi
COSTAS        QPSK       gQ(rho) (Im(y) sign(Re y) - Re(y) sign(Im y))     phi
COSTAS        UQPSK      Re(y) Im(y) / r                                   phi
FLL_WIDE      all        4 Im(u2 conj(u1))                                 sin(pi df Ts)
FLL_NARROW    all        sum of w(n) Im(X(n)) / 128 over 7 lag products,   sin(2 pi P df Ts)
                         divided by r^2 in UQPSK
============= ========== ================================================= ===============================

Here phi is the carrier phase against the NCO and df the carrier frequency against the NCO, so every
term is positive for a positive error. Ts is the I symbol period.

The plain UQPSK product has the mean (r/2) sin(2 phi), which has no stable point at 90 degrees. The
product is used without decisions, because a decision-directed form that weighs the arms locks at 90
degrees above an Es/N0 of about 14 dB.

The two halves of a symbol carry the same data, so the FLL_WIDE term depends neither on the modulation
nor on the timing phase. The noise of the halves is independent, so its mean carries no noise term at
any Es/N0.

FLL_NARROW uses the weighted phase-difference estimator over N = 8 successive z, that is 7 lag
products. The weights are Kay's 1.5 N / (N^2 - 1) (1 - ((n - 3) / 4)^2) for n = 0 to 6, scaled by 128
and rounded to 11, 18, 23, 24, 23, 18 and 11, which sum to 128 exactly. One FLL_NARROW term is
produced per 7 lag products, and the next block starts with the following lag product. Because
E[z] = exp(jP phi) for circular noise (r exp(j2 phi) in UQPSK), the mean of X is independent of Es/N0.
The normalization of y by S is a normalization of X by S^2P, so the gain is independent of C/N0.

3.4.10.2 Normalizers
~~~~~~~~~~~~~~~~~~~~

The decision-directed COSTAS forms lose slope at a low Es/N0 because the sign decisions err. For unit
S their small-error slopes are erf(sqrt(rho)) in BPSK and sqrt(2) (erf(x) - 2x exp(-x^2) / sqrt(pi))
with x = sqrt(rho / 2) in QPSK, which is 0.63 of its high-SNR value at 5 dB. gB and gQ are the inverses
of these slopes (gQ includes the factor 1/sqrt(2)). They come from a 256-entry table
(``tg_cloop_snr_rom``, written by the generator of 3.4.5) indexed by the noise share 1/rho in steps of
1/128. Because S is unbiased, the mean of abs(y)^2 is 1 + 1/rho. It is filtered per channel over 2^10
symbols (shift 10, running mean from reset) and is kept through loads. Its excess over one indexes the
table, clamped to the range 0 to 255 (1/rho up to 2).

The UQPSK arm factor comes from the filtered lag product Xf, a first-order filter of X with shift 8.
The mean of X is r^2 exp(j 2 pi P df Ts) for UQPSK and exp(j 2 pi P df Ts) for BPSK and QPSK, so
abs(Xf) is independent of noise, phase and frequency. Its magnitude is formed with max(a, 7a/8 + b/2)
as in 3.4.4 and floored at 1/16, which limits the normalization to r >= 1/4 (Q arm at least 2.2 dB
below I). 1/abs(Xf) and 1/sqrt(abs(Xf)) come from the reciprocal table. Xf is cleared when the symbol
path starts again (3.4.10.5), so the normalization sits at its floor until the first lag product,
that is for the first two symbols after the restart.

3.4.10.3 Errors per Update
~~~~~~~~~~~~~~~~~~~~~~~~~~

A symbol's term reaches the accumulator of its channel 22 cycles after ``sym_i.valid``. The terms of a
channel are summed since its previous loop update, up to 31 of them, and the error of the update is
their mean. An update is every tick in COSTAS, each 8-tick block end in FLL_WIDE and each 32-tick
block end in FLL_NARROW (3.4.4). Terms computed under another mode are not used. An update without a
term holds the previous error of the channel, and on the tick of a mode change that error is zero.

The FLL means are converted to the units of 3.4.4, 2 pi df 8T for FLL_WIDE and 2 pi df 32T for
FLL_NARROW, by the factors 16 T Rs and 32 T Rs / P. T Rs is ``cfg.demod.sym_rate`` times 2^-26, taken
from bits 28:12 of the word, so the factor saturates above 679 ksym/s. The FLL gains of 3.4.5 then
apply unchanged, and the COSTAS error uses the PLL gains of the applied bandwidth.

At and above the line-search crossover (``cfg.demod.sym_rate`` >= ``cfg.acq.line_min_rate``) the
FLL_WIDE error is further shifted right by s = b - 19 and the FLL_NARROW error by floor(s / 2), where
b is the position of the leading one of ``cfg.demod.sym_rate`` (b = 19 at 1 ksym/s). The line search
leaves a residual of a few hertz, while the noise of both symbol FLLs grows with the symbol rate. At
256 ksym/s and an Es/N0 of 6 dB the unscaled wide FLL moves the frequency by about 250 Hz per update,
and the unscaled narrow FLL moved a 7 Hz residual to 347 Hz within 11.6 ms in ``backend_bpsk_line``,
so either would throw away the result of the search. The following table gives the shifts at the
rates used on the line search.

============ ===== ============== ================
Rate         b     FLL_WIDE shift FLL_NARROW shift
============ ===== ============== ================
64 ksym/s    25    6              3
128 ksym/s   26    7              3
256 ksym/s   27    8              4
============ ===== ============== ================

A shift scales K2 and K3 together, so the loop keeps its sign and its stability, and its natural
frequency falls by the square root of the scale.

The FLL stages then hold the detected frequency and rate while the symbol synchronizer acquires and
freq_lock confirms the frequency error, and COSTAS removes the residual. The narrow FLL keeps enough
gain to remove an error left by a coast slowly. Below the crossover the template search leaves up to a
quarter of the symbol rate, and both FLLs run at their full gain.

The following table gives the ranges of the symbol FLLs. The FLL_WIDE output saturates at +-16 rad,
which is reached at abs(df) = 29.0 kHz. Beyond that the output keeps its sign up to the sign limit.
The FLL_NARROW output saturates at +-64 rad, above its noise-free maximum of 32 T Rs / P (45 rad at
256 ksym/s in BPSK).

============ ======================== ==========================
Mode         Linear within 10 %       Correct sign
============ ======================== ==========================
FLL_WIDE     abs(df) < 0.2 Rs         abs(df) < Rs
FLL_NARROW   abs(df) < 0.12 Rs / P    abs(df) < Rs / (2P)
============ ======================== ==========================

3.4.10.4 Loop Gains and Delay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gains stay those of the tick-rate design of 3.4.5. Below R_LOOP a symbol's term is held over the
Ts / T ticks until the next symbol, which is a zero-order hold of the symbol-rate discriminator, so
the loop acts as a loop designed per symbol with the gains scaled by Ts / T. Above R_LOOP the mean of
up to three terms per tick is used. The hold and the term's reference at the symbol centre add a delay
of at most one symbol period Ts to the loop delay of 3.4.3.

For the third-order prototype (a3 = b3 = 2) the open-loop gain crosses unity at about 2 w0, with a
phase margin of 60 degrees, and w0 in rad/s is at most 1.2 times B_L in Hz (table of 3.4.5). The added delay therefore
costs at most 2.4 B_L Ts rad of margin. The configured bandwidth must not exceed Rs / 20, which keeps
this below 0.12 rad (7 degrees) and leaves at least 53 degrees. tg_cloop does not enforce the limit.
The symbol FLLs add a delay of up to Ts (FLL_WIDE) and up to 8 Ts (FLL_NARROW, one estimator block).
Their open-loop gain crosses unity at about 1.55 w0 with a margin of 65 degrees. At 1 ksym/s the
delay costs 7 degrees of FLL_WIDE (w0 = 75 rad/s) and 20 degrees of FLL_NARROW (w0 = 28 rad/s), and
less at higher symbol rates.

3.4.10.5 Indicators
~~~~~~~~~~~~~~~~~~~

The indicators of the suppressed-carrier modes replace those of 3.4.8 in ``status_o`` and are updated
on every symbol. They are listed in the following table.

================= ===================================================== =====================================
Output            Value                                                 Asserted when
================= ===================================================== =====================================
lock_metric       L = Re(z) filtered over 2^9 symbols, about cos(P phi) (phase_lock) L >= lock_thr, held as
                                                                        in 3.4.8
freq metric       Re(Xf) / abs(Xf), about cos(2 pi P df Ts)             (freq_lock) see below
frequency error   E = Im(Xf) / abs(Xf) filtered, about                  (freq_lock) see below
                  sin(2 pi P df Ts)
phase_var         (1 - L) / 2 in BPSK and UQPSK, (1 - L) / 8 in QPSK    not a flag
amplitude         S^2 / 2^12 from ``demod_i[c].amp``, every tick        not a flag
================= ===================================================== =====================================

L reads near +1 in lock in BPSK and QPSK, r cos(2 phi) in UQPSK (0.82 with the Q arm 10 dB below I),
near 0 with a frequency error and -r in the UQPSK state at 90 degrees. The form
(I^2 - Q^2) / (I^2 + Q^2) of y^P reads cos(2P phi) and is far noisier, so it is not used. At an Es/N0
of 5 dB one symbol gives Re(z) with a standard deviation of 0.86 in BPSK and 2.8 in QPSK, which the
lock filter brings to 0.027 and 0.087. In UQPSK phase_var includes the offset (1 - r) / 2.

The lock filter starts again as a running mean at a load, on the tick at which the loop enters PLL or
COSTAS from another mode and at a switch from PLL to COSTAS, and phase_lock stays low for the first 256
symbols after such a restart. The filter state is cleared at the restart, so its first symbol is loaded
exactly. Its input Re(z) is limited to +-128, because the state (Q8.19) has one integer bit fewer than
z, and a state that only moves toward a bounded input then cannot wrap. A noise peak of the QPSK fourth
power beyond that limit is clipped. The lag filter Xf starts again in the same way, with its state
cleared, at a load and at a switch from PLL to COSTAS, and freq_lock stays low for the first 128 lag
products after it. Without the clearing, the first update after a restart added the difference between a
saturated X and an old state of the opposite sign, which needs one bit more than the state. The
amplitude is the symbol energy, so tg_sup detects fades and the return of the signal from it as in PM.

freq_lock states that the frequency error is small enough for COSTAS to close. The cos metric alone
cannot say so at high symbol rates, because a threshold of 0.7 accepts abs(df) up to 0.127 Rs / P,
which is 16 kHz at 256 ksym/s in BPSK. The frequency error E is therefore kept per channel. Once the
lag filter has taken 128 lag products, every symbol updates E += (Im(Xf) / abs(Xf) - E) 2^-f, with
f = min(14, max(7, b - 13)) and b the leading-one position of ``cfg.demod.sym_rate`` (3.4.10.3). The
filter spans 2^f symbols, which is between 45 and 90 ms at every rate from 1.5 to 256 ksym/s (64 ms at
256 ksym/s) and 128 ms at 1 ksym/s, and starts as a running mean at a load. Its length is set by the set test described
below. freq_lock is set at a symbol when all of the following hold:

* the lag filter has taken 128 lag products and E has taken 2^(f - 1) symbols,
* the cos metric is at least ``cfg.loop.flock_thr``,
* abs(E) <= 2^-5.

Once set, freq_lock is held at every symbol while phase_lock is set, or while the cos metric is at
least ``cfg.loop.flock_thr`` and abs(E) <= 2^-4. A restart of the symbol path clears it. While
phase_lock is low, for example for the first 256 symbols after the lock filter starts again, only the
second condition holds it.

The threshold on E is a frequency threshold that scales with the symbol rate, abs(df) <= Rs / (64 pi
P) for the set and twice that for the hold on E. The following table gives the values.

============ ============ ================ ================
Rate         Modulation   Set below        Held below
============ ============ ================ ================
256 ksym/s   BPSK, UQPSK  637 Hz           1273 Hz
256 ksym/s   QPSK         318 Hz           637 Hz
64 ksym/s    BPSK, UQPSK  159 Hz           318 Hz
1 ksym/s     BPSK, UQPSK  2.5 Hz           5.0 Hz
============ ============ ================ ================

The hold through phase_lock is needed because the noise of E and of the cos metric grows with P. The
following table gives both at zero phase and frequency error, with the share of symbols at which each
hold condition fails. The figures come from 4 x 10^5 model symbols per point (``make
sc-freq-lock-noise``) with lock_thr and flock_thr at 0.5 and the UQPSK Q arm 10 dB below I. The
shift f = 7 applies at 1 ksym/s (35 dB-Hz is 5 dB Es/N0) and f = 14 at 256 ksym/s (60 dB-Hz is
5.9 dB).

=========== ======== ==== ======== =============== ================ ========== ===============
Modulation  Es/N0    f    E rms    abs(E) > 2^-4   cos < flock_thr  Hold on E  Hold with
                                                                    fails      phase_lock fails
=========== ======== ==== ======== =============== ================ ========== ===============
BPSK        5 dB     7    0.037    0.086           0                0.086      none
BPSK        5.9 dB   14   0.0037   0               0                0          none
QPSK        5 dB     7    0.35     0.865           0.065            0.869      none
QPSK        5.9 dB   14   0.028    0.027           0.011            0.038      none
UQPSK       5 dB     7    0.067    0.353           0                0.353      none
UQPSK       5.9 dB   14   0.0082   0               0                0          none
=========== ======== ==== ======== =============== ================ ========== ===============

Shares are of the symbols, and none means no symbol of the run. The hold on E alone fails at a large
share of the symbols at 1 ksym/s in every modulation and in QPSK at 256 ksym/s, while the hold with
phase_lock did not fail at any symbol. The lock metric has a standard deviation of about 0.09 in QPSK at
5 dB, which puts its hold level of 0.375 about 7 standard deviations below the locked mean of 1.0.

The hold through phase_lock does not keep a frequency error that COSTAS cannot close. With the loop
open and a frequency error of P df Ts between 0.0005 and 0.04 (the cycles by which z turns per
symbol), phase_lock fell within 278 to 728 symbols in every model run, which covered all three
modulations at 5, 5.9 and 15.9 dB. The set level of E corresponds to P df Ts = 0.005, so phase_lock
is the tighter frequency test. After phase_lock has fallen, freq_lock follows the hold on E.

The set test must refuse a frequency error of P df Ts = 0.04 (E = 0.25, eight times the set level).
With the loop open at that error, freq_lock must be set at fewer than 10^-3 of the lock updates of
tg_sup, in every modulation at Es/N0 of 5 and 10 dB. At zero error it must set within the lock-time
budget of the pull-in, that is TRACK within 400 ms of the start at the line-search rates (256 ksym/s)
and within 2.2 s at 1 ksym/s, where the template search detects at up to 0.47 s and TRACK must leave
0.8 s of a 3 s run. The target is measured on model symbols with ``make cloop-freq-lock-set``, which
counts the lock updates (32 ticks, 0.35 symbol at 1 ksym/s and 90 symbols at 256 ksym/s) at which
freq_lock reads set, and the symbols from a restart to the first set at zero error with phase_lock held
low, as in the FLL stages.

The noise of E at a given Es/N0 falls with the number of symbols it averages, not with time. The
former rule, f = min(12, max(4, b - 15)), read freq_lock set at P df Ts = 0.04 at 5.0 x 10^-2 of the
lock updates in QPSK at 5 dB and 256 ksym/s, and at 1 ksym/s at 6.6 x 10^-2 and 4.6 x 10^-3 in QPSK
at 5 and 10 dB and at 8.0 x 10^-3 in UQPSK at 5 dB (``make cloop-freq-lock-set
CLOOP_FLOCK_ARGS="--shift-min 4 --shift-max 12 --lead-base 15"``). At 256 ksym/s 2^14 symbols refuse
the error. At 1 ksym/s the noise of E comes mostly from the 2^8 symbols of the lag filter, so a filter
short of about 2^14 symbols gains little there, and such a filter would take 16 s. A floor of 2^8
symbols (``CLOOP_FLOCK_ARGS="--shift-min 8"``) also meets the target in QPSK at 10 dB (no set in
1.1 x 10^6 lock updates), but its 95 % time to set there is 1.84 s, beyond the 1.47 s that the budget
leaves after the 256 symbols of COSTAS, so the floor is 2^7. The following table gives the figures of
the rule above with lock_thr and flock_thr at 0.5 (``make cloop-freq-lock-set``, seed 3, 4 x 10^5
symbols or 100 filter lengths per point, whichever is longer, and 40 restarts per point at zero
error).

=========== ==== ========== ====== ================== ===== ================= =================
Rate        f    Modulation Es/N0  freq_lock set at   Sets  Set at zero error Set at zero error,
                                   P df Ts = 0.04                             95 % within
=========== ==== ========== ====== ================== ===== ================= =================
1 ksym/s    7    BPSK       5 dB   0                  0     350 ms            1.29 s
1 ksym/s    7    BPSK       10 dB  0                  0     192 ms            0.53 s
1 ksym/s    7    QPSK       5 dB   8.2 x 10^-2        503   756 ms            1.53 s
1 ksym/s    7    QPSK       10 dB  1.4 x 10^-3        2     507 ms            1.45 s
1 ksym/s    7    UQPSK      5 dB   2.9 x 10^-4        1     608 ms            1.26 s
1 ksym/s    7    UQPSK      10 dB  0                  0     337 ms            0.92 s
256 ksym/s  14   BPSK       5 dB   0                  0     32.5 ms           32.5 ms
256 ksym/s  14   BPSK       10 dB  0                  0     32.5 ms           32.5 ms
256 ksym/s  14   QPSK       5 dB   0                  0     48.4 ms           184 ms
256 ksym/s  14   QPSK       10 dB  0                  0     32.5 ms           40.6 ms
256 ksym/s  14   UQPSK      5 dB   0                  0     32.5 ms           67.5 ms
256 ksym/s  14   UQPSK      10 dB  0                  0     32.5 ms           32.5 ms
=========== ==== ========== ====== ================== ===== ================= =================

The share is of 1.14 x 10^6 lock updates at 1 ksym/s and 1.8 x 10^4 at 256 ksym/s. Sets counts the
lock updates at which freq_lock rose. The median time to set is the median over the restarts, and
32.5 ms is the least possible at 256 ksym/s (128 lag products and 2^13 symbols of E). phase_lock never
set at P df Ts = 0.04. Every point at 256 ksym/s meets the target, and the time to set adds at most
about 180 ms to a pull-in against the 400 ms budget. At 1 ksym/s QPSK misses the target at both
Es/N0 (8.2 x 10^-2 at 5 dB, 1.4 x 10^-3 at 10 dB). The figures at 1 ksym/s in QPSK at 10 dB and
UQPSK at 5 dB rest on one or two sets, so these two points lie near the target rather than clearly
on one side of it. A confirmation count, which sets freq_lock only after 32 successive symbols pass
the set condition (``make cloop-freq-lock-set CLOOP_FLOCK_ARGS="--confirm 32"``), halved the QPSK share
at 5 dB to 4.2 x 10^-2 and left it at 1.2 x 10^-3 at 10 dB, while the median time to set in QPSK at
5 dB grew to 1.7 s and 4 of 40 restarts had not set within 4.2 s. It is therefore not used.

At 1 ksym/s the 95 % times to set are between 0.53 and 1.53 s. They count from a restart at zero
error, so in a pull-in they start once the wide FLL has settled. COSTAS then keeps phase_lock low for 256 symbols (256 ms), so in QPSK the slowest 5 % of
pull-ins at 1 ksym/s reach the end of the 1.73 s between the latest detection and the latest TRACK
entry (1.79 s at 5 dB and 1.70 s at 10 dB), while BPSK and UQPSK leave 0.2 to 1.2 s for the wide FLL.

Because E is a sine, it also passes near df = k Rs / P. The cos metric rejects the odd multiples, and
the FLLs of 3.4.10.1 keep the correct sign only up to Rs / (2P), so the narrow FLL never settles at an
even multiple from the residual of a search.

3.4.10.6 Slips and Modulation Changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

COSTAS has P stable points per cycle, so a slip moves the phase deviation psi of 3.4.7 by 1/P cycle,
0.5 cycle in BPSK and UQPSK and 0.25 cycle in QPSK. A slip detector must therefore trigger at half of
that, 0.25 cycle in BPSK and UQPSK and 0.125 cycle in QPSK.

A switch from PLL to COSTAS (a commit from PM in TRACK or in the phase sub-mode of PULL_IN) keeps the
integrators and the NCO phase. The symbol path starts again at that tick as after a load: the z
history, the estimator block, the lag and lock filters, the frequency error E and the symbol
indicators. Its filters held symbols from before the PM period, or none at all. Until the symbol
indicators have passed a symbol with the lock filter, the lag filter and E all at full length
(at least 256 symbols, and 128 + 2^(f - 1) symbols, 32.5 ms at 256 ksym/s), ``status_o``
keeps the freq_lock, phase_lock, lock_metric and phase_var of 3.4.8. These are formed from the
loop-branch samples and keep running in COSTAS. Their metric reads about cos(2 phi) and does not depend on the data sign, so the lock
indicator of tg_sup stays meaningful across the switch and TRACK is kept. A load, or a tick in another
mode than COSTAS, ends this earlier. At a switch from COSTAS to PLL the indicators of 3.4.8 are in use
at once, because they never stopped.

Every COSTAS form has the slope +1 at zero error, so a modulation change between BPSK, QPSK and UQPSK in
COSTAS keeps the phase and the integrators. The z history and the estimator block start again at the
first symbol of the new modulation. The lock, lag and power filters continue and settle to the new
modulation within their lengths (2^9, 2^8 and 2^10 symbols). Until the lag filter has settled after a
change into UQPSK, the UQPSK COSTAS gain is off by up to the factor 1/r.

3.4.10.7 Gain Independence
~~~~~~~~~~~~~~~~~~~~~~~~~~

Es/N0 relates to carrier C/N0 as C/N0 = Es/N0 + 10 log10(Rs), so an Es/N0 of 5 dB is 35 dB-Hz at
1 ksym/s and 59 dB-Hz at 256 ksym/s. The symbol discriminators have gains independent of C/N0 over
the Es/N0 ranges in the following table, within the stated tolerance of the small-error gain of
3.4.10.1.

============= =================== ============ ==================================================
Mode          Es/N0               Tolerance    Limit
============= =================== ============ ==================================================
COSTAS BPSK   5 dB and above      +-10 %       slope table step, noise of the mean abs(y)^2
COSTAS QPSK   5 dB and above      +-10 %       slope table step, noise of the mean abs(y)^2
COSTAS UQPSK  5 dB and above      +-10 %       noise of abs(Xf)
FLL_WIDE      5 dB and above      +-15 %       none in the mean
FLL_NARROW    5 dB and above      +-15 %       term limit of 3.4.11, noise of abs(Xf) in UQPSK
============= =================== ============ ==================================================

The gains are specified down to an Es/N0 of 5 dB. Below it the means
of the UQPSK and FLL terms stay unbiased, while the decision-directed slopes of BPSK and QPSK depend on
an ever steeper part of the slope table, so their gains follow the estimate of 1/rho less closely.

The error of an update is the mean of the terms since the previous update (3.4.10.3). Below the
line-search crossover its noise grows with the square root of the symbol rate. In QPSK at 5 dB and
48 ksym/s, with 2.4 terms per update, the FLL_NARROW error of one update has a noise of about 12 rad
against a mean of 2.4 rad. A limit of +-16 rad on that error lowered the gain to 0.744, so the
FLL_NARROW error is limited at +-64 rad instead (3.4.11). At 1 ksym/s, where 35 dB-Hz gives this
Es/N0, an update holds at most one term, which stays below 64 (32 T Rs / P) = 5.6 rad, so no limit is
reached. The measured gains are given in 3.4.13.

3.4.11 Limits and Assertions
----------------------------

Each integrator saturates at its width (frequency +-2^47 units, rate +-2^47 internal LSB, psi +-8 cycles).
The symbols of one channel must arrive at least 20 cycles apart, because the symbol path keeps its
per-channel state without forwarding. At the highest symbol rate of 256 ksym/s they are 364 cycles
apart. The COSTAS and FLL_WIDE terms saturate at +-16 rad. The FLL_NARROW terms are carried at a
quarter of their value and saturate at +-64, because at an Es/N0 of 5 dB in QPSK a clip at 16 would
cut the noise peaks of z^2 enough to lower the gain by about 8 %. The symbol filters average saturated inputs (X within
+-256, Re(z) within +-128 for the lock filter, abs(y)^2 within 64, in units of S^P) and cannot
overflow.

The error of an update of the symbol path is the mean of its terms, saturated at +-16 rad in COSTAS
and FLL_WIDE and at +-64 rad in FLL_NARROW. The limit acts on the mean and not on each term, because the mean has the
smaller noise. At 48 ksym/s in QPSK at 5 dB one FLL_NARROW term has a noise of about 18 rad, so a
limit of 16 rad on each term would lower the gain more than the same limit on the mean. The
FLL_NARROW error is carried at a quarter of its value (Q6.11), so the wider limit costs no width in
the gain multipliers.

Each integrator update is checked against a reference sum two bits wider, clamped at the limit
above. The assertions cover the frequency integrator after the rate and after the K2 term, the NCO
word, the rate integrator, the smoothed frequency and rate and psi, so a wrap or a wrong clamp is
reported at the update that made it. The lag, lock and frequency-error filters of the symbol path are
checked for a sum that leaves their width.

The engine asserts that a loop-branch sample never arrives while an update is in progress, that
``nco_o.valid`` is high only 64 cycles after a sample, that at most one strobe is set in a sampled
command, and that ``nco_o`` and ``status_o`` are known out of reset. The symbol path asserts that every
term it passes on carries the mode COSTAS, FLL_WIDE or FLL_NARROW, that the estimator block index stays
within 0 to 6, that the UQPSK normalizer never falls below its floor, that two symbols of one channel
are never in its pipeline together, and that its outputs are known.

3.4.12 Structure
----------------

The loop-branch path serves the channels in the fixed slot order of tg_chan (0, 1, 2, 3), one update
every 256 cycles, and keeps its per-channel state in rotating banks. Each bank holds one entry per
channel. The entry at the head belongs to the channel in service, and the bank shifts by one entry
once per update, so the stored state goes to the tail and the next channel comes to the head. No
channel select exists on the state. Each bank shift is driven by registered copies of one strobe, one
copy for every 64 flip-flops at most. The history ring of 3.4.7 rotates with the loop state, and its
oldest entry is read through a one-hot position held in two copies. Every step of an update reads
the head entry or the working registers loaded from it, and each pipeline stage holds at most one
multiplier or one adder wider than 16 bits. Every multiplier is at most 18 x 18 bits except the coast
restore product, which is 32 x 14 bits. Each first-order filter of 3.4.4
is formed in three stages (difference, shift and sum).

The per-channel terms that are not rotated (commands, settings, symbol sums, the symbol-path error
held between updates and the status fields) are read or written through a one-hot code of the
channel at the head. That code advances with the banks and is held in nine copies, three for the
command, one for the settings, one for the write enables of the engine's own status registers, one
for the discriminator and three for the symbol error, so that none drives more than about 64 loads.
The engine asserts that every loop-branch sample carries the channel at the head of the banks.

The following table gives the schedule of one update, in cycles counted from the cycle in which
``loop_i.valid`` is high.

========= ==========================================================================================
Cycle     Step
========= ==========================================================================================
0         sample register, command and setting of the channel at the head, restart strobes of the
          symbol path, history pointers
1         dwell count, oldest history position, symbol sums taken
2 to 4    bandwidth decision, history recall, lag products and block powers
3         gain and shift tables
6         coast restore value
7 to 24   power and lock filters, normalizers, discriminator outputs, symbol error
13 to 20  gain products, rate and frequency integrators, NCO word
20        mode, bw, freq and rate written to the status registers
22 to 26  smoother, phase deviation and its leak
25        discriminator bank shifts
27        history write
28        loop-state and history banks shift, head code advances
62        NCO word registered, ``nco_o.valid`` in cycle 63
========= ==========================================================================================

The following table gives the state bits of one channel.

============================================================== ==========
State                                                          Bits
============================================================== ==========
Loop state bank (frequency, rate, smoothed pair, psi, mode, bw,  246
dwell)
Discriminator bank (block count, block sums, block means,        612
power and lock filters, gears, skips, normalizers)
History ring (16 entries of 48 + 32 bits, pointer, count)       1,289
Status registers of the loop-branch path                         216
Symbol error sums, hold and amplitude                             66
============================================================== ==========

The symbol path of 3.4.10 reads its per-channel state at fixed stages of its own pipeline and is not
rotated, because its symbols arrive in the order of tg_demod.

The following table gives the multipliers.

============================================== ===========
Use                                            Multipliers
============================================== ===========
Lag products and block powers                  4
Normalizing multiplier of the discriminators   1
Loop filter gains K1, K2, K3                   3
Coast restore                                  1
Symbol error mean, energy and rate scale       1
Symbol path (3.4.10)                           20
============================================== ===========

The engine is divided into modules. tg_cloop holds the sequencer, the per-channel loop state, the
bandwidth control, the coast memory and the outputs. tg_cloop_disc holds the loop-branch discriminators
and lock detectors of 3.4.4 and 3.4.8, and tg_cloop_filt the gain products, the integrators, the
smoother and the phase deviation, which it forms from the working registers and returns for the
write-back. The symbol path is formed by tg_cloop_sym, tg_cloop_symind, tg_cloop_snr and
tg_cloop_symerr.

The following table gives the cycle, counted from the cycle in which ``loop_i.valid`` is high, in which
each field of ``status_o[c]`` first shows the result of the update. Fields not listed follow the symbol
path.

============================================= =========
Field                                         Cycle
============================================= =========
t_tick                                        2
amplitude (BPSK, QPSK, UQPSK)                 7
mode, bw, freq, rate                          22
lock_metric (PM)                              23
amplitude (PM)                                25
freq_lock, phase_lock, phase_var (PM)         26
phase_dev                                     28
============================================= =========

3.4.13 Measured Discriminator Gains
-----------------------------------

The gains were measured with the loop open on the unit testbench (``make cloop-gain``, two seeds per
point). The plant holds the carrier at a fixed phase or frequency offset from the NCO, the
discriminator output of every update is recovered from the K1 or K2 term, and its mean is divided by
the noise-free mean of the reference model at the same offset. The PM loops run at 35, 38 and 60 dB-Hz
of carrier C/N0 with 0.5 rad (PLL), +-1200 Hz (FLL_WIDE) and 300 Hz (FLL_NARROW). The symbol loops run
at the Es/N0 that these C/N0 give at 1 ksym/s (5, 8 and 30 dB), with the symbols sent at 32 ksym/s
(COSTAS, FLL_WIDE) and 48 ksym/s (FLL_NARROW) so that enough terms are averaged. COSTAS holds 0.5 rad
(0.25 rad in QPSK), FLL_WIDE an offset of +-0.2 Rs and FLL_NARROW P df Ts = +-0.1. Each half-symbol
integral is sent at the phase of its centre. Every figure has a 1-sigma error below 2 %, except the
QPSK FLL_NARROW figure at 35 dB-Hz (2.1 %).

The following table gives the measured gains. A COSTAS figure is given against the model at its
Es/N0, because the decision-directed mean away from zero error depends on Es/N0 by the slope of
3.4.10.2 (the model gives 0.876 and 0.921 of the noise-free QPSK value at 5 and 8 dB).

======================= =========== =========== =========== ==============================
Discriminator           35 dB-Hz    38 dB-Hz    60 dB-Hz    Reference
======================= =========== =========== =========== ==============================
PLL                     0.987       1.006       1.000       noise-free
FLL_WIDE                1.073       1.049       1.000       noise-free
FLL_NARROW              1.075       1.039       1.002       noise-free
COSTAS BPSK             0.997       0.999       0.997       model at the Es/N0
COSTAS QPSK             0.956       0.984       0.996       model at the Es/N0
COSTAS UQPSK            1.021       1.009       1.018       model at the Es/N0
FLL_WIDE BPSK           0.983       0.987       0.995       noise-free
FLL_WIDE QPSK           1.012       1.002       0.998       noise-free
FLL_WIDE UQPSK          0.983       0.986       0.996       noise-free
FLL_NARROW BPSK         0.983       0.999       0.991       noise-free
FLL_NARROW QPSK         0.965       0.955       0.984       noise-free
FLL_NARROW UQPSK        0.995       1.002       1.006       noise-free
======================= =========== =========== =========== ==============================

Every gain lies within 10 % of its reference and of its 60 dB-Hz value. The three FLL_NARROW symbol
rows were measured on commit 2e771d2 (``make cloop-gain CLOOP_GAIN_ARGS="--kinds qpsknarrow"`` and
``"--kinds symnarrow"``), after the FLL_NARROW error limit was widened to +-64 rad (3.4.11). With the
limit at +-16 rad the QPSK row read 0.744, 0.938 and 0.984. The other rows come from the RTL before
that change, which does not touch their paths, and have not been measured again. The reference model still limits the FLL_NARROW error at +-16 rad and gives 0.748 at 35 dB-Hz,
so the check of this figure against the model fails in ``make cloop-gain``. The symbol loops have not
been measured at 1 ksym/s itself.

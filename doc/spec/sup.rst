3.5 tg_sup
==========

tg_sup holds one supervisor per channel with the states IDLE, SEARCH, PULL_IN, TRACK and COAST. It alone
decides transitions. It commands tg_cloop's mode, loads, restores and steps, requests looks from tg_acq,
claims the carrier's window, runs the sideband test that rejects false locks in PM, counts cycle slips
and false locks, and reports every transition and detection as an event.

3.5.1 Ports
-----------

The following table lists the ports.

============== ===== ============================== ===================================================
Port           Dir   Type                           Description
============== ===== ============================== ===================================================
clk_i          in    logic                          ADC sample clock
rst_ni         in    logic                          Asynchronous reset, active low
cs_i           in    cs_sample_t                    Channel stream at R_CH, for the sideband test
tick_valid_i   in    logic                          Loop tick (the loop-branch sample valid)
tick_chan_i    in    logic [ChanW-1:0]              Channel of the tick
cfg_i          in    chan_cfg_t [NumChan]           Active channel configuration
loop_i         in    loop_status_t [NumChan]        Loop status from tg_cloop
demod_i        in    demod_status_t [NumChan]       Symbol timing lock and symbol amplitude from tg_demod
acq_grant_i    in    logic [NumChan-1:0]            Look granted to the channel
acq_i          in    acq_result_t                   Look result
time_i         in    logic [63:0]                   ADC sample count
cmd_o          out   loop_cmd_t [NumChan]           Loop mode and strobes
acq_req_o      out   acq_req_t [NumChan]            Look request per channel
claim_o        out   claim_t [NumChan]              Claimed carrier NCO word per channel
power_law_o    out   power_law_e [NumChan]          Acquisition-branch power law per channel
state_o        out   sup_state_e [NumChan]          Supervisor state
slips_o        out   logic [NumChan-1:0][15:0]      Cycle slips, saturating
false_locks_o  out   logic [NumChan-1:0][15:0]      False locks, saturating
event_o        out   event_t                        One event per cycle at most
============== ===== ============================== ===================================================

3.5.2 Operation
---------------

A channel is evaluated at each of its loop ticks (every 1024 cycles). Acquisition results are taken in
the cycle they arrive, and a modulation commit in the cycle after it is applied. Commands written at a
tick, on a result or on a commit are seen by tg_cloop at the channel's next tick, and the strobes (load,
restore, step) are cleared in the cycle after that tick. The loop status read at a tick is the one
written after the previous tick of the channel.

A lock update is every 32nd tick of the channel, counted from reset. tg_cloop updates its lock
indicators once per 32 ticks, so every indicator value is examined exactly once. Counts of updates use
lc = max(1, ``cfg.loop.lock_count``). The lock indicator is phase_lock and freq_lock together. It is
the condition for entering TRACK as well as for staying there, so a channel never enters TRACK on an
indicator that would at once count towards its exit. In BPSK, QPSK and UQPSK tg_cloop derives both
flags from symbols (phase_lock from cos Pφ), and the supervisor uses them in the same way.

The FLL condition is freq_lock in PM. In BPSK, QPSK and UQPSK it is freq_lock together with
``demod_i[c].timing_lock``, because the FLLs of these modes work on symbols. There freq_lock states
that the filtered frequency error is within Rs / (64 pi P) (tg_cloop 3.4.10.5), so the FLL condition
gates the entry to COSTAS on a frequency error that COSTAS can pull in at every symbol rate.

A channel whose ``cfg.enable`` is low is held in IDLE in every cycle. Its counters, requests, strobes,
pending events and slip state are cleared, ``cmd_o`` holds HOLD with rate 0, and its claim is removed.
The EvState event of its transition to IDLE is the exception. It stays pending until it is taken.
The slip and false-lock counters are kept until reset.

3.5.3 State Transitions
-----------------------

The following table lists every transition. Each one raises EvState with arg[5:3] the old state and
arg[2:0] the new state (encoding of ``sup_state_e``).

========== ============ ===================================================== ===========================================
From       To           Condition                                             Action
========== ============ ===================================================== ===========================================
any        IDLE         enable low                                            as 3.5.2
IDLE       SEARCH       enable high                                           load nominal, rate 0, HOLD
SEARCH     PULL_IN      AcqDetect result                                      load extrapolated estimate, FLL_WIDE
PULL_IN    TRACK        sub-mode PLL or COSTAS and the lock indicator for lc  step of zero, which clears the coast
                        consecutive updates                                   memory of tg_cloop
PULL_IN    SEARCH       ``cfg.loop.pullin_timeout`` ticks in PULL_IN          load nominal, rate 0, HOLD, reacq
TRACK      COAST        lock indicator low for lc consecutive updates         restore, HOLD, also EvLockLoss
TRACK      PULL_IN      sideband test fits a non-carrier pattern              step by the implied offset, FLL_NARROW,
                                                                              also EvFalseLock
COAST      PULL_IN      carrier power test (3.5.5) passed for lc consecutive  FLL_NARROW, integrators kept
                        updates, after it has failed once in COAST or after
                        8192 ticks
COAST      SEARCH       ``cfg.loop.coast_timeout`` ticks in COAST             load nominal, rate 0, HOLD, reacq
========== ============ ===================================================== ===========================================

A time-out value of zero disables that time-out.

The loss-of-lock bound is proved. Once the lock indicator is low at a lock update in TRACK, and stays
low, the channel is in COAST after exactly lc lock updates, that is within 32 lc ticks plus one cycle.
From the moment the carrier is lost, the detection delay adds the lock filter response of tg_cloop (3.4.8).

3.5.3.1 PULL_IN Sub-Modes
~~~~~~~~~~~~~~~~~~~~~~~~~

PULL_IN runs the loop through the sub-modes FLL_WIDE, FLL_NARROW and a phase sub-mode, which is PLL in
PM and COSTAS in BPSK, QPSK and UQPSK. Entry from SEARCH loads the detection with its rate and starts at
FLL_WIDE. Entry from COAST or after a false lock starts at FLL_NARROW. In the suppressed-carrier modes
FLL_WIDE is the half-symbol FLL of tg_cloop, which needs no symbol timing, and it runs while the symbol
synchronizer of tg_demod acquires. FLL_NARROW there works on the symbols raised to the power P, so it is
entered only after the FLL condition, which includes ``demod_i[c].timing_lock``, has held for a run of
lc.

The sub-mode sequence is the same after a line search and after a template search, and only the wide
stage differs. Below the crossover (``cfg.demod.sym_rate`` < ``cfg.acq.line_min_rate``) the template
search leaves up to a quarter of the symbol rate, and FLL_WIDE pulls it in at its full gain. At and
above the crossover the line search leaves a few hertz, far less than the noise of the symbol FLLs
at these rates. tg_cloop then scales both FLL errors down with the symbol rate (3.4.10.3), so the FLL
stages hold the detected frequency and rate while timing is acquired and freq_lock confirms the
frequency error, and COSTAS removes the residual. Both stages then need only LineMin instead of
WideMin and NarrowMin. The following table gives the suppressed-carrier pull-in at the line-search
rates, with s = b - 19.

============ ===================================== ==========================================
Sub-mode     Loop                                  Leaves when
============ ===================================== ==========================================
FLL_WIDE     half-symbol FLL, error / 2^s          FLL condition for lc, LineMin elapsed
FLL_NARROW   FLL on z = y^P, error / 2^floor(s/2)  FLL condition for lc, LineMin elapsed
COSTAS       Costas loop at max(cfg bw, Bw300)     lock indicator for lc (TRACK)
============ ===================================== ==========================================

The sub-mode is examined at every lock update. The following table lists the changes. A run counts
consecutive lock updates, and the time in a sub-mode counts ticks from its entry. These changes raise
no event.

============ ============ ==============================================================================
From         To           Condition at a lock update
============ ============ ==============================================================================
FLL_WIDE     FLL_NARROW   FLL condition for a run of lc, and at least WideMin ticks in FLL_WIDE
FLL_NARROW   FLL_WIDE     FLL condition low for a run of lc
FLL_NARROW   phase        FLL condition for a run of lc, and at least NarrowMin ticks in FLL_NARROW
phase        TRACK        lock indicator for a run of lc (the transition of 3.5.3)
phase        FLL_WIDE     FLL condition low for a run of lc, or PhaseMax ticks in the phase sub-mode
============ ============ ==============================================================================

The constants are listed below.

============ ================================ ==========================
Constant     Ticks                            Time
============ ================================ ==========================
WideMin      1024                             11.2 ms
NarrowMin    1024                             11.2 ms
LineMin      256                              2.81 ms
PhaseMax     4096 in PM, 4096 + 2^(35 - b)    44.9 ms in PM, 764 ms at
             otherwise                        1 ksym/s
============ ================================ ==========================

In BPSK, QPSK and UQPSK, b is the position of the leading one of ``cfg.demod.sym_rate``, taken as 16
when it is lower. tg_cloop keeps phase_lock low for the first 256 symbols of COSTAS (3.4.10.5), and
2^(35 - b) ticks are between 512 and 1024 symbol periods, so the phase sub-mode always lasts long enough
for the lock indicator to be tested.

A run of lc updates with freq_lock can end a stage within a few milliseconds of a load, while the
filters of tg_cloop restart as running means and the FLL has hardly moved. The minimum times keep each
FLL running for 11.2 ms, about 0.6 of the envelope time constant of the wide FLL (18.7 ms) and 0.2 of
that of the narrow FLL (50 ms). They are short because the pull-in time at high C/N0 grows by their
sum.

In PM, when another enabled channel's nominal word lies within 64 bins (64 2^22 NCO LSB, 11.4 kHz) of
the channel's own, FLL_NARROW takes the place of FLL_WIDE. Entry from SEARCH then starts at FLL_NARROW,
the phase sub-mode returns to FLL_NARROW (with its stage time started again), and FLL_NARROW does not
return to FLL_WIDE. The wide FLL averages blocks of 8 ticks, which pass a carrier 3 kHz away almost
unattenuated, so with two spacecraft of equal power it settles between them. The narrow FLL averages 32
ticks, whose response has its first null at 2.85 kHz. At 50 dB-Hz a detection leaves an error of tens
of hertz, well inside the narrow FLL's range of +-1.42 kHz.

The return to FLL_WIDE covers the cases in which a stage ends with a large error. The freq_lock metric
repeats every 2.85 kHz of error (3.4.8), and the narrow FLL has a stable point at every multiple of that
spacing. A narrow FLL that has settled there keeps freq_lock, but the phase loop never locks, so
PhaseMax returns the channel to the wide FLL, whose discriminator keeps its sign up to 5.69 kHz.
PhaseMax is 2.7 times the shortest time from the entry to the phase sub-mode to TRACK (16.9 ms with
lc = 16, the 32 lock updates of the lock filter restart and then lc more). A run of lc updates without
the FLL condition sends FLL_NARROW and the phase sub-mode back to FLL_WIDE as well. Each return starts
the stage times again, and the PULL_IN time-out still bounds the whole pull-in.

3.5.4 Search
------------

In SEARCH ``acq_req_o[c].pending`` is high from the first cycle after the load of the centre has been
seen by tg_cloop until a result for the channel arrives. It is low for at least one cycle after each
result. ``centre`` is the NCO word held during the look, ``reacq`` is set when SEARCH was entered from
PULL_IN or COAST, and ``power_law`` equals ``power_law_o[c]``.

``power_law_o[c]`` is PowerX1 in PM. In BPSK and UQPSK it is PowerX2, and in QPSK PowerX4, when
``cfg.demod.sym_rate`` >= ``cfg.acq.line_min_rate``. Below that rate it is PowerX1 (template search).

The result kinds are handled as follows.

============ =========================================================================================
Kind         Action
============ =========================================================================================
AcqNone      request again, after loading the next sub-band's centre at the end of a dwell (3.5.4.1)
AcqRecentre  load freq = ``acq_i.freq``, rate 0, HOLD, then request again with the new centre
AcqDetect    load freq = freq + rate n and rate, with n = ((time_i - t_ref) >> 10) + 1 ticks, FLL_WIDE
============ =========================================================================================

``acq_i.freq`` is taken as the NCO setting that puts the carrier at zero frequency (Q40.8). The added
tick covers the wait until the load is seen, within 1024 cycles. A SEARCH time-out
(``cfg.acq.search_timeout`` ticks without detection) raises EvAcqTimeout and restarts the count, and
the search continues.

3.5.4.1 Sub-Bands of the Line Search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With PowerX2 or PowerX4 a look sees the carrier at p times its offset from the centre (p = 2 or 4). The
part of the usable band of tg_acq below its guard band (1536 bins, 3.3.2) then covers carrier offsets
up to H = 1536/p bins. When ``cfg.acq.search_bins`` exceeds H, the centre is stepped through sub-bands of
width 2H around the nominal word. Sub-band j has the centre ``cfg.nominal`` + j 2H 2^22 (NCO word), and
they are visited in the order j = 0, +1, -1, +2, -2 and so on. A sub-band j other than 0 is used while
its inner edge (2 abs(j) - 1) H is below ``search_bins``. After the last one the order starts again at 0.
In PM and in the template search (PowerX1) the centre is never stepped. The sequence of each channel
is kept by its own ``tg_sup_band``, which precomputes the next centre word two cycles after each step.

The following table gives the sub-bands for a search window of +-250 kHz (``search_bins`` = 1405).

====== ============= ========= ==================================
p      H             Count     Centres from the nominal
====== ============= ========= ==================================
2      768 bins      3         0, +-273.4 kHz
4      384 bins      5         0, +-136.7 kHz, +-273.4 kHz
====== ============= ========= ==================================

A sub-band is held for at most M looks (M = 8 if ``cfg.acq.m8``, else 4). From its second look on, the
dwell ends early when the look's peak does not agree with the previous look's. The peak is the bin of
``acq_i.freq`` of the AcqNone result (bits 47:30), and the two agree when the new peak lies from 4K bins
below to 4K - 1 bins above the previous one (K = 1 << ``cfg.acq.k_log2``, distance taken modulo 2^18).
At 10 kHz/s a carrier moves about 1.5K bins between two looks of one channel while four channels share
the queue, so the limit leaves a margin for the spread of the peak. A line in the sub-band that passes
the ratio test returns the same peak at every look and keeps the dwell until the detection at its M-th
look. A sub-band of noise alone gives peaks that seldom agree, so it costs two looks instead of M. The
cut loses no detection that the full dwell would give, because a detection needs M passing looks in a
row, and a look whose peak has moved away from a line did not pass with it. The AcqNone result that ends
a dwell loads the centre of the next sub-band with rate 0 in HOLD, and the next request follows after
the same wait as after a recentre.

The following table gives the looks of one channel until its detection for a line in each sub-band of
the x^4 search, with M = 4 and no agreement on noise.

=========== ================= ===================
Sub-band    Looks with M      Looks with the cut
=========== ================= ===================
0           4                 4
+1          8                 6
-1          12                8
+2          16                10
-2          20                12
=========== ================= ===================

With four channels searching and K = 1, each channel receives a look about every 25 ms (15 looks in the
first 100 ms of ``make run-test T=backend_bpsk_line``), so 20 looks take about 500 ms and do not fit
400 ms, while 12 take about 300 ms. A channel that detects stops requesting, and the looks of the others
then follow more often.

An AcqRecentre result loads the reported frequency as in the table above and starts a new dwell of M
looks there. The order then continues with the sub-band after the one that was interrupted. Every entry
to SEARCH starts at sub-band 0, where the nominal word is loaded.

The centre is loaded only between a result and the next request, so every look is captured at one
centre and carries it in ``acq_req_o[c].centre``. The M-window of tg_acq is kept across a step. Its
entries hold the NCO word of the peak and the look start time, so entries from different centres lie on
one frequency axis and enter the fit alike. A look without a candidate enters with its flag clear, so
after a step a detection needs M passing looks, which the dwell at one centre allows. A line seen both
before and after a step is at the same NCO word in both entries and is detected across the step.

3.5.5 Coast
-----------

On entry to COAST the loop restores the smoothed frequency and rate from before the fade (tg_cloop
3.4.7, 3841 to 4096 ticks back) and extrapolates with the rate in HOLD. The coast memory holds only
values from the current TRACK period, because the step of zero issued on entry to TRACK empties the
history of tg_cloop and keeps the smoothed frequency and rate. A TRACK period shorter than 256 ticks
leaves the history empty, and the restore then uses the smoothed values.

The return of the carrier is detected by a power test on an amplitude a. In PM a is
``loop_i[c].amplitude``. In BPSK, QPSK and UQPSK there is no carrier line, and a is the symbol amplitude
S of ``demod_i[c].amp``, which tg_demod forms from the symbol moments without a bias from noise. At
every lock update in TRACK with the lock indicator high, the supervisor keeps a as the reference. In
COAST the test passes at a lock update when 4 a >= 3 times the reference, that is when the power
estimate is at least 9/16 of the value before the fade. The PM estimate uses the magnitude of the lag
product, which loses less than 1 dB for a frequency error up to 500 Hz, so the test does not depend on
the accuracy of the coasted frequency. The symbol amplitude is taken from whole-symbol integrals, which
lose less than 1 dB while the frequency error stays below a quarter of the symbol rate. When the test passes for lc consecutive updates the
channel returns to PULL_IN at FLL_NARROW from the coasted frequency without a search. The power filters
of tg_cloop still hold the faded carrier for a few time constants after COAST is entered, so the
return waits until the test has failed at one update in COAST, or until 8192 ticks (89.9 ms) have
passed there.

3.5.6 Sideband Test
-------------------

In PM, while a channel is in TRACK with at least one tone enabled, the sideband test checks that the
loop holds the carrier. One test engine serves the eligible channels in turn. A channel that has had
no finished test since it entered TRACK is served ahead of the others, and the order is round robin
among such channels as among the others. A test is finished when its fit has run to its end, whatever
its verdict, and a discarded test does not count. The rule matters after a false-lock step. The channel
then re-enters TRACK on the line the step reached, and in plain round robin it would wait for a test of
every other tracking channel (up to three test windows) before its own, once for every further line
that a wrong choice leads to.

A test measures the power at each position of the table below, relative to the NCO. A position is
measured by mixing the channel stream of the tested channel to its offset and integrating coherently
for T = 145,833 channel samples (25 ms), and its power is w_p = abs(y_p)^2. Every position of one test
is integrated over the same samples. The loop branch cannot serve as the input, because it passes only
+-45.6 kHz, and its CIC leaves a 100 kHz line 42 dB down and aliased to 8.85 kHz. The test length is
fixed, and ``cfg.loop.sbt_window`` is not used.

The fit reads the powers in the order given in the following table, where +f_k is the frequency +f_k
in the channel stream (the line n + e_k) and (j, k) is the pair of the two enabled tones of largest
peak index, the lower tone number first when indices are equal and j < k.

=========== ======================= ==========================================================
Index       Position                Taken for
=========== ======================= ==========================================================
0           0 (the locked line)     every test
1 + 2k      +f_k                    every enabled tone
2 + 2k      -f_k                    every enabled tone
11 + 2k     +2 f_k                  every enabled tone
12 + 2k     -2 f_k                  every enabled tone
21, 22      +f_j +f_k, -f_j -f_k    the pair
23, 24      +f_j -f_k, -f_j +f_k    the pair
25, 26      +750 kHz, -750 kHz      every test (floor)
27, 28      +850 kHz, -850 kHz      every test (floor)
=========== ======================= ==========================================================

3.5.6.1 Positions and Hypotheses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A hypothesis is a lock on the line at offset o_h = sum n_k f_k from the carrier. The hypotheses are
the carrier (n = 0), either first sideband of every enabled tone (n = +-e_k), every two-tone
cross-product (n = +-e_j +-e_k for j < k) and the lines at +-2 f_k of every enabled tone. Their codes
run in the order of the following table over the enabled tones, skipping disabled ones.

=============== =========================================================
Code            Hypothesis
=============== =========================================================
0               carrier
1 + 2k          upper sideband of tone k (n = +e_k)
2 + 2k          lower sideband of tone k (n = -e_k)
16 + 4 i + s    cross-product of pair i (pairs (0,1), (0,2) ... (3,4)), s = 0 for +j+k, 1 for +j-k,
                2 for -j+k, 3 for -j-k
56 + 2k         line at +2 f_k (n = 2 e_k)
57 + 2k         line at -2 f_k (n = -2 e_k)
=============== =========================================================

A line position is kept when all of the following hold:

1. Its tones are enabled.
2. Its offset lies within the channel-stream passband (abs(offset) <= 1.0 MHz, 736,280,111 in tone
   words).
3. No other line position whose tones are enabled lies within 4/T (160 Hz, 117,805 in tone words) of
   it.
4. No line of the tone set that meets the position moves its power by 2 % or more of the pattern's
   largest value, with the NCO on the centre of any hypothesis (below).

Where two lines lie within 4/T of each other, they add at the position with an unknown relative phase,
and no pattern predicts its power. A position that is not kept takes no part in the fit or in any
hypothesis. Hypotheses whose offsets lie within 4/T of each other call for the same step, and only the
first in code order is kept. A test with fewer than three kept positions gives no verdict.

Rule 4 covers the lines of all orders up to eight of two enabled tones j < k. These lines meet through a
relation r = a e_j + b e_k, where a runs from 1 to 8 and b from -8 to 8 without 0, when
abs(a f_j + b f_k) <= 117,805 in tone words. With the NCO on the centre n_h of a hypothesis h whose tones
are enabled, merged hypotheses included, position p holds the line n_h + d_p, and the lines
n_h + d_p + r and n_h + d_p - r of every relation meet it. Such a line counts when none of its orders
exceeds 8. Added in phase, a line of power e^2 moves the power a^2 of the hypothesis line by
e^2 + 2 a e, and the position is left out when that is at least 0.02 times the largest pattern value of
h over the positions whose tones are enabled. A tone set with more than eight relations gives no
verdict. Lines that meet only through three or more tones are not covered.

The rule depends only on the tone set. It is computed at the start of every test from the copy of the
tone set, while the window runs, in the fixed-point forms of the following table. The reference model
follows them exactly.

================== ========================================================================================
Quantity           Form
================== ========================================================================================
Relations          pairs (j, k) in the order (0,1), (0,2) ... (3,4), then a from 1 to 8, then b from -8 to
                   -1 and 1 to 8. The first eight are held, and a ninth leaves every position out
P(n)               line power, 2^17 - 1, then for every enabled tone in tone order (P J^2) >> 16 with the
                   J^2 table of orders 0 to 8 (3.5.6.2), and 0 when an order exceeds 8
L_h                (max_p P(n_h + d_p) x 1311) >> 16, over the positions whose tones are enabled
Left out           u = P(n_h + d_p +- r) is not 0, and u >= L_h or 4 P(n_h + d_p) u >= (L_h - u)^2
================== ========================================================================================

The floor positions are fixed at +-750 and +-850 kHz, and the floor of a tone set with lines near
those offsets is raised by them. The rule intended for the floor places it in the middles of the four
widest gaps between the lines of up to fourth order seen from every hypothesis centre, and it is not
built. With five tones there are 3553 such lines (every order at most 4, at most 6 in all), seen
from 61 centres, and the widest gaps among about 217,000 offsets call for a sort that a sequential
setup cannot make before the window starts. The rule is therefore to be restated, for example over
the lines above a power limit, before it is built.

The positions that the rules keep are listed below for some tone sets (``make sb-model``, coverage
stage, and the reference model's layout of the test).

======================== ========================================================== ==========
Tone set                 Kept positions                                             Verdict
======================== ========================================================== ==========
100 kHz, 0.8 to 1.4 rad  0, +-f_1, +-2 f_1                                          yes
100 and 30 kHz, 1.8 rad  all 13                                                     yes
100 and 50 kHz, 1.8 rad  none. 0 meets -f_1 + 2 f_2, +-f_1 meet +-2 f_2, and so on  no
100 and 50 kHz, 1.0 rad  none, as at 1.8 rad                                        no
100 and 20 kHz, 1.0 rad  0, +-f_1, +-f_2, +-2 f_1, +-(f_1 + f_2)                    yes
100 and 20 kHz, 1.8 rad  none                                                       no
100, 20 and 4 kHz, 1.0   0, +-f_1, +-f_2, +-f_3, +-2 f_1, +-(f_1 + f_2)             yes
======================== ========================================================== ==========

Tones in a ratio of 2 put a line of one tone on every position of the other (f_1 = 2 f_2 puts
-f_1 + 2 f_2 on the carrier), so a carrier lock of 100 and 50 kHz tones has no verdict at any index, and
``make run-test T=sup_sbt_harmonic`` expects none at 1.0 and 1.8 rad. At 1.0 rad a ratio of 5 keeps
9 positions, because the lines that meet there are of fourth and fifth order and too weak to move the
others.

3.5.6.2 Fit
~~~~~~~~~~~

The floor F is the mean of the four floor powers, and x_p = w_p - F is used at every kept position.
The expected power of hypothesis h at position p is E_hp = prod_k J_{abs(n_k + d_kp)}(m_k)^2, where
d_p is the line of position p and m_k the programmed peak index of every enabled tone. Each
hypothesis is fitted with one free amplitude. Its residual is

    R_h = X - S_h, with X = sum_p x_p^2 and S_h = (sum_p x_p E_hp)^2 / sum_p E_hp^2,

taken only when sum_p x_p E_hp is positive. The best hypothesis h* other than the carrier is the one
with the least residual, the first in code order on a tie. The lock is false when R_h* <= R_0 / 2,
that is X + S_0 <= 2 S_h*, or when no residual of the carrier exists. Otherwise the carrier holds,
and so it does when no hypothesis other than the carrier has a residual.

The fit gives no verdict when the pattern of a kept hypothesis h lies within 5 % of the carrier
pattern, that is when the carrier pattern leaves less than 5 % of the energy of E_h unexplained,
20 D_h^2 > 19 B_0 B_h with D_h = sum_p E_0p E_hp. The two hypotheses then fit any measurement almost
equally, and a choice between them would follow the noise. This rule depends only on the tone set, and a
hypothesis whose pattern is all zero takes no part.

The fit works in the fixed-point forms of the following table, and the reference model follows
them exactly.

===================== ===========================================================================
Quantity              Form
===================== ===========================================================================
J^2                   table of J_0^2 to J_8^2, Q0.16, over 0 to 8 rad in steps of 1/32 rad, each
                      entry at the middle of its step, addressed by bits 15:8 of the Q3.13 index
F                     (w_25 + w_26 + w_27 + w_28) >> 2
x_p                   w_p - F, shifted so that the largest abs(x_p) has its leading one at bit 16
                      (right shifts round towards minus infinity), 18-bit signed
E_hp                  2^24 - 1, then for every enabled tone in tone order (E J^2) >> 16
E_hp, scaled          shifted left so that the largest E_hp of the hypothesis has bit 23 set, and a
                      hypothesis whose E_hp are all zero is skipped
X                     sum of x_p^2
C_h                   sum of x_p E_hp
B_h                   sum of (E_hp^2 >> 24)
S_h                   floor(((C_h >> 14)^2 << 4) / B_h), saturated at 2^40 - 1
D_h                   sum of (E_0p E_hp >> 24), with both patterns scaled
===================== ===========================================================================

If the lock is false, the supervisor raises EvFalseLock with the code of h* as its argument, counts
it, steps the NCO by -o_h* (``cmd.step``, step_freq = -(sum n_k f_k) << 13 in frequency units) and
re-enters PULL_IN at FLL_NARROW. The step is formed from the tone set held since the start of the
test and is registered when the fit ends, so a commit after that cannot change it.

A test carries the setting generation (``cfg.gen``) of its channel at its start. It is discarded
with no verdict, step or event when the channel leaves TRACK, or when the generation of the channel
moves on, before its fit ends. The channel is then tested again under its new setting in the usual
order. The position setup, mixers, read-out and fit that a discarded test has begun run to their end,
and the next test starts only after all of them are done, so that no sample, sum, power or position
of the discarded test reaches the next channel. The wait is at most the setup time or the fit time.

3.5.6.3 Test Engine
~~~~~~~~~~~~~~~~~~~

At the start of a test the engine copies the enables, frequencies and indices of the channel's tone
set and its generation. The copy is taken through one-hot copies of the channel pointer, one per
tone, because the binary pointer as a select would load every bit of the four tone sets. The pair
(j, k) is derived once from the copy and serves both the mixers and the fit.

The engine measures all positions of a test in one pass over the samples. A sample of the tested
channel arrives every 16 cycles, and in the following cycles one slot per cycle turns it by one mixer
phase. A slot gives the upper and the lower position of its phase, (I + jQ) e^(-j phase) and
(I + jQ) e^(+j phase), so fifteen slots serve all 29 positions. The slots are listed below.

=========== ============================ ===========================
Slot        Mixer phase                  Positions
=========== ============================ ===========================
k (0 to 4)  phi_k = n f_k                1 + 2k, 2 + 2k
5 + k       2 phi_k                      11 + 2k, 12 + 2k
10          phi_j + phi_k                21, 22
11          phi_j - phi_k                23, 24
12, 13      the floor phases             25 to 28
14          0                            0
=========== ============================ ===========================

The phase of tone k is stepped by f_k in slot 5 + k, after its own and its doubled use, so the pair
slots use the phases of the next sample. That turns their sums by a constant phase and leaves their
powers unchanged. The carrier is mixed with phase 0 through the same sine table and multipliers, so
every position has the same gain. Each product sum is shifted right by 2 and added into a rotating
bank of sixteen entries of four 48-bit sums. The bank turns by one entry in every cycle, so the entry
of the slot whose products arrive is always at its head, and no position select is needed.

After the last sample the bank is read from slot 0 over two turns (upper positions, then lower), each
sum is shifted right by 22 and saturated to 24 bits, and its power is written to the position's
48-bit register. The fit then reads the powers and its own banks through one-hot position selects,
and every step of the fit uses the one shared multiplier, whose next product is issued only after the
last one has been taken.

Two cycles after the copy is taken, the position setup of the fit starts on it and walks the rule 4
of 3.5.6.1 with one 18 x 18 multiplier. It first walks the relations of every enabled pair, one sum
of a f_j + b f_k per cycle. When it finds any, it takes the band of every position through a
pipeline of four stages and then walks every hypothesis whose tones are enabled, first
over the positions for the largest pattern value, then over the kept positions against each relation
line of either sign, and it forms every line power one tone at a time through the J^2 table, which it
shares with the fit. The walk ends long before the window does, and the fit takes the positions it
leaves out when it starts.

The following table gives the engine's sizes and times.

============================================ =================================================
Quantity                                     Value
============================================ =================================================
Positions per test                           25 line positions and 4 floor positions
Test window                                  145,833 samples of the channel, 25.0 ms
Read-out, last product to fit start          at most 64 cycles
Fit time (``make run-test T=sup_fit_noise``) at most 100,000 cycles (1.07 ms), 81,301 seen
Setup time, from the test start              at most 1,200,000 cycles (12.9 ms), 655,906 seen
                                             (``make run-test T=sup_fit_relations``)
Mixer multipliers                            4 of 16 x 16 (one complex turn per cycle)
Power multipliers                            6 of 12 x 13 (one power per cycle)
Fit multiplier                               1 of 34 x 34 from four 17 x 18 partial products
Setup multiplier                             1 of 18 x 18, two stages
Setup relations                              8 x 16 bits
Adders per cycle                             one 32-bit phase step, one 32-bit pair phase, two
                                             floor phase steps, four 48-bit bank sums
Rotating bank                                16 x 4 x 48 = 3072 bits
Position powers                              29 x 48 = 1392 bits
Fit banks                                    25 x 18 (x_p), 25 x 24 (E_hp) and 25 x 24 (E_0p)
                                             bits
============================================ =================================================

A test takes at most 25.0 ms and 1.1 ms of fit, and a channel waits for at most three other
channels' tests, so its tests are at most 4 (25.0 + 1.1) = 105 ms apart, and 150 ms is allowed for
the step and the pull-in from FLL_NARROW. A false lock that needs two tests is then back in TRACK on
the carrier within 2 (105 + 150) = 510 ms, about half the 1 s of use case 2.

The bound holds only while the loop keeps its lock on the false line. ``make run-test
T=backend_falselock`` fails on this RTL. Its channel 1, forced onto +2 f_1 of one tone of 1.4 rad at
60 dB-Hz 10 ms after it entered TRACK, lost phase lock 32 ms after the force and went to COAST at
38 ms, while its first test waited behind the tests of two channels that had entered TRACK before
it. The line is 8.7 dB below the carrier, a step that the lock detector of tg_cloop, as specified,
reads as a lost carrier until its normalizer follows. The channel then stayed in COAST on the line to
the end of the run, and the lock was never flagged. With the tg_acq from before its strongest-maximum
candidate rule the channels entered TRACK in another order, channel 1 was tested first and its lock was flagged 30 ms after the
force. The other three forces of the run were flagged 17 to 90 ms after the force, each with
the forced line's code, and were in TRACK on the carrier 48 to 119 ms after it.

3.5.6.4 Error Probabilities
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model measures every position as the test does. Each line of the PM tone set (Bessel
amplitudes up to eighth order, with random tone phases in each trial) leaks into each position
through the response of an integrate-and-dump of T R_CH samples. Every position carries complex noise
of N0/T, correlated between positions as the overlap of their mixers gives. The model's extended test
applies the position rules of 3.5.6.1 in floating point, over every line of the spectrum up to eighth
order rather than the relations of one pair, and it places the floor positions by the widest-gap rule,
which the RTL does not build. For comparison
it also models the earlier centred test, which measured 0 and +-f_k only in blocks of 2048 channel
samples, added the block powers, scored the squared correlation of centred patterns and kept the
carrier when its pattern explained 15/16 of the measured power. The model leaves out the loop
phase noise, the fixed-point widths, tone Doppler (the tone aiding is taken as exact) and any change
of level during a test. Its position powers agree with those of sampled channel-stream PM to within
four standard errors at every position, and its floor with N0/T to within 20 % (``make sb-model``,
check stage).

A lock is taken on every line of the extended hypothesis set, and a test moves it by the step of its
verdict. A step that lands on a line of up to third order whose own C/N0 is at least 30 dB-Hz is
followed by a further test there, and any other step counts as not cleared. The share cleared in two
tests follows from the landing shares of single tests. Each case ran 5000 tests per line and 25,000 on
a carrier lock, with fixed seeds (``make sb-model SB_TRIALS=5000 SB_ARGS=--lines``). The
single tone is at 100 kHz and the two tones are at 100 and 30 kHz, as in the use case 2 trials, where
one tone runs at 45 dB-Hz and two tones at 55 dB-Hz.

The following table compares the two tests in the model. The carrier column gives the share of tests that move a
carrier lock. The sideband column gives the largest share, over the locks on +-f_k and +-f_j +-f_k,
of tests that do not step onto the carrier. The 2f column gives the largest share of locks on a 2f_k
line that the test keeps as a carrier lock. The last column gives the least share, over every line, of
locks that are on the carrier after two tests.

=================== ===== =============== ======== =============== ======= ==============
Tone set            C/N0  Test            Carrier  Sideband        2f kept Cleared in two
=================== ===== =============== ======== =============== ======= ==============
0.8, 1.0 or 1.2 rad 45    centred, 25 ms  0        0               \-      100 %
0.8, 1.0 or 1.2 rad 45    extended        0        0               \-      100 %
0.8, 1.0 or 1.2 rad 60    centred, 25 ms  0        0               0       100 %
0.8, 1.0 or 1.2 rad 60    extended        0        0               0       100 %
1.4 rad             40    centred, 25 ms  0        65.3 % (+f1)    \-      57.4 %
1.4 rad             40    centred, 100 ms 0        84.6 % (-f1)    \-      28.4 %
1.4 rad             40    extended        0        0.08 % (-f1)    \-      100 %
1.4 rad             45    centred, 25 ms  0        0.06 % (+f1)    0       99.94 %
1.4 rad             45    extended        0        0               0       100 %
1.4 rad             60    centred, 25 ms  0        0               0       100 %
1.4 rad             60    extended        0        0               0       100 %
two, 1.8 rad rms    45    centred, 25 ms  19.7 %   59.9 % (-f1-f2) \-      32.3 %
two, 1.8 rad rms    45    centred, 100 ms 1.58 %   42.4 % (-f1+f2) \-      56.7 %
two, 1.8 rad rms    45    extended        0        0               \-      100 %
two, 1.8 rad rms    55    centred, 25 ms  0        28.3 % (-f2)    37.1 %  50.0 %
two, 1.8 rad rms    55    centred, 100 ms 0        13.0 % (-f2)    22.5 %  74.2 %
two, 1.8 rad rms    55    extended        0        0               0       100 %
two, 1.8 rad rms    60    centred, 25 ms  0        13.5 % (+f2)    24.4 %  72.5 %
two, 1.8 rad rms    60    centred, 100 ms 0        1.36 % (+f2)    8.26 %  91.7 %
two, 1.8 rad rms    60    extended        0        0               0       100 %
=================== ===== =============== ======== =============== ======= ==============

A dash marks lines below 30 dB-Hz, which are taken as too weak to hold a lock. The centred test has no
hypothesis for the 2f_k lines, so a lock there needs two tests at least. With the register reset value
(a 100 ms test) and four channels only one test fits within 1 s. Its two-test column therefore shows
the separation alone and not the use case 2 clearing.

The integration time and the margin were chosen from the cases that fail first, which the following
table lists for the extended test. The other cases of the study gave no more errors at any of these
settings.

================ ===== ====== ====== ======== ========= ==============
Tone set         C/N0  T      Margin Carrier  Sideband  Cleared in two
================ ===== ====== ====== ======== ========= ==============
1.4 rad          45    5 ms   1/2    0        1.06 %    99.99 %
1.4 rad          45    5 ms   1/4    0        3.46 %    99.88 %
1.4 rad          45    10 ms  1/2    0        0.04 %    100 %
1.4 rad          45    10 ms  1/4    0        0.16 %    100 %
1.4 rad          45    25 ms  1/2    0        0         100 %
1.4 rad          45    25 ms  1/4    0        0         100 %
1.4 rad          40    10 ms  1/2    0.01 %   4.20 %    99.83 %
1.4 rad          40    25 ms  1/2    0        0.08 %    100 %
two, 1.8 rad rms 45    5 ms   1/2    0.15 %   6.94 %    99.49 %
two, 1.8 rad rms 45    5 ms   1/4    0        33.0 %    89.0 %
two, 1.8 rad rms 45    10 ms  1/2    0        0.58 %    100 %
two, 1.8 rad rms 45    10 ms  1/4    0        4.62 %    99.78 %
two, 1.8 rad rms 45    25 ms  1/2    0        0         100 %
two, 1.8 rad rms 45    25 ms  1/4    0        0.02 %    100 %
================ ===== ====== ====== ======== ========= ==============

Errors appear at 10 ms and grow fast below it, so 25 ms leaves 4 dB of C/N0 over the first errors
and room for the losses that the model leaves out. A margin of 1/2 flags false locks more often than
1/4, and with it no carrier lock was moved at 10 ms or more from 45 dB-Hz up. With T = 25 ms and a
margin of 1/2 every case of the use case 2 tone sets meets both targets. Every lock is cleared within
two tests in at least 98 % of cases (100 % seen), and no carrier lock was moved in 25,000 tests of any
case, against the limit of 0.1 % taken for well under 1 %.

With the position rules of 3.5.6.1 the use case 2 tone sets keep every position, and the shares of
the chosen test are those of the following table (``make sb-model SB_TRIALS=1000 SB_ARGS="--lines
--old-ms --new-ms 25 --margins 2"``, 1000 tests per line and 5000 on a carrier lock). The carrier
column gives the share of tests that move a carrier lock, and the line column the largest share, over
every line lock of the case, of tests that do not step onto the carrier. A share of 0 in 1000 tests
bounds the probability below 0.3 % at 95 % confidence, and 0 in 5000 below 0.06 %.

=================== =================== ======== ============== ==============
Tone set            C/N0                Carrier  Line           Cleared in two
=================== =================== ======== ============== ==============
0.8 rad             45 and 60 dB-Hz     0        0              100 %
1.0 rad             45 and 60 dB-Hz     0        0              100 %
1.2 rad             45 and 60 dB-Hz     0        0              100 %
1.4 rad             40 dB-Hz            0        0.20 % (+f1)   100 %
1.4 rad             45 and 60 dB-Hz     0        0              100 %
two, 1.8 rad rms    45, 55 and 60 dB-Hz 0        0              100 %
=================== =================== ======== ============== ==============

The fixed-point fit of 3.5.6.2 was run on the same line model for every force and carrier lock of
the back-end sets (``make falselock-model MODEL_TRIALS=400``, 400 tests each). Every force onto a
line of at least 30 dB-Hz was flagged in all of its tests with the code of its line and was on the
carrier after two tests, and no carrier lock was flagged. That includes the carrier locks of 100 and
50 kHz tones at 1.0 and 1.8 rad, which have no verdict, where the rule of the line positions alone had
flagged 23 to 25 % of the tests at 1.8 rad.

The following table lists which tone sets keep a verdict, for a 25 ms test at 45 dB-Hz with tones of
1.8 rad peak unless stated (``make sb-model SB_COVER_TRIALS=2000``, 2000 tests per line).

======================= ========= ======= ===========================================
Tone set                Positions Verdict Result
======================= ========= ======= ===========================================
one, up to 500 kHz      5         yes     no error
one, 500 kHz to 1 MHz   3         yes     +-2 f_1 out of band, no error at 600 kHz
one, above 1 MHz        1         no      every line position out of band
100 and 30 kHz          13        yes     no error
100 and 20 kHz, 1.0 rad 9         yes     worst sideband 0.15 %, cleared in two 100 %
100, 20, 4 kHz, 1.0 rad 11        yes     worst sideband 0.70 %, cleared in two 100 %
100 and 50 kHz          0         no      every position meets a second line
100 and 33.3 kHz        0         no      every position meets a second line
100 and 20 kHz          0         no      every position meets a second line
500 and 100 kHz         0         no      every position meets a second line
======================= ========= ======= ===========================================

Tones whose frequencies are in a ratio of small integers (2, 3 or 5 here) put lines of the two tones
on one frequency. At 1.8 rad the third to fifth orders are strong enough to move every position by
more than 2 %, so such a set has no verdict. At 1.0 rad the ratio 5 keeps 9 positions. Every tone set
of the use case 2 trials keeps all its positions.

3.5.7 Cycle Slips
-----------------

In TRACK the slip detector watches ``loop_i[c].phase_dev``, the NCO phase accumulated against the
smoothed prediction (3.4.7). A slip is a jump of one cycle in PM and of 1/P cycle in COSTAS, with P = 2
in BPSK and UQPSK and P = 4 in QPSK. It is counted when abs(phase_dev) reaches half the jump while the
lock indicator holds. The detector is then disarmed until abs(phase_dev) falls below a quarter of the
jump. Each slip raises EvSlip with arg[0] = 1 for a positive phase jump. The thresholds are listed
below in ``phase_dev`` units (Q4.12 cycles).

============ ============ =========== ============
Modulation   Jump         Threshold   Rearm below
============ ============ =========== ============
PM           1 cycle      2048        1024
BPSK, UQPSK  1/2 cycle    1024        512
QPSK         1/4 cycle    512         256
============ ============ =========== ============

The detector enters TRACK disarmed, and it is disarmed in the cycle a modulation commit is seen
(3.5.8). These two are the handovers. ``phase_dev`` is not cleared at a commit, and after a load whose
rate differs from the carrier's it follows the smoother's transient (tg_cloop 3.4.7), which can lie
above the new modulation's threshold or rise through it. After a handover the detector therefore arms
only once the smoother has settled, that is at the first tick in TRACK at which at least S ticks have
passed since the last load or restore of the loop (a step keeps the smoother and does not count).
After a slip it rearms at the first tick at which the smoother has settled and abs(phase_dev) is below
the rearm level. A slip is counted only when abs(phase_dev) has been below the threshold at a tick
since the detector was armed, so a deviation present at the arm is never counted. S depends on the
smoother shift a of the applied bandwidth, as listed below.

=========== ============ ========================
Bandwidth   S (ticks)    Time
=========== ============ ========================
Bw10        2^17         1.44 s
Bw30        2^16         719 ms
Bw100       2^14         180 ms
Bw300       2^13         89.9 ms
Bw1000      2^11         22.5 ms
Bw2000      2^10         11.2 ms
=========== ============ ========================

S is 2^(a+3) ticks, four time constants of the smoother's double pole. The transient after a load
is linear in the rate error, so its shape does not depend on the error. It peaks at about 2^(a+2)
ticks and falls from there on, so from S onward the deviation only falls and no crossing of the
threshold is counted. The bound is unconditional: a handover arms the detector no later than S ticks
after the last load or restore, and at once if that is older. Slips become countable once the
deviation has fallen below the threshold. With the smoother settled the deviation is below 0.01 cycle
(tg_cloop 3.4.7), below every rearm level, so in a settled loop the detector is armed and ready at the
tick after a commit.

In the 100 Hz loop a load rate error of 1 kHz/s gives a transient peak of 0.55 cycle at 90 ms in the
model (``make slip-handover``). A detector armed at the load by the rearm level alone counts one false
slip in PM, BPSK and QPSK. With the wait it counts none, and slips can be counted from 180 ms after
the load in PM, 194 ms in BPSK and 247 ms in QPSK. A slip inside the transient before then is not
counted. In PM the two FLL stages take at least 2048 ticks after the load, which is S at Bw1000,
so a 1 kHz loop that starts PULL_IN at FLL_WIDE reaches TRACK with the smoother settled. After a line
search the stages can end sooner, and the detector then arms up to 22.5 ms after the load.

3.5.8 Modulation Commit
-----------------------

A modulation commit changes only the discriminator. The supervisor sees the new ``cfg.modulation`` in
the cycle after the channel's tick at which the commit is applied, and writes the new mode in that
cycle. tg_cloop reads the new configuration and the new mode together at the next tick, so the
discriminator and the mode change on one tick.

Between PM and a suppressed-carrier mode, in TRACK and in PULL_IN at the phase sub-mode, the loop mode
is switched between PLL and COSTAS and the integrators are kept. Between two suppressed-carrier modes
the mode stays COSTAS, and tg_cloop changes the discriminator alone. In IDLE, SEARCH, COAST and the FLL
sub-modes of PULL_IN neither the state nor the mode changes. The new modulation is used from the next
mode change, and the transition rules apply from the next tick with the new FLL condition, slip
thresholds and power law. A modulation change raises EvCommit with arg[3:2] the old and arg[1:0] the
new modulation, except in IDLE, where a channel that has just been enabled takes its modulation without
an event.

A commit between PM and a suppressed-carrier mode during COAST keeps the power reference, which was
taken from the other kind of amplitude. The return test then compares unlike amplitudes, and the coast
time-out bounds the result.

3.5.8.1 Setting Generation
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every channel's ``cfg.gen`` is its setting generation (Tregaron-TTC Interface, section 5.1). It moves
with every commit that renews the setting, and the supervisor sees the new value in the cycle after the
commit is applied, called the renewal cycle below. Requests, results and verdicts of the channel are
handled by the following rules.

1. ``acq_req_o[c].gen`` holds the generation at the time the request was raised. In the renewal cycle
   the request is dropped, which makes tg_acq abandon a look in progress.
2. A result is taken only if its ``gen`` equals ``cfg.gen``. Any other result is discarded. It starts
   no extrapolation, load or sub-band step and does not end the request.
3. In SEARCH the renewal cycle loads the new nominal word with rate 0 and HOLD and restarts the
   sub-band sequence at sub-band 0. The next request is raised once the load has reached tg_cloop, as
   after every load in SEARCH. An extrapolation started under the old generation ends without the
   transition to PULL_IN.
4. ``sbt_eligible_o[c]`` is low in the renewal cycle, so tg_sup_sbt aborts any test of the channel and
   counts it as untested. A false-lock verdict presented in the renewal cycle is ignored, because it was
   fitted under the old setting. A later verdict always comes from a test started under the current
   generation.

In PULL_IN, TRACK and COAST a renewal changes neither the state nor the loop mode. No event is raised
for a discarded result or verdict.

3.5.9 Events
------------

The supervisor raises the events in the following table. EvDetect and EvRecentre are raised by tg_acq.

============== ======================================================
Code           Arg
============== ======================================================
EvState        arg[5:3] old state, arg[2:0] new state
EvLockLoss     arg[0] = phase_lock, arg[1] = freq_lock at the loss
EvFalseLock    hypothesis code of the fit (3.5.6)
EvSlip         arg[0] = 1 for a positive phase jump
EvAcqTimeout   0
EvCommit       arg[3:2] old modulation, arg[1:0] new modulation
============== ======================================================

Each channel holds one pending flag and argument per event code. Events of one channel raised at the
same tick are all kept. ``event_o`` carries at most one event per cycle. A round-robin pointer over the
channels picks the next channel with a pending event, and within a channel the lowest code goes first.
A channel raises at most three events per tick and tick of different channels are 256 cycles apart,
so every event leaves within 12 cycles and no flag is set again before it has been sent.

3.5.10 Claims and Outputs
-------------------------

``claim_o[c].valid`` is high in PULL_IN, TRACK and COAST, and ``claim_o[c].freq`` is the frequency
integrator's NCO word (``loop_i[c].freq`` bits 47:8) registered once, so it follows the loop status one
cycle later. ``power_law_o[c]``, and with it ``acq_req_o[c].power_law``, is registered as well and
follows a change of ``cfg_i`` one cycle later. No output of tg_sup depends combinationally on an input.
``slips_o`` and ``false_locks_o`` saturate at 65535 and are cleared only by reset.

3.5.11 Assertions and Formal Proof
----------------------------------

The supervisor asserts that at most one strobe of a command is set, that ``acq_req_o.pending`` of a
channel is low in every state but SEARCH, that a pending request carries the current generation outside
the renewal cycle, that a slip is raised only in TRACK with the detector armed and primed, that a commit
disarms it and that the detector arms only with the smoother settled, that a load is never issued while a look of the channel is
granted and unanswered, and that the TRACK exit bound below holds. It also asserts that the commanded
mode in PULL_IN is the one of the sub-mode (FLL_WIDE, FLL_NARROW, or PLL in PM and COSTAS otherwise, for
the modulation in force) and that the mode in TRACK is PLL in PM and COSTAS otherwise. ``tg_sup_band``
asserts that no result arrives before the next centre has settled and that a negative sub-band is
never sub-band 0.

The proof in ``formal/sup_exit`` takes one channel's supervisor with free inputs. An observer counts
the consecutive lock updates with the lock indicator low while ``state_o`` is TRACK. The proved
properties are that this count never exceeds lc, and that the channel is not in TRACK in the cycle
after the count reaches lc. A third property ties the count to the supervisor's own counter. All three
are proved by k-induction of depth 4 for any ``lock_count`` held constant, with reset applied in the
first cycle only. The harness leaves ``demod_i``, ``band_step_i`` and ``band_centre_i`` unconnected,
and the proof treats them as free inputs like the others. The assertions that depend on the
acquisition and event handshakes, and the mode assertions, are left to simulation, because the proof
drives those inputs freely.

``tg_sup_sbt`` asserts that no sample is taken while the slots of the sample before run, that the
slot register is one-hot or empty, that at most one channel gets a verdict in a cycle, that the
one-hot copies of the channel pointer follow it, and that nothing of a discarded test is in flight
when the next test starts. It also asserts that every
sample of a test meets the bank with the same rotation as the first, which is left to simulation.
``tg_sup_fit`` asserts that the position select is one-hot and matches the position count, that
the divider runs only in its own step, and that the position setup neither runs during a fit nor
starts there. ``tg_sup_fit_setup`` asserts that it holds at most eight relations and issues a product
only when the last one has been taken, and ``tg_sup_sbt`` that no fit starts while the setup runs,
which is left to simulation. The proof in ``formal/sup_sbt`` takes ``tg_sup_sbt`` alone,
with the channel stream in the slot timing of tg_chan and every other input free, and the pattern fit
and the sine generator replaced by free outputs. It proves the slot and drain properties by
k-induction of depth 20.

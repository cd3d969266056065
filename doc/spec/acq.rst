3.3 tg_acq
==========

tg_acq is the FFT acquisition unit. One 4096-point FFT is shared by every
channel in SEARCH. A look is a run of K frames captured from one channel at
R_ACQ, transformed and summed into a periodogram, then searched for the
carrier. Each look ends with one result for the channel just served, and a
detection is declared once the last M looks agree.

3.3.1 Ports
-----------

The unit has the ports below. All are synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - ADC sample clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``acq_i``
     - in
     - ``acq_sample_t``
     - acquisition branch samples, tagged by channel
   * - ``cfg_i``
     - in
     - ``chan_cfg_t [NumChan]``
     - active configuration of every channel
   * - ``req_i``
     - in
     - ``acq_req_t [NumChan]``
     - look requests from tg_sup (level), with their setting generation
   * - ``claim_i``
     - in
     - ``claim_t [NumChan]``
     - carriers held by channels in PULL_IN, TRACK and COAST
   * - ``time_i``
     - in
     - logic [63:0]
     - ADC sample count
   * - ``grant_o``
     - out
     - logic [NumChan-1:0]
     - channel whose look is being captured or processed, one-hot or zero
   * - ``looks_o``
     - out
     - logic [NumChan-1:0][15:0]
     - looks completed per channel, saturating
   * - ``result_o``
     - out
     - ``acq_result_t``
     - one pulse at the end of every look, with the look's generation
   * - ``event_o``
     - out
     - ``event_t``
     - detection events

3.3.2 Units and Conventions
---------------------------

A bin is R_ACQ/4096 = 178.03 Hz and a frame is 4096 samples (5.617 ms). The
numbers below are used throughout the section.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - one bin in NCO LSB (NCO word, cycles per R_BB sample Q0.40)
     - 2^22 exactly
   * - one bin in frequency units (``FreqW``, NCO LSB Q40.8)
     - 2^30 exactly
   * - tone offset of tone NCO word w (Q0.32 per R_CH sample)
     - w / 2^17 bins exactly
   * - rate unit (``RateW``)
     - frequency units per loop tick (1024 ADC cycles)

A periodogram address k (0 to 4095) is a bin at signed offset o(k) from the
look's centre, where o(k) = k for k < 2048 and o(k) = k - 4096 otherwise. The
offset of an NCO word v from the centre is off(v) = (v - centre + 2^21) >>> 22
(40-bit difference, rounded to the nearest bin). A carrier whose NCO word is
centre + o·2^22 appears at offset o, because tg_chan mixes the NCO frequency
down to zero. A tone's offset is F_i = (w_i + 2^16) >> 17 bins. Positions
are held as 14-bit signed values (limited to -8192 and 8191) and taken
modulo 4096 when read. A line to be erased (3.3.7, 3.3.10) is skipped when
its position lies outside -2047 to 2047. The branch filter removes such a
line before it can alias, and taken modulo 4096 its position would fall on
an unrelated bin (a claim 2 MHz away, limited to -8192, would erase bin 0).

The usable band is abs(o) <= 1792 bins (319.1 kHz), inside the branch passband
of +-320 kHz. The guard band is the part of it with 1536 < abs(o) <= 1792. Bins
with abs(o) > 1792 are never searched. A usable tone is an enabled tone
(``cfg.tone.enable``) with 1 <= F_i <= 1792. Other tones are ignored by the
unit, because their lines cannot fall in the band together with the
carrier.

With power law x^2 or x^4 (``req_i[c].power_law``) a carrier at offset o
appears at p·o with p = 2 or 4. Every expected position derived from an NCO
word (nominal, claims, partners) is then multiplied by p, and the position
found is divided by p when it becomes a frequency.

3.3.3 Look Queue
----------------

A channel requests a look by holding ``req_i[c].pending`` (ignored while
``cfg_i[c].enable`` is low). tg_sup holds it until the result for that
channel, and ``req_i[c].reacq`` marks a reacquisition. The request carries
in ``req_i[c].gen`` the setting generation it was made for (Tregaron-TTC
Interface, section 5.1). A channel is waiting while its pending is high, its request generation
equals ``cfg_i[c].gen``, it holds no grant, and it is outside the two cycles
that follow its own result. A request left over from an earlier setting is
therefore never granted. tg_sup must lower pending by the second cycle
after a result if it wants no further look.

The queue grants when no look is in progress and the two cycles after the
last result have passed, so a channel that keeps its request after a result
is already waiting at the next grant. The grant appears on ``grant_o`` in the
cycle after the decision (three cycles after the previous result at the
earliest) and is held until the cycle after the look's result pulse.

The queue keeps a blocking bit B[x][c] for every ordered pair of channels. It
is set when x is granted while c waits and cleared when c is granted or stops
waiting. A waiting channel x is eligible when no waiting c has B[x][c] set.
Among eligible channels the queue grants a reacquisition request first and
then the lowest channel number.

No channel is granted twice while another channel waits. Every request is
therefore granted after at most three grants to other channels during its
wait (NumChan - 1), and with every channel requesting all the time the
grants rotate, reacquisitions first in each round. The earliest waiting
channel is never blocked, so the queue cannot stall. The properties below
are proved without a depth bound by SymbiYosys (abc pdr, ``formal/acq_queue``)
and checked by the same concurrent assertions in simulation.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - wait bound
     - at most NumChan - 1 grants to other channels while a channel waits
   * - progress
     - when the queue can grant and a channel waits, a grant is held one cycle
       later
   * - one owner
     - ``grant_o`` is one-hot or zero

A look takes the request generation at its grant. It is abandoned when the
granted channel's pending or enable falls during it, or when
``cfg_i[c].gen`` differs from the look's generation in any cycle from the
grant to the result. Capture stops, the engine and any search already started run to their
end, and the grant is then released with no result. The channel's M-window
is cleared.

3.3.4 Capture
-------------

The look starts with the granted channel's first sample one cycle or more
after ``grant_o`` rises. Samples of other channels, and every sample between
looks, are ignored. Every sample with
``acq_i.valid`` and ``acq_i.chan`` equal to the granted channel is written to
the current capture bank at the sample number n (0 to 4095). The bank word
holds I in bits 31:16 and Q in bits 15:0. Frame f of the look is written to
bank f mod 2 (two 4096 x 32 single-port RAMs), so the engine transforms one
bank while the other fills. K = 1 << ``cfg_i[c].acq.k_log2`` and the centre
``req_i[c].centre`` and power law are sampled at the first sample.

The look start time is ``time_i`` in the cycle the first sample is written,
and t_ref is ``time_i`` in the cycle the last sample of frame K-1 is written.
tg_sup holds the channel's NCO at ``req_i[c].centre`` from its request until
the result.

3.3.5 FFT
---------

The transform is an in-place radix-2^2 decimation-in-frequency FFT with one
butterfly unit, computed in six radix-4 stages in the bank just filled. The
arithmetic is exact integer arithmetic, given here so a model can reproduce
it bit for bit.

Stage s (0 to 5) has span L = 4^(5-s) and 1024 butterflies j, taken in
order. Butterfly j reads the words at addresses i_m (m = 0 to 3), formed by
inserting the two bits of m into the 10 bits of j at bit position 2(5-s). Its
twiddle base is t = (j mod L)·4^s. With x_m the word at i_m (16-bit I and Q):

.. code-block:: text

   s0 = x0 + x2          d0 = x0 - x2
   s1 = x1 + x3          d1 = x1 - x3
   y0 = s0 + s1          y2 = s0 - s1
   y1 = (d0.re + d1.im, d0.im - d1.re)
   y3 = (d0.re - d1.im, d0.im + d1.re)

Output m is y_m rotated by W(m·t) and written back to i_m:

.. code-block:: text

   re = y.re·C(e) + y.im·S(e)
   im = y.im·C(e) - y.re·S(e)
   out = sat16((v + 2^17) >>> 18)   for v = re and v = im

C(e) and S(e) are cos and sin of 2πe/4096 in Q1.16 from the quarter-wave
table Q[i] = round(65536·sin(2πi/4096)), i = 0 to 1024. For quadrant
q = e >> 10 and r = e mod 1024 the table gives C = Q[1024-r], S = Q[r] for
q = 0, C = -Q[r], S = Q[1024-r] for q = 1 and C = -Q[1024-r], S = -Q[r] for
q = 2. The exponent m·t stays below 3072, so q = 3 does not occur. sat16
limits to -32768 and 32767.

Each stage therefore scales by 1/4, and after the last stage address a holds
X[k]/4096 with k the base-4 digit reversal of a (six digits), where X is the
unscaled DFT X[k] = Σ x[n]·exp(-j2πnk/4096). The output has six roundings,
so a model in floating point agrees within 2 LSB per component.

The engine reads the four words of a butterfly on four cycles and writes the
four results of the previous butterfly on the next four, so one single-port
bank carries both. A stage takes 1025 slots of 8 cycles and the engine waits
for its writes to finish before the next stage.

3.3.6 Periodogram
-----------------

After the sixth stage the bank is read in address order, one word every two
cycles. For address a with bin k = digitrev4(a), the periodogram word
P[k] (unsigned 32 bits, RAM 4096 x 32) becomes

.. code-block:: text

   P[k] = min(2^32 - 1, P_old + X.re^2 + X.im^2)

with P_old = 0 in the first frame of a look. P is therefore the sum over K
frames of abs(X[k]/4096)^2 in LSB^2 of the 16-bit input.

The engine starts in the cycle after the last sample of a frame is written.
Its cycle count per frame is given below.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - start
     - 1
   * - six stages of 1025 slots of 8 cycles
     - 49,200
   * - periodogram, 4096 bins of 2 cycles
     - 8,192
   * - periodogram pipeline
     - 6
   * - total per frame
     - 57,399

This is 0.615 ms against the 0.7 ms budget and the 5.617 ms frame, so the
engine is always idle when the next frame completes.

3.3.7 Candidate Search
----------------------

After the K-th frame the unit searches the periodogram of the served channel
c. All bin positions below are offsets from the look's centre, scaled by p as
in 3.3.2. The search bounds are the usable band and the channel's search
window abs(o - p·off(nominal_c)) <= p·search_bins.

Claimed windows are removed first. For every other channel j with
``claim_i[j].valid``, the bins within 4 of p·off(claim_i[j].freq) are set to
zero in the periodogram. When channel j is in PM and p = 1, so are the bins
within 4 of that position plus or minus F of each enabled, usable tone of j.
An erased bin is never a peak. The zero writes of the last line end
before the candidate pass reads the first bin, and likewise before the
second-peak pass of 3.3.10.

The candidate pass streams the periodogram once, one bin per cycle, over the
searched bins. A bin k is a local maximum when P[k] > P[k-1],
P[k] >= P[k+1] and P[k] > 0 (neighbours by address modulo 4096, searched or
not). The pass keeps the
four largest local maxima. On equal power the lower address stays first.

The partner rule applies to every other enabled channel j with spacing
s_j = p·(off(nominal_j) - off(nominal_c)) and 1 <= abs(s_j) <= 2047. A bin x has
a partner at +s when 4·max(P[x+s-1], P[x+s], P[x+s+1]) >= P[x]. The
candidates are then filtered:

1. A local maximum is significant when 4·P[x] >= P_top, where P_top is the
   largest of the four.
2. A significant maximum with a partner at -s_j and none at +s_j, for any j,
   is the carrier of channel j and does not qualify. The second condition
   keeps the middle carrier of three equally spaced ones.
3. The candidate x is the strongest qualifying maximum, the first of the four
   in power order that qualifies.

If no local maximum qualifies, the look has no candidate (3.3.10).

Distance from the nominal plays no part in rule 3. At 38 dB-Hz
with K = 4 a noise maximum reaches P_top/4 in most looks, and a maximum taken
near the nominal is then noise far more often than the carrier. The strongest
maximum is the carrier or one of its own lines, and the pattern test of 3.3.8
decides which. Neighbouring carriers of other channels are removed by the
claimed windows and by rule 2, whatever their power.

The candidate's sub-bin offset δ (1/16 bin) comes from its larger neighbour.
With P_n the larger of P[x-1] and P[x+1] (P[x+1] on a tie),
q = floor(32·P_n / P[x]) (0 to 32, a six-step restoring division) and
T[q] = round(16·sqrt(q/32) / (1 + sqrt(q/32))), δ = +T[q] when P_n is
P[x+1] and -T[q] otherwise. This is exact for a pure tone, whose two largest
bins have the magnitude ratio δ/(1 - δ).

3.3.8 PM Pattern Test
---------------------

In PM mode with power law x and at least one usable tone, the candidate x
is fitted against the line patterns of the programmed tone set, and the
winning pattern places the carrier. The fit follows the form of the
supervisor's sideband test (3.5.6) on the periodogram of the look.

The test positions are offsets v from the candidate, numbered as in the
table below. The pair (j, k) is formed by the two usable tones of largest
index m (``cfg.tone.index``), the lower tone number first on equal indices,
and j is the lower tone number of the two. The pair positions exist only
with two or more usable tones.

.. list-table::
   :header-rows: 1

   * - Position
     - Offset v
     - Tone vector e
   * - 0
     - 0 (the candidate)
     - 0
   * - 4i + 1, 4i + 2
     - +F_i, -F_i
     - +e_i, -e_i
   * - 4i + 3, 4i + 4
     - +2F_i, -2F_i
     - +2e_i, -2e_i
   * - 21, 22
     - +F_j + F_k, -F_j - F_k
     - +e_j + e_k, -e_j - e_k
   * - 23, 24
     - +F_j - F_k, -F_j + F_k
     - +e_j - e_k, -e_j + e_k

A position exists when its tones are usable. An existing position is kept
when all of the following hold:

1. abs(v) < 1792. A position farther from the candidate would lie outside
   the usable band even with the candidate centred, so it takes no part in
   the measurement or in any hypothesis, and it never causes a recentre.
2. No other existing position lies within 2 bins of it (abs(v - v') <= 2).
   The three-bin windows of the two positions then overlap, and two lines of
   unknown relative phase add there, so no pattern predicts the power. Both
   positions are left out. The rule compares test positions with each
   other only, and it depends on the tone set, not on the candidate.
3. abs(x + v) < 1792 for every position other than the candidate's, so
   that the position and its neighbours lie in the usable band of this look.

A position that meets rules 1 and 2 and fails rule 3 is needed. If a needed
position is first-order (+-F_i), the lines that tell a carrier from its
sidebands are missing. The test then gives no verdict and takes the
candidate as the carrier, x_c = x. Such a candidate lies within F_max of the
band edge, beyond the limit L of 3.3.9, so the look recentres on it and the
next look sees the position. A needed second-order or pair position is only
left out of this look and causes no recentre, unless fewer than three
positions are then kept while rules 1 and 2 keep three or more. The look
then recentres on the candidate (x_c = x) wherever it lies, because the
centred candidate keeps every position that rules 1 and 2 keep. With
tones of 100 and 200 kHz, for example, only 0 and +-(F_1 + F_2) = +-1685
are kept, and a candidate on a 100 kHz line keeps just one of the two pair
positions. After the recentre the candidate is the same line at the centre,
and the fit places the carrier 562 bins from it, within L. When rules 1
and 2 keep fewer than three positions, the test gives no verdict and the
look takes x_c = x with no recentre.

Tones in a ratio of 1, 2 or 3 (abs(F_a - k·F_b) <= 2 for k = 1, 2 or 3) do
not remove the verdict by themselves. They bring some positions together, and
rule 2 leaves exactly those positions out of the measurement and of every
hypothesis. With F_a = 2·F_b the positions +-F_a meet +-2F_b and
+-(F_a - F_b) meet +-F_b, so these eight positions are left out and the fit
is made on 0, +-2F_a and +-(F_a + F_b). A line of higher order that falls on
a kept position (3F_b on F_a + F_b in this set) is not part of any pattern,
so its power is read as part of the position's line. With both tones of such
a set at 1.8 rad these lines are strong, the leading hypotheses score within
a few steps of lg of each other, and the verdict follows the noise. The
sideband test's rule for lines of higher order (3.5.6.1) does not help here.
With tones at 50 and 100 kHz every position and every line up to eighth order
lies on multiples of F_b, so that rule leaves no position and no verdict,
and the strongest line of such a pattern can be 3F_b from the carrier.

The floor is the mean periodogram value over all 4096 bins,
G_f = (Σ P[k]) >> 12, summed during the candidate pass after the claim
erasure. The lines of a carrier raise it by their total power divided by
4096, which is small against any line that can be a candidate, so no
line-free bins need to be found. The candidate is measured as its own bin,
w = P[x] - G_f. Every other kept position y = x + v is measured as the
two-bin power P[y] + max(P[y - 1], P[y + 1]) and reduced by twice the
floor, w = P[y] + max(P[y - 1], P[y + 1]) - 2·G_f. The values w are signed
and are shifted right together (arithmetic shift) by
sh = max(0, bitlen(max abs(w)) - 15) to 16-bit signed values q.

The lines of a tone set are not all at the same fraction of a bin. A line
halfway between two bins reads 3.9 dB low in its larger bin and 0.9 dB low
as a two-bin power, so a single bin distorts the pattern. With tones near
100 and 30 kHz at 1.8 rad and -2F_1 out of band, the +2F_1 line lies half a
bin off the grid, and on the largest bin of three the (-,-) and (+,-)
hypotheses scored within 1/64 bit. The candidate keeps its single bin,
because in the model a two-bin candidate placed the carrier less often with
tones in a ratio of 2 and made no difference with the other tone sets.

The hypotheses are that x is the carrier, either first-order sideband of a
usable tone (x = carrier + σF_i) or a two-tone cross-product
(x = carrier + σ_i·F_i + σ_j·F_j, every usable pair i < j). Each is a vector
n of harmonic numbers. The kept position with tone vector e then holds the
line n + e, whose orders stay within 3, and its expected power E comes from
the Bessel table. Every hypothesis is fitted with one free amplitude by
least squares over the kept positions. The residual is least for the
largest u^2/n with u > 0, which the test finds as the largest score below.

.. code-block:: text

   A = 32767
   for each usable tone i in order:  A = (A · J(|n_i + e_i|, m_i) + 2^14) >> 15
   E = (A · A + 2^14) >> 15
   u = Σ q·E            n = Σ E·E          (over the kept positions)
   score = 2·lg(u) - lg(n)   when u > 0 and n > 0, else -2^15

The Bessel table J(n, m) = min(32767, round(32768·abs(J_n(m)))) holds n = 0 to
3 at 256 index points. The tone index m_i (Q3.13 rad) is looked up at point
min(255, (m_i + 64) >> 7), a step of 1/64 rad. lg(z) = 64·e + LT[f] for
z > 0, with e the position of the leading one and f the six bits after it
(zero-filled), LT[f] = round(64·log2(1 + f/64)).

The highest score wins. Hypotheses are taken in the order carrier, sidebands
(tone 0 upper, tone 0 lower, tone 1 upper, ...), then pairs in order
(0,1), (0,2), ... (3,4) with signs (+,+), (+,-), (-,+), (-,-), and a later
one replaces the best only on a strictly higher score. The carrier of the
look is x_c = x - Σ n_i·F_i with n of the winning hypothesis, which is x
itself when the carrier hypothesis wins.

In BPSK, QPSK and UQPSK, and in PM with no usable tone, x_c = x.

The tone sets below show which positions are kept for a candidate at the
centre of the look. A candidate away from the centre keeps fewer (rule 3).
Tone offsets are in bins of 3.3.2, and the sets of two tones have equal
indices.

.. list-table::
   :header-rows: 1

   * - Tone set
     - Kept positions and verdict
   * - one tone, 3 <= F <= 1791 (0.53 to 318.9 kHz)
     - 0 and +-F, and +-2F for F <= 895 (159.3 kHz), verdict
   * - 100 and 30 kHz (562 and 169)
     - all 13 positions, verdict
   * - 100 and 33.3 kHz (562 and 187), a ratio of 3
     - 0, +-F_a, +-F_b, +-2F_a and +-(F_a + F_b), verdict
   * - 100 and 50 kHz (562 and 281), a ratio of 2
     - 0, +-2F_a and +-(F_a + F_b), verdict
   * - 200 and 100 kHz (1123 and 562), a ratio of 2
     - 0 and +-(F_a + F_b) = +-1685, verdict only for a candidate within
       106 bins of the centre, and a recentre on any other candidate
   * - 300 and 150 kHz (1685 and 843), a ratio of 2
     - 0 only, no verdict, x_c = x
   * - two tones of equal frequency, a ratio of 1
     - none, no verdict, x_c = x

A channel with no verdict is detected on the strongest line of its pattern,
which is its carrier only when the carrier is that line.

The ratio test of 3.3.10 is taken at the candidate, the strongest line of the
fitted pattern within the searched bins whichever line it is. With two tones
at 1.8 rad the carrier keeps 0.013 of the power against 0.115 in each of the
four cross-products, so a test at the carrier line would fail at any useful
C/N0. Every line of the tone set around x_c is erased before the second-peak
pass (3.3.10), so no line of the fitted pattern can be the second peak.

3.3.9 Recentre
--------------

The look gives no decision and reports AcqRecentre when the carrier x_c
lies beyond the limit L below, or when the pattern test of 3.3.8 asks for a
recentre on its candidate. tg_sup then recentres the NCO on r = x_c and
searches again, and the channel's M-window is cleared. The position
reported after a verdict is the carrier of 3.3.8, never a sideband, so one
recentre brings the carrier to the centre with its first-order lines in the
band. A recentre without a verdict brings the candidate to the centre, and
the next look fits it on every position that the tone set keeps.

.. code-block:: text

   recentre when abs(x_c) > L
   L = min(1536, max(0, 1791 - F_max))

F_max is the largest F_i of the usable tones in PM with power law x, and L
= 1536 otherwise. Past L the carrier lies in the guard band, or one of its
own first-order lines (with its neighbours) falls outside the usable band.
A candidate in the guard band whose carrier lies within L gives a decision.
With a tone above about 1,780 bins L is small, and a carrier that drifts
more than L bins from the centre after a recentre is recentred again.

3.3.10 Second Peak and Ratio
----------------------------

Before the second-peak pass the bins within 4 of the following positions are
erased: x, x_c, x_c + s_j for every channel j of the partner rule,
x_c + s_j +- F_ji for every usable tone i of such a channel j that is in PM
(the sidebands of the other carrier, with p = 1), and in PM the
lines x_c + n·F_i (n = +-1 always, +-2 and +-3 when J(n, m_i) >= 2048) and
x_c + n_a·F_a + n_b·F_b for every usable pair a < b and n_a, n_b in
{-3, -2, -1, 1, 2, 3} when (J(abs(n_a), m_a)·J(abs(n_b), m_b)) >> 15 >= 1024. The
pass streams the searched bins once and takes P_second, the largest remaining
value.

The pair limit is half the single-tone limit because the carrier of two tones
keeps only J0(m_a)·J0(m_b) of the amplitude. With two tones at 1.8 rad the
lines F_a +- 3F_b and 3F_a +- F_b (J1·J3 = 0.057 against J0·J0 = 0.116) lie
6 dB below the carrier. Left in place, with scalloping and noise they often
come within a ratio threshold of 3 (4.8 dB) of the carrier, and four passing
looks in a row then seldom occur.

The peak of the line search is the candidate and its larger neighbour of
3.3.7, P_peak = P[x] + P_n, read before any erasure. A carrier between two
bins, or one that moves 1.26 bins during a four-frame look at 10 kHz/s,
splits its power over two bins, and the single bin then loses up to 3.9 dB.
The look passes the ratio test when 256·P_peak > ratio_thr·P_second
(``cfg.acq.ratio_thr``, Q8.8). A look with no candidate fails it.

The rates per look below were computed by the model's line search on float
periodograms of one PM carrier in noise, with K = 4, the reset registers
(1405 search bins, ratio threshold 3) and -10 kHz/s, 200 looks per point
(``make acq-stats``), with the pattern fit of 3.3.8. A detection passes
the ratio test with x_c within 1.5 bins of the carrier at mid-look. A false
candidate places the carrier elsewhere without recentring, and a recentre
asks for a new centre on the carrier or on one of its lines. Tones are at 100 kHz, and the pair at 100
and 30 kHz. Offsets are of the carrier from the nominal.

.. list-table::
   :header-rows: 1

   * - Tones
     - Offset (kHz)
     - Detection 35 / 38 / 41 dB-Hz
     - False candidate 35 / 38 / 41 dB-Hz
     - Recentre 35 / 38 / 41 dB-Hz
   * - 1.0 rad
     - -250
     - 0.000 / 0.000 / 0.000
     - 0.005 / 0.000 / 0.000
     - 0.995 / 1.000 / 1.000
   * - 1.0 rad
     - -208.5
     - 0.430 / 0.995 / 1.000
     - 0.005 / 0.000 / 0.000
     - 0.015 / 0.005 / 0.000
   * - 1.0 rad
     - -100
     - 0.590 / 0.995 / 1.000
     - 0.015 / 0.000 / 0.000
     - 0.000 / 0.000 / 0.000
   * - 1.0 rad
     - 0
     - 0.555 / 0.995 / 1.000
     - 0.035 / 0.005 / 0.000
     - 0.005 / 0.000 / 0.000
   * - 1.0 rad
     - +100
     - 0.400 / 0.995 / 1.000
     - 0.010 / 0.005 / 0.000
     - 0.005 / 0.000 / 0.000
   * - 1.0 rad
     - +208.5
     - 0.490 / 0.995 / 1.000
     - 0.015 / 0.000 / 0.000
     - 0.060 / 0.005 / 0.000
   * - 1.0 rad
     - +250
     - 0.000 / 0.000 / 0.000
     - 0.005 / 0.000 / 0.000
     - 0.995 / 1.000 / 1.000
   * - 1.0 rad
     - -120
     - 0.575 / 0.995 / 1.000
     - 0.005 / 0.000 / 0.000
     - 0.035 / 0.000 / 0.000
   * - 1.0 rad
     - +120
     - 0.565 / 0.995 / 1.000
     - 0.020 / 0.000 / 0.000
     - 0.050 / 0.005 / 0.000
   * - 0.8 rad
     - -120
     - 0.835 / 1.000 / 1.000
     - 0.000 / 0.000 / 0.000
     - 0.005 / 0.000 / 0.000
   * - 0.8 rad
     - 0
     - 0.785 / 1.000 / 1.000
     - 0.010 / 0.000 / 0.000
     - 0.000 / 0.000 / 0.000
   * - 0.8 rad
     - +120
     - 0.825 / 1.000 / 1.000
     - 0.000 / 0.000 / 0.000
     - 0.010 / 0.000 / 0.000
   * - 1.2 rad
     - -120
     - 0.230 / 0.900 / 0.980
     - 0.035 / 0.000 / 0.000
     - 0.155 / 0.060 / 0.020
   * - 1.2 rad
     - 0
     - 0.230 / 0.950 / 1.000
     - 0.055 / 0.000 / 0.000
     - 0.005 / 0.000 / 0.000
   * - 1.2 rad
     - +120
     - 0.190 / 0.830 / 0.945
     - 0.050 / 0.000 / 0.000
     - 0.190 / 0.140 / 0.055
   * - 1.4 rad
     - -120
     - 0.030 / 0.600 / 0.950
     - 0.040 / 0.000 / 0.000
     - 0.305 / 0.145 / 0.050
   * - 1.4 rad
     - 0
     - 0.050 / 0.735 / 1.000
     - 0.050 / 0.000 / 0.000
     - 0.030 / 0.000 / 0.000
   * - 1.4 rad
     - +120
     - 0.050 / 0.495 / 0.555
     - 0.045 / 0.000 / 0.000
     - 0.360 / 0.410 / 0.445
   * - two at 1.8 rad
     - -120
     - 0.000 / 0.000 / 0.275
     - 0.485 / 0.155 / 0.010
     - 0.335 / 0.260 / 0.405
   * - two at 1.8 rad
     - 0
     - 0.000 / 0.005 / 0.400
     - 0.495 / 0.215 / 0.005
     - 0.325 / 0.095 / 0.000
   * - two at 1.8 rad
     - +120
     - 0.000 / 0.005 / 0.320
     - 0.500 / 0.180 / 0.015
     - 0.345 / 0.310 / 0.245

No point showed a false candidate that passed the ratio test in more than
1 % of looks. Between 35 and 38 dB-Hz the use case 1 carrier goes from about
half the looks to nearly every look. Beyond 218.8 kHz (L = 1229 bins with the
100 kHz tone) every look recentres. At 1.4 rad and +120 kHz the upper
sideband lies past L and is often the largest bin, and those looks recentre
on it. With the tone pair the ratio is limited by the power of the single
largest line, 0.115 of the total.

3.3.11 M-Window, Trend and Estimate
-----------------------------------

Each look that is not a recentre adds an entry to the channel's M-window
(M = 8 if ``cfg.acq.m8``, else 4). The entry holds the look frequency
F = centre + (((16·x_c + δ) << 18) >>> log2 p) (NCO word, 40-bit, with the
δ of 3.3.15 in the template search), the start time
T = (look start >> 14) mod 2^24 and the ratio-test flag. A look with no
candidate enters with the flag clear and F of the centre. The window is
cleared on a detection, a recentre, an abandoned look, while the
channel's enable is low and in the first cycle of a new generation.

When the window holds M entries, all with the flag set, the trend is fitted
to the M newest (i = 0 to M-1, newest last) with

.. code-block:: text

   d_i = sat15((F_i - F_new) >>> 18)           1/16 bin
   τ_i = sat15(signext24(T_i - T_new))         16384 cycles
   St = Σ τ    Sd = Σ d    Stt = Σ τ^2    Std = Σ τ·d    Sdd = Σ d^2
   Ctt = M·Stt - St^2    Ctd = M·Std - St·Sd    Cdd = M·Sdd - Sd^2

sat15 limits to -16384 and 16383. The variance test passes when Ctt > 0 and
Cdd·Ctt - Ctd^2 < var_thr·M^2·Ctt (``cfg.acq.var_thr``, bins^2 Q8.8). This is
the residual variance of the positions about their least-squares line
against look time, divided by M, compared with the threshold without a
division.

On a pass the look reports AcqDetect with

.. code-block:: text

   rate  = sat32(trunc(Ctd·2^22 / Ctt))        rounded toward zero
   h     = (t_ref - look start of the newest entry) >> 11
   tbar  = (St·16) >>> log2 M
   drift = limit(rate·(h - tbar), 2^47 - 1)
   freq  = sat48(F_new·2^8 + ((Sd·2^26) >>> log2 M) + drift)

The peak position of a look is the mean frequency over it, so the line is
evaluated half a look after the newest start, which is t_ref. The division
is a sequential restoring divider. A detection whose frequency lies within 4
bins (4·2^30 units) of another channel's valid claim is discarded and the
look reports AcqNone.

3.3.12 Results and Timing
-------------------------

``result_o`` pulses once at the end of every look that is not abandoned, for
the channel just served, at most 100,000 cycles after t_ref (about 67,800
with no tone, 83,100 with five tones and 82,100 to 88,600 in the template
search). ``grant_o`` stays high in the cycle of the pulse and falls in the
next. The field ``gen`` holds the look's generation, which equals
``cfg_i[c].gen`` in the cycle of the pulse, because a look whose generation
changed is abandoned. The other fields are given below.

.. list-table::
   :header-rows: 1

   * - Kind
     - freq
     - rate
     - t_ref
   * - AcqNone
     - F·2^8 of the look's entry (3.3.11)
     - 0
     - end of the look
   * - AcqDetect
     - estimate of 3.3.11
     - rate of 3.3.11
     - end of the look
   * - AcqRecentre
     - (centre + ((r << 22) >>> log2 p))·2^8
     - 0
     - end of the look

``event_o`` carries EvDetect in the cycle of every AcqDetect, with the
channel and ``arg`` holding x_c sign-extended to 16 bits, and EvRecentre in
the cycle of every AcqRecentre, with ``arg`` holding r. It is idle
otherwise. ``looks_o[c]`` counts results for channel c and saturates at
65535.

The steps of a look after its last sample take the cycles below (measured
in simulation, tone counts as noted).

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - transform and periodogram of the last frame
     - 57,399
   * - setup
     - 3
   * - claim erasure
     - 91, plus 9 per claimed line
   * - candidate pass
     - 4,101
   * - partner reads
     - 17 to 120
   * - sub-bin offset
     - 12
   * - PM reads and pattern test
     - 30 with no tone, about 13,100 with five tones and every position kept
       (counted from the sequencer's steps, not measured)
   * - pattern and partner-sideband erasure
     - 1,900, plus 9 per erased line
   * - second-peak pass and ratio test
     - 4,106
   * - template passes, choice, interpolation and ratio test, in place of
       the candidate pass to the ratio test
     - 6·(4094 + 2R) + 38
   * - M-window, trend and estimate
     - 3 without a full window, at most 300

3.3.13 Structure
----------------

The unit is built from the modules below.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``tg_acq``
     - look control and results
   * - ``tg_acq_pkg``
     - widths, the setup record and the M-window entry
   * - ``tg_acq_queue``
     - look queue
   * - ``tg_acq_engine``
     - capture banks, FFT engine and periodogram RAM
   * - ``tg_acq_setup``
     - positions of the served channel's search (nominal, window, partners,
       claims, tones and template width), passed on as one record
   * - ``tg_acq_fft``
     - stage sequencer and periodogram accumulation
   * - ``tg_acq_bfly``
     - radix-2^2 butterfly, rotation and scaling
   * - ``tg_acq_twiddle``
     - quarter-wave table (generated by ``rtl/acq/gen/tg_acq_gen_twiddle.py``)
   * - ``tg_acq_search``
     - pass sequencer, read tags, carrier and neighbour reads
   * - ``tg_acq_returns``
     - returned periodogram words, line maxima, two-bin pattern powers,
       floor sum, second peak and ratio test
   * - ``tg_acq_cands``
     - four largest local maxima, partner flags and the choice of candidate
   * - ``tg_acq_probe``
     - read positions of the partner and pattern reads
   * - ``tg_acq_template``
     - triangle template sums, best and second windows, interpolated peak
   * - ``tg_acq_erase``
     - line walks and the zero writes of erasure
   * - ``tg_acq_lines``
     - positions of claimed and pattern lines for erasure
   * - ``tg_acq_fraction``
     - sub-bin offset of the candidate and its larger neighbour
   * - ``tg_acq_keep``
     - pattern positions kept for the tone set, whether three or more are
       kept, and the pair of largest index
   * - ``tg_acq_pm``
     - PM pattern fit
   * - ``tg_acq_carrier``
     - carrier of the look, recentre limit and fine position
   * - ``tg_acq_bessel``
     - Bessel table (generated by ``rtl/acq/gen/tg_acq_gen_bessel.py``)
   * - ``tg_acq_window``
     - M-window entries and flagged runs of every channel
   * - ``tg_acq_fit``
     - trend, variance test and estimate
   * - ``tg_acq_seqmul``, ``tg_acq_seqdiv``
     - shift-add multiplier and restoring divider of the trend

The channel register of ``tg_acq`` is duplicated into eleven registers that
are loaded together on every grant. The first drives the look control and the
results, and each of the others one group of channel selects (the capture
fields, the symbol rate, the line limit and search width, the spacings, the
trend inputs, and one tone each). They carry a keep attribute, so synthesis
does not merge them.

3.3.14 Reset
------------

``rst_ni`` clears the queue, every look, the M-windows and ``looks_o``, and
``result_o`` and ``event_o`` stay idle until the first look after reset ends.
The banks and the periodogram are not cleared, because the first frame of
every look overwrites the periodogram and each bank is written before it is
read. A request present in the first cycle after reset is granted in the
cycle after it is seen.

3.3.15 Suppressed-Carrier Searches
-----------------------------------

In BPSK, QPSK and UQPSK with power law x^2 or x^4 the branch turns the
modulation into a line at p times the carrier offset, and the line search of
3.3.7 to 3.3.11 runs with p = 2 or 4 and no pattern test. tg_sup steps the
centre through sub-bands so that p times the offset stays in the usable band.
Below the symbol-rate crossover the squared line is too weak. tg_sup then
requests power law x, and the unit runs the template search on the x
periodogram when ``cfg.demod.sym_rate < cfg.acq.line_min_rate`` (both symbol
NCO words). With power law x and a symbol rate at or above the crossover the
line search runs with p = 1.

The template search replaces the candidate pass, the partner reads and the
pattern test. It weights the x periodogram with a triangle of base 2Rs, which
comes within about 0.15 dB of the sinc² main lobe of the symbol spectrum, and
places the carrier at the interpolated peak of the weighted sum. The triangle
is the cascade of two moving sums, each R bins wide, so each bin costs one
addition and one subtraction per sum and no multiplication. A per-bin
weighted sum is not used, because at 32 ksym/s the lobe spans 360 bins. The
main-lobe width in bins is W = min(1024, max(1, (sym_rate + 2^15) >> 16)),
with ``cfg.demod.sym_rate`` the symbol NCO word (Q0.32 per R_CH sample), and
the template takes the quantities below from it.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - moving-sum width R
     - (W + 1) >> 1
   * - interpolation step h
     - max(1, R >> 1)
   * - scaling shift L
     - 2·bitlen(R - 1)

A pass streams j = 0 to 4093 + 2R and reads three words for each j, the
entering word P[j mod 4096] and the words P[j - R] and P[j - 2R] that leave
the two sums, each read as 0 when its address is negative. It forms

.. code-block:: text

   A_j  = A_(j-1)  + P[j]   - P[j-R]      first sum, window ending at j
   A'_j = A'_(j-1) + P[j-R] - P[j-2R]     the first sum R bins earlier
   B_j  = B_(j-1)  + A_j    - A'_j        triangle sum
   c_j  = (j - R + 1) mod 4096            window centre

with every term 0 before j = 0, so B_j = Σ w_i·P[j - i] for i = 0 to 2R - 2
with w_i = min(i + 1, 2R - 1 - i). The windows with j >= 2R - 2 are complete,
and every centre has exactly one complete window. The delayed sum A' is
formed again from the second and third reads rather than stored, so the
cascade needs no history memory.

The first pass evaluates the complete windows whose centre is searched
(usable band and search window). The candidate x is the centre of the
largest B (the first in stream order on a tie) and S_peak its sum. A look
whose largest sum is 0 has no candidate, and a candidate in the guard band
reports AcqRecentre. The second pass repeats the sums. It takes S_second, the
largest over searched centres with abs(c - x) >= 2R, and keeps B_up and
B_down, the sums at the centres x + h and x - h (modulo 4096, searched or
not). With P_peak = S_peak >> L and P_second = S_second >> L the ratio test
of 3.3.10 applies, and x_c = x enters the M-window with the sub-bin offset δ
(1/16 bin) of the parabola through the three sums:

.. code-block:: text

   a = max(0, S_peak - B_up)      b = max(0, S_peak - B_down)
   q = floor(4096·abs(b - a) / (a + b))       0 when a + b = 0
   δ = (q·h) >> 9 when b >= a, else -((q·h) >> 9)

The quotient is a 13-step restoring division after the second pass, and
abs(δ) <= 8h, that is at most h/2 bins. Claims are erased before the first
pass as in 3.3.7.

The figures below come from the reference model on model BPSK frames at the
acquisition rate (``make sc-template-looks``). Every look has K = 4 frames,
and the detection uses M = 4. The carrier is drawn uniformly within
+-200 kHz with a rate of +-10 kHz/s, and it is searched within +-1405 bins.
Each point has 200 looks in runs of four, the looks of a run four look
lengths apart as with four channels searching, and each rate has 2000 looks
of noise alone. The thresholds are those of the table below.

.. list-table::
   :header-rows: 1

   * - Rs
     - R
     - h
     - ``ratio_thr``
     - ``var_thr``
     - two passes, cycles
     - result after t_ref, cycles
   * - 1 ksym/s
     - 6
     - 3
     - 0x0140 (1.25)
     - 0x0400 (4 bins²)
     - 24,636 (0.264 ms)
     - 82,170
   * - 4 ksym/s
     - 23
     - 11
     - 0x0124 (1.14)
     - 0x1000 (16 bins²)
     - 24,840 (0.266 ms)
     - 82,374
   * - 16 ksym/s
     - 90
     - 45
     - 0x0114 (1.08)
     - 0x8000 (128 bins²)
     - 25,644 (0.275 ms)
     - 83,178
   * - 32 ksym/s
     - 180
     - 90
     - 0x0110 (1.06)
     - 0xFFFF (256 bins²)
     - 26,724 (0.286 ms)
     - 84,258

The two passes take 6·(4094 + 2R) cycles, at most 30,708 at R = 512. The
rest of a template look after t_ref is the last transform, setup, claim
erasure and 41 cycles of pipeline, choice, interpolation and ratio test
(measured in ``acq_template`` at R = 11), so every template look ends within
the 100,000 cycles of 3.3.12 and well inside the 5.617 ms frame after which
the next look's first transform overwrites the periodogram.

The ratio thresholds lie near the 99.8 % point of the peak-to-second ratio on
noise alone at 1 and 4 ksym/s and near the 99 % point at 16 and 32 ksym/s. A
false detection needs M noise looks in a row that pass the ratio test and
four noise positions that pass the variance test. Its probability per look
is taken as the product of the ratio-test pass rate to the power M and the
variance-test pass rate on 200,000 draws of four positions from the noise
looks. The noise statistics are given below.

.. list-table::
   :header-rows: 1

   * - Rs
     - noise ratio, 50 / 99 / 99.9 %
     - ratio-test passes
     - variance-test passes
     - false detection per look
   * - 1 ksym/s
     - 1.034 / 1.200 / 1.326
     - 4 of 2000
     - 2 of 200,000
     - 1.6e-16
   * - 4 ksym/s
     - 1.021 / 1.114 / 1.183
     - 6 of 2000
     - 7 of 200,000
     - 2.8e-15
   * - 16 ksym/s
     - 1.015 / 1.079 / 1.100
     - 21 of 2000
     - 76 of 200,000
     - 4.6e-12
   * - 32 ksym/s
     - 1.013 / 1.062 / 1.081
     - 20 of 2000
     - 123 of 200,000
     - 6.2e-12

With the carrier present the model gives the figures below. The look
residual is the look frequency (x + δ/16 bins) against the carrier at the
middle of the look, as an rms over the looks within Rs of the carrier. The
detection residual is the estimate of 3.3.11 against the carrier at t_ref
of the fourth look of a run. The wide FLL of the supervisor keeps the
correct sign within abs(df) < Rs and is linear within 0.2 Rs (3.4.10), and
the supervisor expects the template search to leave at most Rs/4.

.. list-table::
   :header-rows: 1

   * - Rs
     - C/N0
     - ratio, 5 / 50 / 95 %
     - looks passing
     - look residual rms, beyond Rs/4
     - runs detected
     - detection residual rms, largest
   * - 1 ksym/s
     - 35 dB-Hz
     - 1.363 / 1.769 / 2.320
     - 196 of 200
     - 93 Hz, 2 looks
     - 46 of 50
     - 99 Hz, 251 Hz
   * - 1 ksym/s
     - 38 dB-Hz
     - 2.213 / 2.902 / 3.496
     - 200 of 200
     - 63 Hz, 0
     - 50 of 50
     - 48 Hz, 133 Hz
   * - 1 ksym/s
     - 41 dB-Hz
     - 4.200 / 5.202 / 6.267
     - 200 of 200
     - 53 Hz, 0
     - 50 of 50
     - 47 Hz, 116 Hz
   * - 4 ksym/s
     - 35 dB-Hz
     - 1.048 / 1.223 / 1.416
     - 156 of 200
     - 602 Hz, 17 looks
     - 14 of 50
     - 644 Hz, 1321 Hz
   * - 4 ksym/s
     - 38 dB-Hz
     - 1.388 / 1.591 / 1.815
     - 200 of 200
     - 306 Hz, 1 look
     - 50 of 50
     - 261 Hz, 658 Hz
   * - 4 ksym/s
     - 41 dB-Hz
     - 2.094 / 2.422 / 2.718
     - 200 of 200
     - 184 Hz, 0
     - 50 of 50
     - 163 Hz, 401 Hz
   * - 16 ksym/s
     - 35 dB-Hz
     - 1.005 / 1.037 / 1.112
     - 30 of 200
     - 3310 Hz, 78 looks
     - 0 of 50
     - none
   * - 16 ksym/s
     - 38 dB-Hz
     - 1.050 / 1.146 / 1.232
     - 172 of 200
     - 1842 Hz, 6 looks
     - 28 of 50
     - 1783 Hz, 3722 Hz
   * - 16 ksym/s
     - 41 dB-Hz
     - 1.271 / 1.378 / 1.500
     - 200 of 200
     - 956 Hz, 0
     - 50 of 50
     - 930 Hz, 2129 Hz
   * - 32 ksym/s
     - 35 dB-Hz
     - 1.003 / 1.023 / 1.073
     - 23 of 200
     - 8506 Hz, 105 looks
     - 0 of 50
     - none
   * - 32 ksym/s
     - 38 dB-Hz
     - 1.021 / 1.072 / 1.131
     - 113 of 200
     - 5057 Hz, 24 looks
     - 5 of 50
     - 4640 Hz, 9559 Hz
   * - 32 ksym/s
     - 41 dB-Hz
     - 1.115 / 1.187 / 1.252
     - 199 of 200
     - 2532 Hz, 0
     - 47 of 50
     - 2324 Hz, 5890 Hz

On the model the template search therefore reaches 35 dB-Hz at 1 ksym/s,
38 dB-Hz at 4 ksym/s and 41 dB-Hz at 16 and 32 ksym/s. At 38 dB-Hz it
detected in 28 of 50 runs at 16 ksym/s and in 5 of 50 at 32 ksym/s. Every detection lies within
the wide FLL's correct-sign range of Rs. At 4 ksym/s and above every
detection lies within Rs/4, except at 4 ksym/s and 35 dB-Hz (largest
1321 Hz against 1000 Hz), and at 1 ksym/s and 35 dB-Hz the largest is 251 Hz
against 250 Hz. The flat template that the triangle
replaces left 333, 244 and 194 Hz rms per look at 1 ksym/s and 35, 38 and
41 dB-Hz. The figures above are for BPSK frames. At 1 ksym/s the same runs with QPSK
frames and with UQPSK frames (Q 10 dB below I at half the I rate) give the
figures below (``make sc-template-looks SC_LOOKS_ARGS="--modulation qpsk
--sym-rate 1000 --ratio-thr 320 --var-thr 1024 --noise-looks 200"``, and
likewise with uqpsk).

.. list-table::
   :header-rows: 1

   * - Modulation
     - C/N0
     - ratio, 5 / 50 / 95 %
     - look residual rms, beyond Rs/4
     - runs detected
     - detection residual rms, largest
   * - QPSK
     - 35 dB-Hz
     - 1.341 / 1.746 / 2.258
     - 105 Hz, 3 looks
     - 46 of 50
     - 105 Hz, 259 Hz
   * - QPSK
     - 38 dB-Hz
     - 2.375 / 2.946 / 3.550
     - 73 Hz, 0
     - 50 of 50
     - 63 Hz, 129 Hz
   * - QPSK
     - 41 dB-Hz
     - 4.329 / 5.188 / 6.344
     - 61 Hz, 0
     - 50 of 50
     - 54 Hz, 121 Hz
   * - UQPSK
     - 35 dB-Hz
     - 1.417 / 1.837 / 2.337
     - 95 Hz, 2 looks
     - 46 of 50
     - 93 Hz, 291 Hz
   * - UQPSK
     - 38 dB-Hz
     - 2.383 / 2.939 / 3.699
     - 72 Hz, 0
     - 50 of 50
     - 66 Hz, 224 Hz
   * - UQPSK
     - 41 dB-Hz
     - 4.185 / 5.233 / 6.301
     - 49 Hz, 0
     - 50 of 50
     - 46 Hz, 91 Hz

The line search reaches about 35 dB-Hz only at symbol rates where the squared
line keeps enough power per bin, and the template search covers the lower
rates. The crossover, and the C/N0 and search time reached at the top level
by each search, are set by the supervisor's programming and measured there.

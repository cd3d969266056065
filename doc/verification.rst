============
Verification
============

1 Reference model
=================

The reference model is the Python package ``tgmodel`` in ``dv/model``, written
with NumPy and SciPy from the specification alone. Each unit model computes the
expected outputs of a run from the same input samples that the testbench
drives, and compares them with the outputs that the testbench records. The
tg_front, tg_chan branch and tg_acq models are bit-exact, because their
sections give every operation in integers. The tg_chan wideband model uses
round(32767 cos) and round(32767 sin) of the 18-bit phase, so it is bounded
rather than exact.

1.1 Modules
-----------

The following table lists the modules of the model that the unit benches use.

============ ==============================================================
Module       Contents
============ ==============================================================
dsp          rates, rounding and saturation, sample files, tone fits, checks
front        fs/4 conversion, half-band, power detector, AGC loop, clip counters
chan         NCO, mixer, CIC and FIR, power laws, half-band branch, loop CIC
acq          FFT and periodogram, candidate search, partner rule, sub-bin
             offset, PM pattern test, recentre, second peak, triangle
             template search, M-window trend and estimate, look queue,
             per-look statistics of the line search
sbfit        sideband test positions and hypotheses, fixed-point fit,
             position powers of a channel stream, test order
cloop        loop-branch FLL discriminators, bandwidth steps, symbol terms
             and errors per update, open-loop gains, freq_lock runs
============ ==============================================================

Each module has a command-line entry with two commands. ``vectors --case NAME
--seed S --out DIR`` writes a case, and ``check --dir DIR`` reads the bench
outputs from the same folder and exits with a non-zero status on any failed
check. Every check prints one line with the seen value, the expected value
and its bound. The acq module also has ``dump --dir DIR --result N --out
FILE``, which writes the model's samples, transform and periodogram of one
recorded look, for comparison with the contents of the unit's RAMs, and
``stats`` (``make acq-stats``). The cloop module also has ``gain`` (``make
cloop-gain``) and ``freq-lock-set`` (``make cloop-freq-lock-set``).

1.2 Sample Files
----------------

Sample files are plain text with one record per line and decimal integers
separated by spaces, with no header, so that a testbench reads them with
``$fscanf``. ``settings.txt`` holds one name and value per line,
``schedule.txt`` holds cycle, name and value of each timed change, and
``params.json`` holds the case and its seed for the check. The following table
lists the files of each bench. Cycle numbers count from 0 in the first cycle
with the reset released.

============ ================== ===========================================
Bench        Input              Output
============ ================== ===========================================
tg_front     adc_in.txt         bb_out.txt (cycle, re, im), dac_out.txt,
             (data, overrange)  status_out.txt, adc_loop.txt (closed loop)
tg_chan      bb_in.txt (re, im) cs_out.txt, acq_out.txt, loop_out.txt,
                                epoch_out.txt
tg_acq       acq_in.txt         result_out.txt, grant_out.txt, req_out.txt,
             (chan, re, im)     event_out.txt, looks_out.txt
============ ================== ===========================================

1.3 Bounds
----------

The following table gives the bound of each comparison and where it comes
from.

============================== ============= ====================================
Quantity                       Bound         Reason
============================== ============= ====================================
tg_front outputs               exact         integer operations of the front section
tg_front passband gain         0.02 dB       required IF-band flatness
tg_front transition band gain  0.05 dB       taps of the front section
tg_front alias response        -80 dB        required alias rejection
tg_front phase in band         0.002 rad     linear phase about the centre tap
tg_chan channel stream         3 LSB         sine table against tg_sincos
tg_chan branch outputs         exact         from the recorded channel stream
tg_chan epoch phase            exact         integer accumulator
tg_chan carrier gain           0.02 dB       response of the CIC and FIR taps
tg_chan alias into +-1 MHz     -76.5 dB      stated alias rejection of 77.5 dB,
                                             less 1 dB of fit noise (-75 dB in
                                             chan_mix)
tg_chan filter table figures   0.006 dB      stated ripple and 0.002 dB of fit
                                             noise
tg_chan group delay phase      2 ns + 0.5    stated group delays (52, 1060 and
                               mrad          2308 cycles)
tg_acq results                 exact         integer operations of the acq section
tg_acq result delay            100,000       stated bound after t_ref
                               cycles
============================== ============= ====================================

The closed AGC loop is also compared with a block-level floating-point loop
through the same VGA model. The settled DAC word must agree within 10 LSB
(0.2 dB), which covers the log table error and the gain ripple.

2 Unit benches
==============

tg_front, tg_chan and tg_acq each have a testbench in ``dv/unit`` built of
plain tasks and functions. A bench reads ``settings.txt``,
``schedule.txt`` and its input file from the test folder, drives the unit from
a random initial state, records every output event with its cycle, and ends
with TEST PASSED only when its own checks hold. The model check then runs as
the POST step. Every bench has a cycle watchdog of the run length plus 1000
cycles. Every bench checks that no output is valid while the unit is held in
reset, from the second edge of the reset on.

2.1 tg_front
------------

The bench drives the ADC port from a file or, in closed-loop cases, from an
IF tone through two dB-linear VGAs that follow the DAC word (40 dB each, a
-20 dB offset, 0.3 dB and 0.2 dB of sinusoidal ripple with periods of 512 and
700 LSB) and a 14-bit ADC that clips and raises overrange. The following table
lists the tests.

=============== =================================================================
Test            Stimulus and checks
=============== =================================================================
front_filter    one IF tone per segment from DC to +-10 MHz, in the transition
                band and in the alias band, every output sample exact, gain and
                phase against the half-band response
front_fs4       three IF carriers at once, each seen at 70 MHz - f_IF and nothing
                at the mirror frequency
front_clip      clipping bursts with gaps below and above 16 samples, clip
                counters and the overrange-forced AGC step exact
front_reset     resets in mid-traffic of 17 cycles and of 1 cycle, outputs exact
                from the first cycle after each, reset values checked
front_config    block size (including clamped values), loop enable, manual word
                and target changed in mid-run under a slowly swelling input,
                power, DAC word and counters exact
front_agc_step  30 dB steps of the input through the VGA and ADC model, every
                DAC word exact, settled word against the floating-point loop
front_agc_hold  input step while the hold is set, no DAC change while held
front_agc_limit 40 dB rise with a step limit of 5, steps equal to the limit
front_fields    every AGC field (overrange limit, target, gain, step limit, hold,
                enable, manual word, block size) changed in each edge from two
                before to two after its read instant and back in mid-block, in
                both directions; each block starts with ten overrange samples at
                full scale followed by noise of 260 LSB rms; every output exact
                with the value present at the read instant, and each trial's DAC
                words shown to differ between the two sides of the read
=============== =================================================================

2.2 tg_chan
-----------

The bench drives bb_i from a file in the sample cycles of the channel section,
NCO words, enables, power laws and epochs from the schedule. Cycle 0 is taken
as the cycle that begins at the first clock edge with the reset released, so
the bench releases the reset one cycle before it. The following
table lists the tests.

=============== =================================================================
Test            Stimulus and checks
=============== =================================================================
chan_filter     one tone per segment at offsets from 0 to +-2 MHz and two that
                alias into the passband, on four channels with different NCO
                words, gain against the taps and the filter table
chan_mix        four channels at -7, -1.2, 3.3 and 9 MHz with their carriers
                and a tone that aliases into two of them, channel stream
                within 3 LSB, carrier gain and alias rejection, branches exact
chan_nco        frequency words changed at random cycles on every channel, a
                negative word on channel 3, a soft reset of channel 2, six
                epochs, channel stream within 3 LSB, epoch flags and integrated
                carrier phase exact
chan_branch     power laws x, x^2, x^4 and x on the four channels, branch outputs
                and their cycles exact, carrier phase at the stated group delay
                of the channel stream, the acquisition branch and the loop branch
chan_reset      reset in mid-traffic with new NCO words and epochs after it,
                every output exact from the first defined sample
chan_power      one tone stepping from 0.15 to 0.8 of full scale, x^2 on channels
                0 and 2 and x^4 on 1 and 3, branch outputs exact, and at least
                100 power-law outputs of each channel at the 16-bit limit and 100
                below half scale (model ``tgmodel.chanpower``)
=============== =================================================================

2.3 tg_acq
----------

The bench stands in for the supervisor. Each channel requests a programmed
number of looks from its start cycle, holds pending until each result and
lowers it after the last. Claims come from the schedule, and acq_i carries one
sample every 32 cycles in channel order. The model finds each look's samples
from its t_ref and checks that the look began with the channel's first sample
one cycle or more after the grant, and that no grant comes earlier than three
cycles after a result. The following table lists the tests.

================ =================================================================
Test             Stimulus and checks
================ =================================================================
acq_detect       PM carrier with a 1.0 rad tone in noise, K = 2, M = 4, every
                 result, detection and EvDetect exact
acq_fft          two equal lines one bin either side of the nominal and a strong
                 line elsewhere, K = 2, so each look reports which periodogram
                 word is larger, a difference inside the rounding of the FFT
acq_nearest      a strong line 600 bins from the nominal, a significant weaker
                 line at -20 bins and an insignificant line at 10 bins, K = 1,
                 the strong line taken as the candidate, every result exact
acq_far          the use case 1 carrier at 38 dB-Hz with a 1.0 rad tone, 1,169.4
                 bins from the nominal at -10 kHz/s, K = 4, and two lines of 0.22
                 of its amplitude at 23 and -41 bins that are significant maxima
                 in about half the looks, every result exact and each detection
                 within 1 bin of the carrier
acq_line14       one tone of 1.4 rad 0.375 bin off the grid at 79 dB-Hz, with
                 the carrier, the upper and the lower sideband each the largest
                 bin on one channel, the candidate of every look on the intended
                 line, every result exact and each detection within 1 bin of the
                 carrier
acq_line18       as acq_line14 with two tones of 1.8 rad 0.25 and 0.125 bin off
                 the grid on four channels, each cross-product the largest bin
                 on one channel
acq_template     BPSK at 2 ksym/s below the line-search crossover, K = 2,
                 triangle template of base 22 bins (moving sums of 11 bins,
                 interpolation step 5), every result exact
acq_template_low BPSK at 1 ksym/s and 38 dB-Hz sweeping at 10 kHz/s from -803.4
                 bins, BPSK at 4 ksym/s and 44 dB-Hz, and noise alone, K = 4,
                 templates of base 11 and 45 bins, every result exact and each
                 detection of the swept carrier within 1 bin
acq_square       x^2 and x^4 lines of two channels, positions scaled by p, a
                 claim erasing a stronger decoy line at four times its offset
acq_queue        four channels in noise, one reacquisition, one late request,
                 grant order against the blocking-bit queue and the wait bound of
                 three looks, every result exact
acq_partner      two carriers 3 kHz apart in channels 0 and 1, and in channel 2 a
                 carrier claimed by channel 3 next to a weaker one, every result
                 exact
acq_sweep        two sweeping carriers with interleaved looks, M = 8 with K = 1
                 and M = 4 with K = 2, trend, rate and estimate exact
acq_pm           PM carrier whose line nearest the nominal is a sideband, two tones of
                 1.8 rad, a carrier in the guard band and a tone line beyond the
                 usable band, pattern test and recentre exact
acq_pmpair       two channels with tones of 100 and 30 kHz at 1.8 rad, 60 dB-Hz,
                 10 kHz/s, ratio threshold 3, every result exact and each
                 detection within 1 bin of the carrier
acq_probe        PM carrier with tones 0 and 2 usable, tone 1 disabled, tone 3 at
                 0 bins and tone 4 beyond the usable band, and enabled tones on a
                 BPSK channel and a PM channel at x^2, every result exact
acq_claimlines   carriers 0.83, 2.79 and 4.64 bins above the look centre with a
                 300-bin tone, and a five-tone PM carrier claimed and enabled as
                 a partner in channel 3, whose last claimed and partner lines lie
                 in the span, so their erasure ends just before each pass, every
                 result exact
acq_edge         carriers at -250 and +250 kHz from the nominal with tones of
                 100 and 200 kHz, and one at the centre with the nominal 1,404
                 bins away, so candidates have first-order test positions
                 outside the usable band, every result exact
acq_abandon      pending dropped and enable lowered in mid-look, and a reset in
                 mid-look, no result for the abandoned looks, M-windows cleared
                 and looks_o counted from the reset
================ =================================================================

acq_far, acq_line14 and acq_line18 check the candidate rule of the tg_acq
specification (3.3.7 and 3.3.10), in which the candidate is the strongest
qualifying maximum and the ratio peak is P[x] plus its larger neighbour.
acq_template and acq_template_low run the triangle template of 3.3.15 of
that specification. The results of the tg_acq tests in the release run are
given in the README.

``make acq-stats`` runs the model's line search alone on float periodograms
of one PM carrier in noise, 200 looks per point with K = 4, the reset
registers and -10 kHz/s. It prints the per-look rates of detection, false
candidate and recentre for the use case 1 carrier across the offset range
and for the use case 2 tone sets at 35, 38 and 41 dB-Hz. The target has no
pass criterion, and its figures are given in 3.3.10 of the tg_acq
specification.

2.3.1 PM Carrier Test
~~~~~~~~~~~~~~~~~~~~~

These tests hold PM carriers of the use-case tone sets in noise, with the
whole usable band searched and one frame per look. Their expected results
come from the model with the pattern fit of section 3.3.8 of the tg_acq
specification (kept positions, floor and pair positions) in place of the
earlier pattern test, and the rest of the check is that of the other tg_acq
tests. The first-peak cases place each carrier, in steps of 1/32 bin, where
the intended line is the largest bin of a noise-free look by the widest
margin. The following table lists the tests.

================ =================================================================
Test             Stimulus and checks
================ =================================================================
acq_pm_first14   one 100 kHz tone at 1.4 rad, 60 dB-Hz, the carrier, the upper and
                 the lower sideband each the first peak on one channel, the
                 candidate of every look on the intended line, every result exact
                 and each detection within 1 bin of the carrier
acq_pm_first18   as acq_pm_first14 with tones of 1.8 rad at 561.75 and 168.625
                 bins (2 and 18 Hz from 100 and 30 kHz) at 66 dB-Hz, each
                 cross-product the first peak on one channel
acq_pm_harmonic  tones of 50 and 100 kHz at 1.8 and 1.8, 1.0 and 1.0, and 1.8 and
                 1.0 rad on three channels, 60 dB-Hz, every result exact and each
                 detection within 1 bin of the carrier
acq_pm_edge      carriers at +-250 kHz from the nominal with tones of 100 and 200
                 kHz, 60 dB-Hz. Channels 0 and 1 look from the nominal, and every
                 recentre lies within 1 bin of the carrier or one of its
                 first-order lines. Channels 2 and 3 look from a centre on the
                 lower 100 kHz line and on the carrier, and detect the carrier.
                 The bench follows the recentres of channel 3, moving its
                 centre and turning its samples by the same offset
================ =================================================================

The tones of acq_pm_first18 are moved from 100 and 30 kHz because the four
cross-products of those two tones lie within 0.04 bin of each other in their
fraction of a bin, so scalloping cannot make each of them the first peak.

On the present tg_acq every per-look result of the four tests equals the
model's (``make run-test`` at commit e5fe61f, 155 to 191 s of CPU time
each). acq_pm_first14 passes all of its checks. acq_pm_first18 detects
every channel within 0.625 bin of its carrier, because the two-bin powers
of the pattern test (tg_acq specification, 3.3.8) no longer let scalloping
of the +2F_1 line decide between the (-,-) and (+,-) hypotheses of
channel 3. In acq_pm_edge channel 3 takes its upper 100 kHz line as the
candidate, which keeps one of the two pair positions, recentres on that
line and is then detected 0.51 bin from its carrier. Channel 2 is detected
0.22 bin from its carrier. acq_pm_harmonic still fails and stands in the
known failures: channel 0 (both tones at 1.8 rad) is detected on its lower
100 kHz line, 561.6 bins from its carrier, and channels 1 and 2 are
detected on their carriers.

``make mutants MUTANTS="M6 M32 M74 M75"`` killed all four rows. M74 reads
the middle bin alone in place of the two-bin power. acq_pm_first18 passed
with it, because no look of that test changes its verdict, so the row is
taken by acq_pmpair, where 7 of its 14 looks change in the model. M75 drops
the recentre on a candidate short of positions and fails acq_pm_edge. M32,
waived before, is now killed by acq_probe.

2.4 tg_demod
------------

The bench drives tg_demod alone with the complex baseband of four plants at
R_CH in the channel slots, placed against ``time_i`` as tg_chan places them.
The carrier is exactly on the nominal IF at zero phase, so the unrotated
symbols are aligned. Every channel is in TRACK with its carrier loop in COSTAS
(PLL in PM), and epochs fall every 10 ms. The model ``tgmodel.symbols`` aligns
each soft-symbol and ``sym_o`` stream with the plant's data by a search over
lag (four symbols either side of the estimate from time) and carrier-phase
ambiguity. Errors are counted from the first timing lock. A count passes up to
the 0.999 quantile of the binomial count at the theoretical error rate 1 dB
below the true energy per decision (2 dB for the subcarrier), and a zero soft
value counts as an error. Es/N0 truth is the carrier power over N0 times the
true symbol rate, the noise bandwidth of the integrate-and-dump filter.

Every test also checks that each symbol equals the sum of its halves within
1 LSB, that the ``sym_o`` count matches the true symbol rate within 2, and that
``t_end`` lies on the plant's boundaries. The mean error must lie within
0.02 symbol plus one R_CH sample plus four times its noise, the drift from the
second quarter of the run to the last within 0.02 symbol or four times its
noise, and the rms within 0.03 symbol from 10 dB Es/N0 up. The noise of a mean
over n symbols is taken as the rms over sqrt(n / 128), because the jitter
wanders over about the loop's natural period. From 10 dB up the timing lock must not fall once set. The timing
acquisition time is checked against the bound stated in the specification of
the symbol synchronizer. The following table lists the tests.

================= =================================================================
Test              Stimulus and checks
================= =================================================================
demod_bpsk_1k     BPSK at 1, 16 and 256 ksym/s and 15 dB Es/N0 for 360, 960 and
demod_bpsk_16k    3072 symbols, timing phases spread over the symbol, symbol
demod_bpsk_256k   clocks 1e-4 fast or slow, errors of ``soft_o`` and ``sym_o``
demod_qpsk        QPSK at 64 ksym/s and 15 dB, soft symbols alternate I and Q,
                  errors on both branches
demod_uqpsk       UQPSK with Q 10 dB below I at 64 ksym/s and 25 dB in three runs
                  with a reset between them: Q at the I rate over 4 from every
                  offset twice, with early and late timing phases, over 2 from
                  both offsets, and at the I rate. I errors from timing lock, Q
                  errors and the Q symbol count over the second half,
                  ``q_offset`` steady there and equal to the plant's Q start in
                  the count of ``sym_o`` symbols
demod_snr         BPSK at 3, 10 and 17 dB and QPSK at 10 dB, 256 ksym/s, 150 ms,
                  every reported SNR in the last third of the run within 1 dB of
                  truth, soft amplitude there within 1 dB of four different
                  targets
demod_subc        PM with a BPSK sine subcarrier at 64 to 256 kHz and 8 ksym/s,
                  subcarrier and timing lock, soft symbols against the subcarrier
                  data
demod_gear        BPSK and QPSK at 256 ksym/s, BPSK and UQPSK (Q 10 dB below I)
                  at 1 ksym/s, 12 dB Es/N0, 1,024 symbols. The bench drives the
                  supervisor state: SEARCH with the signal 6 dB down, PULL_IN
                  2 symbols after it rises, COAST 16 symbols into a 6 dB fade and
                  PULL_IN 2 symbols after its end. At each entry S reads 0 within
                  2 symbols and for the next 15, and 129 symbols after it S over
                  the plant's amplitude (A 2^L / W, faded) lies in the 99.9 % band
                  of the model of the means at that amplitude and Es/N0, widened
                  by 0.01. Every published S equals the model of the means fed
                  with the design's symbols, restarts and entries (the value after
                  the last symbol at 1 ksym/s, one of the last three at 256 ksym/s)
demod_qarm_noise  tg_demod_qarm alone, four channels in turn at Q ratios 2, 2, 4
                  and 8 with Q started at I boundaries 1, 0, 3 and 5, Q-arm Es/N0
                  of -4.5 dB per I symbol, 400,000 I symbols per channel. The
                  offset equals the Q start and is unchanged after 8,192 symbols,
                  and every later Q symbol equals the rounded mean of its
                  integrals, QarmLatency cycles after its last one
================= =================================================================

2.5 tg_out
----------

The bench ``dv/unit/out/tb_out.sv`` drives tg_out alone through its ports, with
time_i starting just below 2^33 so that the upper timestamp word changes. It
holds its own model of the record formats of the interface document (section
6). Every record offered with its source enabled is entered by key: the record
number in the second word of a measurement record, the channel, branch and
record count of a soft-symbol record, and the argument of an event, which the
bench numbers. A received record must match its entry word for word, no record
may arrive twice, and within a source the records must arrive in the order they
were completed. The sink checks that TDATA and TLAST hold while stalled and
that LENGTH matches TLAST. overflow_o must be high in exactly the cycles in
which ``status_o.overflow`` has just changed, and ``fifo_words`` must never
exceed 2048.

At each drain the bench waits for the FIFO to empty with the sink ready and
then requires that ``status_o.overflow`` equals the records offered and never
received, that the sequence gaps plus the numbers not yet used equal the same
count, and that ``status_o.next_seq`` equals the records received plus the
records lost. The following table lists the tests.

=============== =================================================================
Test            Stimulus and checks
=============== =================================================================
out_events      three events in every cycle for 3000 cycles with the sink
                ready, so that only the event queue drops. At least
                3 x 3000 - 16 - 3000 / 6 - 1 events must be lost, because the
                arbiter holds a 5-word record for six cycles, and the events
                kept from one cycle must precede in source order those dropped.
                Then 500 cycles with EVENT_EN clear (no sequence number used),
                the sink held for 12,288 cycles of events with the FIFO filled
                to at least 2046 rows, and 20,000 cycles of random bursts
                against random stalls
out_symbols     four rounds of symbols alone with no drop allowed, then 16
                rounds in which every packer receives 31 symbols and then the
                32nd in eight cycles running, against 32-word measurement
                records and events, with the sink ready and at least one
                soft-symbol record dropped at the full queue. Then SYMBOL_EN
                cleared with partial records, where every packer must restart
                at record count 0, and 16 rounds with the sink held
out_meas        3-word records in every cycle, with at least one dropped at the
                staging buffer, then 40 rounds of every length from 3 to 32
                with gaps, MEAS_EN toggled at random and other sources mixed in
out_meas_short  as out_meas with 2-word records, the shortest the interface
                allows
out_reset       six resets in mid-traffic with stalls or a held sink, status
                zero after each, then traffic from the first cycle after it
                with the accounting above
=============== =================================================================

2.6 tg_sup Sideband Test
------------------------

The sideband test of tg_sup has two benches in ``dv/unit/sup``, one for
tg_sup_fit alone and one for tg_sup_sbt, the test engine with its fit, on a
synthetic channel stream. The model ``tgmodel.sbfit`` holds the positions,
hypotheses and fit of the sideband test section of the tg_sup specification
(3.5.6) in its fixed-point forms. It keeps the line positions of the
enabled tones that lie within 1.0 MHz, have no other line position within
4/T and are not met by a line of two tones that moves them by 2 % of a
pattern's largest value, keeps only the first in code order of hypotheses
within 4/T of each other, gives no verdict on a pattern within 5 % of the
carrier's,
subtracts the mean of the four floor powers from every power, and fits
every hypothesis with one amplitude. The lock is false when
X + S_0 <= 2 S_h* (a margin of 1/2 against the carrier), and the model gives
the code of h* and the step -(sum n_k f_k) << 13. Every verdict, code and
step of the RTL is compared with the model exactly.

The bench of tg_sup_fit starts the position setup on every case's tone set,
waits for it to end, and then starts the fit. It drives ``pow_i`` in the
order of the position table
of the specification, with pow_i[0] at the locked line, the other 24 line
positions after it and the four floor positions at +-750 and +-850 kHz in
pow_i[25] to pow_i[28]. It holds ``pow_i`` and ``tone_i`` from the start until
``done_o``, and the fields of ``tone_i`` that the fit does not use are random.
``done_o`` must stay low in reset and in the four cycles after it. The bench
ends at the first fit that does not finish within 100,000 cycles of its
start. The model requires that the verdict of every case equals its own,
that the step of every flagged case is exact, that the longest fit takes at
most 100,000 cycles and the longest setup at most 1,200,000, and that at least
a tenth of the cases of sup_fit_patterns and sup_fit_noise are flagged.
sup_fit_relations holds 164 tone sets whose first two tones are in a ratio of
small integers, some a few hertz off it, with noisy line locks. Its check
requires that at least half of them have relations, that more than four keep
a verdict with a position left out by the setup, and that more than four, as
in sup_fit_noise, have a pattern within 5 % of the carrier's. In sup_fit_patterns every case whose
fixed-point margin exceeds 2^-8 of X must also give the verdict of the
floating-point fit with true Bessel values.

The bench of tg_sup_sbt drives the channel stream in the slot timing of
tg_chan (one sample every four cycles, channel c in slot c of the 16-cycle
frame) from PM streams computed by the model, with the NCO on the chosen
line. A carrier amplitude of 1000 with noise at 60 dB-Hz puts the stream near
the -22 dBFS rms of tg_chan's output, and a channel that is not eligible
carries noise alone. Eligibility follows the schedule and, in
sup_sbt_discard, the bench's own reactions to fit starts and to read-outs of
the accumulator bank. A probe bound to tg_sup_fit records the powers and the
tone set at every fit start, a second probe bound to tg_sup_sbt counts the
read-outs, and the bench runs 150,000 cycles past the end of the stream.
Three cover points in tg_sup_sbt record a discard in each part of the drain
(c_discard_tone_step while tone phases step, c_discard_power_write while the
read-out writes powers, c_discard_fit while a fit is started or running), and
sup_sbt_discard hits each of them.

The model finds the channel of each fit by its tone set and correlates the
same samples at every position over the fixed window of 145,833 samples
(25 ms). It takes the window start, within 24 samples of the latest that the
fit start allows, that fits the recorded powers best. Every power relative
to the sum of the powers must agree within 0.1 dB, and a position below
10^-4 of the sum within 10^-4 of it. A flag belongs to the last fit started
before it. It must follow a test of its own channel that was not discarded,
with the channel eligible from the first sample of the test to the flag, and
its code and step must equal the model's fit of the recorded powers. Every
test whose channel stays eligible until 100,000 cycles after its fit start
must be flagged exactly when that fit is a false lock. In sup_sbt_falselock,
sup_sbt_falselock_noise, sup_sbt_lines and sup_sbt_carrier every flag must
carry the code of the line the NCO sits on, and in the last two the fit of
every such test must give that code (none on a carrier lock). At least the
number of tests less one must reach the fit. In sup_sbt_discard the least
count comes from a simulation of the test order of the specification on the
scheduled TRACK exits and entries, the least over fit times from 1,000 to
100,000 cycles, less one for every exit that the bench made in reaction to a
fit.

The following table lists the tests. Tone A is at 100 kHz and tone B at
30 kHz.

========================= =============================================================
Test                      Stimulus and checks
========================= =============================================================
sup_fit_patterns          noise-free powers for a lock on every hypothesis line of one
                          tone at 0.8, 1.0 and 1.4 rad, of tones A and B at 1.8 rad,
                          of three tones at 8, 40 and 160 kHz (0.7, 1.2 and 0.5 rad),
                          of 100 and 50 kHz at 1.0 rad and of a 600 kHz tone at
                          1.4 rad, and for the lines +f_A +-2f_B, -f_A +2f_B and 3f_B
                          of the pair, each with its largest word near 2^47 and 2^30
                          and near 2^44 with a floor added
sup_fit_noise             400 random sets of one to five enabled tones at 0.2 to
                          2.0 rad and 2 kHz to 1 MHz, locked on a random hypothesis
                          line or, in a fifth of the cases, the carrier, complex
                          Gaussian noise at a line SNR of 0 to 50 dB, largest word
                          2^12 to 2^47
sup_fit_scale             all words zero, one word at 1 or at 2^48 - 1 in every
                          position, all words equal at 5 and at full scale, and
                          noise-free locks with their largest word near 2^0, 2^3,
                          2^8 and 2^48, on the pair, one tone and a random set
sup_fit_unused            100 sets as sup_fit_noise with at least one tone disabled
                          and random words at every unused position, which the
                          verdict must not depend on
sup_fit_relations         100 and 50 kHz at 1.8 and 1.0 rad, 100 and 20 kHz at 1.0 rad,
                          100, 20 and 4 kHz at 1.0 rad, and 160 sets of two to five
                          tones at 0.3 to 2.2 rad whose first two are in a ratio of
                          small integers, some 15 to 300 Hz off it, each locked on a
                          random hypothesis line or, in about a third of the cases,
                          the carrier, at a line SNR of 10 to 50 dB
sup_sbt_falselock         channel 2 alone with tones A and B at 1.8 rad, NCO on
                          +f_A +f_B, amplitude 6000, no noise, three tests, each
                          flagged with code 16
sup_sbt_falselock_noise   as sup_sbt_falselock at amplitude 1000 and 60 dB-Hz
sup_sbt_rotate            four channels eligible at 60 dB-Hz, locked on +f_A at
                          1.0 rad, -f_A at 1.4 rad, and +f_A +f_B and +f_A -f_B of
                          the pair at 1.8 rad, eight tests in turn
sup_sbt_discard           as sup_sbt_rotate with channel 3 at 1.7 rad, channels 2 and
                          3 leaving TRACK at random for 2,000 to 60,000 samples, and
                          the channel of half the fits leaving TRACK within 600
                          cycles of the fit start for 1,000 to 5,000 samples, the
                          channel of a quarter of the read-outs leaving TRACK
                          within 40 cycles of the read-out start for 1,000
                          samples, ten tests
sup_sbt_lines             the pair at 1.8, 1.83, 1.86 and 1.89 rad on four channels at
                          60 dB-Hz, locked on +2f_A, -2f_B, -f_A +f_B and +f_A -f_B,
                          flagged with codes 56, 59, 18 and 17
sup_sbt_carrier           carrier locks of one tone at 1.0 rad (60 dB-Hz) and
                          1.4 rad (45 dB-Hz), of the pair at 45 dB-Hz and of 100 and
                          50 kHz at 1.0 rad (60 dB-Hz), no flag
========================= =============================================================

Every test above passes (``make run-test T=<test>``). The powers of
tg_sup_sbt agree with the model within 0.004 dB, and the longest fit took
81,301 cycles (sup_fit_noise) against the bound of 100,000. The rows M22,
M23, M38 and M42 of the planted-fault table place their faults in tg_sup_fit
and tg_sup_fit_norm. M38 and M42 name sup_fit_patterns as their test. M22
and M23 spoil the floor, which the noise-free patterns of sup_fit_patterns
no longer expose: the cases that showed it before are left without a verdict
by the position rules. They name sup_fit_noise, where the floor sets the
verdict of about one case in ten. M70 and M71 spoil the position setup and
the 5 % rule and name sup_fit_relations.

The error probabilities of the test are taken from a separate floating-point
model, ``tgmodel.sbtest`` (``make sb-model``), which measures every position
as the test does, with the leakage of every line of the tone set and noise
correlated between positions. It is not an RTL test, and its figures are
given in the tg_sup specification (3.5.6.4).

2.7 tg_cloop
------------

The bench ``dv/unit/cloop/tb_cloop.sv`` drives tg_cloop alone, with
tg_cloop_disc, tg_cloop_filt and the symbol path inside it, and stands in for
tg_chan and tg_sup. Channel c's loop-branch sample is presented in every
1024th cycle, 256 c cycles after channel 0's, and the bench checks that
``nco_o`` carries the channel's word exactly 64 cycles later, that ``t_tick``
equals ``time_i`` of the sample cycle, that ``status_o.mode`` follows the
commanded mode and that no output is unknown. Each sample is
A exp(j 2 pi phi) plus complex Gaussian noise from the bench's seeded stream,
rounded and saturated to 18 bits, with A = 4000 LSB and the noise set from
the carrier C/N0 at R_LOOP. The phase phi integrates the carrier frequency
less the NCO frequency. A word issued after sample n is seen in 0.824 of the
step to sample n + 2 and fully from sample n + 3, the loop delay of the
tg_cloop specification, and open-loop cases leave the NCO out. The
configuration and the commands are set per channel from ``schedule.txt``, in
which ticks count the channel's own samples from reset. A load strobe is held
for the one tick that samples it. In the suppressed-carrier cases the bench
also sends BPSK, QPSK or UQPSK symbols on ``sym_i`` at the configured rate,
each as two halves with the same data, turned by the carrier offset at their
centres, with independent noise at the set Es/N0, and holds ``demod_i.amp``
at S = 4096.

Every update is recorded in ``updates.bin`` (status, NCO word, the sample and
the bench's phase error), and the model ``tgmodel.cloop`` checks it. The FLL
model forms the block means, lag products and filters of the loop-branch
discriminators from the recorded samples. After a load the first two block
ends are left out, the third fills the filters as a running mean, and each
output uses the filters as they stood before its own block. The discriminator
output of an update is recovered from the frequency integrator, as its step
less the whole rate, divided by the K2 term of one LSB. In HOLD and the FLL
modes the NCO word must equal bits 47:8 of the frequency integrator. The
following table lists the tests.

=================== =================================================================
Test                Stimulus and checks
=================== =================================================================
cloop_narrow        four channels at 55 dB-Hz loaded in FLL_NARROW 40 Hz off the
                    carrier, in PLL at Bw2000 from ticks 1500 to 2133, then
                    commanded narrower at ticks 4000 to 5839 with dwells of 0, 800,
                    2500 and 7000 ticks and targets of 10, 30, 100 and 30 Hz. Every
                    step must narrow by one code, the first must fall between the
                    command and the command plus the dwell of Bw2000, each later
                    step exactly max(dwell, least dwell) after the one before, and
                    the last code must be the target. The loop must hold
                    phase_lock and an rms phase error below 0.1 rad over the last
                    1000 ticks
cloop_narrow_first  as cloop_narrow, 13,133 ticks. The applied bandwidth of every
                    tick against the rule of the specification, in which the first
                    step comes once the applied bandwidth has been held for the
                    dwell, so at the command on channels 0 to 2 and at tick 9133 on
                    channel 3
cloop_fll           four channels at 60 dB-Hz, loop closed, 250 FLL_WIDE updates with
                    the carrier stepped every 8 ticks to a new offset within
                    +-900 Hz of its centre, then 67 FLL_NARROW updates with steps
                    every 32 ticks within +-250 Hz. Every update from 128 ticks
                    after the load within 0.4 % + 4 LSB of the model, no frequency
                    step between block ends, the NCO word of every FLL tick, and
                    the mean FLL_WIDE word within 300 Hz of the carrier centre
cloop_flock         symbol indicators with the loop open, loaded in FLL_NARROW at
                    ticks 3 to 6: QPSK at 256 ksym/s and 10 dB Es/N0 without an
                    error and at P df Ts = 0.04, BPSK at 32 ksym/s and 5 dB and
                    UQPSK at 1 ksym/s and 20 dB without an error, 24,000 ticks.
                    The bench logs every symbol it drives, and the model runs the
                    freq_lock rule of the specification on those symbols. The
                    freq_lock of every tick must equal the model's, except within
                    two symbols of a change of the model's flag, the first set
                    must come within two symbols of the model's, and the channel
                    at P df Ts = 0.04 must never set
=================== =================================================================

cloop_narrow runs 34,539 ticks per channel (115 s in make test),
cloop_narrow_first 13,133 ticks (34 s), cloop_fll 4200 ticks (25 s) and
cloop_flock 24,000 ticks (79 s).

The cases of cloop_flock set at exactly 128 + 2^(f - 1) symbols after the
load, so the filter shift of each rate decides the first set. The channel at
P df Ts = 0.04 runs at 10 dB, where the model refuses the error with a wide
margin. At 5 dB in QPSK the flag depends on noise near the thresholds, where
the bench's fixed-point E and the model's floating-point E may part, so that
case is left to ``make cloop-freq-lock-set``. cloop_flock kills the planted
faults M72 (longest filter 2^12 symbols) and M73 (shortest filter 2^4
symbols, which only the channel at 1 ksym/s reaches). Both rows are killed on the present form (``make mutants MUTANTS="M72 M73"``,
one run each). The running-mean start of E is not covered, because at zero error
a filter that starts from zero sets at the same symbol.

The offsets of cloop_fll change at every update, so a lag product one update
old or one taken from another channel is off the model by far more than the
bound. cloop_fll kills the planted fault M41 and cloop_narrow kills M37 (one
run each on a copy, without coverage). cloop_narrow_first first failed,
because the dwell was counted from the command, so the first step came
max(dwell, least dwell) - 1 ticks after the command on every channel (4320,
5412, 7725 and 12838 against 4000, 4613, 5226 and 9133). The dwell now counts
from the tick on which the applied code last changed or the loop entered PLL
or COSTAS (tg_cloop specification, bandwidth changes), and cloop_narrow_first,
cloop_narrow and cloop_fll pass, and M37 and M41 are still killed.

The discriminator gains of every loop are measured with the loop open by
``make cloop-gain``, on the trial build of the bench, two seeds per point and
two runs at a time (``CLOOP_GAIN_JOBS``). Every channel runs at Bw300 and is
loaded at ticks 3 to 6, and the first 8192 ticks are left out. The PM
runs are at 35, 38 and 60 dB-Hz of carrier C/N0, and the symbol runs at the
Es/N0 that these give at 1 ksym/s (5, 8 and 30 dB). The following table lists
the runs, with their lengths at the three points.

========== ==================================================== ===============
Run        Channels                                             Ticks per run
========== ==================================================== ===============
PM         PLL at 0.5 rad, FLL_WIDE at +1200 and -1200 Hz and   120,000, 50,000
           FLL_NARROW at +300 Hz                                and 15,000
COSTAS     BPSK, QPSK on two channels and UQPSK with Q 10 dB    48,000, 25,000
           below I, 32 ksym/s, 0.5 rad (0.25 rad in QPSK)       and 12,000
FLL_WIDE   BPSK at both signs, QPSK and UQPSK, 32 ksym/s,       30,000, 15,000
           +-0.2 Rs                                             and 12,000
FLL_NARROW BPSK and UQPSK at both signs, 48 ksym/s,             25,000, 15,000
           P df Ts = +-0.1                                      and 12,000
FLL_NARROW QPSK on four channels at both signs, 48 ksym/s,      180,000, 40,000
           P df Ts = +-0.1                                      and 12,000
========== ==================================================== ===============

The discriminator output is not a port, so it is recovered from the
first-update response of the loop, the K1 term of the NCO word in PLL and
COSTAS and the K2 term of the frequency step in the FLLs. The gain is the
mean output over the model's noise-free mean at the same offset, which is
sin(0.5) in PLL and the block-mean output of the FLL model on the noise-free
samples in the PM FLLs. The symbol model forms the terms of each loop on
model half-symbol integrals, takes the mean of the terms of each update
saturated at 16 rad (64 rad in FLL_NARROW, whose error is carried at a
quarter), and converts it to loop-branch units through T Rs
from bits 28:12 of the symbol-rate word. A COSTAS figure is taken against the
model at the same Es/N0, because the decision-directed mean away from zero
error depends on Es/N0. The 1-sigma error of every figure comes from 40 batch
means and must be below 3 %. From 35 dB-Hz (5 dB) up every figure must lie
within 10 % of the model and, COSTAS apart, of the noise-free value, and each
figure at 35 and 38 dB-Hz within 10 % of its own 60 dB-Hz figure.

The last run of ``make cloop-gain`` passed 151 checks and failed 2. The
following table gives its figures at 35, 38 and 60 dB-Hz.

============================= =========================== ==================
Discriminator                 Gain                        Reference
============================= =========================== ==================
PLL                           0.987, 1.006 and 1.000      noise-free
FLL_WIDE                      1.073, 1.049 and 1.000      noise-free
FLL_NARROW                    1.075, 1.039 and 1.002      noise-free
COSTAS BPSK, QPSK and UQPSK   within 4.4 % at every point model at the Es/N0
FLL_WIDE BPSK, QPSK and UQPSK 0.983 to 1.012              noise-free
FLL_NARROW BPSK and UQPSK     0.979 to 1.006              noise-free
FLL_NARROW QPSK               0.965, 0.955 and 0.984      noise-free
============================= =========================== ==================

The two failures were the QPSK FLL_NARROW gain at 5 dB (0.744), against
the noise-free value and against its 60 dB-Hz figure, because the error of
an update reached its 16 rad limit. The error is now carried at a quarter
and limited at 64 rad (tg_cloop specification, 3.4.10.3), and the QPSK
FLL_NARROW row was run again alone (``CLOOP_GAIN_ARGS="--kinds
qpsknarrow"``, commit 0ee83b0): 0.965, 0.955 and 0.984, with the model at
0.972, 0.998 and 1.000, 17 of 17 checks. The other rows come from the
earlier run. An
earlier run read 0.824 for FLL_WIDE at 35 dB-Hz, because its output saturated
at 4 to 8 rad inside the normalizing multiply. The FLL discriminators now
saturate at 16 rad (tg_cloop specification, 3.4.4). The symbol loops were
run at 32 and 48 ksym/s only, not at 1 ksym/s.

``make cloop-freq-lock-set`` runs the freq_lock rule of the tg_cloop
specification on model BPSK, QPSK and UQPSK symbols with the loop open, at 1
and 256 ksym/s and Es/N0 of 5 and 10 dB. At P df Ts = 0.04 it counts the lock
updates at which freq_lock reads set, over at least 4 x 10^5 symbols or 100
filter lengths, and at zero error it times the first set after 40 restarts
with phase_lock held low. It prints every point and ends with a non-zero
status when a point reads freq_lock set at 10^-3 or more of its lock updates,
the target of 3.4.10.5 of the tg_cloop specification. With the rule of this
release it fails on QPSK at 1 ksym/s (5 and 10 dB). ``CLOOP_FLOCK_ARGS``
passes other filter shifts (``--shift-min``, ``--shift-max``,
``--lead-base``), for example the former rule with ``--shift-min 4
--shift-max 12 --lead-base 15``.

3 Plant and outside models
==========================

The spacecraft-signal plant and the models of the outside are SystemVerilog
classes in ``dv/plant/tb_plant_pkg.sv``. One plant object models one
spacecraft. It produces real IF samples at fs for the ADC port, or complex
baseband samples at R_CH as tg_chan would deliver them, and it writes the truth
of every run to files in the test folder so that the Python model processes
the same run.

3.1 Signal
----------

The carrier phase is integrated in cycles relative to the nominal IF, exactly
for a constant Doppler rate within each step, and kept unwrapped, so the phase
applied to the samples and the truth written to file are one number. The IF
sample is A Re{e(t) exp(j 2 pi theta(t))} plus noise, where e(t) is the unit
power envelope of the modulation. The baseband sample is A conj(e(t))
exp(-j 2 pi (theta_bb(t) + p)) plus noise, where p is the channel NCO phase
and the conjugate is the spectral inversion of the bandpass sampling. The
following table lists the signal options.

======================== ==================================================================
Option                   Model
======================== ==================================================================
PM tones                 up to five, m_i sin(2 pi phi_i), peak index m_i in rad, rms index
                         sqrt(sum m_i^2 / 2); tone phase advances by the tone frequency
                         plus its aiding ratio times the carrier Doppler phase
PSK subcarrier           m_sc d(t) sin(2 pi f_sc t) added to the PM phase, BPSK data d
BPSK, QPSK               NRZ symbols, QPSK at 1/sqrt(2) per part
UQPSK                    Q power relative to I in dB, Q rate the I rate over 2^k
Q boundaries             from the Q clock by default, or taken from the I boundary count
                         so that Q symbols start exactly on the I boundaries k equal to a
                         set offset modulo 2^k
Symbol clocks            I, Q and subcarrier symbol clocks and the subcarrier frequency
                         run at 1 + d times nominal plus a set ratio times the carrier
                         Doppler, from a set initial I timing phase
Symbol edges             a step that contains a symbol edge carries the mean of the two
                         symbols weighted by time, as an integrating receiver sees it
Doppler                  offset and rate at t = 0, rate changes at listed times (sweeps,
                         reversals)
Modulation index change  every tone index replaced at a set time
Fades                    start, end and depth in dB, depths add where fades overlap
Noise                    Gaussian at a set total C/N0, with the density taken relative to
                         the total signal power over the full sampled band (real at fs,
                         complex at R_CH)
Phase disturbances       a sinusoid of set amplitude and frequency, and a step
======================== ==================================================================

The channel-stream level follows the front and channel sections. The bench
places the total ADC power at the reset AGC target of -12 dBFS and splits it
into carrier and noise by C/N0. The front gives a baseband amplitude of twice
the ADC amplitude and the channel filter has unity gain, so the channel-stream
carrier amplitude is twice the ADC carrier amplitude and the noise per part is
the ADC noise rms over sqrt(2). The baseband noise is white over R_CH, whereas
the real channel stream is shaped by the channel filter beyond +-1 MHz. Both
have the same density inside the branches' passbands.

3.2 Outside Models
------------------

The following table lists the models of the outside.

============== ================================================================
Model          Behaviour
============== ================================================================
VGA pair       two cascaded VGAs, together -40 dB to +40 dB linear in the 12-bit
               DAC word (4095 is the maximum gain), each with 0.25 dB of
               sinusoidal ripple over a 7 dB period at a seeded phase
ADC            14 bits, full scale +-1.0, rounding, clipping to -8192 and 8191
               with the overrange bit set on every clipped sample
DDS            accumulates the 32-bit tuning word at its reference clock, and
               gives its frequency as word times f_ref / 2^32
Channel NCO    the 40-bit accumulator and 32-bit cycle counter of the channel
               section, exact, with each word applied from the index stated
               for the NCO step (back-end bench only)
PPS            pulses at a set period and width, with a pulse left out or
               moved early on request, changing on the falling clock edge
============== ================================================================

3.3 Seeds
---------

Every random stream is a splitmix64 generator seeded from the run seed
(``+seed=N``) combined with a fixed constant per stream: noise, data, VGA
ripple and sink stalls. A run is therefore repeated exactly by its seed, and
changing the data of a run does not change its noise.

3.4 Run Files
-------------

Each plant writes files with a stem that names it (``if``, ``bb``, ``top``,
``ch0`` to ``ch3``). The following table lists them.

======================== ==============================================================
File                     Contents
======================== ==============================================================
STEM_plant.txt           signal options, one name and value per line
STEM_truth.bin           little-endian doubles, ten per record: ADC index, carrier
                         phase (cycles relative to the nominal IF, with disturbances),
                         Doppler (Hz), Doppler rate (Hz/s), fade gain, phases of tones
                         0 to 4 (cycles, unwrapped)
STEM_symbols.txt         ADC index and value of every I symbol
STEM_qsymbols.txt        ADC index at the end of the step, value and exact ADC time of
                         every Q boundary (QPSK and UQPSK)
STEM_scsymbols.txt       the same for every subcarrier symbol boundary
if_adc.bin               ADC codes of the self-check, 16-bit little-endian
bb_samples.bin           baseband re, im and NCO phase of the self-check, doubles
======================== ==============================================================

3.5 Self-Check
--------------

The test ``plant_check`` runs the plant alone and the model ``tgmodel.plant``
checks it from its own files. The IF run is 2^18 samples of PM with tones of
1.0 rad at 100 kHz and 0.4 rad at 20 kHz, a 0.5 rad sine subcarrier at 330 kHz
with 2 ksym/s data, 180 kHz of Doppler at 10 kHz/s and 85 dB-Hz, taken through
the VGA and ADC models. The baseband run is 2^14 samples of UQPSK with Q 10 dB
below I at a quarter of the I rate, under a fixed NCO. A second baseband run
has UQPSK with aligned Q boundaries from offset 3, symbol-clock Doppler of
2e-3 and a Doppler-following ratio, and a third has PM with a BPSK sine
subcarrier under symbol-clock Doppler of 1e-3. The following table lists the
checks.

================================== ============================== ========================
Check                              Expected                       Bound
================================== ============================== ========================
truth Doppler                      offset plus rate times t       1e-4 Hz
truth phase slope                  Doppler at the step centre     1e-3 Hz
truth tone phases                  tone frequency and aiding      1e-6 cycles
carrier and tone lines (orders     A times the product of Bessel  6 sigma of the noise
+1, -1, +2), from the truth        values J_n(m_i)                plus 0.2 % of A
phases
carrier line phase                 0 rad                          from the line bound
C/N0 at the ADC                    85 dB-Hz                       0.1 dB
IF power at the ADC                carrier plus noise power       2 %
UQPSK I power and Q/I ratio        set power split                3 %, 0.3 dB
C/N0 at baseband                   70 dB-Hz                       0.25 dB
I symbols at baseband              symbol file                    exact
Q symbols at baseband              Q symbol file                  exact
I boundaries under clock Doppler   step that holds the exact time 1e-3 samples
Q boundaries                       on I boundaries at the offset  exact, 1e-3 samples
symbol rate under clock Doppler    nominal times 1 + d + ratio f  1e-6 relative
subcarrier boundaries and data     period, symbol file            1e-3 samples, exact
ADC clip fraction at 1.5 FS        1 - (2/pi) asin(2/3)           0.03
================================== ============================== ========================

4 Top-level tests
=================

The top-level bench ``dv/top/tb_top.sv`` drives the ADC port of tg_top from
the plant through the VGA and ADC models under the DAC word, programs the
block through the APB4 master and reads records from the AXI4-Stream sink.
The master checks PSLVERR on every transfer and reads back what it expects.
The sink holds TREADY low in random single cycles (probability 0.3) and for
20,000 cycles once every 1,000,000 cycles, and checks that TVALID, TDATA and
TLAST hold while a beat waits. Both drive on the falling clock edge and sample
one time step later. The bench writes the ADC truth, the DAC word history, the
received words and the counters read at the end, and ``tgmodel.records top``
checks them.

4.1 Tests
---------

The following table lists the tests and targets.

============= ========== ==================================================================
Name          Kind       Stimulus and checks
============= ========== ==================================================================
top_smoke     make test  ID and VERSION, PSLVERR on an unused offset, a misaligned address
                         and a write to a read-only register, a PSTRB write of one byte;
                         epochs at 100 per second, the step written before the first epoch;
                         channel 0 in PM with a 1.0 rad tone at 100 kHz, 60 dB-Hz, 37 kHz
                         of Doppler at 2 kHz/s; 30 ms through the stalling sink, which ends
                         before a lock is possible; the first detection's carrier bin
                         within 2 bins of the true carrier at the middle of its look
top_smoke     make       as top_smoke from the reset epoch step, 120 ms, the records in
_long         test-long  TRACK checked against the plant
top_reset     make test  as top_smoke at -52 kHz and -3 kHz/s, with a 3-cycle reset at 13 ms
                         while records flow; an APB read in the first cycle after it, reset
                         values of OUT_CTRL, OUT_SEQUENCE and the active MODE, then the
                         epoch step and the channel configured again; the records before
                         the reset are checked on their own, with their sequence from 0;
                         36 ms
top_reset     make       as top_reset from the reset epoch step, reset at 50 ms, 170 ms,
_long         test-long  the records in TRACK after the reset checked against the plant
top_uc1       make test  the first look of a use case 1 carrier from the ADC port (seed 9):
                         38 dB-Hz, -238 kHz moving inwards at 10 kHz/s, beyond the recentre
                         limit of 218.8 kHz, 1.0 rad tone, four frames per look; 30 ms, the
                         first recentre's carrier bin within 2 bins of the true carrier
top_uc1       make       one use case 1 trial from the ADC port (seed 7): Doppler within
_long         test-long  +-246 kHz moving inwards at 10 kHz/s, otherwise as top_uc1, ended
                         50 ms after the lock or at the 400 ms limit, lock sustained from
                         within 400 ms
top-uc1       make       the top_uc1_long trial on the trial bench
              target
top_delay     make test  one carrier at 60.3 MHz IF and +245 kHz, 70 dB-Hz, a 1 MHz tone
                         enabled by a commit once locked, 40 ms held; mean delay from the
                         ADC input to the reported tone phase over at least three records
                         of epochs that open after the commit is applied, within 2 ns of
                         52 cycles, TRACK checks from two time constants;
                         the long form top_delay_long (make test-long) at 60 dB-Hz after
                         a 20 ms AGC settling time, 110 ms held, at least eight records,
                         TRACK checks from five time constants
top-delay     make       four carriers at 60.3, 66.7, 73.3 and 79.7 MHz, +-245 kHz
              target     alternating, input levels -36 and +36 dB, both Doppler signs; every
                         point within 2 ns, and half the spread within 2 ns
top_subc      make test  channel 0 in PM with a 1.0 rad BPSK sine subcarrier at 128 kHz and
                         8 ksym/s, 60 dB-Hz, 37 kHz of Doppler at 2 kHz/s, committed to the
                         subcarrier mode after the common PM commit, 150 ms; the soft-symbol
                         records of 4.3
top-bpsk      make       channel 0 in BPSK at 64 ksym/s, 60 dB-Hz, -52 kHz at -3 kHz/s, line
              target     search, ended once the acceptance is decided (4.8) or at 250 ms;
                         the soft-symbol records of 4.3
top-uc5       make       four PM carriers at 50 dB-Hz, channels 0 and 1 3 kHz apart, the
              target     second run (top-uc5-imbalance) with channel 1 3 dB stronger; each
                         channel locked on its own carrier within 2 s, then bandwidth,
                         tone-set and PM-option commits with no state, slip, false-lock or
                         lock-loss event
top_commit    make test  channel 0 at 50 dB-Hz, -60 kHz and 10 kHz/s with a second tone,
                         100 Hz loop; 10 ms after the lock a commit from PM to BPSK and
                         10 ms later one back to PM, held 10 ms, at least two pairs; the
                         long form top_commit_long (make test-long) adds a tone-set commit
                         10 ms later, held for three epochs after it, at least three pairs
                         (4.4)
top-commits   make       as top_commit from the 300 Hz loop, first narrowed to 10 Hz, then
              target     the two mode commits and the tone-set commit 30 ms apart, widened
                         to 300 Hz, then a 40 dB fade of 100 ms with a commit to BPSK and
                         one back to PM in COAST, each 12 ms after the last (4.4)
top_stall     make test  channel 0 tracking at 60 dB-Hz and channels 1 to 3 searching empty
                         bands with SEARCH time-outs of 2, 2 and 3 ticks; the sink held for
                         5 ms and later for 15 ms (4.4)
top_index14   make test  channel 0 at 50 dB-Hz, 100 Hz loop; at the lock the index 1.4 rad
                         written to TONE_LEVEL and committed, and the spacecraft's tone
                         index raised from 1.0 to 1.4 rad once PENDING reads 0; 32 ms held,
                         one sideband test of 25 ms under the new index and its fit; the
                         long form top_index14_long (make test-long) commits 20 ms after
                         the lock and holds 45 ms (4.6)
top-corners   make       as top_index14_long held for 70 ms, then the whole input stepped
              target     30 dB down and 30 ms later back up, then ten clipping bursts of 200
                         samples at +26 dB one millisecond apart (4.6)
top_range     make test  at 66 dB-Hz, three tones at 100.0125 kHz (1.0 rad), 1/5 and 1/25
                         of it (0.4 rad each) that are the uplink tones delayed by
                         10,000.37 ADC samples, uplink reference programmed, chain from
                         the lowest tone in two steps of 5, 300 Hz loop, 40 ms held after
                         lock, at least two settled records; the long form
                         top_range_long (make test-long) in the 100 Hz loop, 120 ms held,
                         at least four settled records (4.7); top-range holds 300 ms
top_restart   make test  one carrier at ADC amplitude 3000 on the IF reference with the AGC
                         word fixed, four PM channels on nominal word 0 held in SEARCH by
                         looks of eight frames, five tones of 0.3 rad on words 35, 7, 8, 25
                         and 114 times 2^21 with a common delay, amplitude thresholds 1000,
                         chain of tone 2 minus tone 1, tone 1 (ratio 7) and tone 0 (ratio
                         5); EPOCH_STEP of 2^31 started at 2^16 cycles, then for d = 20,
                         60, 100, 300, 500, 700, 1,000, 32,730, 32,740, 32,773 and 32,774
                         the four writes 0, 0, 2^31, 0 of EPOCH_STEP_LO and HI from
                         E + d - 12, E the second epoch after the last start; every
                         record's epoch time and index against the restart rule from the
                         logged stop and start cycles, flags, tone phases, amplitudes,
                         present bits and range against the plant and the chain model
                         (4.10)
============= ========== ==================================================================

The short forms write EPOCH_STEP in the first cycles after each reset
(``+early_epochs=1``). The scheduler places its first epoch 32 cycles after
reset and the next one a step later, so the records then start 10 ms after
reset rather than after the reset step of 100 ms. The long forms keep the
reset step.

The following table lists the run time of each ``make test`` form, measured
one at a time with ``make run-test`` on commit 175f023 at a load average of 13
to 23 on 8 cores, on the coverage bench.

=========== ====== ======== ======== =================================================
Test        Signal CPU      Wall     Note
=========== ====== ======== ======== =================================================
top_smoke   30 ms  2.9 min  4.3 min  detection at 25.4 ms, x_c -208 bins against -208.1
top_uc1     30 ms  2.7 min  3.4 min  recentre at 23.2 ms, x_c 1335 bins against 1334.8
top_reset   36 ms  3.4 min  4.5 min  two records before the reset, three after it
top_stall   41 ms  4.3 min  4.8 min  1140 records dropped in the 15 ms stall
top_subc    150 ms 14.2 min 18.4 min TRACK at 65.3 ms, 608 soft symbols, 0 errors
=========== ====== ======== ======== =================================================

top_subc has no short form. Its soft-symbol records start with the telemetry
commit, and the check takes the second half of them, so that half must begin
after the lock at 65 ms. top_stall holds its fixed sequence of 41 ms, which
already fits the run time of a ``make test`` form.

Every top-level run enables the overflow interrupt alone. Two concurrent
assertions watch the sequence word of each record at the port: it never steps
back, and it skips numbers only while irq_o is high. The skipped numbers are
summed, and after the drain their sum plus the numbers taken after the last
record received must equal OUT_OVERFLOW.

4.2 Record Checks
-----------------

The following table lists the checks on the record stream. The ADC index of a
record is mapped to the plant's sample index through the sample counter, read
once over APB at a known bench cycle, exactly, from the time at which that read
returned. A channel-stream
sample of ADC index n carries the signal of index n - 52. The checks marked in
TRACK take the records in TRACK with phase lock from five loop time constants
(5 / B_L) after the first such record, when the loop has settled.

======================================= ========================================================
Check                                   Bound
======================================= ========================================================
header type, length, reserved bits      exact, every record
sequence numbers                        from 0, gaps equal to OUT_OVERFLOW, next number equal
                                        to OUT_SEQUENCE
epoch times                             multiples of 16, spacing within 16 cycles of the step
free-run flag                           set on every record (PPS disabled)
AGC word                                the DAC word at the port within 64 cycles of the epoch
loop frequency in TRACK                 true baseband carrier within 0.3 B_L + 2 Hz
Doppler count between locked epochs     true carrier cycles within 8 sigma + 0.01 cycles, sigma
                                        the linear-theory phase error in cycles
tone phase of a present tone in TRACK   IF tone phase at E - 52 within 6 sigma + 0.01 cycles,
                                        sigma from the tone's share of C/N0 over the epoch
DDS word in TRACK                       the DDS model's frequency (400 MHz reference) against
                                        the true IF within 0.3 B_L + 2 Hz
record count                            one record per epoch between the first and the last
first look (``--first-look``)           x_c of the first EvDetect or EvRecentre within 2 bins
                                        (178.03 Hz each) of the true baseband carrier at the
                                        middle of its look, taken 50,000 cycles and half a look
                                        before the event
======================================= ========================================================

The short forms end before a lock is possible, because detection takes at
least four looks and the pull-in stages at least 39 ms (3.5 of the
specification), so ``--no-track`` leaves out the checks in TRACK and the model
says so in its output. Every other check of the table applies to them. The
records in TRACK are checked by the long forms.

4.3 Soft-Symbol Records
-----------------------

The telemetry runs check the soft-symbol records of channel 0, together with
the record format and the sequence numbers of 4.2. Every record is of the I
branch, and its count starts at 0 and rises by one while OUT_OVERFLOW is 0.
Its timestamp, mapped to the bench cycle through the sample counter, must lie
between 30 symbols (less 256 cycles) and 33 symbols and the sink's longest
hold of 20,000 cycles (plus 256 cycles) before the cycle in which the record
left the sink. A record holds 32 symbols, and before timing lock it can hold
one more or less. In the second half of the run, timestamps of consecutive
records must be 32 symbols apart within 0.2 %, and the values are aligned with
the plant's data by a search over lag (64 symbols either side of the estimate
from the timestamp) and sign, as in 2.4. Their error rate must be no worse
than theory at 1 dB less Es/N0 plus four standard deviations.

4.4 Commit Checks
-----------------

The commit cases run at 50 dB-Hz with epochs every 10 ms, a narrowing dwell of
1823 ticks (20 ms) and the fixed sideband test of 25 ms. The loop holds
each bandwidth for at least four time constants before the next narrowing
step, so the narrowing from 300 Hz to 10 Hz takes at least 312 ms and the bench
waits up to 400 ms for it. Before the channel starts, the bench writes an
EPOCH_STEP of 0, which stops the epoch schedule, and then the step of 100 epochs
per second with EPOCH_COUNT 100, so that the epochs start from that write
instead of after the first one at the reset step of 100 ms. The commit, corner
and range cases and the group-delay case do this at least 2^16 cycles after
reset, so the first epoch of the new schedule lies more than the least epoch
spacing of the specification (2^15 cycles) after the epoch that follows reset.
The first commit waits 10 ms after the lock, so that a locked record precedes
it. The BPSK configuration has a symbol rate of 20 ksym/s, so every symbol holds
whole cycles of both tones and the Costas error sees the residual carrier alone.
The bench reads STATE two ticks after each commit and expects TRACK with the
loop mode of the new modulation (PLL or COSTAS), and in COAST expects COAST
with HOLD. The checks of ``tgmodel.topcases commits`` are given in the
following table. A pair is two records of consecutive epochs, both in TRACK
with phase lock and outside the fade, and sigma is the linear-theory phase
error of the wider of the two loops.

======================================= ========================================================
Check                                   Bound
======================================= ========================================================
events from lock to the fade            no state, slip, false-lock, lock-loss or detection event
commit events                           one per modulation commit, old and new modulation in
                                        the argument
Doppler count of every pair             true carrier cycles within 8 sigma + 0.01 cycles
phase of every pair against the loop    the mean of the two records' frequencies times the epoch
frequency                               within 8 sigma + 0.01 cycles + (0.3 B_L + 2 Hz) times
                                        the epoch
pair around each commit in TRACK        locked on both records, Doppler count as above
pair around each commit in COAST        both records in HOLD, phase advance equal to the mean
                                        frequency times the epoch within 0.01 cycles
every pair in COAST with HOLD           as above, at least two pairs
after the fade                          no SEARCH entry, detection or false lock, TRACK regained
                                        within 150 ms of the fade's end
records                                 the 10 Hz loop and COSTAS where committed
tone 1 after the tone-set commit        present in every locked record of an epoch that opens
                                        after the commit is applied, at least two such records
                                        (top_commit_long and top-commits)
======================================= ========================================================

4.5 Stall Checks
----------------

The stall case measures the record rate from the stamps of the records
produced during the 5 ms stall, as rows of 64 bits per second. It must reach
80 % of the largest aggregate rate of the interface document (390,400 rows per
second), so that the stall is a real test of the FIFO. OUT_OVERFLOW must read 0
at the end of that stall and no sequence gap may appear before the long stall.
The 15 ms stall must drop records and raise the overflow interrupt, and the
sequence checks of 4.2 and the stream assertions then hold with those drops.
The check of one record per channel and epoch is left out, because drops
remove measurement records.

4.6 Corner Checks
-----------------

The index change is made as software would make it. The new index is written
to TONE_LEVEL and committed, which advances the setting generation, and the
spacecraft raises its index once COMMIT reads the channel's PENDING bit as 0,
so the channel never sees 1.4 rad under the setting of 1.0 rad. A sideband
test that runs at the commit is discarded, and the next one starts after at
most one fit (1.07 ms) and integrates 25 ms under the new index, so a hold of
32 ms holds its verdict.

The corner case counts overrange samples and clip bursts in the bench with the
burst rule of the tg_front specification and compares them with CLIP_SAMPLES
and CLIP_BURSTS after the bursts, exactly. The other checks are given in the
following table. The tone-phase bound uses the sigma of the 1.0 rad index,
which is larger than that at 1.4 rad, and leaves out the epoch that holds a
step.

======================================= ========================================================
Check                                   Bound
======================================= ========================================================
false-lock events after lock            none, and COUNTS reads 0 after the index change
events up to the clipping bursts        no state, slip, lock-loss or detection event
events after lock                       no SEARCH entry and no detection, so lock is kept or
                                        regained from memory, and the last record is locked
tone phase in TRACK at 1.4 rad and      IF tone phase within 6 sigma + 0.01 cycles
after each AGC step
AGC word 30 ms after the step down      30 dB above the word before it within 1 dB (51.2 LSB
                                        per dB of the VGA model)
AGC word 30 ms after the step back up   the word before the step down within 1 dB
AGC word during the bursts              at least 16 LSB below the word before them
======================================= ========================================================

4.7 Range Check
---------------

The range case programs REF_TIME as the sample count read at the start and
REF_PHASE of each tone as its transmitted phase at that sample, with REF_FREQ
the tone frequency in Q0.48. The plant's tone frequencies are those words
exactly. For settled records in TRACK (from 5 / B_L after lock, with B_L the
loop bandwidth of the last locked record) every tone must
be present, the ambiguity flag clear, and the range within 6 sigma + 0.01
cycles of tone 0 of f_0 (tau + 52) / fs, with tau the two-way delay and sigma
that of tone 0 over one epoch. The spread over successive epochs must stay
within twice that bound. At 50 dB-Hz the phase noise of the 4 kHz tone, times
the chain ratio of 5, reaches the default consistency threshold of 1/16 cycle
in about half the epochs, so the case runs at 66 dB-Hz, where that threshold
lies 4.6 sigma out. The epochs fall 100 times a second, and the tone
frequencies are chosen so that an epoch does not hold a whole number of tone
cycles, so the uplink reference moves between epochs.

4.8 Use-Case Runs
-----------------

``make top-usecases`` runs one trial of each use case from the ADC port on the
top trial bench, and each run ends as soon as its acceptance is decided. The
runs start longest first on ``UC_JOBS`` jobs (5 by default), and the model
checks each run after its bench has ended. For every run the target prints
the outcome, the wall-clock time, the signal time and the bench's rate, then
one verdict per use case and the wall-clock time of the whole set. A use case
passes when every one of its runs passes, and the target fails if any use
case fails. A run fails when the bench exits with an error, prints no
``TEST PASSED`` line or reports a failure, when a model check fails, or when
it is still going after 90 minutes. ``UC_RUNS`` selects runs, for example
``make top-usecases UC_RUNS="uc2 uc4"``. The set has a budget of 30 minutes
of wall-clock time on eight cores (DR29).

The following table lists the runs.

========== ==== ============================================================ ======================
Run        Use  Stimulus and end                                             Model check
           case
========== ==== ============================================================ ======================
uc1        1    as ``make top-uc1`` (seed 7), ended 50 ms after the lock or  ``tgmodel.records
                at the 400 ms limit                                          top``, lock held from
                                                                             within 400 ms
uc2        2    case falselock (seed 51), one PM carrier at 60 dB-Hz with    ``falselock_top.py``
                one tone of 0.8 to 1.4 rad at 100 kHz, Doppler within
                +-60 kHz moving inwards at 10 kHz/s, 100 Hz loop, sideband
                tests of 25 ms; a random first sideband forced
                30 ms after the lock and no earlier than 130 ms into the
                run, so that records show the carrier lock first; ended
                50 ms after the channel is back on the carrier or 1 s after
                the force
uc3_delay  3    case delay (seed 12), the four carriers of ``make            ``tgmodel.records
                top-delay`` at level 0 dB and the positive Doppler sign,     delay`` and
                the ranging tone held 110 ms after its commit                ``delay-summary`` of
                                                                             the four points
uc3_range  3    as top_range (seed 34, 66 dB-Hz, 120 ms held after lock)     ``tgmodel.topcases
                                                                             range``
uc4        4    as ``make top-bpsk`` (seed 5), ended once the acceptance is  ``tgmodel.sc top``
                decided, at most 250 ms
uc5        5    as ``make top-uc5`` (seed 21), ended once every channel      ``tgmodel.records
                holds lock and the bandwidth, tone-set and PM-option         four``, lock within
                commits have run                                             2 s
========== ==== ============================================================ ======================

The model check of uc4 (``tgmodel.sc top``) compares the second half of the
soft-symbol records with the plant's data, so the acceptance is decided once
that half lies after a settled lock and is long enough. The bench polls STATE
every millisecond. It takes the lock as settled 20 ms after the first poll
that sees TRACK with phase lock, the settling time that the model's
suppressed-carrier checks allow after TRACK, and it counts the soft-symbol records received by then. It ends the run once as
many records again, and at least 4096 symbols, have arrived after that point.
A poll without the lock starts the wait again, and an undecided run still
ends at 250 ms. ``+decide_symbols=0`` restores the fixed length.

4.8.1 Forced False Lock
~~~~~~~~~~~~~~~~~~~~~~~

The falselock case forces a false lock from the plant, as the back-end bench
does (5.7.1), but at the ADC rate. Within one ADC sample the carrier jumps by
the offset that places the chosen sideband on the NCO's frequency, tone aiding
included, and a phase step in the next sample gives the sideband the phase the
carrier held. The bench reads FREQ_LO and FREQ_HI and requires the NCO within
1.5 kHz of the true carrier before the force and within 1.5 kHz of the forced
line 1 ms after it. It then polls COUNTS and STATE every 0.25 ms, and it
requires the false-lock count to rise and the channel to return to TRACK with
phase lock within 1.5 kHz of the carrier, both within 1 s of the force. The
bench writes the cycle of the force, the hypothesis code of the forced line
and the cycles of the flag and of the return to ``marks.txt``.

The model check ``dv/scripts/falselock_top.py`` takes the true carrier from
the plant's truth through ``tgmodel.tones`` and names the line of each record
with the line offsets of ``tgmodel.usecases``. The following table lists its
checks, in addition to the header and sequence checks of 4.2.

======================================= ========================================================
Check                                   Bound
======================================= ========================================================
last locked record before the force     on the carrier
forced line                             the hypothesis code of the plant's carrier step at the
                                        force equals the code the bench wrote
false-lock event of the channel after   present within 1 s, with the code of the forced line
the force
locked records between the force and    on the carrier or on the forced line
the event
records from the return to the end      every one in TRACK with phase lock on the carrier, the
                                        first within 1 s of the force
======================================= ========================================================

4.8.2 Results
~~~~~~~~~~~~~

``make top-usecases UC_JOBS=2`` was run on commit 175f023 at a load average
of 13 to 23 on 8 cores shared with other work. Every use case passed. The
following table lists each run as the target printed it, with the signal time
and CPU time from the bench's speed line.

========== ======= ====== ======= ======== ====================================================
Run        Outcome Signal CPU min Wall min Detail
========== ======= ====== ======= ======== ====================================================
uc1        PASS    183 ms 8.8     10.3     locked 133.0 ms after the start, ended 50 ms later
uc2        PASS    254 ms 12.3    13.5     locked 75 ms after the start, the upper sideband
                                           (code 1) forced at 130 ms, flagged with code 1
                                           44.5 ms later and back on the carrier from the
                                           record 80 ms after the force
uc3_delay  PASS    272 ms 14.9    20.3     four points, delay errors -0.835 to +0.337 ns
uc3_range  PASS    186 ms 8.9     9.5      seven epochs, 10.76970 to 10.77341 cycles of tone 0
                                           against 10.77174 expected
uc4        PASS    199 ms 9.1     9.2      locked 79 ms after the start, decided at 198 ms
                                           with 198 soft-symbol records on either side of
                                           the settled lock, 6368 symbols, 0 errors
uc5        PASS    352 ms 19.4    25.7     all four channels locked 142 ms after the start
========== ======= ====== ======= ======== ====================================================

The set took 48.5 minutes of wall-clock time on two jobs, which misses the 30
minutes of the budget on eight cores. It was not run with more jobs. Its runs
hold 73.4 CPU minutes at 18.2 to 21.8 ms of signal per CPU minute, and the
longest is uc5 at 19.4. On five jobs the set would take about as long as uc5
alone, about 20 to 26 minutes at this load, an estimate that was not measured.
The early end of uc4 saved 51 ms of its former 250 ms.

4.9 Stale Work After Commits
----------------------------

top_stale (``make run-test T=top_stale``, seed 61) runs channel 0 alone on a
spacecraft at 55 dB-Hz and +37 kHz with tones of 1.0 rad at 100 kHz and
0.4 rad at 20 kHz, and a loop configured for 300 Hz. It starts under setting
D, whose nominal of 70.0 MHz places the carrier at +37 kHz. The bench reads
LOOKS every 2000 cycles. Once the third look has ended it writes setting B
(carrier at +87 kHz, tone 0) to the shadow set and commits it without a
disable 548,288 cycles after it saw the count change. The fourth look has
then captured its frame and is being transformed, and its result would be the
detection of the carrier under setting D. The run ends 1 ms after a look of
setting B can have ended. A disable then gives the stream the second record
that the sequence check needs, because an abandoned look raises no event.

The check (``tgmodel.stale top``) takes the rule of section 5.1 of the
interface document. From the commit until 4096 samples of 128 cycles after it
was applied, the channel must give no detection, false-lock event or entry to
PULL_IN, TRACK or COAST. The commit must be applied more than one look's
capture after the third look ended, and the bench checks that LOOKS still
reads 3 once it is applied. The run ends before the first epoch after reset,
which the reset step places at 100 ms, so the bench counts no measurement
record in it and says so in its log.

top_stale_long (``make run-test T=top_stale_long``, seed 61) is the earlier
form. It commits through APB on channel 0 a disable, a new nominal and tone
set and an enable, about 11 us apart, at three points: while the channel's
first request waits behind the looks of channels 1 to 3, which search empty
bands at 64, 67 and 76 MHz, 3 ms into the first look of the channel alone,
and 3 ms after its lock was forced onto the upper sideband of its 100 kHz
tone, while the sideband test of that lock runs. The settings place the
carrier at -150 kHz (setting A, tone 0 only), +87 kHz (setting B, both tones)
and +137 kHz (setting C, tone 0 only) from the nominal. The queued commit goes
from A to B, the running one from A to C and the sideband one from C, forced,
to B. From the apply of each disable until one look of the new setting can
have ended, the channel must give no detection, false-lock event or lock
state. It must give no false-lock event after the disable, and it must lock
under the new setting within 250 ms, with the loop frequency of every record
in TRACK with phase lock from five loop time constants after the lock within
0.3 B_L + 2 Hz of the plant's carrier. The queued and running points are
placed by time alone. Because each commit clears ENABLE, the look or test it
meets is also dropped by the disable, so these points do not depend on the
generation.

``make run-test T=top_stale`` passed twice on this release's RTL (commit
f226cd4), 32.0 ms of signal in 195 and 198 s of CPU time (9.7 to 9.9 ms per
CPU minute at a load average near 17), with all 13 checks met. The commit was applied 549,024 cycles after the
third look was seen to end, LOOKS still read 3, and no event followed before
the end. A first form that waited for PULL_IN under setting B also passed,
51.9 ms in 306 s of CPU time, with the detection 25.7 ms after the commit.
On the deliberate-bug copy of 5.8.1 the same test failed its check, because
the detection of the old look was taken (EvDetect and the entry to PULL_IN
42,141 cycles after the commit was applied).

``make run-test T=top_stale_long`` ran once on the release RTL before the
generation checks above existed, 327 ms of signal in 1,199 s of CPU time
(16.4 ms per CPU minute). The bench passed, and after a correction of its
own post check all 28 checks passed on the files of that run. The channel
locked 66 ms after each of the queued, running and sideband commits, with
the loop frequency within 0.9, 3.0 and 1.6 Hz of the carrier. The long form
has not been run since.

4.10 Epoch Schedule Restart
---------------------------

The restart case checks the restart rule of the epoch schedule and the
records of the epochs around each restart. The bench drives every write of
EPOCH_STEP itself, so the reset step and the step of the global setup are
replaced at 2^16 cycles by a schedule of the least step (2^15 cycles). Every
transfer of the APB slave has one wait state, so the bench places each write
from the time its transfer returns and the sample count read at the start.
The second write of each group of four stops the schedule in the cycle in
which its PREADY is high, and the fourth starts it again, so the stop falls at
E + d - 6 and the start T0 at E + d + 2. The bench logs both cycles, and the
check computes the issued epochs from them by the rule, with an epoch issued
only when it falls at or before the next stop. The delays up to 1,000 cycles
place the first epoch after the restart at E + S_min. The last four put T0 four
cycles before and six after E + S_min - 32, where the start term takes over,
and the stop one cycle before and exactly on the old schedule's epoch
E + S_min, which is dropped in the first case and issued as E_last in the
second.

The carrier sits on the IF reference with nominal word 0, so the NCO holds
phase 0 and the PM quadrature output carries the tones as under phase lock.
The check requires every record in SEARCH with an integrated carrier phase
of 0, which shows that no look ended and that the NCO never moved. Tone
phases are compared with the plant's tone phase at E + offset - 52 within
6 sigma + 0.01 cycles, amplitudes with 2 A_c J_1(0.3) J_0(0.3)^4 within
10 %, with A_c twice the ADC amplitude, and the range and the ambiguity flag
with the chain model on the record's own phases exactly. The record of the
first epoch after the channels start is left out of the tone checks, since
its sum starts with the channel.

``make run-test T=top_restart`` passed with all 90 checks on the repaired RTL,
13.6 ms of signal in 74 s of CPU time (10.9 ms per CPU minute at a load
average near 15). The largest tone phase error of a record after a restart
was 0.0034 cycles against a bound of 0.0206, and the largest amplitude error
2.6 %. On the RTL of commit eab7b8c the run stops at d = 20, where the epoch
placed about 40 cycles after the restart (E + 64) fires the tg_meas_rec assertion
a_epoch_after_records while the records of E are still being sent.

5 Back-end bench
================

The back-end bench ``dv/backend/tb_backend.sv`` instantiates tg_chan_branch
and tg_core and stands in for tg_front and the wideband section of tg_chan.
Each of the four channels has its own plant, so the channels run independent
trials at once. Their nominal carriers lie at -2.25, -0.75, 0.75 and 2.25 MHz
at baseband, far enough apart that no search window, claimed window or
partner spacing of one channel reaches another.

5.1 Wideband Section Model
--------------------------

The bench presents channel c's sample of ADC index n in cycle n + 40 + 4c, the
timing of the channel section with its default latencies, and counts cycles
against time_o. The sample carries the plant's signal at index n - 52 (the
channel filter's group delay), rotated by the exact NCO phase at that index.
A word on nco_o in cycle t enters the NCO model at the first even index at or
after t - 12 - s_c. An epoch strobe in cycle E sets the epoch flag on every
channel's sample of index E and presents the integrated carrier phase
{N, P[39:24]} at index E in cycle E + 15, which is also written to
``epochs.txt``. Soft reset clears the NCO model while a channel is disabled.

5.2 Run Files
-------------

The following table lists the files of a back-end run.

================ ==========================================================================
File             Contents
================ ==========================================================================
chC_track.bin    every 64th sample of channel C, eight doubles: signal index, phase error
                 (true carrier phase minus NCO phase, cycles), true and loop frequency
                 (Hz), supervisor state, loop mode, applied bandwidth, lock bits
chC_truth.bin    plant truth at every 16th logged sample (3.4)
records.txt      every meas_rec_o word: cycle, channel, last, data
events.txt       every event_o entry: cycle, source, channel, code, argument
epochs.txt       epoch index and the four integrated carrier phases
bench.txt        case, seed, run length and per-channel settings
================ ==========================================================================

5.3 Figures
-----------

Phase lock is measured from the truth. The phase error is averaged as a phasor
over blocks of 10 ms, so that the noise of a 100 Hz loop at 38 dB-Hz moves the
block angle by well under 0.5 rad. A block is locked when the mean phasor has an angle within
0.5 rad and a magnitude of at least 0.5. The lock time is the start of the first
block from which every block to the end of the run is locked, and the run must
extend at least 40 ms past it. The loop model in ``tgmodel.loops`` is the
discrete third-order loop with the gains and loop delay of the tg_cloop
section. It gives the stated noise bandwidths of all six codes to within
0.01 %, and is used for the loop-gain fit. The following table lists the cases.

=========== ================================================================================
Case        Conditions and criterion
=========== ================================================================================
quick       50 dB-Hz, 1.0 rad tone, Doppler offset uniform in +-200 kHz at 10 kHz/s
            moving inwards, 100 Hz loop, 200 ms. Lock time at most 160 ms, which the run
            length needs for a 40 ms hold and which is not a figure of the requirements
uc1         38 dB-Hz total, 1.0 rad tone at 100 kHz, Doppler offset uniform in
            +-250 kHz, 10 kHz/s with the sign that keeps the carrier within +-250 kHz for
            the run, 100 Hz loop, 450 ms. Lock time at most 400 ms. The trials enable one
            channel, so that the shared FFT serves a single search as in operation
rms         one bandwidth on all four channels, 1.0 rad tone, Doppler offset uniform in
            +-100 kHz and no rate, C/N0 of 38 dB-Hz for 10, 30 and 100 Hz and 43, 48 and
            51 dB-Hz for 300, 1000 and 2000 Hz (loop SNR about 15 dB or more). The phase
            error over the second half of the run, pooled over the channels, has an rms
            within 15 % of sqrt(B_L / (C/N0)) with C the residual carrier power
hold35      10 Hz loop, acquired at 41 dB-Hz, a 6 dB fade from 1.0 s to the end
            (35 dB-Hz), 2.5 s. From 1.05 s the unwrapped phase error stays within half a
            cycle, the supervisor stays in TRACK and no slip event is raised
gain        100 Hz loop at 35, 38, 60 and 60 dB-Hz, a 0.25 rad phase sinusoid at 14 Hz,
            4.5 s. The error response at 14 Hz, from 20 % of the run or 50 ms after phase
            lock where that is later, gives a gain factor through the loop model, which
            must be within 10 % of 1. The noise of the estimate, taken from the same
            projection at nearby frequencies, is printed as a 1-sigma range
=========== ================================================================================

Every case uses the register reset values of the channel set, except the loop
bandwidth of the case and four frames per look (K = 4) in the acquisition. The
quick case uses one frame per look. ``+chans=N`` enables only the first N
channels, ``+k_log2``, ``+cn0_db``, ``+offset_hz``, ``+rate_hz``, ``+bw`` and
``+run_ms`` override the case, and ``TRIALS_ARGS`` passes them to a trials
target. ``+stop_ms=T`` ends a run early once every enabled channel has held
TRACK with phase lock for T ms, counted from the end of its forced lock, slip
or fade where the case has one. A run that never gets there ends at its
length, so the figures are taken from the same files either way.

The measurement records of every case are also checked against the bench's
NCO model and the truth: header and length, one record per channel and epoch,
the carrier phase equal to the NCO model's, and the fields of 4.2 in TRACK.

5.4 Targets
-----------

The following table lists the make targets. N is the number of trials (channel
runs), run four at a time.

==================== ===========================================================================
Target               Runs
==================== ===========================================================================
backend_quick        make test: channel 0 of the quick case alone (``+chans=1``), seed 1,
                     ended once it has held TRACK with phase lock for 40 ms
                     (``+stop_ms=40``), with the lock and record checks of the long form
                     on that channel
backend_quick_long   make test-long: one quick run of four channels, seed 1, 200 ms
backend-uc1          one uc1 run of four channels, seed 1
trials-uc1 N=100     100 uc1 runs of one channel (``+chans=1``), each ended 100 ms after
                     TRACK with phase lock is held; prints the lock count against 95 of 100
                     and every miss
trials-rms           one rms run per bandwidth code, 6 s, 3 s, 1.5 s, 1 s, 0.8 s and 0.8 s,
                     with the case's bandwidth applied throughout the window;
                     RMS_CODES selects the codes and RMS_RUN_MS the run lengths
trials-hold35        one hold35 run of four channels, the 10 Hz loop applied throughout
trials-gain          one gain run of four channels
backend-dds          DDS word at 60 dB-Hz in the 10 Hz loop and without noise in the 2 kHz
                     loop, each word within one LSB of the plant's true carrier from the
                     settling time of the tg_cloop specification
backend-tonedev      tone-phase deviation at 45, 55 and 65 dB-Hz with 1.25 ms epochs, at
                     least 200 epochs each, within 1 dB of theory
backend-ambig        an absent and an inconsistent minor tone, ambiguity flag and no range;
                     with both tones the range within 6 sigma + 0.01 major cycles
backend-edge         carriers in the guard band and at +-250 kHz with 100 and 200 kHz tones,
                     recentre and lock on the carrier
backend-sweep        an uplink sweep that reverses during acquisition
backend-index14      modulation index raised to 1.4 rad while locked, no state change
trials-narrow N=40   narrowing commits from 300 Hz and 100 Hz to 10 Hz at 38 dB-Hz and
                     10 kHz/s, each made from the configured bandwidth, TRACK throughout,
                     no slip, phase excursion under 0.5 cycle
trace-compare        one case (``+seed=1 +case=meas_tones +run_ms=60`` by default) on the
                     trial bench built from the present tree and on the same bench built
                     with the RTL of ``TRACE_REF`` (HEAD by default), the bench, stimulus
                     and seed unchanged. Both runs must exit cleanly and write the same
                     files, and every file must be identical, cycle stamps included
==================== ===========================================================================

The targets of use case 2, fades and slips are listed in 5.7. ``make
trace-compare`` has not been run.

The four channels of the quick case share the FFT of tg_acq, so the last of
them detects after about 100 ms and the run needs its 200 ms. backend_quick
enables channel 0 alone, which the FFT serves without a queue, and ends once
the decision is reached. It keeps the lock time against 160 ms with the 40 ms
hold, and the record checks of 4.2 on channel 0, and drops the shared look
queue of four searching channels and the records of channels 1 to 3, which
backend_quick_long keeps. The back-end record check needs two settled
records on every enabled channel, so the Doppler count of 4.2 is always
taken. Channel 0 detects at 25 ms and enters TRACK at 75 ms, and its second
settled record comes at 110 ms, so the run still needs about 115 ms. It runs on ``backend_long``, the
bench without coverage, and ``make coverage`` leaves it out. ``make run-test
T=backend_quick`` passed twice with 115 ms of signal, in 4.7 CPU minutes at a
load average of about 15 on 8 cores and in 4.4 at about 9. The same run on the
coverage bench took 8.9 CPU minutes.
``make run-test T=backend_quick_long`` passed with 200 ms in 15.5 CPU minutes.

``make trials-uc1 N=8`` was run with the strongest-maximum candidate rule of
tg_acq. Seven of its eight trials finished, and each of them locked within
400 ms (120 to 220 ms). The eighth was stopped before it finished. The set of
100 trials has not been run.

5.5 Suppressed-Carrier Cases
----------------------------

The suppressed-carrier cases run on the same bench with the symbol clock
coherent with a 2.2 GHz carrier and, in UQPSK, the Q boundaries on I
boundaries. Their checks (``tgmodel.sc``) take TRACK in COSTAS held to the end
of the run, the NCO phase on the 1/P grid within 0.1 rad (the rotation is held
at zero), the loop frequency within 0.3 B_L + 2 Hz, the residual frequency of
the search after the load within Rs/4, and the soft symbols aligned to the
plant's I and Q data with an error rate no worse than theory at 1 dB less
Es/N0 plus four standard deviations.

The line and template runs end early. The bench ends a run once every
enabled channel has held TRACK in COSTAS for the hold time, or once the lock
limit has passed with a channel outside TRACK, and writes the end to
``sc_stop.txt``. The line cases poll for the end every 5 ms and the other
cases at the 25 ms reports. The hold is 70 ms in the line cases (20 ms of
settling and 40 ms of symbols), 40 ms in their make test forms (20 ms of each)
and 2 s in the template cases. The line cases must also enter TRACK within
400 ms, so their longest run is 470 ms. The template cases must enter TRACK
within 1.5 s, which allows 0.5 s for the search of four channels, 512 symbols
for timing lock, the minimum times of both FLL stages and the 256 symbols of
COSTAS before phase lock, and their longest run is 3.5 s. A disabled channel (``+chans``) is
not checked, and the record check then covers the enabled channels only.

The make test forms of the line cases run channel 0 alone. Its looks are then
not shared with three other searching channels, so its search ends after the
four looks of sub-band 0 (about 25 ms) instead of about 100 ms, and the runs
end near 100 ms instead of 300 to 470 ms. Each sets a Doppler offset inside
sub-band 0 of its power law and a rate of 10 kHz/s towards the nominal. The
long forms keep four channels drawn across +-250 kHz, which also step through
the other sub-bands, and run with ``make test-long`` or ``make run-test
T=<name>_long``.

Every back-end run also checks the soft-symbol sources on ``soft_o``. PM
without a subcarrier and a disabled channel give no value, BPSK and the
subcarrier give no Q value, and no Q value comes before the channel's first I
value. A mode change is allowed 256 cycles for the values in flight. The
following table lists the tests and targets.

======================= =====================================================================
Name                    Stimulus and checks
======================= =====================================================================
backend_bpsk_line       make test: BPSK at 256 ksym/s, 60 dB-Hz, line search, channel 0 alone
                        from -60 kHz at +10 kHz/s, TRACK within 400 ms and held 40 ms
backend_qpsk_line       make test: as backend_bpsk_line in QPSK at 70 dB-Hz, from +40 kHz
                        at -10 kHz/s
backend_uqpsk_line      make test: as backend_bpsk_line in UQPSK, Q 10 dB below I, Q rate
                        ratio 2, from +100 kHz at -10 kHz/s
backend_bpsk_line_long  long form of backend_bpsk_line: four channels from +-250 kHz at
                        10 kHz/s, TRACK within 400 ms and held 70 ms
backend_qpsk_line_long  as backend_bpsk_line_long in QPSK at 70 dB-Hz
backend_uqpsk_line_long as backend_bpsk_line_long in UQPSK, Q 10 dB below I, Q rate ratio 2
backend_uqpsk_arm       make test: UQPSK, Q 10 dB below I at Q rate ratios 1, 2, 4 and 8,
                        256 ksym/s, 60 dB-Hz, 20 ms, so no channel leaves SEARCH and the Q
                        offset stays 0. From 2 ms on, the Q count is the I count over 2^n
                        within 2, every Q value comes 1 to 16 cycles after an I value of its
                        channel, and 2^n I values lie between consecutive Q values
trials-sc-line45        the line cases at 45 dB-Hz, 1 s
trials-sc-template      BPSK, QPSK and UQPSK at 1 ksym/s and 35 dB-Hz, template search, TRACK
                        within 1.5 s and held 2 s, up to 3.5 s
trials-sc-ratio         UQPSK at Q rate ratios 1, 2 and 4 with Q offsets 0 to 3
trials-sc-ber           BPSK at 256 ksym/s for 0.8 s, channel 0 at 6.29 dB Eb/N0, channel 1
                        at 6.79 dB and channels 2 and 3 at 7.29 dB, two seeds, as described
                        below
trials-sc-fll           wide FLL held at 35, 45 and 60 dB-Hz with an 8 Hz phase injection,
                        gain within 15 % of the value at 60 dB-Hz
trials-sc-step          UQPSK at 20 dB Es/N0, phase steps at 16 angles across 0 to 180
                        degrees at 450 ms, none ends at 90 degrees. A run ends once every
                        channel has held TRACK in COSTAS for 125 ms after the later of
                        its step and its last return, at most at 800 ms, and each end
                        phase is judged over the last 100 ms
trials-sc-step90        as trials-sc-step at 85.1 to 94.9 degrees in steps of 1.4 degrees,
                        four angles per seed, two seeds
trials-sc-hold          QPSK at 35 dB-Hz and 1 ksym/s held in TRACK for 13.5 s, lock metric
                        locked and in a 30 dB fade
trials-sc-commit        BPSK to QPSK and back in TRACK, each switch applied in the cycle after
                        the channel's first loop tick after the request, no lock-loss or slip
                        event, one commit event per switch with its old and new modulation
                        within 16 cycles of the switch, and a phase excursion under 1/16 cycle
======================= =====================================================================

The BER case sets the Eb/N0 of each channel through its C/N0 in the plant,
Eb/N0 = C/N0 - 10 log10(Rs), and the theory is Q(sqrt(2 Eb/N0)) at that value,
so 6.29 dB gives 1.9e-3, 6.79 dB gives 1.0e-3 and 7.29 dB gives 5.3e-4. The
highest point has two channels because its rate is lowest. The errors of a channel are
counted from 20 ms after its first TRACK entry in COSTAS to the end of the run,
and that entry must hold to the end. The soft symbols are aligned with the
plant's I data by correlation over the whole window, a zero value counts as an
error, and the symbol count must lie within 1 % of the window length times Rs,
so a lost or doubled symbol cannot hide errors. The counts are pooled per
Eb/N0 over channels and runs. Every point must hold at least 100 errors, and
its loss, the Eb/N0 set less the Eb/N0 at which theory gives the measured
rate, must lie within 0.5 dB either way. The upper 95 % Clopper-Pearson bound
must also reach theory, because a rate clearly below it means the plant's
noise is wrong. The shift of the theory curve that fits every point is
printed and held to the same 0.5 dB. Three points and two seeds are needed.
Seeds run as separate jobs (``SC_BER_RUNS=1`` and one ``SC_FIRST_SEED``
each) are pooled from their run folders by ``make trials-sc-ber-report``.

``make ber-model`` runs the symbol synchronizer of the specification in the
reference model on model streams with the bench's levels, and gives the BER
at 6.3 to 7.8 dB Eb/N0 term by term: the specified window at exact timing,
then the timing loop, then a carrier phase jitter of 0.02 rad rms in 100 Hz,
then the soft symbols with a zero counted as an error.

The plant's noise scaling is checked on the stream the design receives. The
bench writes the last 0.18 s of the channel stream (2^20 samples per channel),
and the check fits a flat noise density plus the spectrum of NRZ data at Rs,
with each sample the mean over its step, to the Welch periodogram by weighted
least squares, after taking out the carrier left in the samples at half the
frequency of the squared line. The fitted Eb/N0 must lie within 0.1 dB of the
value set. On model streams at the same levels the fit has a standard
deviation of 0.016 dB and a bias of -0.008 dB (six streams of 2^20 samples).

5.5.1 Results
~~~~~~~~~~~~~

The make test forms of the line cases were run one at a time with ``make
run-test`` at a load average of 10 to 15 on 8 cores, and all three passed.
The following table gives the results.

================== ====== ======== ======= ============== ==============
Test               Signal CPU time TRACK   I symbols      Q symbols
================== ====== ======== ======= ============== ==============
backend_bpsk_line  95 ms  3.8 min  53.0 ms 5,628, 24 err  none
backend_qpsk_line  95 ms  3.8 min  51.3 ms 6,078, 0 err   6,078, 0 err
backend_uqpsk_line 105 ms 3.7 min  63.2 ms 5,582, 41 err  2,791, 391 err
================== ====== ======== ======= ============== ==============

Channel 0 was detected in sub-band 0 at 25.4 ms in each run, with a search
residual of 1.0, 6.7 and 4.7 Hz, and the TRACK column gives its entry in
COSTAS. Every error rate lies below its limit. In BPSK the rate was
4.3e-3 against a theory of 2.6e-3 and a limit of 1.06e-2, and the UQPSK Q
rate was 0.140 against 0.117 and 0.171. The long forms were not run in this
round.

``make trials-sc-ber SC_BER_RUNS=2 SC_JOBS=1`` was run. Its first seed ran to
the end (0.8 s of signal in 68 minutes of wall-clock time and 25 CPU minutes),
and the second was stopped at its start for lack of time, so the simulation
check of seed 2 fails and the figures below come from seed 1 alone. Every
channel entered TRACK in COSTAS between 181 and 267 ms and held it to the end,
and the Eb/N0 fitted to the channel stream was 6.780, 6.794, 7.286 and
7.286 dB against 6.79, 6.79, 7.29 and 7.29 dB set. The following table gives
the pooled points. The loss is measured against theory at the same rate, and
its interval follows from the 95 % Clopper-Pearson interval of the rate.

========= ======== ====== ========= ========= ======= =============== ======
Eb/N0     Symbols  Errors BER       Theory    Loss    Loss, 95 %      Result
========= ======== ====== ========= ========= ======= =============== ======
6.79 dB   274,902  426    1.550e-3  0.999e-3  0.38 dB 0.29 to 0.47 dB pass
7.29 dB   284,759  290    1.018e-3  0.531e-3  0.52 dB 0.42 to 0.61 dB miss
========= ======== ====== ========= ========= ======= =============== ======

The theory curve shifted by 0.44 dB (95 % 0.38 to 0.50 dB) fits both points.
A soft value of 0 counts as an error, and 60 and 44 of the symbols at the two
points were 0. Counted as half an error each, as a random decision would give
on average, they leave losses of 0.32 and 0.45 dB. The check was not changed
after the run, so the 7.29 dB point stands as a miss of the 0.5 dB target.

``make ber-model`` traced that loss to the timing jitter of the symbol
synchronizer. With the earlier gains (a = 7 and b = 14 once the lock
indicator is set) the model gives 0.033 symbols rms of timing error and a loss
of 0.32 dB at 6.8 dB Eb/N0 with the loop closed, of which the specified window
at exact timing accounts for 0.05 dB. The zero soft values add about 0.07 dB. No term of the model grows with Eb/N0 from 6.3 to 7.8 dB, and the
rise from 0.38 to 0.52 dB between the two measured points lies within their
statistical spread. The timing loop now narrows in a third step (demod
specification, symbol synchronizer), which gives 0.016 symbols rms in the
model. With it the model (64 channels of 4,000 symbols per point) gives
losses of 0.15, 0.17, 0.07 and 0.06 dB at 6.3, 6.8, 7.3 and 7.8 dB with the
loop closed, and 0.12, 0.16, 0.26 and 0.08 dB with the phase jitter and the
soft symbols added, each within about 0.1 dB of statistical spread. In ``make test`` (demod_snr) the rms symbol-end error fell from 0.055,
0.023 and 0.010 symbols to 0.025, 0.012 and 0.005 symbols at 3, 10 and 17 dB
Es/N0.

The BER case was then run at three points with two seeds, each seed as a job
of its own with ``make trials-sc-ber SC_BER_RUNS=1 SC_FIRST_SEED=<seed>
SC_ARGS=+run_ms=500``, 0.5 s of signal in about 18.5 CPU minutes and 53
minutes of wall-clock time each, and pooled by ``make trials-sc-ber-report``.
The run length was cut from 0.8 s for lack of time. Every channel entered
TRACK in COSTAS between 104 and 221 ms and held it to the end, and the Eb/N0
fitted to the channel stream lay within 0.04 dB of the value set. Seed 2
passed every check. Seed 1 alone holds 78 errors at 6.79 dB and fails the
count on its own, and the pooled points pass, as the following table shows.

========= ======== ====== ========= ========= ======= =============== ======
Eb/N0     Symbols  Errors BER       Theory    Loss    Loss, 95 %      Result
========= ======== ====== ========= ========= ======= =============== ======
6.29 dB   171,354  411    2.399e-3  1.764e-3  0.29 dB 0.20 to 0.39 dB pass
6.79 dB   163,704  201    1.228e-3  0.999e-3  0.18 dB 0.05 to 0.30 dB pass
7.29 dB   323,807  232    0.717e-3  0.531e-3  0.23 dB 0.13 to 0.33 dB pass
========= ======== ====== ========= ========= ======= =============== ======

The theory curve shifted by 0.24 dB (95 % 0.18 to 0.30 dB) fits the three
points, against 0.44 dB before.

The commit case applies each modulation switch as the commit path does. The
bench requests it at 450 + 10c ms and 150 ms later on channel c, and changes
the channel's set, with its generation advanced, in the cycle after the
channel's first loop tick from the cycle after the request. Earlier runs
changed the set in the request cycle itself, which the interface does not
allow, and channel 0 then raised no commit event at either switch (cycles
42,000,000 and 56,000,000, both on an epoch), while channels 1 to 3 raised
theirs.

``make trials-sc-commit`` (seed 1, 750 ms of signal in 29.0 CPU minutes and
31.7 minutes of wall-clock time) passed all 66 checks with the bench and model
of this round. Every switch was applied 25 to 964 cycles after its request,
one cycle after a tick of its channel, and every channel raised exactly one
commit event per switch, 2 cycles after the switch, with argument 0x6 (BPSK
to QPSK) and 0x9 (QPSK to BPSK). The channels entered TRACK in COSTAS at 184,
209, 178 and 221 ms and held it to the end with no lock-loss or slip event,
and the largest 1 ms phase excursions after the first switch were 0.0060,
0.0094, 0.0067 and 0.0053 cycles on channels 0 to 3.

``make trials-sc-step90 SC_STEP90_RUNS=1`` (seed 1, steps of 85.1, 86.5, 87.9
and 89.3 degrees, 45 minutes of wall-clock time) passed all 29 checks. Every
channel left TRACK for COAST 6.1 ms after the step, was back in TRACK in
COSTAS at 562.1, 561.7, 565.6 and 568.4 ms, and ended within 0.14 degrees of
the 0/180 degree grid with a coherence of at least 0.999. The second seed
(90.7 to 94.9 degrees) was stopped at 106 ms of signal for lack of time.

Not run: the second BER seed, the second step90 seed, ``trials-sc-step`` at
its 16 default angles and the long form of the PM to BPSK commit.

5.6 Measurement-Record Cases
----------------------------

Two cases in ``dv/backend/tests_meas.mk`` check the measurement records of
every channel against the plant and the bench's NCO model. Their checks are
``tgmodel.sc check`` with the case name.

The tone case places five PM tones on every channel (100 kHz at 0.5 rad, and
20, 4, 44 and 280 kHz at 0.3 rad) at 70 dB-Hz, 5 to 20 kHz from the nominal
carrier, with the 300 Hz loop and 200 epochs per second. Each tone threshold
is half the tone's expected amplitude. Channels 0 to 2 resolve the chain 4, 20
and 100 kHz (ratios 5 and 5). Channel 3 resolves 4 kHz, the 44 kHz less 4 kHz
difference and 280 kHz (ratios 10 and 7) from step 1, with a ratio of 0 on its
first active step. Every channel also has steps that are inactive because one
of their two enables is clear, one of them naming tone 6 or 7. The initial
tone phases keep every step consistent and the range phases away from their
wrap. Channel 1 lacks its 20 kHz tone. Channel 2 has its 4 kHz tone 0.03
cycles off, so the second step is 0.15 cycles out, and tone 4 disabled. In
backend_meas_tones_long (make test-long) the run ends once all channels have
held TRACK with phase lock for 40 ms, and at 220 ms at the latest.

The four channels need about 150 ms to reach TRACK through the shared FFT,
so backend_meas_tones in make test uses the ``meas_tones_nominal`` case
instead. It places every carrier on its nominal frequency, and at cycle
50,000, once every searching channel holds its nominal NCO word, the bench
moves each carrier's phase once onto the NCO phase. The quadrature output
then carries the tones as it would under phase lock, and the run lasts 31 ms
(seven epochs). The check takes the records whose whole epoch sum lies where
the bench's carrier phase error is below 0.001 cycles, at least three per
channel, whatever the supervisor state, and applies to them the tone,
presence and chain checks of the long form. The short form drops the
acquisition and pull-in, the tone NCO aiding at a carrier offset, the
residual-phase loop of TRACK and the loop frequency and Doppler count of 4.2,
which the long form keeps. At a load average of 14 to 21 on 8 cores, ``make
run-test T=backend_meas_tones`` passed twice with 31 ms of signal in 2.4 and
2.8 CPU minutes on the coverage bench, with five held records on every channel.
``make run-test T=backend_meas_tones_long`` passed with 200 ms in 15.2 CPU
minutes at a load average of about 8, and the same case had taken 17.2 at
about 20. The six planted faults of tg_rng (M34 to M36 and M43 to M45) are
each killed by the short form in ``make mutants``, M35 and M36 by assertions
of the design and the other four by the tone and chain checks.

The events case runs four PM channels with the PPS enabled but never valid,
200 epochs per second and 27 ms. The PPS rises at cycles 100,000, 300,000 and
about 1,500,000, so the first edge is the reference and the next two are
early. The phase snapshot of the third epoch is withheld from the core, so
every channel's record of that epoch waits for the time-out. The following
table lists the checks.

======================= ============================================================================
Test                    Checks
======================= ============================================================================
backend_meas_tones      as backend_meas_tones_long without the loop frequency and Doppler count,
                        on the records whose epoch sum was taken with the carrier held on the NCO
                        phase
backend_meas_tones_long record format, one record per channel and epoch, loop frequency and Doppler
                        count in TRACK (4.2), and in the records settled 5 / B_L after phase lock
                        the phase of every tone in the plant within 6 sigma + 0.01 cycles of the
                        truth at E - 52, its amplitude within 10 % of 2 A J1(m) times the J0 of
                        the other tones, the amplitude of an absent tone below its threshold and
                        the present bits. The chain of the specification, run in integers on the
                        tone phases and present bits of each record, must give exactly its
                        ambiguity flag and range. Run on the truth phases it must be ambiguous on
                        channels 1 and 2 only, and each resolved range must lie within
                        6 sigma + 0.01 cycles of the last step of the truth, modulo the product
                        of the ratios
backend_meas_events     epoch times exactly on the free-running schedule from T0 = 0, FREE_RUN on
                        every record, PPS offset 2^32 - 1 before the first edge, NO_PHASE and
                        phase 0 on the withheld epoch with every record started 16,384 cycles or
                        more after it, records of each epoch in ascending channel order, the
                        other phases equal to the NCO model, two EvPpsEarly events of channel 0
                        with arguments 1 and 2 within 19 cycles of their rises, and at the end
                        pps_early 2, pps_missing 0, pps_valid 0 and the sample count
======================= ============================================================================

A restart of the schedule by a valid edge, the missing decision and the
restored event need two edges a PPS period apart, which is 1 s of simulation
(about an hour of run time on this bench), and are not run.
5.7 Bad Lock, Fades and Slips
-----------------------------

These cases run on the same bench and are evaluated by ``tgmodel.usecases``.
Their trials targets run through ``tgmodel.badlock``, which prints one line per
trial, the totals against the acceptance figures and every miss with its seed
and channel. Tone A is at 100 kHz and tone B at 30 kHz. Channels with one tone
run at 45 dB-Hz of total C/N0. Channels with both tones at 1.8 rad peak
(1.8 rad rms) run at 55 dB-Hz, which leaves 36.3 dB-Hz in the carrier and
45.6 dB-Hz in each cross-product.

The position of the NCO is read from the track log. The loop frequency less the
true carrier frequency is compared with the offsets of the carrier and of every
hypothesis of the sideband test (3.5.6 of the specification), and the nearest
one within 1.5 kHz names the line. Offsets are taken in the NCO's frequency
sense, so a lock on the line at o_h = sum n_k f_k has the NCO o_h above the
carrier.

5.7.1 Forcing a False Lock
~~~~~~~~~~~~~~~~~~~~~~~~~~

The bench cannot load the loop's integrators, because tg_sup alone commands
tg_cloop. A false lock is therefore forced from the plant. Within one plant
step of 16 ADC samples the carrier jumps by the offset that places the chosen
line on the NCO's frequency, including the tone-aiding term, and a phase step
at the end of that step gives the line the phase of the carrier that the NCO
held. The loop then holds the line as if it had pulled in on it, without a
phase transient, and the Doppler rate continues through the jump. The force is
made a set time after the channel first enters TRACK or PULL_IN, and the bench
writes its time, state, offset and expected hypothesis code to
``pm_case.txt``. The evaluation first checks that the NCO sat on the forced line
2 to 10 ms after the force.

5.7.2 Cases
~~~~~~~~~~~

The following table lists the cases.

=============== ===========================================================================
Case            Conditions and criterion
=============== ===========================================================================
uc2             Use case 2 acquisition. Channels 0 and 1 carry one tone of 0.8 to 1.4 rad
                (0.8 + 0.1 ((4 s + c) mod 7) rad for seed s and channel c), channels 2 and
                3 both tones. The carrier lies k + j/8 bins (178.0 Hz) from the nominal,
                k uniform in -500 to 499 and j = (4 s + c) mod 8, with no rate. 100 Hz
                loop, K = 2, up to 600 ms, ended 60 ms after every channel holds TRACK.
                A trial is a sideband false lock when a TRACK period of 2 ms or more sits
                on a line other than the carrier, and it also fails when no carrier lock
                is held at the end
falselock       Channels 0 and 2 carry one tone of 0.8, 1.0 or 1.4 rad in turn by trial
                and are forced onto a random first sideband or 2f line, channels 1 and 3
                carry both tones and are forced onto a random first sideband, 2f line or
                cross-product +-f_A +-f_B. A 2f line below 30 dB-Hz is replaced by the
                first sideband. Even seeds run at the C/N0 of the tone set and odd seeds
                at 60 dB-Hz. Channels 0 and 1 are forced 30 ms after their first TRACK
                entry, 2 and 3 4 ms after their first PULL_IN entry. Doppler offset
                uniform in +-60 kHz at 10 kHz/s moving inwards, 100 Hz loop, K = 2,
                register reset values and the fixed sideband test of 25 ms, up to 1.5 s,
                ended 60 ms after every channel holds TRACK after its flag. Each force
                must raise EvFalseLock with a code other than the carrier's and count
                it, no flag may come before the force or while the NCO is on the
                carrier, and a carrier lock must hold from within 1 s of the force to
                the end, with the last TRACK period on the carrier. The code of the
                first flag and the lines the NCO visits are printed, not checked,
                because a mirrored cross-product is a permitted choice (tg_sup
                specification, 3.5.6)
falselock_short As falselock with K = 1, every channel forced in TRACK 10 ms after its
                first TRACK entry. Channel 0 is forced onto -f_A of one tone at 1.4 rad
                at 45 dB-Hz. At 60 dB-Hz channel 1 is forced onto +2f_A of one tone at
                1.4 rad, and channels 2 and 3 onto +f_A +f_B and -2f_B of both tones at
                1.8 rad. No target runs it. The time from each force to its first test
                depends on the order in which the channels enter TRACK, so these forces
                are run one per run by backend_falselock_long (5.7.4)
slip            backend_slip_long: 1 kHz loop at 60 dB-Hz, one 1.0 rad tone, Doppler
                offset uniform in +-60 kHz at 10 kHz/s moving inwards, K = 1. 20 ms
                after the first TRACK entry the baseband phase advances by exactly one
                cycle over a triangular frequency pulse of 2 ms up and 2 ms down (250 Hz
                peak), positive on channels 0 and 2 and negative on 1 and 3. Ended 60 ms
                after the pulse once TRACK holds. Every enabled channel must receive its
                pulse. In make test (backend_slip) channel 0 runs alone, with its pulse
                5 ms after its first TRACK entry. ``+slip_mod`` runs BPSK or QPSK at
                256 ksym/s (60 and 70 dB-Hz) with a jump of 1/P cycle, ``+commit_mod``
                commits a new modulation ``+commit_after_ms`` after the first TRACK
                entry and times the pulse from the commit, ``+slip_sign=-1`` turns the
                directions round, and ``+slip_clean`` keeps the timing and the stop rule
                without applying the pulse
fade            10 Hz, 100 Hz, 300 Hz and 1 kHz loops at 45, 45, 45 and 48 dB-Hz, Doppler
                offset uniform in +-100 kHz at 10 kHz/s moving inwards, K = 2. A 60 dB
                fade of 50 ms starts 60 ms after the channel's configured bandwidth is
                first applied in TRACK, with the rate continuing. The 10 Hz channel has a
                narrowing dwell of zero, so it steps at the least dwells of the tg_cloop
                section and reaches 10 Hz 312 ms after its PLL entry. The channel must be
                locked in TRACK before the fade, must not return to SEARCH or see a
                detection, and must hold phase lock and TRACK from within 100 ms of the
                end of the fade. Up to 1 s, ended 150 ms after the fade once TRACK holds
=============== ===========================================================================

The expected slip count comes from the linear loop of the tg_cloop section
(gains of 3.4.5, smoother and leak of 3.4.6) driven by the plant's phase
pulse, scaled to the jump of the modulation in force, and from the detector
of tg_sup 3.5.7 in ``tgmodel.slip``. A run without a pulse expects none. For
the 1 kHz loop it gives a phase deviation peak of +0.655 cycle, an undershoot
of -0.302 cycle and a peak phase error of 0.91 rad, so the detector
of 3.5.7 counts exactly one slip in the direction of the jump. The evaluation
recomputes the count and requires it in the EvSlip events, their direction
bits and the slip counter, with no slip event in TRACK before the pulse, TRACK
throughout and a carrier lock to the end.

5.7.3 Targets
~~~~~~~~~~~~~

The following table lists the targets. N counts channel trials, four per run,
and ``FIRST_SEED`` sets the first seed (1000 by default).

========================== =====================================================================
Target                     Runs
========================== =====================================================================
backend_slip               make test: one slip run, seed 1, channel 0 alone (``+chans=1``), pulse
                           5 ms after the TRACK entry, on the bench without coverage
backend_slip_long          one slip run, seed 1, four channels, on the bench with coverage
backend_slip_pm_up         make test-long from here to the clean runs, one run each of channel 0
                           alone: a positive slip at +10 kHz/s in PM
backend_slip_pm_down       a negative slip at -10 kHz/s in PM
backend_slip_bpsk_up       as pm_up in BPSK, 20 ms after the TRACK entry
backend_slip_bpsk_down     as pm_down in BPSK, 20 ms after the TRACK entry
backend_slip_qpsk_up       as pm_up in QPSK, 20 ms after the TRACK entry
backend_slip_qpsk_down     as pm_down in QPSK, 20 ms after the TRACK entry
backend_slip_pm_bpsk       a positive slip at +10 kHz/s 100 ms after a PM to BPSK commit made
                           10 ms after the TRACK entry
backend_slip_bpsk_qpsk     a negative slip at -10 kHz/s 100 ms after a BPSK to QPSK commit made
                           10 ms after the TRACK entry
backend_slip_clean_<run>   pm, bpsk, qpsk, pm_bpsk and bpsk_qpsk without the pulse
slip-set                   every run of the slip set, two at a time
slip-handover              the detector's handover against the smoother transient of a load with
                           a 1 kHz/s rate error, model only
trials-uc2 N=200           uc2 runs; prints the false-lock count per tone set against 1 % of 200
trials-falselock           falselock runs (N = 100 by default); prints the share flagged and
                           cleared within 1 s against 98 %
trials-fade N=100          fade runs; prints the count regained from memory against 95 of 100
trials-slip N=8            slip runs
========================== =====================================================================

The forced false locks of make test are run as in 5.7.4, one force per run.

backend_slip passes (``make run-test T=backend_slip``, 135 ms of signal in
5.8 CPU minutes at a load average of about 14 on 8 cores). Channel 0 was
detected at 25.4 ms and entered TRACK at 65.3 ms, and its pulse gave one
positive slip event and a counter increase of one, as the model predicts. The
run stays above the 4 CPU minutes aimed at for a make test run, because the
PM pull-in of the 1 kHz loop takes 40 ms after the detection and the carrier
lock check needs 60 ms after the pulse. ``make mutants MUTANTS="M60 M61"``
killed both rows on backend_slip. M60 gave the slip event with direction bit
0, and M61 gave no slip event and no counter increase. backend_slip_long was
not run in this round.

With the handover rule of the tg_sup specification (3.5.7) backend_slip
passes again, and the slip set of the following table was run one test at a
time (``make run-test T=<name>``, seed 1, ``backend_long`` bench, channel 0
alone, at a load average of 12 to 20 on 8 cores, bench built on the RTL of
commit 40fb17c). Every forced run gave exactly one slip event in the
direction of its jump and a counter increase of one, as the model predicts,
with no slip event before the pulse, TRACK throughout and the carrier lock
held to the end. Every clean run, timed and ended as its forced run, gave
none.

============================ ======== ======== =======================================================
Test                         Signal   CPU      Outcome
============================ ======== ======== =======================================================
backend_slip                 135 ms   4.7 min  pass, +1 cycle at -10 kHz/s, TRACK at 65.3 ms
backend_slip_pm_up           135 ms   5.1 min  pass, +1 cycle at +10 kHz/s
backend_slip_pm_down         135 ms   5.4 min  pass, -1 cycle at -10 kHz/s
backend_slip_bpsk_up         140 ms   5.9 min  pass, +1/2 cycle at +10 kHz/s, TRACK at 55.5 ms
backend_slip_bpsk_down       140 ms   5.0 min  pass, -1/2 cycle at -10 kHz/s
backend_slip_qpsk_up         140 ms   5.3 min  pass, +1/4 cycle at +10 kHz/s
backend_slip_qpsk_down       140 ms   5.2 min  pass, -1/4 cycle at -10 kHz/s
backend_slip_pm_bpsk         240 ms   9.9 min  pass, TRACK at 65.3 ms, commit to BPSK at 75.3 ms, +1/2 cycle
                                               100.0 ms after the commit
backend_slip_bpsk_qpsk       230 ms   8.7 min  pass, TRACK at 53.0 ms, commit to QPSK at 63.0 ms, -1/4 cycle
                                               100.0 ms after the commit
backend_slip_clean_pm        135 ms   4.7 min  pass, no slip event, counter unchanged
backend_slip_clean_bpsk      140 ms   5.1 min  pass, no slip event, counter unchanged
backend_slip_clean_qpsk      140 ms   5.3 min  pass, no slip event, counter unchanged
backend_slip_clean_pm_bpsk   240 ms   9.0 min  pass, commit to BPSK at 75.3 ms, no slip event
backend_slip_clean_bpsk_qpsk 230 ms   8.7 min  pass, commit to QPSK at 63.0 ms, no slip event
============================ ======== ======== =======================================================

The carrier-lock check of the slip runs takes the phase error P-fold, because
a COSTAS loop may hold any of its P lock points. Before that change
backend_slip_qpsk_down failed that check alone, its QPSK loop having locked
half a cycle from the plant's carrier phase, and its post check was run
again on the same run with the P-fold error. In these runs the 1 kHz loop
leaves a smoother transient of under 0.01 cycle, so they show that the
handover arms the detector in time, and not that it keeps a transient from
being counted. That is shown by the model alone (``make slip-handover``).
``make mutants MUTANTS=M60`` and ``MUTANTS=M61``, run on the rows' new lines,
killed both rows on backend_slip again, M60 with the slip event's direction
bit 0 and M61 with no slip event and no counter increase. M62 survives
top_commit (dv/known_failures.txt). backend_slip_long, on the RTL of commit
8553347, passed with one slip in its direction on each of the four channels
(230 ms of signal, 17.7 CPU minutes).

``make trials-falselock N=4`` ran one run (seed 1000), in which all four
forces were flagged and cleared, back on the carrier 48 to 289 ms after the
force. The set of 100 trials has not been run, and its four channels share
the test engine, so its outcomes depend on the order of their TRACK entries.

5.7.4 Forced-Lock and Carrier-Lock Sets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases fl_force and fl_carrier take the tone set, total C/N0, forced line
and force state of each channel from plusargs. The lists, the plusargs and
the expected outcomes come from ``tgmodel.badlock``. Its model of the
sideband test as built keeps the line positions of the tg_sup specification
(3.5.6.1) alone, uses the fixed floor positions and applies the fixed-point
fit of 3.5.6.2 (``tgmodel.sbfit``) to position powers measured as in the
model of 3.5.6.4. It gives for every case the share of tests that flag, the
most frequent code and, for a force, the share on the carrier after the two
tests that fit in 1 s. A landing on a line below 30 dB-Hz counts as not
cleared there.

Every force and every carrier lock runs alone on channel 0 of its own run,
from reset through a fresh acquisition, with the other three channels
disabled. One test engine serves all tracking channels (tg_sup
specification, 3.5.6), so with four forces in one run the time from a force
to the end of the first test that sees its line depended on the order in
which the channels entered TRACK, and a force could pass or fail by that
order alone. A channel alone is tested from its TRACK entry on, one test
after the other, so its tests end at most 26.2 ms apart (one window,
read-out and fit, 3.5.6.3), and the outcome of a force depends on its own
run only. Doppler offset, rate and loop settings follow the falselock case
(5.7.2). In the trials targets a force in TRACK is made 30 ms after the
TRACK entry, 4 ms into the second test, and a force in PULL_IN 4 ms after
the PULL_IN entry.

The force set holds each first sideband of one tone of 0.8, 1.0 and 1.4 rad,
each +-2f_k line of those tones and of tones A and B at 1.8 rad peak (1.8 rad
rms), and each cross-product +-f_A +-f_B, at 45 and 60 dB-Hz of total C/N0,
in TRACK and in PULL_IN. That gives 80 forces. The 16 forces onto 2f lines
below 30 dB-Hz, the weakest line a loop holds in the model of 3.5.6.4, are
left out and printed as not run. They are +-2f_A of 0.8 rad (22.6 dB-Hz) and
of 1.0 rad (26.2 dB-Hz) and the four 2f lines of the two tones (25.3 dB-Hz),
all at 45 dB-Hz. The remaining 64 forces run in 64 runs. Each force is judged
by the criterion of the falselock case, and the force note must also carry
the code of the planned line. The model flags every one of the 64 in its
first test with the forced line's code and puts it on the carrier within two
tests in every trial (``make falselock-model``, 2000 tests per line).

The carrier-lock set holds one tone of 0.8, 1.0, 1.2 and 1.4 rad at 100 kHz,
tones A and B at 1.8 rad peak, tones at 100 and 50 kHz at 1.0 rad and at 1.8
rad peak, and one tone of 200 kHz at 1.0 rad, each at 45 and 60 dB-Hz. No
line is forced, and a case passes when the channel holds TRACK with the NCO
on the carrier for long enough to finish the stated number of sideband tests
and no false-lock event is raised while the NCO is on the carrier. N tests
need a stay of 26.2 N ms after the TRACK entry. A false-lock event with the
NCO on another line, after an acquisition on a sideband, is printed and not
counted.

The number of tests was fixed before the runs from the model. With the
specification's limit of 0.1 % of tests that move a carrier lock, ten tests
keep a lock free of a verdict with a probability of 0.99, and the trials
target therefore runs ten tests per lock, 160 in all. The make test forms
run two. In 2000 model tests per case no carrier lock saw a verdict, except
the tones at 100 and 50 kHz at 1.8 rad, which saw one in 23.3 % of tests at
45 dB-Hz and 24.5 % at 60 dB-Hz, with code 56 or 57 (+-2f of the 100 kHz
tone). The kept positions of that set, at +-150 and +-200 kHz, also carry
lines of third and fourth order of the 50 kHz tone, and the specification's
rule that would drop them (3.5.6.1) is not built. The model therefore
expects that case to fail its target. The carrier of tones A and B at
45 dB-Hz lies at 26.3 dB-Hz, below the 30 dB-Hz a loop holds, so that case
may never reach TRACK on the carrier.

5.7.4.1 Test Forms
^^^^^^^^^^^^^^^^^^

The make test forms run one entry each, and their long forms, run by
``make test-long``, four to six. The test's own run is the first entry, and
its check (``tgmodel.badlock check``) runs every further entry on the same
bench, one after the other, and judges it. Every run uses seed 1, so an
entry gives the same run in each form that holds it. The forms use K = 0. A
force in TRACK is made as the channel enters TRACK, so that the first test,
which starts there, sees the forced line alone, and a force in PULL_IN is
made 4 ms after the PULL_IN entry. A force run ends 10 ms after the channel
is back in TRACK with phase lock on the carrier after its flag, or at
320 ms. The carrier lock is then read from 10 ms blocks of the phase error
that end with the run, of which the last must be locked (5.3), with the
last TRACK period on the carrier. The trials targets keep the 40 ms of the
falselock case. TRACK entries fall 65 to 75 ms after reset, the flag comes
within two tests (52.4 ms) of the force and 150 ms is allowed for the step
and the pull-in (tg_sup specification, 3.5.6.3), so a force still
undecided at 320 ms fails there, before the 1 s of the target. A carrier run
ends once TRACK has held for two tests (54.4 ms), or at 250 ms.

The following table lists the forms and the targets of the sets. RUNS limits
a trials target to its first entries, and TRIALS_JOBS sets the number of
runs in parallel.

========================== ====================================================================
Target                     Runs
========================== ====================================================================
backend_falselock          make test: +2f_A of one tone at 1.4 rad and 60 dB-Hz in TRACK. A
                           force whose first flag names the forced line must raise exactly one
                           flag after the force
backend_falselock_long     make test-long: -f_A at 1.4 rad and 45 dB-Hz, +2f_A at 1.4 rad, and
                           +f_A +f_B and -2f_B of tones A and B at 60 dB-Hz, all in TRACK, four
                           runs, with the rule of backend_falselock
backend_falselock_set      make test: -f_A at 1.0 rad and 60 dB-Hz in PULL_IN
backend_falselock_set_long make test-long: +f_A at 1.4 rad and 45 dB-Hz, -2f_A at 1.4 rad and
                           +f_A -f_B of tones A and B at 60 dB-Hz in TRACK, -f_A at 1.0 rad at
                           45 and at 60 dB-Hz in PULL_IN, and -2f_A at 1.4 rad and 60 dB-Hz in
                           TRACK 10 ms after the TRACK entry, six runs
backend_carrier_lock       make test: tones at 100 and 50 kHz at 1.0 rad and 60 dB-Hz, two tests
backend_carrier_lock_long  make test-long: 1.2 rad and one 200 kHz tone at 45 dB-Hz, tones A
                           and B and tones at 100 and 50 kHz at 1.0 rad at 60 dB-Hz, two tests
                           each, four runs
trials-falselock-set       the 64 forces, one run each; prints one row per force with its kind,
                           line, tone set, C/N0, state, flag, time to clear and verdict, then
                           the count against all 64
trials-carrier-lock        the 16 carrier locks, one run each, ten tests each; prints one row per
                           lock, then the count against all 16
falselock-model            the model's shares of every case of both sets
falselock-coast            the lock metric after a force in TRACK onto every line of the force
                           set (5.7.4.3)
========================== ====================================================================

5.7.4.2 Results
^^^^^^^^^^^^^^^

The following table gives the make test forms as run on the RTL of commit
198f36c (``make run-test T=<name>``, seed 1, ``backend_long`` bench, at a
load average near 8 on 8 cores).

===================== ======== ======== ============================================================
Test                  Signal   CPU      Outcome
===================== ======== ======== ============================================================
backend_falselock     140 ms   5.6 min  pass, forced at the TRACK entry at 75 ms, flagged with code 56
                                        in the first test 25 ms after the force, phase lock on the
                                        carrier from 35 ms and TRACK on it from 53 ms
backend_falselock_set 130 ms   5.2 min  pass, TRACK on the line 36 ms after the force, flagged with
                                        code 2 in the first test 61 ms after the force, phase lock
                                        on the carrier from 71 ms and TRACK on it from 89 ms
backend_carrier_lock  130 ms   5.8 min  pass, TRACK on the carrier from 72 ms, held for 58 ms (two
                                        tests) with no false-lock event
===================== ======== ======== ============================================================

backend_falselock fails when the sideband test gives no verdict. With the
planted fault of row M42 (the issue condition of the fit's shared
multiplier inverted) applied to a copy and backend_falselock named as its
test in a copy of the table, the force was never flagged, the false-lock
counter stayed at zero, and the channel left TRACK for COAST 30 ms after the
force and stayed on the line until the run ended at 320 ms (12.9 CPU
minutes). The design's flag, 25 ms after the force, therefore comes 5 ms
before the lock metric would take the channel out of TRACK (5.7.4.3).

backend_falselock_long passes (``make run-test T=backend_falselock_long``,
1305 s CPU for its four runs of 130 to 150 ms). Each force was flagged by
its first test 25 ms after the force with the forced line's code (2, 56, 16
and 59) and raised no further flag, and phase lock on the carrier held from
41, 35, 25 and 45 ms after the force. backend_falselock_set_long has not
been run as a whole. Its sixth run is described below, and its fifth is the
run of backend_falselock_set. backend_carrier_lock_long was stopped in its
third run. Its first two runs, judged by its check function by hand, held
TRACK on the carrier for 55 ms (two tests) with no false-lock event, 1.2 rad
at 45 dB-Hz and tones A and B at 60 dB-Hz, in 307.6 and 265.9 s CPU. Its
third is the run of backend_carrier_lock, and its fourth, one 200 kHz tone
at 45 dB-Hz, has not been run.

The former forms ran four forces or locks in one run. backend_carrier_lock
then passed (410 ms of signal, 11.6 CPU minutes), every channel holding
TRACK on the carrier for 160 to 233 ms with no false-lock event.
backend_falselock_set failed (750 ms, 20.6 CPU minutes). Its forces onto
+f_A at 1.4 rad, +f_A -f_B and -f_A in PULL_IN were each flagged once,
with the forced line's code, and phase-locked on the carrier 40, 40 and
110 ms after the force. The force onto -2f_A at 1.4 rad and 60 dB-Hz held
TRACK on the line for 41 ms, then lost lock and stayed in COAST on the line
to the end of the run without a flag (5.7.4.3). The sixth run of
backend_falselock_set_long repeats that force alone, 10 ms after the TRACK
entry, where the first test sees the carrier for 10 of its 25 ms. That run,
made by hand with the plusargs of the entry and stopped at 168 ms, entered
TRACK at 74.8 ms, gave no verdict in its first test, and left TRACK for
COAST 39.5 ms after the force, before its second test ended. The NCO stayed
on the line to the end of the record without a flag.

Of the trials targets only the first run of each was started, both with
four channels per run. ``make trials-falselock-set RUNS=1 TRIALS_JOBS=1``
(seed 1000, the four first sidebands of 0.8 and 1.0 rad at 45 dB-Hz in
TRACK) flagged +f_A at 0.8 rad, +f_A at 1.0 rad and -f_A at 1.0 rad 20, 73
and 24 ms after the force and had them phase-locked on the carrier 30, 90
and 30 ms after it. The force onto -f_A at 0.8 rad, a line at 36.3 dB-Hz,
left TRACK for COAST 58 ms after the force without a flag.
``make trials-carrier-lock RUNS=1 TRIALS_JOBS=1`` (seed 1000) showed the
verdict that the model predicts. The channel with tones at 100 and 50 kHz
at 1.8 rad and 60 dB-Hz never held the carrier. Each of its six stays in
TRACK on the carrier up to 1.2 s ended in a step of +200 kHz, at 400 ms and
every 150 ms after, and each lock on the +200 kHz line was flagged back to
the carrier about 37 ms later. Because the tones are harmonically related,
the plant's tone phases fix the relative phase of the lines that share a
position, so a given phase set gives the same verdict at every test. The
model's share of 23 to 25 % is the share over random phases. The two tones
A and B at 45 dB-Hz held TRACK for 12 ms and then went to COAST. The trials
targets have not been run with one force or lock per run.

5.7.4.3 Lock Metric after a Force
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A force onto a line much weaker than the carrier can leave TRACK before a
test has seen the line. ``make falselock-coast`` follows the lock filter lm
(shift 6 in the 100 Hz loop) and the normalizer Pn (shift 8 in PLL) of the
tg_cloop specification (3.4.3, 3.4.8) from the carrier's power to the
line's, with noise left out. lm falls faster than Pn, so lm / Pn dips below
its final value before it settles, and below the release level of 0.375
(3/4 of the reset threshold of 0.5) for lines about 7 dB or more below the
carrier. After 16 lock updates below it (lock_count) the channel enters
COAST, and there the return test of 3.5.5 compares the line's power with a
reference taken while Pn still held most of the carrier's, so the channel
stays in COAST on the line until its time-out.

The following table gives the model's time from the force to the COAST
entry for the lines of the force set that leave TRACK, with a lock metric
of 0.95 and of 0.9 before the force. The lower value allows for the noise of
the metric, which the model leaves out.

=============================== ========== ============== ==============
Line                            From the   COAST, metric  COAST, metric
                                carrier    0.95           0.9
=============================== ========== ============== ==============
+-f_A, one tone at 0.8 rad      -7.2 dB    none           57.6 ms
+-2f_A, one tone at 0.8 rad     -21.0 dB   33.4 ms        31.9 ms
+-2f_A, one tone at 1.0 rad     -16.5 dB   34.4 ms        32.7 ms
+-2f_A, one tone at 1.4 rad     -8.7 dB    47.0 ms        43.2 ms
=============================== ========== ============== ==============

The runs follow the model. -2f_A at 1.4 rad and 60 dB-Hz went to COAST
41 ms after its force among four channels and 39.5 ms after it alone, and
+2f_A 38 ms after it in an earlier four-channel run, up to 5 ms before the
model with a metric of 0.9, whose noise the model leaves out. -f_A at
0.8 rad and 45 dB-Hz went to COAST 58 ms after its force in the first run
of ``make trials-falselock-set`` (5.7.4.2). The first test that sees a
forced line alone ends at most 52.4 ms after the force with the channel
alone, and about 131 ms after it among four tracking channels, so such a
force is flagged only when its test happens to end first.

5.8 Commits over Looks and Sideband Tests
-----------------------------------------

The back-end bench commits on chan_cfg_t directly and advances ``gen`` by one
for every change of enable, nominal or tone fields, as the commit path does.
Each short form runs channel 0 alone and places one commit where a stale look
or verdict would reach the new setting. The following table lists them.

========================= ================ ==== ================================================
Test                      Case             Seed Commit
========================= ================ ==== ================================================
backend_stale_look        stale_look       4    nominal +40 kHz and carrier +120 kHz, no
                                                disable, 548,288 cycles after the third look
                                                ended, while the fourth look is transformed
backend_stale             stale_window     3    disable 12 ms after the TRACK entry, while the
                                                first test integrates, enable with the nominal
                                                +40 kHz 1100 cycles later
backend_stale_nominal     stale_nominal    3    nominal +40 kHz without a disable, 12 ms after
                                                the TRACK entry
backend_stale_fit_retune  stale_fit_retune 5    disable 2,333,452 cycles after the TRACK entry,
                                                inside the fit, enable with the nominal +40 kHz
                                                1100 cycles later
backend_stale_fit_tone    stale_fit_tone   6    tone 0 from 100 to 104 kHz 2,334,552 cycles
                                                after the TRACK entry, inside the fit
========================= ================ ==== ================================================

In the look case the channel carries no tone at 60 dB-Hz. The bench moves the
plant's carrier by 120 kHz with the commit, so the detection of the old look
would steer the channel at least 80 kHz from the new carrier. In the other
cases the channel carries one 100 kHz tone of 1.4 rad at 60 dB-Hz and is
forced onto its upper sideband 4 ms after it enters PULL_IN (5.7.1), so it
enters TRACK on that line. Its first test then starts at once, because no
other channel is tested, and integrates for 25 ms. The lock count is 4, which
shortens the pull-in. In a run with a lock count of 16 the false-lock step of
that test came 2,334,952 cycles after the TRACK entry, so the tone commit
comes 400 cycles before the step and the fit-placed disable 1500 cycles
before it. These placements hold only while the fit takes as long as it did
in that run, and the run without the commit (below) shows where the step
falls.

The check (``tgmodel.stale backend``) applies the rule of section 5.1 of the
interface document. A look of a new setting ends no sooner than 4096 samples
of 128 cycles after its commit. A test running at a commit gives its verdict
no later than 25 ms after its start plus 100,000 cycles of fit, and a test of
the new setting no sooner than 25 ms after the commit. The criteria are:

* look commit: no detection, false-lock event or entry to PULL_IN, TRACK or
  COAST until a look of the new setting can have ended, with the commit more
  than one capture after the third look ended and no look ended since.
* disable and enable: no detection, false-lock event or lock state until a
  look of the new setting can have ended, and no false-lock event after the
  disable.
* nominal or tone commit: no false-lock event, and the NCO within 1.5 kHz of
  the line it held at the commit, until a test of the new setting can end.
  After a tone commit the NCO must stay within 1.5 kHz of the carrier or of
  the forced line, because a step in units of the new tone would leave it
  4 kHz from the carrier.

Every short form ends once its stale look or verdict would have been seen,
and the check requires that the run reached that cycle. The hold on the
carrier under the new setting after a retune is checked only by the long
forms. With ``+stale_commit=0`` the bench leaves the commit out, and the
check then requires the detection or false-lock event that the commit must
suppress, which shows that the placement would give a stale result.

The long forms are run by ``make test-long``. backend_stale_long (case stale,
seed 3) forces each of four channels in TRACK onto a first sideband 10 ms
after it enters TRACK. Channels 0 and 1 are disabled 6 and 14 ms after the
force and enabled 1100 cycles later with the nominal moved by 40 kHz, and
channels 2 and 3 take tone 0 at 104 kHz 8 and 18 ms after the force. It ends
once each retuned channel has held TRACK with phase lock within 1.5 kHz of
the carrier for 30 ms and each tone commit has been watched for 80 ms, or at
400 ms. backend_stale_fit_retune_long and backend_stale_fit_tone_long are the
fit cases with that hold (``+stale_hold_ms=30``) and that watch
(``+stale_watch_ms=80``).

5.8.1 Deliberate-Bug Copies
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case was run on a copy of the RTL, made outside the repository and never
committed, in which the generation compares of tg_acq and tg_sup are removed.
These copies are deliberate test bugs. The following table lists the changes
of the copy, which are applied together.

====================== ==== =============================================================
File                   Line Change
====================== ==== =============================================================
rtl/acq/tg_acq.sv      66   request generation compare removed from the waiting condition
rtl/acq/tg_acq.sv      137  generation compare removed from the abandon condition
rtl/acq/tg_acq.sv      355  new generation removed from the M-window clear
rtl/acq/tg_acq.sv      529  generation compare removed from the result
rtl/acq/tg_acq.sv      575  assertion ResultOfSetting_A removed
rtl/sup/tg_sup.sv      99   generation compare removed from the result valid of a channel
rtl/sup/tg_sup_chan.sv 148  generation compare removed from result_current
rtl/sup/tg_sup_chan.sv 150  generation compare removed from ext_current
rtl/sup/tg_sup_chan.sv 155  ``!renewed`` removed from the verdict
rtl/sup/tg_sup_chan.sv 385  ``!renewed`` removed from the end of an extrapolation
rtl/sup/tg_sup_chan.sv 633  ``renewed`` removed from the request drop
rtl/sup/tg_sup_chan.sv 640  ``renewed`` removed from the request generation update
rtl/sup/tg_sup_chan.sv 673  ``!renewed`` removed from sbt_eligible_o
rtl/sup/tg_sup_chan.sv 710  assertion a_request_gen removed
rtl/sup/tg_sup_sbt.sv  88   gen_moved tied to 0
====================== ==== =============================================================

The renewal itself, which loads the new nominal in SEARCH, is kept, and a
disable still returns the channel to IDLE.

The following table gives the outcome of each case on the copy and on the
RTL of this release.

========================= ===================== ====================================================
Test                      Copy                  RTL
========================= ===================== ====================================================
backend_stale_look        fails, EvDetect and   passes
                          PULL_IN 43,836 cycles
                          after the commit
backend_stale             passes                passes
backend_stale_nominal     fails, EvFalseLock    passes
                          and a 100 kHz step
                          1,214,952 cycles
                          after the commit
backend_stale_fit_retune  passes                passes
backend_stale_fit_tone    fails, EvFalseLock    passes
                          and a 100 kHz step
                          400 cycles after the
                          commit
top_stale                 fails, EvDetect and   passes
                          PULL_IN 42,141 cycles
                          after the commit was
                          applied
========================= ===================== ====================================================

backend_stale and backend_stale_fit_retune pass on the copy because the
disable takes the channel out of TRACK, which discards the test whatever its
generation (Tregaron-TTC Receiver Core Specification, section 3.5.6.2), and
the enable returns it to SEARCH, so no verdict or look of the old setting is
left. A disable and enable while a test integrates or is fitted therefore
cannot show a missing generation. backend_stale_nominal places a commit
without a disable at the point of backend_stale, with the same seed, for that
purpose. In both runs on the copy the channel was back in SEARCH 1,280 and
1,268 cycles after the disable and gave no false-lock event.

5.8.2 Results
~~~~~~~~~~~~~

The following table gives the last run of each short form on this release's
RTL with ``make run-test`` (benches and tests of commit f226cd4), at a load
average of 14 to 19 on 8 cores. The
sideband cases run on the backend_long bench, which is built without
coverage, and the look case on the backend bench. All but
backend_stale_fit_retune were run at least twice with the same outcome, and
the CPU time of a test differed by up to 17 % between its runs.

========================= ======= ======== ======== =============================================
Test                      Signal  CPU      Checks   Observed
========================= ======= ======== ======== =============================================
backend_stale_look        35 ms   151 s    8 of 8   no event before the end, the first look of the
                                                    new setting ended 625,215 cycles after the
                                                    commit
backend_stale             90 ms   220 s    7 of 7   no detection, false-lock event or lock state
                                                    after the disable
backend_stale_nominal     90 ms   202 s    8 of 8   NCO within 8.9 Hz of the forced line for the
                                                    25 ms after the commit
backend_stale_fit_retune  95 ms   239 s    7 of 7   no detection, false-lock event or lock state
                                                    after the disable
backend_stale_fit_tone    100 ms  247 s    10 of 10 NCO within 9.9 Hz of the forced line, no
                                                    false-lock event
top_stale                 32.0 ms 198 s    13 of 13 no event between the commit and the end
========================= ======= ======== ======== =============================================

The following table gives the runs without the commit (``+stale_commit=0``,
same seed), whose check requires the event that the commit must suppress.

========================= ==============================================================
Case                      Event without the commit
========================= ==============================================================
stale_look                EvDetect of the fourth look 43,836 cycles after the cycle of
                          the commit, passed
stale_fit_tone            EvFalseLock 2,334,953 cycles after the TRACK entry, 400 cycles
                          after the cycle of the commit, passed
stale_fit_retune          EvFalseLock 2,334,953 cycles after the TRACK entry, 1500 cycles
                          after the cycle of the disable, passed
========================= ==============================================================

The long forms have not been run in this form. Their earlier runs, with the
commits placed as described above but with a lock count of 16 and without
the quiet-span criteria, passed as follows. backend_stale ran 260 ms of
signal in 740 s of CPU time with all 14 checks met, and the retuned channels
0 and 1 were on the carrier in TRACK 65 and 71 ms after their enables.
backend_stale_fit_tone ran 175 ms in 474 s, and the NCO stayed within 9.9 Hz
of the forced line for the 80 ms watched. backend_stale_fit_retune held the
carrier under the new setting from 84 ms after the enable.

6 Register and Output Tests
===========================

The register bench ``dv/regs/tb_regs.sv`` drives tg_top through its pins
alone. Its APB master places every transfer at a chosen first access cycle, so
that a read can land on a given tick, and its register model
(``tb_regs_pkg``) holds the offset, access type, reset value and defined bits
of every register of the interface document, the commit state of each channel
and the interrupt status. Every transfer is predicted by the model, including
PSLVERR, PRDATA of refused reads and the apply cycle of each commit. A monitor
compares PREADY with a reference of one wait state in every cycle, and checks
that PREADY, PSLVERR, PRDATA, irq_o, TVALID, TLAST and dds_valid_o are low
while rst_ni is low and in the two release cycles. The sink takes TREADY from
a seeded pattern of short stalls and long holds, and checks every record for
framing, type length (23, 12 and 5 words), reserved header bits, event source
and sequence continuity. Measurement records must lie on the frame grid and,
with a fixed epoch step, follow each other by exactly one step per channel
unless a record was dropped between them.

6.1 Tests
---------

The following table lists the tests, all run from a random initial state with
assertions on.

=============== ===========================================================================
Test            Stimulus and checks
=============== ===========================================================================
regs_access     reset value of every register, every named hole, 3000 random reads and
                writes with all-ones, all-zeros, walking and random data and random
                strobes, commits of disabled channels, whole map read back, every word
                address from 0x0000 to 0x3FFC, interrupt bits set by early PPS edges
                and a state change and cleared by W1C, the holding register with
                channel 0 in SEARCH
regs_errors     unmapped and unaligned reads and writes, writes to every read-only
                register, empty strobes, shadow writes and commits while a commit is
                pending, each followed by read-back that shows no change
regs_commit     tick phase of each channel found from the pins, then 60 commits of
                running channels placed near, on and away from a tick, with reads of
                PENDING, STATE and the active set in the apply cycle and after it,
                refused writes and commits, several channels in one write
regs_irq        IRQ_ENABLE, early PPS edges with the check on and off, EVENT_EN clear,
                supervisor state changes and search time-outs of one tick, an output
                overflow with the sink held, irq_o against status and enable
regs_stream     free-running epochs at the smallest step (2^15 cycles) on four channels
                with one-tick search time-outs, short stalls throughout, one stall up to
                the 5 ms content of the FIFO and one past its capacity, then the drain
regs_reset      resets cutting a write in each of its three cycles, an access held
                through reset, an access in the first cycle after reset, a reset pulse
                with no clock edge and resets in the middle of a record
regs_dds        DDS word of a channel that never ran, then four channels in SEARCH at
                nominal words of both signs, each selected twice by DDS_CHAN, and five
                DDS_SCALE values from 0 to 0xFFFFFFFF. The first word must follow a
                DDS_CHAN write within 16 cycles, and every word must equal
                sat32(((3 x 2^39 - NOMINAL) x DDS_SCALE + 2^40) >> 41), because in
                SEARCH the frequency integrator holds the nominal word with no rate.
                dds_word_o must read 0 after reset
regs_epoch      two channels running with EPOCH_STEP at 2^31 - 1 (no measurement record
                in 150,000 cycles), EPOCH_STEP_LO written alone (still none), then the
                high word written to make exactly 2^31 (one epoch per 2^15 cycles), and
                back to 0x7FFF0000 (none after 40,000 cycles)
=============== ===========================================================================

6.2 Stall Length
----------------

A stall of 5 ms is measured by its content rather than its length. At the
largest aggregate rate of the specification (390,400 rows per second) a
5 ms stall leaves 1,952 rows in the FIFO. The stream test produces records
faster than that, because every channel raises a search time-out at each of its
ticks, as the following table shows.

=============================================  ==================
Quantity                                       Value
=============================================  ==================
Event records, 4 channels, one per tick        364,583 /s
Rows for event records (5 words, 3 rows)       1,093,750 /s
Measurement records, 4 per epoch of 2^15       11,393 /s
Rows for measurement records (23 words)        136,719 /s
Total rows                                     1,230,469 /s
Cycles to fill 1,952 rows                      about 148,000
Cycles to fill 2,048 rows                      about 155,300
=============================================  ==================

The sink is therefore held until OUT_FIFO_LEVEL reads at least 1,952 rows,
polled every 256 cycles, and no record may be dropped. A second hold lasts until
OUT_OVERFLOW reads at least 60. After the drain, with OUT_CTRL cleared, the
sequence gaps seen at the output plus the numbers after the last record
received must equal OUT_OVERFLOW, and the records received plus OUT_OVERFLOW
must equal OUT_SEQUENCE.

6.3 Limits
----------

The interrupt sources DETECT, LOCK_LOSS, FALSE_LOCK and SLIP need a carrier and
are left to the use-case runs. A missing or restored PPS needs a full second
(93.3 million cycles) and is not run. The set-wins-clear rule cannot be placed
on a known cycle from the pins and is not tested here. A commit of a disabled
channel is pending only in cycle A + 1, which no APB read can see, so only its
effect from cycle A + 3 is checked.

7 Coverage
==========

Every bench is built by Verilator with line, branch and user coverage, so each
test of ``make test`` leaves ``coverage.dat`` in its folder. ``make coverage``
merges the files of the last ``make test`` with ``verilator_coverage``, keeps
the files under ``rtl/`` with ``lcov``, and prints the line and branch figures
and every cover point (the ``TG_COVER`` properties) that no test reached. The
per-file figures are written to ``build/coverage/report.txt``.

The target is 90 % of lines and 90 % of branches, with every cover point hit.
``make coverage`` fails below either figure, when a cover point is not hit, or
when a registered test left no coverage data, unless ``coverage`` is listed in
``dv/known_failures.txt``. The mutant runs do not add to the figures.

The following table lists the files left out of the figures, with the reason
given in ``dv/coverage_exclude.txt``.

=========================== ==================================================
File                        Reason
=========================== ==================================================
tg_acq_bessel.sv            generated constant table, one case item per entry
tg_acq_twiddle.sv           generated constant table, one case item per entry
tg_chan_coef_pkg.sv         generated coefficient package, no statements
tg_cloop_gain_rom.sv        generated constant table, one case item per entry
tg_cloop_recip_rom.sv       generated constant table, one case item per entry
tg_cloop_shift_rom.sv       generated constant table, one case item per entry
tg_cloop_snr_rom.sv         generated constant table, one case item per entry
tg_sincos_table.sv          generated constant table, one case item per entry
tg_sup_bessel_rom.sv        generated constant table, one case item per entry
=========================== ==================================================

8 Bench Speed
=============

The back-end and top benches spend their run time in the Verilated design and
in Verilator's scheduler, and about 1 % in the bench code. Both were profiled
with ``perf record -F 997`` on builds with the trial flags, ``--prof-cfuncs``
and ``-CFLAGS -g``, over 20 ms of ``+seed=1 +case=quick`` on the back-end bench
(156 s of CPU time) and 10 ms of ``+seed=2 +case=smoke`` on the top bench
(103 s). The virtual machine has no hardware counters
(``perf stat -e instructions`` reports them as not supported), so perf samples
the task clock. ``--prof-cfuncs`` gives every always block and assignment its
own function, named after its module, and makes the model about four times
slower (7.7 against 26 to 34 ms of signal per CPU minute on the back-end
bench), which inflates the share of the run-time assertion control. The
following table lists the share of the samples by kind of code.

============================================ ======== ======
Code                                         Back end Top
============================================ ======== ======
Design logic (always blocks, assignments)    70.8 %   70.8 %
Run-time assertion control                   13.8 %   15.0 %
Scheduler region bodies                      11.8 %   9.8 %
Other Verilator run time, C and C++ library  2.4 %    3.1 %
Bench code                                   1.1 %    1.2 %
============================================ ======== ======

In an ordinary trial build of the back-end bench (the same 20 ms, no
``--prof-cfuncs``) the model functions take 92.9 % of the samples, the
assertion control 1.9 %, the timing scheduler's delay queue with malloc and
free about 1.4 %, the bench classes 1.1 % and the maths library 0.5 %. The
bench's always blocks are inlined into the model functions there, so the
following table of the bench code comes from the profiled builds. Neither bench
uses DPI or ``$urandom``, because every random number comes from
``tb_random``.

=============================================== ======== ======
Bench code                                      Back end Top
=============================================== ======== ======
Bench processes (stream, checks, logs)          0.65 %   0.18 %
Plant (signal, symbols, Gaussian noise)         0.18 %   0.47 %
Maths library (sin, cos, log, pow, round)       0.21 %   0.20 %
Bus models and record parser                    --       0.26 %
NCO model                                       0.02 %   --
File writing and formatting                     0.01 %   0.07 %
Random numbers                                  0.01 %   0.01 %
=============================================== ======== ======

The plant of the back-end bench is already computed at the channel rate (one
call per channel sample, every fourth cycle), the track and truth logs are
written once per 64 and 1,024 channel samples through buffered stdio, and no
per-cycle check formats a string unless it fails. The one check that formatted
its message for every soft symbol (the soft-symbol source check of the
suppressed-carrier cases) now formats it only on a failure. The bench code
cannot give back more than about 1 %, so the plant, its noise generator and its
random sequence are unchanged. backend_uqpsk_arm, run by ``make run-test``
before and after the change, gave byte-identical output files and the same
30,094 checks.

The following table lists the share of the samples of each unit's modules.

====== ======== ======
Unit   Back end Top
====== ======== ======
sup    17.3 %   7.8 %
acq    10.4 %   9.5 %
common 8.9 %    7.3 %
chan   8.5 %    11.8 %
demod  8.1 %    9.3 %
rng    7.5 %    8.5 %
cloop  7.5 %    8.1 %
meas   2.2 %    1.8 %
out    --       3.5 %
csr    --       1.6 %
front  0.2 %    1.2 %
====== ======== ======

The following table lists the ten modules with the largest share in each
bench. A single read multiplexer of tg_acq_fit (an AND-OR of the select
register over every entry and bit, line 176) takes 5.3 % of the back-end
samples by itself.

==================== ======== ==================== ======
Back end             Samples  Top                  Samples
==================== ======== ==================== ======
tg_sup_chan          12.4 %   tg_chan_dec2         7.5 %
tg_mul               7.3 %    tg_sup_chan          5.1 %
tg_acq_fit           6.0 %    tg_mul               5.0 %
tg_chan_dec2         5.8 %    tg_acq_fit           4.8 %
tg_rng               2.8 %    tg_rng               2.9 %
tg_sup_sbt           1.8 %    tg_out_sym           2.2 %
tg_rng_corr          1.8 %    tg_cloop             2.1 %
tg_cloop_sym         1.7 %    tg_cloop_sym         2.0 %
tg_cloop             1.6 %    tg_demod_sync_dump   1.8 %
tg_chan_loop         1.4 %    tg_demod_sync_loop   1.7 %
==================== ======== ==================== ======

8.1 Build Options
-----------------

Verilator's ``verilated.mk`` compiles the model's hot files with ``OPT_FAST``
(default ``-Os``), its constructors and settle code with ``OPT_SLOW`` (default
empty) and the run-time library (scheduler, timing, coverage and assertion
control) with ``OPT_GLOBAL`` (default ``-Os``). Every bench sets
``OPT_FAST=-O2``. ``OPT_GLOBAL=-O2`` was tried on the back-end trial bench
with ``+seed=1 +case=quick +run_ms=20`` at a load average of 14 to 19 on 8
cores. It took 33.0 s of CPU time against 35.4 s and 46.1 s for two runs of the
default build, a gain well inside the spread between runs. Both builds were
then run at once at a load average of 6, where the default build took 31.5 s
and ``OPT_GLOBAL=-O2`` 32.4 s, so the default was kept. The output files of
every run were byte-identical.
``--threads 2`` was tried on the top trial bench for ``make top-uc1``, over
the first 10 ms of ``+seed=7 +case=uc1`` at a load average of 5. It took
26.7 s of wall-clock time and 53.5 s of CPU time, against 25.5 s and 19.9 s
on one thread at a load average of 9 to 11, with byte-identical output files,
so it gives no gain and was not adopted. ``--threads 4`` was not tried.

The following figures are kept from an earlier round on earlier RTL. Each
option was measured on its own, by running the back-end bench binary by hand
with ``+seed=1 +case=quick +run_ms=20`` (the ``backend_quick`` case cut to
20 ms). The machine ran at a load average of 17 to 25 on 8 cores throughout,
so the ratio of wall-clock time to CPU time ranged from 1.3 to 4.5 between runs,
and the CPU time is the figure that is compared. Repeated runs of three builds
differed by 1 %, 4 % and 10 % in CPU time. Every output file of the runs (records, events,
epochs, track and truth logs, plant files) was byte-identical between all
builds, and the logs differed only in Verilator's closing time line. The
following table lists the CPU time of each run and the rates in simulated
milliseconds per minute of CPU time and of wall-clock time.

====================================== ====== ======== ========= =======
Back-end build                         CPU s  CPU rate Wall rate Load
====================================== ====== ======== ========= =======
make test bench (coverage, unique X)   114.2  10.5     3.6       18-21
make test bench, repeated              109.5  11.0     5.9       20-18
no coverage                            67.2   17.9     13.9      21-23
no coverage, repeated                  66.8   18.0     7.9       20-19
no coverage, ``--threads 2``           322.9  3.7      2.2       23-18
no coverage, X fast                    56.1   21.4     4.8       18-24
no coverage, X fast, repeated          62.0   19.3     5.4       17-20
no coverage, ``OPT_FAST=-O3``          64.5   18.6     4.2       22-23
no coverage, unsplit functions         63.1   19.0     4.4       25-24
====================================== ====== ======== ========= =======

X fast means ``--x-assign fast --x-initial fast``, and unsplit functions means
no ``--output-split-cfuncs``. Line and user coverage take about 40 % of the
CPU time and are the largest single cost. The gains of X fast (8 to 17 %),
``-O3`` (4 %) and unsplit functions (6 %) are of the order of the spread
between runs. Unsplit functions also took longer to compile (3.6 against 2.7
CPU minutes). ``--threads 2`` with ``--threads-dpi none`` needed almost five
times the CPU time and was not pursued, and ``--threads 4`` was not tried.

8.2 Benches in Use
------------------

``make test`` builds its benches with coverage, unique X and
``OPT_FAST=-O2``. Ten back-end tests run on ``backend_long``, the same
bench without coverage, and ``make coverage`` leaves them out by name:
backend_quick, backend_slip, backend_falselock_set, the three line tests and
the four stale cases with a sideband test (backend_stale,
backend_stale_nominal, backend_stale_fit_retune and backend_stale_fit_tone).
backend_falselock and backend_carrier_lock run on the bench with coverage,
because the sideband tests they take through the position setup and fit on
the back end raise the branch figure above its floor (91.6 % with them and
89.2 % without, both counted on the runs of the release commit). The long forms of ``make test-long`` keep the bench
of their former registration. The statistical trials and every
single run outside ``make test`` use the trial bench of the rule for
``build/trial/<bench>/stamp``, without coverage and with X fast. A mutant row
builds the bench of its test in its copy without coverage and with unique X,
as the test benches are built, so a kill never rests on X resolved to zero.
``FAST_BENCH=1`` gives the trial flags to every bench of a single run. The output files of the two back-end builds
are identical for the same seed (8.1), so only the run time differs.

Every bench closes its run with a line that gives the signal time simulated,
the CPU and wall-clock time of the process, and the two rates, for example
``speed: 20.000 ms of signal in 35.4 s CPU and 37.9 s wall, 33.93 ms per CPU
minute, 31.64 ms per wall minute``. The line comes from ``tb_speed``, which
counts clock cycles at 93.333 MHz and prints from a final block, so it appears
however the run ends. ``tb_watchdog`` places it in every bench that has a
watchdog, and the tg_front, tg_chan and tg_acq benches place it themselves.
The back-end bench also prints its own line of the same form before it ends.
``run_test.py`` writes the wall-clock and CPU time of every test, and the
figures of the bench's last speed line, to ``build/tests/<test>/time``, and
``summary.py`` lists the signal time, CPU time and rate of every test, most
CPU first, ahead of its counts. With these lines in place, ``make run-test``
of top_smoke and backend_meas_events passed at a load average of about 15 and
listed 14.22 and 17.13 ms per CPU minute, and the two lines of the back-end
run differed by 0.02 ms per CPU minute. The following table
lists the rates measured in this round at a load average of 14 to 19 on 8
cores unless marked, as milliseconds of signal per minute.

========================================= ====== ====== ======== =========
Run                                       Bench  Signal CPU rate Wall rate
========================================= ====== ====== ======== =========
backend_quick                             test   200 ms 20.5     16.4
backend_slip                              test   230 ms 17.7     15.3
backend_meas_tones                        test   200 ms 16.9     12.1
backend_meas_events                       test   27 ms  19.2     16.9
backend_uqpsk_arm                         test   20 ms  21.6     15.2
``+case=quick +run_ms=20``                trial  20 ms  33.9     31.6
``+case=quick +run_ms=20``, repeated      trial  20 ms  26.0     21.2
``+case=quick +run_ms=20``, OPT_GLOBAL    trial  20 ms  36.4     25.8
``+case=quick +run_ms=20``, load 6        trial  20 ms  38.1     38.1
top_smoke                                 test   120 ms 14.6     11.3
top_reset                                 test   170 ms 14.1     12.3
top_subc                                  test   150 ms 12.8     12.4
========================================= ====== ====== ======== =========

These rates are about twice those of the earlier round (8.1), which ran on
earlier RTL at a load average of 17 to 25. Two runs of the same trial binary
in this round differed by 30 % in CPU time, so the CPU time of one process
depends strongly on what runs beside it, and a figure holds only for its load.

The trial benches were also run on the first 20 ms of a use case 1 trial with
one channel (``+seed=1000 +case=uc1 +chans=1``, back end, 31.7 ms per CPU
minute and 30.0 per wall minute) and on the first 10 ms of ``make top-uc1``
(``+seed=7 +case=uc1``, top, 30.2 and 23.6). A trial of ``make trials-uc1``
ends 100 ms after TRACK, at about 360 to 400 ms, and takes 11 to 13 CPU
minutes at that rate, so 100 trials need about 140 to 160 minutes on eight
cores with ``TRIALS_JOBS=8``, which misses the two hours of the target. Both figures come from the search phase of the runs, on the candidate rule
that took the maximum nearest the nominal. With the strongest-maximum rule the
finished trials of ``make trials-uc1 N=8`` locked at 120 to 220 ms, so a trial
ends at about 220 to 320 ms and takes about 7 to 10 CPU minutes at the same
rate, which puts 100 trials at about 90 to 130 minutes on eight cores. That
estimate has not been checked by a full run. The make test form of use case 1
from the ADC port (top_uc1) locked at 133.0 ms and took 12.3 CPU minutes on
the coverage bench, within the 15 minutes of the target.

8.3 Schedule of make ci
-----------------------

``make ci`` runs ``make lint`` and ``make elab`` first and stops if either
fails. It then builds every bench of the registered tests with ``make
benches``, coverage and no-coverage forms alike, ``JOBS`` builds at a time
and the benches of the longest tests first, and prints the time the builds
took. A bench that fails to build writes a
stamp that fails each of its tests, so a build failure is reported per test
and never skips one. Only then does it start one pool of ``JOBS`` jobs that
holds every test of ``make test``, every row of the mutant table and ``make
formal``, and it starts the goals longest first by the CPU minutes in
``dv/run_minutes.txt``. The longest tests therefore start at the first minute
of the pool. A test that is not listed there counts as a short unit test, and
a mutant row counts as 3 minutes of bench build plus 0.6 of its test's
minutes, because it builds its own bench without coverage in its copy. The
short unit tests and the mutant rows fill the cores around the long runs, so
no core waits for the end of a phase. Each job only records its result: the test status in
``build/tests``, the mutant outcome in ``build/pool/mutants`` and the exit
status of the proofs in ``build/pool/formal.status``. After the pool,
``summary.py``, ``make coverage``, the proof status and
``run_mutants.py --collect`` decide the outcome, every one of them runs, and
``make ci`` fails if any of them fails. A mutant row or proof that left no
result fails as not run. ``make test`` and ``make mutants`` still run on their
own, ``make test`` with the same bench builds first and in the same order.

``CI_TESTS`` and ``CI_MUTANTS`` narrow the pool for a trial of the schedule,
for example ``make ci CI_TESTS="regs_access front_clip" CI_MUTANTS=M2``. The
summaries after the pool still cover every registered test and every row, so
such a run fails on what it left out and cannot stand for ``make ci``. That
example was run with ``JOBS=1`` at a load average of about 15 on 8 cores.
Lint and elaboration passed, the two coverage benches took 731 s to build one
after the other, and the pool of four jobs (the two tests, row M2 and ``make
formal``) then ended in 48 s. Both tests passed, M2 was killed and the three
proofs passed, and the summaries failed the run for the 79 tests and 36 rows
it had left out. The summary listed 1.24 ms of signal per 6.0 s of CPU time
(12.34 ms per CPU minute) for regs_access and 0.70 ms in 0.1 s for
front_clip. The longest-first order of the bench builds was added after that
run and has been checked with ``make -n`` only.

The following table lists the measured wall-clock and CPU time of each long
test that was run by ``make run-test`` in this round, one or two at a time at
a load average of 14 to 19 on 8 cores. The bench is that of ``make test``,
with coverage (test) or without it (long), and the wall-clock time includes
the model check after the run.

=================== ====== ====== ======== ========
Test                Bench  Signal Wall     CPU
=================== ====== ====== ======== ========
backend_quick       test   200 ms 12.2 min 9.8 min
backend_slip        test   230 ms 15.0 min 13.0 min
backend_meas_tones  test   200 ms 16.6 min 11.9 min
backend_meas_events test   27 ms  1.6 min  1.4 min
backend_uqpsk_arm   test   20 ms  1.4 min  0.9 min
backend_bpsk_line   long   350 ms 15.3 min 12.5 min
top_smoke           test   120 ms 10.7 min 8.2 min
top_reset           test   170 ms 13.9 min 12.1 min
top_subc            test   150 ms 12.1 min 11.8 min
=================== ====== ====== ======== ========

backend_falselock, backend_qpsk_line, backend_uqpsk_line, top_delay,
top_commit, top_stall, top_index14 and top_range were not run in this round,
for lack of time at two runs at once, and ``dv/run_minutes.txt`` holds
estimates for them. The 52 unit, register and plant tests were run one at a
time and took 33 CPU minutes together, none more than 2.7, and 55 minutes of
wall-clock time with their bench builds.

A planted-fault row builds its bench from scratch on one job (2.6 CPU minutes
for the back-end bench and 3.2 for the top bench, taken from the profiled
builds of 8) and runs its test without coverage.

The schedule was first estimated at 53 minutes on 8 idle cores, from the
measured test times above and the estimates of ``dv/run_minutes.txt``. The
release run of ``.ci/run`` on a clean clone then took 57 minutes on 8 cores
while a layout used two of them (load average about 10). Every test, the
coverage report, the three proofs and the 37 planted-fault rows finished
within that time. The long back-end and top tests started about 25 minutes
into the run, because make gave the free cores to planted-fault rows while the
coverage benches of those tests were built, and backend_quick and
backend_meas_tones, with the shortest entries among the long tests, ended
last. The benches are now built before the pool, as described above, and
``make ci`` has not been run in full since that change. The run meets the limit of 120 minutes and the goal of
60 minutes, and misses the aim of 30 minutes, which needs the CPU total to
fall to about 230 minutes. The largest items are the eight top tests on the
coverage bench (about 100 CPU minutes), the nine long back-end tests (about
90) and the seven planted-fault rows on backend_meas_tones and top_subc
(about 45).

Every test of ``make test`` that took more than about 4 CPU minutes now has a
short form under its own name, and its former length is registered as
``<name>_long`` in ``LONG_TESTS``, which ``make test-long`` runs with the same
bench rule, schedule and summary. The CPU minutes of the short forms, measured
by ``make run-test`` one at a time at a load average of 8 to 20, and the
figures or estimates of the long forms stand in ``dv/run_minutes.txt``. The
short forms total about 186 CPU minutes and the 45 planted-fault rows about
170 by the schedule's own estimate, against about 290 and 250 before. Each
planted-fault row now names the shortest test of ``make test`` that observes
its line, so the six tg_rng rows run on the 31 ms backend_meas_tones and M19 on
cloop_fll.

9 Planted Faults
================

The planted-fault table ``dv/mutants.tsv`` holds one fault per row, given by
its file and line, the original text and the faulty text, and the test that
must catch it. ``make mutants`` copies ``rtl``, ``dv``, ``syn`` and the
Makefile to ``build/mutants/<id>`` for every row, replaces the line in the
copy and runs the row's test there with ``make run-test``, built without
coverage. A line that has moved is found by its text, and a row whose text is
no longer present exactly once is gone. ``MUTANTS`` selects rows to run alone
(``make mutants MUTANTS="M1 M9"``), and ``JOBS`` sets the number of rows run at
once.

9.1 Outcomes
------------

A test that fails on the copy kills the fault, and the testbench's cycle
watchdog counts as a failure. A copy that does not build is not a kill, and
neither is a run stopped by the wall-clock limit of one hour, which counts as a
survivor. Every survivor either gets a test that kills it or is proved
equivalent by a tool. At most two rows of the whole table may be waived
instead, each listed as ``mutant:<id>`` in ``dv/known_failures.txt`` with its
reason. The following table lists the outcomes that ``make mutants`` prints,
one line per row.

============ ===================================================== ===========
Outcome      Meaning                                               Fails CI
============ ===================================================== ===========
killed       the test failed on the copy                           no
proven       the equivalence proof of the row passed               no
waived       survived, listed in ``dv/known_failures.txt``         no
survived     survived and not listed                               yes
no-build     the copy did not build                                yes
gone         the file or the original line is no longer present    yes
not-run      ``make ci`` left no outcome for the row                yes
============ ===================================================== ===========

At the end the counts of each outcome are printed, followed by the line
``N waived, limit 2``. When more than two rows are waived, a further line says
so and names them. That line does not fail CI, because every waived row stands
in the known-issues list already.

9.2 Equivalence Proofs
----------------------

A row that is proved rather than tested names its proof in the test column as
``proof:<name>``. The proof is the Yosys script
``formal/mutants/<name>/<name>.ys``, which runs in a folder that holds the
original tree as ``gold`` and the faulty copy as ``gate``. Each side is read
with ``read_slang``, flattened and renamed, and ``equiv_make`` matches the two
by register and signal name. ``equiv_simple`` then proves every matched point
from its combinational cone, and ``equiv_status -assert`` ends the script with
an error unless every point is proven. Both copies therefore start from the
same state, with any value in the registers that have no reset, and the proof
holds for any input sequence, reset included. A proof is proven only when the
script ends without error and reports the equivalence as proven within 600 s
of wall-clock time. Every proof needs less than 80 s of CPU time, and the limit
leaves room for a loaded machine. A missing tool, a crash, a time-out or an
unproven point makes the row a survivor.

The script of M1 also builds a miter of the two copies and runs a k-induction
on it with sby, and it ends with an error unless sby reports the proof as
passed. That proof starts both copies from reset, as described below.

The following table lists the proofs with their wall-clock times. M9, M11 and
M20 were timed by ``make mutants MUTANTS="M1 M9 M11 M20" JOBS=2`` at a load
average of about 20 on 8 cores, where the yosys CPU time of M11 was about 70 s.
M1 was timed by ``make mutants MUTANTS="M1" JOBS=1`` at a load average of about
12, after its miter was added. The script of M39 was run with yosys alone, in
the folder layout that ``make mutants`` builds, at a load average of about 18,
and took 74 s of CPU time.

===== ================== ================ ======================================= ======
Row   Proof              Module           Method                                  Time
===== ================== ================ ======================================= ======
M1    front_agc_block    tg_front_agc     miter from reset, k-induction (depth 2) 95 s
                                          matching, then induction of depth 8
M9    chan_power_bound   tg_chan_power    matching, combinational (TagW = 3)      3 s
M11   csr_tone_index     tg_csr_chan      matching, combinational                 148 s
M20   symerr_amp_sat     tg_cloop_symerr  matching, combinational                 5 s
M39   chan_dec2_sat      tg_chan_dec2     matching, combinational, four sets      190 s
===== ================== ================ ======================================= ======

The set write of M11 is a function of ``tg_csr_pkg`` and is called only by
tg_csr_chan, so that module is the smallest that holds it. Its tone group has
three bits and starts at 3, so the tone index never exceeds 4 and both limits
admit every write. The bound of M9 is the same value at both widths, and at
0xFFFF the saturated and the plain amplitude of M20 are equal.

M39 adds a saturation of any scaled value from OutMax upwards. A value of
exactly OutMax gives OutMax either way, and every larger value already
overflows, so only the two overflow nets differ. They are listed in
``chan_dec2_sat.unmatched`` and left out of the matching. The script proves
tg_chan_dec2 once for each parameter set it is built with, which are the
channel filter of tg_chan and the three half-band filters of tg_chan_branch,
because the scaled width differs between them. The accumulators are matched
registers, so every point is proven for any accumulator value, and the
coefficients are left at their default.

M1 differs in state. With the fault, the block sum and its block size are
loaded on every valid sample, and also when the block counter sits at its last
value without a valid sample. A block sum reaches the power output only when
it is carried by the block valid bit, one cycle after a block end with a valid
sample, and there both copies have loaded the same sum. The proof of M1 is a
miter of the two copies with shared inputs, made by ``miter -equiv``, and the
harness ``tb_front_agc_block.sv`` that holds it.
The only assumption on the inputs is that ``rst_ni`` is low in the first cycle.
Every register without reset starts at any value, chosen apart in each copy.
Besides equal outputs, the harness asserts that the two copies agree in the
following registers:

- every register with reset, in every cycle
- the block sum and its block size, while the block valid bit is set
- every other register without reset, while the valid bit of its pipeline
  stage is set (the square multiplier, the five stages of tg_front_log2 and the
  eight stages of the loop step)

The four multiplier products of each copy are cut points (``cutpoint``), and
the harness assumes only that the two copies give equal products for operands
that were equal in the cycle before. Every multiplier meets that assumption,
so a proof with the cut products holds for the real products as well. The cut
keeps the solver away from proving two multipliers equal. sby proves the
properties by k-induction of depth 2 with smtbmc and yices, which covers the
first cycles from reset in its base case and every later cycle in its step.
The sby run takes about 1 s.

The script keeps the earlier matching as well. The block sum, the stages of
tg_front_log2 that carry it and the multiplier that scales it are listed in
``front_agc_block.unmatched`` and left out of it, because they can differ
between the copies. ``equiv_induct -seq 8`` proves that the matched points of
two copies that agree for eight cycles agree in the next. That part starts both
copies from the same state and leaves the first eight cycles open, which the
miter proof above covers with every later cycle.

Each proof was also run once, as committed, against a copy with a fault that
changes the outputs, to show that it can fail. The following table lists those
runs, each made with yosys alone and one at a time.

===== ================================================ ========================= ======
Row   Control fault                                    Result                    Time
===== ================================================ ========================= ======
M1    block sum loaded at ``square_valid && first``    32 points unproven        29 s
M1    block sum loaded at ``square_valid && first``    miter, step fails on the  2 s
                                                       block sum
M9    bound lowered to 2^15 - 100                      28 points unproven        4 s
M11   tone limit ``k < NumTone - 1``                   192 points unproven       175 s
M20   saturation from 0xFF00                           32 points unproven        11 s
M39   saturation from ``OutMax - 1``                   4 points unproven         11 s
===== ================================================ ========================= ======

The first M1 control row is the matching alone, run with the earlier version
of the script. The second ran the present script, which stops at the failed sby
run before the matching. The M39 control stops after the channel filter, the first parameter
set. An earlier run of the M11 control, at a higher load, was stopped after
300 s.

9.3 Rows Carried Over
---------------------

A row whose line left the design with a restructure stays in the table under
a new identifier, with the same fault placed on the line that now does the
job of the old one. The following table lists those rows and where each fault
now sits. The earlier rows keep their place in the history of the table, and
M32 (the fault of M5) and M34 moved with their lines under their present
identifiers.

===== ======= ================================================================
Row   Earlier Placement
===== ======= ================================================================
M39   M8      tg_chan_dec2, output saturation. The rebuilt filter decides
              saturation by a bit-pattern test and has no ordering comparison,
              so the fault of M8 (``>`` changed to ``>=`` against OutMax) is
              written as an added term ``scaled >= OutMax`` of the overflow
              test, which has the same effect. Proven equivalent
              (chan_dec2_sat), as a value of exactly OutMax saturates to
              OutMax
M40   M15     tg_out_sym, ``count_q[packer] == '0`` changed to ``!=``. The
              stamp write that M15 changed now lies on the line of M17, so
              M40 takes the other test of an empty packer, the stamp select
M41   M18     tg_cloop_disc, the load of the lag-8 cross product
              (``cyc_i == CycLag8Sum`` changed to ``!=``), formerly
              ``CycLag8 + 4``
M42   M21     tg_sup_fit, the gate of the shared multiplier's issue
              (``!mbusy_q`` changed to ``mbusy_q``)
M43   M27     tg_rng_chain, the start of the chain (``!started_q`` changed to
              ``started_q``)
M44   M28     tg_rng_chain, the enable of a chain step (first ``&&`` changed
              to ``||``)
M45   M29     tg_rng, the loop over the lanes (``<`` changed to ``<=``)
===== ======= ================================================================

=============
Design Review
=============

.. sectnum::

Findings
========

The plan was reviewed before design by reading it against the requirements and
working concrete cases through it. Each row below gives the failing case, its
severity, the fix now in the design, and the test or run that covers it. A row
whose test has not run yet says so and stands in the known-issues list of the
README until it has.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 8 35 30 22

   * - Row
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR1
     - Serious
     - An atan2 PLL discriminator on one loop-branch sample has a mean slope
       of 0.32 at 38 dB-Hz (0.23 at 35 dB-Hz) because the per-sample SNR is
       about -14 dB. The 30 and 100 Hz loops lose lock and the 10 Hz loop
       shows 0.118 rad rms against 0.052 rad in theory.
     - Linear PLL discriminator, Q times the reciprocal of a slow in-phase
       amplitude estimate. FLL cross-product normalized by the slow power
       estimate. Gain independent of C/N0 over the stated range.
     - make cloop-gain, with the loop open on the tg_cloop unit bench, two
       seeds, 1-sigma under 2 %: PLL 0.987, 1.006 and 1.000 and FLL_NARROW
       1.075, 1.039 and 1.002 of the noise-free model at 35, 38 and
       60 dB-Hz. FLL_WIDE read 0.824 at 35 dB-Hz because its output
       saturated at 4 to 8 rad instead of 16 inside the normalizing
       multiply. With that fixed it reads 1.073, 1.049 and 1.000, so every
       PM gain is within 10 % from 35 dB-Hz. make trials-rms, trials-hold35
       and trials-gain on the back-end bench have not been rerun.
       backend_quick (make test) checks phase lock and tone phase at
       50 dB-Hz only.
   * - DR2
     - Serious
     - Two carriers 3 kHz apart start together. With equal power the
       peak-to-second-peak ratio is 0 dB and neither detects. With a 3 dB
       imbalance both channels take the stronger carrier.
     - Partner rule at other channels' nominal spacing, the strongest
       qualifying maximum as the candidate, windows claimed from detection
       onward with their tone sidebands, detections inside a claimed window
       discarded, SEARCH time-out event.
     - acq_partner (make test): two carriers 16.9 bins apart, equal and
       3 dB apart, each channel on its own. acq_nearest (make test)
       expects the candidate on a strong line far from the nominal rather
       than on a significant weaker line near it. make top-uc5 at equal
       power: all four channels locked 142 ms after the start (run cut at
       170 ms). make top-uc5-imbalance fails: the pair stayed in SEARCH to
       500 ms, in a run made before the acquisition changes that let the
       equal-power case lock.
   * - DR3
     - Serious
     - A presence check at one sideband position cannot tell a carrier from a
       sideband at 1.4 rad, where the carrier and first sidebands differ by
       0.4 dB. With two tones a lock on tone B's sideband is symmetric about
       tone A.
     - Pattern test at ± every enabled tone offset against the patterns of a
       carrier lock and of sideband locks from the programmed indices, in
       tg_acq and in the tg_sup sideband test. rms index defined as
       sqrt(Σ m_i²/2).
     - acq_pm (make test): carrier picked with one tone at 1.4 rad and two
       tones at 1.8 rad peak. make trials-uc2 N=4: no sideband false lock in
       4 trials (200 in the acceptance). top_index14 (make test) failed: a
       carrier lock at 1.4 rad was flagged as a lower-sideband lock. The
       sideband test now keeps the carrier when its pattern alone explains
       15/16 of the measured power, and top_index14 now passes: no
       false-lock event and lock kept after the index is raised to 1.4 rad.
   * - DR4
     - Serious
     - A carrier at +250 kHz with a check tone above about 70 kHz puts the
       upper check position outside the branch passband. The carrier is
       taken for a sideband and nothing recentres the NCO.
     - A test position outside the branch passband gives no decision and
       reports the candidate for recentring, as a guard-band maximum does.
     - make backend-edge (run to 330 ms): three of four channels locked with
       one recentre each, and the carrier at -250 kHz with 100 and 200 kHz
       tones alternated recentres between its tone sidebands. A recentre now
       reports the carrier found by the pattern test, and acq_edge
       (make test) matches the model on every look. backend-edge has not been
       rerun, so this row is open.
   * - DR5
     - Serious
     - A modulation commit in TRACK restarted pull-in at FLL_WIDE and lost
       phase lock and the integrated phase count. In COAST it started the
       FLL on noise and lost the frequency memory.
     - A modulation commit changes only the discriminator, PLL to Costas on
       one tick with the integrators kept, and no state change otherwise.
     - make top-commits: two modulation commits in COAST keep COAST and
       HOLD with the phase continuous within 0.0006 cycles. A PM to BPSK
       commit in TRACK switched to COSTAS without a phase step but lost lock
       5.7 ms later, because the symbol indicators start empty. The status
       now keeps the carrier-path indicators until the symbol filters are
       full. In top_commit (make test, short form) the commits to BPSK and
       back in TRACK keep lock with no event and phase steps of 0.0066 and
       0.0090 cycles. The long form has not been run, so this row is open.
   * - DR6
     - Serious
     - A bandwidth commit from 300 Hz to 10 Hz at 38 dB-Hz and 10 kHz/s
       carries about 3.3 kHz/s rms of rate noise into the 10 Hz loop, about
       1 rad of phase error. It slipped in 20 of 20 simulated trials.
     - Narrowing one table step at a time, each held for a dwell of several
       time constants, with the rate integrator reseeded from a smoothed
       estimate. Widening at once.
     - Not yet run. 300 Hz to 10 Hz and 100 Hz to 10 Hz at 38 dB-Hz and
       10 kHz/s, at least 20 trials each, no slip.
   * - DR7
     - Serious
     - A DDS word taken from the per-tick NCO word jitters with the
       proportional term, about 1 Hz rms in the 10 Hz loop and 270 Hz rms in
       the 2 kHz loop, tens of LSBs of a 32-bit DDS word.
     - DDS word from the frequency integrator plus rate times the time since
       the tick.
     - make backend-dds (200 ms): within 0.83 LSB at worst (0.21 and
       0.35 LSB rms) in the 2 kHz loop, static and at 10 kHz/s, after the
       frequency is read once the loop has written it, smoothed per channel
       and ramped from the middle of the NCO word. make backend-dds (1.7 s):
       in the 10 Hz loop at 60 dB-Hz within 0.41 and 0.81 LSB from the
       settling time, static and at 10 kHz/s, on the RTL before the tg_cloop
       restructure.
   * - DR8
     - Serious
     - An x² line search at R_CH leaves a 35 dB-Hz BPSK carrier about
       -15.5 dB per bin, so suppressed-carrier acquisition at 35 dB-Hz is
       impossible.
     - Template search on the x periodogram below a programmed symbol-rate
       crossover, line search above it.
     - Not yet run. Use case 4, one trial with line search at a high symbol
       rate and one at 35 dB-Hz with template search.
   * - DR9
     - Moderate
     - During a fade the rate integrator integrates noise until the lock
       indicator falls, so the memory is 4.4 kHz off after a 50 ms fade in
       the 1 kHz loop.
     - Frequency and rate kept from D ticks earlier and restored on COAST
       entry.
     - make trials-fade N=4: 4 of 4 regained from memory 32 to 42 ms after
       the fade without a search. The 100 trials of the acceptance not yet
       run.
   * - DR10
     - Moderate
     - When other channels detect, a searching channel's looks come closer
       together, so its peak positions no longer lie on a line against look
       index. The variance test rejects a good carrier or the rate is wrong
       by up to a factor of 3.
     - Each result carries its look start time, and trend and rate are
       fitted against time.
     - acq_sweep (make test): estimate and rate of a 10 kHz/s sweep fitted
       against look time. Channels detecting at different times not yet run.
   * - DR11
     - Serious
     - The tone phase at an epoch is the received phase only. With the
       uplink tone at zero phase on each PPS and three epochs per second, the
       transmitted 100 kHz tone has advanced 33,333.33 cycles at the second
       epoch, so a fixed range moves by about 500 m. Rounding epochs to the
       R_CH frame adds up to 17 m.
     - Uplink reference phase per tone, programmed as frequency and phase at
       an ADC sample index, evaluated at the epoch's sample and subtracted
       before ambiguity resolution.
     - top_range (make test): three tones with the uplink reference at
       66 dB-Hz, range within 0.002 cycles of the expected value over seven
       epochs, spread 0.0037 cycles.
   * - DR12
     - Serious
     - tg_demod removes the residual phase before forming the symbol I and Q
       that the Costas loop reads. The Costas loop then sees no error, the
       NCO does not follow the carrier, and Doppler, integrated phase and
       DDS word are wrong while the symbols stay aligned.
     - In the suppressed-carrier modes the rotation angle is held at zero
       through the same fixed-latency pipeline.
     - backend_bpsk_line and backend_qpsk_line (make test): where COSTAS
       locked, the NCO phase sat on the 1/P grid and the Doppler count was
       within 0.010 cycles. All three line tests now lock 4 of 4 channels
       and pass.
   * - DR13
     - Serious
     - At 256 ksym/s one loop tick spans 2.8 symbols, so loop-branch samples
       carry random data and the FLL cross-product hardly depends on the
       frequency offset. Pull-in times out to SEARCH.
     - In the suppressed-carrier modes symbol timing is acquired first and
       the FLLs run on unrotated symbol-rate I and Q raised to the second or
       fourth power.
     - backend_bpsk_line, backend_qpsk_line and backend_uqpsk_line
       (make test): with both symbol FLLs scaled by the symbol rate after
       the line search, 4 of 4 channels reach TRACK by 267, 260 and
       244 ms, within the 400 ms bound, with every check passed.
   * - DR14
     - Serious
     - With two tones at 1.8 rad peak each, the cross-products ±f1±f2 are
       9.3 dB above the carrier. A second-peak pass that skips only the
       carrier window and its first sidebands finds a cross-product, so every
       look fails the ratio test.
     - The second-peak pass also skips the harmonics and cross-products of
       the enabled tones whose expected power from the programmed indices is
       significant.
     - acq_pm (make test): two tones at 1.8 rad peak each, carrier
       detected. acq_pmpair (make test): tones of 100 and 30 kHz at 1.8 rad,
       60 dB-Hz and 10 kHz/s with a ratio threshold of 3, both channels
       detected within 0.3 bin of the carrier after the pair lines of orders
       up to 3 were added to the skipped lines. Use case 2 with two tones
       has 4 trials (make trials-uc2).
   * - DR15
     - Serious
     - A lock on the +f1+f2 cross-product gives a power pattern nearer the
       carrier pattern than any single-sideband pattern, so the pattern tests
       accept it as a carrier.
     - Patterns for locks on ±f1±f2 of every enabled tone pair are added to
       the tg_acq and tg_sup tests, and the supervisor steps by the matching
       combined offset.
     - acq_pm (make test) for the acquisition test. backend_falselock
       (make test): locks forced onto a first sideband and onto +-f1+-f2
       lines in TRACK and PULL_IN were each flagged with its code 15 to
       104 ms after the force and back on the carrier, on the RTL of the
       previous release before its acquisition and loop changes. On the
       current RTL the two-tone channels are detected and forced. The
       +f1-f2 force in PULL_IN is flagged with code 17 and cleared, while
       the +f1+f2 force in TRACK is flagged with code 17 instead of 16 and
       moved onto the 2f2 line, so this row is open.
   * - DR16
     - Moderate
     - In the 1 kHz loop at 40 dB-Hz the raw rate integrator carries about
       38 kHz/s rms of noise. Restored for COAST, it leaves the frequency
       1.9 kHz off after a 50 ms fade, outside the narrow FLL's range.
     - A smoothed frequency and rate are kept and the values from before the
       fade are restored in COAST instead of the raw integrators.
     - Not yet run. make trials-fade covers the 10, 100, 300 and 1000 Hz
       loops and has not been simulated in that form.
   * - DR17
     - Serious
     - An FLL on z = y^P normalized by a slow mean of abs(z)² loses gain as
       the SNR falls, because that mean grows with the noise terms. Against a
       strong signal the gain is 0.70 for BPSK and 0.29 for QPSK at an Es/N0
       of 10 dB, and 0.06 for QPSK at 35 dB-Hz and 1 ksym/s. The PM FLLs
       normalized by total power have the same fault.
     - Every suppressed-carrier FLL is normalized by S^P with
       S = (2·M2² - M4)^(1/4) from slow means of abs(y)² and abs(y)⁴, which
       is unbiased for constant-envelope PSK. The PM FLLs use a carrier power
       estimate that noise does not bias.
     - make cloop-gain, loop open on the tg_cloop unit bench at the Es/N0 of
       5, 8 and 30 dB that 35, 38 and 60 dB-Hz give at 1 ksym/s, symbols
       sent at 32 and 48 ksym/s: FLL_WIDE 0.983 to 1.012 of the noise-free
       value in BPSK, QPSK and UQPSK, FLL_NARROW 0.979 to 1.006 in BPSK and
       UQPSK, and in QPSK 0.955 and 0.984 at 8 and 30 dB and 0.965 at 5 dB
       with the FLL_NARROW error carried at a quarter and limited at
       64 rad (0.744 with the former 16 rad limit). At 1 ksym/s the limit
       is not reached, and it has not been measured there. PM FLLs as in
       DR1. make trials-sc-fll has not been run.
   * - DR18
     - Serious
     - A decision-directed UQPSK Costas error that weighs the arms by power
       has a stable point at 90° above an Es/N0 of about 14 dB, so about one
       handover in seven locks with the I arm carrying the Q data, and the
       lock indicator reads the same at both points.
     - The plain product I·Q, whose mean ((P_I - P_Q)/2)·sin 2φ has no
       stable point at 90°, normalized like the PLL discriminator.
     - make trials-sc-step (one run of four angles from 50.6 to 84.4°):
       UQPSK with Q 10 dB below I at 20 dB Es/N0, no end phase at 90°,
       every one within 0.2° of the 0/180° grid, the check passes. The
       channels stepped by 73.1 and 84.4° left TRACK for about 102 ms and
       were judged after their return. 12 of the 16 angles not yet run.
       make trials-sc-step90 SC_STEP90_RUNS=1 (85.1, 86.5, 87.9 and 89.3°):
       every channel left TRACK 6.1 ms after the step, returned 112 to
       118 ms after it and ended within 0.14° of the 0/180° grid, and the
       check passes. The angles from 90.7 to 94.9° have not been run.
   * - DR19
     - Serious
     - With the UQPSK Q rate at the I rate over 2^n, a Q symbol can start at
       any of 2^n I boundaries and the shared timing NCO cannot tell which. At
       a ratio of 4 three acquisitions in four pick the wrong one.
     - In TRACK the I-rate Q-arm integrals are correlated with their
       predecessors per position modulo 2^n, and Q symbols start where the
       sum is smallest.
     - demod_uqpsk (make test): ratios 1, 2 and 4, every start offset, Q
       soft symbols without error and the reported offset equal to the
       plant's in 12 of 12. demod_qarm_noise (make test): four channels at
       -4.5 dB Q-arm Es/N0 per I symbol, offset unchanged over 400,000 I
       symbols, after the sums were made to average over 256 updates.
   * - DR20
     - Serious
     - QPSK at 1 ksym/s, 35 dB-Hz and 10 kHz/s. A flat template leaves the
       peak about 530 Hz rms off, where the Gardner gain is negative and an
       FLL on y⁴ covers only ±125 Hz, so pull-in never closes.
     - Template weighted by a triangle of base 2Rs, which comes within
       about 0.15 dB of the sinc² main lobe, with the peak interpolated
       between bins (DR28). The wide FLL runs on successive half-symbol
       integrals (about ±Rs/2, independent of data and timing phase) while
       timing is acquired, and y^P is kept for the narrow FLL.
     - make sc-template-looks (model, BPSK frames, K = 4, M = 4): at
       1 ksym/s the look residual is 93, 63 and 53 Hz rms at 35, 38 and
       41 dB-Hz (the flat template gave 333, 244 and 194 Hz), the median
       peak ratio at 35 dB-Hz is 1.77, and 46 of 50 runs detect with 99 Hz
       rms. acq_template_low (make test) matches the RTL's peak, sub-bin
       offset and ratio decisions to the model at 1 and 4 ksym/s. make
       trials-sc-template, BPSK at 1 ksym/s and 35 dB-Hz (seed 1) fails:
       the search detected three times on each channel, first between 0.35
       and 0.47 s, with loop residuals of 77 Hz rms (largest 160 Hz) at the
       PULL_IN entry. No channel reached TRACK. FLL_WIDE swung by about
       ±400 Hz (one channel ran away to 9 kHz), every PULL_IN ended on the
       time-out, and the bench's cycle watchdog ended the run at 2.14 s of
       the 3 s case. On the model QPSK and UQPSK frames leave 105 and 95 Hz
       rms per look at 1 ksym/s and 35 dB-Hz, and their trials have not been
       run. Open.
   * - DR21
     - Serious
     - The lock indicator (I² - Q²)/(I² + Q²) of y^P reads cos 2Pφ. For QPSK
       at 35 dB-Hz and 1 ksym/s its locked mean is 0.06 against a spread of
       2.6 per symbol, so a locked channel keeps dropping to COAST.
     - Indicator cos Pφ from a separately filtered Re(y^P) over S^P. It reads
       0.41 at the same point and -0.82 in the UQPSK 90° state.
     - Not yet run. QPSK held in TRACK for 10 s at 35 dB-Hz and 1 ksym/s,
       indicator measured locked and unlocked. freq_lock is also held
       while phase_lock is set. On model symbols (make
       sc-freq-lock-noise) that hold failed at none of 4x10^5 in QPSK at
       5 dB Es/N0 and 1 ksym/s, where the hold on E alone failed at 87 %.
   * - DR22
     - Moderate
     - The QPSK error I·sign(Q) - Q·sign(I) is -√2·sin φ while the BPSK error
       Q·sign(I) is +sin φ. A BPSK to QPSK commit in TRACK keeps the
       integrators, so the loop runs to the 45° boundary and loses lock.
     - One sign convention, Q·sign(I) - I·sign(Q) for QPSK, and every form
       normalized to the same slope.
     - make trials-sc-commit (seed 1): BPSK to QPSK commit and back in
       TRACK at 256 ksym/s and 60 dB-Hz, run on the RTL before the PM FLL
       output limit and the tg_cloop module split, which leave the
       suppressed-carrier path unchanged. With freq_lock held while
       phase_lock is set, all four channels kept TRACK in COSTAS with no
       lock-loss or slip event and 1 ms phase excursions of 0.0051 to
       0.0094 cycles, and both lock flags stayed set from 400 to 750 ms.
       Channel 0 reported no commit event (a tg_sup matter). The earlier
       run without that rule lost lock on two channels. make cloop-gain
       measures the COSTAS gains of BPSK, QPSK and UQPSK with the loop open,
       each with the slope +1. Other seeds have not been run.
   * - DR23
     - Serious
     - Powers at 0 and ±f_k only, scored by the correlation of centred
       patterns, cannot separate a first-sideband lock at 1.4 rad. J_0² and
       J_1² lie within 0.4 dB, so the carrier pattern (0.321, 0.294, 0.294)
       is almost flat, and in the model 65 % of first-sideband locks at
       40 dB-Hz go unflagged in 25 ms tests and 85 % in 100 ms tests. With
       two tones of 1.8 rad J_0 and J_2 are nearly equal, so hypotheses
       that differ in the sign of one tone read swapped powers at ±f_k, a
       lock on a 2f_k line has no hypothesis, and a forced +f1+f2 lock was
       flagged as +f1-f2, stepped onto the 2f2 line and then alternated
       between 2f2 and +f2.
     - Extended sideband test: positions 0, ±f_k and ±2f_k of every enabled
       tone and ±f_j ±f_k of the two tones of largest index, hypotheses on
       every measured line including ±2f_k, the noise floor measured at
       line-free positions and subtracted, and a least-squares fit with one
       free amplitude per hypothesis and a margin of 1/2 against the
       carrier. The positions are integrated together on the channel stream
       for 25 ms, because the loop branch passes only ±45.6 kHz, so tests of
       a channel are at most 105 ms apart.
     - make sb-model SB_TRIALS=5000 (model only): 0.08 % not stepped onto
       the carrier at 40 dB-Hz, none at 45, 55 and 60 dB-Hz, no carrier
       lock moved in 25,000 tests, and every 2f_k lock stepped onto the
       carrier by one test. The RTL builds the extended test (tg_sup_sbt,
       tg_sup_fit). The sup_fit tests agree with the fixed-point forms of
       the model on every case, the sup_sbt position powers lie within
       0.005 dB of the model, and sup_sbt_lines flags +2f1, -2f2, -f1+f2
       and +f1-f2 of two tones of 1.8 rad at 60 dB-Hz with their own codes.
       make trials-falselock N=4 (one run, seed 1000) flagged 4 of 4 with
       the forced line's code, in TRACK on the carrier 48 to 289 ms after
       the force. backend_falselock fails on this RTL: the forces on -f1 at
       1.4 rad and 45 dB-Hz, +f1+f2 and -2f2 were flagged 17 to 90 ms after
       the force with their own codes, but the +2f1 force at 1.4 rad and
       60 dB-Hz lost phase lock 32 ms after the force, before its first
       test ended, and stayed in COAST unflagged. The full set of make
       trials-falselock has not been run. Open.
   * - DR24
     - Serious
     - Two tones at 1.8 rad in tg_acq: four cross-products of 0.114 each,
       first sidebands of 0.039 and a carrier of 0.013. Whichever line the
       acquisition peak pass takes, an equal or stronger line of the same
       pattern remains outside the skipped window, so no look passes the
       peak-to-second-peak ratio. With one tone at 1.4 rad the other first
       sideband is a second peak at about 0 dB.
     - The acquisition fits the candidate against the line hypotheses first,
       skips every line position of the tone set around the carrier that
       the fit implies, and takes the ratio against the fitted pattern's
       largest line. Built in tg_acq.
     - acq_line14 and acq_line18 (make test): one tone at 1.4 rad with the
       carrier and each first sideband the largest bin in turn, and two
       tones at 1.8 rad with each cross-product the largest bin in turn,
       at 79 dB-Hz. In every look the candidate was the intended line and
       the result matched the model exactly, and every channel was detected
       within 0.375 bin of its carrier. acq_far (make test) holds the use
       case 1 carrier 1,169 bins from the nominal at 38 dB-Hz with two
       weaker lines near the nominal that are significant in about half the
       looks. Its result in the release run is given in the README.
       top_uc1 (make test, seed 7) locked at 133.0 ms. make trials-uc1 N=8
       locked each of its seven finished trials within 400 ms (120 to
       220 ms), and the eighth was stopped before it finished. The use
       case 2 acquisition trials have not been run. acq_pm_first14 and
       acq_pm_first18 (make test, commit e5fe61f): one tone at 1.4 rad at
       60 dB-Hz and two tones at 1.8 rad at 66 dB-Hz with each line the
       first peak in turn, every result equal to the model's and every
       channel detected within 0.625 bin of its carrier.
   * - DR25
     - Serious
     - Tones at 100 and 200 kHz put the ±2f_k positions 400 kHz from the
       candidate, beyond the ±320 kHz of the acquisition branch. The look
       gives no decision and asks for recentring, and recentring on the
       candidate leaves them out of band, so SEARCH repeats to its
       time-out.
     - A position that lies out of band with the candidate centred is left
       out of the measurement and of every hypothesis, and recentring is
       asked for only when centring brings a needed position into the band.
       In tg_acq that includes a candidate left with fewer than three of the
       positions that the tone set keeps, which recentres on itself.
       The sideband test applies the rule to the channel stream
       (±1.0 MHz), and its specification gives the tone range that keeps a
       verdict: every position of one tone up to 500 kHz, three positions
       from 500 kHz to 1 MHz, none above.
     - sup_sbt_high (make test): first-sideband locks of one tone at
       200 kHz (1.0 rad) and 600 kHz (1.2 rad), a carrier lock of a 600 kHz
       tone at 1.4 rad, where ±2f_1 leave the band, and a -f1+f2 lock of
       200 and 30 kHz tones at 1.8 rad, at 60 dB-Hz. Every lock was flagged
       with its own code and step and the carrier kept. sup_fit_patterns: a
       600 kHz tone keeps 3 positions. acq_pm_edge (make test, commit
       e5fe61f): carriers at ±250 kHz with 100 and 200 kHz tones at
       60 dB-Hz. From the nominal both channels recentre on the carrier or
       a first-order line. Centred on its carrier, channel 3 takes a 100 kHz
       line, recentres on it and is detected 0.51 bin from its carrier, and
       channel 2, centred on that line, 0.22 bin from it.
   * - DR26
     - Serious
     - Tones at 50 and 100 kHz at 1.8 rad. The lines (0,1) and (1,-1) share
       +50 kHz, and (1,0) and (0,2) share +100 kHz. They add as complex
       amplitudes with the unknown phase between the tones, so a true
       carrier lock reads 0.319 at -50 kHz and 0.052 at +50 kHz, and the
       fit calls it a sideband.
     - A position where two lines of the hypothesis set fall within the
       resolution of the test (4/T, 160 Hz) is left out of the fit, and the
       specification gives the tone sets that keep a verdict. The full rule
       also leaves out a position that any line up to eighth order can move
       by 2 % of the pattern's largest value, places the floor in the widest
       line-free gaps and gives no verdict on a pattern within 5 % of the
       carrier's. The RTL builds the coincidence rule for the lines of two
       tones up to eighth order, in a setup that runs during the test window,
       and the 5 % rule in the fit. Its floor positions are fixed at ±750 and
       ±850 kHz, and the widest-gap placement is not built.
     - make sb-model, coverage stage (model only): the use case 2 tone sets
       keep all positions, and 100 with 50, 33.3 or 20 kHz at 1.8 rad keep
       none and have no verdict, so such channels have no false-lock
       protection. sup_sbt_harmonic (make test): carrier locks of 100 and
       50 kHz tones at 1.0 and 1.8 rad, at 45 and 60 dB-Hz, must give no
       verdict. sup_sbt_carrier: carrier locks of 100 and 50 kHz at 1.0 rad
       and of three other sets give no verdict. sup_sbt_harmonic passes.
       acq_pm_harmonic (make test) fails: with 50 and 100 kHz tones both at
       1.8 rad the acquisition is detected on the lower 100 kHz line, and
       with 1.0 and 1.0 rad or 1.8 and 1.0 rad on the carrier. Open for the
       floor placement and for the acquisition of that set.
   * - DR27
     - Serious
     - A channel is disabled, retuned to a new nominal frequency and tone set
       and enabled again within about 25 µs while its request waits in the
       acquisition queue or a sideband test of the old setting runs. The old
       look or verdict is delivered to the new setting, steps the NCO by an
       old tone offset and logs a false-lock event on a channel in SEARCH. A
       tone-set commit between the fit and the step changes the step.
     - Each channel's setting generation (``cfg.gen``) advances at every
       commit that changes its enable, modulation, nominal frequency, tone
       enables, tone frequencies or indices. A sideband test carries the generation of its start and is
       discarded with no verdict, step or event once the channel's
       generation moves on. The false-lock step is formed from the tone set
       held since the start of the test and registered when the fit ends.
     - sup_sbt_generation (make test): new generations of two channels at
       random times, and no verdict from a test that one of them falls in.
       sup_sbt_commit (make test): a tone-set commit in the cycle after each
       verdict leaves its step unchanged. The disable, retune and enable
       commits while a look is queued or running, and the same cases at the
       top level, have not been run.
   * - DR28
     - Serious
     - BPSK at 32 ksym/s, where the template beats the x² line below about
       50 dB-Hz. The sinc² lobe spans 360 bins, so a weighted sum per bin
       needs 360 multiply-adds per cycle, and a sequential pass over the
       single-port periodogram takes 15.8 ms against about 6 ms before the
       next look needs it.
     - Triangle of base 2Rs from two cascaded moving sums, each Rs wide, with
       one addition and one subtraction per bin and sum and no multiplier.
       The lagging sum is formed again from a third read per bin, so a pass
       takes 3 cycles per bin and no history memory.
     - make sc-template-looks (model): the two passes take 24,636, 24,840,
       25,644 and 26,724 cycles (0.26 to 0.29 ms) at 1, 4, 16 and
       32 ksym/s, and at most 30,708 at the widest template.
       acq_template_low (make test) measures 82,170 and 82,374 cycles from
       t_ref to the result at 1 and 4 ksym/s against the 100,000 of the
       specification, and acq_template 82,230 at 2 ksym/s. The residual per
       look at each rate is given in the specification (3.3.15). The
       template at 16 and 32 ksym/s has not been run on the RTL.
   * - DR29
     - Moderate
     - At the top-level rate that gives one use case 1 trial in 15 minutes
       (about 41.5 kcycles/s), a use case 5 run of the full 2 s takes
       75 minutes and a use case 2 false-lock run of 1.4 s takes 52 minutes,
       while the top-level runs must end within minutes on eight cores.
     - Every top-level trial ends once its acceptance is decided, and the
       set of top-level use-case trials has a budget of 30 minutes on eight
       cores. A forced false lock at the top level gives use case 2 its
       trial.
     - make top-usecases on three jobs at a load average of about 15: use
       cases 2 to 5 passed and use case 1 failed (no lock within 400 ms).
       The set took 40.5 minutes, against the budget of 30 minutes on eight
       cores, which was not measured. With the strongest-maximum candidate
       rule of tg_acq the same use case 1 trial (top_uc1, make test, seed 7)
       locked at 133.0 ms. The set has not been run again.

The SRAM macros' clock-to-output is about 9 ns at the slow corner against a
10.714 ns period. This is not a fault, and every RAM output is registered
before any logic.

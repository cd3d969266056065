# Tregaron-TTC

Tregaron-TTC is a four-channel digital TT&C receiver core for IHP SG13G2. It
runs in one clock domain at the ADC rate of 93.333 MHz and is written in
SystemVerilog. It acquires and tracks residual-carrier PM downlinks with up to
±250 kHz of Doppler at 10 kHz/s, measures ranging-tone phase and Doppler with
constant group delay, and streams measurement, soft-symbol and event records
over AXI4-Stream. Software sees it through an APB4 register block. The
suppressed-carrier path (BPSK, QPSK and UQPSK) is built from search to soft
symbols. It locks at 256 ksym/s on the back-end bench and from the ADC port.
At 1 ksym/s and 35 dB-Hz the template search detects but the pull-in does not
close (see the known issues).

Test command: `make ci`

## Block diagram

```
 adc ──► tg_front ──► tg_chan ──┬─ channel stream (R_CH) ──► tg_demod ─► tg_rng ──┐
   ▲       │ AGC        ▲ NCO   ├─ acquisition branch (R_ACQ) ─► tg_acq           │
 dac ◄─────┘            │       └─ loop branch (R_LOOP) ────► tg_cloop            ▼
                        └──── NCO frequency words ◄──── tg_cloop ◄──► tg_sup   tg_meas ─► dds
 pps ───────────────────────────────────────────────────────────────────────► tg_meas
 APB4 ◄──► tg_csr (shadow and active sets, interrupts) ──► every unit
 records (measurement, soft symbol, event) ──► tg_out ──► AXI4-Stream
```

## Features

| Unit | Function |
|---|---|
| tg_front | ADC port with overrange, exact fs/4 conversion, 19-tap half-band to 46.67 MS/s complex, block power detector with log2 in dB, first-order dB-domain AGC loop with hold, step limit and overrange step-down, 12-bit DAC word over 80 dB, saturating clip counters |
| tg_chan | four channels on two time-shared mixer lanes, 40-bit phase-continuous NCOs with 48-bit integrated carrier phase, CIC and compensating FIR to 5.83 MS/s, acquisition branch (x, x², x⁴, decimation by 8 to 729 kS/s) and loop branch (decimation by 64 to 91.1 kS/s), epoch flags and phase snapshots |
| tg_acq | 4096-point in-place radix-2² FFT with ping-pong capture, periodogram over K frames, streaming peak passes with guard bins, search windows, claimed windows and the partner rule, PM pattern test with a Bessel table, recentre reports, M-window with trend against look time, template search, fair queue with reacquisition priority |
| tg_cloop | time-shared loop engine (one channel per 256 cycles), HOLD, wide and narrow FLL, third-order PLL and Costas modes, normalized linear discriminators, six discrete-time gain sets from 10 Hz to 2 kHz, saturating integrators, stepped narrowing, coast memory, lock and phase-variance detectors. In BPSK, QPSK and UQPSK a per-symbol pipeline forms the Costas error in one sign convention, the wide FLL on half-symbol integrals, the narrow FLL on y^P with a weighted phase-difference estimator and the cos Pφ lock indicator, all normalized by the symbol amplitude |
| tg_sup | per-channel IDLE, SEARCH, PULL_IN, TRACK and COAST, sideband test by power pattern including two-tone cross-products, minimum stage times and returns to the wide FLL, line-search sub-bands for x² and x⁴, the suppressed-carrier pull-in order gated by symbol timing lock, cycle slips of 1/P cycle, events |
| tg_demod | residual-phase rotation at fixed latency, PM quadrature output, PSK subcarrier loop, time-shared symbol synchronizer (timing NCO, integrate-and-dump with the boundary sample split, complex Gardner detector, second-order loop, timing lock) from 1 to 256 ksym/s, UQPSK Q arm with boundary search by position, 8-bit soft symbols after a digital gain, symbol amplitude and SNR from the M2 and M4 moments |
| tg_rng | five Doppler-aided tone correlators per channel on two time-shared lanes, one iterative CORDIC and serial divider for phase and amplitude, uplink reference phase, ambiguity resolution chain with consistency flag, results at a fixed 512 cycles from the epoch sample |
| tg_meas | 64-bit sample counter, PPS check, epoch scheduler, measurement records, DDS word from a per-channel smoothed loop frequency and rate, ramped from the middle of the NCO word |
| tg_csr | APB4 slave with PSTRB and PSLVERR, shadow and active register sets with commit on the loop tick, W1C interrupts |
| tg_out | staging per source, soft-symbol packers of 32 symbols with a record count, round-robin arbiter of whole records, sequence numbers, exact overflow count, 2048 x 64 FIFO, AXI4-Stream |

The specification is in `doc/specification.rst` with one section per unit in
`doc/spec/`. Ports, registers and record formats are in `doc/interface.rst`,
the review findings in `doc/design_review.rst`, the testbench and model in
`doc/verification.rst` and the synthesis and layout flow in
`doc/physical.rst`. The C register header is `sw/include/tg_regs.h`.

## Build and test

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top and on the back-end build, Verible format check |
| `make elab` | Yosys (read_slang) elaboration of both builds, failing on latches, combinational loops, undriven and multiply driven nets |
| `make test` | every registered test, prints `N passed, N failed` |
| `make run-test T=name` | one test |
| `make formal` | SymbiYosys proofs (acquisition queue bound, supervisor TRACK exit, sideband test engine) |
| `make coverage` | line, branch and cover-point coverage of the last `make test`, merged with verilator_coverage and lcov |
| `make mutants` | the planted-fault table `dv/mutants.tsv`, each fault applied to a copy and run against its test or equivalence proof, with the counts of every outcome |
| `make trials-uc1 N=100`, `trials-rms`, `trials-hold35`, `trials-gain`, `trials-fade`, `trials-narrow`, `trials-uc2`, `trials-falselock`, `trials-slip` | PM trials on the back-end bench, outside `make test` |
| `make backend-dds`, `backend-tonedev`, `backend-ambig`, `backend-edge`, `backend-sweep`, `backend-index14` | single PM back-end runs, outside `make test` |
| `make trials-sc-line45`, `trials-sc-template`, `trials-sc-ratio`, `trials-sc-ber`, `trials-sc-fll`, `trials-sc-step`, `trials-sc-hold`, `trials-sc-commit` | suppressed-carrier back-end runs, outside `make test` |
| `make top-usecases` | one trial of each of use cases 1 to 5 from the ADC port, each ended when its acceptance is decided, checked against the model |
| `make top-uc1`, `top-delay`, `top-uc5`, `top-uc5-imbalance`, `top-commits`, `top-corners`, `top-range`, `top-bpsk` | single top-level runs from the ADC port, outside `make test` |
| `make cloop-gain`, `make cloop-freq-lock-set`, `make sb-model`, `make acq-stats`, `make sc-template-looks`, `make chan-levels` | tg_cloop discriminator gains of every loop with the loop open, the freq_lock set test under noise (model), the sideband test study (model), per-look detection of the PM search and of the template search (model), signal levels from the ADC to the branches |
| `make synth UNIT=<unit>`, `make place UNIT=<unit>`, `make pnr UNIT=<unit>` | OpenROAD flow for one unit, to synthesis, to detailed placement with timing at both corners, or to the routed layout |
| `make synth-hier` | every unit synthesized alone, tg_top with the units as black boxes, the netlists joined and timed at both corners |
| `make trials-falselock-set`, `make trials-carrier-lock`, `make falselock-model` | forced locks on every line of the sets and carrier locks at the same tone sets on the back-end bench, and the model of the sideband test as built |
| `make gls UNIT=tg_front` | synthesized netlist of tg_front in Icarus Verilog, started from X |
| `make trace-compare TRACE_REF=<rev> TRACE_BENCH=<bench>` | rebuilds a bench from an earlier revision's RTL and requires every output file to be identical |

`make ci` runs lint and elab, builds every bench, then runs every test, every
planted-fault row and the proofs in one pool of jobs started longest first, then the test summary,
coverage, the proof status and the planted-fault counts, and ends by
printing its own wall time (`ci: N s`). The tools used are Verilator 5.052 with verilator_coverage, lcov,
slang, Verible, Yosys with read_slang, SymbiYosys, Python 3.11 with NumPy and
SciPy. `.ci/run` installs lcov and the Python packages. The cases behind every target
are described in `doc/verification.rst`.

## Measured results

The figures below were measured by the make targets named in the last
column. Figures of the use cases that have not been run yet, and every miss,
are listed under known issues with the target that measures them.

| Figure | Requirement or bound | Measured | Make target |
|---|---|---|---|
| tg_front passband gain, ±10 MHz | within 0.02 dB of the model | within 1.3e-4 dB | `make test` (front_filter) |
| tg_front alias response at -40 and +44 MHz | below -80 dB | -100.1 and -98.7 dB | `make test` (front_filter) |
| tg_front AGC DAC words in closed loop | equal to the model | every word equal | `make test` (front_agc_step) |
| tg_front AGC fields written from 2 cycles before to 2 after their read instants, assertions on | every output equal to the model, no assertion | every output equal in 80 trials, each trial's words different on the two sides of the read (commit 65d3f54) | `make test` (front_fields) |
| tg_chan channel stream against the model | within 3 LSB | 2 LSB | `make test` (chan_filter) |
| tg_chan branch outputs against the model | bit-exact | bit-exact | `make test` (chan_filter, chan_branch) |
| tg_chan phase at the stated group delay | within 0.88 mrad | 2.2e-5 rad or less | `make test` (chan_branch) |
| tg_acq FFT, periodogram, decisions, claim erasure beside the candidate pass, band-edge recentres, two tones at 1.8 rad with pair lines, pattern fit on kept positions with the floor subtracted | equal to the model | equal in 18 of 18 cases | `make test` (acq_*) |
| tg_acq setting generation: changes while a request waits, while a look captures and while it is transformed | no result for the old setting, both channels detected after | 58 of 58 checks | `make test` (acq_gen) |
| tg_acq PM carrier test with each line of one tone at 1.4 rad made the strongest in turn | the carrier detected | 90 of 90 checks | `make test` (acq_pm_first14) |
| tg_acq PM carrier test, two tones at 1.8 rad with each line made the strongest, tones at 50 and 100 kHz, carriers at ±250 kHz with 100 and 200 kHz tones (DR24 to DR26) | the carrier detected | two-tone case: every channel within 0.625 bin; ±250 kHz: channel 3 recentres on its 100 kHz line and is detected 0.51 bin from its carrier, channel 2 0.22 bin; 50 and 100 kHz both at 1.8 rad detected on the lower 100 kHz line 561.6 bins off (miss), the other two sets of that test on their carriers (commit e5fe61f) | `make test` (acq_pm_first18, acq_pm_edge, acq_pm_harmonic) |
| tg_demod timing lock, BPSK at 1, 16 and 256 ksym/s, QPSK, UQPSK, symbol-clock offset 1e-4 | by the 512th symbol | at the 256th symbol in every case | `make test` (demod_*) |
| tg_demod symbol errors after timing lock, 10 dB Es/N0 and above | within the theoretical rate at 1 dB less Es/N0 | 0 errors on every branch | `make test` (demod_*) |
| tg_demod UQPSK Q boundary at ratios 1, 2 and 4, every start offset | Q data correct after alignment | 0 errors, reported offset equal to the plant's in 12 of 12 | `make test` (demod_uqpsk) |
| tg_demod symbol SNR at 3, 10 and 17 dB Es/N0 | within 1 dB | 2.63, 9.73 and 16.83 dB, worst epoch 0.55 dB off | `make test` (demod_snr) |
| tg_demod soft-symbol amplitude | within 1 dB of the target | within 0.15 dB | `make test` (demod_snr, demod_qpsk, demod_uqpsk) |
| tg_demod symbol amplitude S after PULL_IN and COAST entries, 1 and 256 ksym/s, 12 dB Es/N0 (6 dB in the fade) | 0 for 16 symbols after the entry, within the model's 99.9 % band 128 symbols after it, every published S equal to the model | 0.930 to 1.022 of the plant's amplitude at 256 ksym/s, 0.930 to 0.956 at 1 ksym/s, 0.946 to 1.098 in the fade, 56 of 56 checks (commit 5e73faa) | `make test` (demod_gear) |
| S after a restart of the means (model) | within 20 % 128 symbols after it, 5 dB Es/N0 and 256 LSB or more, 999 of 1000 restarts | 0.805 to 1.139 of the amplitude (commit 5e73faa) | `make demod-gear-model` |
| tg_demod symbol timing error at the symbol end, 3, 10 and 17 dB Es/N0 | not bounded by the specification | 0.025, 0.012 and 0.005 symbols rms, against 0.055, 0.023 and 0.010 before the third gain step (commit 26a38d7) | `make test` (demod_snr) |
| tg_demod PSK subcarrier, 16 ksym/s | lock and correct data | lock at 16.0 ms, 0 errors | `make test` (demod_subc) |
| UQPSK Q boundary under noise, Q-arm Es/N0 -4.5 dB per I symbol, ratios 2 to 8 | offset steady after alignment | unchanged over 400,000 I symbols on 4 of 4 channels, every Q symbol equal to its mean | `make test` (demod_qarm_noise) |
| tg_chan power law past its limits, x² and x⁴ | branch outputs equal to the model | equal, 4,400 to 6,700 samples per channel at the limit | `make test` (chan_power) |
| tg_out event and soft-symbol queues full, staging full, 2-word records, reset in traffic | every record word for word, drops counted exactly, sequence gaps equal to the counter | as specified; 8,485 events and 437 measurement records dropped and counted | `make test` (out_events, out_symbols, out_meas, out_meas_short, out_reset) |
| DDS word through the registers, every channel select and five scales | equal to the specification's formula | 63 of 63 words | `make test` (regs_dds) |
| Back end, four channels at 50 dB-Hz, offsets to 194 kHz, ±10 kHz/s | phase lock within 160 ms | 60 to 130 ms (commit 095af33); passed again on commit b0717ad | `make test-long` (backend_quick_long) |
| Back end, channel 0 alone at 50 dB-Hz, ended once it holds TRACK with phase lock | phase lock within 160 ms, tone phase and Doppler count as below on two settled records | passed, 115 ms of signal, 4.7 CPU minutes, commit b0717ad | `make test` (backend_quick) |
| Back end, tone phase in TRACK | within 0.044 cycles | 0.0112 cycles or less (commit 095af33) | `make test-long` (backend_quick_long) |
| Back end, Doppler count in TRACK | within each channel's bound, 0.063 to 0.10 cycles | 0.029 cycles or less (commit 095af33) | `make test-long` (backend_quick_long) |
| Measurement records, five tones on every channel, 70 dB-Hz | phase within 6 sigma + 0.01 cycles, amplitude within 10 %, chain flags and range against the model | 0.011 cycles or less, 0.996 to 1.028, every flag and range equal, range within 0.0044 cycles (commit 095af33); passed again on commit b0717ad | `make test-long` (backend_meas_tones_long); `make test` (backend_meas_tones) runs every carrier on its nominal NCO word, 31 ms, and passed with 5 held records per channel |
| Early PPS edges, withheld phase snapshot | PPS events, NO_PHASE records, channel order | as specified in every record | `make test` (backend_meas_events) |
| Epoch schedule stopped and restarted 20 to 32,774 cycles after an epoch from the APB port, four channels, five tones | epochs placed by the restart rule, tone phase within 6 sigma + 0.01 cycles, amplitude within 10 %, range and flags as the model | every epoch by the rule, phase error 0.0060 cycles or less against 0.0206, amplitude within 2.6 %, range and flags equal, 90 of 90 checks (commit 65d3f54) | `make test` (top_restart) |
| Forced false locks in TRACK, each in its own run of channel 0 alone: -f1 at 1.4 rad and 45 dB-Hz, +2f1 at 1.4 rad, +f1+f2 and -2f2 of two tones at 1.8 rad at 60 dB-Hz, seed 1 | flagged and back on the carrier within 1 s | 4 of 4, each flagged in its first test with its own code (commit f817153); the short form (+2f1) flagged with code 56 25 ms after the force and back in TRACK on the carrier 53 ms after it | `make test-long` (backend_falselock_long), `make test` (backend_falselock) |
| Forced-lock set, one force per run of channel 0 alone | each flagged and back on the carrier within 1 s | -f1 at 1.0 rad and 60 dB-Hz in PULL_IN flagged with code 2 61 ms after the force, TRACK on the carrier at 89 ms (commit f817153); -2f1 at 1.4 rad forced 10 ms after the TRACK entry went to COAST 39.5 ms after the force and was never flagged (miss); the whole set has not been run | `make test` (backend_falselock_set), `make test-long` (backend_falselock_set_long) |
| Carrier locks: 1.2 rad and a 200 kHz tone at 45 dB-Hz, two tones of 1.8 rad rms and 100 + 50 kHz at 1.0 rad at 60 dB-Hz, two sideband tests each | no false-lock verdict | none; TRACK on the carrier for 160 to 233 ms (four channels at once, commit 095af33); one lock per run: 100 + 50 kHz at 1.0 rad no verdict in two tests (commit f817153), the long form's fourth run not made | `make test` (backend_carrier_lock), `make test-long` (backend_carrier_lock_long) |
| Sideband test as built, fixed-point model, back-end force and carrier sets | every force flagged, no carrier verdict | every force on a line of 30 dB-Hz or more flagged in 400 of 400 tests; no carrier lock flagged, 100 + 50 kHz at 1.8 rad included (commit cc99fc4) | `make falselock-model MODEL_TRIALS=400` |
| Commits that retune a channel while its look waits, while it runs and while a forced sideband is tested, from the APB port | no stale verdict or event, the new setting acquires | locked 66 ms after each commit, 0.9, 3.0 and 1.6 Hz from the new carrier, 28 of 28 checks (commit 095af33) | `make test-long` (top_stale_long) |
| A new nominal committed from the APB port while the channel's fourth look is transformed | no detection or lock state from the old look; fails with the generation compares removed | passed; failed on the deliberate-bug copy (commit 70fe66d) | `make test` (top_stale) |
| Retune and tone commits during sideband tests of forced locks, back-end bench, including a commit just before the step | no false-lock event after the commit, the retuned channels back on the carrier | 15 of 15 checks; with the commit before the step no event and the carrier regained 84 ms after the enable (commit 095af33) | `make test-long` (backend_stale_long, backend_stale_fit_retune_long, backend_stale_fit_tone_long) |
| Stale work, one commit per run of channel 0: retune during a look's transform, nominal commit during a test, disable and enable during a test and during the fit, tone commit between fit and step | no stale look, verdict or step; the look, nominal and tone cases fail with the generation compares of tg_acq and tg_sup removed | every case passed; backend_stale_look, backend_stale_nominal and backend_stale_fit_tone failed on the deliberate-bug copy, and the disable cases passed on it because a disable discards by itself (commit 70fe66d) | `make test` (backend_stale_look, backend_stale, backend_stale_nominal, backend_stale_fit_retune, backend_stale_fit_tone) |
| tg_sup_fit against the specified extended fit (25 line and 4 floor positions, floor subtracted, one amplitude per hypothesis, margin 1/2) | every verdict, code and step as the fixed-point fit of the model, fit within 100,000 cycles | exact on every case, longest fit 71,494 cycles | `make test` (sup_fit_patterns, sup_fit_noise, sup_fit_scale, sup_fit_unused) |
| tg_sup_sbt powers and flags, locks on first sidebands, ±2f_k lines and ±f_j±f_k, carrier locks at four tone sets, tones above 160 kHz | powers within 0.1 dB of the model, every lock line flagged with its code, no verdict on a carrier lock | within 0.004 dB, every line flagged with its own code, no carrier verdict | `make test` (sup_sbt_falselock, sup_sbt_falselock_noise, sup_sbt_rotate, sup_sbt_discard, sup_sbt_lines, sup_sbt_carrier, sup_sbt_high) |
| tg_sup_sbt setting generation and step latch | no verdict from a test that a new generation falls in; a tone commit after the verdict leaves the step | none of 13 new generations inside a test judged valid; step unchanged in 4 of 4 | `make test` (sup_sbt_generation, sup_sbt_commit) |
| tg_sup_sbt carrier locks of 100 and 50 kHz tones at 1.0 and 1.8 rad, 45 and 60 dB-Hz | no verdict | no verdict in 8 of 8 tests, equal to the model (commit cc99fc4) | `make test` (sup_sbt_harmonic) |
| Sideband position rule against the model (relations of two tones up to eighth order, 5 % separation rule), setup and fit times | every kept position, hypothesis and verdict as the model; setup within 1,200,000 and fit within 100,000 cycles | equal on every case; setup 655,906 and fit 81,301 cycles at most (commits 0233cf0 and cc99fc4) | `make test` (sup_fit_relations, sup_fit_noise) |
| tg_cloop narrowing steps and FLL discriminators against the loop model | step times as specified, FLL output within 0.4 % + 4 LSB | every step on time, FLL within 0.23 % | `make test` (cloop_narrow, cloop_narrow_first, cloop_fll) |
| freq_lock set test at P df Ts = 0.04, BPSK, QPSK and UQPSK at 5 and 10 dB Es/N0, 1 and 256 ksym/s (model) | set in fewer than 1e-3 of lock updates | 256 ksym/s: never set, set at zero error after a median of 32.5 ms (QPSK at 5 dB 48 ms, 95 % at 184 ms); 1 ksym/s: BPSK never set, UQPSK 2.9e-4 at 5 dB, QPSK 8.2e-2 at 5 dB and 1.4e-3 at 10 dB (miss), 95 % times to set 0.53 to 1.53 s (commit c659493) | `make cloop-freq-lock-set` |
| freq_lock of the symbol indicators on the bench's symbols against the model | every tick equal outside two symbols of a change of the model's flag | 16 of 16 checks (commit 4e7193e) | `make test` (cloop_flock) |
| Discriminator gain with the loop open, every loop, 35, 38 and 60 dB-Hz (symbol loops at 5, 8 and 30 dB Es/N0) | within 10 % of the specified value and across C/N0, 1-sigma error under 3 % | PLL 0.987, 1.006, 1.000; FLL_WIDE 1.073, 1.049, 1.000; FLL_NARROW 1.075, 1.039, 1.002; COSTAS BPSK, QPSK and UQPSK within 4.4 % of the model; symbol FLL_WIDE 0.983 to 1.012; symbol FLL_NARROW BPSK and UQPSK 0.979 to 1.006 (0.983 to 1.006 again on commit 2e771d2), QPSK 0.965, 0.955 and 0.984 with the error carried at a quarter (17 of 17 checks, commit 0ee83b0); the other rows from an earlier run, 151 of 153 checks | `make cloop-gain` (QPSK row with `CLOOP_GAIN_ARGS="--kinds qpsknarrow"`) |
| Extended sideband test in the reference model with the position rules, use case 2 tone sets, 25 ms per position, margin 1/2 | false locks cleared within two tests in 98 %, a carrier lock moved in well under 1 % of tests | every line cleared within two tests, 0 of 5,000 carrier tests moved in every case, worst single test 0.20 % (+f1 at 1.4 rad, 40 dB-Hz) (commit cc99fc4) | `make sb-model SB_TRIALS=1000 SB_ARGS="--lines --old-ms --new-ms 25 --margins 2"` |
| Forced false locks on first sidebands, 2f lines and cross products, TRACK and PULL_IN | 98 % flagged and cleared within 1 s | 4 of 4 in one run (seed 1000), cleared 48 to 289 ms after the force | `make trials-falselock N=2 TRIALS_JOBS=1` (one run finished) |
| Use case 1, one searching channel, 38 dB-Hz, ±250 kHz, 10 kHz/s, 1.0 rad tone | phase lock within 400 ms in 95 of 100 | 7 of 7 finished trials, locked at 120 to 220 ms (the eighth stopped unfinished) | `make trials-uc1 N=8` |
| Use case 1 from the ADC port, 38 dB-Hz, +208.5 kHz, -10 kHz/s, 1.0 rad tone, four frames per look | phase lock within 400 ms, one trial within 15 minutes | locked at 133.0 ms, every record check passed, 13.5 CPU minutes on the coverage bench (commit 095af33) | `make test-long` (top_uc1_long) |
| Use case 1 from the ADC port, first look, carrier at -238 kHz | the first detection or recentre names the carrier's bin within 2 bins | recentre at 23.2 ms on bin 1335 against 1334.8, 3.1 CPU minutes (commit 5a273b9) | `make test` (top_uc1) |
| PM search per look, use case 1 carrier within ±208.5 kHz, K = 4 (model) | carrier detected, no false candidate | detection 0.400 to 0.590 per look at 35 dB-Hz, 0.995 at 38 and 1.000 at 41 dB-Hz, no false candidate passing in more than 1 % of looks; two tones at 1.8 rad 0.000 to 0.005 at 38 and 0.275 to 0.400 at 41 dB-Hz (commit e5fe61f) | `make acq-stats` |
| One trial of each use case from the ADC port, 3 jobs | each use case's acceptance, set within 30 minutes on eight cores | every use case passed: use case 1 locked at 133 ms; use case 2 forced line flagged with its own code 44.5 ms after the force; use case 3 delay and range passed; use case 4 locked at 79 ms and decided at 198 ms, 0 errors in 6,368 symbols; use case 5 passed; 73.4 CPU minutes, 48.5 minutes on 2 jobs under a load of 10 to 20 (commit 175f023; not timed on eight idle cores) | `make top-usecases UC_JOBS=2` |
| Signal levels from the ADC to the acquisition and loop branches, top bench against the model, 38 dB-Hz | within the model's figures | within about 3 % at every stage (probe run, not a registered test) | `make chan-levels` |
| Lock bits of the status and records in IDLE and SEARCH | 0 | 0 in every status poll and record of the top tests | `make test` (top_delay, top_index14, top_range) |
| rms phase error, 2 kHz loop, 51 dB-Hz | within 15 % of linear PLL theory | 0.1629 rad against 0.1647 rad, ratio 0.989 | `make trials-rms RMS_CODES=5` (run cut to 320 ms, one frame per look) |
| Use case 2 acquisition, one tone 0.8 to 1.4 rad or two tones at 1.8 rad | sideband false lock in under 1 % of 200 trials | 0 of 4 | `make trials-uc2 N=4` |
| One cycle of plant phase while locked, 1 kHz loop | exactly one slip in its direction | 4 of 4 channels, and 4 of 4 trials (earlier release); channel 0 alone, one positive slip event and a counter step of one, 4.7 CPU minutes; four channels passed again (commit 40fb17c) | `make test` (backend_slip), `make test-long` (backend_slip_long), `make trials-slip N=4` |
| One slip of the modulation's jump in the 1 kHz loop, channel 0 alone: PM, BPSK and QPSK at +10 and -10 kHz/s, and 100 ms after a PM to BPSK and a BPSK to QPSK commit | each counted once in its direction, none in a clean run of the same length | 8 of 8 counted once in the jump's direction, 5 clean runs counted none (commit 40fb17c, checks of 369ca74) | `make test-long` (backend_slip_*), `make slip-set` |
| Slip detector handover after a load with a 1 kHz/s rate error, 100 Hz loop (model) | no false slip, detector armed again | no false slip in PM, BPSK and QPSK (the former rule counted one in each), slips countable 180, 194 and 247 ms after the load | `make slip-handover` |
| Suppressed carrier, BPSK at 256 ksym/s, 60 dB-Hz, ±250 kHz, 10 kHz/s | TRACK within 400 ms | 4 of 4, TRACK at 183 to 267 ms, every check passed (commit 095af33) | `make test-long` (backend_bpsk_line_long) |
| Suppressed carrier, BPSK at 256 ksym/s, channel 0 alone inside sub-band 0, held 40 ms | TRACK within 400 ms | passed every check (commit a7a0cb0) | `make test` (backend_bpsk_line) |
| Suppressed carrier, QPSK at 256 ksym/s, 70 dB-Hz | TRACK within 400 ms | 4 of 4, TRACK at 205 to 260 ms, every check passed (commit 095af33) | `make test-long` (backend_qpsk_line_long) |
| Suppressed carrier, QPSK at 256 ksym/s, channel 0 alone inside sub-band 0, held 40 ms | TRACK within 400 ms | passed every check (commit a7a0cb0) | `make test` (backend_qpsk_line) |
| Suppressed carrier, UQPSK at 256 ksym/s, Q 10 dB below I | TRACK within 400 ms, Q data aligned | 4 of 4, TRACK at 151 to 244 ms, Q error rates 0.126 to 0.138 against 0.117 in theory, every check passed (commit 095af33) | `make test-long` (backend_uqpsk_line_long) |
| Suppressed carrier, UQPSK at 256 ksym/s, channel 0 alone inside sub-band 0, held 40 ms | TRACK within 400 ms, Q data aligned | passed every check (commit a7a0cb0) | `make test` (backend_uqpsk_line) |
| UQPSK Q arm at ratios 1 to 8 | Q count equal to the I count over 2^n, Q value after its I value | equal, 5 cycles after | `make test` (backend_uqpsk_arm) |
| UQPSK phase steps of 50.6 to 84.4° in TRACK, 20 dB Es/N0 (DR18) | none ends at 90° | none at 90°, end phases 0.13, 0.12, 0.20 and 0.01° from the 0/180° grid; the 73.1 and 84.4° channels left TRACK for COAST 6.1 ms after the step, were back at 558.2 and 560.3 ms and were judged after their return | `make trials-sc-step SC_STEP_RUNS=1 SC_FIRST_SEED=2` |
| UQPSK phase steps of 85.1 to 89.3° in TRACK, 20 dB Es/N0 (DR18) | none ends at 90° | none at 90°, end phases within 0.14° of the 0/180° grid, back in TRACK 112 to 118 ms after the step | `make trials-sc-step90 SC_STEP90_RUNS=1` |
| BPSK to QPSK commit and back in TRACK, 256 ksym/s, 60 dB-Hz (DR22) | no phase step or lock loss | 4 of 4 kept TRACK with both locks, no lock-loss or slip event, phase excursions 0.0051 to 0.0094 cycles (earlier release); with the switches applied after each channel's loop tick, every channel raised one commit event per switch with its modulations, 66 of 66 checks (commit a7a0cb0) | `make trials-sc-commit` (seed 1) |
| Template search, BPSK at 1 ksym/s, 35 dB-Hz | TRACK from ±250 kHz at 10 kHz/s, held 2 s | detected at 0.35 to 0.47 s with 82 Hz rms residual, 0 of 4 in TRACK, every PULL_IN ended on its time-out, detected again at 0.97 to 1.22 s, run ended at its 1.525 s lock limit (miss, commit 58da415) | `make trials-sc-template SC_TEMPLATE_MODS=bpsk` |
| Template search residual per look, 1 ksym/s, 35, 38 and 41 dB-Hz (model) | well inside the FLL_WIDE range (Rs/4) | BPSK 93, 63 and 53 Hz rms, QPSK 105, 73 and 61, UQPSK 95, 72 and 49; false detection per look 1.6e-16 at 1 ksym/s | `make sc-template-looks` |
| BPSK BER at 256 ksym/s, loops closed, 6.29, 6.79 and 7.29 dB Eb/N0, two seeds pooled | within 0.5 dB of theory, at least 100 errors per point | 411 errors in 171,354 symbols (2.40e-3, loss 0.29 dB), 201 in 163,704 (1.23e-3, 0.18 dB) and 232 in 323,807 (0.72e-3, 0.23 dB), 0.5 s of signal per seed (commit 71ad335) | `make trials-sc-ber SC_BER_RUNS=1 SC_FIRST_SEED=1` and `SC_FIRST_SEED=2` with `SC_ARGS=+run_ms=500`, pooled by `make trials-sc-ber-report` |
| Soft-symbol records from the ADC port, PM with an 8 ksym/s subcarrier | header, count, timestamp and data against the plant | 0 errors in 608 symbols, record age 30.8 to 31.3 symbols | `make test` (top_subc) |
| Tone-phase deviation against theory at 45, 55 and 65 dB-Hz | within 1 dB | +0.40, -0.06 and -0.58 dB | `make backend-tonedev` |
| Absent or inconsistent minor tone | ambiguity flag and no range | flag and no range in every record | `make backend-ambig` |
| DDS word in the 10 Hz loop at 60 dB-Hz, static and at 10 kHz/s, from the settling time | within 1 LSB of the true carrier | within 0.41 and 0.81 LSB, 0.41 and 0.35 LSB rms | `make backend-dds` |
| DDS word in the 2 kHz loop without noise, static and at 10 kHz/s | within 1 LSB of the true carrier | within 0.83 LSB, 0.18 and 0.35 LSB rms | `make backend-dds` |
| Range of three tones with the uplink reference, 66 dB-Hz (DR11) | constant within 6 sigma + 0.01 cycles | within 0.002 cycles over seven epochs, spread 0.0037 (commit 095af33); short form in the 300 Hz loop over two settled records within 0.0016 cycles, spread 0.0025 (commit de58472) | `make test-long` (top_range_long), `make test` (top_range) |
| Use case 5 at equal power, two channels 3 kHz apart | all four locked within 2 s | locked 155 ms after the start | `make top-usecases` (use case 5) |
| Use case 5 with one of the pair 3 dB stronger | all four locked within 2 s | locked 142 ms after the start, live commits passed | `make top-uc5-imbalance` |
| Tone-set and bandwidth commits in TRACK | no phase step | 0.0010 and 0.0034 cycles against 0.105 | `make top-commits` |
| Modulation commits in COAST | COAST and HOLD kept, NCO phase continuous | kept, within 0.0006 cycles | `make top-commits` |
| Modulation commits PM to BPSK and back in TRACK (DR5) with a tone-set commit | no phase step or lock loss, tone set applied | phase steps 0.0069, 0.0105 and 0.0076 cycles against 0.065, tone 1 present in 2 of 2 records, no slip, lock-loss or state event (commit 095af33); passed again on commit 0c814e0 | `make test-long` (top_commit_long) |
| Modulation commits PM to BPSK and back in TRACK, 10 ms apart, short form | no phase step or lock loss | phase steps 0.0093 cycles against 0.105 and 0.0065 against 0.065, no event between lock and end (commit de58472) | `make test` (top_commit) |
| Index raised from 1.0 to 1.4 rad while locked, through the commit that advances the generation, held over one sideband test | no false-lock flag, lock kept, tone phase within bound | no flag, COUNTS 0, 0.0035 cycles against 0.044 (commit de58472) | `make test` (top_index14) |
| Index raised from 1.0 to 1.4 rad at 350 ms on channels 2 and 3 of the back-end bench, committed after the channel's loop tick with the generation advanced | no false-lock, loss or slip event | 17 of 17 checks | `make backend-index14` (commit 0ee83b0 with the bench change of this release) |
| Sink stall of 5 ms at 93 % of the largest record rate | no record lost | none lost, FIFO at 1,816 rows | `make test` (top_stall) |
| Sink stall of 15 ms | drops counted exactly | 1,140 dropped, sequence gaps 1,140 | `make test` (top_stall) |
| Band edges with recentring (DR4) | every channel acquired | 3 of 4, one recentre each | `make backend-edge` (run to 330 ms) |
| 50 ms fade with the rate continuing, 100 Hz, 300 Hz and 1 kHz loops | regained from memory within 100 ms in 95 of 100 | 4 of 4, TRACK 32 to 42 ms after the fade | `make trials-fade N=4` |
| Group delay, ADC input to tone phase, 60 dB-Hz, four IFs, ±245 kHz, AGC words 313 to 3996 | constant within ±2 ns | -0.77 to +0.40 ns at 16 of 16 points, half-spread 0.59 ns (earlier release); the `make test` point at 70 dB-Hz -0.233 ± 0.101 ns over 3 epochs (commit de58472) | `make top-delay`, `make test` (top_delay) |
| Register access, errors, commits, interrupts, stream, reset | against the register model | pass | `make test` (regs_*) |
| Acquisition queue wait bound | at most 3 grants to others | proved, unbounded | `make formal` (acq_queue) |
| Supervisor leaves TRACK after lock falls | within lock_count updates | proved, k-induction depth 4 | `make formal` (sup_exit) |
| Sideband test engine takes no sample while its tone steps run, and nothing of a discarded test reaches the next | for every input the stream timing allows | proved, k-induction depth 20 | `make formal` (sup_sbt) |
| tg_front synthesis, slow corner | no negative setup slack at 10.714 ns | 14,456 cells, +2.10 ns | `make synth UNIT=tg_front` |
| tg_front netlist from X | every control output known after reset | passes | `make gls UNIT=tg_front` |
| tg_front placement, ideal clocks, before hold repair | no negative setup slack at 10.714 ns | 14,551 cells, setup +1.424 ns slow and +4.492 ns fast, hold -0.081 ns slow and -0.322 ns fast | `make place UNIT=tg_front` |
| tg_front layout, ADC and DAC ports timed against the pin budget | every net routed, no router DRC violation, no negative slack at either corner | 15,565 cells, 0 unrouted, 0 violations, setup +1.969 ns slow, hold +0.046 ns fast; at the pins setup +4.712 ns and hold +0.107 ns at the fast corner (layout of commit ab1aa53, sign-off timing taken again with the scripts of commit cb9eb48, same figures) | `make pnr UNIT=tg_front FLOW_CORES=4` |
| Pin paths after synthesis, ideal clocks (doc/physical.rst 2.2) | no negative setup slack; hold is repaired in the layout | setup met by every design that faces the pins: tg_csr and the full-size tg_top +1.555 ns (APB read), tg_out +3.853 ns, tg_front +4.364 ns, tg_meas +6.233 ns, slow corner; hold before repair down to -0.520 ns at the fast corner (tg_top, APB outputs) | `make synth-hier` (commit 8cb76d8, summaries `synth_*_pin_*`) |
| Synthesis of every unit, slow corner | no negative setup slack at 10.714 ns | met by tg_front (+2.097 ns), tg_meas (+1.630 ns), tg_csr (+1.555 ns) and tg_chan (+0.158 ns), missed by tg_demod -0.272, tg_rng -0.467, tg_cloop -2.628, tg_sup -3.559, tg_acq -5.593 and tg_out -28.654 ns (doc/physical.rst 2.2) | `make synth-hier` (unit runs, commit 8cb76d8) |
| Timing scripts in a design with and without pin-facing ports | every unit synthesizes and is timed, pin figures only where the design faces the pins | the ten units and tg_top of `make synth-hier` and tg_chan_branch finish and write their summaries; pin figures for tg_front, tg_meas, tg_csr, tg_out and tg_top, none for the other six units and tg_chan_branch (85,810 cells, +0.348 ns) | `make synth-hier` (commit 8cb76d8), `make synth UNIT=tg_chan_branch` (commit 177feb4; both with the same timing scripts) |
| Cell area of every unit after synthesis, SRAM macros left out | the budgets of the architecture, 9.4 mm² in all | met by tg_front (0.19 mm²); tg_chan 2.38, tg_acq 2.26, tg_cloop 3.58, tg_sup 2.40, tg_demod 3.17, tg_rng 1.86, tg_meas 0.69, tg_csr 1.55, tg_out 1.40 mm² (miss) | `make synth-hier` (commit 8cb76d8) |
| Full-size synthesis from the units' netlists | finishes, timed at both corners | 1,638,710 cells, 21.62 mm² with 2.14 mm² of SRAM macros, setup -28.654 ns slow (tg_out) and -6.144 ns fast, 24 minutes on three jobs | `make synth-hier` (commit 8cb76d8) |
| tg_rng placement, before hold repair | no negative setup slack | -0.453 ns setup, -0.089 ns hold, 92,711 cells, on the RTL before its CORDIC sign-fill fix (miss) | `make place UNIT=tg_rng` |
| tg_cloop outputs on rotating state banks against the RTL before | identical, cycle stamps included | identical over the PM quick case (120 ms) and the bpsk_fll, qpsk_fll and uqpsk_step cases (40 ms), seed 1 | `make trace-compare TRACE_REF=<rev>` (the symbol cases run by hand with the same two benches) |
| tg_demod and tg_rng outputs after the timing changes against the RTL before | identical | identical over meas_tones, bpsk_line, qpsk_line and uqpsk_line (60 ms) and uqpsk_arm | `make trace-compare TRACE_REF=<rev>` |
| tg_chan outputs with the third half-band line in SRAM against the RTL before | identical | identical in the branch, filter and nco cases; the reset case differs only in samples the specification leaves undefined after a reset; run before both filter engines shared one product and rounding module, after which the chan tests pass against the model | `make trace-compare TRACE_BENCH=chan TRACE_INPUT=<vectors>` |
| tg_chan placement, ideal clocks, before hold repair | no negative setup slack | 117,412 cells, 1.76 mm², setup +0.463 ns slow and +3.623 ns fast, hold -0.362 ns slow and -0.319 ns fast; area budget 1.5 mm² missed | `make place UNIT=tg_chan FLOW_CORES=1` |
| Line and branch coverage of `make test` | 90 % each, every cover point hit | 98.2 % of lines, 91.7 % of branches, 10 of 10 cover points (the ten tests on the bench without coverage left out), commit a98b71e | `make coverage` |
| Planted faults, 52 rows | every fault killed or proven equivalent, at most two waived | 45 killed, 5 proven equivalent (M1, M9, M11, M20, M39), 2 waived (M37 and M62; see the known issues), commit a98b71e | `make ci` (run of `.ci/run`), `make mutants` |

Every `make test` result in this table passed, or failed as listed, in the
run of `.ci/run` on commit a98b71e, whose RTL is that of this release. A
figure names the commit it was read from where that differs: the commits of
the lines of work merged at 1b91c02 for the runs made on them before the
merge, on RTL that differs from this release by the other lines of work,
and earlier commits for earlier releases. The figures of
earlier commits (`cloop-gain`, `top-usecases`, the long forms, the trace
comparisons, the placement of tg_chan, and the step, fade, DDS,
tone-deviation, ambiguity, rms, slip trial and group-delay sweep figures)
ran on the RTL of earlier releases and have not been rerun. The synthesis
figures come from `make synth-hier` on commit 8cb76d8, whose RTL is that of
this release.

## Known issues

Each line gives an open item and its reason. Tests and planted faults
that fail today are also named in `dv/known_failures.txt`, so that they are
reported without failing `make test` or `make mutants`.

- After a TRACK entry or a commit the slip detector arms only 2^(a+3) loop
  ticks after the last load or restore, once the smoother has settled (tg_sup
  specification, slip detection). A slip inside the smoother transient before
  then is not counted; at 100 Hz with a 1 kHz/s rate error that is up to
  194 ms after the load in BPSK (`make slip-handover`). The slip set runs in
  the 1 kHz loop, where the transient stays under 0.01 cycle, so only the
  model shows the rule handling a transient. The planted fault M62 (the
  commit disarm removed) survives top_commit, whose commit falls inside the
  settling wait, and is waived as the second of the two allowed.
- A lock forced onto a line about 7 dB or more below the carrier (±2f1 at
  0.8, 1.0 and 1.4 rad, -f1 at 0.8 rad and 45 dB-Hz) leaves TRACK for COAST
  30 to 58 ms after the force, because the lock filter falls faster than its
  normaliser (`make falselock-coast`). COAST's return test then compares the
  line's power with a reference taken on the carrier, so the channel stays
  on the line and the lock is never flagged (the sixth run of
  backend_falselock_set_long, a known failure). A sideband test for a
  channel that falls from TRACK to COAST with freq_lock set was built and
  flagged that force 64.5 ms after it, but it is not in this release: a
  carrier that fades in TRACK falls to COAST the same way, and on noise alone
  the fit gives a false-lock verdict in 31 to 55 % of tests (reference model,
  use case 2 tone sets), which would step a fading channel off its carrier.
  The test needs a condition that the lines are present before it can be
  used there. Among four channels a test in TRACK can wait about 131 ms.
- In the line search a noise candidate in the inner guard band of sub-band
  ±1 is reported for recentring toward the nominal, which costs a dwell.
  The line search at 256 ksym/s detects only from about 55 dB-Hz (x²) and
  65 dB-Hz (x⁴) on the back-end bench, so the line tests run at 60 and
  70 dB-Hz. `make trials-sc-line45` keeps the 45 dB-Hz case and has not been
  run. The return from COAST at line rates, with the reduced FLL gains, and
  freq_lock at 1 ksym/s and 5 dB Es/N0 have not been tested.
- Use case 4 at 1 ksym/s and 35 dB-Hz (`make trials-sc-template
  SC_TEMPLATE_MODS=bpsk`) is a miss after three attempts. The symbol
  amplitude S now restarts with a gear at every PULL_IN and COAST entry and
  reads 0 for 16 symbols after it (demod_gear), yet in the run of commit
  58da415 the FLL_WIDE frequency of three of four channels moved 0.2 to
  1.5 ms after the PULL_IN entry, while S was 0, by up to ±2 kHz within
  16 ms, and ran away to tens of kHz. A low S at the pull-in entry is
  therefore not the cause, and what moves the symbol FLL_WIDE at 1 ksym/s
  without the S-normalized terms has not been found. Every PULL_IN ended on
  its time-out. The lock time of the template search, TRACK within 1.5 s,
  is set in doc/verification.rst from the design's own timings and is not a
  requirement figure. The QPSK and UQPSK template trials and the template at
  16 and 32 ksym/s on the RTL have not been run.
- The BPSK BER trial was run at 0.5 s of signal per seed instead of 0.8 s.
  Seed 1 alone holds 78 errors at 6.79 dB and passes only when pooled with
  seed 2 (`make trials-sc-ber-report`, commit 71ad335). The loss came mostly
  from the symbol timing jitter, which a third gain step of the timing loop
  now halves. The model (`make ber-model`) puts the remaining loss at about
  0.05 dB for the boundary sample split and 0.07 dB for zero soft values, and
  the measured losses lie about 0.1 dB above the model's for a reason not
  found. The default form of the target in one job has not been run.

- The freq_lock set test refuses an error of P df Ts = 0.04 at every point
  at 256 ksym/s and in BPSK and UQPSK at 1 ksym/s. In QPSK at 1 ksym/s
  freq_lock reads set in 8.2 % of lock updates at 5 dB Es/N0 and 0.14 % at
  10 dB, against 0.1 % (`make cloop-freq-lock-set`, commit c659493, which
  fails on these two points), a miss after two attempts. A filter long
  enough to refuse it there would take 16 s. In QPSK at 1 ksym/s the 95 %
  time to set plus the 256 symbols of COSTAS reaches the end of the template
  trial's lock time. The first freq_lock after a load now comes 128 + 2^13
  symbols (32.5 ms) after the load at 256 ksym/s instead of 8.5 ms, and the
  carrier-path indicators are kept that much longer after a PLL to COSTAS
  switch. The long line tests have not been rerun with the change.
- The symbol FLL_NARROW error now leaves the symbol pipeline at a quarter
  and is limited at ±64 rad, so its QPSK gain at 5 dB Es/N0 reads 0.965
  (`make cloop-gain`). It has not been measured at 1 ksym/s, where an update
  holds at most one term. Noise in the power estimate lifts the carrier
  FLL_WIDE and FLL_NARROW gains at 35 dB-Hz by about 7 % on the bench (5 %
  in the model). The back-end SC line tests passed with the change on its
  own line of work (bpsk and uqpsk long forms), and the other `cloop-gain`
  rows were not measured again.
- UQPSK phase steps (DR18): `make trials-sc-step` has 4 of its 16 angles
  run, 50.6 to 84.4°, and `make trials-sc-step90` 4 of its 8, 85.1 to
  89.3°. Every channel left TRACK for COAST 6.1 ms after the step, came
  back 102 to 118 ms later and ended on the 0/180° grid. The angles from
  90.7 to 94.9° have not been run. A channel that left TRACK more than
  125 ms after its step, once the others had held, would not keep the run
  open.
- The FLL gain trial (`trials-sc-fll`, DR17, about 5 hours per modulation
  here) and `trials-sc-line45` have not been run. The QPSK hold
  (`trials-sc-hold`, DR21) needs 13.5 s of signal, more than a day on this
  bench. The open-loop gains of `make cloop-gain` stand in for the FLL
  gain figure.
- A PM to BPSK commit in TRACK (DR5) used to lose phase and frequency lock
  5.7 ms after the switch, because the symbol filters start empty and the
  supervisor counted their low indicators. A switch from PLL to COSTAS now
  restarts the symbol path and the status keeps the carrier-path
  indicators until the symbol filters are full, and top_commit passes. The
  long form (`make top-commits`) has not been run with the change. Whether
  the symbol amplitude is right for the new input when the handover ends
  has not been measured.
- The symbol FLL_WIDE error saturates at ±16 rad (29 kHz), so below the
  line-search crossover and above about 58 ksym/s the outer part of its ±Rs/2
  range pulls in at a limited rate. The timing-lock indicator needs a symbol
  SNR above 0 dB, so at 35 dB-Hz it cannot set at the highest symbol rates.
- Below a symbol amplitude of about 180 LSB, S reads high because the M4
  mean has no fraction bits: 1.24 times the amplitude at 34 LSB, the symbol
  level at 1 ksym/s and 35 dB-Hz, and 1.33 at 76 LSB (`make
  demod-gear-model`). The SNR and the loop gains normalized by S are wrong
  there. After a long COAST the return test follows S at the gear reached in
  COAST. A modulation commit between PM and a suppressed-carrier mode during
  COAST keeps the power reference of the other kind of amplitude.
- UQPSK soft symbols of the I arm sit 0.4 dB below the target with Q 10 dB
  down, because one gain serves both arms. The PSK subcarrier loop and the
  Costas loops leave the data sign ambiguous. The UQPSK Q boundary sums
  average over 256 updates per position, so after a slip of the I count the
  offset follows with a time constant of 256 x 2^n I symbols (2 s at
  1 ksym/s and a ratio of 8), which has not been measured.
- The floor positions of the sideband test are fixed at ±750 and ±850 kHz.
  The widest-gap placement of the specification is not built, because with
  five tones it needs a sort over about 217,000 line offsets and must be
  restated first. The coincidence rule covers lines of two tones up to
  eighth order, and lines that meet through three or more tones are not
  covered. 100 and 50 kHz tones keep no position and give no verdict at 1.0
  and 1.8 rad, so such a channel has no false-lock protection. The position
  setup runs at every test start. `trials-carrier-lock` has not been rerun
  with the rule.
- The SBT_WINDOW field of LOOP_DWELL has no effect, because the extended
  sideband test integrates every position over a fixed 25 ms window.
- The setting generation (DR27) is built: tg_csr advances it, tg_acq
  tags requests and looks and drops a look whose channel moved on, and
  tg_sup drops stale results and verdicts and latches the false-lock step
  at the fit. backend_stale_look, backend_stale_nominal,
  backend_stale_fit_tone and top_stale fail on a deliberate-bug copy with
  the generation compares of tg_acq and tg_sup removed, and pass on the RTL
  (doc/verification.rst 5.8). backend_stale, backend_stale_fit_retune and
  top_stale_long disable the channel, which discards the look or test by
  itself, so they pass on that copy and do not show the generation. The
  long forms have not been run since the short forms were made.
- With two tones at 1.8 rad the PM search detects in 0.000 to 0.005 of looks
  at 38 dB-Hz and 0.275 to 0.400 at 41 dB-Hz (`make acq-stats`), because
  the largest single line carries only 0.115 of the power. tg_acq measures
  every pattern position but the candidate as two bins against twice the
  floor, and recentres on a candidate that the band edge leaves with fewer
  than three kept positions, so acq_pm_first18 and acq_pm_edge pass. With 50
  and 100 kHz tones both at 1.8 rad every position and line lies on
  multiples of 50 kHz, the fit cannot resolve the phase between the tones,
  and channel 0 of acq_pm_harmonic is detected 561.6 bins from its carrier
  (a known failure after three attempts). The sideband test's higher-order
  rule would leave no verdict there. The PM cycle count with five tones
  (about 13,100) is counted from the sequencer's steps, not measured.
- The ratio test takes the candidate's power as P[x] plus its larger
  neighbour, because at -10 kHz/s the carrier moves 1.26 bins during a
  four-frame look (63 % of use case 1 looks passed with P[x] alone, 100 %
  with the pair, none on noise alone in the model). P_second stays a single
  bin.
- A sideband test discarded while its steps, power writes or fit are
  still running holds the next test off until they end. Cover points for a
  discard in each of the three parts are hit by sup_sbt_discard, which also
  discards tests within 40 cycles of a read-out start.
- The back-end trial bench runs at 26 to 39 ms of signal per CPU minute and
  the top bench at about 14 to 26 ms. `make trials-uc1 N=100` has not been
  run. It was estimated at 140 to 160 minutes on eight cores before the new
  candidate rule, against the target of two hours. The trials of
  `trials-uc1 N=8` now lock at 120 to 220 ms and end 100 ms after TRACK,
  which puts 100 trials at about 90 to 130 minutes (doc/verification.rst
  8.2), an estimate that no full run has checked. Profiles of both benches
  (doc/verification.rst 8) put 93 % of the time in the design's own logic
  and about 1 % in bench code, so the rebuilt engines are the remaining way
  to the target.
- `make top-usecases` took 48.5 minutes on two jobs under a load of 10 to
  20 (73.4 CPU minutes), against the budget of 30 minutes on eight cores
  (DR29). It has not been timed on eight idle cores.
- `trials-narrow` now times each commit from the bandwidth in the
  channel status: a channel commits 30 ms after its configured bandwidth
  (300 or 100 Hz) has been applied in TRACK, so the 100 Hz channels wait
  for the loop's own step from 300 Hz. The trial bench builds with the
  change, but `trials-narrow` has not been run.
- At AGC targets below -12 dBFS the x⁴ acquisition branch is limited by
  rounding (3.4 LSB rms at -18 dBFS, rounding 18.5 dB below it), so QPSK
  acquisition should keep the reset target (tg_chan specification, signal
  levels). At -12 dBFS the channel stream sits 3 dB below the -22 dBFS the
  power-law scaling was designed for.
- Band edges (DR4): a recentre reports the carrier, not the candidate,
  and test positions outside the band are left out of the pattern test. The
  reference model gives one recentre in 40 of 40 runs of the four edge
  carriers and acq_edge matches the model, but `make backend-edge` has not
  been rerun. Where the largest tone offset exceeds about 1,780 bins the
  recentre limit is small, and at indices where a sideband can out-read the
  carrier the strongest qualifying maximum taken at the band edge could be a
  sideband.
- Trials not run, or run with far fewer trials than the acceptance asks,
  because the back-end bench simulates 6 to 39 ms per CPU minute:
  `trials-uc1` (8 of 100), `trials-rms` (run only in the 2 kHz loop),
  `trials-hold35`, `trials-gain`, `trials-narrow` (DR6), `backend-edge`
  after the recentre change, `backend-sweep`, the
  four-loop `trials-fade`, `trials-uc2` (4 of 200, before this release),
  `trials-falselock` (one run of 4 forces of 100), `make top-corners`,
  `top-commits`, `top-range` with its 300 ms hold. The fade figure has 4
  trials of an earlier case against the 100 of the acceptance. The trial
  bench (no coverage, X fast) runs about 1.75 times faster and gives output
  files identical to the test bench, but its runs are not checked with
  unique X.
- `trials-gain` cannot resolve its 10 % bound at 35 and 38 dB-Hz with a
  0.25 rad injection over 3.6 s (1-sigma range 0.89 to 1.16 and 0.92 to
  1.11 from the loop model), so a correct loop would fail it often. The
  discriminator gains of every loop are measured with the loop open by
  `make cloop-gain` instead.
- The forced false locks of the back-end bench move the plant so that a
  sideband lands on the NCO, because the bench cannot load the loop; a force
  in PULL_IN lands 4 ms after entry.
- The DDS word in the 10 Hz loop is within 1 LSB only from the settling
  time. In the 300 ms after the last narrowing step it is up to 5 LSB off.
  In every loop the word lies about +0.2 LSB above the true IF: the bench's
  DDS scale word for its 400 MHz reference, 1,002,159,036, is 0.267 above
  2^32 f_s/f_ref, which gives +0.200 LSB at 70 MHz by the specification's
  formula (computed, not measured apart).
- In the group-delay sweep (`make top-delay`) the VGA model scales noise
  and signal together, so the -36 and +36 dB runs give almost the same ADC
  samples and agree within 0.001 ns. The level axis shows that the AGC
  reaches both ends of its range, and the sweep gives 8 independent delay
  figures, not 16.
- Modules above about 600 lines of logic were split: tg_sup_fit (538 lines
  with tg_sup_fit_pkg), tg_sup_chan (557, with tg_sup_chan_cfg and
  tg_sup_chan_slip), tg_acq (483), tg_acq_fit (501) and tg_acq_search (568,
  with tg_acq_engine, tg_acq_window and tg_acq_carrier). The two filter
  engines of tg_chan share tg_chan_dec2_mac for their products, sums and
  rounding, after which the chan tests pass against the model and the
  saturation proof of M39 holds; that last change was not trace-compared.
- Some code is still written more than once: tg_sup_fit_div and tg_rng_div
  are two serial dividers of the same form with different widths;
  tg_acq_setup holds its setup in registers that mirror the fields of the
  acq_setup_t record one by one instead of one record register; and the
  reference model's pattern fit for the PM carrier tests
  (process_look_fit) repeats parts of process_look. The restart gear and
  saturation helpers of tg_cloop now sit in tg_cloop_pkg, and the one-hot
  channel reads of tg_demod and tg_rng use pick_hot of tg_math_pkg.
- Timing after synthesis (doc/physical.rst 2.2, `make synth-hier`) is
  missed by six of ten units: tg_demod (-0.272 ns, a tg_mul product),
  tg_rng (-0.467 ns, the CORDIC rotation through its one-hot shifter and a
  45-bit adder), tg_cloop (-2.628 ns, from the symbol path's channel
  register into the lag-filter difference), tg_sup (-3.559 ns, from the
  acquisition report into a channel's centre register), tg_acq (-5.593 ns,
  from the pattern fit's position counter, fanout 243 before buffering) and
  tg_out (-28.654 ns, from the soft-symbol staging's read pointer to the
  event queue, not analysed). tg_cloop also keeps a 32 x 14 restore product
  above the 18 x 18 rule. tg_cloop, tg_sup, tg_acq, tg_demod and tg_rng are
  after their second attempt at this release's budgets, tg_out after none.
  Only tg_front and tg_chan (+0.463 ns, on an earlier release) have been
  placed; the others were not placed, because their synthesis fails. Cell
  area without the SRAM macros misses its budget in every unit but
  tg_front, 19.5 mm² in all against 9.4 mm², of which 6.55 mm² are the
  mapping's buffers, which placement removes and replaces by its own
  (tg_chan 1.76 mm² after placement). tg_cloop keeps 30 multipliers where
  one update's datapath needs far fewer, and tg_demod and tg_rng keep their
  per-channel state in flip-flops, because the shared-multiplier datapath
  and the state banks of those units are not built.
- Pin timing (interface section 1.1) is met in the tg_front layout, and its
  setup is met after synthesis by every design that faces the pins. Their
  hold at the pins (down to -0.520 ns at the fast corner, with ideal clocks)
  is left to the hold repair of layouts that have not been run. The
  budget's device figures are the ones the interface states as
  assumptions, not those of a chosen ADC, DAC, DDS or host.
- Layout is complete for tg_front only. The tg_csr layout is a miss
  after three runs: its third run passed global routing with +0.006 ns
  setup and +0.199 ns hold slack and was stopped 59 minutes into the first
  pass of detailed routing with 77,382 violations at 90 % (doc/physical.rst
  2.4). A tg_meas layout, with the
  utilization lowered to 20 % to place its 7,356 pins, passed clock tree
  synthesis with +0.01 ns setup slack and 5,664 hold buffers, and its third
  run was still in detailed routing with 26,789 violations after the first
  optimization pass, so tg_meas stands as a layout miss after three runs.
  No unit but tg_front meets its budgets, so the only new layout is that
  of tg_front against the pin budget. KLayout DRC and LVS sign-off and
  gate-level simulation of the routed netlists have not been run.
- The planted-fault table holds 52 rows (deliberate test faults, each
  applied to a copy). M1, M9, M11, M20 and M39 are proven equivalent by
  Yosys scripts under formal/mutants that `make mutants` runs, 45 are killed
  by their tests, and two survive and are waived. M37: its dwell count is
  read from the head of the rotating loop-state bank, which holds the served
  channel's value over the cycles the fault can reach, so the fault changes
  no output. M62: the commit disarm of the slip detector removed, which
  top_commit cannot see because its commit falls inside the handover's
  settling wait, where the detector is disarmed anyway. Rows on lines that
  moved carry their faults to the lines that now do those jobs, and M70 to
  M76 are new rows on the sideband position setup and fit, the freq_lock
  filter, the acquisition's two-bin powers and recentre, and the symbol
  amplitude restart. M32 is killed again by acq_probe after the pattern
  fit's change, for a reason not analysed.
- Every long test of `make test` now has a short form, with its former
  length kept as `<name>_long` under `make test-long`, but several short
  forms stay above the 4 CPU minutes aimed at: top_subc 14.2 (no short form,
  because its soft-symbol check needs about 135 ms), top_delay 11.4,
  backend_falselock 11.4 and backend_carrier_lock 11.2 (on the bench with
  coverage), top_index14 and top_range 10.4, top_commit 9.3, demod_gear 5.5,
  backend_falselock_set 5.2, backend_slip and backend_quick 4.7
  (dv/run_minutes.txt). A top-level run needs about 66 ms
  of signal for its lock. top_stall has no long form.
- What the short forms leave to the long forms: the short top_smoke,
  top_reset and top_uc1 end before the channel can lock, so the records in
  TRACK are checked only by their long forms; the short SC line tests run
  one channel inside sub-band 0, so sub-band stepping and four channels
  sharing the look queue are tested only by the long forms;
  backend_meas_tones starts every carrier on its nominal NCO word and does
  no acquisition. backend_quick, backend_slip, backend_falselock_set, the
  line tests and the sideband stale cases run on the bench without coverage.
  None of the long
  forms of the stale, falselock-set, carrier-lock, SC line, top_index14,
  top_range, top_delay, top_smoke, top_reset and top_uc1 tests has been run
  since the short forms were made.
- The top bench's cases other than top_restart start the schedule 2^16
  cycles after reset. top_restart stops and restarts it 20 to 32,774 cycles
  after an epoch with the channels in SEARCH on their nominal words, so the
  loop fields and carrier phase of a locked channel are not compared across
  a restart. A valid PPS edge that restarts a running schedule takes the same
  rule but has not been simulated at the top level, where the one-second PPS
  period is too long to run.
- Bench writes that the interface does not allow and that are not fixed:
  the top bench's global setup programs EPOCH_STEP for 100 epochs per second
  with EPOCH_COUNT 10, and its PSTRB check leaves BLOCK_LOG2 at 26 until the
  next write. In the back-end bench the configured set is present from reset
  with generation 0, and the stale cases' disable and tone commits were
  reported as made at any cycle rather than after the loop tick before those
  cases were rewritten, which has not been rechecked. The modulation,
  bandwidth and tone-index commits of the back-end bench now follow the
  interface.
- The run of `.ci/run` on a clean clone of commit a98b71e took 2,783 s
  (`ci: 2783 s`, 46 minutes) on 8 cores, against the goal of 60 minutes and
  the aim of 30. Lint and elab were clean, `make formal` passed 3 of 3,
  `make test` gave 109 passed and 1 failed (the listed acq_pm_harmonic),
  coverage was 98.2 % of lines and 91.7 % of branches, and the planted
  faults gave 45 killed, 5 proven and 2 waived. After that only the timing
  scripts, which `make ci` does not run, the README and the documents
  changed.

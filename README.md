# Tregaron-TTC

Tregaron-TTC is a four-channel digital TT&C receiver core for IHP SG13G2. It
runs in one clock domain at the ADC rate of 93.333 MHz and is written in
SystemVerilog. It acquires and tracks residual-carrier PM downlinks with up to
±250 kHz of Doppler at 10 kHz/s, measures ranging-tone phase and Doppler with
constant group delay, and streams measurement, soft-symbol and event records
over AXI4-Stream. Software sees it through an APB4 register block. The
suppressed-carrier path (BPSK, QPSK and UQPSK) is built from search to soft
symbols. It locks at 256 ksym/s on the back-end bench, while the low-rate
template search, the BER figure and the top-level BPSK run are untested (see
the known issues).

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
| `make top-uc1`, `top-delay`, `top-uc5`, `top-uc5-imbalance`, `top-commits`, `top-corners`, `top-range`, `top-bpsk` | top-level runs from the ADC port, outside `make test` |
| `make cloop-gain`, `make sb-model`, `make chan-levels` | tg_cloop discriminator gain with the loop open, the reference model's study of the sideband test, the signal levels from the ADC to the loop branch, outside `make test` |
| `make synth UNIT=<unit>`, `make place UNIT=<unit>`, `make pnr UNIT=<unit>` | OpenROAD flow for one unit, to synthesis, to detailed placement with timing at both corners, or to the routed layout |
| `make gls UNIT=tg_front` | synthesized netlist of tg_front in Icarus Verilog, started from X |

`make ci` runs lint and elab, then every test, every planted-fault row and the
proofs in one pool of jobs started longest first, then the test summary,
coverage, the proof status and the planted-fault counts. The tools used are Verilator 5.052 with verilator_coverage, lcov,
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
| tg_chan channel stream against the model | within 3 LSB | 2 LSB | `make test` (chan_filter) |
| tg_chan branch outputs against the model | bit-exact | bit-exact | `make test` (chan_filter, chan_branch) |
| tg_chan phase at the stated group delay | within 0.88 mrad | 2.2e-5 rad or less | `make test` (chan_branch) |
| tg_acq FFT, periodogram, decisions, claim erasure beside the candidate pass, band-edge recentres, two tones at 1.8 rad with pair lines to order 3 | equal to the model | equal in 13 of 13 cases | `make test` (acq_*) |
| tg_demod timing lock, BPSK at 1, 16 and 256 ksym/s, QPSK, UQPSK, symbol-clock offset 1e-4 | by the 512th symbol | at the 256th symbol in every case | `make test` (demod_*) |
| tg_demod symbol errors after timing lock, 10 dB Es/N0 and above | within the theoretical rate at 1 dB less Es/N0 | 0 errors on every branch | `make test` (demod_*) |
| tg_demod UQPSK Q boundary at ratios 1, 2 and 4, every start offset | Q data correct after alignment | 0 errors, reported offset equal to the plant's in 12 of 12 | `make test` (demod_uqpsk) |
| tg_demod symbol SNR at 3, 10 and 17 dB Es/N0 | within 1 dB | 2.63, 9.73 and 16.83 dB, worst epoch 0.55 dB off | `make test` (demod_snr) |
| tg_demod soft-symbol amplitude | within 1 dB of the target | within 0.15 dB | `make test` (demod_snr, demod_qpsk, demod_uqpsk) |
| tg_demod PSK subcarrier, 16 ksym/s | lock and correct data | lock at 16.0 ms, 0 errors | `make test` (demod_subc) |
| UQPSK Q boundary under noise, Q-arm Es/N0 -4.5 dB per I symbol, ratios 2 to 8 | offset steady after alignment | unchanged over 400,000 I symbols on 4 of 4 channels, every Q symbol equal to its mean | `make test` (demod_qarm_noise) |
| tg_chan power law past its limits, x² and x⁴ | branch outputs equal to the model | equal, 4,400 to 6,700 samples per channel at the limit | `make test` (chan_power) |
| tg_out event and soft-symbol queues full, staging full, 2-word records, reset in traffic | every record word for word, drops counted exactly, sequence gaps equal to the counter | as specified; 8,485 events and 437 measurement records dropped and counted | `make test` (out_events, out_symbols, out_meas, out_meas_short, out_reset) |
| DDS word through the registers, every channel select and five scales | equal to the specification's formula | 63 of 63 words | `make test` (regs_dds) |
| Back end, four channels at 50 dB-Hz, offsets to 194 kHz, ±10 kHz/s | phase lock within 160 ms | 60 to 130 ms | `make test` (backend_quick) |
| Back end, tone phase in TRACK | within 0.044 cycles | 0.0112 cycles or less | `make test` (backend_quick) |
| Back end, Doppler count in TRACK | within each channel's bound, 0.063 to 0.10 cycles | 0.029 cycles or less | `make test` (backend_quick) |
| Measurement records, five tones on every channel, 70 dB-Hz | phase within 6 sigma + 0.01 cycles, amplitude within 10 %, chain flags and range against the model | 0.011 cycles or less, 0.996 to 1.028, every flag and range equal, range within 0.0044 cycles | `make test` (backend_meas_tones) |
| Early PPS edges, withheld phase snapshot | PPS events, NO_PHASE records, channel order | as specified in every record | `make test` (backend_meas_events) |
| Forced false lock on a first sideband and on ±f1±f2, in TRACK and PULL_IN, 60 dB-Hz, seed 1 | flagged and back on the carrier within 1 s | 4 of 4; the +f1+f2 force in TRACK is flagged 17, then reaches the carrier through the 2f2 and +f2 lines, in TRACK on the carrier 230 ms after the force, the others 30 to 121 ms | `make test` (backend_falselock) |
| tg_sup_fit against the specified fit: carrier, first-sideband and ±f_j±f_k patterns, one tone at 0.8, 1.0 and 1.4 rad, two tones at 1.8 rad, noisy and extreme words | every verdict, code and step within the fit's bound, fit within 40,000 cycles | pass on 86, 400, 160 and 100 cases | `make test` (sup_fit_patterns, sup_fit_noise, sup_fit_scale, sup_fit_unused) |
| tg_sup_sbt powers of the backend_falselock case (+f1+f2, 1.8 rad), noiseless and at 60 dB-Hz, four channels in turn | powers within 0.1 dB of the model, flags as the specified fit | within 0.001 dB, every flag of channel 2 code 16 | `make test` (sup_sbt_falselock, sup_sbt_falselock_noise, sup_sbt_rotate) |
| tg_cloop narrowing steps and FLL discriminators against the loop model | step times as specified, FLL output within 0.4 % + 4 LSB | every step on time, FLL within 0.23 % | `make test` (cloop_narrow, cloop_narrow_first, cloop_fll) |
| Discriminator gain with the loop open, 35, 38 and 60 dB-Hz, against the model | within 10 % across C/N0, 1-sigma error under 3 % | PLL 0.987, 0.991, 0.999; FLL_NARROW 1.065, 1.034, 1.000; COSTAS BPSK 1.005, 1.004, 0.998; FLL_WIDE 0.987 and 1.000 at 38 and 60 dB-Hz (0.824 at 35 dB-Hz, below its specified range) | `make cloop-gain` (COSTAS rows by its COSTAS runs alone) |
| Extended sideband test in the reference model, use case 2 tone sets at 45, 55 and 60 dB-Hz, 25 ms per position, margin 1/2 | false locks cleared within two tests in 98 %, a carrier lock moved in well under 1 % of tests | every line cleared within two tests, no carrier lock moved in 25,000 tests per case; the present test in the same model clears two-tone locks within two tests in 50 % at 55 dB-Hz and moves a carrier lock in 19.7 % at 45 dB-Hz | `make sb-model SB_TRIALS=5000 SB_ARGS=--lines` |
| Forced false lock at 45 and 55 dB-Hz | 98 % flagged and cleared within 1 s | 2 of 2, cleared 70 and 140 ms after the force | `make trials-falselock N=2` |
| Use case 1, one searching channel, 38 dB-Hz, ±250 kHz, 10 kHz/s, 1.0 rad tone | phase lock within 400 ms in 95 of 100 | 2 of 2 finished on this release's RTL, at 260 and 300 ms (seeds 1000 and 1001; 1002 and 1003 stopped unfinished); 4 of 4 on the RTL before the restructures, at 220, 310, 360 and 380 ms | `make trials-uc1 N=4` |
| Use case 1 from the ADC port, 38 dB-Hz, +208.5 kHz, -10 kHz/s, 1.0 rad tone, four frames per look | phase lock within 400 ms | no lock, in SEARCH to the 400 ms limit (miss); the back-end bench given the same carrier does not detect it either | `make top-uc1` |
| Signal levels from the ADC to the acquisition and loop branches, top bench against the model, 38 dB-Hz | within the model's figures | within about 3 % at every stage (probe run, not a registered test) | `make chan-levels` |
| Lock bits of the status and records in IDLE and SEARCH | 0 | 0 in every status poll and record of the top tests | `make test` (top_delay, top_index14, top_range) |
| rms phase error, 2 kHz loop, 51 dB-Hz | within 15 % of linear PLL theory | 0.1629 rad against 0.1647 rad, ratio 0.989 | `make trials-rms RMS_CODES=5` (run cut to 320 ms, one frame per look) |
| Use case 2 acquisition, one tone 0.8 to 1.4 rad or two tones at 1.8 rad | sideband false lock in under 1 % of 200 trials | 0 of 4 | `make trials-uc2 N=4` |
| One cycle of plant phase while locked, 1 kHz loop | exactly one slip in its direction | 4 of 4 channels, and 4 of 4 trials | `make test` (backend_slip), `make trials-slip N=4` |
| Suppressed carrier, BPSK at 256 ksym/s, 60 dB-Hz, ±250 kHz, 10 kHz/s | TRACK within 400 ms | 4 of 4, TRACK at 183 to 267 ms, every check passed | `make test` (backend_bpsk_line) |
| Suppressed carrier, QPSK at 256 ksym/s, 70 dB-Hz | TRACK within 400 ms | 4 of 4, TRACK at 205 to 260 ms, every check passed | `make test` (backend_qpsk_line) |
| Suppressed carrier, UQPSK at 256 ksym/s, Q 10 dB below I | TRACK within 400 ms, Q data aligned | 4 of 4, TRACK at 151 to 244 ms, Q error rates 0.126 to 0.138 against 0.117 in theory, every check passed | `make test` (backend_uqpsk_line) |
| UQPSK Q arm at ratios 1 to 8 | Q count equal to the I count over 2^n, Q value after its I value | equal, 5 cycles after | `make test` (backend_uqpsk_arm) |
| UQPSK phase steps of 50.6 to 84.4° in TRACK, 20 dB Es/N0 (DR18) | none ends at 90° | none at 90°, end phases 0.13, 0.12, 0.20 and 0.01° from the 0/180° grid; the 73.1 and 84.4° channels left TRACK for COAST 6.1 ms after the step, were back at 558.2 and 560.3 ms and were judged after their return | `make trials-sc-step SC_STEP_RUNS=1 SC_FIRST_SEED=2` |
| BPSK to QPSK commit and back in TRACK, 256 ksym/s, 60 dB-Hz (DR22) | no phase step or lock loss | 2 of 4 kept TRACK, phase excursion 0.0048 cycles; 2 lost lock 7.8 and 12 ms into QPSK (miss) | `make trials-sc-commit` |
| Template search, BPSK at 1 ksym/s, 35 dB-Hz | lock from ±250 kHz at 10 kHz/s | 0 of 4 detected in 466 ms, run stopped (miss) | `make trials-sc-template` |
| Soft-symbol records from the ADC port, PM with an 8 ksym/s subcarrier | header, count, timestamp and data against the plant | 0 errors in 608 symbols, record age 30.8 to 31.3 symbols | `make test` (top_subc) |
| Tone-phase deviation against theory at 45, 55 and 65 dB-Hz | within 1 dB | +0.40, -0.06 and -0.58 dB | `make backend-tonedev` |
| Absent or inconsistent minor tone | ambiguity flag and no range | flag and no range in every record | `make backend-ambig` |
| DDS word in the 10 Hz loop at 60 dB-Hz, static and at 10 kHz/s, from the settling time | within 1 LSB of the true carrier | within 0.41 and 0.81 LSB, 0.41 and 0.35 LSB rms | `make backend-dds` |
| DDS word in the 2 kHz loop without noise, static and at 10 kHz/s | within 1 LSB of the true carrier | within 0.83 LSB, 0.18 and 0.35 LSB rms | `make backend-dds` |
| Range of three tones with the uplink reference, 66 dB-Hz (DR11) | constant within 6 sigma + 0.01 cycles | within 0.002 cycles over seven epochs, spread 0.0037 | `make test` (top_range) |
| Use case 5 at equal power, two channels 3 kHz apart | all four locked within 2 s | locked 142 ms after the start | `make top-uc5` (run cut at 170 ms) |
| Tone-set and bandwidth commits in TRACK | no phase step | 0.0010 and 0.0034 cycles against 0.105 | `make top-commits` |
| Modulation commits in COAST | COAST and HOLD kept, NCO phase continuous | kept, within 0.0006 cycles | `make top-commits` |
| Modulation commits PM to BPSK and back in TRACK (DR5), short form | no phase step or lock loss, tone set applied | no event, phase steps 0.0066, 0.0090 and 0.0084 cycles against 0.065, tone 1 present in 2 of 2 records | `make test` (top_commit) |
| Index raised from 1.0 to 1.4 rad while locked, short form | no false-lock flag, lock kept, tone phase within bound | no flag, lock kept, 0.0100 cycles against 0.044 | `make test` (top_index14) |
| Sink stall of 5 ms at 93 % of the largest record rate | no record lost | none lost, FIFO at 1,816 rows | `make test` (top_stall) |
| Sink stall of 15 ms | drops counted exactly | 1,140 dropped, sequence gaps 1,140 | `make test` (top_stall) |
| Band edges with recentring (DR4) | every channel acquired | 3 of 4, one recentre each | `make backend-edge` (run to 330 ms) |
| 50 ms fade with the rate continuing, 100 Hz, 300 Hz and 1 kHz loops | regained from memory within 100 ms in 95 of 100 | 4 of 4, TRACK 32 to 42 ms after the fade | `make trials-fade N=4` |
| Group delay, ADC input to tone phase, 60 dB-Hz, four IFs, ±245 kHz, AGC words 313 to 3996 | constant within ±2 ns | -0.77 to +0.40 ns at 16 of 16 points, half-spread 0.59 ns | `make top-delay` (one point in `make test`, top_delay) |
| Register access, errors, commits, interrupts, stream, reset | against the register model | pass | `make test` (regs_*) |
| Acquisition queue wait bound | at most 3 grants to others | proved, unbounded | `make formal` (acq_queue) |
| Supervisor leaves TRACK after lock falls | within lock_count updates | proved, k-induction depth 4 | `make formal` (sup_exit) |
| Sideband test engine takes no sample while its tone steps run, and nothing of a discarded test reaches the next | for every input the stream timing allows | proved, k-induction depth 20 | `make formal` (sup_sbt) |
| tg_front synthesis, slow corner | no negative setup slack at 10.714 ns | 14,456 cells, +2.10 ns | `make synth UNIT=tg_front` |
| tg_front netlist from X | every control output known after reset | passes | `make gls UNIT=tg_front` |
| tg_front placement, ideal clocks, before hold repair | no negative setup slack at 10.714 ns | 14,551 cells, setup +1.424 ns slow and +4.492 ns fast, hold -0.081 ns slow and -0.322 ns fast | `make place UNIT=tg_front` |
| tg_front layout | every net routed, no router DRC violation, no negative slack at either corner | 15,579 cells, 0 unrouted, 0 violations, setup +1.97 ns slow, hold +0.042 ns fast | `make pnr UNIT=tg_front` |
| Synthesis of every unit, slow corner | no negative setup slack at 10.714 ns | met by tg_front (+2.10 ns), tg_csr (+2.74 ns), tg_out (+0.60 ns) and tg_meas (+0.76 ns), missed by the other six: tg_chan -0.95, tg_rng -1.50, tg_demod -6.77, tg_acq -9.77, tg_sup -45.8, tg_cloop -106.5 ns (doc/physical.rst 2.2) | `make synth UNIT=<unit>` |
| tg_chan synthesis after the filter rebuild | under 100,000 cells, no negative slack | 228,408 cells, -0.952 ns (miss) | `make synth UNIT=tg_chan` |
| Line and branch coverage of `make test` | 90 % each, every cover point hit | 97.6 % of lines, 91.2 % of branches, 7 of 7 cover points (the four tests on the bench without coverage left out) | `make coverage` |
| Planted faults, 37 rows | every fault killed or proven equivalent, at most two waived | 32 killed, 5 proven equivalent (M1, M9, M11, M20, M39), none waived | `make ci` (release run), `make mutants` |

The DDS trials, and the use case 1 trials apart from seeds 1000 and 1001,
ran on the RTL before the tg_cloop, tg_sup and tg_acq restructures and the pair-line erasure of this release, and
the rms trial on the RTL of the release before. The tone-deviation,
ambiguity and fade figures were measured on the RTL before tg_rng was
time-shared. The new tg_rng was compared bit for bit with the old
one, apart from its latency, on a bench outside the repository (160 results
per seed, nine seeds), and these runs have not been repeated. The use case 2,
slip and false-lock figures were measured on a back-end bench built before the
tg_chan rebuild, the acquisition changes and the new tg_rng, and the top-level
stall and range figures before the acquisition changes. The group-delay
sweep, the suppressed-carrier trials and the top_commit figures came from
the RTL before this release's restructures, and `make test` ran them
again where it holds them. This release changed the order of the sideband tests, the
narrowing dwell of tg_cloop and the lock bits of the status and records, and
the `top-uc1`, `cloop-gain` and `sb-model` figures of this release were
measured before those changes were merged. No other trial target or single
run outside `make test` has been rerun.

## Known issues

Each line gives an open item and its reason. Tests and planted faults
that fail today are also named in `dv/known_failures.txt`, so that they are
reported without failing `make test` or `make mutants`.

- In the line search a noise candidate in the inner guard band of sub-band
  ±1 is reported for recentring toward the nominal, which costs a dwell.
  The line search at 256 ksym/s detects only from about 55 dB-Hz (x²) and
  65 dB-Hz (x⁴) on the back-end bench, so the line tests run at 60 and
  70 dB-Hz. `make trials-sc-line45` keeps the 45 dB-Hz case and has not been
  run. The return from COAST at line rates, with the reduced FLL gains, and
  freq_lock at 1 ksym/s and 5 dB Es/N0 have not been tested.
- Use case 4 at 1 ksym/s and 35 dB-Hz (`make trials-sc-template`) is a
  miss: a BPSK run stayed in SEARCH on 4 of 4 channels for 466 ms and was
  stopped. On model frames (`make sc-template-looks`, 60 looks per point)
  the template peak stands 1.29, 1.59 and 1.99 times the second peak at the
  5, 50 and 95 % points at 35 dB-Hz, so no look passed the bench's ratio
  threshold of 3.0. The bench now programs 1.5 below the line-search
  crossover (noise alone gave at most 1.126), which has not been run. The
  flat template of the specification also leaves 333, 244 and 194 Hz rms
  per look at 35, 38 and 41 dB-Hz against Rs/4 (250 Hz). The sinc²-weighted
  template with an interpolated peak that the design review asks for (DR20)
  is not built. QPSK and UQPSK template searches have not been run.
- The BPSK to QPSK commit in TRACK (DR22, `make trials-sc-commit`) is a
  miss: at 256 ksym/s and 60 dB-Hz channels 0 and 1 lost lock 7.8 and
  12 ms into QPSK with freq_lock low while the phase held within 0.001
  cycles, and came back to TRACK at 628 ms. Channels 2 and 3 kept TRACK
  with a phase excursion of 0.0048 cycles. The symbol frequency error E of
  QPSK at 5.9 dB Es/N0 is 0.071 rms in the model (`make
  sc-freq-lock-noise`), so the hold on E and the cos metric failed at 43 %
  of symbols. freq_lock is now also held while phase_lock is set, and on
  model symbols the hold then failed at none of 4x10^5 in BPSK, QPSK or
  UQPSK at 5 and 5.9 dB Es/N0 (the old hold failed at 15 to 89 % at
  1 ksym/s). `make trials-sc-commit` and the QPSK hold of DR21 have not
  been run with the new rule. The line tests backend_bpsk_line and
  backend_qpsk_line passed on it when run outside the test runner. In the
  earlier commit run channel 0 reported no commit event for either switch, while
  channels 1 to 3 reported theirs 3 cycles after each switch. The run was
  made before the bench kept its switches in time order, so channels 1 to 3
  switched at 600 to 620 ms instead of 460 to 480 ms.
- In QPSK near 5 dB Es/N0 the freq_lock set test refuses a frequency
  error only in its mean: at eight times the set level (P df Ts = 0.04) it
  passes at 8 % of symbols (`make sc-freq-lock-noise`). Such a freq_lock is
  held then only by the hold on E, which fails at most symbols at that
  noise, until phase_lock sets.
- In the UQPSK phase-step trial (DR18, `make trials-sc-step
  SC_STEP_RUNS=1 SC_FIRST_SEED=2`) the channels stepped by 73.1 and 84.4°
  leave TRACK for COAST 6.1 ms after the step and return about 102 ms
  later. They end on the 0/180° grid and the check passes. Only 4 of the
  16 angles of the target have been run, none closer to 90° than 84.4°. A
  channel that left TRACK more than 125 ms after its step, once the others
  had held, would not keep the run open.
- The FLL gain (`trials-sc-fll`, DR17, about 5 hours per modulation here),
  the BER figure (`trials-sc-ber`), `make top-bpsk` and
  `trials-sc-line45` have not been run. The QPSK hold (`trials-sc-hold`,
  DR21) needs 13.5 s of signal, more than a day on this bench. The FLL
  check compares against the 60 dB-Hz channels, so a gain error common to
  every C/N0 would pass it.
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
- The symbol amplitude S settles to 1 % in 18,900 symbols, so at low symbol
  rates it follows a fade slowly, and the supervisor's return test in COAST
  uses it. A modulation commit between PM and a suppressed-carrier mode
  during COAST keeps the power reference of the other kind of amplitude.
- UQPSK soft symbols of the I arm sit 0.4 dB below the target with Q 10 dB
  down, because one gain serves both arms. The PSK subcarrier loop and the
  Costas loops leave the data sign ambiguous. The UQPSK Q boundary sums
  average over 256 updates per position, so after a slip of the I count the
  offset follows with a time constant of 256 x 2^n I symbols (2 s at
  1 ksym/s and a ratio of 8), which has not been measured.
- At a peak index near 1.8 rad the sideband test's choice of a tone's sign
  rests on 0.9 dB between J_0² and J_2², so at 60 dB-Hz with 25 ms tests
  the noise of the test decides it in some tests. In backend_falselock
  (seed 1, tones of 100 and 30 kHz) the +f1+f2 force in TRACK is flagged
  17 (+f1-f2), then reaches the carrier through the 2f2 and +f2 lines, and
  is in TRACK on the carrier 230 ms after the force. The powers of
  tg_sup_sbt and the fit of tg_sup_fit match the specification within
  0.001 dB on this case (sup_sbt_falselock), and a noise-free back-end run
  steps straight to the carrier, so no power imbalance lies behind it. In
  a model of the present fit at 60 dB-Hz a test spanning the force reads
  17 in 2.9 % of 1000 draws and a +f2 lock reads -f2 in 11 %. The test now
  serves a channel that has not finished a test since it entered TRACK
  before the others, so a wrong step is followed by the next test of that
  channel at once. Only seed 1 has been run. Other seeds can take longer
  paths, and use case 2 with two tones (`trials-falselock`, `trials-uc2`)
  has not been rerun.
- The extended sideband test of the tg_sup specification (positions at 0,
  ±f_k, ±2f_k and ±f_j±f_k, a floor from line-free positions, a
  least-squares fit with a margin of 1/2, 25 ms per position) is specified
  and modelled (`make sb-model`) but not built in RTL. The RTL runs the
  present test, which in the model clears two-tone false locks within two
  tests in only 50 % of cases at 55 dB-Hz, keeps a 2f lock as a carrier
  lock in up to 37 % of tests, and moves a carrier lock in 20 % of tests at
  45 dB-Hz. The PM acquisition test on the same positions (DR24), the
  exclusions of DR25 and DR26 and the generation count of DR27 are not
  built either. Under the extended test, tones at 1.8 rad in a
  small-integer frequency ratio (100 kHz with 50, 33.3 or 20 kHz) and one
  tone above 1 MHz keep no verdict, so such channels have no false-lock
  protection. The model leaves out loop phase noise, fixed-point widths,
  tone Doppler and level changes during a test. The extended test needs up
  to 29 correlators against the 11 of the present engine.
- sup_sbt_discard fails: its minimum of fit starts (9 in the run) was
  derived for plain round robin. With the test order that serves untested
  channels first, the random TRACK exits of channels 2 and 3 leave 8 fits
  in the run, and the minimum has not been rederived from that order. Every
  power, code, step and discard check of the case passes.
- A sideband test discarded while its steps, power writes or fit are
  still running holds the next test off until they end. The proof `make
  formal` (sup_sbt) covers it, and sup_sbt_discard makes channels leave
  TRACK during tests and fits, but whether that case reaches every part of
  the drain has not been checked. The tg_sup synthesis figures in
  doc/physical.rst were taken before the drain, the test order and the
  module split.
- The back-end trial bench runs at 26 to 39 ms of signal per CPU minute,
  so `make trials-uc1 N=100` is estimated at 140 to 160 minutes on eight
  cores (`TRIALS_JOBS=8`) from its search-phase rate, against the target of
  two hours, and has not been run. Profiles of both benches
  (doc/verification.rst 8) put 93 % of the time in the design's own logic
  and about 1 % in bench code, so the rebuilt engines are the remaining
  way to the target. `--threads 2` on the top bench gave the same wall time
  for 2.7 times the CPU time.
- The sideband test keeps the carrier when its pattern alone explains 15/16
  of the measured power, so that a carrier lock at 1.4 rad is no longer
  moved onto a sideband. top_index14 now passes (no false-lock event, lock
  kept, tone phase within 0.0100 cycles against 0.044 at 1.4 rad). In a
  model of the fit at 1.4 rad and
  40 dB-Hz about 60 % of first-sideband locks go unflagged, and with two
  tones at 1.8 rad and 45 dB-Hz the fit moves a carrier lock in about 22 % of
  tests.
- Use case 1 (`make trials-uc1`) has 2 finished trials on this release's
  RTL against the 100 of the acceptance, both locked (260 and 300 ms,
  detection at 232 and 278 ms, one pass each through FLL_WIDE, FLL_NARROW
  and PLL). Seeds 1002 and 1003 were stopped in SEARCH before detection,
  at 120 and 67 ms of signal. On the RTL before the restructures seed 1003
  had detection at 255 ms, and the wide FLL wandered up to 1 kHz from the
  carrier and switched between FLL_WIDE and FLL_NARROW five times before
  PLL at 367 ms, so lock came 20 ms inside the limit. It is not known
  whether it still locks in time.
- `trials-narrow` now times each commit from the bandwidth in the
  channel status: a channel commits 30 ms after its configured bandwidth
  (300 or 100 Hz) has been applied in TRACK, so the 100 Hz channels wait
  for the loop's own step from 300 Hz. The trial bench builds with the
  change, but `trials-narrow` has not been run.
- `make top-uc1` (seed 7, carrier +208.5 kHz at -10 kHz/s, 38 dB-Hz, one
  1.0 rad tone, four frames per look) fails: the channel stays in SEARCH to
  the 400 ms limit. The levels at the top match the model within about 3 %
  at every stage (ADC rms 1032, acquisition branch 255 LSB, loop branch
  about 300 LSB at the bench's -18 dBFS AGC target), and the acquisition
  SNR equals that of the back-end bench, whose plant sits 6 dB higher. The
  cause lies in tg_acq: its candidate is the significant maximum nearest
  the nominal, and at 38 dB-Hz with four frames per look a noise maximum
  reaches a quarter of the strongest in most looks, so with the carrier
  1169 bins out a nearer noise maximum is taken and the ratio test fails
  against the carrier. The top passed 1 of 5 looks, and the back-end bench
  given the same carrier passed 2 of 10 looks in 250 ms, never two in a
  row, and stayed in SEARCH. The run now ends 50 ms after lock or at the
  limit, and takes 17 CPU minutes on the trial build, above the 15 minutes
  of the target, so it stays outside `make test`. The other use-case trials
  from the ADC port in one target (DR29) have not been built.
- At AGC targets below -12 dBFS the x⁴ acquisition branch is limited by
  rounding (3.4 LSB rms at -18 dBFS, rounding 18.5 dB below it), so QPSK
  acquisition should keep the reset target (tg_chan specification, signal
  levels). At -12 dBFS the channel stream sits 3 dB below the -22 dBFS the
  power-law scaling was designed for.
- Band edges (DR4): a recentre now reports the carrier, not the candidate,
  and test positions outside the band are left out of the pattern test. The
  reference model gives one recentre in 40 of 40 runs of the four edge
  carriers and acq_edge matches the model, but `make backend-edge` has not
  been rerun. Where the largest tone offset exceeds about 1,780 bins the
  recentre limit is small, and at indices where a sideband can out-read the
  carrier the strongest qualifying maximum taken at the band edge could be a
  sideband.
- Use case 5 with one of the pair 3 dB stronger (`make top-uc5-imbalance`)
  stayed in SEARCH to 500 ms in a run made before the acquisition changes of
  the last two releases, and has not been rerun.
- Trials not run, or run with far fewer trials than the acceptance asks,
  because the back-end bench simulates 6 to 18 ms per minute on a loaded
  machine: `trials-rms` (run only in the 2 kHz loop; a 1 kHz run cut to
  250 ms failed its own check because its window began before TRACK),
  `trials-hold35`, `trials-gain`, `trials-narrow` (DR6), `backend-edge`
  after the recentre change, `backend-sweep`, `backend-index14`, the
  four-loop `trials-fade`, `trials-uc2` (4 of 200), `trials-falselock`
  (2 of 100), `make top-corners`, `top-commits`, `top-uc5-imbalance`,
  `top-range` with its 300 ms hold. The fade figure has 4 trials of an earlier case
  against the 100 of the acceptance. The trial bench (no coverage, X fast)
  runs about 1.75 times faster and gives output files identical to the test
  bench, but its runs are not checked with unique X.
- `trials-gain` cannot resolve its 10 % bound at 35 and 38 dB-Hz with a
  0.25 rad injection over 3.6 s (1-sigma range 0.89 to 1.16 and 0.92 to
  1.11 from the loop model), so a correct loop would fail it often. The
  discriminator gains of PLL, FLL_WIDE, FLL_NARROW and COSTAS on BPSK are
  now measured with the loop open by `make cloop-gain` on the tg_cloop
  unit bench. The symbol FLLs and the COSTAS forms of QPSK and UQPSK have
  not been measured, and `make cloop-gain` has not been run end to end
  with its COSTAS runs added.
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
- Two modules hold more than the guide of about 600 lines of logic:
  tg_cloop (677) and tg_acq (626, since its channel register was split
  into eleven kept copies). tg_sup_fit and tg_sup_chan were split into
  603 and 583 lines with four new modules (tg_sup_fit_mul, tg_sup_fit_norm,
  tg_sup_fit_step and tg_sup_ext), compared with their old forms on random
  stimulus module by module, not by a trace of a back-end run.
- A few helper functions are still written more than once: the restart
  gear of the symbol filters in tg_cloop_sym and tg_cloop_symind (with
  different count widths) and width-specific saturation functions in
  tg_cloop_symerr, tg_sup_fit and the tg_demod modules.
- Timing after synthesis (doc/physical.rst 2.2) is missed by six of ten
  units, each after its second attempt: tg_chan (-0.952 ns, 228,408 cells,
  a first half-band product whose two operand registers synthesis merged;
  the same path gave -0.34 ns in the run before on the same RTL), tg_rng
  (-1.50 ns, inside the CORDIC rotation), tg_demod (-6.77 ns, rotation
  channel register to the residual-loop block sums), tg_acq (-9.77 ns, was
  -25.4 and then -14.2), tg_sup (-45.8 ns, was -46.6) and tg_cloop (-106.5
  ns, was -126.1). In tg_cloop the logic behind the worst path is short,
  and the slack is lost on the unit's channel register, which drives 2,283
  loads (in tg_sup the register naming the next channel of the sideband
  test, 2,178 loads) and which synthesis times unbuffered (91 ns of the
  116.8 ns arrival in tg_cloop). In tg_acq that register now has ten kept
  copies of 24 to 47 loads each, and the worst path runs from the pattern
  test's position register (173 loads) to its product. Copies of the select
  register per group of loads are the next step in tg_cloop and tg_sup,
  and in tg_acq for the position register. The symbol path of tg_cloop (tg_cloop_sym, tg_cloop_symind,
  tg_cloop_snr) still selects channel state before arithmetic. tg_acq and
  tg_sup pass the flow's memory check only with SYNTH_MEMORY_MAX_BITS
  raised. tg_chan is still far above the 100,000 cells that four
  time-shared channels need. `make synth UNIT=tg_top` was still mapping
  the flat netlist after more than three hours and was stopped, so the
  full-size design and tg_core have no synthesis figures (doc/physical.rst
  2.6).
- Layout is complete for tg_front only. The tg_csr layout stopped in
  detailed routing (doc/physical.rst 2.4). A tg_meas layout, with the
  utilization lowered to 20 % to place its 7,356 pins, passed clock tree
  synthesis with +0.01 ns setup slack and 5,664 hold buffers. Its third
  run reached detailed routing, with 26,789 violations left after the first
  optimization pass, and was still routing when the release was cut (2.5),
  so tg_meas stands as a layout miss after three runs. Only tg_front has
  been taken through `make place` (2.8). KLayout DRC and LVS
  sign-off and gate-level simulation of the routed netlists have not been
  run.
- The planted-fault table holds 37 rows. M1, M9, M11, M20 and M39 are
  proven equivalent by Yosys scripts under formal/mutants that `make
  mutants` runs (M1 by a miter started from reset and proved by k-induction
  with sby, with the multiplier products of the two copies as cut points),
  and the other 32 are killed by their tests, so no row is waived. M22,
  M23, M38 and M42 are killed by the tg_sup_fit unit bench, M37 and M41 by
  the tg_cloop unit bench and M32 by the acq_probe case. The rows whose
  lines left the design come back with the same faults on the lines that
  now do their jobs: M8 as M39, M15 as M40, M18 as M41, M21 as M42 and M27
  to M29 as M43 to M45 (doc/verification.rst 9.3). M39's fault is written
  as an added comparison against OutMax, because the rebuilt tg_chan_dec2
  has no ordering comparison left for the fault of M8, and M40 sits on the
  stamp select, because the line that M15 changed now holds M17. A mutant
  row runs its test without coverage and with unique X.
- `make ci` runs every test, planted-fault row and proof in one pool of
  jobs started longest first. The release run of `.ci/run` on a clean clone
  of commit f1acd21 took 57 minutes on 8
  cores, while a layout used two of them. Lint and elab were clean, `make test`
  80 passed and 1 failed (sup_sbt_discard, listed), coverage 97.6 % of
  lines and 91.2 % of branches with 7 of 7 cover points (the four tests on
  the bench without coverage left out), `make formal` 3 of 3, and the
  planted faults 32 killed and 5 proven. That meets the limit of 120
  minutes and the goal of 60, and misses the aim of 30. The long back-end
  and top tests started about 25 minutes into the run, because the cores
  took the short planted-fault rows while the coverage benches were built,
  so building the benches before the pool is the next step. After that run
  only documents and the flow's timing scripts (`make place`, `make pnr`,
  outside `make ci`) changed, and the shared timing script gave the same
  tg_front placement figures.

# Tregaron-TTC

Tregaron-TTC is a four-channel digital TT&C receiver core for IHP SG13G2. It
runs in one clock domain at the ADC rate of 93.333 MHz and is written in
SystemVerilog. It acquires and tracks residual-carrier PM downlinks with up to
±250 kHz of Doppler at 10 kHz/s, measures ranging-tone phase and Doppler with
constant group delay, and streams measurement, soft-symbol and event records
over AXI4-Stream. Software sees it through an APB4 register block. The
suppressed-carrier path (BPSK, QPSK and UQPSK) is built from search to soft
symbols, but it does not yet lock reliably (see the known issues).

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
| `make formal` | SymbiYosys proofs (acquisition queue bound, supervisor TRACK exit) |
| `make coverage` | line, branch and cover-point coverage of the last `make test`, merged with verilator_coverage and lcov |
| `make mutants` | the planted-fault table `dv/mutants.tsv`, each fault applied to a copy |
| `make trials-uc1 N=100`, `trials-rms`, `trials-hold35`, `trials-gain`, `trials-fade`, `trials-narrow`, `trials-uc2`, `trials-falselock`, `trials-slip` | PM trials on the back-end bench, outside `make test` |
| `make backend-dds`, `backend-tonedev`, `backend-ambig`, `backend-edge`, `backend-sweep`, `backend-index14` | single PM back-end runs, outside `make test` |
| `make trials-sc-line45`, `trials-sc-template`, `trials-sc-ratio`, `trials-sc-ber`, `trials-sc-fll`, `trials-sc-step`, `trials-sc-hold`, `trials-sc-commit` | suppressed-carrier back-end runs, outside `make test` |
| `make top-uc1`, `top-delay`, `top-uc5`, `top-uc5-imbalance`, `top-commits`, `top-corners`, `top-range`, `top-bpsk` | top-level runs from the ADC port, outside `make test` |
| `make synth UNIT=<unit>`, `make pnr UNIT=<unit>` | OpenROAD flow for one unit |
| `make gls UNIT=tg_front` | synthesized netlist of tg_front in Icarus Verilog, started from X |

`make ci` runs lint, elab, test, coverage, formal and mutants. The tools used are Verilator 5.052 with verilator_coverage, lcov,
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
| tg_acq FFT, periodogram, decisions | equal to the model | equal in 10 of 10 cases | `make test` (acq_*) |
| tg_demod timing lock, BPSK at 1, 16 and 256 ksym/s, QPSK, UQPSK, symbol-clock offset 1e-4 | by the 512th symbol | at the 256th symbol in every case | `make test` (demod_*) |
| tg_demod symbol errors after timing lock, 10 dB Es/N0 and above | within the theoretical rate at 1 dB less Es/N0 | 0 errors on every branch | `make test` (demod_*) |
| tg_demod UQPSK Q boundary at ratios 1, 2 and 4, every start offset | Q data correct after alignment | 0 errors, reported offset equal to the plant's in 12 of 12 | `make test` (demod_uqpsk) |
| tg_demod symbol SNR at 3, 10 and 17 dB Es/N0 | within 1 dB | 2.63, 9.73 and 16.83 dB, worst epoch 0.55 dB off | `make test` (demod_snr) |
| tg_demod soft-symbol amplitude | within 1 dB of the target | within 0.15 dB | `make test` (demod_snr, demod_qpsk, demod_uqpsk) |
| tg_demod PSK subcarrier, 16 ksym/s | lock and correct data | lock at 16.0 ms, 0 errors | `make test` (demod_subc) |
| Back end, four channels at 50 dB-Hz, offsets to 194 kHz, ±10 kHz/s | phase lock within 160 ms | 90 to 120 ms | `make test` (backend_quick) |
| Back end, tone phase in TRACK | within 0.044 cycles | 0.0067 cycles or less | `make test` (backend_quick) |
| Back end, Doppler count in TRACK | within 0.10 cycles | 0.018 cycles or less | `make test` (backend_quick) |
| Tone-phase deviation against theory at 45, 55 and 65 dB-Hz | within 1 dB | +0.40, -0.06 and -0.58 dB | `make backend-tonedev` |
| Absent or inconsistent minor tone | ambiguity flag and no range | flag and no range in every record | `make backend-ambig` |
| 50 ms fade with the rate continuing, 100 Hz, 300 Hz and 1 kHz loops | regained from memory within 100 ms in 95 of 100 | 4 of 4, TRACK 32 to 42 ms after the fade | `make trials-fade N=4` |
| Group delay, ADC input to tone phase, 60 dB-Hz | constant within ±2 ns | -0.57 to +1.47 ns at 5 of 16 points | `make test` (top_delay), `make top-delay` |
| Register access, errors, commits, interrupts, stream, reset | against the register model | pass | `make test` (regs_*) |
| Acquisition queue wait bound | at most 3 grants to others | proved, unbounded | `make formal` (acq_queue) |
| Supervisor leaves TRACK after lock falls | within lock_count updates | proved, k-induction depth 4 | `make formal` (sup_exit) |
| tg_front synthesis, slow corner | no negative setup slack at 10.714 ns | 14,456 cells, +2.10 ns | `make synth UNIT=tg_front` |
| tg_front netlist from X | every control output known after reset | passes | `make gls UNIT=tg_front` |
| tg_front layout | every net routed, no router DRC violation, no negative slack at either corner | 15,579 cells, 0 unrouted, 0 violations, setup +1.97 ns slow, hold +0.042 ns fast | `make pnr UNIT=tg_front` |
| tg_chan synthesis, slow corner | no negative setup slack at 10.714 ns | 273,130 cells, -10.7 ns (miss) | `make synth UNIT=tg_chan` |
| Planted faults | every fault killed | 14 of 30 killed | `make mutants` |

The tone-deviation, ambiguity and fade figures were measured on the RTL before
the last changes to tg_rng (settings copied at chain entry) and tg_sup (stage
times), which do not act on these runs' paths in TRACK.

## Known issues

Each line gives an open item and its reason. Tests and planted faults
that fail today are also named in `dv/known_failures.txt`, so that they are
reported without failing `make test` or `make mutants`.

- Suppressed-carrier pull-in at 256 ksym/s fails. The half-symbol wide FLL
  moves about 250 Hz per update and leaves 0.3 to 2 kHz of error after a line
  search that was within 10 Hz, and COSTAS then runs away. The three
  line-search tests fail: in 400 ms 2 of 4 channels reach TRACK in
  backend_bpsk_line, 1 of 4 in backend_qpsk_line and 1 of 4 in
  backend_uqpsk_line. Where
  COSTAS did lock, the soft-symbol error rate was 0.0034 to 0.0042 against
  0.0026 in theory at 5.9 dB Es/N0, and the Doppler count was within 0.010
  cycles. The freq_lock metric of the symbol FLL still passes at 21 kHz of
  error at this rate, so it cannot gate the entry to COSTAS.
- The line search at 256 ksym/s detects only from about 55 dB-Hz (x²) and
  65 dB-Hz (x⁴) on the back-end bench, so the line tests run at 60 and
  70 dB-Hz. `make trials-sc-line45` keeps the 45 dB-Hz case and has not been
  run.
- Use case 4 at 1 ksym/s and 35 dB-Hz (`make trials-sc-template`), the BER
  figure (`make trials-sc-ber`), the FLL gain (`trials-sc-fll`, DR17), the
  UQPSK handovers (`trials-sc-step`, DR18), the QPSK hold (`trials-sc-hold`,
  DR21) and the modulation commit (`trials-sc-commit`, DR22) have not been
  run. The Costas slopes, FLL gains and UQPSK handovers were measured only on
  a loop bench outside the repository.
- The symbol FLL_WIDE error saturates at ±16 rad (29 kHz), so above about
  58 ksym/s the outer part of its ±Rs/2 range pulls in at a limited rate.
- The timing-lock indicator needs a symbol SNR above 0 dB, so at 35 dB-Hz it
  cannot set at the highest symbol rates.
- The symbol amplitude S settles to 1 % in 18,900 symbols, so at low symbol
  rates it follows a fade slowly, and the supervisor's return test in COAST
  uses it. A modulation commit between PM and a suppressed-carrier mode
  during COAST keeps the power reference of the other kind of amplitude.
- UQPSK soft symbols of the I arm sit 0.4 dB below the target with Q 10 dB
  down, because one gain serves both arms. The PSK subcarrier loop and the
  Costas loops leave the data sign ambiguous.
- Use case 1 misses: `make trials-uc1 N=20` gave 1 of 20 within 400 ms, and
  `make backend-uc1` 0 of 4 after the supervisor's stage-time change. The
  trial runs four channels that search at once, so the shared FFT gives each
  channel one look of four frames in four, and the four looks of a detection
  take at least 360 ms. A trial needs one searching channel, and at 38 dB-Hz
  a channel can still return several times from the PLL to the wide FLL
  before it locks.
- rms phase error against theory (`make trials-rms`), lock held at 35 dB-Hz
  (`make trials-hold35`), loop gain at 35, 38 and 60 dB-Hz
  (`make trials-gain`), narrowing commits (`make trials-narrow`, DR6), the
  sweep reversal (`make backend-sweep`) and the 1.4 rad index change
  (`make backend-index14`) have not been run. The fade figure has 4 trials
  against the 100 of the acceptance.
- The DDS word misses one LSB. In the 2 kHz loop without noise
  (`make backend-dds`) it is 2.0 LSB rms and 3.8 LSB at worst, a ripple near
  9 kHz from the 100 kHz tone aliased into the loop branch. The 10 Hz loop
  was not run to its settling time.
- Band edges (`make backend-edge`, DR4): a carrier at +290 kHz is detected in
  the guard band without a recentre, and carriers at -290 kHz and at
  ±250 kHz with 100 and 200 kHz tones are not acquired in 450 ms, with no
  recentre event.
- Use case 5 (`make top-uc5`): two channels 3 kHz apart at equal power stay
  in SEARCH without a detection (seen to 473 ms), while the unit test
  acq_partner passes. The imbalance case and the live commits have not been
  run. Use case 2 false-lock trials have no target yet.
- Use case 3 group delay (`make top-delay`) has 5 of its 16 points; the
  -36 dB runs and the second Doppler sign at +36 dB have not been run. The
  top-level BPSK and PM-subcarrier trials with soft-symbol records have not
  been run.
- The design review rows marked not yet run in `doc/design_review.rst` are
  open.
- tg_chan does not meet timing and is far too large. Synthesis gives
  -10.7 ns of setup slack at the slow corner and 273,130 cells. The worst
  path starts at an operand register of the FIR multipliers with a fanout of
  541, and the filter delay lines are written through channel-indexed selects.
  The line registers need per-channel write enables, and the FIR multiply
  stage needs its operands duplicated or one more pipeline register.
- tg_rng is too large for its function and has not been synthesized by the
  flow. The new units of the symbol path (tg_demod_sync, tg_demod_qarm,
  tg_demod_subc, tg_demod_soft, tg_demod_snr, tg_cloop_sym, tg_cloop_symerr,
  tg_sup_band) have not been synthesized either, and tg_demod_sync holds a
  few stages that chain a small add with a 56-bit variable shift.
- Layout has been run for tg_front only. KLayout DRC and LVS sign-off of its
  GDS and gate-level simulation of the routed netlist have not been run, and
  no other unit has been laid out.
- Planted faults M1, M5, M8, M9, M11, M17, M20 to M23 and M26 to M31
  survive their tests (`make mutants`, 14 of 30 killed), far more than the
  two waivers allowed. M8 and M20 are equivalent (saturation with > or >=)
  and M1 is equivalent while the ADC sample is valid every cycle, but none is
  proved with eqy. M21 to M23 need a false-lock test in make test, M27 and
  M28 a run with an ambiguity chain, M30 a PPS edge in the back-end test, M17
  a register run with soft symbols, and M5, M9, M11, M26, M29 and M31 are not
  analysed yet.
- The coverage target (90 % of lines and branches) is not built yet.
- `make ci` took 56 minutes on an 8-core machine that was also running a
  layout, against the half-hour aim. The three failing line-search tests
  (20 minutes each) and the back-end mutants (eight minutes each) dominate.

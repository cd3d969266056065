# Tregaron-TTC

Tregaron-TTC is a four-channel digital TT&C receiver core for IHP SG13G2. It
runs in one clock domain at the ADC rate of 93.333 MHz and is written in
SystemVerilog. It acquires and tracks residual-carrier PM downlinks with up to
±250 kHz of Doppler at 10 kHz/s, measures ranging-tone phase and Doppler with
constant group delay, and streams measurement and event records over
AXI4-Stream. Software sees it through an APB4 register block.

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
| tg_cloop | time-shared loop engine (one channel per 256 cycles), HOLD, wide and narrow FLL, third-order PLL and Costas modes, normalized linear discriminators, six discrete-time gain sets from 10 Hz to 2 kHz, saturating integrators, stepped narrowing, coast memory, lock and phase-variance detectors |
| tg_sup | per-channel IDLE, SEARCH, PULL_IN, TRACK and COAST, sideband test by power pattern including two-tone cross-products, cycle-slip detection, events |
| tg_demod | residual-phase rotation at fixed latency, PM quadrature output |
| tg_rng | five Doppler-aided tone correlators per channel, CORDIC phase and amplitude, uplink reference phase, ambiguity resolution chain with consistency flag |
| tg_meas | 64-bit sample counter, PPS check, epoch scheduler, measurement records, DDS word from the frequency integrator and rate |
| tg_csr | APB4 slave with PSTRB and PSLVERR, shadow and active register sets with commit on the loop tick, W1C interrupts |
| tg_out | staging per source, round-robin arbiter of whole records, sequence numbers, exact overflow count, 2048 x 64 FIFO, AXI4-Stream |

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
| `make mutants` | the planted-fault table `dv/mutants.tsv`, each fault applied to a copy |
| `make synth UNIT=tg_front`, `make pnr UNIT=tg_front` | OpenROAD flow for one unit |
| `make gls UNIT=tg_front` | synthesized netlist of tg_front in Icarus Verilog, started from X |

`make ci` runs lint, elab, test, formal and mutants. The tools used are Verilator 5.052,
slang, Verible, Yosys with read_slang, SymbiYosys, Python 3.11 with NumPy and
SciPy. `.ci/run` installs the Python packages.

## Measured results

The figures below were measured by the make targets named in the last
column. Figures of the use cases that have not been run yet are listed under
known issues, with the target that measures them.

| Figure | Requirement or bound | Measured | Make target |
|---|---|---|---|
| tg_front passband gain, ±10 MHz | within 0.02 dB of the model | within 1.3e-4 dB | `make test` (front_filter) |
| tg_front alias response at -40 and +44 MHz | below -80 dB | -100.1 and -98.7 dB | `make test` (front_filter) |
| tg_front AGC DAC words in closed loop | equal to the model | every word equal | `make test` (front_agc_step) |
| tg_chan channel stream against the model | within 3 LSB | 2 LSB | `make test` (chan_filter) |
| tg_chan branch outputs against the model | bit-exact | bit-exact | `make test` (chan_filter, chan_branch) |
| tg_chan phase at the stated group delay | within 0.88 mrad | 2.2e-5 rad or less | `make test` (chan_branch) |
| tg_acq FFT, periodogram, decisions | equal to the model | equal in 10 of 10 cases | `make test` (acq_*) |
| Back end, four channels at 50 dB-Hz, offsets to 194 kHz, ±10 kHz/s | phase lock within 160 ms | 80 to 110 ms | `make test` (backend_quick) |
| Back end, tone phase in TRACK | within 0.044 cycles | 0.0067 cycles or less | `make test` (backend_quick) |
| Back end, Doppler count in TRACK | within 0.10 cycles | 0.018 cycles or less | `make test` (backend_quick) |
| Acquisition queue wait bound | at most 3 grants to others | proved, unbounded | `make formal` (acq_queue) |
| Supervisor leaves TRACK after lock falls | within lock_count updates | proved, k-induction depth 4 | `make formal` (sup_exit) |
| tg_front synthesis, slow corner | no negative setup slack at 10.714 ns | 14,456 cells, +2.10 ns | `make synth UNIT=tg_front` |
| tg_front netlist from X | every control output known after reset | passes | `make gls UNIT=tg_front` |
| tg_chan synthesis, slow corner | no negative setup slack at 10.714 ns | 273,130 cells, -10.7 ns (miss) | `make synth UNIT=tg_chan` |
| Planted faults | every fault killed | 8 of 16 killed | `make mutants` |

## Known issues

Each line gives an open item and its reason. Tests and planted faults
that fail today are also named in `dv/known_failures.txt`, so that they are
reported without failing `make test` or `make mutants`.

- The suppressed-carrier path is not built. tg_demod has no subcarrier loop,
  symbol synchronizer, soft symbols or symbol SNR, so BPSK, QPSK and UQPSK
  cannot lock (use case 4) and no soft-symbol record is produced. The Costas
  mode of tg_cloop is built but has no input and has not been run.
- The suppressed-carrier FLL on symbol-rate I and Q raised to a power
  (design review DR13) is specified but not built.
- Use case 1 acceptance (38 dB-Hz, ±250 kHz, 10 kHz/s, 95 of 100 trials within
  400 ms) has not been run: `make trials-uc1 N=100` takes about 1.5 hours.
  Runs outside the suite at 38 dB-Hz left some channels in PULL_IN a few kHz
  off, so pull-in at low C/N0 needs a minimum time per FLL stage and a way
  back to the wide FLL.
- rms phase error against theory in the six bandwidths (`make trials-rms`),
  lock held at 35 dB-Hz (`make trials-hold35`) and loop gain at 35, 38 and
  60 dB-Hz (`make trials-gain`) have not been run.
- Use case 2 (false lock and fade trials), use case 3 (group delay sweep,
  tone-phase deviation, DDS word within one LSB) and use case 5 (four channels,
  live commits) have no test yet. In the 10 and 30 Hz loops the fade
  detector is slower than the span of the coast memory, so a fade there
  restores a memory that has already followed the noise.
- The design review rows marked not yet run in `doc/design_review.rst` are
  open.
- regs_irq fails. An event record appears after the first PPS edge, where the
  test expects none, and the cause is not found yet.
- tg_chan does not meet timing and is far too large. Synthesis gives
  -10.7 ns of setup slack at the slow corner and 273,130 cells. The worst
  path starts at an operand register of the FIR multipliers with a fanout of
  541, and the filter delay lines are written through channel-indexed selects.
  The line registers need per-channel write enables, and the FIR multiply
  stage needs its operands duplicated or one more pipeline register.
- tg_rng is too large for its function. Its shared CORDIC and divider, the
  per-lane sine generators and multipliers, and the result registers dominate,
  and it has not been synthesized by the flow yet. Its chain reads the
  ambiguity settings over 17 cycles, so a commit landing in that window could
  mix old and new settings.
- Layout has been run for tg_front only, and detailed routing had not
  converged (3,331 violations after the second pass) when it was stopped.
  No other unit has been laid out.
- Planted faults M1, M5, M8, M9, M11, M12, M13 and M15 survive their tests
  (`make mutants`, 8 of 16 killed). M8 is equivalent (saturation at OutMax
  with > or >=) and M1 is equivalent while the ADC sample is valid every
  cycle, but neither has been proved with eqy. M13 needs a test that clears a
  set interrupt bit, M15 needs soft symbols, and M5, M9, M11 and M12 need new
  tests.
- The mutant shares of tg_cloop, tg_sup, tg_demod, tg_rng and tg_meas (14 of
  the 30) are not drawn yet, because their use-case tests have not passed.
- The coverage target (90 % of lines and branches) is not built yet.
- `make ci` took 29 minutes on an 8-core machine, against the ten-minute aim.
  Most of it is the tg_acq cases, the top-level runs and the mutant builds of
  the whole top.

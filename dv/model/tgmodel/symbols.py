# -----------------------------------------------------------------------------
# symbols.py : symbol path checks against the plant's data
# -----------------------------------------------------------------------------

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy.special import erfc, jv
from scipy.stats import beta, binom

from tgmodel import moments
from tgmodel.dsp import FS, R_CH, Checker
from tgmodel.plant import (IF_REF, MOD_BPSK, MOD_PM, MOD_QPSK, MOD_UQPSK, load_boundaries,
                           load_plant, load_symbols, uqpsk_amplitudes)

# =============================================================================
# Bounds
# =============================================================================

IMPLEMENTATION_LOSS_DB = 1.0  # allowed against theory when counting errors
SUBCARRIER_LOSS_DB = 2.0  # square-wave reference and harmonics
ERROR_QUANTILE = 0.999  # error counts above this quantile fail
CONFIDENCE = 0.95  # reported upper bound of the error rate
LAG_WINDOW = 4  # symbols searched either side of the time-based estimate
TIMING_BIAS = 0.02  # mean symbol-end error and its drift, symbols
TIMING_RMS = 0.03  # symbol-end jitter, symbols, judged from TIMING_RMS_FROM_DB
TIMING_RMS_FROM_DB = 10.0
DRIFT_SIGMAS = 4.0
JITTER_PERIOD = 128  # symbols over which the timing jitter stays correlated
LOCK_HELD_FROM_DB = 10.0  # no lock indicator fall from this Es/N0 up
SNR_BOUND_DB = 1.0
SNR_JUDGED_FROM = 2 / 3  # fraction of the run after which epochs are judged
SOFT_BOUND_DB = 1.0
HALF_SUM_BOUND = 1  # LSB between a symbol and the sum of its halves
GEAR_ALLOWANCE = 0.01  # timing jitter, rounding and symbol Doppler on S
SUP_PULL_IN = 2
SUP_COAST = 4

# Timing acquisition limit of the symbol synchronizer's specification,
# symbols from the first channel sample to timing lock, from 3 dB Es/N0.
TIMING_ACQ_SYMBOLS = 512

# =============================================================================
# Theory
# =============================================================================


def q_function(x):
    return 0.5 * erfc(x / np.sqrt(2))


def antipodal_ber(energy_ratio):
    """Error rate of one antipodal decision with energy over N0 given."""
    return q_function(np.sqrt(2 * energy_ratio))


def error_allowance(count, ber):
    """Largest error count that the theory allows at ERROR_QUANTILE."""
    return int(binom.ppf(ERROR_QUANTILE, count, min(ber, 1.0)))


def ber_upper(errors, count):
    if count == 0:
        return 1.0
    return float(beta.ppf(CONFIDENCE, errors + 1, count - errors))


def noise_density(params):
    """Complex N0 of the channel stream, rounding to integers included."""
    amplitude = params["amplitude"]
    return amplitude ** 2 / 10 ** (params["cn0_db"] / 10) + (2 / 12) / R_CH


def true_rate(params, rate):
    return rate * (1 + params.get("sym_doppler", 0.0))


def esn0_truth_db(params):
    """Es/N0 of a whole symbol, signal power over N0 times the matched
    filter's noise bandwidth, which is the true symbol rate."""
    rate = true_rate(params, params["sym_rate"])
    return 10 * np.log10(params["amplitude"] ** 2 / (noise_density(params) * rate))


def arm_energy(params, arm):
    """Energy over N0 of one decision on one arm."""
    power = params["amplitude"] ** 2
    n0 = noise_density(params)
    modulation = params["modulation"]
    if modulation == MOD_PM:
        rate = true_rate(params, params["sc_sym_rate"])
        return power * 2 * jv(1, params["sc_index"]) ** 2 / (n0 * rate)
    rate = true_rate(params, params["sym_rate"])
    if modulation == MOD_BPSK:
        return power / (n0 * rate)
    if modulation == MOD_QPSK:
        return power / 2 / (n0 * rate)
    i_amp, q_amp = uqpsk_amplitudes(params["q_power_db"])
    if arm == "i":
        return power * i_amp ** 2 / (n0 * rate)
    return power * q_amp ** 2 * (1 << params["q_rate_log2"]) / (n0 * rate)


# =============================================================================
# Run files
# =============================================================================


def read_keys(path):
    values = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if len(fields) >= 2:
            values[fields[0]] = fields[1]
    return values


def read_table(path, columns):
    text = Path(path).read_text().split()
    if not text:
        return np.zeros((0, columns), dtype=np.int64)
    return np.array([int(v) for v in text], dtype=np.int64).reshape(-1, columns)


class Channel:
    """One channel of one run: plant settings, data and the design's outputs."""

    def __init__(self, directory, stem):
        self.stem = stem
        self.params = load_plant(directory, stem)
        bench = read_keys(Path(directory, f"{stem}_demod.txt"))
        self.first_cycle = int(bench["first_cycle"])
        self.index_offset = int(bench["index_offset"])  # channel-stream index less plant index
        self.run_cycles = int(bench["run_cycles"])
        self.epoch_frames = int(bench["epoch_frames"])
        self.soft_target = int(bench["soft_target"])
        self.soft = read_table(Path(directory, f"{stem}_soft.txt"), 3)
        self.sym = read_table(Path(directory, f"{stem}_sym.txt"), 9)
        self.snr = read_table(Path(directory, f"{stem}_snr.txt"), 2)
        self.status = read_table(Path(directory, f"{stem}_status.txt"), 5)
        self.end_cycle = self.first_cycle + self.run_cycles
        self.directory = directory

    # -------------------------------------------------------------------------
    # Plant data
    # -------------------------------------------------------------------------

    def i_data(self):
        """Values and exact end cycles of every whole I symbol."""
        params = self.params
        boundary_n, values = load_symbols(self.directory, self.stem)
        rate = true_rate(params, params["sym_rate"])
        count = np.arange(1, len(boundary_n) + 1)
        exact = (count - params.get("sym_phase0", 0.0) % 1.0) / rate * FS
        late = np.max(exact - boundary_n) if len(exact) else 0.0
        early = np.max(boundary_n - 16 - exact) if len(exact) else 0.0
        return values[:-1], exact[1:] + self.first_cycle, max(late, early)

    def boundary_data(self, kind):
        """Q or subcarrier symbols, values and exact end cycles."""
        _, values, exact = load_boundaries(self.directory, self.stem, kind)
        return values[:-1], exact[1:] + self.first_cycle

    # -------------------------------------------------------------------------
    # Design outputs
    # -------------------------------------------------------------------------

    def first_lock(self, column):
        """First cycle with a status bit set, else None, and the number of
        times it fell after that. A bit clear at the end counts as a fall."""
        bits = self.status[:, column]
        seen = np.nonzero(bits == 1)[0]
        if len(seen) == 0:
            return None, 0
        drops = int(np.sum(np.diff(bits[seen[0]:]) < 0))
        return int(self.status[seen[0], 0]), drops

    def soft_branch(self, branch):
        rows = self.soft[self.soft[:, 1] == branch]
        return rows[:, 0], rows[:, 2].astype(float)


# =============================================================================
# Alignment
# =============================================================================


def align(cycles, values, data, data_end, maps, settle_from):
    """Finds the lag and ambiguity that match a decision stream to the data.

    values are complex decisions (or real), data the plant's values in the
    same form, data_end each data symbol's end cycle. The lag is searched in
    a window around the estimate from time, over the decisions from
    settle_from on. Returns (lag, map index, correct per decision, data index
    per decision); decisions without a data symbol are marked -1.
    """
    if len(cycles) == 0 or len(data) == 0:
        return None
    latest = np.searchsorted(data_end, cycles, side="right") - 1
    settled = np.nonzero(cycles >= settle_from)[0]
    if len(settled) == 0:
        return None
    centre = int(np.median(latest[settled] - settled))
    best = None
    for lag in range(centre - LAG_WINDOW, centre + LAG_WINDOW + 1):
        index = np.arange(len(values)) + lag
        valid = (index >= 0) & (index < len(data))
        use = settled[valid[settled]]
        if len(use) == 0:
            continue
        for k, mapping in enumerate(maps):
            decided = mapping(values[use])
            agree = np.mean(decided == data[index[use]])
            if best is None or agree > best[0]:
                best = (agree, lag, k)
    if best is None:
        return None
    _, lag, k = best
    index = np.arange(len(values)) + lag
    correct = np.full(len(values), -1)
    valid = (index >= 0) & (index < len(data))
    correct[valid] = (maps[k](values[valid]) == data[index[valid]]).astype(int)
    return lag, k, correct, index


# a zero carries no decision and counts as an error
SIGN_MAPS = [lambda v: np.sign(v).astype(int), lambda v: -np.sign(v).astype(int)]


def complex_decision(z):
    """QPSK decision as a complex integer, a zero part left at 0."""
    return np.sign(z.real) + 1j * np.sign(z.imag)


QPSK_MAPS = [(lambda v, r=r, c=c: complex_decision((np.conj(v) if c else v) * r))
             for c in (False, True) for r in (1, 1j, -1, -1j)]


# =============================================================================
# Checks
# =============================================================================


class SymbolChecks:

    def __init__(self, checker, case):
        self.checker = checker
        self.case = case

    def errors(self, label, result, lock, energy, cycles, settle_from=None):
        """Error count from settle_from (default the lock) to the end against
        the theory's allowance at the arm's energy less the loss."""
        checker = self.checker
        if result is None:
            checker.true(f"{label} aligned with the plant's data", False, "no decisions to align")
            return None
        lag, mapping, correct, _ = result
        start = lock if settle_from is None else settle_from
        window = (cycles >= start) & (correct >= 0)
        count = int(np.sum(window))
        errors = int(np.sum(correct[window] == 0))
        loss = SUBCARRIER_LOSS_DB if self.case == "subc" else IMPLEMENTATION_LOSS_DB
        ber = antipodal_ber(energy * 10 ** (-loss / 10))
        allowed = error_allowance(count, ber)
        print(f"  info  {label}: lag {lag} map {mapping}, {errors} errors in {count}, "
              f"rate <= {ber_upper(errors, count):.3g} at {CONFIDENCE:.0%}, "
              f"theory {antipodal_ber(energy):.3g} at {10 * np.log10(energy):.1f} dB")
        checker.above(f"{label} decisions counted", count, 50)
        checker.below(f"{label} errors after acquisition", errors, allowed)
        return correct

    def acquisition(self, label, channel, lock, drops, rate, esn0_db, name="timing"):
        """Lock time against the bound, and the lock held from then on. A
        fall is allowed below LOCK_HELD_FROM_DB, where the indicator's noise
        can reach its clear threshold, but the lock must hold at the end."""
        checker = self.checker
        if lock is None:
            checker.true(f"{label} {name} lock set", False, "never set")
            return
        column = 1 if name == "timing" else 2
        checker.true(f"{label} {name} lock set at the end", channel.status[-1, column] == 1)
        if esn0_db >= LOCK_HELD_FROM_DB:
            checker.equal(f"{label} {name} lock falls after it was set", drops, 0)
        else:
            print(f"  info  {label}: {name} lock fell {drops} times at {esn0_db:.1f} dB")
        if name != "timing":
            print(f"  info  {label}: {name} lock at {(lock - channel.first_cycle) / FS * 1e3:.3f} ms")
            return
        symbols = (lock - channel.first_cycle) / FS * rate
        print(f"  info  {label}: timing lock at {symbols:.1f} symbols "
              f"({(lock - channel.first_cycle) / FS * 1e3:.3f} ms)")
        if TIMING_ACQ_SYMBOLS is None:
            checker.true(f"{label} timing acquisition within the specification's bound", False,
                         "the specification states no bound")
        else:
            checker.below(f"{label} timing acquisition, symbols", symbols, TIMING_ACQ_SYMBOLS)

    def first_correct(self, label, cycles, correct, channel, rate):
        """Model's acquisition: the first decision from which all are right."""
        wrong = np.nonzero(correct == 0)[0]
        start = 0 if len(wrong) == 0 else wrong[-1] + 1
        if start >= len(cycles):
            print(f"  info  {label}: no error-free tail")
            return None
        symbols = (cycles[start] - channel.first_cycle) / FS * rate
        print(f"  info  {label}: error-free from {symbols:.1f} symbols")
        return cycles[start]

    def symbol_stream(self, label, channel, lock, rate, esn0_db, phase0=None):
        """sym_o: halves add up, ends follow the true symbol clock."""
        checker = self.checker
        if phase0 is None:
            phase0 = channel.params.get("sym_phase0", 0.0)
        rows = channel.sym[channel.sym[:, 0] >= lock] if lock is not None else channel.sym[:0]
        if len(rows) < 10:
            checker.true(f"{label} sym_o after lock", False, f"{len(rows)} symbols")
            return
        half_i = np.max(np.abs(rows[:, 2] - rows[:, 4] - rows[:, 6]))
        half_q = np.max(np.abs(rows[:, 3] - rows[:, 5] - rows[:, 7]))
        checker.below(f"{label} sym_o i against h1 + h2, LSB", half_i, HALF_SUM_BOUND)
        checker.below(f"{label} sym_o q against h1 + h2, LSB", half_q, HALF_SUM_BOUND)
        if esn0_db >= LOCK_HELD_FROM_DB:
            checker.true(f"{label} sym_o timing_lock after status lock",
                         bool(np.all(rows[:, 1] == 1)))
        else:
            print(f"  info  {label}: sym_o timing_lock set in {np.mean(rows[:, 1]):.4f} of symbols")

        # symbol ends against the plant's boundaries, both on the ADC index
        t_end = np.unwrap(rows[:, 8].astype(float), period=2.0 ** 32)
        phase = (t_end - channel.index_offset) / FS * rate + phase0
        offset = (phase + 0.5) % 1.0 - 0.5
        # Drift from the second quarter on, after the loop has settled. The
        # jitter wanders over about the loop's natural period, so the noise of
        # a mean over n symbols is taken as the rms over sqrt(n / that period).
        # A short run shows too little of the wander to measure its rms, so
        # the rms is taken as at least the accepted TIMING_RMS.
        quarter = max(1, len(offset) // 4)
        drift = np.mean(offset[-quarter:]) - np.mean(offset[quarter:2 * quarter])
        rms = np.std(offset)
        wander = max(rms, TIMING_RMS)
        mean_noise = wander / np.sqrt(max(1.0, len(offset) / JITTER_PERIOD))
        spread = wander * np.sqrt(2 / max(1.0, quarter / JITTER_PERIOD))
        print(f"  info  {label}: symbol end against the plant, mean {np.mean(offset):+.4f} "
              f"(noise {mean_noise:.4f}) rms {rms:.4f} drift {drift:+.4f} (noise {spread:.4f}) "
              f"symbols")
        checker.below(f"{label} symbol-end bias, symbols", abs(np.mean(offset)),
                      TIMING_BIAS + 16 * rate / FS + DRIFT_SIGMAS * mean_noise)
        checker.below(f"{label} symbol-end drift over the run, symbols", abs(drift),
                      max(TIMING_BIAS, DRIFT_SIGMAS * spread))
        if esn0_db >= TIMING_RMS_FROM_DB:
            checker.below(f"{label} symbol-end rms, symbols", rms, TIMING_RMS)

        duration = (rows[-1, 0] - rows[0, 0]) / FS
        expected = duration * rate
        checker.within(f"{label} sym_o count after lock", len(rows) - 1, expected, 2)

    def soft_amplitude(self, label, values, correct, cycles, start, target, judge):
        """Mean soft value along the true data against the target. Judged
        only where the run is long enough for the gain to settle."""
        use = (cycles >= start) & (correct >= 0)
        if np.sum(use) < 10:
            self.checker.true(f"{label} soft amplitude", False, "too few symbols")
            return
        sign = np.where(correct[use] == 1, 1, -1)
        mean = np.mean(np.abs(values[use]) * sign)
        error_db = 20 * np.log10(max(mean, 1e-3) / target)
        if judge:
            self.checker.within(f"{label} soft amplitude against target {target:.1f}, dB", error_db,
                                0.0, SOFT_BOUND_DB)
        else:
            print(f"  info  {label}: soft amplitude {mean:.1f} against target {target}")


# =============================================================================
# Cases
# =============================================================================


def check_bpsk(checks, channel, label, amplitude_from=None):
    params = channel.params
    rate = true_rate(params, params["sym_rate"])
    lock, drops = channel.first_lock(1)
    checks.acquisition(label, channel, lock, drops, rate, esn0_truth_db(params))
    data, data_end, misplaced = channel.i_data()
    checks.checker.below(f"{label} model boundary times against the plant file, samples",
                         misplaced, 1e-3)
    cycles, values = channel.soft_branch(0)
    checks.checker.equal(f"{label} Q-branch soft symbols in BPSK",
                         int(np.sum(channel.soft[:, 1] == 1)), 0)
    settle = lock if lock is not None else channel.end_cycle
    result = align(cycles, values, data, data_end, SIGN_MAPS, settle)
    correct = checks.errors(f"{label} soft", result, settle, arm_energy(params, "i"), cycles)
    if correct is not None:
        checks.first_correct(f"{label} soft", cycles, correct, channel, rate)
        start = settle if amplitude_from is None else amplitude_from
        checks.soft_amplitude(label, values, correct, cycles, start, channel.soft_target,
                              amplitude_from is not None)
    rows = channel.sym
    sym_result = align(rows[:, 0], rows[:, 2].astype(float), data, data_end, SIGN_MAPS, settle)
    checks.errors(f"{label} sym_o", sym_result, settle, arm_energy(params, "i"), rows[:, 0])
    checks.symbol_stream(label, channel, lock, rate, esn0_truth_db(params))
    return lock


def check_qpsk(checks, channel, label):
    params = channel.params
    rate = true_rate(params, params["sym_rate"])
    lock, drops = channel.first_lock(1)
    checks.acquisition(label, channel, lock, drops, rate, esn0_truth_db(params))
    i_values, i_end, _ = channel.i_data()
    q_values, _ = channel.boundary_data("q")
    count = min(len(i_values), len(q_values))
    data = i_values[:count] + 1j * q_values[:count]

    # soft pairs, I then Q
    branch = channel.soft[:, 1]
    pairs = len(branch) // 2
    ordered = bool(np.all(branch[0:2 * pairs:2] == 0) and np.all(branch[1:2 * pairs:2] == 1))
    checks.checker.true(f"{label} soft symbols alternate I then Q", ordered)
    cycles = channel.soft[1:2 * pairs:2, 0]
    values = channel.soft[0:2 * pairs:2, 2] + 1j * channel.soft[1:2 * pairs:2, 2]
    settle = lock if lock is not None else channel.end_cycle
    half = channel.first_cycle + channel.run_cycles // 2
    result = align(cycles, values, data, i_end[:count], QPSK_MAPS, settle)
    if result is None:
        checks.checker.true(f"{label} soft aligned", False, "nothing to align")
        return lock
    lag, mapping, _, index = result
    mapped = QPSK_MAPS[mapping]
    valid = (index >= 0) & (index < count)
    decided = np.zeros(len(values), dtype=complex)
    decided[valid] = mapped(values[valid])
    for arm, part in (("I", np.real), ("Q", np.imag)):
        correct = np.full(len(values), -1)
        correct[valid] = (part(decided[valid]) == part(data[index[valid]])).astype(int)
        checks.errors(f"{label} soft {arm}", (lag, mapping, correct, index), settle,
                      arm_energy(params, arm.lower()), cycles)
        # each arm carries S / sqrt 2, and the gain scales it up to the target
        checks.soft_amplitude(f"{label} {arm}", part(values), correct, cycles, half,
                              channel.soft_target, True)
    checks.symbol_stream(label, channel, lock, rate, esn0_truth_db(params))
    return lock


def check_uqpsk(checks, channel, label):
    params = channel.params
    rate = true_rate(params, params["sym_rate"])
    ratio = 1 << params["q_rate_log2"]
    lock, drops = channel.first_lock(1)
    checks.acquisition(label, channel, lock, drops, rate, esn0_truth_db(params))
    settle = lock if lock is not None else channel.end_cycle

    i_values, i_end, _ = channel.i_data()
    cycles, values = channel.soft_branch(0)
    result = align(cycles, values, i_values, i_end, SIGN_MAPS, settle)
    correct = checks.errors(f"{label} soft I", result, settle, arm_energy(params, "i"), cycles)
    half = channel.first_cycle + channel.run_cycles // 2

    # one gain for both arms, so each arm keeps its share of the amplitude
    i_amp, q_amp = uqpsk_amplitudes(params["q_power_db"])
    if correct is not None:
        checks.soft_amplitude(f"{label} I", values, correct, cycles, half,
                              channel.soft_target * i_amp, True)

    # Q judged over the second half, after the Q boundary search
    q_values, q_end = channel.boundary_data("q")
    q_cycles, q_soft = channel.soft_branch(1)
    q_result = align(q_cycles, q_soft, q_values, q_end, SIGN_MAPS, half)
    correct = checks.errors(f"{label} soft Q (ratio {ratio}, offset "
                            f"{params.get('q_offset', 0)})", q_result, half,
                            arm_energy(params, "q"), q_cycles)
    if correct is not None:
        checks.first_correct(f"{label} soft Q", q_cycles, correct, channel, rate / ratio)
        checks.soft_amplitude(f"{label} Q", q_soft, correct, q_cycles, half,
                              channel.soft_target * q_amp, True)
    late = q_cycles >= half
    seen = np.sum(late)
    expected = (channel.end_cycle - half) / FS * rate / ratio
    checks.checker.within(f"{label} Q soft symbols in the second half", seen, expected,
                          2 + 0.02 * expected)
    first = max(0, int(np.searchsorted(channel.status[:, 0], half, side="right")) - 1)
    offsets = channel.status[first:, 4]
    checks.checker.true(f"{label} status q_offset steady in the second half",
                        len(offsets) > 0 and bool(np.all(offsets == offsets[0])),
                        f"values {sorted(set(offsets.tolist()))}")

    # The design counts I symbols from 0 at its first sym_o symbol, and sym_o
    # symbol k is plant symbol k + lag, which starts at plant boundary k + lag
    # + 1. Plant Q symbols start at boundaries equal to the offset mod 2^n.
    rows = channel.sym
    sym_result = align(rows[:, 0], rows[:, 2].astype(float), i_values, i_end, SIGN_MAPS, half)
    if sym_result is not None:
        expected = (params.get("q_offset", 0) - sym_result[0] - 1) % ratio
        checks.checker.equal(f"{label} status q_offset against the plant's Q start",
                             int(channel.status[-1, 4]), expected)
    checks.symbol_stream(label, channel, lock, rate, esn0_truth_db(params))
    return lock


def check_snr(checks, channel, label):
    params = channel.params
    checker = checks.checker
    judged_from = channel.first_cycle + int(channel.run_cycles * SNR_JUDGED_FROM)
    if params["modulation"] == MOD_QPSK:
        check_qpsk(checks, channel, label)
    else:
        check_bpsk(checks, channel, label, judged_from)
    truth = esn0_truth_db(params)
    values = channel.snr[:, 1] / 256.0
    epochs = values[channel.snr[:, 0] >= judged_from]
    print(f"  info  {label}: Es/N0 truth {truth:.2f} dB, reported {np.round(values, 2).tolist()}")
    if not checker.above(f"{label} SNR epochs after settling", len(epochs), 3):
        return
    checker.within(f"{label} reported SNR mean, dB", float(np.mean(epochs)), truth, SNR_BOUND_DB)
    checker.below(f"{label} reported SNR worst epoch error, dB",
                  float(np.max(np.abs(epochs - truth))), SNR_BOUND_DB)


def gear_events(channel):
    """State changes and fades that the bench wrote for the gear case."""
    states, fades = [], []
    for line in Path(channel.directory, f"{channel.stem}_demod.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "state":
            states.append((int(fields[1]), int(fields[2])))
        elif fields and fields[0] == "fade":
            fades.append(tuple(float(v) for v in fields[1:4]))
    return states, fades


def check_gear(checks, channel, label):
    """S against the plant's amplitude a fixed number of symbols after each
    entry to PULL_IN or COAST, and its hold of 0 after the entry."""
    checker = checks.checker
    params = channel.params
    rate = true_rate(params, params["sym_rate"])
    period = FS / rate
    states, fades = gear_events(channel)
    entries = [(cycle, state) for cycle, state in states if state in (SUP_PULL_IN, SUP_COAST)]
    if not checker.true(f"{label} state entries in the bench file", len(entries) >= 3,
                        f"{len(entries)} found"):
        return
    word = int(read_keys(Path(channel.directory, f"{channel.stem}_demod.txt"))["sym_rate_word"])
    full = moments.expected_amplitude(params["amplitude"], word) / (1 + params.get("sym_doppler", 0))
    status = channel.status
    cycles, timing, amp = status[:, 0], status[:, 1], status[:, 3]

    def level_db(cycle):
        t = (cycle - channel.first_cycle) / FS
        return -sum(depth for start, end, depth in fades if start <= t < end)

    # every published S against the model of the means fed with the design's symbols
    log_end = int(read_keys(Path(channel.directory, f"{channel.stem}_demod.txt"))["log_end"])
    rows = channel.sym[channel.sym[:, 0] <= log_end + 2 * period]
    model = moments.replay(rows[:, 0], rows[:, 1], rows[:, 2], rows[:, 3],
                           [cycle for cycle, _ in entries])
    lag = 0 if period > 4 * moments.ROUND_CYCLES else 2
    mismatches = 0
    compared = 0
    for k in range(len(rows) - 1):
        if rows[k + 1, 0] > log_end:
            break
        row = np.nonzero(cycles < rows[k + 1, 0])[0]
        if len(row) == 0:
            continue
        candidates = model[max(0, k - lag):k + 1]
        compared += 1
        mismatches += int(amp[row[-1]] not in candidates)
    checker.above(f"{label} published S compared with the model", compared, 100)
    checker.equal(f"{label} published S different from the model of the means", mismatches, 0)

    first = entries[0][0]
    last_judged = entries[-1][0] + (moments.SPEC_SYMBOLS + 1) * period
    span = (cycles >= first) & (cycles <= last_judged)
    checker.true(f"{label} timing lock held over the entries", bool(np.all(timing[span] == 1)),
                 f"{int(np.sum(timing[span] == 0))} rows without it")
    before = amp[cycles <= first]
    if len(before):
        print(f"  info  {label}: S before the detection {int(before[-1])}, "
              f"{20 * np.log10(max(before[-1], 1) / full):+.2f} dB against the plant after it")

    for cycle, state in entries:
        name = "PULL_IN" if state == SUP_PULL_IN else "COAST"
        where = f"{label} {name} at {(cycle - channel.first_cycle) / FS * 1e3:.3f} ms"
        after = (cycles > cycle) & (cycles <= cycle + 2 * period)
        checker.true(f"{where}: S reads 0 within 2 symbols of the entry",
                     bool(np.any(amp[after] == 0)))
        early = (cycles > cycle) & (cycles < cycle + (2 ** moments.HOLD_LOG2 - 1) * period)
        checker.true(f"{where}: S held at 0 for {2 ** moments.HOLD_LOG2 - 1} symbols",
                     bool(np.all(amp[early] == 0)))
        level = level_db(cycle + period)
        esn0_db = esn0_truth_db(params) + level
        expected = full * 10 ** (level / 20)
        judged = cycle + (moments.SPEC_SYMBOLS + 1) * period
        rows = np.nonzero(cycles <= judged)[0]
        seen = float(amp[rows[-1]]) if len(rows) else 0.0
        low, high = moments.restart_band(esn0_db, moments.SPEC_SYMBOLS, amplitude=expected)
        low, high = low - GEAR_ALLOWANCE, high + GEAR_ALLOWANCE
        ratio = seen / expected
        print(f"  info  {where}: S {seen:.0f} against {expected:.1f} from the plant, ratio "
              f"{ratio:.4f}, model band {low:.3f} to {high:.3f} at {esn0_db:.1f} dB Es/N0")
        checker.true(f"{where}: S / plant amplitude {moments.SPEC_SYMBOLS} symbols after the "
                     f"entry within the model band", low <= ratio <= high,
                     f"{ratio:.4f} against {low:.3f} to {high:.3f}")


def check_subcarrier(checks, channel, label):
    params = channel.params
    rate = true_rate(params, params["sc_sym_rate"])
    energy_db = 10 * np.log10(arm_energy(params, "i"))
    lock, drops = channel.first_lock(2)
    checks.acquisition(label, channel, lock, drops, rate, energy_db, "subcarrier")
    timing, timing_drops = channel.first_lock(1)
    checks.acquisition(label, channel, timing, timing_drops, rate, energy_db)
    if lock is None:
        lock = channel.end_cycle
    settle = max(lock, timing if timing is not None else channel.end_cycle)
    data, data_end = channel.boundary_data("sc")
    cycles, values = channel.soft_branch(0)
    result = align(cycles, values, data, data_end, SIGN_MAPS, settle)
    correct = checks.errors(f"{label} soft", result, settle, arm_energy(params, "i"), cycles)
    if correct is not None:
        checks.soft_amplitude(label, values, correct, cycles, settle, channel.soft_target, False)
    checks.symbol_stream(label, channel, timing, rate, energy_db, 0.0)


CASES = {
    "bpsk_1k": check_bpsk,
    "bpsk_16k": check_bpsk,
    "bpsk_256k": check_bpsk,
    "qpsk": check_qpsk,
    "uqpsk": check_uqpsk,
    "snr": check_snr,
    "subc": check_subcarrier,
    "gear": check_gear,
}


def check_run(directory):
    keys = Path(directory, "case.txt").read_text().split()
    case = keys[1]
    stems = [keys[k + 1] for k in range(len(keys) - 1) if keys[k] == "stem"]
    checker = Checker(f"demod_{case}")
    if case not in CASES or not stems:
        checker.true("case known with channels", False, f"case {case}, {len(stems)} channels")
        return checker.finish()
    checks = SymbolChecks(checker, case)
    for stem in stems:
        channel = Channel(directory, stem)
        params = channel.params
        carrier = [params.get(k, 0.0) for k in ("offset", "rate", "phase0", "sym_aid")]
        if not checker.true(f"{stem} carrier at zero, as the symbol times assume",
                            not any(carrier) and params["nominal"] == IF_REF):
            continue
        CASES[case](checks, channel, stem)
    return checker.finish()


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.symbols")
    sub = parser.add_subparsers(dest="command", required=True)
    check = sub.add_parser("check", help="check a tg_demod unit run")
    check.add_argument("--dir", required=True)
    opts = parser.parse_args(argv)
    return check_run(opts.dir)


if __name__ == "__main__":
    sys.exit(main())

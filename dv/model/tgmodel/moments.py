# -----------------------------------------------------------------------------
# moments.py : symbol moments, gear and amplitude S of tg_demod
# -----------------------------------------------------------------------------

import argparse
import math
import sys

import numpy as np

# =============================================================================
# Constants of the specification
# =============================================================================

FILTER_LOG2 = 12  # full filter shift
HOLD_LOG2 = 4  # S is published once the means have taken 2^HOLD_LOG2 symbols
ROUND_CYCLES = 300  # the sequential unit serves each channel once per round
COUNT_TOP = 1 << FILTER_LOG2
M2_FRAC = 12
MEAN_SHIFT = M2_FRAC + 8
MEAN_TOP = (1 << 23) - 1
QUAD_W = 47
SYM_TOP = (1 << 15) - 1

# restart figures of the specification, judged by the spread command
SPEC_ESN0_DB = 5.0
SPEC_SYMBOLS = 128
SPEC_ERROR = 0.20
SPEC_QUANTILE = 0.999
SPEC_AMPLITUDE = 256  # least symbol amplitude of the figure, LSB


# =============================================================================
# Estimator
# =============================================================================


def gear_shift(count):
    """Shift for the symbol after count symbols since the restart."""
    count = np.asarray(count, dtype=np.int64)
    bits = np.zeros_like(count)
    for b in range(FILTER_LOG2 + 1):
        bits = np.where(count >> b != 0, b + 1, bits)
    return np.minimum(bits, FILTER_LOG2)


class Means:
    """The M2 and M4 means of a set of independent channels, bit-exact."""

    def __init__(self, size):
        self.m2 = np.zeros(size, dtype=np.int64)  # Q32.12, below 2^44
        self.m4 = np.zeros(size, dtype=np.int64)  # below 2^47
        self.count = np.zeros(size, dtype=np.int64)

    def restart(self):
        self.count[:] = 0

    def update(self, i, q):
        i = np.asarray(i, dtype=np.int64)
        q = np.asarray(q, dtype=np.int64)
        x2 = i * i + q * q
        x4 = ((x2 * x2) >> 16) & ((1 << QUAD_W) - 1)
        shift = np.where(self.count == 0, 0, gear_shift(self.count))
        self.m2 += ((x2 << M2_FRAC) - self.m2) >> shift
        self.m4 += (x4 - self.m4) >> shift
        self.count = np.minimum(self.count + 1, COUNT_TOP)

    def amplitude(self):
        """S of each channel, 0 while the hold lasts."""
        out = np.zeros(len(self.count), dtype=np.int64)
        for k in range(len(self.count)):
            if self.count[k] >= 1 << HOLD_LOG2:
                out[k] = slow_amplitude(self.m2[k], self.m4[k])
        return out


def slow_amplitude(m2, m4):
    """S of the sequential unit from one pair of means."""
    m = min(int(m2) >> MEAN_SHIFT, MEAN_TOP)
    power = math.isqrt(max(0, 2 * m * m - int(m4)))
    return math.isqrt(power << 8) & 0xFFFF


def replay(cycles, timing, i, q, entries):
    """Published S between each symbol of one channel and the next, from its
    symbols as the design took them (cycle, timing_lock before the symbol, i,
    q) and the cycles at which the channel entered PULL_IN or COAST."""
    entries = sorted(entries)
    means = Means(1)
    seen = False
    waiting = False
    published = 0
    out = np.zeros(len(cycles), dtype=np.int64)
    e = 0
    while e < len(entries) and len(cycles) and entries[e] < cycles[0]:
        e += 1
    for k in range(len(cycles)):
        if (timing[k] and not seen) or waiting:
            means.count[:] = 0
        waiting = False
        seen = bool(timing[k])
        means.update([i[k]], [q[k]])
        if means.count[0] >= 1 << HOLD_LOG2:
            published = slow_amplitude(means.m2[0], means.m4[0])
        following = cycles[k + 1] if k + 1 < len(cycles) else math.inf
        while e < len(entries) and entries[e] < following:
            means.count[:] = 0
            waiting = True
            published = 0
            e += 1
        out[k] = published
    return out


def symbols(rng, trials, count, amplitude, esn0_db, modulation="bpsk"):
    """Integer symbols of constant envelope with complex Gaussian noise."""
    sigma = amplitude / math.sqrt(10 ** (esn0_db / 10) * 2)
    if modulation == "qpsk":
        data = (rng.choice([-1, 1], (count, trials)) + 1j * rng.choice([-1, 1], (count, trials)))
        data = data / math.sqrt(2)
    else:
        data = rng.choice([-1, 1], (count, trials)).astype(complex)
    y = amplitude * data + sigma * (rng.standard_normal((count, trials))
                                    + 1j * rng.standard_normal((count, trials)))
    i = np.clip(np.floor(y.real + 0.5), -SYM_TOP, SYM_TOP).astype(np.int64)
    q = np.clip(np.floor(y.imag + 0.5), -SYM_TOP, SYM_TOP).astype(np.int64)
    return i, q


def restart_ratios(esn0_db, count, amplitude=2000.0, trials=4000, seed=1):
    """S over the true amplitude, count symbols after a restart, per trial."""
    rng = np.random.default_rng(seed)
    i, q = symbols(rng, trials, count, amplitude, esn0_db)
    means = Means(trials)
    for n in range(count):
        means.update(i[n], q[n])
    return means.amplitude() / amplitude


def restart_band(esn0_db, count, amplitude=2000.0, quantile=SPEC_QUANTILE, trials=4000, seed=1):
    """Two-sided band of S / amplitude that holds the given share of restarts."""
    ratios = restart_ratios(esn0_db, count, amplitude=amplitude, trials=trials, seed=seed)
    tail = (1 - quantile) / 2
    return float(np.quantile(ratios, tail)), float(np.quantile(ratios, 1 - tail))


def expected_amplitude(amplitude, rate_word):
    """S of a constant channel-stream envelope: a whole symbol is A 2^L / W."""
    lead = int(rate_word).bit_length() - 1
    return amplitude * (1 << lead) / rate_word


# =============================================================================
# Commands
# =============================================================================


def spread(opts):
    print(f"S / amplitude after a restart, {opts.trials} restarts per point, "
          f"{SPEC_QUANTILE * 100:.1f} % band")
    worst = 0.0
    for amplitude in (SPEC_AMPLITUDE, 2048):
        for esn0_db in opts.esn0:
            for count in opts.symbols:
                low, high = restart_band(esn0_db, count, amplitude=amplitude, trials=opts.trials)
                print(f"  {amplitude:5d} LSB  Es/N0 {esn0_db:5.1f} dB  {count:5d} symbols  "
                      f"{low:.3f} to {high:.3f}")
                if esn0_db >= SPEC_ESN0_DB and count >= SPEC_SYMBOLS:
                    worst = max(worst, 1 - low, high - 1)
    ok = worst <= SPEC_ERROR
    print(f"{'PASS' if ok else 'FAIL'}  worst error from {SPEC_SYMBOLS} symbols at "
          f"{SPEC_ESN0_DB:.0f} dB and above, {SPEC_AMPLITUDE} LSB and above {worst:.3f}, "
          f"limit {SPEC_ERROR}")

    # M4 has no fraction bits, so small amplitudes leave it to the floor of its steps
    print(f"S / amplitude with the full filter ({2 * COUNT_TOP} symbols), "
          f"Es/N0 {SPEC_ESN0_DB:.0f} dB, median of {opts.trials // 20} runs")
    for amplitude in (34, 48, 76, 128, 181, 256):
        ratios = restart_ratios(SPEC_ESN0_DB, 2 * COUNT_TOP, amplitude=amplitude,
                                trials=opts.trials // 20)
        print(f"  {amplitude:5d} LSB  {float(np.median(ratios)):.3f}")
    low, high = restart_band(SPEC_ESN0_DB, SPEC_SYMBOLS, amplitude=34, trials=opts.trials)
    print(f"S / amplitude {SPEC_SYMBOLS} symbols after a restart at 34 LSB and "
          f"{SPEC_ESN0_DB:.0f} dB: {low:.3f} to {high:.3f}")
    return 0 if ok else 1


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.moments")
    sub = parser.add_subparsers(dest="command", required=True)
    cmd = sub.add_parser("spread", help="spread of S after a restart")
    cmd.add_argument("--esn0", type=float, nargs="+", default=[5.0, 12.0])
    cmd.add_argument("--symbols", type=int, nargs="+", default=[16, 64, 128, 512])
    cmd.add_argument("--trials", type=int, default=4000)
    opts = parser.parse_args(argv)
    return spread(opts)


if __name__ == "__main__":
    sys.exit(main())

# -----------------------------------------------------------------------------
# cloop.py : tg_cloop unit cases, discriminator model and gain figures
# -----------------------------------------------------------------------------

import argparse
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np
from scipy.signal import lfilter
from scipy.special import erf

from tgmodel.dsp import R_BB, R_LOOP, Checker, write_plusargs

TICK = 1.0 / R_LOOP
NUM_CHAN = 4
FREQ_UNIT = R_BB / 2.0 ** 48  # Hz per frequency unit
E_ONE = 2 ** 13  # discriminator LSB per radian, Q4.13
E_LIMIT = 16.0

HOLD, FLL_WIDE, FLL_NARROW, PLL, COSTAS = range(5)
MODE_NAMES = ["HOLD", "FLL_WIDE", "FLL_NARROW", "PLL", "COSTAS"]
BANDWIDTHS = [10, 30, 100, 300, 1000, 2000]
BW300 = 3

# least ticks at a bandwidth before the next narrowing step, 4 time constants
LEAST_DWELL = [60787, 20272, 6094, 2043, 625, 321]

# gain codes (m, rs), one term is ((e m) << 16) >> rs
PLL_K1 = [(89953, 21), (67401, 19), (111965, 18), (83192, 16), (67147, 14), (128566, 14)]
FLL_K2 = {FLL_WIDE: (100058, 19), FLL_NARROW: (75044, 20)}
FLL_BLOCK = {FLL_WIDE: 8, FLL_NARROW: 32}

# =============================================================================
# Update log of the bench
# =============================================================================

WORDS = 14


def units(hz):
    return int(round(hz / FREQ_UNIT))


def load_updates(directory):
    """Per-channel arrays of the bench's update records, in tick order."""
    raw = np.fromfile(Path(directory, "updates.bin"), dtype="<u4")
    if raw.size == 0 or raw.size % WORDS:
        raise ValueError(f"{directory}/updates.bin holds {raw.size} words, "
                         f"not a whole number of {WORDS}-word records")
    table = raw.reshape(-1, WORDS)
    signed = table.view("<i4")

    def wide(lo, hi):
        return (signed[:, hi].astype(np.int64) << 32) | table[:, lo].astype(np.int64)

    flags = table[:, 1]
    fields = {
        "n": table[:, 0].astype(np.int64),
        "chan": flags & 3,
        "mode": (flags >> 4) & 7,
        "bw": (flags >> 8) & 7,
        "freq_lock": (flags >> 12) & 1,
        "phase_lock": (flags >> 13) & 1,
        "freq": wide(2, 3),
        "rate": signed[:, 4].astype(np.int64),
        "word": wide(5, 6),
        "re": signed[:, 7].astype(np.int64),
        "im": signed[:, 8].astype(np.int64),
        "error": table[:, 9:11].copy().view("<f8")[:, 0],
        "lock_metric": signed[:, 11],
        "amplitude": table[:, 12],
        "phase_dev": signed[:, 13],
    }
    channels = []
    for c in range(NUM_CHAN):
        keep = fields["chan"] == c
        order = np.argsort(fields["n"][keep])
        channels.append({k: v[keep][order] for k, v in fields.items()})
    return channels


def term_inverse(value, code):
    """Discriminator output in Q4.13 LSB that gives a gain term."""
    m, rs = code
    return np.asarray(value, dtype=float) * 2.0 ** rs / (m * 2.0 ** 16)


def fll_terms(track):
    """K2 term of every tick, the frequency step less the rate in whole units."""
    step = np.zeros(len(track["n"]), dtype=np.int64)
    step[1:] = track["freq"][1:] - track["freq"][:-1] - track["rate"][:-1]
    return step


# =============================================================================
# Loop-branch discriminators
# =============================================================================


def magnitude(x):
    """max(a, 7a/8 + b/2) of the absolute parts."""
    a = np.maximum(np.abs(x.real), np.abs(x.imag))
    b = np.minimum(np.abs(x.real), np.abs(x.imag))
    return np.maximum(a, 7 * a / 8 + b / 2)


def fll_outputs(track, length, loads, shift_of_mode):
    """Discriminator output (rad) at every block end of the given length.

    Returns a dict from the block-end tick to the output, for the block ends
    that give one after the last load before them. Blocks follow the tick
    counter from reset, the first sample being tick 0.
    """
    n = track["n"]
    if not np.array_equal(n, np.arange(len(n))):
        raise ValueError("update log misses ticks")
    blocks = len(n) // length
    shift = int(np.log2(length))
    re = track["re"][:blocks * length].reshape(blocks, length).sum(axis=1) >> shift
    im = track["im"][:blocks * length].reshape(blocks, length).sum(axis=1) >> shift
    means = re.astype(float) + 1j * im.astype(float)
    floor = 16.0 if length == 8 else 4.0
    outputs = {}
    loads = sorted(loads)
    x = 0.0
    t = 0.0
    filled = 0
    since_load = 0
    for k in range(blocks):
        end = (k + 1) * length - 1
        if any(k * length <= lo <= end for lo in loads):
            since_load = 0
        since_load += 1
        if since_load <= 2 or k == 0:
            continue
        lag = means[k] * np.conj(means[k - 1])
        if since_load == 3:
            filled = 0
        else:
            power = max(magnitude(np.asarray(x)).item(), t / floor)
            outputs[end] = float(np.clip(lag.imag / power, -E_LIMIT, E_LIMIT)) if power > 0 else 0.0
        s = min(shift_of_mode(track["mode"][end]), filled.bit_length())
        x += (lag - x) * 2.0 ** -s
        t += (abs(means[k]) ** 2 - t) * 2.0 ** -s
        filled += 1
    return outputs


def wide_shift(mode):
    return 5


def narrow_shift(mode):
    return 8 if mode in (PLL, COSTAS) else 4


# =============================================================================
# Narrowing schedule
# =============================================================================


def applied_bandwidth(modes, cfg_bw, dwell):
    """Applied bandwidth per tick from the mode and the configured code."""
    applied = np.zeros(len(modes), dtype=np.int64)
    code = max(int(cfg_bw[0]), BW300)
    since = 0
    previous = HOLD
    for k, (mode, want) in enumerate(zip(modes, cfg_bw)):
        tracking = mode in (PLL, COSTAS)
        if not tracking:
            code = max(int(want), BW300)
            since = k
        elif previous not in (PLL, COSTAS):
            code = max(int(want), BW300)
            since = k
        elif want > code:
            code = int(want)
            since = k
        elif want < code and k - since >= max(dwell, LEAST_DWELL[code]):
            code -= 1
            since = k
        applied[k] = code
        previous = mode
    return applied


# =============================================================================
# Case schedules
# =============================================================================


class Schedule:
    def __init__(self):
        self.entries = []

    def add(self, tick, name, chan, value):
        self.entries.append((int(tick), len(self.entries), f"{name}{chan}", int(value)))

    def levels(self, chan, name, ticks, start):
        """Value of a level entry at every tick of one channel."""
        out = np.full(ticks, start, dtype=np.int64)
        for tick, _, key, value in sorted(self.entries):
            if key == f"{name}{chan}":
                out[tick:] = value
        return out

    def ticks_of(self, chan, name):
        return [tick for tick, _, key, _ in sorted(self.entries) if key == f"{name}{chan}"]

    def write(self, directory):
        lines = [f"{tick} {key} {value}" for tick, _, key, value in sorted(self.entries)]
        Path(directory, "schedule.txt").write_text("\n".join(lines) + "\n")


def micro(x):
    return int(round(x * 1e6))


NARROW_PLAN = [
    # dwell, target code, PLL entry, narrowing command
    (0, 0, 1500, 4000),
    (800, 1, 1711, 4613),
    (2500, 2, 1922, 5226),
    (7000, 1, 2133, 5839),
]


def narrow_case(seed, first_only=False):
    rng = np.random.default_rng(seed)
    sched = Schedule()
    last = 0
    for c, (dwell, target, entry, narrow) in enumerate(NARROW_PLAN):
        carrier = 1000.0 + 150.0 * c + rng.uniform(-5, 5)
        sched.add(0, "bw", c, 5)
        sched.add(0, "dwell", c, dwell)
        sched.add(0, "cn0", c, 5500)
        sched.add(0, "carrier", c, micro(carrier))
        sched.add(3 + c, "freq", c, units(carrier - 40.0))
        sched.add(3 + c, "rate", c, 0)
        sched.add(3 + c, "mode", c, FLL_NARROW)
        sched.add(3 + c, "load", c, 1)
        sched.add(entry, "mode", c, PLL)
        sched.add(narrow, "bw", c, target)
        steps = first_steps(dwell, target, entry, narrow)
        # the later steps are timed from the latest first step that
        # check_narrow accepts
        latest = max(narrow, entry) + max(dwell, LEAST_DWELL[5])
        last = max(last, steps[0] + 4000 if first_only else latest + steps[-1] - steps[0] + 700)
    return sched, last


def narrow_first_case(seed):
    return narrow_case(seed, first_only=True)


def fll_case(seed):
    rng = np.random.default_rng(seed)
    sched = Schedule()
    ticks = 4200
    for c in range(NUM_CHAN):
        base = 5000.0 + 1300.0 * c
        sched.add(0, "bw", c, BW300)
        sched.add(0, "cn0", c, 6000)
        sched.add(0, "carrier", c, micro(base))
        sched.add(3 + c, "freq", c, units(base))
        sched.add(3 + c, "rate", c, 0)
        sched.add(3 + c, "mode", c, FLL_WIDE)
        sched.add(3 + c, "load", c, 1)
        for tick in range(10, 2048, 8):
            sched.add(tick, "carrier", c, micro(base + rng.uniform(-900, 900)))
        sched.add(2051 + c, "mode", c, FLL_NARROW)
        for tick in range(2050, ticks, 32):
            sched.add(tick, "carrier", c, micro(base + rng.uniform(-250, 250)))
    return sched, ticks


GAIN_PHASE = 0.5  # rad, PLL and COSTAS
GAIN_WIDE_HZ = 1200.0
GAIN_NARROW_HZ = 300.0
GAIN_CN0 = [35.0, 38.0, 60.0]
GAIN_SKIP = 8192
GAIN_PLAN = [(PLL, GAIN_PHASE), (FLL_WIDE, GAIN_WIDE_HZ), (FLL_NARROW, GAIN_NARROW_HZ),
             (FLL_WIDE, -GAIN_WIDE_HZ)]

# Suppressed-carrier runs. The symbol terms depend on Es/N0 and on df Ts alone,
# so each C/N0 is taken at the Es/N0 it gives at 1 ksym/s and the symbols are
# sent faster, which averages more of them per simulated second.
SC_RATE_OF_CN0 = 1000.0
MOD_PM, MOD_BPSK, MOD_QPSK, MOD_UQPSK = range(4)
MOD_NAMES = ["PM", "BPSK", "QPSK", "UQPSK"]
UQPSK_DOWN_DB = 10.0
WIDE_TURN = 0.2  # df Ts
NARROW_TURN = 0.1  # P df Ts
# kind: (mode, symbol rate, channels as (modulation, sign of the offset))
SC_PLANS = {
    "costas": (COSTAS, 32000, [(MOD_BPSK, 1), (MOD_QPSK, 1), (MOD_QPSK, 1), (MOD_UQPSK, 1)]),
    "symwide": (FLL_WIDE, 32000, [(MOD_BPSK, 1), (MOD_BPSK, -1), (MOD_QPSK, 1),
                                  (MOD_UQPSK, -1)]),
    "symnarrow": (FLL_NARROW, 48000, [(MOD_BPSK, 1), (MOD_BPSK, -1), (MOD_UQPSK, 1),
                                      (MOD_UQPSK, -1)]),
    "qpsknarrow": (FLL_NARROW, 48000, [(MOD_QPSK, 1), (MOD_QPSK, -1), (MOD_QPSK, 1),
                                       (MOD_QPSK, -1)]),
}
# ticks per run, so that every figure reaches a 1-sigma error under 3 % over two seeds
GAIN_TICKS = {
    "loop": {35.0: 120_000, 38.0: 50_000, 60.0: 15_000},
    "costas": {35.0: 48_000, 38.0: 25_000, 60.0: 12_000},
    "symwide": {35.0: 30_000, 38.0: 15_000, 60.0: 12_000},
    "symnarrow": {35.0: 25_000, 38.0: 15_000, 60.0: 12_000},
    "qpsknarrow": {35.0: 180_000, 38.0: 40_000, 60.0: 12_000},
}
SC_LOAD = 3


def power_of(modulation):
    return 4 if modulation == MOD_QPSK else 2


def esn0_of(cn0_db):
    return cn0_db - 10 * np.log10(SC_RATE_OF_CN0)


def costas_phase(modulation):
    """Held phase of a COSTAS channel, the same share of the stable range."""
    return GAIN_PHASE * 2 / power_of(modulation)


def sc_offset(mode, rate, modulation, sign):
    """Carrier offset in Hz of one suppressed-carrier channel."""
    if mode == FLL_WIDE:
        return sign * WIDE_TURN * rate
    if mode == FLL_NARROW:
        return sign * NARROW_TURN * rate / power_of(modulation)
    return 0.0


def sc_case(kind, cn0_db):
    """Four channels with the loop open on symbols of one Es/N0."""
    mode, rate, plan = SC_PLANS[kind]
    sched = Schedule()
    for c, (modulation, sign) in enumerate(plan):
        sched.add(0, "bw", c, BW300)
        sched.add(0, "cn0", c, int(round(cn0_db * 100)))
        sched.add(0, "open", c, 1)
        if mode == COSTAS:
            sched.add(0, "phase", c, micro(costas_phase(modulation) / (2 * np.pi)))
        else:
            sched.add(0, "carrier", c, micro(sc_offset(mode, rate, modulation, sign)))
        sched.add(0, "mod", c, modulation)
        sched.add(0, "qdown", c, int(round(UQPSK_DOWN_DB * 100)))
        sched.add(0, "symrate", c, rate)
        sched.add(0, "esn0", c, int(round(esn0_of(cn0_db) * 100)))
        sched.add(SC_LOAD + c, "freq", c, 0)
        sched.add(SC_LOAD + c, "rate", c, 0)
        sched.add(SC_LOAD + c, "mode", c, HOLD if mode == COSTAS else mode)
        sched.add(SC_LOAD + c, "load", c, 1)
        if mode == COSTAS:
            sched.add(40 + c, "mode", c, COSTAS)
    return sched


def gain_case(cn0_db, ticks):
    sched = Schedule()
    for c, (mode, offset) in enumerate(GAIN_PLAN):
        sched.add(0, "bw", c, BW300)
        sched.add(0, "cn0", c, int(round(cn0_db * 100)))
        sched.add(0, "open", c, 1)
        if mode == PLL:
            sched.add(0, "phase", c, micro(offset / (2 * np.pi)))
        else:
            sched.add(0, "carrier", c, micro(offset))
        sched.add(3 + c, "freq", c, 0)
        sched.add(3 + c, "rate", c, 0)
        sched.add(3 + c, "mode", c, HOLD if mode == PLL else mode)
        sched.add(3 + c, "load", c, 1)
        if mode == PLL:
            sched.add(40 + c, "mode", c, PLL)
    return sched


CASES = {"narrow": narrow_case, "narrow_first": narrow_first_case, "fll": fll_case}


def write_case(directory, sched, ticks, seed, amp=4000, extra=None):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    write_plusargs(directory, {"ticks": ticks, "seed": seed, "amp": amp, **(extra or {})})
    sched.write(directory)


# =============================================================================
# Checks
# =============================================================================


def first_steps(dwell, target, entry, narrow):
    """Tick of every narrowing step, with the first one where the applied
    bandwidth has been held for the dwell at the command."""
    steps = []
    code = 5
    at = max(narrow, entry + max(dwell, LEAST_DWELL[code]))
    while code > target:
        steps.append(at)
        code -= 1
        at += max(dwell, LEAST_DWELL[code])
    return steps


def narrow_track(directory, checker, c, ticks):
    dwell, target, entry, narrow = NARROW_PLAN[c]
    label = f"narrow chan {c} (dwell {dwell}, to {BANDWIDTHS[target]} Hz)"
    track = load_updates(directory)[c]
    if not checker.equal(f"{label}: ticks logged", len(track["n"]), ticks):
        return label, None
    return label, track


def check_narrow(directory, checker, seed):
    """Step intervals, codes and lock. The first step of each channel is
    bounded here and timed exactly by check_narrow_first."""
    _, ticks = narrow_case(seed)
    for c, (dwell, target, entry, narrow) in enumerate(NARROW_PLAN):
        label, track = narrow_track(directory, checker, c, ticks)
        if track is None:
            continue
        seen = track["bw"].astype(np.int64)
        steps = np.nonzero(np.diff(seen))[0] + 1
        print(f"    {label}: steps at {steps.tolist()}")
        if not checker.equal(f"{label}: number of steps", len(steps), 5 - target):
            continue
        codes = seen[np.concatenate(([0], steps))]
        checker.equal(f"{label}: codes applied in turn", codes, np.arange(5, target - 1, -1))
        checker.equal(f"{label}: code before the PLL entry", int(seen[entry - 1]), 5)
        latest = max(narrow, entry) + max(dwell, LEAST_DWELL[5])
        checker.true(f"{label}: first step at tick {steps[0]}, between the command at {narrow} "
                     f"and {latest}", narrow <= steps[0] <= latest)
        gaps = np.diff(steps)
        dwells = [max(dwell, LEAST_DWELL[code]) for code in range(4, target, -1)]
        checker.equal(f"{label}: ticks between steps", gaps, np.array(dwells, dtype=np.int64))
        tail = slice(ticks - 1000, ticks)
        phase = np.angle(np.exp(2j * np.pi * track["error"][tail]))
        checker.below(f"{label}: rms phase error of the last 1000 ticks, rad",
                      float(np.sqrt(np.mean(phase ** 2))), 0.1)
        checker.equal(f"{label}: phase_lock over the last 1000 ticks",
                      int(np.min(track["phase_lock"][tail])), 1)


def check_narrow_first(directory, checker, seed):
    """Applied bandwidth at every tick, first step included."""
    sched, ticks = narrow_first_case(seed)
    for c, (dwell, target, entry, narrow) in enumerate(NARROW_PLAN):
        label, track = narrow_track(directory, checker, c, ticks)
        if track is None:
            continue
        modes = sched.levels(c, "mode", ticks, HOLD)
        cfg_bw = sched.levels(c, "bw", ticks, BW300)
        expected = applied_bandwidth(modes, cfg_bw, dwell)
        seen = track["bw"].astype(np.int64)
        steps_expected = np.nonzero(np.diff(expected))[0] + 1
        steps_seen = np.nonzero(np.diff(seen))[0] + 1
        print(f"    {label}: steps expected at {steps_expected.tolist()}, "
              f"seen at {steps_seen.tolist()}")
        checker.equal(f"{label}: first step tick", int(steps_seen[0]) if len(steps_seen) else -1,
                      first_steps(dwell, target, entry, narrow)[0])
        wrong = np.nonzero(seen != expected)[0]
        checker.equal(f"{label}: ticks with a wrong applied bandwidth", len(wrong), 0)


def fll_errors(track, mode, loads, start):
    """Seen and modelled outputs (Q4.13 LSB) at the block ends of one mode."""
    length = FLL_BLOCK[mode]
    shift = wide_shift if mode == FLL_WIDE else narrow_shift
    model = fll_outputs(track, length, loads, shift)
    step = fll_terms(track)
    ends, seen, expected = [], [], []
    for end, value in sorted(model.items()):
        if end < start or track["mode"][end] != mode:
            continue
        ends.append(end)
        seen.append(term_inverse(step[end], FLL_K2[mode]))
        expected.append(value * E_ONE)
    return np.array(ends), np.array(seen), np.array(expected)


def check_fll(directory, checker, seed):
    sched, ticks = fll_case(seed)
    tracks = load_updates(directory)
    for c in range(NUM_CHAN):
        track = tracks[c]
        label = f"fll chan {c}"
        if not checker.equal(f"{label}: ticks logged", len(track["n"]), ticks):
            continue
        loads = sched.ticks_of(c, "load")
        start = loads[0] + 128
        modes = track["mode"]
        step = fll_terms(track)
        for mode in (FLL_WIDE, FLL_NARROW):
            name = f"{label} {MODE_NAMES[mode]}"
            length = FLL_BLOCK[mode]
            ends, seen, expected = fll_errors(track, mode, loads, start)
            if not checker.above(f"{name}: updates compared", len(ends), 50):
                continue
            bound = 0.004 * np.abs(expected) + 4
            miss = np.abs(seen - expected) > bound
            worst = np.argmax(np.abs(seen - expected) - bound)
            print(f"    {name}: {len(ends)} updates, outputs {np.min(expected) / E_ONE:+.3f} to "
                  f"{np.max(expected) / E_ONE:+.3f} rad, worst at tick {ends[worst]}: seen "
                  f"{seen[worst]:.1f} model {expected[worst]:.1f} LSB")
            checker.equal(f"{name}: updates off the model by more than 0.4 % + 4 LSB",
                          int(np.sum(miss)), 0)
            n = np.arange(ticks)
            between = (modes == mode) & (n >= start) & ((n % length) != length - 1)
            checker.equal(f"{name}: frequency steps between block ends beyond the rate",
                          int(np.count_nonzero(step[between])), 0)
        fll = np.isin(modes, (HOLD, FLL_WIDE, FLL_NARROW))
        checker.equal(f"{label}: FLL ticks whose NCO word is not bits 47:8 of the frequency",
                      int(np.count_nonzero(track["word"][fll] != track["freq"][fll] >> 8)), 0)
        wide_end = 2048
        carrier = 5000.0 + 1300.0 * c
        nco = track["freq"][wide_end - 512:wide_end] * FREQ_UNIT
        checker.below(f"{label}: FLL_WIDE mean NCO frequency off the carrier centre, Hz",
                      abs(float(np.mean(nco)) - carrier), 300.0)


# =============================================================================
# Symbol discriminators
# =============================================================================

KAY_WEIGHTS = np.array([11, 18, 23, 24, 23, 18, 11])
SYM_REFERENCE_SYMBOLS = 8_000_000
SYM_REFERENCE_BLOCK = 1_000_000


def uqpsk_share():
    return 1.0 / (1.0 + 10 ** (UQPSK_DOWN_DB / 10))


def arm_factor():
    """UQPSK r = (P_I - P_Q) / (P_I + P_Q)."""
    return 1.0 - 2.0 * uqpsk_share()


def sym_halves(rng, modulation, esn0_db, count, turn, phase):
    """Half-symbol integrals at unit amplitude S, each at the phase of its
    centre, the carrier turning by turn cycles per symbol."""
    first = rng.choice([-1.0, 1.0], count)
    second = rng.choice([-1.0, 1.0], count)
    if modulation == MOD_QPSK:
        data = (first + 1j * second) / np.sqrt(2)
    elif modulation == MOD_UQPSK:
        share = uqpsk_share()
        data = np.sqrt(1 - share) * first + 1j * np.sqrt(share) * second
    else:
        data = first + 0j
    sigma = 0.5 / np.sqrt(10 ** (esn0_db / 10))
    centre = 2 * np.pi * (phase + turn * np.arange(count))
    halves = []
    for shift in (-0.25, 0.25):
        noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        halves.append(data / 2 * np.exp(1j * (centre + 2 * np.pi * shift * turn)) + noise)
    return halves


def clip_complex(x, limit):
    return np.clip(x.real, -limit, limit) + 1j * np.clip(x.imag, -limit, limit)


def qpsk_slope(rho):
    x = np.sqrt(rho / 2)
    return np.sqrt(2) * (erf(x) - 2 * x * np.exp(-x * x) / np.sqrt(np.pi))


def sym_terms(mode, modulation, esn0_db, h1, h2):
    """Terms of the specification's symbol table, before the conversion to
    the loop-branch units, with the saturations of y, z, X and the narrow term."""
    rho = 10 ** (esn0_db / 10)
    y = clip_complex(h1 + h2, 8.0)
    if mode == COSTAS:
        if modulation == MOD_BPSK:
            return np.imag(y) * np.sign(np.real(y)) / erf(np.sqrt(rho))
        if modulation == MOD_QPSK:
            return ((np.imag(y) * np.sign(np.real(y)) - np.real(y) * np.sign(np.imag(y)))
                    / qpsk_slope(rho))
        return np.real(y) * np.imag(y) / arm_factor()
    if mode == FLL_WIDE:
        return 4 * np.imag(h2 * np.conj(h1))
    z = clip_complex(-y ** 4 if modulation == MOD_QPSK else y ** 2, 256.0)
    lag = clip_complex(z[1:] * np.conj(z[:-1]), 256.0)
    blocks = len(lag) // 7
    term = lag.imag[:blocks * 7].reshape(blocks, 7) @ KAY_WEIGHTS / 128
    if modulation == MOD_UQPSK:
        term = term / arm_factor() ** 2
    return np.clip(term, -64.0, 64.0)


def sym_turn(mode, rate, modulation, sign):
    return sc_offset(mode, rate, modulation, sign) / rate


UPDATE_TICKS = {COSTAS: 1, FLL_WIDE: 8, FLL_NARROW: 32}


def update_errors(mode, modulation, rate, terms):
    """Error of every loop update from the terms of one channel: the mean of
    the terms since the previous update in loop-branch units, saturated at
    16 rad (64 rad in FLL_NARROW, whose error is carried at a quarter), and
    held over updates without a term. Returns the errors and the number of
    updates each stands for."""
    symbols_per_term = 7 if mode == FLL_NARROW else 1
    when = np.arange(len(terms)) * symbols_per_term / rate
    update = np.floor(when / (UPDATE_TICKS[mode] * TICK)).astype(np.int64)
    sums = np.bincount(update, weights=terms)
    counts = np.bincount(update)
    used = np.flatnonzero(counts)
    limit = 4 * E_LIMIT if mode == FLL_NARROW else E_LIMIT
    errors = np.clip(sym_factor(mode, rate, modulation) * sums[used] / counts[used],
                     -limit, limit)
    held = np.diff(np.append(used, len(counts)))
    return errors, held


def sym_reference(mode, modulation, esn0_db, turn, rate, seed=7):
    """Mean symbol error per update on model symbols, in the units of the
    symbol term, and its 1-sigma error."""
    rng = np.random.default_rng(seed)
    phase = costas_phase(modulation) / (2 * np.pi) if mode == COSTAS else 0.0
    means = []
    for _ in range(SYM_REFERENCE_SYMBOLS // SYM_REFERENCE_BLOCK):
        h1, h2 = sym_halves(rng, modulation, esn0_db, SYM_REFERENCE_BLOCK, turn, phase)
        errors, held = update_errors(mode, modulation, rate,
                                     sym_terms(mode, modulation, esn0_db, h1, h2))
        means.append(np.sum(errors * held) / np.sum(held) / sym_factor(mode, rate, modulation))
    means = np.array(means)
    return float(np.mean(means)), float(np.std(means, ddof=1) / np.sqrt(len(means)))


def sym_small_signal(mode, modulation, turn):
    """Term of a small error, phi or the sine of the specification's table."""
    if mode == COSTAS:
        return costas_phase(modulation)
    if mode == FLL_WIDE:
        return np.pi * turn
    return 2 * np.pi * power_of(modulation) * turn


def sym_factor(mode, rate, modulation):
    """Conversion of a symbol term to the loop-branch units, from bits 28:12
    of the symbol-rate word as the specification takes T Rs."""
    word = int(rate / (R_BB / 8) * 2.0 ** 32 + 0.5)
    t_rs = ((word >> 12) << 12) * 2.0 ** -26
    if mode == FLL_WIDE:
        return 16 * t_rs
    if mode == FLL_NARROW:
        return 32 * t_rs / power_of(modulation)
    return 1.0


# =============================================================================
# Gain measurement
# =============================================================================


def batch_mean(values, batches=40):
    values = np.asarray(values, dtype=float)
    size = len(values) // batches
    means = values[:size * batches].reshape(batches, size).mean(axis=1)
    return float(np.mean(means)), float(np.std(means, ddof=1) / np.sqrt(batches))


def noiseless_output(mode, offset, ticks=4096, amp=4000):
    """Model output (rad) without noise for a static offset, open loop."""
    if mode == PLL:
        return float(np.sin(offset))
    n = np.arange(ticks)
    phase = 2 * np.pi * offset * TICK * (n + 1)
    track = {"n": n, "re": np.floor(amp * np.cos(phase) + 0.5).astype(np.int64),
             "im": np.floor(amp * np.sin(phase) + 0.5).astype(np.int64),
             "mode": np.full(ticks, mode)}
    shift = wide_shift if mode == FLL_WIDE else narrow_shift
    outputs = fll_outputs(track, FLL_BLOCK[mode], [3], shift)
    return float(np.mean([v for end, v in outputs.items() if end > ticks // 2]))


def small_signal(mode, offset):
    if mode == PLL:
        return offset
    return 2 * np.pi * offset * FLL_BLOCK[mode] * TICK


def measured_outputs(track, mode, skip):
    """Discriminator outputs recovered from the loop's frequency words."""
    n = track["n"]
    if mode in (PLL, COSTAS):
        keep = (n >= skip) & (track["mode"] == mode)
        k1 = track["word"][keep] * 256 - track["freq"][keep] + 128
        return term_inverse(k1, PLL_K1[BW300]) / E_ONE
    length = FLL_BLOCK[mode]
    step = fll_terms(track)
    keep = (n >= skip) & (n % length == length - 1) & (track["mode"] == mode)
    return term_inverse(step[keep], FLL_K2[mode]) / E_ONE


def run_gain_one(bench, out, kind, cn0_db, seed, reuse=False):
    ticks = GAIN_TICKS[kind][cn0_db]
    directory = Path(out) / f"{kind}_cn0_{cn0_db:g}_seed{seed}"
    log_path = directory / "log"
    # a finished run of the same bench is kept when asked to
    kept = (reuse and log_path.exists()
            and log_path.stat().st_mtime > Path(bench).stat().st_mtime
            and "TEST PASSED" in log_path.read_text(errors="replace"))
    if not kept:
        sched = gain_case(cn0_db, ticks) if kind == "loop" else sc_case(kind, cn0_db)
        write_case(directory, sched, ticks, seed)
        cmd = [bench, "+verilator+rand+reset+2", f"+test_dir={directory.resolve()}",
               f"+seed={seed}"]
        with open(log_path, "w") as log:
            code = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT).returncode
        if code != 0:
            return directory, kind, cn0_db, False
    text = log_path.read_text(errors="replace")
    return directory, kind, cn0_db, "TEST PASSED" in text and "%Error" not in text


def gain_rows(kinds):
    """Every reported figure: its name, the kind of run and the channels."""
    rows = []
    if "loop" in kinds:
        for mode in (PLL, FLL_WIDE, FLL_NARROW):
            rows.append((MODE_NAMES[mode], "loop",
                         [c for c, (m, _) in enumerate(GAIN_PLAN) if m == mode]))
    for kind in kinds:
        if kind == "loop":
            continue
        mode, _, plan = SC_PLANS[kind]
        for modulation in sorted({m for m, _ in plan}):
            rows.append((f"{MODE_NAMES[mode]} {MOD_NAMES[modulation]}", kind,
                         [c for c, (m, _) in enumerate(plan) if m == modulation]))
    return rows


NOISE_FREE_ESN0 = 200.0


def channel_ratio(kind, track, c, cn0, references):
    """Outputs of one channel over the noise-free mean output of the model at
    the same offset, the model's own ratio at this C/N0 (1 for PM, whose model
    is noise-free) and the model's 1-sigma error."""
    if kind == "loop":
        mode, offset = GAIN_PLAN[c]
        reference = noiseless_output(mode, offset)
        return measured_outputs(track, mode, GAIN_SKIP) / reference, 1.0, 0.0
    mode, rate, plan = SC_PLANS[kind]
    modulation, sign = plan[c]
    turn = sym_turn(mode, rate, modulation, sign)
    for esn0 in (esn0_of(cn0), NOISE_FREE_ESN0):
        key = (mode, modulation, esn0, turn)
        if key not in references:
            references[key] = sym_reference(mode, modulation, esn0, turn, rate)
    mean, error = references[(mode, modulation, esn0_of(cn0), turn)]
    free, _ = references[(mode, modulation, NOISE_FREE_ESN0, turn)]
    factor = sym_factor(mode, rate, modulation)
    return (measured_outputs(track, mode, GAIN_SKIP) / (factor * free), mean / free,
            error / abs(free))


# PM gains are specified from 35 dB-Hz and the symbol gains from an Es/N0 of 5 dB
SPEC_FROM_CN0 = 35.0


def gain(opts):
    kinds = opts.kinds.split(",")
    runs = [(kind, cn0, opts.first_seed + s) for kind in kinds for cn0 in GAIN_CN0
            for s in range(opts.seeds)]
    # longest runs first, so the two jobs end together
    runs.sort(key=lambda r: -GAIN_TICKS[r[0]][r[1]])
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        results = list(pool.map(lambda r: run_gain_one(opts.bench, opts.out, *r, opts.reuse),
                                runs))
    checker = Checker(opts.target)
    pooled = {}
    slopes = {}
    references = {}
    rows = gain_rows(kinds)
    for directory, kind, cn0, ok in results:
        if not checker.true(f"simulation {directory.name}", ok):
            continue
        tracks = load_updates(directory)
        for name, row_kind, channels in rows:
            if row_kind != kind:
                continue
            for c in channels:
                ratios, slope, model_error = channel_ratio(kind, tracks[c], c, cn0, references)
                pooled.setdefault((name, cn0), []).append(ratios)
                slopes.setdefault((name, cn0), []).append((slope, model_error))
    for name, kind, _ in rows:
        figures = {}
        for cn0 in GAIN_CN0:
            if (name, cn0) not in pooled:
                checker.true(f"{name} at {cn0:g} dB-Hz measured", False)
                continue
            ratios = np.concatenate(pooled[(name, cn0)])
            value, sigma = batch_mean(ratios)
            model = float(np.mean([m for m, _ in slopes[(name, cn0)]]))
            model_error = float(np.max([e for _, e in slopes[(name, cn0)]]))
            figures[cn0] = value / model if kind == "costas" else value
            where = "" if kind == "loop" else f", Es/N0 {esn0_of(cn0):g} dB"
            print(f"{opts.target}: {name} at {cn0:g} dB-Hz{where}: gain {value:.4f}, 1 sigma "
                  f"{sigma:.4f}, {len(ratios)} updates; model {model:.4f}, 1 sigma "
                  f"{model_error:.4f}")
            checker.below(f"{name} {cn0:g} dB-Hz: 1 sigma of the mean", sigma / abs(value), 0.03)
            if cn0 >= SPEC_FROM_CN0:
                # The decision-directed COSTAS mean away from zero error depends on
                # Es/N0 by the specification's own slope, so the model is its value.
                # Every other mean is specified free of noise.
                if kind != "costas":
                    checker.within(f"{name} {cn0:g} dB-Hz: gain against the noise-free value",
                                   value, 1.0, 0.10)
                checker.within(f"{name} {cn0:g} dB-Hz: gain against the model", value / model,
                               1.0, 0.10)
        top = figures.get(60.0)
        for cn0, value in figures.items():
            if top is not None and cn0 != 60.0:
                checker.within(f"{name} {cn0:g} dB-Hz: gain against 60 dB-Hz", value / top,
                               1.0, 0.10)
    return checker.finish()


# =============================================================================
# freq_lock of the symbol indicators
# =============================================================================

SYM_LAG_SHIFT = 8
SYM_LOCK_SHIFT = 9
LOCK_RESTART_SYMBOLS = 256
LAG_FULL = 2 ** (SYM_LAG_SHIFT - 1)
FREQ_SET = 2.0 ** -5
FREQ_HOLD = 2.0 ** -4
# E filter shift f = min(FREQ_SHIFT_MAX, max(FREQ_SHIFT_MIN, b - FREQ_LEAD_BASE))
FREQ_SHIFT_MIN = 7
FREQ_SHIFT_MAX = 14
FREQ_LEAD_BASE = 13
LOCK_UPDATE_TICKS = 32


def rate_word(rate):
    """cfg.demod.sym_rate of a symbol rate, as the benches write it."""
    return int(rate / (R_BB / 8) * 2.0 ** 32 + 0.5)


def freq_shift(rate, low=FREQ_SHIFT_MIN, high=FREQ_SHIFT_MAX, base=FREQ_LEAD_BASE):
    lead = rate_word(rate).bit_length() - 1
    return min(high, max(low, lead - base))


def first_order(x, shift):
    gain = 2.0 ** -shift
    return lfilter([gain], [1, gain - 1], x)


def geared(x, shift):
    """First-order filter from a cleared state whose n-th input (from 0) is
    taken with the gain 2^-min(bit length of n, shift), a running mean over
    powers of two until the filter reaches its length."""
    x = np.asarray(x)
    y = np.empty_like(x)
    state = 0.0
    start = 0
    g = 0
    while start < len(x):
        end = len(x) if g >= shift else min(len(x), 2 ** g)
        gain = 2.0 ** -min(g, shift)
        part, _ = lfilter([gain], [1, gain - 1], x[start:end], zi=[state * (1 - gain)])
        y[start:end] = part
        state = part[-1]
        start = end
        g += 1
    return y


def approx_magnitude(x):
    a = np.maximum(np.abs(x.real), np.abs(x.imag))
    b = np.minimum(np.abs(x.real), np.abs(x.imag))
    return np.maximum(a, 7 * a / 8 + b / 2)


def indicator_flags(y, modulation, shift, lock_thr=0.5, flock_thr=0.5, phase=True, confirm=1):
    """freq_lock and phase_lock of the specification at every symbol from a
    restart of the symbol path, y being the symbols over S. With phase False
    phase_lock is held low, as in the FLL stages where the phase turns. A
    confirm count above one sets freq_lock only after that many successive
    symbols pass the set condition, a variant that the specification does
    not use."""
    y = clip_complex(np.asarray(y), 8.0)
    z = clip_complex(-y ** 4 if modulation == MOD_QPSK else y ** 2, 256.0)
    count = len(z)
    lock = geared(np.clip(z.real, -128.0, 128.0), SYM_LOCK_SHIFT)
    lag = clip_complex(z[1:] * np.conj(z[:-1]), 256.0)
    lag_filtered = geared(lag, SYM_LAG_SHIFT)
    magnitude = np.maximum(approx_magnitude(lag_filtered), 1.0 / 16)
    cos_metric = np.concatenate(([0.0], lag_filtered.real / magnitude))
    sine = lag_filtered.imag / magnitude
    # E takes the sine once the lag filter holds LAG_FULL lag products
    error = np.zeros(count)
    error[LAG_FULL + 1:] = geared(sine[LAG_FULL:], shift)[:count - LAG_FULL - 1]
    k = np.arange(count)
    lag_full = k >= LAG_FULL
    error_full = k >= LAG_FULL + 2 ** (shift - 1)
    fmetric = cos_metric >= flock_thr
    set_ok = (lag_full & error_full & fmetric & (np.abs(error) <= FREQ_SET)).tolist()
    hold_ok = (lag_full & error_full & fmetric & (np.abs(error) <= FREQ_HOLD)).tolist()
    lock_full = k >= LOCK_RESTART_SYMBOLS - 1
    lock_level = lock.tolist()
    freq_flag = np.zeros(count, dtype=bool)
    phase_flag = np.zeros(count, dtype=bool)
    freq_lock = phase_lock = False
    hold_level = lock_thr - lock_thr / 4
    passed = 0
    for n in range(count):
        passed = passed + 1 if set_ok[n] else 0
        keep = freq_lock and (phase_lock or hold_ok[n])
        freq_lock = bool(lag_full[n] and error_full[n] and (passed >= confirm or keep))
        level = hold_level if phase_lock else lock_thr
        phase_lock = bool(phase and lock_full[n] and lock_level[n] >= level)
        freq_flag[n] = freq_lock
        phase_flag[n] = phase_lock
    return freq_flag, phase_flag


def model_symbols(rng, modulation, esn0_db, count, turn):
    """Symbols over S with the carrier turning by turn cycles of z per symbol."""
    h1, h2 = sym_halves(rng, modulation, esn0_db, count, turn / power_of(modulation), 0.0)
    return h1 + h2


def at_updates(flag, rate, offset=0.0):
    """The flag as tg_sup reads it at each lock update, the latest symbol's."""
    per = LOCK_UPDATE_TICKS * TICK * rate
    taken = np.floor(offset + np.arange(0, len(flag) / per) * per).astype(np.int64)
    return flag[taken[taken < len(flag)]]


def set_time(rng, modulation, esn0_db, rate, shift, trials, limit, confirm=1):
    """Symbols from a restart to the first freq_lock at zero error, phase_lock
    held low, per trial (limit for a trial that never set)."""
    times = []
    for _ in range(trials):
        flag, _ = indicator_flags(model_symbols(rng, modulation, esn0_db, limit, 0.0),
                                  modulation, shift, phase=False, confirm=confirm)
        first = np.flatnonzero(flag)
        times.append(int(first[0]) if len(first) else limit)
    return np.array(times)


STUDY_MODS = [MOD_BPSK, MOD_QPSK, MOD_UQPSK]
STUDY_ESN0 = [5.0, 10.0]
STUDY_RATES = [1000.0, 256000.0]
STUDY_TURN = 0.04
SET_TARGET = 1e-3


def freq_lock_set(opts):
    """Probability per lock update that freq_lock is set at P df Ts = 0.04 and
    time to set at zero error, every modulation at 5 and 10 dB Es/N0, at 1 and
    256 ksym/s, for the E filter rule given."""
    rng = np.random.default_rng(opts.seed)
    rule = (opts.shift_min, opts.shift_max, opts.lead_base)
    print(f"freq_lock set test, f = min({rule[1]}, max({rule[0]}, b - {rule[2]})), set "
          f"after {opts.confirm} passing symbols, "
          f"at least {opts.symbols} symbols per point at P df Ts = {STUDY_TURN:g}, "
          f"{opts.trials} restarts at zero error, seed {opts.seed}, thresholds 0.5")
    misses = []
    for rate in STUDY_RATES:
        shift = freq_shift(rate, *rule)
        per_update = LOCK_UPDATE_TICKS * TICK * rate
        for modulation in STUDY_MODS:
            for esn0_db in STUDY_ESN0:
                # at least 100 filter lengths after the settling
                count = max(opts.symbols, 2 ** (shift + 3) + 100 * 2 ** shift)
                y = model_symbols(rng, modulation, esn0_db, count, STUDY_TURN)
                flag, phase_flag = indicator_flags(y, modulation, shift, confirm=opts.confirm)
                seen = at_updates(flag[2 ** (shift + 3):], rate)
                high = float(np.mean(seen))
                sets = int(np.sum(seen[1:] & ~seen[:-1]))
                limit = LAG_FULL + max(2 ** (shift + 3), 4096)
                times = set_time(rng, modulation, esn0_db, rate, shift, opts.trials, limit,
                                 opts.confirm)
                never = int(np.sum(times >= limit))
                median = float(np.median(times))
                late = float(np.percentile(times, 95))
                print(f"  {rate / 1e3:g} ksym/s f = {shift} {MOD_NAMES[modulation]} "
                      f"{esn0_db:g} dB: at P df Ts = {STUDY_TURN:g} freq_lock set at "
                      f"{high:.2e} of {len(seen)} lock updates, {sets} sets, phase_lock "
                      f"{'set' if phase_flag.any() else 'never set'}; at zero error set after "
                      f"a median of {median:.0f} symbols ({median / rate * 1e3:.1f} ms, "
                      f"{median / per_update:.0f} lock updates), 95 % by {late:.0f} symbols "
                      f"({late / rate * 1e3:.1f} ms), {never} of {opts.trials} not within "
                      f"{limit} symbols")
                if high >= SET_TARGET:
                    misses.append(f"{rate / 1e3:g} ksym/s {MOD_NAMES[modulation]} "
                                  f"{esn0_db:g} dB")
    print(f"freq_lock set at P df Ts = {STUDY_TURN:g} in {SET_TARGET:g} or more of the lock "
          f"updates: {', '.join(misses) if misses else 'none'}")
    print(f"cloop-freq-lock-set: {'FAILED' if misses else 'PASSED'}")
    return 1 if misses else 0


# =============================================================================
# Unit case of the symbol indicators
# =============================================================================

# channel: modulation, symbol rate, Es/N0 dB, P df Ts
FLOCK_PLAN = [(MOD_QPSK, 256000, 10.0, 0.0), (MOD_QPSK, 256000, 10.0, STUDY_TURN),
              (MOD_BPSK, 32000, 5.0, 0.0), (MOD_UQPSK, 1000, 20.0, 0.0)]
FLOCK_TICKS = 24_000
FLOCK_LOCK_THR = 0.5
FLOCK_FLOCK_THR = 11469 / 2 ** 14
FLOCK_SLACK = 2  # symbols either side of a model transition
FIRST_SAMPLE = 32
CYCLES_PER_TICK = 256


def flock_case(seed):
    sched = Schedule()
    for c, (modulation, rate, esn0_db, turn) in enumerate(FLOCK_PLAN):
        sched.add(0, "bw", c, BW300)
        sched.add(0, "open", c, 1)
        sched.add(0, "carrier", c, micro(turn * rate / power_of(modulation)))
        sched.add(0, "mod", c, modulation)
        sched.add(0, "qdown", c, int(round(UQPSK_DOWN_DB * 100)))
        sched.add(0, "symrate", c, rate)
        sched.add(0, "esn0", c, int(round(esn0_db * 100)))
        sched.add(SC_LOAD + c, "freq", c, 0)
        sched.add(SC_LOAD + c, "rate", c, 0)
        sched.add(SC_LOAD + c, "mode", c, FLL_NARROW)
        sched.add(SC_LOAD + c, "load", c, 1)
    return sched, FLOCK_TICKS


CASES["flock"] = flock_case


def sample_cycle(c, n):
    return FIRST_SAMPLE + (n * NUM_CHAN + c) * CYCLES_PER_TICK


def load_symbols(directory):
    """Per-channel symbol cycles and halves from the bench's symbol log."""
    raw = np.fromfile(Path(directory, "symbols.bin"), dtype="<i4")
    if raw.size == 0 or raw.size % 6:
        raise ValueError(f"{directory}/symbols.bin holds {raw.size} words, "
                         f"not a whole number of 6-word records")
    table = raw.reshape(-1, 6).astype(np.int64)
    out = []
    for c in range(NUM_CHAN):
        rows = table[table[:, 1] == c]
        out.append({"cycle": rows[:, 0], "h1": rows[:, 2] + 1j * rows[:, 3],
                    "h2": rows[:, 4] + 1j * rows[:, 5]})
    return out


def check_flock(directory, checker, seed):
    """freq_lock of every tick against the model run on the bench's symbols."""
    settings = dict(line.split() for line in Path(directory, "settings.txt").read_text()
                    .splitlines())
    amplitude = float(settings.get("sym_amp", 4096))
    symbols = load_symbols(directory)
    tracks = load_updates(directory)
    for c, (modulation, rate, esn0_db, turn) in enumerate(FLOCK_PLAN):
        label = (f"flock chan {c} {MOD_NAMES[modulation]} {rate / 1e3:g} ksym/s "
                 f"{esn0_db:g} dB P df Ts {turn:g}")
        track = tracks[c]
        if not checker.equal(f"{label}: ticks logged", len(track["n"]), FLOCK_TICKS):
            continue
        shift = freq_shift(rate)
        # the restart is at the load tick, and symbols close to it may fall on
        # either side
        restart = sample_cycle(c, SC_LOAD + c)
        cycles = symbols[c]["cycle"]
        first = int(np.searchsorted(cycles, restart + 40))
        y = (symbols[c]["h1"][first:] + symbols[c]["h2"][first:]) / amplitude
        flag, _ = indicator_flags(y, modulation, shift, FLOCK_LOCK_THR, FLOCK_FLOCK_THR)
        cycles = cycles[first:]
        record = sample_cycle(c, track["n"]) + 64
        after = track["n"] > SC_LOAD + c
        # latest symbol whose indicators are written before the record
        latest = np.searchsorted(cycles, record - 32, side="right") - 1
        known = after & (latest >= 0)
        model = np.zeros(len(record), dtype=bool)
        model[known] = flag[latest[known]]
        edges = np.flatnonzero(np.diff(flag.astype(int))) + 1
        near = np.zeros(len(record), dtype=bool)
        for edge in edges:
            lo = cycles[max(edge - FLOCK_SLACK - 1, 0)]
            hi = cycles[min(edge + FLOCK_SLACK, len(cycles) - 1)] + 64
            near |= (record >= lo) & (record <= hi)
        seen = track["freq_lock"].astype(bool)
        compared = known & ~near
        wrong = compared & (seen != model)
        model_first = np.flatnonzero(flag)
        seen_first = np.flatnonzero(seen & after)
        print(f"    {label}: f = {shift}, {len(y)} symbols, model sets at symbol "
              f"{model_first[0] if len(model_first) else 'never'} and is high at "
              f"{np.mean(model[known]):.3f} of the ticks, bench high at "
              f"{np.mean(seen[known]):.3f}, first at tick "
              f"{track['n'][seen_first[0]] if len(seen_first) else 'never'}")
        checker.above(f"{label}: ticks compared", int(np.sum(compared)), FLOCK_TICKS // 2)
        checker.equal(f"{label}: ticks whose freq_lock differs from the model",
                      int(np.sum(wrong)), 0)
        if len(model_first):
            at = cycles[model_first[0]]
            checker.true(f"{label}: first freq_lock within {FLOCK_SLACK} symbols of the model's",
                         len(seen_first) > 0 and
                         cycles[max(model_first[0] - FLOCK_SLACK, 0)] <= record[seen_first[0]]
                         <= cycles[min(model_first[0] + FLOCK_SLACK, len(cycles) - 1)] + 96,
                         f"model symbol at cycle {at}")
        else:
            checker.equal(f"{label}: ticks with freq_lock after the load",
                          int(np.sum(seen & after)), 0)


CHECKS = {"narrow": check_narrow, "narrow_first": check_narrow_first, "fll": check_fll,
          "flock": check_flock}


# =============================================================================
# Command line
# =============================================================================


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.cloop")
    sub = parser.add_subparsers(dest="command", required=True)
    vectors = sub.add_parser("vectors", help="write the settings and schedule of a case")
    vectors.add_argument("--case", required=True, choices=sorted(CASES))
    vectors.add_argument("--seed", type=int, required=True)
    vectors.add_argument("--out", required=True)
    check = sub.add_parser("check", help="compare a run with the model")
    check.add_argument("--case", required=True, choices=sorted(CASES))
    check.add_argument("--dir", required=True)
    run = sub.add_parser("gain", help="open-loop discriminator gain against C/N0")
    run.add_argument("--bench", required=True)
    run.add_argument("--out", required=True)
    run.add_argument("--seeds", type=int, default=2)
    run.add_argument("--first-seed", type=int, default=1)
    run.add_argument("--jobs", type=int, default=2)
    run.add_argument("--kinds", default="loop," + ",".join(SC_PLANS))
    run.add_argument("--target", default="cloop-gain")
    run.add_argument("--reuse", action="store_true",
                     help="keep runs that passed on the present bench")
    flock = sub.add_parser("freq-lock-set", help="freq_lock set test at and beyond its level")
    flock.add_argument("--symbols", type=int, default=400_000)
    flock.add_argument("--trials", type=int, default=40)
    flock.add_argument("--seed", type=int, default=3)
    flock.add_argument("--shift-min", type=int, default=FREQ_SHIFT_MIN)
    flock.add_argument("--shift-max", type=int, default=FREQ_SHIFT_MAX)
    flock.add_argument("--lead-base", type=int, default=FREQ_LEAD_BASE)
    flock.add_argument("--confirm", type=int, default=1)
    opts = parser.parse_args(argv)

    if opts.command == "vectors":
        sched, ticks = CASES[opts.case](opts.seed)
        # the symbol case logs the symbols that the model replays
        extra = {"sym_log": 1} if opts.case == "flock" else None
        write_case(opts.out, sched, ticks, opts.seed, extra=extra)
        return 0
    if opts.command == "check":
        settings = dict(line.split() for line in
                        Path(opts.dir, "settings.txt").read_text().splitlines())
        checker = Checker(f"cloop_{opts.case}")
        CHECKS[opts.case](opts.dir, checker, int(settings["seed"]))
        return checker.finish()
    if opts.command == "freq-lock-set":
        return freq_lock_set(opts)
    return gain(opts)


if __name__ == "__main__":
    sys.exit(main())

# -----------------------------------------------------------------------------
# sbtest.py : sideband test error probabilities, present and extended
# -----------------------------------------------------------------------------

import argparse
import itertools
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np
from scipy.special import jv

from tgmodel.dsp import R_CH, R_LOOP, Checker
from tgmodel.plant import pm_line

BLOCK = 2048                 # channel samples per block of the present test
CH_BAND = 1.0e6              # channel-stream passband
LOOP_BAND = 0.4 * R_LOOP     # loop-branch band kept for positions
FLOOR_COUNT = 4
INTERFERENCE = 0.02          # share of the largest pattern value a shared line may move
SPECTRUM_ORDER = 8
LOCK_CN0_DB = 30.0           # weakest line a 100 Hz loop is taken to hold
PULL_IN_S = 0.15             # step to TRACK on the new line, longest seen on the bench
CHANNELS = 4
CLEAR_LIMIT_S = 1.0
CLEAR_TARGET = 0.98
CARRIER_LIMIT = 0.001        # "well under 1 %" of tests, taken as 0.1 %

TONE_A = 100e3
TONE_B = 30e3

# =============================================================================
# Tone sets and lines
# =============================================================================


def tone_params(tones):
    return {"tone": [{"freq": f, "index": m} for f, m in tones]}


def offset(tones, combo):
    return float(sum(n * f for n, (f, _) in zip(combo, tones)))


def amplitude(tones, combo):
    return pm_line(tone_params(tones), combo)


def unit(count, k, sign=1):
    combo = [0] * count
    combo[k] = sign
    return tuple(combo)


def add(a, b, sign=1):
    return tuple(x + sign * y for x, y in zip(a, b))


def spectrum(tones, order=SPECTRUM_ORDER):
    """Every line of the PM tone set up to the given order per tone."""
    count = len(tones)
    combos = [c for c in itertools.product(range(-order, order + 1), repeat=count)
              if sum(abs(n) for n in c) <= order + 2]
    combos = np.array(combos, dtype=int)
    amps = np.array([amplitude(tones, c) for c in combos])
    keep = np.abs(amps) > 1e-5
    return combos[keep], amps[keep]


def quantized_index(index):
    """Peak index as the present J^2 table sees it, the middle of its 1/32 rad step."""
    step = min(255, int(round(index * 8192)) >> 8)
    return (step + 0.5) / 32


def pattern(tones, centre, positions, quantize=False):
    """Power of each position's line with the NCO on the line centre."""
    values = []
    for d in positions:
        value = 1.0
        for k, (_, m) in enumerate(tones):
            index = quantized_index(m) if quantize else m
            value *= jv(centre[k] + d[k], index) ** 2
        values.append(value)
    return np.array(values)


def strongest_pair(tones):
    order = sorted(range(len(tones)), key=lambda k: (-tones[k][1], k))
    return tuple(sorted(order[:2])) if len(tones) > 1 else None


# =============================================================================
# Hypotheses and positions
# =============================================================================


def old_hypotheses(tones):
    """Codes and centres of the present test (tg_sup sideband test)."""
    count = len(tones)
    hyps = [(0, (0,) * count)]
    for k in range(count):
        hyps += [(1 + 2 * k, unit(count, k)), (2 + 2 * k, unit(count, k, -1))]
    pair = 0
    for j in range(count):
        for k in range(j + 1, 5):
            if k < count:
                for s, (a, b) in enumerate(((1, 1), (1, -1), (-1, 1), (-1, -1))):
                    hyps.append((16 + 4 * pair + s, add(unit(count, j, a), unit(count, k, b))))
            pair += 1
    return hyps


def new_hypotheses(tones):
    """Present codes, and 56 + 2k, 57 + 2k for the lines at +2f_k and -2f_k."""
    count = len(tones)
    hyps = old_hypotheses(tones)
    for k in range(count):
        hyps += [(56 + 2 * k, unit(count, k, 2)), (57 + 2 * k, unit(count, k, -2))]
    return hyps


def resolution(window_s):
    return 4.0 / window_s


def in_band(freq, stream):
    return abs(freq) <= (CH_BAND if stream == "ch" else LOOP_BAND)


class Layout:
    """Positions, floor positions and hypotheses of one test."""

    def __init__(self, tones, window_s, stream="ch", extended=True):
        self.tones = tones
        self.window_s = window_s
        self.stream = stream
        self.extended = extended
        count = len(tones)
        zero = (0,) * count
        if not extended:
            self.positions = [zero] + [unit(count, k, s) for k in range(count) for s in (1, -1)]
            self.hyps = old_hypotheses(tones)
            self.floors = []
            self.dropped = []
            return
        wanted = [zero]
        for k in range(count):
            wanted += [unit(count, k, s) for s in (1, -1)]
        for k in range(count):
            wanted += [unit(count, k, 2 * s) for s in (1, -1)]
        pair = strongest_pair(tones)
        if pair:
            j, k = pair
            for a, b in ((1, 1), (1, -1), (-1, 1), (-1, -1)):
                wanted.append(add(unit(count, j, a), unit(count, k, b)))
        hyps = new_hypotheses(tones)
        tolerance = resolution(window_s)
        self.wanted = wanted

        # hypotheses at one offset give one step, the first code stands for them
        merged = []
        for code, centre in hyps:
            if all(abs(offset(tones, centre) - offset(tones, c)) > tolerance for _, c in merged):
                merged.append((code, centre))
        self.hyps = merged
        self.all_hyps = hyps

        # positions out of band, or where another line adds to the hypothesis line
        combos, amps = spectrum(tones)
        freqs = combos @ np.array([f for f, _ in tones])
        self.positions = []
        self.dropped = []
        for d in wanted:
            freq = offset(tones, d)
            if not in_band(freq, stream):
                self.dropped.append((d, "out of band"))
                continue
            twin = self.interference(d, combos, amps, freqs, tolerance)
            if twin:
                self.dropped.append((d, twin))
            else:
                self.positions.append(d)
        self.floors = floor_positions(tones, hyps, stream)

    def interference(self, d, combos, amps, freqs, tolerance):
        """Name of a line that shares the position with a hypothesis line and,
        added in phase, moves its power by at least INTERFERENCE of the
        hypothesis's largest pattern value. Every hypothesis centre counts,
        also one merged into an earlier code."""
        for code, centre in self.all_hyps:
            line = add(centre, d)
            target = offset(self.tones, line)
            scale = pattern(self.tones, centre, self.wanted).max()
            near = np.abs(freqs - target) <= tolerance
            others = [k for k in np.flatnonzero(near) if tuple(combos[k]) != line]
            own = abs(amplitude(self.tones, line))
            for k in others:
                extra = abs(amps[k])
                if (own + extra) ** 2 - own ** 2 >= INTERFERENCE * scale:
                    return (f"with the NCO on {combo_name(centre)}, {combo_name(line)} "
                            f"meets {combo_name(tuple(combos[k]))}")
        return None

    def expected(self, quantize=False):
        return np.array([pattern(self.tones, c, self.positions, quantize) for _, c in self.hyps])

    def frequencies(self):
        return np.array([offset(self.tones, d) for d in self.positions] + list(self.floors))

    def separation(self):
        """Least share of a hypothesis pattern that the carrier pattern leaves unexplained."""
        table = self.expected()
        if len(self.positions) < 2:
            return 0.0
        base = table[0]
        worst = 1.0
        for row in table[1:]:
            fit = (row @ base) ** 2 / (base @ base)
            worst = min(worst, 1 - fit / (row @ row))
        return worst


def floor_positions(tones, hyps, stream):
    """Middles of the widest line-free gaps seen from every hypothesis centre."""
    combos, _ = spectrum(tones, order=4)
    lines = set()
    for _, centre in hyps:
        base = offset(tones, centre)
        for c in combos:
            lines.add(round(offset(tones, c) - base, 3))
    edge = CH_BAND if stream == "ch" else LOOP_BAND
    marks = np.array(sorted(f for f in lines if abs(f) < edge) + [-edge, edge])
    marks = np.unique(marks)
    gaps = np.diff(marks)
    middles = (marks[:-1] + marks[1:]) / 2
    order = np.lexsort((np.abs(middles), -np.round(gaps, 3)))
    return [float(middles[i]) for i in order[:FLOOR_COUNT]]


def combo_name(combo):
    if not any(combo):
        return "0"
    parts = []
    for k, n in enumerate(combo):
        if n:
            sign = "+" if n > 0 else "-"
            parts.append(f"{sign}{abs(n) if abs(n) > 1 else ''}f{k + 1}")
    return "".join(parts)


# =============================================================================
# Measurement
# =============================================================================


def dirichlet(delta, count, rate):
    """Integrate-and-dump of count samples at rate, for a line delta from the mixer."""
    x = np.pi * np.asarray(delta, dtype=float) / rate
    with np.errstate(invalid="ignore", divide="ignore"):
        value = np.sin(count * x) / (count * np.sin(x))
    value = np.where(np.abs(np.sin(x)) < 1e-12, 1.0, value)
    return value * np.exp(1j * x * (count - 1))


def loop_response(freq):
    """Amplitude response of the loop-branch CIC (second order, by 64)."""
    x = np.pi * np.asarray(freq, dtype=float) / R_CH
    with np.errstate(invalid="ignore", divide="ignore"):
        value = (np.sin(64 * x) / (64 * np.sin(x))) ** 2
    return np.where(np.abs(np.sin(x)) < 1e-12, 1.0, value)


class Plant:
    """Lines of the tone set seen from an NCO locked on one of them."""

    def __init__(self, tones, lock):
        self.tones = tones
        self.combos, self.amps = spectrum(tones)
        base = offset(tones, lock)
        self.freqs = self.combos @ np.array([f for f, _ in tones]) - base


def correlated_noise(rng, trials, freqs, count, rate, shape=()):
    """Complex noise of unit power per position, correlated as the mixers' overlap."""
    gram = dirichlet(freqs[None, :] - freqs[:, None], count, rate)
    gram = (gram + gram.conj().T) / 2 + 1e-9 * np.eye(len(freqs))
    factor = np.linalg.cholesky(gram)
    white = (rng.standard_normal(shape + (trials, len(freqs))) +
             1j * rng.standard_normal(shape + (trials, len(freqs)))) / np.sqrt(2)
    return white @ factor.T


def line_phases(rng, plant, trials):
    tone = rng.uniform(0, 2 * np.pi, (trials, len(plant.tones)))
    common = rng.uniform(0, 2 * np.pi, (trials, 1))
    return np.exp(1j * (tone @ plant.combos.T + common))


def measure_coherent(rng, plant, freqs, window_s, cn0_db, trials, stream="ch"):
    """Power at each position after mixing to it and integrating for window_s."""
    rate = R_CH if stream == "ch" else R_LOOP
    count = int(round(window_s * rate))
    gain = plant.amps * (1.0 if stream == "ch" else loop_response(plant.freqs))
    leak = dirichlet(plant.freqs[:, None] - freqs[None, :], count, rate)
    signal = (line_phases(rng, plant, trials) * gain) @ leak
    sigma = np.sqrt(10 ** (-cn0_db / 10) * rate / count)
    noise = sigma * correlated_noise(rng, trials, freqs, count, rate)
    return np.abs(signal + noise) ** 2


def measure_blocks(rng, plant, freqs, blocks, cn0_db, trials):
    """Block powers of the present engine, added over the blocks of one test."""
    leak = dirichlet(plant.freqs[:, None] - freqs[None, :], BLOCK, R_CH)
    sigma = np.sqrt(10 ** (-cn0_db / 10) * R_CH / BLOCK)
    total = np.zeros((trials, len(freqs)))
    phases = line_phases(rng, plant, trials) * plant.amps
    turn = np.exp(2j * np.pi * (plant.freqs[:, None] - freqs[None, :]) * BLOCK / R_CH)
    chunk = 32
    for first in range(0, blocks, chunk):
        count = min(chunk, blocks - first)
        steps = np.arange(first, first + count)
        rotation = turn[None, :, :] ** steps[:, None, None]
        signal = np.einsum("tm,bmp->btp", phases, leak[None] * rotation)
        noise = sigma * correlated_noise(rng, trials, freqs, BLOCK, R_CH, (count,))
        total += (np.abs(signal + noise) ** 2).sum(axis=0)
    return total


# =============================================================================
# Verdicts
# =============================================================================


def old_verdict(power, table):
    """Present fit: centred score, carrier kept when its pattern explains 15/16."""
    count = table.shape[1]
    cross = power @ table.T
    bracket = count * cross - power.sum(axis=1)[:, None] * table.sum(axis=1)[None, :]
    spread = count * (table ** 2).sum(axis=1) - table.sum(axis=1) ** 2
    with np.errstate(invalid="ignore", divide="ignore"):
        score = np.where(bracket > 0, bracket ** 2 / spread[None, :], -1.0)
    best = np.argmax(score, axis=1)
    carrier = cross[:, 0] ** 2 >= 15 / 16 * (table[0] ** 2).sum() * (power ** 2).sum(axis=1)
    best[carrier] = 0
    best[score.max(axis=1) <= 0] = 0
    return best


def new_verdict(power, floor, table, margin):
    """Least squares with one amplitude per hypothesis after the floor is removed.
    A line other than the carrier wins only with a residual of at most margin
    times the carrier's."""
    x = power - floor.mean(axis=1)[:, None]
    cross = x @ table.T
    energy = (table ** 2).sum(axis=1)
    total = (x ** 2).sum(axis=1)[:, None]
    residual = np.where(cross > 0, total - cross ** 2 / energy[None, :], np.inf)
    others = residual[:, 1:]
    best = 1 + np.argmin(others, axis=1)
    chosen = others[np.arange(len(best)), best - 1]
    carrier = ~(np.isfinite(chosen) & (chosen <= margin * residual[:, 0]))
    best[carrier] = 0
    return best


# =============================================================================
# Trials
# =============================================================================


def universe(tones, cn0_db):
    """Every hypothesis line of the extended test, and the third-order lines a
    loop can hold."""
    lines = [c for _, c in new_hypotheses(tones)]
    for c in itertools.product(range(-3, 4), repeat=len(tones)):
        if sum(abs(n) for n in c) == 3 and lockable(tones, c, cn0_db):
            lines.append(c)
    return lines


def lockable(tones, combo, cn0_db):
    return not any(combo) or cn0_db + 10 * np.log10(amplitude(tones, combo) ** 2) >= LOCK_CN0_DB


def landing(tones, lines, combo):
    """Line of the universe at the frequency of combo, or None."""
    freq = offset(tones, combo)
    for c in lines:
        if abs(offset(tones, c) - freq) < 1.0:
            return c
    return None


def seed_of(*parts):
    text = "|".join(str(p) for p in parts)
    return [int(b) for b in text.encode()]


def transitions(tones, cn0_db, layout, trials, margin, blocks, stream, label):
    """Landing line of each test, counted per lock line."""
    lines = universe(tones, cn0_db)
    table = layout.expected(quantize=True)
    freqs = layout.frequencies()
    moves = {}
    for lock in lines:
        plant = Plant(tones, lock)
        count = trials * (5 if not any(lock) else 1)
        rng = np.random.default_rng(seed_of(label, cn0_db, lock))
        if layout.extended:
            power = measure_coherent(rng, plant, freqs, layout.window_s, cn0_db, count, stream)
            npos = len(layout.positions)
            verdicts = new_verdict(power[:, :npos], power[:, npos:], table, margin)
        else:
            power = measure_blocks(rng, plant, freqs, blocks, cn0_db, count)
            verdicts = old_verdict(power, table)
        outcome = {}
        for index, hits in zip(*np.unique(verdicts, return_counts=True)):
            target = landing(tones, lines, add(lock, layout.hyps[index][1], -1))
            outcome[target] = outcome.get(target, 0) + hits / count
        moves[lock] = outcome
    return moves


def cleared(moves, lock, tests):
    """Share of locks on the line that are on the carrier after the given tests."""
    zero = (0,) * len(lock)
    state = {lock: 1.0}
    for _ in range(tests):
        step = {}
        for line, share in state.items():
            if line is None:
                step[None] = step.get(None, 0) + share
                continue
            for target, p in moves[line].items():
                step[target] = step.get(target, 0) + share * p
        state = step
    return state.get(zero, 0.0)


def test_time(window_s):
    """Worst time from one test of a channel to its next, four channels in turn."""
    return CHANNELS * window_s


def tests_in_limit(window_s):
    return int(CLEAR_LIMIT_S // (test_time(window_s) + PULL_IN_S))


# =============================================================================
# Study
# =============================================================================


def single(index):
    return ((TONE_A, index),)


PAIR = ((TONE_A, 1.8), (TONE_B, 1.8))
SETS = [("one tone 0.8 rad", single(0.8), (45, 60)),
        ("one tone 1.0 rad", single(1.0), (45, 60)),
        ("one tone 1.2 rad", single(1.2), (45, 60)),
        ("one tone 1.4 rad", single(1.4), (45, 60, 40)),
        ("two tones 1.8 rad rms", PAIR, (55, 45, 60))]


def study_one(job):
    name, tones, cn0_db, variant, trials = job
    kind, window_s, margin = variant
    if kind == "old":
        blocks = max(1, int(round(window_s * R_CH / BLOCK)))
        layout = Layout(tones, blocks * BLOCK / R_CH, extended=False)
    else:
        blocks = 0
        layout = Layout(tones, window_s)
    label = f"{name}/{kind}/{window_s}/{margin}"
    moves = transitions(tones, cn0_db, layout, trials, margin, blocks, "ch", label)
    zero = (0,) * len(tones)
    rows = []
    for _, lock in new_hypotheses(tones):
        if lockable(tones, lock, cn0_db):
            wrong = 1 - moves[lock].get(zero, 0.0)
            kept = moves[lock].get(lock, 0.0) if any(lock) else 0.0
            rows.append((combo_name(lock), 10 * np.log10(amplitude(tones, lock) ** 2), wrong,
                         cleared(moves, lock, 2), kept))
    return name, cn0_db, variant, rows, len(layout.positions)


def variant_name(variant):
    kind, window_s, margin = variant
    if kind == "old":
        return f"present {window_s * 1e3:.0f} ms"
    return f"extended {window_s * 1e3:.0f} ms, margin 1/{round(1 / margin)}"


def study(opts):
    variants = [("old", w, 0) for w in opts.old_ms] + \
               [("new", w, m) for w in opts.new_ms for m in opts.margins]
    variants = [(k, w / 1e3, 1 / m if m else 0) for k, w, m in variants]
    jobs = [(name, tones, cn0, variant, opts.trials)
            for name, tones, cns in SETS if not opts.set or name in opts.set
            for cn0 in (opts.cn0 or cns) for variant in variants]
    with ProcessPoolExecutor(max_workers=opts.jobs) as pool:
        results = list(pool.map(study_one, jobs))
    checker = Checker("sb-model")
    print(f"sb-model: {opts.trials} trials per line, {5 * opts.trials} per carrier lock, "
          f"seeds fixed per case")
    print(f"{'tone set':24s} {'C/N0':>5s} {'test':32s} {'carrier':>8s} "
          f"{'worst line':>20s} {'clear 2':>8s} {'tests/1 s':>9s}")
    chosen = ("new", opts.chosen_ms / 1e3, 1 / opts.chosen_margin)
    for name, cn0, variant, rows, npos in results:
        carrier = next(r for r in rows if r[0] == "0")
        others = [r for r in rows if r[0] != "0"]
        worst = max(others, key=lambda r: r[2])
        least = min(others, key=lambda r: r[3])
        window = variant[1]
        worst_name = worst[0] if worst[2] > 0 else "-"
        print(f"{name:24s} {cn0:5.0f} {variant_name(variant):32s} {100 * carrier[2]:7.2f}% "
              f"{worst_name:>8s} {100 * worst[2]:6.2f}% wrong {100 * least[3]:7.2f}% "
              f"{tests_in_limit(window):9d}")
        if opts.lines:
            for line, level, wrong, clear, kept in rows:
                print(f"    lock on {line:10s} {level:6.1f} dB  wrong {100 * wrong:6.2f}%  "
                      f"unflagged {100 * kept:6.2f}%  cleared in two tests {100 * clear:6.2f}%")
        if variant != chosen:
            continue

        # targets of the chosen test
        label = f"{name}, {cn0:.0f} dB-Hz, {variant_name(variant)}"
        checker.below(f"{label}: carrier lock moved", carrier[2], CARRIER_LIMIT)
        checker.above(f"{label}: least share cleared in two tests ({least[0]})", least[3],
                      CLEAR_TARGET)
        checker.above(f"{label}: tests within 1 s", tests_in_limit(window), 2)
    if not any(v == chosen for _, _, v, _, _ in results):
        checker.true(f"chosen test {variant_name(chosen)} in the study", False)
    return checker.finish()


# =============================================================================
# Exclusions
# =============================================================================

COVERAGE = [("one tone 100 kHz", ((100e3, 1.4),)),
            ("one tone 400 kHz", ((400e3, 1.4),)),
            ("one tone 600 kHz", ((600e3, 1.4),)),
            ("one tone 1.2 MHz", ((1.2e6, 1.4),)),
            ("100 and 30 kHz", PAIR),
            ("100 and 50 kHz", ((100e3, 1.8), (50e3, 1.8))),
            ("100 and 20 kHz", ((100e3, 1.8), (20e3, 1.8))),
            ("100 and 20 kHz, 1 rad", ((100e3, 1.0), (20e3, 1.0))),
            ("100 and 33.3 kHz", ((100e3, 1.8), (100e3 / 3, 1.8))),
            ("500 and 100 kHz", ((500e3, 1.8), (100e3, 1.8))),
            ("100, 20 and 4 kHz", ((100e3, 1.0), (20e3, 1.0), (4e3, 1.0)))]


def keeps_verdict(layout):
    return len(layout.positions) >= 3 and layout.separation() >= 0.05


def coverage_one(job):
    name, tones, window_s, cn0_db, margin, trials = job
    layout = Layout(tones, window_s)
    moves = transitions(tones, cn0_db, layout, trials, margin, 0, "ch", f"cover/{name}")
    zero = (0,) * len(tones)
    locks = [c for _, c in new_hypotheses(tones) if any(c) and lockable(tones, c, cn0_db)]
    carrier = 1 - moves[zero].get(zero, 0.0)
    wrong = max((1 - moves[c].get(zero, 0.0), combo_name(c)) for c in locks)
    clear = min((cleared(moves, c, 2), combo_name(c)) for c in locks)
    return name, carrier, wrong, clear


def coverage(opts):
    window_s = opts.window_ms / 1e3
    checker = Checker("sb-model coverage")
    for stream in ("ch", "loop"):
        where = "channel stream" if stream == "ch" else "loop branch"
        print(f"sb-model: positions kept on the {where}, {opts.window_ms:.0f} ms")
        for name, tones in COVERAGE:
            layout = Layout(tones, window_s, stream)
            kept = ", ".join(combo_name(d) for d in layout.positions)
            print(f"  {name:20s} {len(layout.positions):2d} positions, "
                  f"{len(layout.hyps):2d} hypotheses, separation {layout.separation():.3f}, "
                  f"{'verdict' if keeps_verdict(layout) else 'no verdict'}: {kept}")
            for d, why in layout.dropped:
                print(f"      dropped {combo_name(d)}: {why}")
    for name, tones, _ in SETS:
        checker.true(f"{name} keeps a verdict on the channel stream",
                     keeps_verdict(Layout(tones, window_s)))
    if opts.trials:
        jobs = [(name, tones, window_s, opts.cn0, 1 / opts.margin, opts.trials)
                for name, tones in COVERAGE if keeps_verdict(Layout(tones, window_s))]
        with ProcessPoolExecutor(max_workers=opts.jobs) as pool:
            results = list(pool.map(coverage_one, jobs))
        print(f"sb-model: sets with a verdict at {opts.cn0:.0f} dB-Hz, {opts.window_ms:.0f} ms, "
              f"margin 1/{opts.margin}, {opts.trials} trials per line")
        for name, carrier, wrong, clear in results:
            print(f"  {name:20s} carrier moved {100 * carrier:6.2f}%  worst {wrong[1]:>8s} "
                  f"{100 * wrong[0]:6.2f}% wrong  least cleared in two tests {clear[1]:>8s} "
                  f"{100 * clear[0]:6.2f}%")
    return checker.finish()


# =============================================================================
# Self-check against sampled signals
# =============================================================================


def sampled_powers(rng, tones, lock, freqs, window_s, cn0_db, trials):
    """Positions measured on sampled channel-stream PM, for the check."""
    count = int(round(window_s * R_CH))
    n = np.arange(count)
    base = offset(tones, lock)
    mixers = np.exp(-2j * np.pi * np.outer(n, freqs) / R_CH)
    powers = np.empty((trials, len(freqs)))
    for t in range(trials):
        phase = np.zeros(count)
        for f, m in tones:
            phase += m * np.sin(2 * np.pi * f * n / R_CH + rng.uniform(0, 2 * np.pi))
        x = np.exp(1j * (phase - 2 * np.pi * base * n / R_CH))
        sigma = np.sqrt(10 ** (-cn0_db / 10) * R_CH / 2)
        x = x + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        powers[t] = np.abs(x @ mixers / count) ** 2
    return powers


def check(opts):
    """Mean and spread of position powers, line model against sampled PM."""
    checker = Checker("sb-model check")
    window_s = 2e-3
    trials = opts.trials
    for tones, lock, cn0 in ((single(1.4), (1,), 55.0), (PAIR, (1, -1), 60.0)):
        layout = Layout(tones, window_s)
        freqs = layout.frequencies()
        rng = np.random.default_rng(seed_of("check", cn0, lock))
        model = measure_coherent(rng, Plant(tones, lock), freqs, window_s, cn0, trials)
        seen = sampled_powers(rng, tones, lock, freqs, window_s, cn0, trials)
        noise = 10 ** (-cn0 / 10) / window_s
        for p, freq in enumerate(freqs):
            spread = np.sqrt((model[:, p].var() + seen[:, p].var()) / trials) + 1e-12
            label = f"{combo_name(lock)} lock, position {freq / 1e3:+.1f} kHz mean power"
            checker.within(label, seen[:, p].mean(), model[:, p].mean(), 4 * spread)
        floor = seen[:, len(layout.positions):].mean()
        checker.within(f"{combo_name(lock)} lock, floor against N0/T", floor, noise, 0.2 * noise)
    return checker.finish()


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.sbtest")
    sub = parser.add_subparsers(dest="command", required=True)
    run = sub.add_parser("study", help="error probabilities of both tests")
    run.add_argument("--trials", type=int, default=2000)
    run.add_argument("--jobs", type=int, default=2)
    run.add_argument("--old-ms", type=float, nargs="*", default=[25.0, 100.0])
    run.add_argument("--new-ms", type=float, nargs="*", default=[5.0, 10.0, 25.0])
    run.add_argument("--margins", type=int, nargs="*", default=[2, 4])
    run.add_argument("--chosen-ms", type=float, default=25.0)
    run.add_argument("--chosen-margin", type=int, default=2)
    run.add_argument("--lines", action="store_true")
    run.add_argument("--set", nargs="*", default=[], help="tone set names, all by default")
    run.add_argument("--cn0", type=float, nargs="*", default=[], help="C/N0 in place of the sets'")
    cover = sub.add_parser("coverage", help="positions kept per tone set")
    cover.add_argument("--window-ms", type=float, default=25.0)
    cover.add_argument("--cn0", type=float, default=45.0)
    cover.add_argument("--margin", type=int, default=2)
    cover.add_argument("--trials", type=int, default=0)
    cover.add_argument("--jobs", type=int, default=2)
    self_check = sub.add_parser("check", help="line model against sampled PM")
    self_check.add_argument("--trials", type=int, default=200)
    opts = parser.parse_args(argv)
    return {"study": study, "coverage": coverage, "check": check}[opts.command](opts)


if __name__ == "__main__":
    sys.exit(main())

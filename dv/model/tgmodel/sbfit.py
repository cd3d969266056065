# -----------------------------------------------------------------------------
# sbfit.py : sideband test powers and pattern fit of tg_sup
# -----------------------------------------------------------------------------

import argparse
import math
from pathlib import Path

import numpy as np
from scipy.special import jv

from tgmodel import dsp

NUM_TONE = 5
NUM_POS = 2 * NUM_TONE + 1
POW_W = 48
FREQ_W = 48
BLOCK = 2048
TONE_A_HZ = 100.0e3
TONE_B_HZ = 30.0e3
PAIR_INDEX = 1.8

# first-order error allowed for the fixed-point forms, which the specification
# leaves open: 2^-15 of full scale for each scaled power and pattern value, one
# 2^-16 LSB per Bessel factor and product, and 2^-12 on each score comparison
POW_EPS = 2.0 ** -15
LSB = 2.0 ** -16
SCORE_EPS = 2.0 ** -12

# =============================================================================
# Hypotheses and patterns
# =============================================================================

PAIRS = [(j, k) for j in range(NUM_TONE) for k in range(j + 1, NUM_TONE)]


def tone_word(hertz):
    return int(math.floor(hertz / dsp.R_CH * 2.0 ** 32 + 0.5)) & 0xFFFFFFFF


def index_word(rad):
    return int(math.floor(rad * 8192.0 + 0.5))


def bessel_sq(order, index_q313):
    """J_order^2 from the table, Q0.16, at the middle of the 1/32 rad step."""
    point = ((index_q313 >> 8) & 0xFF) + 0.5
    return min(65535, int(math.floor(65536.0 * jv(order, point / 32.0) ** 2 + 0.5)))


def enabled(tones):
    return [k for k in range(NUM_TONE) if tones["enable"] >> k & 1]


def positions(tones):
    """(pow_i index, tone, sign) of every used position, carrier first."""
    used = [(0, None, 0)]
    for k in enabled(tones):
        used += [(1 + 2 * k, k, 1), (2 + 2 * k, k, -1)]
    return used


def hypotheses(tones):
    """(code, n) over the enabled tones, in code order."""
    on = enabled(tones)
    result = [(0, {})]
    for k in on:
        result += [(1 + 2 * k, {k: 1}), (2 + 2 * k, {k: -1})]
    for i, (j, k) in enumerate(PAIRS):
        if j in on and k in on:
            for s, (a, b) in enumerate(((1, 1), (1, -1), (-1, 1), (-1, -1))):
                result.append((16 + 4 * i + s, {j: a, k: b}))
    return result


def pattern(tones, n):
    """Expected powers E_hp as exact integers (16 fraction bits per factor)."""
    on = enabled(tones)
    values = []
    for _, tone, sign in positions(tones):
        value = 1
        for k in on:
            order = abs(n.get(k, 0) + (sign if tone == k else 0))
            value *= bessel_sq(order, tones["index"][k])
        values.append(value)
    return values, len(on)


def step_word(tones, n):
    total = 0
    for k, value in n.items():
        total -= value * (tones["freq"][k] << 13)
    return dsp.to_signed(total, FREQ_W)


# =============================================================================
# Fit
# =============================================================================


def _score_terms(w, e):
    p = len(w)
    num = p * sum(a * b for a, b in zip(w, e)) - sum(w) * sum(e)
    den = p * sum(b * b for b in e) - sum(e) ** 2
    return num, den


def _score_interval(w, e, factors):
    """Score of one pattern with its first-order bound, in float."""
    p = len(w)
    wmax = max(w) or 1
    emax = max(e) or 1
    wn = [v / wmax for v in w]
    en = [v / emax for v in e]
    scale = 2.0 ** (16 * factors)
    de = POW_EPS + (2 * factors - 1) * LSB * scale / emax
    sw = sum(wn)
    se = sum(en)
    num = p * sum(a * b for a, b in zip(wn, en)) - sw * se
    den = p * sum(b * b for b in en) - se * se
    d_num = sum(abs(p * b - se) for b in en) * POW_EPS + sum(abs(p * a - sw) for a in wn) * de
    d_den = sum(2 * abs(p * b - se) for b in en) * de
    return num, d_num, den, d_den


def _carrier_interval(w, e, factors):
    """Carrier share (sum w E)^2 / (sum E^2 sum w^2) and its relative bound."""
    wmax = max(w) or 1
    emax = max(e) or 1
    wn = [v / wmax for v in w]
    en = [v / emax for v in e]
    de = POW_EPS + (2 * factors - 1) * LSB * 2.0 ** (16 * factors) / emax
    a = sum(x * y for x, y in zip(wn, en))
    b = sum(y * y for y in en)
    c = sum(x * x for x in wn)
    if a <= 0 or c <= 0:
        return 0.0, 0.0
    d_a = sum(en) * POW_EPS + sum(wn) * de
    d_b = 2 * sum(en) * de
    d_c = 2 * sum(wn) * POW_EPS
    return a * a / (b * c), 2 * d_a / a + d_b / b + d_c / c + SCORE_EPS


def fit(tones, pow_words):
    """Verdict of the specification's fit with exact integers.

    Returns a dict with the verdict (false lock or not), the code and step of
    the fit, and the set of outcomes that the fixed-point bound allows, each
    outcome being a code or None for no false lock.
    """
    used = positions(tones)
    w = [int(pow_words[index]) for index, _, _ in used]
    hyps = hypotheses(tones)

    # carrier pattern scaled alone
    e0, factors = pattern(tones, {})
    a = sum(x * y for x, y in zip(w, e0))
    carrier_holds = 16 * a * a >= 15 * sum(y * y for y in e0) * sum(x * x for x in w)
    share, d_share = _carrier_interval(w, e0, factors)
    if share > 0:
        carrier_sure = math.log(share / (15 / 16)) > d_share
        carrier_open = abs(math.log(share / (15 / 16))) <= d_share
    else:
        carrier_sure = carrier_holds
        carrier_open = False

    # scores by cross-multiplication
    best = None
    intervals = []
    for code, n in hyps:
        e, _ = pattern(tones, n)
        num, den = _score_terms(w, e)
        f_num, f_dnum, f_den, f_dden = _score_interval(w, e, factors)
        intervals.append((code, f_num, f_dnum, f_den, f_dden))
        if num <= 0:
            continue
        if best is None or num * num * best[2] > best[1] * best[1] * den:
            best = (code, num, den, n)

    # outcomes within the bound
    lows = []
    for code, num, d_num, den, d_den in intervals:
        if num - d_num > 0 and den - d_den > 0:
            lows.append((num - d_num) ** 2 / (den + d_den) * (1 - SCORE_EPS))
    floor = max(lows) if lows else 0.0
    allowed = set()
    if carrier_holds or carrier_open:
        allowed.add(None)
    if not carrier_sure:
        if not lows:
            allowed.add(None)
        for code, num, d_num, den, d_den in intervals:
            if num + d_num <= 0:
                continue
            high = math.inf if den - d_den <= 0 else \
                (num + d_num) ** 2 / (den - d_den) * (1 + SCORE_EPS)
            if high >= floor:
                allowed.add(None if code == 0 else code)

    false_lock = not carrier_holds and best is not None and best[0] != 0
    code = best[0] if false_lock else None
    step = step_word(tones, best[3]) if false_lock else 0
    hyp_n = dict(hyps)
    steps = {c: step_word(tones, hyp_n[c]) for c in allowed if c is not None}
    return {"false": false_lock, "code": code, "step": step, "allowed": allowed,
            "steps": steps, "carrier": carrier_holds}


# =============================================================================
# Line powers
# =============================================================================


def line_amplitude(tones, line, tone, sign):
    """Amplitude of the line at offset sum line_k f_k + sign f_tone, true Bessel."""
    value = 1.0
    for k in enabled(tones):
        order = line.get(k, 0) + (sign if tone == k else 0)
        value *= jv(order, tones["index"][k] / 8192.0)
    return value


def line_powers(tones, line):
    return [line_amplitude(tones, line, tone, sign) ** 2 for _, tone, sign in positions(tones)]


def to_words(tones, powers, rng, top_bits, junk):
    """Power words with the largest near 2^top_bits, and junk in unused positions."""
    words = [0] * NUM_POS
    peak = max(powers) or 1.0
    scale = (2.0 ** top_bits) * (0.5 + 0.5 * rng.random()) / peak
    for (index, _, _), value in zip(positions(tones), powers):
        words[index] = min((1 << POW_W) - 1, int(value * scale))
    used = {index for index, _, _ in positions(tones)}
    for index in range(NUM_POS):
        if index not in used and junk:
            words[index] = int(rng.integers(0, 1 << POW_W))
    return words


def tone_set(enable, freqs_hz, indices_rad):
    tones = {"enable": 0, "freq": [0] * NUM_TONE, "index": [0] * NUM_TONE}
    for k, (hertz, rad) in enumerate(zip(freqs_hz, indices_rad)):
        if enable >> k & 1:
            tones["enable"] |= 1 << k
            tones["freq"][k] = tone_word(hertz)
            tones["index"][k] = index_word(rad)
    return tones


# =============================================================================
# Fit cases
# =============================================================================


def _lock_lines(tones):
    return [n for _, n in hypotheses(tones)]


def case_patterns(rng):
    """Noise-free line powers for a lock on every hypothesis line of the
    single tones of 0.8, 1.0 and 1.4 rad, the tone pair of 1.8 rad and a
    three-tone set, and for the lines 2 f_k and +-f_j +-2 f_k of the pair."""
    cases = []
    sets = [tone_set(1, [TONE_A_HZ], [0.8]), tone_set(1, [TONE_A_HZ], [1.0]),
            tone_set(1, [TONE_A_HZ], [1.4]),
            tone_set(3, [TONE_A_HZ, TONE_B_HZ], [PAIR_INDEX, PAIR_INDEX]),
            tone_set(0b10110, [0, 8.0e3, 40.0e3, 0, 160.0e3], [0, 0.7, 1.2, 0, 0.5])]
    for tones in sets:
        lines = _lock_lines(tones)
        if tones["enable"] == 3:
            lines += [{0: 2}, {1: 2}, {1: -2}, {0: 1, 1: 2}, {0: 1, 1: -2}, {0: -1, 1: 2}]
        for line in lines:
            for top in (47, 30):
                powers = line_powers(tones, line)
                cases.append((tones, to_words(tones, powers, rng, top, junk=False), line))
    return cases


def noisy_powers(tones, line, rng, blocks, snr):
    """Block powers of the positions for a line lock, summed over blocks, with
    complex Gaussian noise of unit power per block and a line power of snr
    times the pattern."""
    total = []
    for _, tone, sign in positions(tones):
        amp = line_amplitude(tones, line, tone, sign) * math.sqrt(snr)
        noise = (rng.standard_normal(blocks) + 1j * rng.standard_normal(blocks)) / math.sqrt(2)
        phase = np.exp(2j * np.pi * rng.random(blocks))
        total.append(float(np.sum(np.abs(amp * phase + noise) ** 2)))
    return total


def random_tones(rng):
    count = int(rng.integers(1, NUM_TONE + 1))
    enable = 0
    for k in rng.permutation(NUM_TONE)[:count]:
        enable |= 1 << int(k)
    freqs = [float(rng.uniform(2.0e3, 1.0e6)) for _ in range(NUM_TONE)]
    indices = [float(rng.uniform(0.2, 2.0)) for _ in range(NUM_TONE)]
    return tone_set(enable, freqs, indices)


def case_noise(rng, count=400, junk=False):
    """Random tone sets and line locks with block noise, 1 to 80 blocks."""
    cases = []
    for _ in range(count):
        tones = random_tones(rng)
        if junk and tones["enable"] == (1 << NUM_TONE) - 1:
            tones["enable"] &= ~(1 << int(rng.integers(NUM_TONE)))
        lines = _lock_lines(tones)
        line = lines[int(rng.integers(len(lines)))] if rng.random() < 0.8 else {}
        blocks = int(rng.integers(1, 81))
        snr = 10.0 ** rng.uniform(0.0, 3.5)
        powers = noisy_powers(tones, line, rng, blocks, snr)
        top = int(rng.integers(12, POW_W))
        cases.append((tones, to_words(tones, powers, rng, top, junk=junk), line))
    return cases


def case_scale(rng):
    """Extreme power words: all zero, one position set, full scale, small
    words and equal words, over the tone pair and single tones."""
    cases = []
    pair = tone_set(3, [TONE_A_HZ, TONE_B_HZ], [PAIR_INDEX, PAIR_INDEX])
    single = tone_set(1, [TONE_A_HZ], [1.0])
    for tones in (pair, single, random_tones(rng)):
        used = [index for index, _, _ in positions(tones)]
        words = [0] * NUM_POS
        cases.append((tones, list(words), None))
        for index in used:
            words = [0] * NUM_POS
            words[index] = (1 << POW_W) - 1
            cases.append((tones, words, None))
            words = [0] * NUM_POS
            words[index] = 1
            cases.append((tones, words, None))
        cases.append((tones, [5 if i in used else 0 for i in range(NUM_POS)], None))
        for line in _lock_lines(tones):
            powers = line_powers(tones, line)
            for top in (0, 3, 8, 48):
                words = to_words(tones, powers, rng, top, junk=False)
                if top == 48:
                    words = [min(v, (1 << POW_W) - 1) for v in words]
                cases.append((tones, words, line))
    return cases


def case_unused(rng):
    """As the noise case, 100 sets with random words in every unused position."""
    return case_noise(rng, 100, junk=True)


FIT_CASES = {"patterns": case_patterns, "noise": case_noise, "scale": case_scale,
             "unused": case_unused}


def write_fit_case(name, out, seed):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    cases = FIT_CASES[name](rng)
    with open(out / "fit_in.txt", "w") as handle:
        for tones, words, _ in cases:
            fields = [tones["enable"]]
            for k in range(NUM_TONE):
                fields += [tones["freq"][k], tones["index"][k]]
            fields += words
            handle.write(" ".join(str(v) for v in fields) + "\n")
    dsp.write_plusargs(out, {"cases": len(cases), "seed": seed})
    dsp.write_params(out, {"bench": "fit", "case": name, "seed": seed})


def read_fit_cases(directory):
    rows = dsp.read_samples(Path(directory) / "fit_in.txt", 1 + 2 * NUM_TONE + NUM_POS)
    cases = []
    for row in rows:
        row = [int(v) for v in row]
        tones = {"enable": row[0], "freq": row[1:11:2], "index": row[2:11:2]}
        cases.append((tones, row[11:]))
    return cases


def _name(code):
    return "none" if code is None else str(code)


def check_fit(directory):
    checker = dsp.Checker("sbfit")
    cases = read_fit_cases(directory)
    path = Path(directory) / "fit_out.txt"
    if not path.exists():
        checker.true("fit_out.txt present", False)
        return checker
    seen = dsp.read_samples(path, 5)
    checker.equal("verdicts recorded", len(seen), len(cases))
    decided = 0
    for row in seen[:len(cases)]:
        number, false_lock, code, step, cycles = (int(v) for v in row)
        tones, words = cases[number]
        expect = fit(tones, words)
        outcome = code if false_lock else None
        label = f"case {number} enable {tones['enable']:#x}"
        if len(expect["allowed"]) == 1:
            decided += 1
        allowed = " ".join(sorted(_name(c) for c in expect["allowed"]))
        if not checker.true(f"{label} verdict", outcome in expect["allowed"],
                            f"seen {_name(outcome)} expected {_name(expect['code'])} "
                            f"(allowed {allowed})"):
            continue
        if false_lock:
            checker.equal(f"{label} step", dsp.to_signed(step, FREQ_W), expect["steps"][code])
    checker.above("cases decided by the bound", decided, len(cases) // 2)
    return checker


# =============================================================================
# Channel stream of the sideband test
# =============================================================================

SBT_CASES = {
    # tg_sup_sbt on channel 2 of backend_falselock: tones of 100 and 30 kHz at
    # 1.8 rad, NCO on the +f1+f2 line, 25 ms tests
    "falselock": {"cn0_db": None, "amplitude": 6000.0},
    "falselock_noise": {"cn0_db": 60.0, "amplitude": 2048.0},
}
SBT_CHAN = 2
SBT_WINDOW = 2304
SBT_TESTS = 3


def sbt_tones():
    return tone_set(3, [TONE_A_HZ, TONE_B_HZ], [PAIR_INDEX, PAIR_INDEX])


def write_sbt_case(name, out, seed):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    spec = SBT_CASES[name]
    rng = np.random.default_rng(seed)
    tones = sbt_tones()
    blocks = max(1, SBT_WINDOW >> 5)
    count = (SBT_TESTS * blocks + 4) * BLOCK
    n = np.arange(count, dtype=float)
    lock = {0: 1, 1: 1}
    offset = sum(v * tones["freq"][k] for k, v in lock.items()) / 2.0 ** 32
    phase = -2 * np.pi * offset * n + 2 * np.pi * rng.random()
    for k in enabled(tones):
        f = tones["freq"][k] / 2.0 ** 32
        phase += PAIR_INDEX * np.sin(2 * np.pi * f * n + 2 * np.pi * rng.random())
    amp = spec["amplitude"]
    x = amp * np.exp(1j * phase)
    if spec["cn0_db"] is not None:
        sigma = amp * math.sqrt(dsp.R_CH / 10.0 ** (spec["cn0_db"] / 10.0) / 2.0)
        x = x + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    re = dsp.saturate(dsp.round_half_up(x.real), 16)
    im = dsp.saturate(dsp.round_half_up(x.imag), 16)
    dsp.write_samples(out / "cs_in.txt", [re, im])
    settings = {"samples": count, "chan": SBT_CHAN, "tone_en": tones["enable"],
                "sbt_window": SBT_WINDOW, "tests": SBT_TESTS}
    for k in range(NUM_TONE):
        settings[f"tone{k}_freq"] = tones["freq"][k]
        settings[f"tone{k}_index"] = tones["index"][k]
    dsp.write_plusargs(out, settings)
    dsp.write_params(out, {"bench": "sbt", "case": name, "seed": seed, "lock": [1, 1]})


def position_products(x, tones):
    """Running sums of the stream turned to DC at every position."""
    n = np.arange(len(x))
    sums = []
    for _, tone, sign in positions(tones):
        f = 0.0 if tone is None else sign * tones["freq"][tone] / 2.0 ** 32
        sums.append(np.concatenate(([0], np.cumsum(x * np.exp(-2j * np.pi * f * n)))))
    return sums


def block_powers(sums, first, blocks):
    """Sum of block powers at every position for blocks from sample first."""
    edges = first + BLOCK * np.arange(blocks + 1)
    return np.array([float(np.sum(np.abs(np.diff(s[edges])) ** 2)) for s in sums])


def check_sbt(directory):
    checker = dsp.Checker("sbt")
    directory = Path(directory)
    tones = sbt_tones()
    blocks = max(1, SBT_WINDOW >> 5)
    cs = dsp.read_samples(directory / "cs_in.txt", 2)
    x = cs[:, 0].astype(float) + 1j * cs[:, 1].astype(float)
    sums = position_products(x, tones)
    starts = dsp.read_samples(directory / "fit_start.txt", 2 + NUM_POS) \
        if (directory / "fit_start.txt").exists() else np.zeros((0, 2 + NUM_POS))
    flags = dsp.read_samples(directory / "false_out.txt", 4) \
        if (directory / "false_out.txt").exists() else np.zeros((0, 4))
    checker.above("fit starts recorded", len(starts), SBT_TESTS - 1)
    used = [index for index, _, _ in positions(tones)]
    names = ["0"] + [f"{'+' if s > 0 else '-'}f{t + 1}" for _, t, s in positions(tones)[1:]]
    expect_model = None
    for number, row in enumerate(starts):
        sample = int(row[1])
        words = [int(v) for v in row[2:]]
        seen = np.array([words[i] for i in used], dtype=float)
        # the last sample before the start is known only to a few samples,
        # so the block start is fitted over a short range
        best = None
        for first in range(max(0, sample - blocks * BLOCK - 320),
                           max(1, sample - blocks * BLOCK + 1)):
            if first + blocks * BLOCK > len(x):
                break
            model = block_powers(sums, first, blocks)
            err = 10 * np.log10(np.maximum(seen, 1) / seen.sum() * model.sum() / model)
            cost = float(np.max(np.abs(err)))
            if best is None or cost < best[0]:
                best = (cost, first, model, err)
        if best is None:
            checker.true(f"test {number}: samples for the model", False)
            continue
        cost, first, model, err = best
        print(f"  test {number}: first sample {first}, powers relative to their sum, dB")
        for name, s, m, e in zip(names, seen / seen.sum(), model / model.sum(), err):
            print(f"    {name:4s} seen {10 * np.log10(max(s, 1e-30)):8.3f} "
                  f"model {10 * np.log10(m):8.3f} diff {e:+.3f}")
        for name, e in zip(names, err):
            checker.within(f"test {number} position {name} power, dB", float(e), 0.0, 0.1)
        expect_model = fit(tones, [int(v) for v in _scatter(model, used)])
        expect_seen = fit(tones, words)
        checker.equal(f"test {number} fit of the model powers", _name(expect_model["code"]),
                      "16")
        print(f"  test {number}: the specification's fit of the powers seen gives "
              f"{_name(expect_seen['code'])}")
    for row in flags:
        cycle, chan, code, step = (int(v) for v in row)
        checker.equal(f"false lock at cycle {cycle} channel", chan, SBT_CHAN)
        checker.equal(f"false lock at cycle {cycle} code", _name(code), "16")
        checker.equal(f"false lock at cycle {cycle} step", dsp.to_signed(step, FREQ_W),
                      step_word(tones, {0: 1, 1: 1}))
    checker.above("false locks flagged", len(flags), SBT_TESTS - 1)
    return checker


def _scatter(values, used):
    words = [0] * NUM_POS
    peak = max(values)
    for index, value in zip(used, values):
        words[index] = int(value / peak * 2.0 ** 46)
    return words


# =============================================================================
# Command line
# =============================================================================


def main():
    parser = argparse.ArgumentParser(prog="tgmodel.sbfit")
    sub = parser.add_subparsers(dest="command", required=True)
    vec = sub.add_parser("vectors")
    vec.add_argument("--case", required=True,
                     choices=sorted(FIT_CASES) + sorted(f"sbt_{c}" for c in SBT_CASES))
    vec.add_argument("--out", required=True)
    vec.add_argument("--seed", type=int, default=1)
    chk = sub.add_parser("check")
    chk.add_argument("--dir", required=True)
    opts = parser.parse_args()
    if opts.command == "vectors":
        if opts.case.startswith("sbt_"):
            write_sbt_case(opts.case[4:], opts.out, opts.seed)
        else:
            write_fit_case(opts.case, opts.out, opts.seed)
    else:
        params = dsp.read_params(opts.dir)
        dsp.exit_with(check_sbt(opts.dir) if params["bench"] == "sbt" else check_fit(opts.dir))


if __name__ == "__main__":
    main()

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
NUM_LINE = 4 * NUM_TONE + 5
NUM_FLOOR = 4
NUM_POS = NUM_LINE + NUM_FLOOR
POW_W = 48
FREQ_W = 48
TEST_LEN = 145_833
TONE_A_HZ = 100.0e3
TONE_B_HZ = 30.0e3
PAIR_INDEX = 1.8
FLOOR_HZ = (750.0e3, 850.0e3)

# fixed-point forms of the fit (sideband test section)
BAND_WORD = 736_280_111      # 1.0 MHz
NEAR_WORD = 117_805          # 4/T, 160 Hz
E_W = 24
X_LEAD = 16
CROSS_SHIFT = 14
QUO_W = 40
MIN_POS = 3
FIT_CYCLES = 100_000

# position rule of the fit's setup
ORDER_MAX = 8                # highest line order of the tone set
REL_MAX = 8                  # relations held, more leave no verdict
SETUP_CYCLES = 1_200_000     # longest setup, well inside the test window
SEP_NUM, SEP_DEN = 20, 19    # patterns alike when D^2 > 0.95 B_0 B_h
SETUP_W = 17                 # line powers of the setup, Q0.17
MOVE = 1311                  # 2 % of the pattern's largest value, Q0.16

# =============================================================================
# Positions, hypotheses and patterns
# =============================================================================

PAIRS = [(j, k) for j in range(NUM_TONE) for k in range(j + 1, NUM_TONE)]


def tone_word(hertz):
    return int(math.floor(hertz / dsp.R_CH * 2.0 ** 32 + 0.5)) & 0xFFFFFFFF


def index_word(rad):
    return int(math.floor(rad * 8192.0 + 0.5))


def bessel_sq(order, index_q313):
    """J_order^2 from the table, Q0.16, at the middle of the 1/32 rad step."""
    point = ((index_q313 >> 8) & 0xFF) + 0.5
    return min(65535, int(round(65536.0 * jv(order, point / 32.0) ** 2)))


def enabled(tones):
    return [k for k in range(NUM_TONE) if tones["enable"] >> k & 1]


def pair(tones):
    """The two enabled tones of largest peak index, lower number first on a tie."""
    on = sorted(enabled(tones), key=lambda k: (-tones["index"][k], k))
    return tuple(sorted(on[:2])) if len(on) > 1 else None


def position_lines(tones):
    """Line of each of the NUM_LINE line positions as {tone: order}, or None
    when its tones are not enabled, in pow_i order."""
    on = enabled(tones)
    lines = [{}]
    for order in (1, 2):
        for k in range(NUM_TONE):
            for sign in (1, -1):
                lines.append({k: sign * order} if k in on else None)
    duo = pair(tones)
    for a, b in ((1, 1), (-1, -1), (1, -1), (-1, 1)):
        lines.append({duo[0]: a, duo[1]: b} if duo else None)
    return lines


def floor_words():
    words = []
    for hertz in FLOOR_HZ:
        words += [tone_word(hertz), -tone_word(hertz)]
    return words


def hypotheses(tones):
    """(code, n) of every hypothesis of the extended test, None for n when
    its tones are not enabled, in code order."""
    on = enabled(tones)
    result = [(0, {})]
    for k in range(NUM_TONE):
        for s, sign in enumerate((1, -1)):
            result.append((1 + 2 * k + s, {k: sign} if k in on else None))
    for i, (j, k) in enumerate(PAIRS):
        for s, (a, b) in enumerate(((1, 1), (1, -1), (-1, 1), (-1, -1))):
            result.append((16 + 4 * i + s, {j: a, k: b} if j in on and k in on else None))
    for k in range(NUM_TONE):
        for s, sign in enumerate((2, -2)):
            result.append((56 + 2 * k + s, {k: sign} if k in on else None))
    return result


def offset_word(tones, line):
    return sum(n * tones["freq"][k] for k, n in line.items())


def relations(tones):
    """Pairs of orders a e_j + b e_k (j < k, a from 1 to 8, b from -8 to 8 but
    not 0) whose lines lie within 4/T of each other, in walk order."""
    on = enabled(tones)
    found = []
    for j in range(NUM_TONE):
        for k in range(j + 1, NUM_TONE):
            if j not in on or k not in on:
                continue
            for a in range(1, ORDER_MAX + 1):
                for b in list(range(-ORDER_MAX, 0)) + list(range(1, ORDER_MAX + 1)):
                    if abs(a * tones["freq"][j] + b * tones["freq"][k]) <= NEAR_WORD:
                        found.append({j: a, k: b})
    return found


def setup_power(tones, line):
    """Power of a line of the tone set in the setup's form, Q0.17, zero past
    the eighth order."""
    value = (1 << SETUP_W) - 1
    for k in enabled(tones):
        order = abs(line.get(k, 0))
        if order > ORDER_MAX:
            return 0
        value = (value * bessel_sq(order, tones["index"][k])) >> 16
    return value


def moves_line(own, other, limit):
    """A line of power other, added in phase to one of power own, moves it by
    limit or more: e^2 + 2 a e >= limit with a^2 = own and e^2 = other."""
    if other == 0:
        return False
    return other >= limit or 4 * own * other >= (limit - other) ** 2


def interfered(tones, lines, candidates):
    """Positions among the candidates where, with the NCO on any hypothesis,
    a line one relation away from the hypothesis line moves its power by 2 %
    of that hypothesis's largest pattern value. None when the relations
    overflow."""
    rels = relations(tones)
    if len(rels) > REL_MAX:
        return None
    dropped = set()
    if not rels:
        return dropped
    used = [p for p, line in enumerate(lines) if line is not None]
    for _, n in hypotheses(tones):
        if n is None:
            continue
        scale = max(setup_power(tones, shifted(n, lines[p])) for p in used)
        limit = (scale * MOVE) >> 16
        for p in candidates:
            if p in dropped:
                continue
            line = shifted(n, lines[p])
            own = setup_power(tones, line)
            for rel in rels:
                for sign in (1, -1):
                    other = shifted(line, {k: sign * v for k, v in rel.items()})
                    if any(abs(v) > ORDER_MAX for v in other.values()):
                        continue
                    if moves_line(own, setup_power(tones, other), limit):
                        dropped.add(p)
    return dropped


def layout(tones):
    """Kept positions (indices) and kept hypotheses (code, n)."""
    lines = position_lines(tones)
    kept = []
    for p, line in enumerate(lines):
        if line is None or abs(offset_word(tones, line)) > BAND_WORD:
            continue
        here = offset_word(tones, line)
        if any(q != p and other is not None and abs(here - offset_word(tones, other)) <= NEAR_WORD
               for q, other in enumerate(lines)):
            continue
        kept.append(p)
    dropped = interfered(tones, lines, kept)
    kept = [] if dropped is None else [p for p in kept if p not in dropped]
    hyps = []
    for code, n in hypotheses(tones):
        if n is None:
            continue
        if any(abs(offset_word(tones, n) - offset_word(tones, m)) <= NEAR_WORD for _, m in hyps):
            continue
        hyps.append((code, n))
    return kept, hyps


def pattern(tones, n, kept):
    """Expected powers E_hp of the kept positions, Q0.24, before scaling."""
    lines = position_lines(tones)
    values = []
    for p in kept:
        value = (1 << E_W) - 1
        for k in enabled(tones):
            order = abs(n.get(k, 0) + lines[p].get(k, 0))
            value = (value * bessel_sq(order, tones["index"][k])) >> 16
        values.append(value)
    return values


def step_word(tones, n):
    return dsp.to_signed(-offset_word(tones, n) << 13, FREQ_W)


def _lead(value):
    return value.bit_length() - 1 if value > 0 else 0


def _wrap(value, width):
    return dsp.to_signed(value & ((1 << width) - 1), width)


# =============================================================================
# Fit
# =============================================================================


def fit(tones, pow_words):
    """Verdict of the fit in the fixed-point forms of the specification.

    Returns the verdict (false lock or not), the code and step of the fitted
    hypothesis, and the terms of the decision for the report.
    """
    kept, hyps = layout(tones)
    none = {"false": False, "code": None, "step": 0, "kept": kept, "margin": None}
    if len(kept) < MIN_POS:
        return none
    w = [int(v) for v in pow_words]
    floor = sum(w[NUM_LINE:NUM_POS]) >> 2
    x = [w[p] - floor for p in kept]
    spread = 0
    for v in x:
        spread |= abs(v)
    lead = _lead(spread)
    if lead >= X_LEAD:
        xn = [v >> (lead - X_LEAD) for v in x]
    else:
        xn = [v << (X_LEAD - lead) for v in x]
    xn = [_wrap(v, X_LEAD + 2) for v in xn]
    energy = sum(v * v for v in xn)

    carrier = None
    best = None
    base = None
    alike = False
    for code, n in hyps:
        e = pattern(tones, n, kept)
        top = int(np.bitwise_or.reduce(e)) if e else 0
        if top == 0:
            continue
        shift = E_W - 1 - _lead(top)
        e = [v << shift for v in e]
        cross = sum(a * b for a, b in zip(xn, e))
        total = sum((v * v) >> E_W for v in e)

        # a pattern within 5 % of the carrier's leaves no verdict
        if code == 0:
            base = (e, total)
        elif base is not None:
            shared = sum((a * b) >> E_W for a, b in zip(base[0], e))
            alike |= SEP_NUM * shared * shared > SEP_DEN * base[1] * total
        if cross <= 0:
            continue
        cut = cross >> CROSS_SHIFT
        num = (cut * cut) << 4
        if (num >> QUO_W) >= total:
            explained = (1 << QUO_W) - 1
        else:
            explained = num // total
        if code == 0:
            carrier = explained
        elif best is None or explained > best[1]:
            best = (code, explained, n)

    if best is None or alike:
        return dict(none, alike=alike)
    false_lock = carrier is None or energy + carrier <= 2 * best[1]
    margin = None if carrier is None else (2 * best[1] - energy - carrier) / max(energy, 1)
    return {"false": false_lock, "code": best[0] if false_lock else None,
            "step": step_word(tones, best[2]) if false_lock else 0, "kept": kept,
            "margin": margin, "best": best[0]}


def ideal_fit(tones, powers):
    """Verdict of the specification's fit in floating point, from position
    powers in pow_i order, for comparison with the fixed-point forms."""
    kept, hyps = layout(tones)
    if len(kept) < MIN_POS:
        return None
    lines = position_lines(tones)
    floor = float(np.mean(powers[NUM_LINE:NUM_POS]))
    x = np.array([powers[p] - floor for p in kept])
    total = float(x @ x)
    residual = {}
    for code, n in hyps:
        e = np.array([np.prod([jv(abs(n.get(k, 0) + lines[p].get(k, 0)),
                                  tones["index"][k] / 8192.0) ** 2 for k in enabled(tones)])
                      for p in kept])
        cross = float(x @ e)
        if cross > 0:
            residual[code] = total - cross ** 2 / float(e @ e)
    others = {c: r for c, r in residual.items() if c != 0}
    if not others:
        return None
    code = min(others, key=lambda c: (others[c], c))
    if 0 in residual and others[code] > residual[0] / 2:
        return None
    return code


# =============================================================================
# Line powers
# =============================================================================


def line_amplitude(tones, line):
    """Amplitude of a line of the tone set, true Bessel."""
    value = 1.0
    for k in enabled(tones):
        value *= jv(line.get(k, 0), tones["index"][k] / 8192.0)
    return value


def shifted(lock, line):
    return {k: lock.get(k, 0) + line.get(k, 0) for k in set(lock) | set(line)}


def line_powers(tones, lock, floor=0.0):
    """Position powers in pow_i order with the NCO on the lock line, each the
    power of the one line there plus a floor; None at unused positions."""
    powers = []
    for line in position_lines(tones):
        powers.append(None if line is None else
                      line_amplitude(tones, shifted(lock, line)) ** 2 + floor)
    return powers + [floor] * NUM_FLOOR


def to_words(powers, rng, top_bits, junk):
    """Power words with the largest near 2^top_bits, and junk or zero in
    unused positions."""
    peak = max(v for v in powers if v is not None) or 1.0
    scale = (2.0 ** top_bits) * (0.5 + 0.5 * rng.random()) / peak
    words = []
    for value in powers:
        if value is None:
            words.append(int(rng.integers(0, 1 << POW_W)) if junk else 0)
        else:
            words.append(min((1 << POW_W) - 1, int(value * scale)))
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
    return [n for _, n in hypotheses(tones) if n is not None]


def _sets():
    return [tone_set(1, [TONE_A_HZ], [0.8]), tone_set(1, [TONE_A_HZ], [1.0]),
            tone_set(1, [TONE_A_HZ], [1.4]),
            tone_set(3, [TONE_A_HZ, TONE_B_HZ], [PAIR_INDEX, PAIR_INDEX]),
            tone_set(0b10110, [0, 8.0e3, 40.0e3, 0, 160.0e3], [0, 0.7, 1.2, 0, 0.5]),
            tone_set(3, [TONE_A_HZ, 50.0e3], [1.0, 1.0]),
            tone_set(1, [600.0e3], [1.4])]


def case_patterns(rng):
    """Noise-free powers for a lock on every hypothesis line of the single
    tones of 0.8, 1.0 and 1.4 rad, the tone pair of 1.8 rad, a three-tone set,
    a harmonic pair and a tone whose second lines are out of band, with and
    without a floor, and for some third-order lines of the pair."""
    cases = []
    for tones in _sets():
        lines = _lock_lines(tones)
        if tones["enable"] == 3:
            lines += [{0: 1, 1: 2}, {0: 1, 1: -2}, {0: -1, 1: 2}, {1: 3}]
        for line in lines:
            for top, floor in ((47, 0.0), (30, 0.0), (44, 0.002)):
                powers = line_powers(tones, line, floor)
                cases.append((tones, to_words(powers, rng, top, junk=False), line))
    return cases


def noisy_powers(tones, lock, rng, snr):
    """Coherent position powers for a line lock with complex Gaussian noise of
    unit power and a line power of snr times the pattern."""
    powers = []
    for value in line_powers(tones, lock):
        if value is None:
            powers.append(None)
            continue
        noise = (rng.standard_normal() + 1j * rng.standard_normal()) / math.sqrt(2)
        powers.append(float(abs(math.sqrt(snr * value) + noise) ** 2))
    return powers


def random_tones(rng):
    count = int(rng.integers(1, NUM_TONE + 1))
    enable = 0
    for k in rng.permutation(NUM_TONE)[:count]:
        enable |= 1 << int(k)
    freqs = [float(rng.uniform(2.0e3, 1.0e6)) for _ in range(NUM_TONE)]
    indices = [float(rng.uniform(0.2, 2.0)) for _ in range(NUM_TONE)]
    return tone_set(enable, freqs, indices)


def case_noise(rng, count=400, junk=False):
    """Random tone sets and line locks with noise, SNR 0 to 50 dB."""
    cases = []
    for _ in range(count):
        tones = random_tones(rng)
        if junk and tones["enable"] == (1 << NUM_TONE) - 1:
            tones["enable"] &= ~(1 << int(rng.integers(NUM_TONE)))
        lines = _lock_lines(tones)
        line = lines[int(rng.integers(len(lines)))] if rng.random() < 0.8 else {}
        snr = 10.0 ** rng.uniform(0.0, 5.0)
        powers = noisy_powers(tones, line, rng, snr)
        top = int(rng.integers(12, POW_W))
        cases.append((tones, to_words(powers, rng, top, junk=junk), line))
    return cases


def case_scale(rng):
    """Extreme power words: all zero, one position set, full scale, small
    words and equal words, over the tone pair and single tones."""
    cases = []
    duo = tone_set(3, [TONE_A_HZ, TONE_B_HZ], [PAIR_INDEX, PAIR_INDEX])
    single = tone_set(1, [TONE_A_HZ], [1.0])
    for tones in (duo, single, random_tones(rng)):
        cases.append((tones, [0] * NUM_POS, None))
        for index in range(NUM_POS):
            for value in ((1 << POW_W) - 1, 1):
                words = [0] * NUM_POS
                words[index] = value
                cases.append((tones, words, None))
        cases.append((tones, [5] * NUM_POS, None))
        cases.append((tones, [(1 << POW_W) - 1] * NUM_POS, None))
        for line in _lock_lines(tones):
            for top in (0, 3, 8, 48):
                words = to_words(line_powers(tones, line), rng, top, junk=False)
                words = [min(v, (1 << POW_W) - 1) for v in words]
                cases.append((tones, words, line))
    return cases


def harmonic_tones(rng):
    """Two to five tones, the first two in a ratio of small integers, some
    within a few hertz of the ratio, the others at random."""
    count = int(rng.integers(2, NUM_TONE + 1))
    base = float(rng.uniform(5.0e3, 120.0e3))
    top = int(rng.integers(1, 6))
    low = int(rng.integers(1, 9))
    freqs = [base * top, base * low + float(rng.choice([0.0, 0.0, 15.0, 60.0, 300.0]))]
    for _ in range(NUM_TONE - 2):
        freqs.append(float(rng.choice([base * int(rng.integers(1, 8)),
                                       float(rng.uniform(2.0e3, 400.0e3))])))
    order = rng.permutation(NUM_TONE)
    shuffled = [0.0] * NUM_TONE
    enable = 0
    for slot, k in enumerate(order):
        shuffled[int(k)] = freqs[slot]
        if slot < count:
            enable |= 1 << int(k)
    indices = [float(rng.uniform(0.3, 2.2)) for _ in range(NUM_TONE)]
    return tone_set(enable, shuffled, indices)


def case_relations(rng, count=160):
    """Tone sets whose lines meet, with noisy line locks, for the position
    setup, and the sets of the harmonic checks at 1.0 and 1.8 rad."""
    cases = []
    sets = [tone_set(3, [TONE_A_HZ, 50.0e3], [1.8, 1.8]),
            tone_set(3, [TONE_A_HZ, 50.0e3], [1.0, 1.0]),
            tone_set(3, [TONE_A_HZ, 20.0e3], [1.0, 1.0]),
            tone_set(7, [TONE_A_HZ, 20.0e3, 4.0e3], [1.0, 1.0, 1.0])]
    sets += [harmonic_tones(rng) for _ in range(count)]
    for tones in sets:
        lines = _lock_lines(tones)
        line = lines[int(rng.integers(len(lines)))] if rng.random() < 0.7 else {}
        snr = 10.0 ** rng.uniform(1.0, 5.0)
        powers = noisy_powers(tones, line, rng, snr)
        top = int(rng.integers(24, POW_W))
        cases.append((tones, to_words(powers, rng, top, junk=False), line))
    return cases


def case_unused(rng):
    """As the noise case, 100 sets with random words in every unused position."""
    return case_noise(rng, 100, junk=True)


FIT_CASES = {"patterns": case_patterns, "noise": case_noise, "scale": case_scale,
             "unused": case_unused, "relations": case_relations}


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
    """Verdict, code and step of every case against the fixed-point fit, and
    for the noise-free cases the fixed-point verdict against the ideal one."""
    checker = dsp.Checker("sbfit")
    directory = Path(directory)
    cases = read_fit_cases(directory)
    name = dsp.read_params(directory)["case"]
    path = directory / "fit_out.txt"
    if not checker.true("fit_out.txt present", path.exists()):
        return checker
    seen = dsp.read_samples(path, 6)
    checker.equal("verdicts recorded", len(seen), len(cases))
    flagged = 0
    slow = 0
    setup_slow = 0
    for row in seen[:len(cases)]:
        number, false_lock, code, step, cycles, setup = (int(v) for v in row)
        setup_slow = max(setup_slow, setup)
        tones, words = cases[number]
        expect = fit(tones, words)
        label = f"case {number} enable {tones['enable']:#x}"
        outcome = code if false_lock else None
        checker.true(f"{label} verdict", outcome == expect["code"],
                     f"seen {_name(outcome)} expected {_name(expect['code'])}")
        if false_lock and expect["false"]:
            checker.equal(f"{label} step", dsp.to_signed(step, FREQ_W), expect["step"])
        flagged += bool(expect["false"])
        slow = max(slow, cycles)
        if name == "patterns" and expect["margin"] is not None and abs(expect["margin"]) > 2 ** -8:
            ideal = ideal_fit(tones, [float(v) for v in words])
            checker.true(f"{label} fixed-point verdict as the ideal fit",
                         ideal == expect["code"],
                         f"fixed point {_name(expect['code'])}, ideal {_name(ideal)}")
    print(f"sbfit: {flagged} of {len(cases)} cases flagged, longest fit {slow} cycles, "
          f"longest setup {setup_slow} cycles")
    checker.below("longest fit, cycles", slow, FIT_CYCLES + 1)
    checker.below("longest setup, cycles", setup_slow, SETUP_CYCLES + 1)
    if name in ("patterns", "noise"):
        checker.above("cases flagged", flagged, len(cases) // 10)
    if name == "relations":
        met = sum(1 for tones, _ in cases if relations(tones))
        thinned = sum(1 for tones, _ in cases if 0 < len(layout(tones)[0]) and
                      interfered(tones, position_lines(tones),
                                 [p for p, line in enumerate(position_lines(tones)) if line is not None]))
        print(f"sbfit: {met} cases with relations, {thinned} with a verdict and a position left out")
        checker.above("cases with relations", met, len(cases) // 2)
        checker.above("cases with a verdict and a position left out", thinned, 4)
    if name in ("relations", "noise"):
        alike = sum(1 for tones, words in cases if fit(tones, words).get("alike"))
        print(f"sbfit: {alike} cases with a pattern within 5 % of the carrier's")
        checker.above("cases with a pattern within 5 % of the carrier's", alike, 4)
    return checker


# =============================================================================
# Channel stream of the sideband test
# =============================================================================

def _channel(tones, lock, amplitude, cn0_db, eligible=True):
    return {"tones": tones, "lock": lock, "amplitude": amplitude, "cn0_db": cn0_db,
            "eligible": eligible}


def _single(rad):
    return tone_set(1, [TONE_A_HZ], [rad])


def sbt_tones():
    return tone_set(3, [TONE_A_HZ, TONE_B_HZ], [PAIR_INDEX, PAIR_INDEX])


def sbt_channels(name):
    """Channel setups of a case. A carrier amplitude of 1000 with noise at
    60 dB-Hz puts the stream near the -22 dBFS rms of tg_chan's output. The
    falselock cases hold the +f1+f2 line of backend_falselock on the NCO of
    one channel. The lines case locks on the 2f_k lines and cross-products of
    the pair, the carrier case on the carrier of four tone sets."""
    idle = _channel(sbt_tones(), {}, 0.0, None, eligible=False)
    if name == "falselock":
        duo = _channel(sbt_tones(), {0: 1, 1: 1}, 6000.0, None)
        return [idle, idle, duo, idle]
    if name == "falselock_noise":
        duo = _channel(sbt_tones(), {0: 1, 1: 1}, 1000.0, 60.0)
        return [idle, idle, duo, idle]
    if name == "lines":
        # the channels tell their tests apart by their indices
        sets = [tone_set(3, [TONE_A_HZ, TONE_B_HZ], [PAIR_INDEX + d, PAIR_INDEX + d])
                for d in (0.0, 0.03, 0.06, 0.09)]
        locks = [{0: 2}, {1: -2}, {0: -1, 1: 1}, {0: 1, 1: -1}]
        return [_channel(t, n, 1000.0, 60.0) for t, n in zip(sets, locks)]
    if name == "high":
        # tones above 160 kHz, where +-2 f_k of 600 kHz leave the band
        return [_channel(tone_set(1, [200.0e3], [1.0]), {0: 1}, 1000.0, 60.0),
                _channel(tone_set(1, [600.0e3], [1.4]), {}, 1000.0, 60.0),
                _channel(tone_set(1, [600.0e3], [1.2]), {0: -1}, 1000.0, 60.0),
                _channel(tone_set(3, [200.0e3, 30.0e3], [PAIR_INDEX, PAIR_INDEX]),
                         {0: -1, 1: 1}, 1000.0, 60.0)]
    if name == "harmonic":
        # tones of 100 and 50 kHz, whose lines meet, on a carrier lock
        return [_channel(tone_set(3, [TONE_A_HZ, 50.0e3], [1.0, 1.0]), {}, 1000.0, 60.0),
                _channel(tone_set(3, [TONE_A_HZ, 50.0e3], [PAIR_INDEX, PAIR_INDEX]), {},
                         1000.0, 60.0),
                _channel(tone_set(3, [TONE_A_HZ, 50.0e3], [1.02, 1.02]), {}, 1000.0, 45.0),
                _channel(tone_set(3, [TONE_A_HZ, 50.0e3], [1.82, 1.82]), {}, 1000.0, 45.0)]
    if name == "carrier":
        return [_channel(_single(1.0), {}, 1000.0, 60.0),
                _channel(_single(1.4), {}, 1000.0, 45.0),
                _channel(sbt_tones(), {}, 1000.0, 45.0),
                _channel(tone_set(3, [TONE_A_HZ, 50.0e3], [1.0, 1.0]), {}, 1000.0, 60.0)]
    # the discard case tells the channels of a fit apart by their tone sets
    third = sbt_tones() if name != "discard" else \
        tone_set(3, [TONE_A_HZ, TONE_B_HZ], [1.7, 1.7])
    return [_channel(_single(1.0), {0: 1}, 1000.0, 60.0),
            _channel(_single(1.4), {0: -1}, 1000.0, 60.0),
            _channel(sbt_tones(), {0: 1, 1: 1}, 1000.0, 60.0),
            _channel(third, {0: 1, 1: -1}, 1000.0, 60.0)]


def expected_code(spec):
    """Code of the hypothesis on the lock line, None for the carrier."""
    for code, n in hypotheses(spec["tones"]):
        if n is not None and n == {k: v for k, v in spec["lock"].items() if v}:
            return None if code == 0 else code
    return "unlisted"


SBT_CASES = ("falselock", "falselock_noise", "rotate", "discard", "lines", "carrier", "high",
             "harmonic", "generation", "commit")
TEST_GAP = 6000              # samples of a fit and the drain after a test


def sbt_tests(name):
    return {"rotate": 8, "discard": 10, "lines": 4, "carrier": 4, "high": 4, "harmonic": 8,
            "generation": 10, "commit": 4}.get(name, 3)


def eligibility(name, frames, rng):
    """Frames at which channels 2 and 3 leave and re-enter TRACK, as
    (frame, channel, eligible), in frame order."""
    changes = []
    if name != "discard":
        return changes
    for c in (2, 3):
        frame = int(rng.integers(20000, 200000))
        while frame < frames - 20000:
            low = int(rng.integers(2000, 60000))
            changes += [(frame, c, 0), (frame + low, c, 1)]
            frame += low + int(rng.integers(60000, 400000))
    return sorted(changes)


def generations(name, frames, rng):
    """Frames at which channels 1 and 2 get a new setting generation with an
    unchanged tone set, as (frame, channel)."""
    if name != "generation":
        return []
    moves = []
    for c in (1, 2):
        frame = int(rng.integers(30000, 120000))
        while frame < frames - 20000:
            moves.append((frame, c))
            frame += int(rng.integers(150000, 500000))
    return sorted(moves)


def eligible_over(changes, channel, first, last):
    """Whether the channel stays eligible from cycle first to cycle last,
    with changes as (cycle, channel, eligible) in cycle order."""
    state = False
    for cycle, c, value in changes:
        if c != channel:
            continue
        if cycle <= first:
            state = bool(value)
        elif cycle <= last and not value:
            return False
    return state


def pm_stream(spec, count, rng):
    """Channel stream of a PM carrier whose NCO sits on the lock line."""
    tones = spec["tones"]
    n = np.arange(count, dtype=float)
    offset = sum(v * tones["freq"][k] for k, v in spec["lock"].items()) / 2.0 ** 32
    phase = -2 * np.pi * offset * n + 2 * np.pi * rng.random()
    for k in enabled(tones):
        f = tones["freq"][k] / 2.0 ** 32
        phase += tones["index"][k] / 8192.0 * np.sin(2 * np.pi * f * n + 2 * np.pi * rng.random())
    amp = spec["amplitude"]
    x = amp * np.exp(1j * phase)
    if spec["cn0_db"] is not None:
        sigma = amp * math.sqrt(dsp.R_CH / 10.0 ** (spec["cn0_db"] / 10.0) / 2.0)
        x = x + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    if not spec["eligible"]:
        x = 3000.0 * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return (dsp.saturate(dsp.round_half_up(x.real), 16),
            dsp.saturate(dsp.round_half_up(x.imag), 16))


def write_sbt_case(name, out, seed):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    channels = sbt_channels(name)
    count = sbt_tests(name) * (TEST_LEN + TEST_GAP) + TEST_GAP
    columns = []
    for spec in channels:
        columns += list(pm_stream(spec, count, rng))
    dsp.write_samples(out / "cs_in.txt", columns)
    changes = [(frame, f"c{c}_eligible", value) for frame, c, value in
               eligibility(name, count, rng)]
    changes += [(frame, f"c{c}_gen", 1) for frame, c in generations(name, count, rng)]
    Path(out / "schedule.txt").write_text(
        "".join(f"{frame} {field} {value}\n" for frame, field, value in sorted(changes)))
    settings = {"samples": count, "sbt_window": 0, "tail_cycles": 150_000,
                "react_drop": 500 if name == "discard" else 0,
                "react_read": 250 if name == "discard" else 0,
                "react_commit": int(name == "commit")}
    for c, spec in enumerate(channels):
        settings[f"c{c}_eligible"] = int(spec["eligible"])
        settings[f"c{c}_tone_en"] = spec["tones"]["enable"]
        for k in range(NUM_TONE):
            settings[f"c{c}_tone{k}_freq"] = spec["tones"]["freq"][k]
            settings[f"c{c}_tone{k}_index"] = spec["tones"]["index"][k]
    dsp.write_plusargs(out, settings)
    dsp.write_params(out, {"bench": "sbt", "case": name, "seed": seed})


def position_words(tones):
    """Mixer word of every position in pow_i order, 0 where unused."""
    words = [offset_word(tones, line) if line is not None else 0
             for line in position_lines(tones)]
    return words + floor_words()


def window_powers(x, words, first):
    """Coherent power at every position over TEST_LEN samples from first."""
    n = np.arange(first, first + TEST_LEN)
    seg = x[first:first + TEST_LEN]
    freqs = np.array(words, dtype=float) / 2.0 ** 32
    return np.abs(np.exp(-2j * np.pi * np.outer(freqs, n)) @ seg) ** 2


def _match(x, tones, seen, sample):
    """Window start shortly before the fit start that fits the seen powers
    best, as the largest difference of relative powers in dB over the
    positions above 10^-4 of the total."""
    words = position_words(tones)
    used = [p for p, line in enumerate(position_lines(tones)) if line is not None] + \
        list(range(NUM_LINE, NUM_POS))
    best = None
    last = sample - TEST_LEN
    for first in range(max(0, last - 24), max(1, last + 1)):
        if first + TEST_LEN > len(x):
            break
        model = window_powers(x, words, first)[used]
        got = seen[used]
        share_seen = got / max(got.sum(), 1.0)
        share_model = model / model.sum()
        big = share_model > 1e-4
        err = 10 * np.log10(np.maximum(share_seen[big], 1e-30) / share_model[big])
        small = np.abs(share_seen[~big] - share_model[~big])
        cost = max(float(np.max(np.abs(err))), float(small.max(initial=0.0)) * 1e4 * 0.1)
        if best is None or cost < best[0]:
            best = (cost, first, model, used)
    return best


def check_sbt(directory):
    checker = dsp.Checker("sbt")
    directory = Path(directory)
    name = dsp.read_params(directory)["case"]
    channels = sbt_channels(name)
    cs = dsp.read_samples(directory / "cs_in.txt", 2 * len(channels))
    streams = {}
    for c, spec in enumerate(channels):
        if spec["eligible"]:
            streams[c] = cs[:, 2 * c].astype(float) + 1j * cs[:, 2 * c + 1].astype(float)
    width = 3 + NUM_POS + NUM_TONE
    starts = dsp.read_samples(directory / "fit_start.txt", width) \
        if (directory / "fit_start.txt").exists() else np.zeros((0, width))
    flags = dsp.read_samples(directory / "false_out.txt", 4) \
        if (directory / "false_out.txt").exists() else np.zeros((0, 4))
    tests = sbt_tests(name)
    changes = _read_changes(directory)
    if not checker.true("eligible_out.txt present", changes is not None):
        return checker
    rows = [line.split() for line in (directory / "schedule.txt").read_text().splitlines()
            if line.strip()]
    scheduled = [(int(r[0]), int(r[1][1]), int(r[2])) for r in rows if r[1].endswith("_eligible")]
    # a new generation within a frame of a test's first sample may fall on
    # either side of the test's start, so such a test is not judged
    moved = [(16 * int(r[0]), int(r[1][1])) for r in rows if r[1].endswith("_gen")]
    least = min_fits(changes, scheduled, len(cs)) if name == "discard" else tests
    if name == "generation":
        least = max(1, tests - len(moved))
    print(f"sbt: at least {least} fits from the test order on this run's eligibility record")
    checker.above("fit starts recorded", len(starts), least if name == "discard" else least - 1)
    fits = []
    for number, row in enumerate(starts):
        cycle, sample = (int(v) for v in row[:2])
        index = [int(v) for v in row[3:3 + NUM_POS]]
        seen = np.array(index, dtype=float)
        found = [(_match(streams[c], channels[c]["tones"], seen, sample), c)
                 for c in fit_channels(channels, row)]
        if not found:
            checker.true(f"test {number}: a channel of the fit's tone set", False)
            continue
        (cost, first, model, used), c = min(found, key=lambda f: f[0][0])
        tones = channels[c]["tones"]
        start = 16 * first + 4 * c
        if any(d == c and abs(at - start) <= 64 for at, d in moved):
            print(f"  test {number}: channel {c}, new generation at its start, not judged")
            fits.append((cycle, None, None, start))
            continue
        valid = eligible_over(changes, c, start, cycle)
        print(f"  test {number}: channel {c}, first sample {first}, fit start cycle {cycle}, "
              f"{'valid' if valid else 'discarded'}, worst power difference {cost:.4f} dB")
        if not checker.true(f"test {number} channel {c} position powers within 0.1 dB",
                            cost <= 0.1, f"{cost:.3f} dB"):
            fits.append((cycle, None, None, start))
            continue
        expect = fit(tones, index)
        scattered = [0] * NUM_POS
        for p, value in zip(used, model):
            scattered[p] = int(value / model.max() * 2.0 ** 46)
        print(f"  test {number}: fit of the powers seen {_name(expect['code'])}, "
              f"of the model powers {_name(fit(tones, scattered)['code'])}, "
              f"lock line {_name(expected_code(channels[c]))}")
        fits.append((cycle, c if valid else None, expect, start))

    # a flag belongs to the last fit started before it
    flagged = set()
    for row in flags:
        cycle, chan, code, step = (int(v) for v in row)
        owner = [i for i, f in enumerate(fits) if f[0] < cycle]
        label = f"false lock at cycle {cycle} channel {chan}"
        if not owner:
            checker.true(f"{label}: after a fit", False)
            continue
        index = owner[-1]
        _, c, expect, start = fits[index]
        if expect is None and any(abs(at - start) <= 64 for at, _ in moved):
            continue
        if not checker.true(f"{label}: from a valid test of the channel", c == chan,
                            f"last fit of channel {c}"):
            continue
        if not checker.true(f"{label}: channel eligible from the test start to the flag",
                            eligible_over(changes, c, start, cycle - 2)):
            continue
        flagged.add(index)
        checker.equal(f"{label} code", code, expect["code"])
        checker.equal(f"{label} step", dsp.to_signed(step, FREQ_W), expect["step"])
        if name in ("lines", "carrier", "falselock", "falselock_noise", "high", "harmonic",
                    "commit"):
            checker.equal(f"{label} code of the lock line", code,
                          expected_code(channels[chan]))
    for index, (cycle, c, expect, start) in enumerate(fits):
        if c is None or not eligible_over(changes, c, start, cycle + FIT_CYCLES):
            continue
        checker.equal(f"fit at cycle {cycle} of channel {c} flagged", index in flagged,
                      bool(expect["false"]))
        if name in ("lines", "carrier", "high", "harmonic"):
            checker.equal(f"fit at cycle {cycle} of channel {c}, code of the lock line",
                          expect["code"], expected_code(channels[c]))
    if name == "generation":
        inside = sum(1 for at, c in moved
                     if any(d == c and start < at <= cycle for cycle, d, _, start in fits))
        print(f"sbt: {len(moved)} new generations, {inside} inside a fit judged valid")
        checker.equal("new generations inside a test judged valid", inside, 0)
    return checker


READ_CYCLES = 64             # last product to fit start, at most


def order_fits(scheduled, samples, fit_cycles):
    """Fit starts of the specification's test order on the scheduled TRACK
    exits and entries, with every fit taking fit_cycles. Channels not tested
    since they entered TRACK go first, round robin among them as among the
    others, and a test whose channel leaves TRACK before its fit starts is
    lost."""
    chans = 4
    events = sorted([(0, c, 1) for c in range(chans)] +
                    [(16 * frame, c, value) for frame, c, value in scheduled])
    exits = [(when, c) for when, c, value in events if not value]
    def eligible_at(c, cycle):
        state = False
        for when, d, value in events:
            if when > cycle:
                break
            if d == c:
                state = bool(value)
        return state
    def drop_in(c, first, last):
        return next((when for when, d in exits if d == c and first < when <= last), None)
    tested = [False] * chans
    pointer = 0
    cycle = 0
    count = 0
    stream_end = 16 * samples
    while cycle < stream_end:
        now = [eligible_at(c, cycle) for c in range(chans)]
        for c in range(chans):
            if not now[c]:
                tested[c] = False
        untested = [now[c] and not tested[c] for c in range(chans)]
        wanted = untested if any(untested) else now
        if not any(wanted):
            later = [when for when, _, _ in events if when > cycle]
            if not later:
                break
            cycle = later[0]
            continue
        while not wanted[pointer]:
            pointer = (pointer + 1) % chans
            cycle += 1
        c = pointer
        pointer = (pointer + 1) % chans
        first = cycle + 1 + (4 * c - cycle - 1) % 16
        start = first + 16 * (TEST_LEN - 1) + READ_CYCLES
        if start > stream_end + READ_CYCLES:
            break
        lost = drop_in(c, cycle, start)
        if lost is not None:
            cycle = lost + 1
            continue
        count += 1
        end = start + fit_cycles
        if drop_in(c, cycle, end) is None:
            tested[c] = True
        cycle = end + 2
    return count


def min_fits(changes, scheduled, samples):
    """Least fit count of the test order over fit times up to FIT_CYCLES,
    less one for every exit that the bench makes after a fit start. Such an
    exit cannot end a test early, but it can turn the order towards a
    channel whose scheduled exit then ends that channel's test."""
    planned = {(16 * frame, c) for frame, c, value in scheduled if not value}
    reactions = sum(1 for when, c, value in changes
                    if not value and when > 0 and
                    not any(abs(when - at) <= 16 and c == d for at, d in planned))
    least = min(order_fits(scheduled, samples, f)
                for f in (1_000, 3_000, 10_000, 30_000, 70_000, FIT_CYCLES))
    return max(0, least - reactions)


def fit_channels(channels, row):
    """Channels whose tone set the fit probe recorded."""
    enable = int(row[2])
    found = []
    for c, spec in enumerate(channels):
        tones = spec["tones"]
        if spec["eligible"] and tones["enable"] == enable and \
                all(tones["index"][k] == int(row[3 + NUM_POS + k]) for k in enabled(tones)):
            found.append(c)
    return found


def _read_changes(directory):
    path = Path(directory) / "eligible_out.txt"
    if not path.exists():
        return None
    rows = dsp.read_samples(path, 4) if path.read_text().strip() else np.zeros((0, 4))
    return [(int(cycle), int(c), int(value)) for cycle, _, c, value in rows]


# =============================================================================
# Command line
# =============================================================================


def main():
    parser = argparse.ArgumentParser(prog="tgmodel.sbfit")
    sub = parser.add_subparsers(dest="command", required=True)
    vec = sub.add_parser("vectors")
    vec.add_argument("--case", required=True,
                     choices=sorted(FIT_CASES) + [f"sbt_{c}" for c in SBT_CASES])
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

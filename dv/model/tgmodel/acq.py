# -----------------------------------------------------------------------------
# acq.py : tg_acq model, vectors and checks
# -----------------------------------------------------------------------------

import argparse
import functools
from pathlib import Path

import numpy as np
from scipy import special

from tgmodel import dsp

# =============================================================================
# Constants of the acquisition unit
# =============================================================================

N = 4096
USABLE = 1792
GUARD = 1536
ERASE = 4
PAIR_LIMIT = 1024
BIN_NCO = 1 << 22
BIN_FREQ = 1 << 30
RESULT_LIMIT = 100000
ACQ_NONE, ACQ_DETECT, ACQ_RECENTRE = 0, 1, 2
EV_DETECT = 10
MOD_PM = 0
POWER_P = {0: 1, 1: 2, 2: 4, 3: 1}

QUARTER = np.round(65536 * np.sin(2 * np.pi * np.arange(1025) / N)).astype(np.int64)


def digitrev4(a):
    out = 0
    for _ in range(6):
        out = (out << 2) | (a & 3)
        a >>= 2
    return out


DIGITREV = np.array([digitrev4(a) for a in range(N)])


def twiddle(e):
    """C and S of 2 pi e / 4096 in Q1.16 from the quarter-wave table."""
    e = np.asarray(e, dtype=np.int64)
    q = e >> 10
    r = e & 1023
    c = np.select([q == 0, q == 1, q == 2], [QUARTER[1024 - r], -QUARTER[r], -QUARTER[1024 - r]],
                  QUARTER[r])
    s = np.select([q == 0, q == 1, q == 2], [QUARTER[r], QUARTER[1024 - r], -QUARTER[r]],
                  -QUARTER[1024 - r])
    return c, s


def _round18(v):
    return dsp.saturate((v + (1 << 17)) >> 18, 16)


def fft_exact(re, im):
    """In-place radix-2^2 DIF FFT of 3.3.5, returns bins in natural order."""
    xr = np.asarray(re, dtype=np.int64).copy()
    xi = np.asarray(im, dtype=np.int64).copy()
    b = np.arange(1024)
    for s in range(6):
        pos = 2 * (5 - s)
        low = b & ((1 << pos) - 1)
        high = b >> pos
        idx = [(high << (pos + 2)) | (m << pos) | low for m in range(4)]
        t = low * (4 ** s)
        x = [(xr[i], xi[i]) for i in idx]
        a = (x[0][0] + x[2][0], x[0][1] + x[2][1])
        bb = (x[0][0] - x[2][0], x[0][1] - x[2][1])
        c = (x[1][0] + x[3][0], x[1][1] + x[3][1])
        d = (x[1][0] - x[3][0], x[1][1] - x[3][1])
        y = [(a[0] + c[0], a[1] + c[1]),
             (bb[0] + d[1], bb[1] - d[0]),
             (a[0] - c[0], a[1] - c[1]),
             (bb[0] - d[1], bb[1] + d[0])]
        for m in range(4):
            cc, ss = twiddle(m * t)
            yr, yi = y[m]
            xr[idx[m]] = _round18(yr * cc + yi * ss)
            xi[idx[m]] = _round18(yi * cc - yr * ss)
    out_r = np.zeros(N, dtype=np.int64)
    out_i = np.zeros(N, dtype=np.int64)
    out_r[DIGITREV] = xr
    out_i[DIGITREV] = xi
    return out_r, out_i


def periodogram(frames):
    """Sum of |X|^2 over frames, saturating at 2^32 - 1."""
    p = np.zeros(N, dtype=np.int64)
    for re, im in frames:
        xr, xi = fft_exact(re, im)
        p = np.minimum((1 << 32) - 1, p + xr * xr + xi * xi)
    return p


# =============================================================================
# Tables
# =============================================================================


@functools.lru_cache(maxsize=None)
def bessel(n, index_q313):
    point = min(255, (int(index_q313) + 64) >> 7)
    return min(32767, int(round(32768 * abs(special.jv(n, point / 64.0)))))


LT = [int(round(64 * np.log2(1 + f / 64))) for f in range(64)]


def lg(z):
    z = int(z)
    e = z.bit_length() - 1
    f = ((z << 6) >> e) & 63
    return 64 * e + LT[f]


# =============================================================================
# Look processing
# =============================================================================


def wrap40(v):
    v = int(v) % (1 << 40)
    return v - (1 << 40) if v >> 39 else v


def off(v, centre):
    return (wrap40(v - centre) + (1 << 21)) >> 22


class ChanCfg:
    def __init__(self, settings, c):
        g = lambda name, default=0: int(settings.get(f"c{c}_{name}", default))
        self.enable = g("enable")
        self.mod = g("mod")
        self.nominal = wrap40(g("nominal"))
        self.search_bins = g("search_bins", 1792)
        self.k_log2 = g("k_log2")
        self.m8 = g("m8")
        self.ratio_thr = g("ratio_thr", 1024)
        self.var_thr = g("var_thr", 768)
        self.sym_rate = g("sym_rate")
        self.line_min_rate = g("line_min_rate")
        tone_en = g("tone_en")
        self.tones = []
        for i in range(5):
            word = g(f"tone{i}_freq")
            f_bins = (word + (1 << 16)) >> 17
            if (tone_en >> i) & 1 and 0 < f_bins <= USABLE:
                self.tones.append((i, f_bins, g(f"tone{i}_index")))


def template_shape(sym_rate):
    """Moving-sum width R, interpolation step h and scaling shift L of 3.3.15."""
    lobe = min(1024, max(1, (sym_rate + (1 << 15)) >> 16))
    span = (lobe + 1) >> 1
    return span, max(1, span >> 1), 2 * (span - 1).bit_length()


def template_sums(p, span):
    """Triangle sums B_j, j = 0 to 4093 + 2R, from two cascaded moving sums."""
    count = N - 2 + 2 * span
    stream = np.asarray(p, dtype=np.int64)[np.arange(count) % N]
    first = np.convolve(stream, np.ones(span, dtype=np.int64))[:count]
    return np.convolve(first, np.ones(span, dtype=np.int64))[:count]


def template_pass(p, cfg, searched):
    """Both template passes of 3.3.15 with the interpolated peak."""
    span, step, shift = template_shape(cfg.sym_rate)
    sums = template_sums(p, span)
    allowed = set(searched)
    by_centre = {}
    windows = []
    for j in range(2 * span - 2, len(sums)):
        c = (j - span + 1) % N
        o = c if c < 2048 else c - N
        by_centre[c] = int(sums[j])
        if o in allowed:
            windows.append((int(sums[j]), j, o))
    out = {"span": span, "step": step, "shift": shift, "kind": "none", "x": None,
           "delta": 0, "peak": 0, "second": 0, "passed": False}
    s_peak = max((w[0] for w in windows), default=0)
    if s_peak == 0:
        return out
    x = min(w for w in windows if w[0] == s_peak)[2]
    out.update(x=x, peak=s_peak)
    if GUARD < abs(x) <= USABLE:
        out["kind"] = "recentre"
        return out
    s_second = max((w[0] for w in windows if abs(w[2] - x) >= 2 * span), default=0)
    upper = max(0, s_peak - by_centre[(x + step) % N])
    lower = max(0, s_peak - by_centre[(x - step) % N])
    total = upper + lower
    q = (4096 * abs(lower - upper)) // total if total else 0
    delta = (q * step) >> 9
    delta = delta if lower >= upper else -delta
    passed = 256 * (s_peak >> shift) > cfg.ratio_thr * (s_second >> shift)
    out.update(kind="look", delta=delta, second=s_second, passed=passed, quotient=q)
    return out


def template_search(p, cfg, searched):
    """Template search in place of the line search, as process_look returns it."""
    look = template_pass(p, cfg, searched)
    return look["kind"], look["x"], look["x"], look["delta"], look["passed"]


FRACTION = [int(round(16 * np.sqrt(q / 32) / (1 + np.sqrt(q / 32)))) for q in range(33)]


def fit_positions(tones):
    """Test positions of a tone set as (offset, tone vector, first order).
    tones holds (tone number, F, index) of the usable tones in tone order."""
    count = len(tones)
    positions = [(0, [0] * count, False)]
    for slot, (_, f_bins, _) in enumerate(tones):
        for order in (1, -1, 2, -2):
            e = [0] * count
            e[slot] = order
            positions.append((order * f_bins, e, abs(order) == 1))
    if count >= 2:
        pair = sorted(range(count), key=lambda slot: (-tones[slot][2], tones[slot][0]))[:2]
        j, k = sorted(pair)
        fj, fk = tones[j][1], tones[k][1]
        for sign_j, sign_k in ((1, 1), (-1, -1), (1, -1), (-1, 1)):
            e = [0] * count
            e[j], e[k] = sign_j, sign_k
            positions.append((sign_j * fj + sign_k * fk, e, False))
    return positions


def fit_kept_positions(tones, x):
    """Positions kept for candidate x, whether a needed first-order position
    lies outside the band of this look, and how many positions rules 1 and 2
    keep."""
    existing = fit_positions(tones)
    kept, missing_first, needed = [], False, 0
    for index, (v, e, first) in enumerate(existing):
        if abs(v) >= USABLE:
            continue
        if any(other != index and abs(v - w) <= 2 for other, (w, _, _) in enumerate(existing)):
            continue
        needed += 1
        if abs(x + v) < USABLE:
            kept.append((v, e))
        elif first:
            missing_first = True
    return kept, missing_first, needed


def fit_hypotheses(count):
    """Harmonic vectors of the hypotheses in the order of the fit."""
    vectors = [[0] * count]
    for i in range(count):
        for sign in (1, -1):
            v = [0] * count
            v[i] = sign
            vectors.append(v)
    for i in range(count):
        for j in range(i + 1, count):
            for si, sj in ((1, 1), (1, -1), (-1, 1), (-1, -1)):
                v = [0] * count
                v[i], v[j] = si, sj
                vectors.append(v)
    return vectors


def pair_power(p, pos):
    """Two-bin power of a line at pos: P[pos] and its larger neighbour."""
    here = int(p[pos % N])
    return min((1 << 32) - 1, here + max(int(p[(pos - 1) % N]), int(p[(pos + 1) % N])))


def position_power(p, x, v, floor):
    """Floor-reduced power of the position v from candidate x: the candidate
    bin against the floor, every other position as two bins against twice it."""
    if v == 0:
        return int(p[x % N]) - floor
    return pair_power(p, x + v) - 2 * floor


def pattern_fit(p, x, tones, total):
    """Carrier x_c of candidate x by the fit of 3.3.8 on a claim-erased
    periodogram whose bins sum to total, and whether the look recentres on
    the candidate."""
    kept, missing_first, needed = fit_kept_positions(tones, x)
    if missing_first or (len(kept) < 3 and needed >= 3):
        return x, True
    if len(kept) < 3:
        return x, False
    measured = [position_power(p, x, v, total >> 12) for v, _ in kept]
    sh = max(0, max(abs(w) for w in measured).bit_length() - 15)
    q = [w >> sh for w in measured]
    best, best_score = None, None
    for n_vec in fit_hypotheses(len(tones)):
        u = 0
        nn = 0
        for qv, (_, e) in zip(q, kept):
            a = 32767
            for i, (_, _, m) in enumerate(tones):
                a = (a * bessel(abs(n_vec[i] + e[i]), m) + (1 << 14)) >> 15
            big_e = (a * a + (1 << 14)) >> 15
            u += qv * big_e
            nn += big_e * big_e
        score = 2 * lg(u) - lg(nn) if u > 0 and nn > 0 else -(1 << 15)
        if best_score is None or score > best_score:
            best_score, best = score, n_vec
    return x - sum(n_i * f_bins for n_i, (_, f_bins, _) in zip(best, tones)), False


def process_look(p, c, cfgs, claims, centre, law):
    """Search, sub-bin offset, pattern test, recentre and ratio test.

    Returns (kind, x, x_c, delta, passed) where kind is 'none', 'recentre' or
    'look'.
    """
    cfg = cfgs[c]
    pw = POWER_P[law]
    p = p.copy()
    nom = pw * off(cfg.nominal, centre)

    def erase(pos):
        if abs(pos) > 2047:
            return
        for k in range(pos - ERASE, pos + ERASE + 1):
            p[k % N] = 0

    def at(pos):
        return int(p[pos % N])

    def near(pos):
        return max(at(pos - 1), at(pos), at(pos + 1))

    # claimed windows
    for j in range(dsp.NUM_CHAN):
        if j == c or not claims[j][0]:
            continue
        base = pw * off(claims[j][1], centre)
        erase(base)
        if cfgs[j].mod == MOD_PM and pw == 1:
            for _, f_bins, _ in cfgs[j].tones:
                erase(base + f_bins)
                erase(base - f_bins)

    searched = [o for o in range(-USABLE, USABLE + 1) if abs(o - nom) <= pw * cfg.search_bins]
    if cfg.mod != MOD_PM and pw == 1 and cfg.sym_rate < cfg.line_min_rate:
        return template_search(p, cfg, searched)

    # candidate pass and partner rule
    offsets = np.array(searched, dtype=np.int64)
    here = p[offsets % N]
    local = (here > p[(offsets - 1) % N]) & (here >= p[(offsets + 1) % N]) & (here > 0)
    maxima = offsets[local]
    order = np.lexsort((maxima % N, -p[maxima % N]))
    top = [int(o) for o in maxima[order[:4]]]
    spacings = []
    partner_tones = []
    for j in range(dsp.NUM_CHAN):
        if j != c and cfgs[j].enable:
            s = pw * (off(cfgs[j].nominal, centre) - off(cfg.nominal, centre))
            if 1 <= abs(s) <= 2047:
                spacings.append(s)
                if cfgs[j].mod == MOD_PM and pw == 1:
                    partner_tones += [(s, f_bins) for _, f_bins, _ in cfgs[j].tones]

    def other_carrier(x):
        return any(4 * near(x - s) >= at(x) and not 4 * near(x + s) >= at(x) for s in spacings)

    qualify = [x for x in top if 4 * at(x) >= at(top[0]) and not other_carrier(x)]
    if not qualify:
        return "none", None, None, 0, False
    x = qualify[0]
    p_peak = at(x) + max(at(x - 1), at(x + 1))

    # sub-bin offset from the larger neighbour
    upper = at(x + 1) >= at(x - 1)
    ratio = (32 * (at(x + 1) if upper else at(x - 1))) // at(x)
    delta = FRACTION[ratio] if upper else -FRACTION[ratio]

    # pattern test
    tones = cfg.tones if cfg.mod == MOD_PM and pw == 1 else []
    x_c, centring = x, False
    if tones:
        x_c, centring = pattern_fit(p, x, tones, int(p.sum()))

    # recentre on the carrier when it lies in the guard band or beyond, or a
    # first-order line of its own (with neighbours) leaves the usable band,
    # and on the candidate when centring it brings positions into the band
    limit = min(GUARD, max(0, USABLE - 1 - max(f_bins for _, f_bins, _ in tones))) if tones else GUARD
    if centring or abs(x_c) > limit:
        return "recentre", x_c, x_c, delta, False

    # second peak
    erase(x)
    erase(x_c)
    for s in spacings:
        erase(x_c + s)
    if tones:
        for _, f_bins, m in tones:
            for n_h in (1, 2, 3):
                if n_h == 1 or bessel(n_h, m) >= 2048:
                    erase(x_c + n_h * f_bins)
                    erase(x_c - n_h * f_bins)
        for a_i in range(len(tones)):
            for b_i in range(a_i + 1, len(tones)):
                _, fa, ma = tones[a_i]
                _, fb, mb = tones[b_i]
                for na in (-3, -2, -1, 1, 2, 3):
                    for nb in (-3, -2, -1, 1, 2, 3):
                        if (bessel(abs(na), ma) * bessel(abs(nb), mb)) >> 15 >= PAIR_LIMIT:
                            erase(x_c + na * fa + nb * fb)
    for s, f_bins in partner_tones:
        erase(x_c + s + f_bins)
        erase(x_c + s - f_bins)
    p_second = int(p[offsets % N].max()) if len(offsets) else 0
    passed = 256 * p_peak > cfg.ratio_thr * p_second
    return "look", x, x_c, delta, passed


def sat(v, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, int(v)))


class Window:
    """M-window of 3.3.11 for one channel."""

    def __init__(self):
        self.entries = []

    def clear(self):
        self.entries = []

    def add(self, freq, start, passed, m):
        self.entries.append((freq, (start >> 14) % (1 << 24), passed, start))
        self.entries = self.entries[-m:]

    def decide(self, m, var_thr, t_ref, log2p):
        if len(self.entries) < m or not all(e[2] for e in self.entries):
            return None
        f_new, t_new, _, start_new = self.entries[-1]
        d = [sat(wrap40(f - f_new) >> 18, 15) for f, _, _, _ in self.entries]
        tau = []
        for _, t, _, _ in self.entries:
            diff = (t - t_new) % (1 << 24)
            diff = diff - (1 << 24) if diff >> 23 else diff
            tau.append(sat(diff, 15))
        st, sd = sum(tau), sum(d)
        stt = sum(v * v for v in tau)
        std = sum(a * b for a, b in zip(tau, d))
        sdd = sum(v * v for v in d)
        ctt = m * stt - st * st
        ctd = m * std - st * sd
        cdd = m * sdd - sd * sd
        if not (ctt > 0 and cdd * ctt - ctd * ctd < var_thr * m * m * ctt):
            return None
        quotient = abs(ctd * (1 << 22)) // ctt
        rate = sat(quotient if ctd >= 0 else -quotient, 32)
        h = (t_ref - start_new) >> 11
        log2m = m.bit_length() - 1
        tbar = (st * 16) >> log2m
        drift = max(-(1 << 47) + 1, min((1 << 47) - 1, rate * (h - tbar)))
        freq = sat(f_new * 256 + ((sd * (1 << 26)) >> log2m) + drift, 48)
        return freq, rate


# =============================================================================
# Stimulus
# =============================================================================


def look_signal(rng, count, carriers, noise, start):
    """Complex samples with PM carriers; carriers hold (bin, amp, phase, tones)."""
    n = np.arange(start, start + count)
    z = np.zeros(count, dtype=complex)
    for carrier_entry in carriers:
        bin_pos, amp, phase, tones = carrier_entry[:4]
        mod = np.zeros(count)
        for tone_bins, index, tone_phase in tones:
            mod += index * np.sin(2 * np.pi * tone_bins * n / N + tone_phase)
        if isinstance(bin_pos, tuple):
            start_bin, drift = bin_pos
            carrier = 2 * np.pi * (start_bin * n + 0.5 * drift * n * n) / N
        else:
            carrier = 2 * np.pi * bin_pos * n / N
        if len(carrier_entry) > 4:
            symbols = rng.choice((-1.0, 1.0), size=int(count * carrier_entry[4] / dsp.R_ACQ) + 2)
            mod = mod + np.pi / 2 * (1 - symbols[(n * carrier_entry[4] / dsp.R_ACQ).astype(int)
                                                 - int(start * carrier_entry[4] / dsp.R_ACQ)])
        z += amp * np.exp(1j * (carrier + phase + mod))
    z += noise * (rng.normal(size=count) + 1j * rng.normal(size=count))
    return np.clip(np.round(z.real), -32768, 32767), np.clip(np.round(z.imag), -32768, 32767)


def tone_word(bins):
    return int(bins) << 17


def case_detect(rng):
    settings = {"c0_enable": 1, "c0_mod": MOD_PM, "c0_nominal": 0, "c0_search_bins": 1792,
                "c0_k_log2": 1, "c0_m8": 0, "c0_ratio_thr": 3 * 256, "c0_var_thr": 2 * 256,
                "c0_tone_en": 1, "c0_tone0_freq": tone_word(112), "c0_tone0_index": 8192,
                "c0_looks": 5, "c0_req_start": 100, "c0_centre": 0, "c0_power": 0}
    signals = {0: [(317.3, 1500.0, 0.4, [(112, 1.0, 0.2)])]}
    return settings, signals, 600.0, 6 * 2 * N * 128 + 2_000_000, []


def case_queue(rng):
    settings = {}
    for c in range(4):
        settings.update({f"c{c}_enable": 1, f"c{c}_mod": 1, f"c{c}_nominal": (c * 800 - 1200) << 22,
                         f"c{c}_search_bins": 600, f"c{c}_k_log2": 0, f"c{c}_m8": 0,
                         f"c{c}_ratio_thr": 4 * 256, f"c{c}_var_thr": 256,
                         f"c{c}_looks": 3, f"c{c}_centre": 0, f"c{c}_power": 0,
                         f"c{c}_req_start": 100 + 10 * c})
    settings["c2_reacq"] = 1
    settings["c1_req_start"] = 700_000
    settings["c3_looks"] = 2
    signals = {c: [] for c in range(4)}
    return settings, signals, 800.0, 12 * N * 128 + 2_500_000, []


def case_partner(rng):
    spacing = 3000.0 / (dsp.R_ACQ / N)                 # 16.85 bins
    base = 210.0
    settings = {}
    for c in range(4):
        settings.update({f"c{c}_enable": 1, f"c{c}_mod": 1, f"c{c}_search_bins": 400,
                         f"c{c}_k_log2": 0, f"c{c}_m8": 0, f"c{c}_ratio_thr": 2 * 256,
                         f"c{c}_var_thr": 512, f"c{c}_power": 0})
    nominal = {0: base, 1: base + spacing, 2: -500.0, 3: -560.0}
    for c in range(4):
        word = int(round(nominal[c] * BIN_NCO))
        settings[f"c{c}_nominal"] = word
        settings[f"c{c}_centre"] = word
    for c in (0, 1, 2):
        settings[f"c{c}_looks"] = 4
        settings[f"c{c}_req_start"] = 100 + c
    settings["c3_looks"] = 0
    claim_word = int(round(-560.0 * BIN_NCO))
    schedule = [(0, "claim3", claim_word)]
    # both spacecraft in channels 0 and 1, channel 3's carrier claimed in 2
    signals = {}
    for c in range(4):
        shift = -nominal[c]
        signals[c] = [(base + shift, 1200.0, 0.3, []), (base + spacing + shift, 1200.0, 1.9, [])]
    signals[2] = [(0.3 + 0.0, 500.0, 0.1, []), (-60.0 + 0.0, 1000.0, 0.7, [])]
    signals[3] = [(0.0, 1000.0, 0.7, [])]
    return settings, signals, 700.0, 12 * N * 128 + 2_500_000, schedule


LOOK_CYCLES = N * 128 + 67_500


def chirp(bin_start, bins_per_look):
    """Carrier whose bin moves linearly, in bins per look of one channel."""
    return (bin_start, bins_per_look / (LOOK_CYCLES / 128.0))


def case_sweep(rng):
    settings = {"c0_enable": 1, "c0_mod": 1, "c0_search_bins": 1792, "c0_k_log2": 0,
                "c0_m8": 1, "c0_ratio_thr": 3 * 256, "c0_var_thr": 256, "c0_looks": 10,
                "c0_req_start": 100,
                "c2_enable": 1, "c2_mod": 1, "c2_search_bins": 1792, "c2_k_log2": 1,
                "c2_m8": 0, "c2_ratio_thr": 3 * 256, "c2_var_thr": 256, "c2_looks": 5,
                "c2_req_start": 300_000}
    signals = {0: [(chirp(-40.0, 2.0), 2000.0, 0.2, [])],
               2: [(chirp(300.0, -3.0), 1500.0, 1.0, [])]}
    return settings, signals, 300.0, 17 * LOOK_CYCLES + 1_500_000, []


def case_pm(rng):
    settings = {}
    for c in range(4):
        settings.update({f"c{c}_enable": 1, f"c{c}_search_bins": 1792, f"c{c}_k_log2": 0,
                         f"c{c}_m8": 0, f"c{c}_ratio_thr": 2 * 256, f"c{c}_var_thr": 512,
                         f"c{c}_looks": 3, f"c{c}_req_start": 100 + c, f"c{c}_mod": MOD_PM})
    settings.update({"c0_tone_en": 3, "c0_tone0_freq": tone_word(150), "c0_tone0_index": 11469,
                     "c0_tone1_freq": tone_word(411), "c0_tone1_index": 6554})
    settings.update({"c1_tone_en": 3, "c1_tone0_freq": tone_word(200), "c1_tone0_index": 14746,
                     "c1_tone1_freq": tone_word(330), "c1_tone1_index": 14746})
    settings.update({"c2_mod": 1})
    settings.update({"c3_tone_en": 1, "c3_tone0_freq": tone_word(400), "c3_tone0_index": 2458})
    signals = {0: [(120.4, 3000.0, 0.1, [(150, 1.4, 0.3), (411, 0.8, 1.2)])],
               1: [(-35.0, 3000.0, 0.5, [(200, 1.8, 0.0), (330, 1.8, 2.0)])],
               2: [(1650.0, 2000.0, 0.0, [])],
               3: [(1500.0, 2000.0, 0.0, [(400, 0.3, 0.7)])]}
    return settings, signals, 200.0, 12 * LOOK_CYCLES + 1_500_000, []


def case_abandon(rng):
    settings = {}
    for c in (0, 1):
        settings.update({f"c{c}_enable": 1, f"c{c}_mod": 1, f"c{c}_search_bins": 1792,
                         f"c{c}_k_log2": 0, f"c{c}_m8": 0, f"c{c}_ratio_thr": 3 * 256,
                         f"c{c}_var_thr": 256, f"c{c}_req_start": 100 + 500_000 * c})
    settings["c0_looks"] = 6
    settings["c1_looks"] = 4
    schedule = [(900_000, "drop0", 1), (950_000, "raise0", 1),
                (1_200_000, "enable1", 0), (1_200_500, "enable1", 1),
                (5_200_000, "reset", 1), (5_200_020, "reset", 0)]
    signals = {0: [(77.0, 1500.0, 0.0, [])], 1: [(-310.3, 1500.0, 0.4, [])]}
    return settings, signals, 300.0, 16 * LOOK_CYCLES + 1_500_000, schedule


def case_gen(rng):
    """Generation steps on channel 1 while its request waits behind channel 0
    and while its look captures, and on channel 0 while its look is in the
    transform. Each request is renewed under the new generation later, and
    channel 0 is granted first after its renewal because the step cleared
    its blocking bit."""
    settings = {}
    for c in (0, 1):
        settings.update({f"c{c}_enable": 1, f"c{c}_mod": 1, f"c{c}_search_bins": 1792,
                         f"c{c}_k_log2": 0, f"c{c}_m8": 0, f"c{c}_ratio_thr": 3 * 256,
                         f"c{c}_var_thr": 256, f"c{c}_req_start": 100, f"c{c}_looks": 5})
    schedule = [(200_000, "gen1", 1), (300_000, "regen1", 1),
                (560_000, "gen0", 1), (570_000, "regen0", 1),
                (1_400_000, "gen1", 2), (1_450_000, "regen1", 1)]
    signals = {0: [(77.0, 1500.0, 0.0, [])], 1: [(-310.3, 1500.0, 0.4, [])]}
    return (settings, signals, 300.0, 13 * LOOK_CYCLES + 1_500_000, schedule,
            [[0, 77.0, 0.0], [1, -310.3, 0.0]], [],
            [[200_000, 1, False], [560_000, 0, True], [1_400_000, 1, True]])


def case_fft(rng):
    """Two equal lines one bin either side of the nominal.

    The channel takes the stronger of two equally near maxima, so each look
    reports which of the two periodogram words is larger, a difference well
    inside the rounding of the transform.
    """
    settings = {"c0_enable": 1, "c0_mod": 1, "c0_nominal": 700 << 22, "c0_search_bins": 1,
                "c0_k_log2": 1, "c0_m8": 0, "c0_ratio_thr": 65535, "c0_var_thr": 0,
                "c0_looks": 10, "c0_req_start": 100}
    signals = {0: [(699.0, 1000.0, 0.3, []), (701.0, 1000.0, 2.2, []),
                   (-1000.0, 12000.0, 0.9, [])]}
    return settings, signals, 3.0, 10 * (2 * N * 128 + 67_500) + 1_500_000, []


def case_nearest(rng):
    """A strong line far from the nominal, a significant one near it and an
    insignificant one nearer still. The strong line is the candidate."""
    settings = {"c0_enable": 1, "c0_mod": 1, "c0_nominal": 0, "c0_search_bins": 1792,
                "c0_k_log2": 0, "c0_m8": 0, "c0_ratio_thr": 256, "c0_var_thr": 256,
                "c0_looks": 5, "c0_req_start": 100}
    signals = {0: [(600.0, 2000.0, 0.1, []), (-20.0, 1400.0, 1.3, []), (10.0, 800.0, 2.5, [])]}
    return settings, signals, 200.0, 5 * LOOK_CYCLES + 1_000_000, []


def case_template(rng):
    """BPSK at 2 ksym/s below the line-search crossover, in noise."""
    rate_word = int(round(2000.0 / dsp.R_CH * 2.0 ** 32))
    settings = {"c0_enable": 1, "c0_mod": 1, "c0_nominal": 0, "c0_search_bins": 1000,
                "c0_k_log2": 1, "c0_m8": 0, "c0_ratio_thr": 2 * 256, "c0_var_thr": 2 * 256,
                "c0_looks": 6, "c0_req_start": 100, "c0_sym_rate": rate_word,
                "c0_line_min_rate": 2 * rate_word}
    signals = {0: [(-237.4, 1500.0, 0.6, [], 2000.0)]}
    return settings, signals, 400.0, 6 * (2 * N * 128 + 67_500) + 1_500_000, []


def case_square(rng):
    """Squared and fourth-power lines, with a claim erasing a decoy line."""
    settings = {}
    for c, (nominal, law) in enumerate(((150, 1), (-70, 2))):
        settings.update({f"c{c}_enable": 1, f"c{c}_mod": 1 + c, f"c{c}_nominal": nominal << 22,
                         f"c{c}_search_bins": 100, f"c{c}_k_log2": 0, f"c{c}_m8": 0,
                         f"c{c}_ratio_thr": 3 * 256, f"c{c}_var_thr": 256, f"c{c}_looks": 5,
                         f"c{c}_req_start": 100 + c, f"c{c}_power": law})
    schedule = [(0, "claim3", (-100) << 22)]
    signals = {0: [(300.6, 1500.0, 0.2, [])],
               1: [(-280.8, 1200.0, 1.1, []), (-400.0, 3000.0, 0.4, [])]}
    return settings, signals, 300.0, 10 * LOOK_CYCLES + 1_000_000, schedule


def case_claimlines(rng):
    """Carriers a fraction of a bin to five bins above the look centre, with a
    five-tone PM carrier claimed and enabled as a partner in channel 3.

    The last line of the claim walk and of the partner walk (tone 4 lower
    sideband of channel 3) is in the span, so its erasure ends just before the
    first and the second pass."""
    settings = {}
    for c in (0, 1, 2):
        settings.update({f"c{c}_enable": 1, f"c{c}_mod": MOD_PM, f"c{c}_nominal": 0,
                         f"c{c}_search_bins": 16, f"c{c}_k_log2": 0, f"c{c}_m8": 0,
                         f"c{c}_ratio_thr": 2 * 256, f"c{c}_var_thr": 512, f"c{c}_looks": 4,
                         f"c{c}_req_start": 100 + c, f"c{c}_tone_en": 1,
                         f"c{c}_tone0_freq": tone_word(300), f"c{c}_tone0_index": 8192})
    claim_word = (-700) << 22
    settings.update({"c3_enable": 1, "c3_mod": MOD_PM, "c3_nominal": claim_word,
                     "c3_search_bins": 16, "c3_looks": 0, "c3_tone_en": 31})
    for i, f_bins in enumerate((60, 130, 210, 330, 480)):
        settings[f"c3_tone{i}_freq"] = tone_word(f_bins)
        settings[f"c3_tone{i}_index"] = 4096
    schedule = [(0, "claim3", claim_word)]
    signals = {0: [(0.83, 1500.0, 0.3, [(300, 1.0, 0.1)])],
               1: [(2.79, 1500.0, 1.1, [(300, 1.0, 0.5)])],
               2: [(4.64, 1500.0, 2.0, [(300, 1.0, 0.9)])]}
    return settings, signals, 300.0, 12 * LOOK_CYCLES + 1_500_000, schedule


def edge_lines(carrier, centre, amp, phase, index2=0.5):
    """Lines of a carrier with 100 and 200 kHz tones (1.0 rad and index2) that
    pass the branch filter, as unmodulated carriers."""
    f_bins = (100e3 / (dsp.R_ACQ / N), 200e3 / (dsp.R_ACQ / N))
    lines = []
    for a in range(-6, 7):
        for b in range(-6, 7):
            pos = carrier + a * f_bins[0] + b * f_bins[1] - centre
            gain = special.jv(a, 1.0) * special.jv(b, index2)
            if abs(pos) <= 1797 and abs(gain) > 1e-4:
                lines.append((pos, amp * gain, phase + 0.3 * a + 1.1 * b, []))
    return lines


def case_edge(rng):
    """Carriers at -250 and +250 kHz seen from the nominal, and the first at
    the centre with the nominal 1,404 bins away, so that candidates have
    first-order test positions outside the usable band (channel 1 with its
    second tone at 1.0 rad, so that its outer sideband is significant)."""
    f_words = [int(round(f / (dsp.R_ACQ / N) * (1 << 17))) for f in (100e3, 200e3)]
    carrier = 250e3 / (dsp.R_ACQ / N)
    settings = {}
    for c in (0, 1, 2):
        settings.update({f"c{c}_enable": 1, f"c{c}_mod": MOD_PM, f"c{c}_nominal": 0,
                         f"c{c}_search_bins": 1792, f"c{c}_k_log2": 0, f"c{c}_m8": 0,
                         f"c{c}_ratio_thr": 2 * 256, f"c{c}_var_thr": 512, f"c{c}_looks": 3,
                         f"c{c}_req_start": 100 + c, f"c{c}_tone_en": 3,
                         f"c{c}_tone0_freq": f_words[0], f"c{c}_tone0_index": 8192,
                         f"c{c}_tone1_freq": f_words[1], f"c{c}_tone1_index": 4096})
    centre1 = -int(round(carrier)) << 22
    settings.update({"c1_centre": centre1, "c1_tone1_index": 8192})
    signals = {0: edge_lines(-carrier, 0.0, 3000.0, 0.4),
               1: edge_lines(-carrier, -round(carrier), 3000.0, 1.3, 1.0),
               2: edge_lines(carrier, 0.0, 3000.0, 2.1)}
    return settings, signals, 200.0, 10 * LOOK_CYCLES + 1_500_000, []


def pair_lines(start, drift, amp, phases, index=1.8, hertz=(100e3, 30e3)):
    """Lines of a carrier with two tones that pass the branch filter, as
    unmodulated carriers moving at the carrier's rate."""
    f_bins = [f / (dsp.R_ACQ / N) for f in hertz]
    lines = []
    for a in range(-7, 8):
        for b in range(-7, 8):
            pos = start + a * f_bins[0] + b * f_bins[1]
            gain = special.jv(a, index) * special.jv(b, index)
            if abs(pos) <= 1797 and abs(gain) > 1e-4:
                phase = phases[0] + a * phases[1] + b * phases[2]
                lines.append(((pos, drift), amp * gain, phase, []))
    return lines


def case_pmpair(rng):
    """Two tones of 100 and 30 kHz at 1.8 rad each, 60 dB-Hz, 10 kHz/s and the
    supervisor's default thresholds. The carrier keeps J0^2 of the power, so
    third-order cross-products (f1 +- 3 f2, 3 f1 +- f2) sit about 6 dB below it
    and must be erased for the ratio test to pass."""
    words = [int(round(f / dsp.R_CH * (1 << 32))) for f in (100e3, 30e3)]
    index = int(round(1.8 * 8192))
    amp = 3000.0
    rate = 10e3 / (dsp.R_ACQ / N) / dsp.R_ACQ
    settings = {}
    for c in (0, 1):
        settings.update({f"c{c}_enable": 1, f"c{c}_mod": MOD_PM, f"c{c}_nominal": 0,
                         f"c{c}_search_bins": 1405, f"c{c}_k_log2": 0, f"c{c}_m8": 0,
                         f"c{c}_ratio_thr": 3 * 256, f"c{c}_var_thr": 4 * 256,
                         f"c{c}_looks": 7, f"c{c}_req_start": 100 + c, f"c{c}_tone_en": 3,
                         f"c{c}_tone0_freq": words[0], f"c{c}_tone0_index": index,
                         f"c{c}_tone1_freq": words[1], f"c{c}_tone1_index": index})
    carriers = {0: (-251.3, rate), 1: (133.6, -rate)}
    signals = {c: pair_lines(start, drift, amp, rng.uniform(0, 2 * np.pi, 3))
               for c, (start, drift) in carriers.items()}
    noise = amp * np.sqrt(dsp.R_ACQ / 1e6 / 2)
    expect = [[c, start, drift] for c, (start, drift) in carriers.items()]
    return settings, signals, noise, 14 * LOOK_CYCLES + 1_500_000, [], expect


def case_probe(rng):
    """Tones that are not usable between and after usable ones in the pattern
    walk, and enabled tones on channels that take no pattern test.

    Channel 0 is PM with tones 0 and 2 usable, tone 1 disabled, tone 3 enabled
    at 0 bins and tone 4 enabled beyond the usable band. Channel 1 is BPSK and
    channel 2 PM at power law x^2, both with enabled tones."""
    settings = {}
    for c in (0, 1, 2):
        settings.update({f"c{c}_enable": 1, f"c{c}_search_bins": 1792, f"c{c}_k_log2": 0,
                         f"c{c}_m8": 0, f"c{c}_ratio_thr": 2 * 256, f"c{c}_var_thr": 512,
                         f"c{c}_req_start": 100 + c})
    settings.update({"c0_mod": MOD_PM, "c0_looks": 4, "c0_tone_en": 0b11101,
                     "c0_tone0_freq": tone_word(160), "c0_tone0_index": 9830,
                     "c0_tone1_freq": tone_word(260), "c0_tone1_index": 8192,
                     "c0_tone2_freq": tone_word(370), "c0_tone2_index": 6554,
                     "c0_tone3_freq": 0, "c0_tone3_index": 8192,
                     "c0_tone4_freq": tone_word(1850), "c0_tone4_index": 8192})
    settings.update({"c1_mod": 1, "c1_looks": 2, "c1_tone_en": 3,
                     "c1_tone0_freq": tone_word(200), "c1_tone0_index": 8192,
                     "c1_tone1_freq": tone_word(310), "c1_tone1_index": 8192})
    settings.update({"c2_mod": MOD_PM, "c2_power": 1, "c2_looks": 2, "c2_tone_en": 1,
                     "c2_tone0_freq": tone_word(250), "c2_tone0_index": 8192})
    signals = {0: [(60.3, 3000.0, 0.2, [(160, 1.2, 0.4), (370, 0.8, 1.1)])],
               1: [(-140.6, 2000.0, 0.9, [])],
               2: [(95.2, 2000.0, 1.7, [])]}
    return settings, signals, 200.0, 8 * LOOK_CYCLES + 1_500_000, []


def case_far(rng):
    """The use case 1 carrier 1,169 bins from the nominal at 38 dB-Hz, four
    frames per look and -10 kHz/s, with two weaker lines near the nominal that
    are significant maxima in about half the looks."""
    tone = 100e3 / BIN_HZ
    noise = 256.0
    amp = np.sqrt(2 * noise ** 2 / dsp.R_ACQ * 10 ** 3.8)
    rate = -10e3 / BIN_HZ / dsp.R_ACQ
    start = -1169.4
    settings = {"c0_enable": 1, "c0_mod": MOD_PM, "c0_nominal": 0, "c0_search_bins": 1405,
                "c0_k_log2": 2, "c0_m8": 0, "c0_ratio_thr": 3 * 256, "c0_var_thr": 4 * 256,
                "c0_looks": 6, "c0_req_start": 100, "c0_centre": 0, "c0_power": 0,
                "c0_tone_en": 1, "c0_tone0_freq": int(round(tone * (1 << 17))),
                "c0_tone0_index": 8192}
    signals = {0: [((start, rate), amp, 0.7, [(tone, 1.0, 0.4)]),
                   (23.0, 0.22 * amp, 1.9, []), (-41.0, 0.22 * amp, 0.2, [])]}
    return (settings, signals, noise, 6 * (4 * N * 128 + 67_500) + 1_500_000, [],
            [[0, start, rate]])


def line_first(carriers, tones, index):
    """PM channels at 79 dB-Hz whose carriers sit at fractions of a bin chosen
    so that, with the fractional tone offsets given, a different line of the
    pattern is the largest bin in each channel. carriers holds (channel, bin,
    harmonic numbers of the line expected as the candidate)."""
    settings, signals, expect, first = {}, {}, [], []
    for c, start, line in carriers:
        settings.update({f"c{c}_enable": 1, f"c{c}_mod": MOD_PM, f"c{c}_nominal": 0,
                         f"c{c}_search_bins": 1792, f"c{c}_k_log2": 0, f"c{c}_m8": 0,
                         f"c{c}_ratio_thr": 3 * 256, f"c{c}_var_thr": 512, f"c{c}_looks": 5,
                         f"c{c}_req_start": 100 + c, f"c{c}_tone_en": (1 << len(tones)) - 1})
        for i, f_bins in enumerate(tones):
            settings[f"c{c}_tone{i}_freq"] = int(round(f_bins * (1 << 17)))
            settings[f"c{c}_tone{i}_index"] = int(round(index * 8192))
        signals[c] = [(start, 3000.0, 0.3 * c, [(f, index, 0.9 * i + c) for i, f in enumerate(tones)])]
        expect.append([c, start, 0.0])
        first.append([c, int(round(start + sum(n * f for n, f in zip(line, tones))))])
    return (settings, signals, 100.0, (5 * len(carriers) + 2) * LOOK_CYCLES + 1_500_000, [], expect,
            first)


def case_line14(rng):
    """One tone at 1.4 rad, 0.375 bin off the grid: the carrier, the upper
    and the lower sideband each the largest bin in turn."""
    return line_first(((0, 210.0, (0,)), (1, 209.625, (1,)), (2, 210.375, (-1,))), (150.375,), 1.4)


def case_line18(rng):
    """Two tones at 1.8 rad, 0.25 and 0.125 bin off the grid: each of the four
    cross-products the largest bin in turn."""
    fa, fb = 230.25, 83.125
    return line_first(((0, -100.375, (1, 1)), (1, -100.125, (1, -1)), (2, -99.875, (-1, 1)),
                       (3, -99.625, (-1, -1))), (fa, fb), 1.8)


CASES = {"detect": case_detect, "far": case_far, "line14": case_line14, "line18": case_line18, "fft": case_fft, "nearest": case_nearest,
         "square": case_square,
         "template": case_template, "queue": case_queue, "partner": case_partner,
         "sweep": case_sweep, "pm": case_pm, "abandon": case_abandon, "gen": case_gen,
         "claimlines": case_claimlines, "edge": case_edge, "pmpair": case_pmpair,
         "probe": case_probe}


def case_template_low(rng):
    """Template search on swept BPSK at 1 ksym/s and 38 dB-Hz, BPSK at
    4 ksym/s and 44 dB-Hz, and noise alone, four frames per look."""
    noise = 1000.0
    drift = 10e3 / dsp.R_ACQ / (dsp.R_ACQ / N)       # bins per sample at 10 kHz/s

    def amplitude(cn0_db):
        return noise * np.sqrt(2 * 10 ** (cn0_db / 10) / dsp.R_ACQ)

    settings = {}
    for c, (rate, looks) in enumerate(((1000.0, 6), (4000.0, 4), (1000.0, 2))):
        word = int(round(rate / dsp.R_CH * 2.0 ** 32))
        settings.update({f"c{c}_enable": 1, f"c{c}_mod": 1, f"c{c}_nominal": 0,
                         f"c{c}_search_bins": 1792, f"c{c}_k_log2": 2, f"c{c}_m8": 0,
                         f"c{c}_ratio_thr": 0x140 if rate < 2000 else 0x124,
                         f"c{c}_var_thr": 0x400 if rate < 2000 else 0x1000,
                         f"c{c}_looks": looks, f"c{c}_req_start": 100 + c,
                         f"c{c}_sym_rate": word, f"c{c}_line_min_rate": 16 * word})
    start = -803.4
    signals = {0: [((start, drift), amplitude(38.0), 0.4, [], 1000.0)],
               1: [(612.7, amplitude(44.0), 1.9, [], 4000.0)]}
    cycles = 12 * (4 * N * 128 + 84_000) + 1_500_000
    return settings, signals, noise, cycles, [], [(0, start, drift)]


CASES["template_low"] = case_template_low
SPACING = 32
ACQ_START = 64


def write_case(case, out, seed):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    settings, signals, noise, cycles, schedule, *expect = CASES[case](rng)
    settings = dict(settings, cycles=cycles, acq_spacing=SPACING, acq_start=ACQ_START,
                    time_offset=(1 << 33) - 12345)
    per_chan = (cycles - ACQ_START) // (SPACING * 4) + 1
    columns = []
    for c in range(4):
        re, im = look_signal(rng, per_chan, signals.get(c, []), noise, 0)
        columns.append((re, im))
    chans = np.tile(np.arange(4), per_chan)
    re = np.stack([columns[c][0] for c in range(4)], axis=1).reshape(-1)
    im = np.stack([columns[c][1] for c in range(4)], axis=1).reshape(-1)
    dsp.write_samples(out / "acq_in.txt", [chans, re, im])
    dsp.write_plusargs(out, settings)
    lines = [f"{t} {name} {int(v)}" for t, name, v in sorted(schedule, key=lambda e: e[0])]
    (out / "schedule.txt").write_text("".join(line + "\n" for line in lines))
    dsp.write_params(out, {"case": case, "seed": seed, "settings": settings,
                           "schedule": [list(e) for e in schedule],
                           "expect_detect": expect[0] if expect else [],
                           "expect_first": expect[1] if len(expect) > 1 else [],
                           "expect_gen": expect[2] if len(expect) > 2 else []})


# =============================================================================
# Per-look statistics
# =============================================================================

BIN_HZ = dsp.R_ACQ / N
STATS_NOISE = 256.0
STATS_TONE_SETS = {
    "1.0 rad": ((100e3, 1.0),),
    "0.8 rad": ((100e3, 0.8),),
    "1.2 rad": ((100e3, 1.2),),
    "1.4 rad": ((100e3, 1.4),),
    "2 x 1.8 rad": ((100e3, 1.8), (30e3, 1.8)),
}


def stats_settings(tone_set, k_log2=2):
    """Channel 0 in PM at the register reset values, K frames per look."""
    settings = {"c0_enable": 1, "c0_mod": MOD_PM, "c0_nominal": 0, "c0_search_bins": 1405,
                "c0_k_log2": k_log2, "c0_ratio_thr": 3 * 256, "c0_tone_en": (1 << len(tone_set)) - 1}
    for i, (hertz, index) in enumerate(tone_set):
        settings[f"c0_tone{i}_freq"] = int(round(hertz / dsp.R_CH * (1 << 32)))
        settings[f"c0_tone{i}_index"] = int(round(index * 8192))
    return settings


def stats_periodograms(rng, count, cn0_db, offset_hz, rate_hz, tone_set, frames):
    """Float periodograms of count looks of one PM carrier in noise at R_ACQ.

    The bench's quantisation to 16 bits is kept and the six roundings of the
    transform are left out, so figures agree with the exact transform to
    well inside their sampling error."""
    n = np.arange(frames * N)
    amp = np.sqrt(2 * STATS_NOISE ** 2 / dsp.R_ACQ * 10 ** (cn0_db / 10))
    phase = 2 * np.pi * (offset_hz * n + 0.5 * rate_hz * n * n / dsp.R_ACQ) / dsp.R_ACQ
    phase = phase[None, :] + rng.uniform(0, 2 * np.pi, (count, 1))
    for hertz, index in tone_set:
        phase = phase + index * np.sin(2 * np.pi * hertz * n[None, :] / dsp.R_ACQ
                                       + rng.uniform(0, 2 * np.pi, (count, 1)))
    z = amp * np.exp(1j * phase)
    z += STATS_NOISE * (rng.normal(size=z.shape) + 1j * rng.normal(size=z.shape))
    z = np.clip(np.round(z.real), -32768, 32767) + 1j * np.clip(np.round(z.imag), -32768, 32767)
    spectra = np.fft.fft(z.reshape(count, frames, N), axis=2) / N
    return np.minimum((1 << 32) - 1, np.floor((np.abs(spectra) ** 2).sum(axis=1))).astype(np.int64)


def look_outcomes(rng, trials, cn0_db, offset_hz, rate_hz, tone_set, frames=4, chunk=50):
    """Outcome rates of single looks: detection on the carrier (ratio test
    passed with x_c within 1.5 bins of the carrier at mid-look), recentre
    (on the carrier or on one of its lines near the band edge), a look that
    places the carrier elsewhere, and such a look passing the ratio test."""
    settings = stats_settings(tone_set, frames.bit_length() - 1)
    cfgs = [ChanCfg(settings, c) for c in range(dsp.NUM_CHAN)]
    claims = [(0, 0)] * dsp.NUM_CHAN
    carrier = (offset_hz + rate_hz * frames * N / 2 / dsp.R_ACQ) / BIN_HZ
    counts = {"detect": 0, "recentre": 0, "false": 0, "false pass": 0, "none": 0}
    done = 0
    while done < trials:
        batch = min(chunk, trials - done)
        for p in stats_periodograms(rng, batch, cn0_db, offset_hz, rate_hz, tone_set, frames):
            kind, _, x_c, _, passed = process_look(p, 0, cfgs, claims, 0, 0)
            if kind == "none":
                counts["none"] += 1
            elif kind == "recentre":
                counts["recentre"] += 1
            elif abs(x_c - carrier) > 1.5:
                counts["false"] += 1
                counts["false pass"] += int(passed)
            else:
                counts["detect"] += int(passed)
        done += batch
    return {key: value / trials for key, value in counts.items()}


def stats_table(trials, seed):
    """Per-look outcomes of the use case 1 carrier across the offset range,
    and of the use case 2 tone sets, at 35, 38 and 41 dB-Hz."""
    rng = np.random.default_rng(seed)
    rows = []
    for offset in (-250e3, -208.5e3, -100e3, 0.0, 100e3, 208.5e3, 250e3):
        rows.append(("1.0 rad", offset))
    for name in STATS_TONE_SETS:
        for offset in (-120e3, 0.0, 120e3):
            if (name, offset) not in rows:
                rows.append((name, offset))
    print(f"acq-stats: {trials} looks per point, K = 4, ratio threshold 3, -10 kHz/s, "
          f"seed {seed}")
    print(f"{'tones':12s} {'offset kHz':>10s} {'dB-Hz':>6s} {'detect':>7s} {'recentre':>8s} "
          f"{'false':>7s} {'false pass':>10s} {'none':>6s}")
    for name, offset in rows:
        for cn0 in (35.0, 38.0, 41.0):
            out = look_outcomes(rng, trials, cn0, offset, -10e3, STATS_TONE_SETS[name])
            print(f"{name:12s} {offset / 1e3:10.1f} {cn0:6.0f} {out['detect']:7.3f} "
                  f"{out['recentre']:8.3f} {out['false']:7.3f} {out['false pass']:10.3f} "
                  f"{out['none']:6.3f}", flush=True)


# =============================================================================
# Checks
# =============================================================================


def _rows(path, ncols):
    path = Path(path)
    if not path.exists():
        raise FileNotFoundError(f"bench output {path} missing")
    if path.stat().st_size == 0:
        return np.zeros((0, ncols), dtype=np.int64)
    return dsp.read_samples(path, ncols)


def _settings_at(settings, schedule, cycle):
    """Settings with the enable changes of the schedule up to a cycle."""
    now = dict(settings)
    for t, name, value in sorted(schedule, key=lambda e: e[0]):
        if name.startswith("enable") and t <= cycle:
            now[f"c{name[6:]}_enable"] = value
    return now


def _grant_intervals(grants):
    """(rise, fall, chan) of every grant in the log."""
    intervals = []
    prev = 0
    rise = {}
    for cycle, value in grants:
        value = int(value)
        for c in range(4):
            if (value >> c) & 1 and not (prev >> c) & 1:
                rise[c] = int(cycle)
            if not (value >> c) & 1 and (prev >> c) & 1 and c in rise:
                intervals.append((rise.pop(c), int(cycle), c))
        prev = value
    return intervals


def check_case(directory):
    directory = Path(directory)
    params = dsp.read_params(directory)
    settings = params["settings"]
    schedule = [tuple(e) for e in params["schedule"]]
    chk = dsp.Checker(f"acq {params['case']}")
    offset = settings["time_offset"]
    # a channel that follows its recentres is checked on the samples the
    # bench drove, turned by the offset of each new centre
    follows = [int(settings.get(f"c{c}_follow", 0)) for c in range(4)]
    centres = [wrap40(int(settings.get(f"c{c}_centre", 0))) for c in range(4)]
    samples = dsp.read_samples(directory / ("acq_drive.txt" if any(follows) else "acq_in.txt"), 3)
    cycles_of = ACQ_START + SPACING * np.arange(len(samples))
    results = _rows(directory / "result_out.txt", 7)
    grants = _rows(directory / "grant_out.txt", 2)
    events = _rows(directory / "event_out.txt", 4)
    reqs = _rows(directory / "req_out.txt", 4)
    windows = [Window() for _ in range(4)]
    claims = [(0, 0)] * 4
    for _, name, value in schedule:
        if name.startswith("claim"):
            claims[int(name[5:])] = (1, wrap40(value))
    chk.above("results recorded", len(results), 1)

    # results, abandoned looks, resets and soft resets in time order
    timeline = [(int(r[0]), 1, "result", r) for r in results]
    result_cycles = [(int(r[0]), int(r[1])) for r in results]
    for rise, fall, c in _grant_intervals(grants):
        if not any(rise <= rc <= fall and ch == c for rc, ch in result_cycles):
            timeline.append((fall, 0, "abandon", c))
    resets = [int(t) for t, name, v in schedule if name == "reset" and v]
    for t in resets:
        timeline.append((t, 0, "reset", None))
    for t, name, v in schedule:
        if name.startswith("enable") and not v:
            timeline.append((int(t), 0, "disable", int(name[6:])))
        if name.startswith("gen"):
            timeline.append((int(t), 0, "disable", int(name[3:])))
    timeline.sort(key=lambda e: (e[0], e[1]))
    _check_generations(chk, schedule, grants, results, params.get("expect_gen", []))

    detect_events = []
    looks_after_reset = [0] * 4
    for cycle, _, what, item in timeline:
        if what == "reset":
            for w in windows:
                w.clear()
            looks_after_reset = [0] * 4
            continue
        if what in ("abandon", "disable"):
            windows[item].clear()
            continue
        cycle, c, kind, freq, rate, t_ref, _ = (int(v) for v in item)
        looks_after_reset[c] = min(65535, looks_after_reset[c] + 1)
        cfgs = [ChanCfg(_settings_at(settings, schedule, cycle), j) for j in range(4)]
        cfg = cfgs[c]
        k = 1 << cfg.k_log2
        m = 8 if cfg.m8 else 4
        law = int(settings.get(f"c{c}_power", 0))
        centre = centres[c]
        mine = np.nonzero(samples[:, 0] == c)[0]
        last_candidates = mine[cycles_of[mine] <= t_ref - offset]
        if len(last_candidates) == 0:
            chk.true(f"look of channel {c} ending at t_ref {t_ref} found", False)
            continue
        last = last_candidates[-1]
        lag = t_ref - offset - int(cycles_of[last])
        chk.below(f"channel {c} look at cycle {cycle}: t_ref after its last sample (cycles)",
                  lag, SPACING - 1)
        pos = int(np.nonzero(mine == last)[0][0])
        first = mine[pos - N * k + 1]
        start = int(cycles_of[first]) + lag + offset
        grant_cycle = _grant_rise(grants, c, cycle)
        after = mine[cycles_of[mine] > (grant_cycle if grant_cycle is not None else 1 << 62)]
        chk.true(f"channel {c} look at cycle {cycle} starts with its first sample one cycle "
                 f"or more after the grant", len(after) > 0 and after[0] == first,
                 f"grant at {grant_cycle}, first sample at {int(cycles_of[first])}")
        chk.below(f"channel {c} result at cycle {cycle}: cycles after t_ref",
                  cycle - (t_ref - offset), RESULT_LIMIT)
        frames = []
        for f in range(k):
            sel = mine[pos - N * k + 1 + f * N: pos - N * k + 1 + (f + 1) * N]
            frames.append((samples[sel, 1], samples[sel, 2]))
        p = periodogram(frames)
        look, x, x_c, delta, passed = process_look(p, c, cfgs, claims, centre, law)
        for chan, line in params.get("expect_first", []):
            if chan == c:
                chk.equal(f"channel {c} look at cycle {cycle}: candidate on the intended line",
                          x, line)
        pw = POWER_P[law]
        log2p = pw.bit_length() - 1
        if look == "recentre":
            windows[c].clear()
            expected = (ACQ_RECENTRE, wrap40(centre + ((x << 22) >> log2p)) * 256, 0)
            if follows[c]:
                centres[c] = wrap40(centre + ((x << 22) >> log2p))
        else:
            look_freq = (centre if look == "none"
                         else wrap40(centre + (((16 * x_c + delta) << 18) >> log2p)))
            windows[c].add(look_freq, start, passed, m)
            decision = windows[c].decide(m, cfg.var_thr, t_ref, log2p)
            if decision is not None and any(
                    j != c and claims[j][0] and abs(decision[0] - claims[j][1] * 256) <= 4 * BIN_FREQ
                    for j in range(4)):
                decision = None
            if decision is not None:
                windows[c].clear()
                expected = (ACQ_DETECT, decision[0], decision[1])
                detect_events.append((cycle, c, x_c & 0xFFFF))
            else:
                expected = (ACQ_NONE, look_freq * 256, 0)
        chk.equal(f"channel {c} result at cycle {cycle} (kind, freq, rate)",
                  (kind, dsp.to_signed(freq, 48), dsp.to_signed(rate, 32)), expected)

    seen_events = [(int(r[0]), int(r[1]), int(r[3]) & 0xFFFF) for r in events if int(r[2]) == EV_DETECT]
    chk.equal("EvDetect events (cycle, chan, x_c)", seen_events, detect_events)
    enables = {c: [(0, int(settings.get(f"c{c}_enable", 0)))] for c in range(4)}
    enable_now = {c: int(settings.get(f"c{c}_enable", 0)) for c in range(4)}
    gen_now = {c: [0, 0] for c in range(4)}
    for t, name, v in sorted(schedule, key=lambda e: e[0]):
        if name.startswith("enable"):
            enable_now[int(name[6:])] = int(v)
        elif name.startswith("gen"):
            gen_now[int(name[3:])][0] = int(v)
        elif name.startswith("regen"):
            gen_now[int(name[5:])][1] = gen_now[int(name[5:])][0]
        else:
            continue
        # a stale request waits no more than one of a disabled channel
        c = int(name[-1])
        enables[c].append((int(t), int(enable_now[c] and gen_now[c][0] == gen_now[c][1])))
    _check_queue(chk, grants, results, reqs, resets, enables)
    looks = _rows(directory / "looks_out.txt", 2)
    for c in range(4):
        chk.equal(f"looks_o[{c}] at the end", int(looks[c, 1]), looks_after_reset[c])
    _check_detections(chk, params.get("expect_detect", []), results, offset)
    return chk


def _generation_at(schedule, c, cycle):
    gen = 0
    for t, name, value in sorted(schedule, key=lambda e: e[0]):
        if name == f"gen{c}" and t <= cycle:
            gen = int(value)
    return gen


def _check_generations(chk, schedule, grants, results, expect):
    """No result of a look whose generation changed, every result of the current one."""
    steps = [(int(t), int(name[3:])) for t, name, _ in schedule if name.startswith("gen")]
    if not steps:
        return
    intervals = _grant_intervals(grants)
    spanning = []
    for r in results:
        cycle, c = int(r[0]), int(r[1])
        rise = max((g for g, f, ch in intervals if ch == c and g <= cycle <= f), default=None)
        if rise is not None and any(ch == c and rise <= t < cycle for t, ch in steps):
            spanning.append((cycle, c))
    chk.equal("results of looks whose generation changed (cycle, chan)", spanning, [])
    wrong = [(int(r[0]), int(r[1]), int(r[6])) for r in results
             if int(r[6]) != _generation_at(schedule, int(r[1]), int(r[0]))]
    chk.equal("results whose generation is not the channel's (cycle, chan, gen)", wrong, [])
    for t, c, running in expect:
        seen = any(ch == c and g <= t < f for g, f, ch in intervals)
        chk.equal(f"channel {c} look running at its generation step at cycle {t}", seen, running)


def _check_detections(chk, expect, results, offset):
    """Detections against the carrier of the stimulus, for cases that give it."""
    for c, start, drift in expect:
        found = [r for r in results if int(r[1]) == c and int(r[2]) == ACQ_DETECT]
        chk.above(f"channel {c} detections", len(found), 1)
        for r in found:
            sample = (int(r[5]) - offset - ACQ_START - SPACING * c) / (SPACING * dsp.NUM_CHAN)
            carrier = start + drift * sample
            seen = dsp.to_signed(int(r[3]), 48) / BIN_FREQ
            chk.below(f"channel {c} detection at cycle {int(r[0])}: error against the "
                      f"carrier at {carrier:.2f} bins", abs(seen - carrier), 1.0)


def _grant_rise(grants, c, before):
    rise = None
    prev = 0
    for cycle, value in grants:
        if (value >> c) & 1 and not (prev >> c) & 1 and cycle <= before:
            rise = int(cycle)
        prev = int(value)
    return rise


def _check_queue(chk, grants, results, reqs, resets, enables):
    """Grant order and wait bound against the blocking-bit queue of 3.3.3."""
    pending = {c: [] for c in range(4)}
    for cycle, c, p, r in reqs:
        pending[int(c)].append((int(cycle), int(p), int(r)))

    def state(c, cycle):
        p, r = 0, 0
        for t, pv, rv in pending[c]:
            if t <= cycle:
                p, r = pv, rv
        enable = 0
        for t, v in enables[c]:
            if t <= cycle:
                enable = v
        return p and enable, r

    result_cycles = {c: [int(r[0]) for r in results if int(r[1]) == c] for c in range(4)}
    rises = []
    prev = 0
    for cycle, value in grants:
        value = int(value)
        for c in range(4):
            if (value >> c) & 1 and not (prev >> c) & 1:
                rises.append((int(cycle), c))
        chk_onehot = value & (value - 1)
        if chk_onehot:
            chk.true(f"grant one-hot at cycle {cycle}", False, f"grant {value:04b}")
        prev = value
    blocking = [[0] * 4 for _ in range(4)]
    waited = {c: 0 for c in range(4)}
    last_decision = -1
    bad = []
    for cycle, granted in rises:
        decide = cycle - 1
        if any(last_decision < r <= decide for r in resets):
            blocking = [[0] * 4 for _ in range(4)]
            waited = {c: 0 for c in range(4)}

        def waiting(c, t):
            p, _ = state(c, t)
            recent = any(t - 2 <= rc < t for rc in result_cycles[c]) or t in result_cycles[c]
            return p and not recent

        for c in range(4):
            # waiting only changes at these cycles, so they cover the whole interval
            changes = [t for t, _, _ in pending[c]] + [t for t, _ in enables[c]] + \
                [rc + k for rc in result_cycles[c] for k in (0, 1, 2, 3)]
            times = {t for t in changes if last_decision <= t <= decide}
            times.update(range(max(last_decision, decide - 3), decide + 1))
            if any(not waiting(c, t) for t in sorted(times)):
                for x in range(4):
                    blocking[x][c] = 0
                waited[c] = 0
        wait_set = [c for c in range(4) if waiting(c, decide) and c != granted or c == granted]
        eligible = [x for x in wait_set if not any(blocking[x][c] for c in wait_set)]
        reacq = [x for x in eligible if state(x, decide)[1]]
        expected = min(reacq) if reacq else (min(eligible) if eligible else None)
        if expected != granted:
            bad.append((cycle, granted, expected))
        for c in wait_set:
            if c != granted:
                blocking[granted][c] = 1
                waited[c] += 1
                if waited[c] > 3:
                    bad.append((cycle, "wait bound", c))
        for x in range(4):
            blocking[x][granted] = 0
        waited[granted] = 0
        last_decision = decide
    chk.above("grants recorded", len(rises), 1)
    chk.equal("grants against the queue model (cycle, granted, expected)", bad[:4], [])
    late = []
    all_results = sorted(int(r[0]) for r in results)
    for cycle, granted in rises:
        previous = [r for r in all_results if r < cycle]
        if previous and cycle - previous[-1] < 3:
            late.append((cycle, previous[-1]))
    chk.equal("grants earlier than three cycles after a result (grant, result)", late[:4], [])


def dump_look(directory, index, out):
    """Write the model's FFT and periodogram of one recorded look."""
    directory = Path(directory)
    params = dsp.read_params(directory)
    settings = params["settings"]
    driven = directory / "acq_drive.txt"
    samples = dsp.read_samples(driven if driven.exists() else directory / "acq_in.txt", 3)
    cycles_of = ACQ_START + SPACING * np.arange(len(samples))
    row = _rows(directory / "result_out.txt", 7)[index]
    c, t_ref = int(row[1]), int(row[5])
    k = 1 << ChanCfg(settings, c).k_log2
    mine = np.nonzero(samples[:, 0] == c)[0]
    last = mine[cycles_of[mine] <= t_ref - settings["time_offset"]][-1]
    pos = int(np.nonzero(mine == last)[0][0])
    columns = [np.arange(N)]
    total = np.zeros(N, dtype=np.int64)
    for f in range(k):
        sel = mine[pos - N * k + 1 + f * N: pos - N * k + 1 + (f + 1) * N]
        xr, xi = fft_exact(samples[sel, 1], samples[sel, 2])
        total = np.minimum((1 << 32) - 1, total + xr * xr + xi * xi)
        columns += [samples[sel, 1], samples[sel, 2], xr, xi]
    columns.append(total)
    dsp.write_samples(out, columns)


# =============================================================================
# PM carrier test at use-case tone sets
# =============================================================================

PM_NOISE = 256.0
PM_CN0_DB = 60.0
PM_HZ = {50: 50e3 / BIN_HZ, 100: 100e3 / BIN_HZ, 200: 200e3 / BIN_HZ, 30: 30e3 / BIN_HZ}
PM_EDGE_BINS = 250e3 / BIN_HZ


def pm_amplitude(cn0_db):
    return PM_NOISE * np.sqrt(2 * 10 ** (cn0_db / 10) / dsp.R_ACQ)


def pm_settings(c, tones, looks, centre=0):
    """Channel c in PM at the whole usable band, one frame per look."""
    settings = {f"c{c}_enable": 1, f"c{c}_mod": MOD_PM, f"c{c}_nominal": 0,
                f"c{c}_search_bins": 1792, f"c{c}_k_log2": 0, f"c{c}_m8": 0,
                f"c{c}_ratio_thr": 3 * 256, f"c{c}_var_thr": 512, f"c{c}_looks": looks,
                f"c{c}_req_start": 100 + c, f"c{c}_centre": centre,
                f"c{c}_tone_en": (1 << len(tones)) - 1}
    for i, (f_bins, index) in enumerate(tones):
        settings[f"c{c}_tone{i}_freq"] = int(round(f_bins * (1 << 17)))
        settings[f"c{c}_tone{i}_index"] = int(round(index * 8192))
    return settings


def pm_line(carrier, tones, harmonics):
    return carrier + sum(n * f for n, (f, _) in zip(harmonics, tones))


def pm_first_carrier(base, tones, harmonics):
    """Carrier near base, in 1/32 bin steps, at which the line of the given
    harmonic numbers is the largest bin of a noise-free look by the widest
    margin over every bin not next to it."""
    n = np.arange(N)
    best = None
    for step in range(32):
        carrier = base + step / 32
        phase = 2 * np.pi * carrier * n / N
        for i, (f_bins, index) in enumerate(tones):
            phase = phase + index * np.sin(2 * np.pi * f_bins * n / N + 0.9 * i)
        power = np.abs(np.fft.fft(np.exp(1j * phase))) ** 2
        target = int(round(pm_line(carrier, tones, harmonics))) % N
        others = np.delete(power, [(target + d) % N for d in (-1, 0, 1)])
        margin = power[target] / others.max()
        if best is None or margin > best[0]:
            best = (margin, carrier)
    return best[1]


def pm_first(carriers, tones, cn0_db=PM_CN0_DB):
    """Carriers in noise, each placed so that the line of its harmonic
    numbers is the first peak. carriers holds (channel, base bin,
    harmonic numbers)."""
    settings, signals, expect, first = {}, {}, [], []
    amp = pm_amplitude(cn0_db)
    looks = 5
    for c, base, harmonics in carriers:
        carrier = pm_first_carrier(base, tones, harmonics)
        settings.update(pm_settings(c, tones, looks))
        signals[c] = [(carrier, amp, 0.4 * c,
                       [(f, index, 0.9 * i + c) for i, (f, index) in enumerate(tones)])]
        expect.append([c, carrier, 0.0])
        first.append([c, int(round(pm_line(carrier, tones, harmonics)))])
    cycles = (looks * len(carriers) + 2) * LOOK_CYCLES + 1_500_000
    return settings, signals, PM_NOISE, cycles, [], expect, first


def case_pm_first14(rng):
    """One 100 kHz tone at 1.4 rad: the carrier, the upper and the lower
    sideband each the first peak."""
    tones = ((PM_HZ[100], 1.4),)
    return pm_first(((0, 12.0, (0,)), (1, -37.0, (1,)), (2, 58.0, (-1,))), tones)


# The cross-products of tones at exactly 100 and 30 kHz lie 0.04 bin apart in
# their fraction of a bin, so scalloping cannot make each of them the first
# peak. The tones are moved by 2 and 18 Hz to quarter and eighth fractions.
PM_PAIR_TONES = ((561.75, 1.8), (168.625, 1.8))
PM_PAIR_CN0_DB = 66.0


def case_pm_first18(rng):
    """Tones near 100 and 30 kHz at 1.8 rad: each of the four cross-products
    the first peak."""
    return pm_first(((0, 21.0, (1, 1)), (1, -44.0, (1, -1)), (2, 67.0, (-1, 1)),
                     (3, -18.0, (-1, -1))), PM_PAIR_TONES, PM_PAIR_CN0_DB)


def case_pm_harmonic(rng):
    """Tones of 50 and 100 kHz, whose lines meet: both at 1.8 rad, both at
    1.0 rad, and 1.8 with 1.0 rad."""
    sets = (((PM_HZ[50], 1.8), (PM_HZ[100], 1.8)),
            ((PM_HZ[50], 1.0), (PM_HZ[100], 1.0)),
            ((PM_HZ[50], 1.8), (PM_HZ[100], 1.0)))
    carriers = (120.3, -210.6, 15.2)
    amp = pm_amplitude(PM_CN0_DB)
    settings, signals, expect = {}, {}, []
    for c, (tones, carrier) in enumerate(zip(sets, carriers)):
        settings.update(pm_settings(c, tones, 5))
        signals[c] = [(carrier, amp, 0.3 + c,
                       [(f, index, 1.1 * i + 0.5 * c) for i, (f, index) in enumerate(tones)])]
        expect.append([c, carrier, 0.0])
    return settings, signals, PM_NOISE, 17 * LOOK_CYCLES + 1_500_000, [], expect


# Channels 0 and 1 look from the nominal at carriers on the search edge and
# recentre. Channels 2 and 3 look at the same carriers from a centre on the
# lower 100 kHz line and on the carrier, as after such a recentre, and detect.
# On channel 3 a 100 kHz line is the first peak, which leaves two positions in
# the band, so it recentres on that line and the bench follows.
PM_EDGE_CARRIERS = ((0, PM_EDGE_BINS, None), (1, -PM_EDGE_BINS, None),
                    (2, PM_EDGE_BINS, -PM_HZ[100]), (3, -PM_EDGE_BINS, 0.0))
PM_EDGE_TONES = (((PM_HZ[100], 1.4), (PM_HZ[200], 1.0)), ((PM_HZ[100], 1.0), (PM_HZ[200], 1.0)),
                 ((PM_HZ[100], 1.4), (PM_HZ[200], 1.0)), ((PM_HZ[100], 1.4), (PM_HZ[200], 1.0)))
PM_RECENTRE = {"pm_edge": [(c, carrier, PM_EDGE_TONES[c])
                           for c, carrier, line in PM_EDGE_CARRIERS if line is None]}


def case_pm_edge(rng):
    """Carriers at +-250 kHz from the nominal with tones of 100 and 200 kHz,
    1.0 and 1.0 rad on channel 1, 1.4 and 1.0 rad on the others."""
    amp = pm_amplitude(PM_CN0_DB)
    settings, signals, expect = {}, {}, []
    for c, carrier, line in PM_EDGE_CARRIERS:
        tones = PM_EDGE_TONES[c]
        centre = 0 if line is None else int(round(carrier + line))
        settings.update(pm_settings(c, tones, 5, wrap40(centre << 22)))
        settings[f"c{c}_search_bins"] = 1405
        if c == 3:
            settings.update(c3_follow=1, c3_looks=6)
        signals[c] = [(carrier - centre, amp, 0.7 * c,
                       [(f, index, 0.8 * i + c) for i, (f, index) in enumerate(tones)])]
        if line is not None:
            expect.append([c, carrier, 0.0])
    return settings, signals, PM_NOISE, 22 * LOOK_CYCLES + 1_500_000, [], expect


CASES.update({"pm_first14": case_pm_first14, "pm_first18": case_pm_first18,
              "pm_harmonic": case_pm_harmonic, "pm_edge": case_pm_edge})


def check_pm_case(directory):
    """check_case, and for looks from the nominal at an edge carrier, every
    recentre on the carrier or one of its first-order lines."""
    chk = check_case(directory)
    params = dsp.read_params(directory)
    results = _rows(Path(directory) / "result_out.txt", 7)
    for c, carrier, tones in PM_RECENTRE.get(params["case"], []):
        lines = [carrier] + [carrier + sign * f for f, _ in tones for sign in (1, -1)]
        mine = [r for r in results if int(r[1]) == c]
        recentres = [r for r in mine if int(r[2]) == ACQ_RECENTRE]
        chk.above(f"channel {c} recentres", len(recentres), 1)
        chk.equal(f"channel {c} detections from the nominal",
                  sum(1 for r in mine if int(r[2]) == ACQ_DETECT), 0)
        for r in recentres:
            seen = dsp.to_signed(int(r[3]), 48) / BIN_FREQ
            chk.below(f"channel {c} recentre at cycle {int(r[0])}: error against the nearest "
                      f"first-order line of the carrier at {carrier:.2f} bins",
                      min(abs(seen - line) for line in lines), 1.0)
    return chk


def main():
    parser = argparse.ArgumentParser(prog="tgmodel.acq")
    sub = parser.add_subparsers(dest="command", required=True)
    dump = sub.add_parser("dump", help="bin, then per frame I, Q, X.re, X.im, then P")
    dump.add_argument("--dir", required=True)
    dump.add_argument("--result", type=int, required=True)
    dump.add_argument("--out", required=True)
    vec = sub.add_parser("vectors")
    vec.add_argument("--case", required=True, choices=sorted(CASES))
    vec.add_argument("--out", required=True)
    vec.add_argument("--seed", type=int, default=1)
    chk = sub.add_parser("check")
    chk.add_argument("--dir", required=True)
    stats = sub.add_parser("stats", help="per-look detection and false-candidate rates")
    stats.add_argument("--trials", type=int, default=200)
    stats.add_argument("--seed", type=int, default=5)
    opts = parser.parse_args()
    if opts.command == "stats":
        stats_table(opts.trials, opts.seed)
    elif opts.command == "vectors":
        write_case(opts.case, opts.out, opts.seed)
    elif opts.command == "dump":
        dump_look(opts.dir, opts.result, opts.out)
    else:
        dsp.exit_with(check_case(opts.dir))


if __name__ == "__main__":
    main()


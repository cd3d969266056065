# -----------------------------------------------------------------------------
# chan.py : tg_chan model, vectors and checks
# -----------------------------------------------------------------------------

import argparse
from pathlib import Path

import numpy as np

from tgmodel import dsp

# =============================================================================
# Constants of the channel unit
# =============================================================================

FRONT_LAT = 15                     # L_F, default of tg_chan
CS_LAT = FRONT_LAT + 28            # L_CS
ACQ_LAT = 53
LOOP_LAT = 24
EPOCH_LAT = 3
CS_DEFINED = 128
ACQ_DEFINED = 6144
LOOP_DEFINED = 4096
CS_GROUP_DELAY = 52
LOOP_GROUP_DELAY = 1008
ACQ_GROUP_DELAY = 2256
SINCOS_TOLERANCE = 3               # LSB per part, model sine table against tg_sincos

# Cycle 0 is taken as the cycle that begins at the first clock edge with the
# reset released, so the bench releases the reset one cycle before cycle 0.
RELEASE_LEAD = 1

CIC_TAPS = (1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1)
FIR_TAPS = (1533, 376, -9785, -3991, 41028, 72750, 41028, -3991, -9785, 376, 1533)
LOOP_TAPS = tuple(range(1, 65)) + tuple(range(63, 0, -1))


def _halfband(half, size):
    taps = [0] * (4 * size - 1)
    for i, value in enumerate(half):
        taps[2 * i] = value
        taps[4 * size - 2 - 2 * i] = value
    taps[2 * size - 1] = 65536
    return taps


HB_STAGES = (
    _halfband((-4481, 37226), 2),
    _halfband((-376, 2385, -9088, 39842), 4),
    _halfband((-55, 87, -153, 247, -379, 556, -792, 1101, -1505, 2035, -2747, 3742,
               -5240, 7817, -13585, 41613), 16),
)

POWER_X1, POWER_X2, POWER_X4 = 0, 1, 2


def lane_offset(chan):
    """s_c, the NCO step cycle of a channel inside its lane."""
    return chan & 1


def nco_word(freq_hz):
    return int(round(freq_hz / dsp.R_BB * 2.0 ** 40))


# =============================================================================
# Floating-point responses
# =============================================================================


def channel_response(freq):
    """CIC and FIR response at a channel-stream offset (Hz), DC gain 1."""
    freq = np.atleast_1d(np.asarray(freq, dtype=float))
    cic = np.array(CIC_TAPS, dtype=float) / 256.0
    fir = np.array(FIR_TAPS, dtype=float) / 2.0 ** 17
    k = np.arange(len(cic))
    i = np.arange(len(fir))
    h_cic = np.exp(-2j * np.pi * np.outer(freq, 2 * k) / dsp.FS) @ cic
    h_fir = np.exp(-2j * np.pi * np.outer(freq, 8 * i) / dsp.FS) @ fir
    return h_cic * h_fir


# =============================================================================
# Bit-exact datapath
# =============================================================================


def sat(x, width):
    return dsp.saturate(x, width)


def sincos(phase40):
    """Sine and cosine of the 18-bit truncated phase, amplitude 32767."""
    p18 = (np.asarray(phase40, dtype=np.int64) >> 22) & ((1 << 18) - 1)
    angle = 2 * np.pi * p18 / 2.0 ** 18
    return (np.round(32767 * np.cos(angle)).astype(np.int64),
            np.round(32767 * np.sin(angle)).astype(np.int64))


def nco_accumulator(count, chan, updates, disabled):
    """Unbounded accumulator A(n) for the first count even samples.

    updates holds (cycle, word) in segment cycles, disabled the segment cycles
    in which the channel enable is low. P = A mod 2^40 and {N, P[39:24]} is
    (A >> 24) mod 2^48.
    """
    events = sorted([(t, 0, 0) for t in disabled]
                    + [(t, 1, w) for t, w in updates if t not in disabled])
    acc = np.zeros(count, dtype=object)
    total = 0
    word = 0
    k = 0
    for j in range(count):
        step_cycle = 2 * j + FRONT_LAT + 1 + lane_offset(chan)
        # a clear in the step cycle itself is applied after the step
        while k < len(events) and events[k][0] < step_cycle:
            _, kind, value = events[k]
            if kind:
                word = value
            else:
                total = 0
                word = 0
            k += 1
        acc[j] = total
        total += word
    return acc


def mix(bb, acc):
    """Complex mixer of 3.2.3 on R_BB samples (columns re, im)."""
    phase = np.array([int(a) % (1 << 40) for a in acc], dtype=np.int64)
    c, s = sincos(phase)
    a = bb[:, 0].astype(np.int64)
    b = bb[:, 1].astype(np.int64)
    re = (a * c + b * s + (1 << 14)) >> 15
    im = (b * c - a * s + (1 << 14)) >> 15
    return re, im


def channel_filter(m_re, m_im):
    """CIC and FIR, input at every even index, output at every index mod 16."""
    out = []
    for m in (m_re, m_im):
        v = np.convolve(m, np.array(CIC_TAPS, dtype=np.int64))[:len(m)]
        u = (v[::4] + 128) >> 8                        # n mod 8 = 0
        acc = np.convolve(u, np.array(FIR_TAPS, dtype=np.int64))[:len(u)]
        out.append(sat((acc[::2] + (1 << 16)) >> 17, 16))   # n mod 16 = 0
    return out[0], out[1]


def power_law(re, im, law):
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if law not in (POWER_X2, POWER_X4):
        return re, im
    y_re = (re + im) * (re - im)
    y_im = 2 * re * im
    if law == POWER_X2:
        return sat((y_re + (1 << 11)) >> 12, 16), sat((y_im + (1 << 11)) >> 12, 16)
    w_re = sat((y_re + (1 << 14)) >> 15, 17)
    w_im = sat((y_im + (1 << 14)) >> 15, 17)
    z_re = (w_re + w_im) * (w_re - w_im)
    z_im = 2 * w_re * w_im
    return sat((z_re + (1 << 7)) >> 8, 16), sat((z_im + (1 << 7)) >> 8, 16)


def acq_branch(re, im):
    """Three half-band stages on R_CH samples, output every eighth input."""
    out = []
    for x in (re, im):
        s = np.asarray(x, dtype=np.int64)
        for taps in HB_STAGES:
            acc = np.convolve(s, np.array(taps, dtype=np.int64))[:len(s)]
            s = sat((acc[::2] + (1 << 16)) >> 17, 16)
        out.append(s)
    return out[0], out[1]


def loop_branch(re, im):
    """Loop CIC on R_CH samples, every input sample's output."""
    taps = np.array(LOOP_TAPS, dtype=np.int64)
    out = []
    for x in (re, im):
        v = np.convolve(np.asarray(x, dtype=np.int64), taps)[:len(x)]
        out.append((v + 512) >> 10)
    return out[0], out[1]


# =============================================================================
# Segment model
# =============================================================================


def segment_schedule(schedule, origin, end):
    """NCO updates, soft-reset cycles and epochs of one segment, in its cycles."""
    updates = {c: [] for c in range(dsp.NUM_CHAN)}
    disabled = {c: [] for c in range(dsp.NUM_CHAN)}
    epochs = []
    enable = {c: 0 for c in range(dsp.NUM_CHAN)}
    changes = sorted((int(t), name, int(v)) for t, name, v in schedule)
    for c in range(dsp.NUM_CHAN):
        level = 0
        points = [(t, v) for t, name, v in changes if name == f"enable{c}"]
        times = [origin] + [t for t, _ in points if origin < t < end] + [end]
        for k in range(len(times) - 1):
            level = 0
            for t, v in points:
                if t <= times[k]:
                    level = v
            if not level:
                disabled[c].extend(range(times[k] - origin, times[k + 1] - origin))
        enable[c] = level
    for t, name, v in changes:
        if not origin <= t < end:
            continue
        if name.startswith("nco"):
            updates[int(name[3:])].append((t - origin, v))
        elif name == "epoch":
            epochs.append(t - origin)
    return updates, disabled, epochs


def bb_segment(bb_lines, origin, count):
    """R_BB samples of a segment by index, zero before the first line."""
    out = np.zeros((count, 2), dtype=np.int64)
    for j in range(count):
        line = j + origin // 2
        if 0 <= line < len(bb_lines):
            out[j] = bb_lines[line]
    return out


def run_segment(bb_lines, schedule, origin, end):
    """Expected channel stream and epoch phases of one segment."""
    length = end - origin
    count = (length - FRONT_LAT) // 2 + 64
    bb = bb_segment(bb_lines, origin, count)
    updates, disabled, epochs = segment_schedule(schedule, origin, end)
    cs = {}
    acc_all = {}
    for c in range(dsp.NUM_CHAN):
        acc = nco_accumulator(count, c, updates[c], set(disabled[c]))
        acc_all[c] = acc
        m_re, m_im = mix(bb, acc)
        cs[c] = channel_filter(m_re, m_im)
    rows = []
    for c in range(dsp.NUM_CHAN):
        re, im = cs[c]
        for r in range(len(re)):
            n = 16 * r
            cycle = origin + n + CS_LAT + 4 * c
            if cycle >= end or n < CS_DEFINED:
                continue
            rows.append((cycle, c, int(n in epochs), int(re[r]), int(im[r])))
    rows.sort()
    snaps = []
    for e in epochs:
        cycle = origin + e + FRONT_LAT + EPOCH_LAT
        if cycle < end and e // 2 < count:
            snaps.append((cycle, *[int(acc_all[c][e // 2] >> 24) % (1 << 48)
                                   for c in range(dsp.NUM_CHAN)]))
    return rows, snaps, acc_all


def segments_of(schedule, cycles):
    resets = sorted((int(t), int(v)) for t, name, v in schedule if name == "reset")
    segments = []
    origin = 0
    for t, v in resets:
        if v:
            segments.append((origin, t))
        else:
            origin = t
    segments.append((origin, cycles))
    return segments


# =============================================================================
# Stimulus
# =============================================================================

MIX_NCO = (-7.0e6, -1.2e6, 3.3e6, 9.0e6)
MIX_OFFSET = (0.31e6, -0.55e6, 0.8e6, -0.12e6)
MIX_ALIAS_TONE = -12.6e6


def _bb_tones(tones, count, rng, noise=2.0):
    n = 2 * np.arange(count)
    z = np.zeros(count, dtype=complex)
    for freq, amp, phase in tones:
        z += amp * np.exp(1j * (2 * np.pi * freq / dsp.FS * n + phase))
    z += rng.normal(0, noise, count) + 1j * rng.normal(0, noise, count)
    return np.column_stack([np.clip(np.round(z.real), -32768, 32767),
                            np.clip(np.round(z.imag), -32768, 32767)]).astype(np.int64)


def case_mix(rng, cycles=96000):
    tones = [(f + d, 4000.0, rng.uniform(0, 2 * np.pi)) for f, d in zip(MIX_NCO, MIX_OFFSET)]
    tones.append((MIX_ALIAS_TONE, 8000.0, rng.uniform(0, 2 * np.pi)))
    bb = _bb_tones(tones, cycles // 2, rng)
    schedule = [(0, f"enable{c}", 1) for c in range(4)]
    schedule += [(2 + c, f"nco{c}", nco_word(f)) for c, f in enumerate(MIX_NCO)]
    return bb, schedule, {"tones": [list(t) for t in tones]}


def case_nco(rng, cycles=120000):
    tones = [(1.0e6, 9000.0, 0.3), (-10.2e6, 6000.0, 1.1)]
    bb = _bb_tones(tones, cycles // 2, rng)
    schedule = [(0, f"enable{c}", 1) for c in range(4)]
    schedule += [(3, "nco0", nco_word(1.0e6)), (4, "nco1", nco_word(0.9e6)),
                 (5, "nco2", nco_word(1.25e6)), (6, "nco3", nco_word(-10.2e6))]
    t = 2000
    while t < cycles - 2000:
        c = int(rng.integers(0, 4))
        base = -10.2e6 if c == 3 else 1.0e6
        schedule.append((t, f"nco{c}", nco_word(base + rng.uniform(-300e3, 300e3))))
        t += int(rng.integers(150, 4000))
    schedule += [(40000, "enable2", 0), (40100, "enable2", 1),
                 (40200, "nco2", nco_word(1.1e6))]
    for e in (1600, 30000, 40096, 64000, 100000, 100016):
        schedule.append((e, "epoch", 1))
    return bb, _distinct(schedule), {"tones": [list(t) for t in tones]}


def case_branch(rng, cycles=200000):
    tones = [(-2.0e6 + 30e3, 8000.0, 0.5), (1.0e6 - 41e3, 7000.0, 2.0),
             (5.0e6 + 17e3, 6000.0, -1.0), (-6.0e6 - 25e3, 5000.0, 1.4)]
    bb = _bb_tones(tones, cycles // 2, rng, noise=20.0)
    schedule = [(0, f"enable{c}", 1) for c in range(4)]
    schedule += [(2, "nco0", nco_word(-2.0e6)), (3, "nco1", nco_word(1.0e6)),
                 (4, "nco2", nco_word(5.0e6)), (5, "nco3", nco_word(-6.0e6))]
    schedule += [(0, "power0", POWER_X1), (0, "power1", POWER_X2), (0, "power2", POWER_X4),
                 (0, "power3", POWER_X1)]
    return bb, schedule, {"tones": [list(t) for t in tones]}


FILTER_OFFSETS = (0.0, 0.5e6, 1.0e6, -1.0e6, 1.5e6, -2.0e6, 5.0e6, -4.9e6)
FILTER_SEGMENT = 8192          # R_BB samples per tone
FILTER_NCO = (0.0, 0.25e6, -3.0e6, 7.5e6)


def case_filter(rng, cycles=2 * FILTER_SEGMENT * len(FILTER_OFFSETS) + 64):
    """One tone per segment at a set offset from every channel's NCO."""
    count = cycles // 2
    n = 2 * np.arange(count)
    z = np.zeros(count, dtype=complex)
    phases = rng.uniform(0, 2 * np.pi, len(FILTER_OFFSETS))
    for i, (offset, phase) in enumerate(zip(FILTER_OFFSETS, phases)):
        seg = slice(i * FILTER_SEGMENT, (i + 1) * FILTER_SEGMENT)
        for c, f_nco in enumerate(FILTER_NCO):
            z[seg] += 3000.0 * np.exp(1j * (2 * np.pi * (f_nco + offset) / dsp.FS * n[seg]
                                            + phase + c))
    z += rng.normal(0, 1.0, count) + 1j * rng.normal(0, 1.0, count)
    bb = np.column_stack([np.round(z.real), np.round(z.imag)]).astype(np.int64)
    schedule = [(0, f"enable{c}", 1) for c in range(4)]
    schedule += [(2 + c, f"nco{c}", nco_word(f)) for c, f in enumerate(FILTER_NCO)]
    return bb, schedule, {"phases": phases.tolist()}


def case_reset(rng, cycles=60000):
    bb, schedule, meta = case_mix(rng, cycles)
    schedule += [(23001, "reset", 1), (23040, "reset", 0)]
    schedule += [(23040 + c, f"nco{c}", nco_word(f + 50e3)) for c, f in enumerate(MIX_NCO)]
    schedule += [(30000, "epoch", 1), (23040 + 160, "epoch", 1)]
    return bb, _distinct(schedule), meta


def _distinct(schedule):
    """Move NCO updates so that no two share a cycle."""
    used = set()
    out = []
    for t, name, v in sorted(schedule, key=lambda e: e[0]):
        if name.startswith("nco"):
            while t in used:
                t += 1
            used.add(t)
        out.append((t, name, v))
    return out


# =============================================================================
# Signal levels from the ADC port
# =============================================================================

LEVEL_STAGES = ("adc", "bb", "cs", "acq", "acq_x2", "acq_x4", "loop")
LEVEL_FULL_SCALE = {"adc": 8192, "bb": 32768, "cs": 32768, "acq": 32768, "acq_x2": 32768,
                    "acq_x4": 32768, "loop": 1 << 17}
LEVEL_SKIP = {"adc": 4096, "bb": 2048, "cs": 256, "acq": 64, "acq_x2": 64, "acq_x4": 64,
              "loop": 8}


def _float_stages(x, centres, word):
    """The same chain without rounding, on the clipped but unrounded input."""
    from tgmodel import front
    n = np.arange(len(x))
    y_re = np.where(n % 4 == 0, x, np.where(n % 4 == 2, -x, 0.0))
    y_im = np.where(n % 4 == 1, -x, np.where(n % 4 == 3, x, 0.0))
    q = np.zeros(len(centres))
    for i, c in enumerate(front.HALFBAND_ODD):
        q += c * (y_im[centres - (2 * i + 1)] + y_im[centres + (2 * i + 1)])
    bb = 2 * y_re[centres] + 1j * q / 2.0 ** 16
    acc = np.arange(len(centres), dtype=np.int64) * word
    m = bb * np.exp(-2j * np.pi * (acc % (1 << 40)) / 2.0 ** 40)
    v = np.convolve(m, np.array(CIC_TAPS) / 256.0)[:len(m)][::4]
    cs = np.convolve(v, np.array(FIR_TAPS) / 2.0 ** 17)[:len(v)][::2]
    out = {"bb": bb, "cs": cs}
    for name, gain, power in (("acq", 1.0, 1), ("acq_x2", 8.0, 2), ("acq_x4", 128.0, 4)):
        z = (cs / 32768.0) ** power * gain * 32768.0
        for taps in HB_STAGES:
            z = np.convolve(z, np.array(taps) / 2.0 ** 17)[:len(z)][::2]
        out[name] = z
    out["loop"] = np.convolve(cs, np.array(LOOP_TAPS) / 1024.0)[:len(cs)][::64]
    return out


def level_chain(x):
    """Bit-exact and unrounded outputs of every stage for ADC input x (codes, real)."""
    from tgmodel import front
    clipped = np.clip(x, -8192, 8191)
    codes = np.floor(clipped + 0.5).astype(np.int64)
    centres, re, im = front.baseband(codes)
    word = nco_word(NOMINAL_LEVEL_HZ)
    acc = np.arange(len(centres), dtype=np.int64) * word
    m_re, m_im = mix(np.column_stack([re, im]), acc)
    cs_re, cs_im = channel_filter(m_re, m_im)
    exact = {"adc": codes.astype(float), "bb": re + 1j * im, "cs": cs_re + 1j * cs_im}
    for name, law in (("acq", POWER_X1), ("acq_x2", POWER_X2), ("acq_x4", POWER_X4)):
        a_re, a_im = acq_branch(*power_law(cs_re, cs_im, law))
        exact[name] = a_re + 1j * a_im
    l_re, l_im = loop_branch(cs_re, cs_im)
    exact["loop"] = (l_re + 1j * l_im)[::64]
    unrounded = {"adc": clipped, **_float_stages(clipped, centres, word)}
    return exact, unrounded, clipped - x


NOMINAL_LEVEL_HZ = -1.5e6


def levels(total_dbfs, cn0_db, count=1 << 21, seed=1):
    """Level, carrier amplitude and rounding noise against the input noise at
    every stage. The input is Gaussian noise and one unmodulated carrier at
    the channel nominal, with their total power at total_dbfs at the ADC.
    """
    rng = np.random.default_rng(seed)
    total = 2.0 ** 26 * 10.0 ** (total_dbfs / 10.0)
    ratio = 10.0 ** (cn0_db / 10.0) / (dsp.FS / 2.0)
    noise_rms = np.sqrt(total / (1.0 + ratio))
    amplitude = np.sqrt(2.0 * ratio) * noise_rms
    n = np.arange(count)
    carrier = amplitude * np.cos(2 * np.pi * (dsp.IF_CENTRE - NOMINAL_LEVEL_HZ) * n / dsp.FS)
    noise = noise_rms * rng.standard_normal(count)
    noisy, noisy_ref, clip = level_chain(carrier + noise)
    tone, tone_ref, _ = level_chain(carrier)
    rows = {}
    for stage in LEVEL_STAGES:
        k = LEVEL_SKIP[stage]
        total_v = noisy[stage][k:]
        error = (noisy[stage] - noisy_ref[stage])[k:]
        part_rms = np.sqrt(np.mean(np.abs(total_v) ** 2) / (1 if stage == "adc" else 2))
        rows[stage] = {
            "rms": part_rms,
            "headroom_db": 20 * np.log10(LEVEL_FULL_SCALE[stage] / part_rms),
            "carrier": np.max(np.abs(tone[stage][k:])),
            "quant_db": 10 * np.log10(np.mean(np.abs((noisy_ref[stage] - tone_ref[stage])[k:]) ** 2)
                                      / np.mean(np.abs(error) ** 2)),
        }
    rows["adc"]["clip_rate"] = np.mean(clip != 0) * dsp.FS
    rows["adc"]["clip_db"] = 10 * np.log10(np.mean(clip ** 2) / noise_rms ** 2) if np.any(clip) \
        else None
    return rows


CASES = {"filter": (case_filter, 2 * FILTER_SEGMENT * len(FILTER_OFFSETS) + 64),
         "mix": (case_mix, 96000), "nco": (case_nco, 120000), "branch": (case_branch, 200000),
         "reset": (case_reset, 60000)}


def write_case(case, out, seed):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    maker, cycles = CASES[case]
    bb, schedule, meta = maker(rng, cycles)
    dsp.write_samples(out / "bb_in.txt", [bb[:, 0], bb[:, 1]])
    settings = {"cycles": cycles, "bb_start": FRONT_LAT, "release_cycle": -RELEASE_LEAD}
    dsp.write_plusargs(out, settings)
    lines = [f"{t - RELEASE_LEAD if name == 'reset' and not v else t} {name} {int(v)}"
             for t, name, v in sorted(schedule, key=lambda e: e[0])]
    (out / "schedule.txt").write_text("".join(line + "\n" for line in lines))
    dsp.write_params(out, {"case": case, "seed": seed, "settings": settings,
                           "schedule": [list(e) for e in schedule], **meta})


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


def _signed(rows, cols, width):
    rows = rows.copy()
    for col in cols:
        rows[:, col] = [dsp.to_signed(v, width) for v in rows[:, col]]
    return rows


def check_case(directory):
    directory = Path(directory)
    params = dsp.read_params(directory)
    case = params["case"]
    cycles = params["settings"]["cycles"]
    schedule = [tuple(e) for e in params["schedule"]]
    chk = dsp.Checker(f"chan {case}")
    bb_lines = dsp.read_samples(directory / "bb_in.txt", 2)

    cs_seen = _signed(_rows(directory / "cs_out.txt", 5), (3, 4), 16)
    acq_seen = _signed(_rows(directory / "acq_out.txt", 4), (2, 3), 16)
    loop_seen = _signed(_rows(directory / "loop_out.txt", 4), (2, 3), 18)
    epoch_seen = _rows(directory / "epoch_out.txt", 5)
    chk.above("channel-stream samples recorded", len(cs_seen), 1)

    segments = segments_of(schedule, cycles)
    for origin, end in segments:
        rows, snaps, acc = run_segment(bb_lines, schedule, origin, end)
        label = f"segment from cycle {origin}"
        _check_slots(chk, label, cs_seen, origin, end)
        _check_cs(chk, label, cs_seen, rows, origin, end)
        _check_epochs(chk, label, epoch_seen, snaps, origin, end)
        _check_branches(chk, label, cs_seen, acq_seen, loop_seen, schedule, origin, end)
        if case in ("mix", "reset") and origin == 0:
            _check_mix_response(chk, cs_seen, params, acc)
        if case == "branch":
            _check_group_delay(chk, cs_seen, acq_seen, loop_seen, params, acc)
        if case == "filter":
            _check_filter(chk, cs_seen)
    return chk


def _in(rows, origin, end):
    if len(rows) == 0:
        return rows
    return rows[(rows[:, 0] > origin) & (rows[:, 0] < end)]


def _check_slots(chk, label, cs_seen, origin, end):
    """cs_o valid every fourth cycle from L_CS, channel in its slot."""
    seen = _in(cs_seen, origin, end)
    expected_cycles = np.arange(origin + CS_LAT, end, 4)
    chk.equal(f"{label}: cs_o valid cycles", seen[:, 0].tolist() == expected_cycles.tolist(), True)
    chans = ((seen[:, 0] - origin - CS_LAT) // 4) % 4
    chk.equal(f"{label}: cs_o.chan in slot order", bool(np.all(chans == seen[:, 1])), True)


def _check_cs(chk, label, cs_seen, rows, origin, end):
    seen = {(int(r[0]), int(r[1])): r for r in _in(cs_seen, origin, end)}
    worst = 0
    missing = 0
    flags_bad = []
    for cycle, c, epoch, re, im in rows:
        got = seen.get((cycle, c))
        if got is None:
            missing += 1
            continue
        worst = max(worst, abs(int(got[3]) - re), abs(int(got[4]) - im))
        if int(got[2]) != epoch:
            flags_bad.append((cycle, c, int(got[2]), epoch))
    chk.equal(f"{label}: expected channel-stream samples missing", missing, 0)
    chk.below(f"{label}: largest cs_o error against the model (LSB)", worst, SINCOS_TOLERANCE)
    chk.equal(f"{label}: epoch flags (cycle, chan, seen, expected) that differ",
              flags_bad[:4], [])
    flagged = [(int(r[0]), int(r[1])) for r in _in(cs_seen, origin, end) if r[2]]
    expected_flags = [(cycle, c) for cycle, c, e, _, _ in rows if e]
    chk.equal(f"{label}: epoch-flagged samples", flagged, expected_flags)


def _check_epochs(chk, label, epoch_seen, snaps, origin, end):
    seen = [tuple(int(v) for v in r) for r in _in(epoch_seen, origin, end)]
    chk.equal(f"{label}: epoch phase snapshots (cycle, phase 0..3)", seen, snaps)


def _power_at(schedule, chan, cycle):
    law = POWER_X1
    for t, name, v in sorted(schedule):
        if name == f"power{chan}" and t <= cycle:
            law = v
    return law


def _check_branches(chk, label, cs_seen, acq_seen, loop_seen, schedule, origin, end):
    """Branch outputs bit-exact against the branch model fed with cs_o."""
    seen_cs = _in(cs_seen, origin, end)
    acq = _in(acq_seen, origin, end)
    loop = _in(loop_seen, origin, end)
    acq_map = {(int(r[0]), int(r[1])): (int(r[2]), int(r[3])) for r in acq}
    loop_map = {(int(r[0]), int(r[1])): (int(r[2]), int(r[3])) for r in loop}
    bad_acq = []
    bad_loop = []
    count_acq = 0
    count_loop = 0
    for c in range(dsp.NUM_CHAN):
        mine = seen_cs[seen_cs[:, 1] == c]
        n = mine[:, 0] - origin - CS_LAT - 4 * c
        if len(n) == 0 or np.any(np.diff(n) != 16) or n[0] != 0:
            chk.true(f"{label}: channel {c} stream complete for the branch model", False)
            continue
        law = _power_at(schedule, c, origin)
        p_re, p_im = power_law(mine[:, 3], mine[:, 4], law)
        a_re, a_im = acq_branch(p_re, p_im)
        for r in range(len(a_re)):
            idx = 128 * r
            cycle = origin + idx + CS_LAT + ACQ_LAT + 32 * c
            if idx < ACQ_DEFINED or cycle >= end - 4:
                continue
            count_acq += 1
            got = acq_map.get((cycle, c))
            if got != (int(a_re[r]), int(a_im[r])):
                bad_acq.append((cycle, c, got, (int(a_re[r]), int(a_im[r]))))
        l_re, l_im = loop_branch(mine[:, 3], mine[:, 4])
        for r in range(len(l_re)):
            idx = 16 * r
            if idx % 1024 != 256 * c or idx < LOOP_DEFINED:
                continue
            cycle = origin + idx + CS_LAT + LOOP_LAT
            if cycle >= end - 4:
                continue
            count_loop += 1
            got = loop_map.get((cycle, c))
            if got != (int(l_re[r]), int(l_im[r])):
                bad_loop.append((cycle, c, got, (int(l_re[r]), int(l_im[r]))))
    chk.above(f"{label}: acquisition samples compared", count_acq, 1)
    chk.equal(f"{label}: acquisition samples that differ (cycle, chan, seen, expected)",
              bad_acq[:3], [])
    chk.above(f"{label}: loop samples compared", count_loop, 1)
    chk.equal(f"{label}: loop samples that differ (cycle, chan, seen, expected)",
              bad_loop[:3], [])
    late_acq = [int(r[0]) for r in acq if (int(r[0]) - origin - CS_LAT - ACQ_LAT - 32 * int(r[1])) % 128]
    late_loop = [int(r[0]) for r in loop
                 if (int(r[0]) - origin - CS_LAT - LOOP_LAT) % 1024 != 256 * int(r[1])]
    chk.equal(f"{label}: acq_o samples off their cycle", late_acq[:4], [])
    chk.equal(f"{label}: loop_o ticks off their cycle", late_loop[:4], [])


def _stream(seen, chan, lat, origin):
    mine = seen[seen[:, 1] == chan]
    n = mine[:, 0] - origin - lat
    return n, mine[:, 2 if seen.shape[1] == 4 else 3] + 1j * mine[:, 3 if seen.shape[1] == 4 else 4]


def _nco_phase(acc, index):
    """NCO phase in cycles at even ADC indices."""
    return np.array([(int(acc[i // 2]) % (1 << 40)) / 2.0 ** 40 for i in index])


def _check_mix_response(chk, cs_seen, params, acc):
    """Each channel's carrier through the filters, and the alias tone."""
    tones = params["tones"]
    for c in range(dsp.NUM_CHAN):
        n, z = _stream(cs_seen, c, CS_LAT + 4 * c, 0)
        sel = (n >= 2000) & (n < 20000)
        f_rel = MIX_OFFSET[c]
        got = dsp.windowed_tone(z[sel], f_rel, dsp.FS, n[sel])
        expected = tones[c][1] * abs(channel_response([f_rel])[0])
        chk.within(f"channel {c} carrier at {f_rel / 1e6:+.2f} MHz (dB)", dsp.db(abs(got)),
                   dsp.db(expected), 0.02)
        alias = MIX_ALIAS_TONE - MIX_NCO[c]
        folded = (alias + dsp.R_CH / 2) % dsp.R_CH - dsp.R_CH / 2
        if abs(folded) <= 1.0e6:
            got_alias = dsp.windowed_tone(z[sel], folded, dsp.FS, n[sel])
            chk.below(f"channel {c} alias of {alias / 1e6:+.2f} MHz at {folded / 1e6:+.3f} MHz (dB)",
                      dsp.db(abs(got_alias) / tones[-1][1]), -75.0)


def _check_group_delay(chk, cs_seen, acq_seen, loop_seen, params, acc):
    """Carrier phase after each path against the stated group delays."""
    tones = params["tones"]
    for c in (0, 3):
        f_in, amp, phase = tones[c]
        for name, seen, lat, delay in (
                ("channel stream", cs_seen, CS_LAT + 4 * c, CS_GROUP_DELAY),
                ("acquisition branch", acq_seen, CS_LAT + ACQ_LAT + 32 * c,
                 CS_GROUP_DELAY + ACQ_GROUP_DELAY),
                ("loop branch", loop_seen, CS_LAT + LOOP_LAT, CS_GROUP_DELAY + LOOP_GROUP_DELAY)):
            n, z = _stream(seen, c, lat, 0)
            sel = n >= 8192
            if sel.sum() < 16:
                chk.true(f"channel {c} {name} samples for the delay check", False)
                continue
            t = n[sel] - delay
            reference = np.exp(1j * (2 * np.pi * f_in / dsp.FS * t + phase
                                     - 2 * np.pi * _nco_phase(acc[c], t)))
            ratio = z[sel] / reference
            error = float(np.angle(np.mean(ratio)))
            f_rel = f_in - MIX_NCO_BRANCH[c]
            tolerance = 2 * np.pi * abs(f_rel) * 2e-9 + 0.0005
            chk.within(f"channel {c} {name} phase at its group delay (rad)", error, 0.0, tolerance)


MIX_NCO_BRANCH = (-2.0e6, 1.0e6, 5.0e6, -6.0e6)

# figures of the channel filter table, as (offset, response dB, bound dB), the
# passband bound being the stated ripple plus 0.002 dB of fit noise
FILTER_TABLE = {0.0: (0.0, 0.006), 0.5e6: (0.0, 0.006), 1.0e6: (0.0, 0.006),
                -1.0e6: (0.0, 0.006), 1.5e6: (-0.20, 0.01), -2.0e6: (-1.2, 0.05)}


def _check_filter(chk, cs_seen):
    """Gain at each offset against the taps and the filter table."""
    for c in range(dsp.NUM_CHAN):
        n, z = _stream(cs_seen, c, CS_LAT + 4 * c, 0)
        for i, offset in enumerate(FILTER_OFFSETS):
            lo = 2 * i * FILTER_SEGMENT + 400
            hi = 2 * (i + 1) * FILTER_SEGMENT - 400
            sel = (n >= lo) & (n < hi)
            if sel.sum() < 100:
                chk.true(f"channel {c} samples at {offset / 1e6:+.2f} MHz", False)
                continue
            folded = (offset + dsp.R_CH / 2) % dsp.R_CH - dsp.R_CH / 2
            got = abs(dsp.windowed_tone(z[sel], folded, dsp.FS, n[sel])) / 3000.0
            expected = abs(channel_response([offset])[0])
            label = f"channel {c} response at {offset / 1e6:+.2f} MHz (dB)"
            if offset in FILTER_TABLE:
                figure, bound = FILTER_TABLE[offset]
                chk.within(label + " against the table", dsp.db(got), figure, bound)
                chk.within(label + " against the taps", dsp.db(got), dsp.db(expected), 0.01)
            else:
                # the alias lies near 0.4 LSB, so 1 dB is allowed for the fit noise
                chk.below(label + " folded into the passband", dsp.db(got), -77.5 + 1.0)


def main():
    parser = argparse.ArgumentParser(prog="tgmodel.chan")
    sub = parser.add_subparsers(dest="command", required=True)
    vec = sub.add_parser("vectors")
    vec.add_argument("--case", required=True, choices=sorted(CASES))
    vec.add_argument("--out", required=True)
    vec.add_argument("--seed", type=int, default=1)
    chk = sub.add_parser("check")
    chk.add_argument("--dir", required=True)
    lev = sub.add_parser("levels")
    lev.add_argument("--target", type=float, nargs="+", default=[-12.0], help="dBFS")
    lev.add_argument("--cn0", type=float, nargs="+", default=[35.0, 60.0], help="dB-Hz")
    opts = parser.parse_args()
    if opts.command == "vectors":
        write_case(opts.case, opts.out, opts.seed)
    elif opts.command == "levels":
        for target in opts.target:
            for cn0 in opts.cn0:
                rows = levels(target, cn0)
                clip_db = rows["adc"]["clip_db"]
                print(f"{target:.1f} dBFS, {cn0:.1f} dB-Hz, ADC clipping "
                      f"{rows['adc']['clip_rate']:.0f} samples/s, clipping error "
                      + ("none" if clip_db is None else f"{clip_db:.1f} dB against the noise"))
                for stage in LEVEL_STAGES:
                    r = rows[stage]
                    print(f"  {stage:7s} rms {r['rms']:8.1f}  headroom {r['headroom_db']:5.1f} dB"
                          f"  carrier {r['carrier']:8.1f}  noise over rounding {r['quant_db']:5.1f} dB")
    else:
        dsp.exit_with(check_case(opts.dir))


if __name__ == "__main__":
    main()

# -----------------------------------------------------------------------------
# front.py : tg_front model, vectors and checks
# -----------------------------------------------------------------------------

import argparse
from pathlib import Path

import numpy as np

from tgmodel import dsp

# =============================================================================
# Constants of the front end
# =============================================================================

HALFBAND_ODD = (80345, -19678, 6165, -1493, 197)      # taps 1, 3, 5, 7, 9 over 2^18
BB_LATENCY = 15                                        # edge of centre n is n + 15
FIRST_CENTRE = 10
POWER_LAT = 9
DAC_LAT = 18
DAC_RESET = 2048
DAC_MAX = (1 << dsp.DAC_W) - 1
POWER_NONE = -32768
BURST_GAP = 16
LOG_TABLE = (
    11, 34, 57, 79, 100, 122, 143, 164, 184, 204, 224, 244, 264, 283, 302, 320,
    339, 357, 375, 393, 411, 428, 445, 462, 479, 495, 512, 528, 544, 560, 576, 591,
    607, 622, 637, 652, 667, 681, 696, 710, 724, 738, 752, 766, 780, 793, 807, 820,
    833, 846, 859, 872, 885, 898, 910, 922, 935, 947, 959, 971, 983, 995, 1007, 1018)

CFG_FIELDS = ("agc_enable", "agc_hold", "agc_manual", "agc_target", "agc_gain",
              "agc_step_limit", "agc_block_log2", "agc_or_limit")


def halfband_taps():
    """Floating-point half-band taps h[-9..9] with DC gain 1."""
    taps = np.zeros(19)
    taps[9] = 0.5
    for i, c in enumerate(HALFBAND_ODD):
        taps[9 - (2 * i + 1)] = taps[9 + (2 * i + 1)] = c / 2.0 ** 18
    return taps


def halfband_response(freq):
    """Response of h at baseband frequency freq (Hz, at fs), DC gain 1."""
    k = np.arange(-9, 10)
    return np.sum(halfband_taps() * np.exp(-2j * np.pi * np.outer(freq, k) / dsp.FS), axis=1)


# =============================================================================
# Bit-exact datapath
# =============================================================================


def quadrature(x):
    """Exact fs/4 conversion, returns integer (re, im) of y[n]."""
    x = np.asarray(x, dtype=np.int64)
    phase = np.arange(len(x)) % 4
    re = np.where(phase == 0, x, np.where(phase == 2, -x, 0))
    im = np.where(phase == 1, -x, np.where(phase == 3, x, 0))
    return re, im


def baseband(x):
    """Half-band output for every even centre n >= 10 whose window is in x."""
    re_y, im_y = quadrature(x)
    centres = np.arange(FIRST_CENTRE, len(x) - 9, 2)
    acc = np.zeros(len(centres), dtype=np.int64)
    for i, c in enumerate(HALFBAND_ODD):
        d = 2 * i + 1
        acc += c * (im_y[centres - d] + im_y[centres + d])
    q = (acc + (1 << 15)) >> 16
    return centres, 2 * re_y[centres], q


def power_db(block_sum, k):
    """Block power in dBFS Q8.8 from the sum of squares of 2^k samples."""
    s = int(block_sum)
    if s == 0:
        return POWER_NONE
    e = s.bit_length() - 1
    f = ((s << 6) >> e) - 64 if e >= 6 else ((s << (6 - e)) - 64)
    level = 1024 * (e - k - 26) + LOG_TABLE[f]
    value = (level * 24660 + (1 << 14)) >> 15
    return max(-32768, min(32767, value))


def agc_step(power, word, cfg):
    """One AGC update, cfg holding the fields read for this block."""
    err = cfg["agc_target"] - power
    e4 = (err * 52429 + (1 << 15)) >> 16
    step = (e4 * cfg["agc_gain"] + (1 << 9)) >> 10
    limit = cfg["agc_step_limit"]
    step = max(-limit, min(limit, step))
    if cfg["or_count"] > cfg["agc_or_limit"]:
        step = -limit
    if cfg["agc_hold"]:
        return word
    return max(0, min(DAC_MAX, word + step))


# =============================================================================
# Configuration timeline
# =============================================================================


class Timeline:
    """Configuration value of each field at every edge, from the schedule."""

    def __init__(self, settings, schedule):
        self.initial = {name: int(settings.get(name, 0)) for name in CFG_FIELDS}
        self.changes = {name: [] for name in CFG_FIELDS}
        for cycle, name, value in schedule:
            if name in self.changes:
                self.changes[name].append((cycle, value))

    def at(self, name, cycle):
        """Value sampled at the edge ending the given bench cycle."""
        value = self.initial[name]
        for when, new in self.changes[name]:
            if when <= cycle:
                value = new
        return _signed_field(name, value)


def _signed_field(name, value):
    if name == "agc_target":
        return dsp.to_signed(value, 16)
    return int(value)


# =============================================================================
# Segment model
# =============================================================================
# A segment runs from one reset release to the next reset. Bench cycle c is
# the ADC edge c - origin of the segment, and a register that changes at edge e
# is first seen by the bench recorder in cycle origin + e + 1.


def run_segment(x, over, origin, end, timeline):
    """Expected change lists of every output for one segment."""
    n = len(x)
    out = {"bb": [], "dac": [], "power": [], "clip_samples": [], "clip_bursts": []}

    centres, re, im = baseband(x)
    for c, a, b in zip(centres, re, im):
        seen = origin + c + BB_LATENCY + 1
        if seen < end:
            out["bb"].append((seen, int(a), int(b)))

    # agc word, with the manual word followed while the loop is off
    word = DAC_RESET
    dac_events = [(origin, DAC_RESET)]
    start = 0
    squares = x.astype(np.int64) ** 2
    block_ends = []
    while True:
        k = min(20, max(8, timeline.at("agc_block_log2", origin + start + 3)))
        stop = start + (1 << k)
        if stop > n:
            break
        block_ends.append((start, stop - 1, k))
        start = stop

    # manual word while the loop is off
    manual_points = sorted(c for c in {origin} | {c for c, _ in timeline.changes["agc_manual"]}
                           | {c for c, _ in timeline.changes["agc_enable"]} if c >= origin)
    pending_updates = []
    for first, last, k in block_ends:
        block_sum = int(squares[first:last + 1].sum())
        power = power_db(block_sum, k)
        seen_power = origin + last + POWER_LAT + 1
        if seen_power < end:
            out["power"].append((seen_power, power))
        cfg = {
            "agc_target": timeline.at("agc_target", origin + last + 10),
            "agc_gain": timeline.at("agc_gain", origin + last + 14),
            "agc_step_limit": timeline.at("agc_step_limit", origin + last + 17),
            "agc_hold": timeline.at("agc_hold", origin + last + 18),
            "agc_or_limit": timeline.at("agc_or_limit", origin + last + 3),
            "or_count": int(over[first:last + 1].sum()),
        }
        enable = timeline.at("agc_enable", origin + last + 18)
        pending_updates.append((origin + last + DAC_LAT, enable, power, cfg))
    out["power"] = _changes([(origin, POWER_NONE)] + out["power"])

    # merge manual tracking and loop updates in edge order
    events = [(c, "manual") for c in manual_points] + [(u[0], "update", u) for u in pending_updates]
    events.sort(key=lambda item: (item[0], 0 if item[1] == "manual" else 1))
    for item in events:
        cycle = item[0]
        if cycle >= end:
            break
        enable = timeline.at("agc_enable", cycle)
        if item[1] == "manual":
            if not enable:
                word = timeline.at("agc_manual", cycle)
                dac_events.append((cycle + 1, word))
            continue
        _, update_enable, power, cfg = item[2]
        if update_enable:
            word = agc_step(power, word, cfg)
            dac_events.append((cycle + 1, word))
    out["dac"] = _changes([(c, w) for c, w in dac_events if c < end])

    # clip counters
    count = 0
    bursts = 0
    clean = None
    samples_events = []
    burst_events = []
    for i in range(n):
        seen = origin + i + 2
        if seen >= end:
            break
        if over[i]:
            count = min(count + 1, (1 << 32) - 1)
            samples_events.append((seen, count))
            if clean is None or clean >= BURST_GAP:
                bursts = min(bursts + 1, 65535)
                burst_events.append((seen, bursts))
            clean = 0
        elif clean is not None:
            clean += 1
    out["clip_samples"] = samples_events
    out["clip_bursts"] = burst_events
    return out


def _changes(events):
    """Keep only the entries that change the value, last write in a cycle wins."""
    by_cycle = {}
    for cycle, value in events:
        by_cycle[cycle] = value
    result = []
    last = None
    for cycle in sorted(by_cycle):
        if by_cycle[cycle] != last:
            result.append((cycle, by_cycle[cycle]))
            last = by_cycle[cycle]
    return result


def expected_run(adc, settings, schedule):
    """Expected outputs of a whole run, split at every reset in the schedule."""
    cycles = int(settings["cycles"])
    timeline = Timeline(settings, schedule)
    resets = [(c, v) for c, name, v in schedule if name == "reset"]
    segments = []
    origin = 0
    for cycle, value in resets:
        if value:
            segments.append((origin, cycle))
        else:
            origin = cycle
    segments.append((origin, cycles))
    merged = {"bb": [], "dac": [], "power": [], "clip_samples": [], "clip_bursts": []}
    for origin, end in segments:
        x = adc[origin:end, 0] if end <= len(adc) else adc[origin:, 0]
        over = adc[origin:end, 1] if end <= len(adc) else adc[origin:, 1]
        part = run_segment(x, over, origin, end, timeline)
        for key in merged:
            merged[key].extend(part[key])
    return merged, segments


# =============================================================================
# Stimulus
# =============================================================================


def if_tone(freq_bb, amplitude, count, phase=0.0):
    """ADC codes of an IF carrier at 70 MHz - freq_bb."""
    n = np.arange(count)
    f_if = dsp.IF_CENTRE - freq_bb
    return amplitude * np.cos(2 * np.pi * f_if / dsp.FS * n + phase)


def to_adc(volts):
    """Clipping 14-bit ADC with overrange on every clipped sample."""
    code = dsp.round_half_up(volts)
    over = (code > 8191) | (code < -8192)
    return dsp.saturate(code, 14), over.astype(np.int64)


FILTER_TONES = (0.0, 1.25e6, -2.5e6, 4.0e6, -6.0e6, 8.0e6, -9.5e6, 10.0e6, -10.0e6,
                15.0e6, -20.0e6, 30.0e6, -40.0e6, 44.0e6)
SEGMENT = 4096


def case_filter(rng):
    """One IF tone per segment, across the band and into the alias band."""
    parts = []
    phases = rng.uniform(0, 2 * np.pi, len(FILTER_TONES))
    for f, phase in zip(FILTER_TONES, phases):
        parts.append(if_tone(f, 7000.0, SEGMENT, phase=phase))
    x = np.concatenate(parts)
    x = x + rng.normal(0.0, 0.3, len(x))
    code, over = to_adc(x)
    settings = {"cycles": len(code) - 16, "agc_enable": 0, "agc_manual": 1234,
                "agc_block_log2": 10, "agc_target": _q88(-16.0)}
    return code, over, settings, [], {"tones": list(FILTER_TONES), "segment": SEGMENT,
                                      "phases": phases.tolist()}


def case_fs4(rng):
    """Several IF carriers at once, each expected at 70 MHz - f_IF."""
    freqs = (3.1e6, -5.7e6, 8.9e6)
    count = 16384
    x = sum(if_tone(f, 2000.0, count, rng.uniform(0, 2 * np.pi)) for f in freqs)
    code, over = to_adc(x + rng.normal(0.0, 0.5, count))
    settings = {"cycles": count - 16, "agc_enable": 0, "agc_manual": 100,
                "agc_block_log2": 12}
    return code, over, settings, [], {"fs4_tones": list(freqs)}


def case_clip(rng):
    """Clipping bursts, overrange-forced AGC steps and the clip counters."""
    count = 1 << 16
    x = if_tone(2.0e6, 3000.0, count, rng.uniform(0, 2 * np.pi))
    code, over = to_adc(x)
    bursts = [(5000, 3), (5010, 5), (5040, 1), (9000, 40), (9055, 2), (20000, 200),
              (20300, 1), (33000, 2000), (50000, 1), (50016, 1), (50033, 1)]
    for start, length in bursts:
        code[start:start + length] = np.where(rng.random(length) < 0.5, 8191, -8192)
        over[start:start + length] = 1
    settings = {"cycles": count - 16, "agc_enable": 1, "agc_manual": 0,
                "agc_block_log2": 12, "agc_target": _q88(-12.0), "agc_gain": 128,
                "agc_step_limit": 40, "agc_or_limit": 10}
    return code, over, settings, [], {}


def case_reset(rng):
    """Reset in mid-traffic, with tones and overrange before and after it."""
    count = 40000
    x = if_tone(-3.3e6, 5000.0, count, rng.uniform(0, 2 * np.pi))
    code, over = to_adc(x + rng.normal(0, 1.0, count))
    code[12000:12100] = 8191
    over[12000:12100] = 1
    code[21010:21020] = -8192
    over[21010:21020] = 1
    settings = {"cycles": count - 16, "agc_enable": 1, "agc_manual": 2000,
                "agc_block_log2": 8, "agc_target": _q88(-6.0), "agc_gain": 200,
                "agc_step_limit": 30, "agc_or_limit": 4}
    schedule = [(15003, "reset", 1), (15020, "reset", 0), (30001, "reset", 1),
                (30002, "reset", 0)]
    return code, over, settings, schedule, {}


def case_config(rng):
    """Block size, loop enable, manual word and target changed in mid-run."""
    count = 200000
    swell = 1 + 0.5 * np.sin(2 * np.pi * np.arange(count) / 60000)
    x = swell * if_tone(4.4e6, 2500.0, count, rng.uniform(0, 2 * np.pi))
    code, over = to_adc(x + rng.normal(0, 3.0, count))
    settings = {"cycles": count - 16, "agc_enable": 1, "agc_manual": 300,
                "agc_block_log2": 10, "agc_target": _q88(-20.0), "agc_gain": 100,
                "agc_step_limit": 20, "agc_or_limit": 0}
    schedule = [(30001, "agc_block_log2", 12), (70000, "agc_enable", 0),
                (80000, "agc_manual", 3500), (90000, "agc_enable", 1),
                (120000, "agc_target", _q88(-9.5)), (150000, "agc_block_log2", 5),
                (180000, "agc_block_log2", 25)]
    return code, over, settings, schedule, {}


def _q88(value_db):
    return int(round(value_db * 256)) & 0xFFFF


# =============================================================================
# Configuration written around its read instants
# =============================================================================
# Each trial block changes one field in the edges from two before to two after
# the instant at which the block's update reads it, and the next block puts
# the field back in mid-block, far from every read. Both directions of each
# change are run. Every block starts with ten overrange samples at full scale,
# so the overrange limit decides whether the step is forced.

FIELD_BASE = {"agc_enable": 1, "agc_hold": 0, "agc_manual": 1500, "agc_target": -14.0,
              "agc_gain": 128, "agc_step_limit": 16, "agc_block_log2": 8, "agc_or_limit": 20}
FIELD_OFFSETS = (-2, -1, 0, 1, 2)
FIELD_BURST = 10
FIELD_NOISE = 260.0

# field, read edge after the block's last sample, two values, other fields
FIELD_TRIALS = (
    ("agc_or_limit", 3, 20, 5, {}),
    ("agc_target", 10, -10.0, -18.0, {"agc_step_limit": 64}),
    ("agc_gain", 14, 128, 32, {"agc_target": -10.0, "agc_step_limit": 200}),
    ("agc_step_limit", 17, 16, 2, {"agc_or_limit": 5}),
    ("agc_hold", 18, 0, 1, {"agc_target": -10.0}),
    ("agc_enable", 18, 1, 0, {"agc_target": -10.0}),
    ("agc_manual", 18, 1500, 1200, {"agc_enable": 0}),
    ("agc_block_log2", 4, 8, 9, {"agc_target": -17.0}),
)


def _field_code(name, value):
    return _q88(value) if name == "agc_target" else int(value)


def field_schedule():
    """Schedule and trial list of the read-instant case, block by block."""
    current = {name: _field_code(name, v) for name, v in FIELD_BASE.items()}
    settings = dict(current)
    schedule = []
    trials = []
    starts = []
    start = 0
    size_log2 = current["agc_block_log2"]

    def write(cycle, name, value):
        schedule.append((cycle, name, value))
        current[name] = value

    # two blocks from reset with the base values
    for _ in range(2):
        starts.append((start, size_log2))
        start += 1 << size_log2

    for direction in (0, 1):
        for name, read, value_a, value_b, others in FIELD_TRIALS:
            first, second = (value_a, value_b) if direction == 0 else (value_b, value_a)
            for offset in FIELD_OFFSETS:
                size = 1 << size_log2
                middle = start + size // 2
                wanted = dict(FIELD_BASE, **others)
                wanted[name] = first
                for field, value in wanted.items():
                    code = _field_code(field, value)
                    if current[field] != code:
                        write(middle, field, code)
                last = start + size - 1
                at = last + read + offset
                write(at, name, _field_code(name, second))
                trials.append({"field": name, "direction": direction, "offset": offset,
                               "block_last": last, "read": last + read, "cycle": at})
                starts.append((start, size_log2))
                start = last + 1
                # the next block's size is read at edge start + 3
                size_log2 = current["agc_block_log2"]
                if name == "agc_block_log2" and at > start + 3:
                    size_log2 = first

    # back to the base values, then two closing blocks
    middle = start + (1 << size_log2) // 2
    for field, value in FIELD_BASE.items():
        code = _field_code(field, value)
        if current[field] != code:
            write(middle, field, code)
    for _ in range(3):
        starts.append((start, size_log2))
        start += 1 << size_log2
        size_log2 = current["agc_block_log2"]
    return settings, sorted(schedule, key=lambda e: e[0]), trials, starts, start


def case_fields(rng):
    """Every AGC field changed at offsets -2 to +2 around its read instant."""
    settings, schedule, trials, starts, count = field_schedule()
    timeline = Timeline(settings, schedule)
    x = rng.normal(0.0, FIELD_NOISE, count)
    code, over = to_adc(x)
    for start, size_log2 in starts:
        if timeline.at("agc_block_log2", start + 3) != size_log2:
            raise ValueError(f"block at {start}: size mismatch with the timeline")
        code[start:start + FIELD_BURST] = 8191
        over[start:start + FIELD_BURST] = 1
    settings["cycles"] = count - 16
    return code, over, settings, schedule, {"trials": trials}


# =============================================================================
# Closed AGC loop through the VGA and ADC model
# =============================================================================
# Both VGAs follow the DAC word, 40 dB each, with their own ripple. The bench
# computes the same model in SystemVerilog and logs every ADC word it drives.

VGA = {"vga_min_cdb": -2000, "vga_span_cdb": 8000, "ripple0_cdb": 30, "ripple1_cdb": 20,
       "ripple0_period": 512, "ripple1_period": 700}


def vga_gain_db(word):
    word = np.asarray(word, dtype=float)
    gain = VGA["vga_min_cdb"] / 100 + VGA["vga_span_cdb"] / 100 * word / DAC_MAX
    gain += VGA["ripple0_cdb"] / 100 * np.sin(2 * np.pi * word / VGA["ripple0_period"])
    gain += VGA["ripple1_cdb"] / 100 * np.sin(2 * np.pi * word / VGA["ripple1_period"])
    return gain


def agc_cases():
    """Closed-loop cases: step response, hold and step limit."""
    base = {"loop": 1, "tone_freq_hz": int(dsp.IF_CENTRE - 1.7e6), "agc_enable": 1,
            "agc_block_log2": 12, "agc_target": _q88(-10.0), "agc_gain": 160,
            "agc_step_limit": 64, "agc_or_limit": 64, "agc_manual": 0}
    base.update(VGA)
    step = dict(base, cycles=140 * 4096, tone_amp_cdb=3000)
    step_sched = [(40 * 4096 + 777, "amp_cdb", 6000), (80 * 4096 + 123, "amp_cdb", 1500)]
    hold = dict(base, cycles=90 * 4096, tone_amp_cdb=3000)
    hold_sched = [(40 * 4096, "agc_hold", 1), (41 * 4096 + 500, "amp_cdb", 4500),
                  (60 * 4096, "agc_hold", 0)]
    limit = dict(base, cycles=70 * 4096, tone_amp_cdb=1000, agc_step_limit=5, agc_gain=255)
    limit_sched = [(30 * 4096 + 10, "amp_cdb", 5000)]
    return {"agc_step": (step, step_sched), "agc_hold": (hold, hold_sched),
            "agc_limit": (limit, limit_sched)}


def loop_reference(settings, schedule, blocks):
    """Block-level closed loop in floating point, the DAC word per block."""
    amp_db = settings["tone_amp_cdb"] / 100
    target = dsp.to_signed(settings["agc_target"], 16) / 256
    word = DAC_RESET
    words = []
    size = 1 << settings["agc_block_log2"]
    for b in range(blocks):
        start = b * size
        for cycle, name, value in schedule:
            if name == "amp_cdb" and cycle <= start:
                amp_db = value / 100
        level = amp_db + vga_gain_db(word)
        peak = 10 ** (level / 20)
        power = 20 * np.log10(max(min(peak, 8191.5), 1e-9) / 8192) - 3.0103
        step = int(np.floor((target - power) * 256 * 0.8 * settings["agc_gain"] / 1024 + 0.5))
        step = max(-settings["agc_step_limit"], min(settings["agc_step_limit"], step))
        word = max(0, min(DAC_MAX, word + step))
        words.append(word)
    return np.array(words)


# =============================================================================
# Command line
# =============================================================================

OPEN_CASES = {"filter": case_filter, "fs4": case_fs4, "clip": case_clip, "reset": case_reset,
              "config": case_config, "fields": case_fields}


def write_case(case, out, seed):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    if case in OPEN_CASES:
        code, over, settings, schedule, meta = OPEN_CASES[case](rng)
        dsp.write_samples(out / "adc_in.txt", [code, over])
    else:
        settings, schedule = agc_cases()[case]
        meta = {}
    settings = dict(settings)
    settings["agc_target"] = int(settings.get("agc_target", 0)) & 0xFFFF
    dsp.write_plusargs(out, settings)
    _write_schedule(out / "schedule.txt", schedule)
    dsp.write_params(out, {"case": case, "seed": seed, "settings": settings,
                           "schedule": schedule, **meta})


def _write_schedule(path, schedule):
    lines = [f"{c} {name} {int(v)}" for c, name, v in sorted(schedule, key=lambda e: e[0])]
    Path(path).write_text("".join(line + "\n" for line in lines))


def _step_function(rows, columns):
    """Change lists per field from the bench's status log."""
    result = {name: [] for name in columns}
    last = {name: None for name in columns}
    for row in rows:
        cycle = int(row[0])
        for i, name in enumerate(columns):
            value = int(row[2 + i])
            if value != last[name]:
                result[name].append((cycle, value))
                last[name] = value
    return result


def _compare_changes(chk, label, seen, expected, after=None):
    """Compare change lists, optionally from a cycle on."""
    if after is not None:
        seen = [e for e in seen if e[0] >= after]
        expected = [e for e in expected if e[0] >= after]
    seen = [tuple(e) for e in seen]
    expected = [tuple(e) for e in expected]
    if seen == expected:
        chk.true(f"{label}: {len(seen)} entries match", True)
        return True
    for i, (a, b) in enumerate(zip(seen, expected)):
        if a != b:
            chk.true(f"{label}", False, f"first difference at entry {i}: seen {a} expected {b}")
            return False
    chk.true(f"{label}", False, f"seen {len(seen)} changes, expected {len(expected)}; "
             f"extra {(seen or expected)[min(len(seen), len(expected)):][:3]}")
    return False


def check_case(directory):
    directory = Path(directory)
    params = dsp.read_params(directory)
    case = params["case"]
    settings = params["settings"]
    schedule = [tuple(e) for e in params["schedule"]]
    chk = dsp.Checker(f"front {case}")

    if settings.get("loop"):
        rows = dsp.read_samples(directory / "adc_loop.txt", 3)
        rows = rows[rows[:, 0] >= 0]
        adc = np.zeros((int(rows[-1, 0]) + 2, 2), dtype=np.int64)
        adc[rows[:, 0], 0] = rows[:, 1]
        adc[rows[:, 0], 1] = rows[:, 2]
    else:
        adc = dsp.read_samples(directory / "adc_in.txt", 2)
    expected, segments = expected_run(adc, settings, schedule)

    bb = [(int(r[0]), dsp.to_signed(r[1], 16), dsp.to_signed(r[2], 16))
          for r in _rows(directory / "bb_out.txt", 3)]
    chk.above("baseband samples recorded", len(bb), 1)
    _compare_changes(chk, "bb_o samples (cycle, re, im)", bb, expected["bb"])

    dac_rows = _rows(directory / "dac_out.txt", 3)
    dac_seen = _changes([(int(r[0]), int(r[2])) for r in dac_rows])
    status_rows = _rows(directory / "status_out.txt", 6)
    status = _step_function(status_rows, ["agc_word", "power_db", "clip_samples", "clip_bursts"])
    power_seen = [(c, dsp.to_signed(v, 16)) for c, v in status["power_db"]]
    in_reset = [c for c, name, v in schedule if name == "reset" and v]

    for origin, end in segments:
        window = lambda events: [e for e in events if origin < e[0] < end]
        _compare_changes(chk, f"agc_dac_o from cycle {origin}", window(dac_seen),
                         window(expected["dac"]))
        _compare_changes(chk, f"status agc_word from cycle {origin}",
                         window(status["agc_word"]), window(expected["dac"]))
        _compare_changes(chk, f"status power_db from cycle {origin}", window(power_seen),
                         window(expected["power"]))
        _compare_changes(chk, f"clip_samples from cycle {origin}",
                         window(status["clip_samples"]), window(expected["clip_samples"]))
        _compare_changes(chk, f"clip_bursts from cycle {origin}",
                         window(status["clip_bursts"]), window(expected["clip_bursts"]))

    # reset values right after each reset assertion
    for cycle in in_reset:
        dac_at = _value_at(dac_seen, cycle + 1)
        chk.equal(f"agc_dac_o in reset at cycle {cycle + 1}", dac_at, DAC_RESET)
        chk.equal(f"power_db in reset at cycle {cycle + 1}",
                  _value_at(power_seen, cycle + 1), POWER_NONE)
        chk.equal(f"clip_samples in reset at cycle {cycle + 1}",
                  _value_at(status["clip_samples"], cycle + 1), 0)
        chk.equal(f"clip_bursts in reset at cycle {cycle + 1}",
                  _value_at(status["clip_bursts"], cycle + 1), 0)

    if case == "filter":
        _check_filter(chk, params, bb)
    if case == "fs4":
        _check_fs4(chk, params, bb)
    if case.startswith("agc"):
        _check_agc(chk, params, dac_seen, expected)
    if case == "fields":
        _check_fields(chk, params, adc, settings, schedule)
    return chk


def _check_fields(chk, params, adc, settings, schedule):
    """Each trial's DAC words depend on the side of the read its change is on."""
    separated = {}
    for trial in params["trials"]:
        words = []
        for moved in (trial["read"], trial["read"] + 1):
            trial_schedule = sorted(
                [(moved if (c == trial["cycle"] and name == trial["field"]) else c, name, v)
                 for c, name, v in schedule], key=lambda e: e[0])
            words.append(expected_run(adc, settings, trial_schedule)[0]["dac"])
        key = trial["field"]
        done, total = separated.get(key, (0, 0))
        separated[key] = (done + (words[0] != words[1]), total + 1)
    for field, (done, total) in separated.items():
        chk.equal(f"{field} trials whose DAC words tell the two sides of the read apart",
                  done, total)


def _rows(path, ncols):
    path = Path(path)
    if not path.exists():
        raise FileNotFoundError(f"bench output {path} missing")
    if path.stat().st_size == 0:
        return np.zeros((0, ncols), dtype=np.int64)
    return dsp.read_samples(path, ncols)


def _value_at(changes, cycle):
    value = None
    for when, v in changes:
        if when <= cycle:
            value = v
    return value


def _bb_array(bb):
    if not bb:
        return np.zeros(0, dtype=int), np.zeros(0, dtype=complex)
    arr = np.array(bb, dtype=np.int64)
    return arr[:, 0], arr[:, 1] + 1j * arr[:, 2]


def _check_filter(chk, params, bb):
    """Tone amplitude and phase through the half-band against h."""
    cycles, z = _bb_array(bb)
    segment = params["segment"]
    for i, f in enumerate(params["tones"]):
        centre = cycles - BB_LATENCY - 1
        lo, hi = i * segment + 200, (i + 1) * segment - 200
        sel = (centre >= lo) & (centre < hi)
        if sel.sum() < 100:
            chk.true(f"tone {f / 1e6:+.3f} MHz recorded", False, "too few samples")
            continue
        n = centre[sel]
        # the wanted input component is (A/2) exp(+j 2 pi f n / fs), output gain 4
        got = dsp.windowed_tone(z[sel], f, dsp.FS, n)
        expected_mag = 2 * 7000.0 * abs(halfband_response([f])[0])
        theta = 2 * np.pi * (dsp.IF_CENTRE - f) / dsp.FS
        expected_phase = -(params["phases"][i] - theta * i * segment)
        if abs(f) < 36.667e6:
            chk.within(f"phase at {f / 1e6:+.3f} MHz (rad)",
                       float(dsp.wrap_phase(np.angle(got) - expected_phase)), 0.0, 0.002)
        if abs(f) <= 10e6:
            chk.within(f"passband gain at {f / 1e6:+.3f} MHz (dB)", dsp.db(abs(got) / 14000.0),
                       dsp.db(expected_mag / 14000.0), 0.02)
        elif abs(f) < 36.667e6:
            chk.within(f"transition gain at {f / 1e6:+.3f} MHz (dB)",
                       dsp.db(abs(got) / 14000.0), dsp.db(expected_mag / 14000.0), 0.05)
        else:
            chk.below(f"alias response at {f / 1e6:+.3f} MHz (dB)",
                      dsp.db(abs(got) / 14000.0), -80.0)


def _check_fs4(chk, params, bb):
    """IF carriers at 70 MHz - f appear at +f and nothing appears at -f."""
    cycles, z = _bb_array(bb)
    sel = cycles > 200
    n = cycles[sel] - BB_LATENCY - 1
    for f in params["fs4_tones"]:
        wanted = dsp.windowed_tone(z[sel], f, dsp.FS, n)
        image = dsp.windowed_tone(z[sel], -f, dsp.FS, n)
        chk.within(f"carrier at IF {(dsp.IF_CENTRE - f) / 1e6:.3f} MHz seen at "
                   f"{f / 1e6:+.3f} MHz (amplitude)", abs(wanted), 4000.0, 40.0)
        chk.below(f"nothing at {-f / 1e6:+.3f} MHz (dB below wanted)",
                  dsp.db(abs(image) / abs(wanted)), -60.0)


def _check_agc(chk, params, dac_seen, expected):
    """Loop behaviour against the block-level reference and the limits."""
    settings = params["settings"]
    schedule = [tuple(e) for e in params["schedule"]]
    size = 1 << settings["agc_block_log2"]
    blocks = settings["cycles"] // size - 1
    words = np.array([_value_at(dac_seen, b * size + size + DAC_LAT + 2) for b in range(blocks)])
    reference = loop_reference(settings, schedule, blocks)
    steps = np.diff(np.concatenate(([DAC_RESET], words)))
    chk.below("largest step per block (DAC LSB)", int(np.max(np.abs(steps))),
              settings["agc_step_limit"])
    # settled windows: the last 8 blocks before each amplitude change and the end
    marks = sorted([c // size for c, name, _ in schedule if name == "amp_cdb"] + [blocks])
    for mark in marks:
        sel = slice(max(0, mark - 8), mark)
        chk.within(f"settled DAC word before block {mark}", float(np.mean(words[sel])),
                   float(np.mean(reference[sel])), 10.0)
    if params["case"] == "agc_hold":
        on = [c for c, name, v in schedule if name == "agc_hold" and v][0]
        off = [c for c, name, v in schedule if name == "agc_hold" and not v][0]
        held = [w for c, w in dac_seen if on + DAC_LAT + 1 < c <= off]
        chk.equal("DAC word changes while held", len(held), 0)
    if params["case"] == "agc_limit":
        change = [c for c, name, _ in schedule if name == "amp_cdb"][0] // size
        moving = steps[change + 1:change + 6]
        chk.equal("steps after a 40 dB rise are the limit", moving.tolist(),
                  [-settings["agc_step_limit"]] * len(moving))


def main():
    parser = argparse.ArgumentParser(prog="tgmodel.front")
    sub = parser.add_subparsers(dest="command", required=True)
    vec = sub.add_parser("vectors")
    vec.add_argument("--case", required=True,
                     choices=sorted(OPEN_CASES) + sorted(agc_cases()))
    vec.add_argument("--out", required=True)
    vec.add_argument("--seed", type=int, default=1)
    chk = sub.add_parser("check")
    chk.add_argument("--dir", required=True)
    opts = parser.parse_args()
    if opts.command == "vectors":
        write_case(opts.case, opts.out, opts.seed)
    else:
        dsp.exit_with(check_case(opts.dir))


if __name__ == "__main__":
    main()

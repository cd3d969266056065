# -----------------------------------------------------------------------------
# usecases.py : PM use-case and corner-case figures of back-end runs
# -----------------------------------------------------------------------------

from pathlib import Path

import numpy as np

from tgmodel import tones
from tgmodel.dsp import FS
from tgmodel.loops import (BANDWIDTHS, LOOP_DELAY, NUM_CHAN, PLL_GAINS, SUP_TRACK, TICK,
                           carrier_cn0, load_bench, load_track, lock_time, unwrapped_error,
                           window)
from tgmodel.plant import load_plant, load_truth
from tgmodel.records import (FLAG_AMBIGUOUS, REC_MEAS, decode_meas, full_words, header,
                             read_word_file)

SUP_SEARCH, SUP_COAST = 1, 4
SRC_SUP, SRC_ACQ = 0, 1
EV_FALSE_LOCK, EV_SLIP, EV_RECENTRE, EV_LOCK_LOSS, EV_DETECT = 1, 2, 4, 5, 10
CHAN_DELAY = 52          # ADC index of a channel sample less the signal's index
NCO_DELAY = 12           # cycle of an NCO word less the signal index it enters at
BW10, BW2000 = 0, 5

# six time constants of the slowest pole per bandwidth code, tg_cloop section
SETTLE_S = [1.00, 0.334, 0.100, 0.0336, 0.0103, 0.0053]

# =============================================================================
# Run files of the PM cases
# =============================================================================


def load_case(directory):
    """Lines of pm_case.txt grouped by their first word."""
    notes = {}
    path = Path(directory, "pm_case.txt")
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields:
            notes.setdefault(fields[0], []).append(fields[1:])
    return notes


def load_events(directory):
    """events.txt as rows of cycle, source, channel, code, argument."""
    rows = [[int(v) for v in line.split()]
            for line in Path(directory, "events.txt").read_text().splitlines() if line.strip()]
    return np.array(rows, dtype=np.int64).reshape(-1, 5)


def events_of(events, chan, source, code, after_cycle=0):
    keep = ((events[:, 2] == chan) & (events[:, 1] == source) & (events[:, 3] == code)
            & (events[:, 0] >= after_cycle))
    return events[keep]


def load_meas(directory, chan):
    records, _ = read_word_file(Path(directory, "records.txt"))
    return [decode_meas(full_words(r, False)) for r in records
            if header(r["words"][0])["rtype"] == REC_MEAS and r["chan"] == chan]


def settled_records(meas, bandwidth_hz):
    """Records in TRACK with phase lock, from five loop time constants after
    the first such record."""
    locked = [f for f in meas if f["state"] == SUP_TRACK and f["phase_lock"]]
    if not locked:
        return []
    settle = locked[0]["epoch_time"] + 5.0 / bandwidth_hz * FS
    return [f for f in locked if f["epoch_time"] >= settle]


def seconds(track):
    return track["n"] / FS


def state_at(track, time_s):
    t = seconds(track)
    k = int(np.searchsorted(t, time_s, side="right")) - 1
    return int(track["state"][max(k, 0)])


def label(directory, chan, params):
    info = load_bench(directory)
    return (f"seed {int(info['seed'])} chan {chan} offset {params['offset'] / 1e3:+.1f} kHz "
            f"rate {params['rate'] / 1e3:+.0f} kHz/s")


# =============================================================================
# DDS word against the true carrier
# =============================================================================


def frequency_noise_lsb(code, cn0_carrier_db, lsb_hz, ticks=200_000):
    """rms noise of the loop's frequency integrator by linear theory, in DDS
    LSB, from the loop model's impulse response to an input phase step."""
    k1, k2, k3 = PLL_GAINS[code]
    first = int(np.floor(LOOP_DELAY)) + 1
    part = first - LOOP_DELAY
    words = np.zeros(ticks)
    response = np.zeros(ticks)
    seen = freq = rate = 0.0
    for k in range(ticks):
        phase_seen = 0.0
        if k >= first:
            phase_seen += part * words[k - first]
        if k >= first + 1:
            phase_seen += (1.0 - part) * words[k - first - 1]
        seen += 2 * np.pi * TICK * phase_seen
        error = (1.0 if k == 0 else 0.0) - seen
        old_rate = rate
        rate += k3 * error
        freq += old_rate + k2 * error
        words[k] = freq + k1 * error
        response[k] = freq
    variance = 1.0 / (2 * 10 ** (cn0_carrier_db / 10) * TICK)
    return np.sqrt(variance * np.sum(response ** 2)) / lsb_hz


def evaluate_dds(directory, checker):
    notes = load_case(directory)
    clock = float(notes["dds_clock"][0][0])
    lsb_hz = clock / 2 ** 32
    rows = [line.split() for line in Path(directory, "dds.txt").read_text().splitlines()]
    switches = np.array([int(r[0]) for r in rows if r[1] == "switch"], dtype=np.int64)
    words = np.array([[int(r[0]), int(r[1]), int(r[2])] for r in rows if r[1] != "switch"],
                     dtype=np.int64).reshape(-1, 3)
    checker.true("dds: DDS words issued", len(words) > 0, f"{len(words)}")
    if not len(words):
        return ["no DDS word"]

    # words within two loop ticks of a dds_chan switch may belong to either channel
    near = np.zeros(len(words), dtype=bool)
    for cycle in switches:
        near |= (words[:, 0] >= cycle) & (words[:, 0] < cycle + 2048)
    words = words[~near]

    misses = []
    info = load_bench(directory)
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        truth = load_truth(directory, f"ch{c}")
        track = load_track(directory, c)
        code = info["chan"][c]["bw"]
        name = f"dds {BANDWIDTHS[code]:g} Hz loop, {label(directory, c, params)}"
        if params["noise"]:
            name += f", {params['cn0_db']:g} dB-Hz"
        else:
            name += ", no noise"

        # settled window: from the settling time after the configured bandwidth is
        # applied to the end of the run, in TRACK throughout
        t = seconds(track)
        in_track = track["state"] == SUP_TRACK
        if not in_track[-1]:
            checker.true(f"{name}: in TRACK at the end of the run", False)
            misses.append(f"{name}: not in TRACK at the end")
            continue
        last_out = np.nonzero(~in_track)[0]
        start = t[last_out[-1] + 1] if len(last_out) else t[0]
        applied = np.nonzero(in_track & (track["bw"] == code) & (t >= start))[0]
        if not len(applied):
            checker.true(f"{name}: configured bandwidth applied", False)
            misses.append(f"{name}: bandwidth not applied")
            continue
        start = t[applied[0]] + SETTLE_S[code]

        # a word of cycle t sets the NCO from signal index t - 12 on
        mine = words[words[:, 1] == c]
        mine = mine[(mine[:, 0] - CHAN_DELAY) / FS >= start]
        mine = mine[mine[:, 0] - NCO_DELAY <= truth["n"][-1]]
        index = mine[:, 0] - NCO_DELAY
        enough = checker.above(f"{name}: DDS words in the settled window", len(mine), 200)
        if not enough:
            misses.append(f"{name}: {len(mine)} words in the window")
            continue
        true_if = params["nominal"] + tones.interpolate(truth, "doppler", index)
        error = mine[:, 2] - true_if * 2 ** 32 / clock
        rms = float(np.sqrt(np.mean(error ** 2)))
        worst = float(np.max(np.abs(error)))
        theory = frequency_noise_lsb(code, carrier_cn0(params["cn0_db"], params), lsb_hz) \
            if params["noise"] else 0.0
        print(f"backend-dds: {name}: error mean {np.mean(error):+.3f} rms {rms:.3f} "
              f"max {worst:.3f} LSB over {len(mine)} words from {start:.3f} s, "
              f"frequency integrator noise by theory {theory:.3f} LSB rms")
        if not checker.below(f"{name}: DDS word error against the true IF, LSB", worst, 1.0):
            misses.append(f"{name}: worst {worst:.3f} LSB")
    return misses


# =============================================================================
# Tone phase deviation
# =============================================================================


def tone_errors(directory, chan, params, truth, tone=0, bandwidth_hz=100.0):
    meas = settled_records(load_meas(directory, chan), bandwidth_hz)
    meas = [f for f in meas if (f["tone_present"] >> tone) & 1]
    times = np.array([f["epoch_time"] for f in meas], dtype=np.int64)
    seen = np.array([f["tone_phase"][tone] / 2.0 ** 32 for f in meas])
    expected = tones.tone_phase(truth, tone, times - CHAN_DELAY) if len(times) else seen
    return times, tones.wrap(seen - expected)


def evaluate_tonedev(directory, checker):
    groups = {}
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        truth = load_truth(directory, f"ch{c}")
        times, errors = tone_errors(directory, c, params, truth)
        if len(times) > 1:
            epoch_s = float(np.median(np.diff(times))) / FS
            entry = groups.setdefault(params["cn0_db"], {"errors": [], "theory": None})
            entry["errors"].append(errors - np.angle(np.mean(np.exp(2j * np.pi * errors)))
                                   / (2 * np.pi))
            entry["theory"] = tones.tone_phase_sigma(params, 0, epoch_s)
        print(f"backend-tonedev: chan {c} at {params['cn0_db']:g} dB-Hz: {len(times)} epochs "
              f"in TRACK")
    misses = []
    for cn0 in (45.0, 55.0, 65.0):
        entry = groups.get(cn0)
        if entry is None:
            checker.true(f"tone phase deviation at {cn0:g} dB-Hz measured", False, "no epochs")
            misses.append(f"{cn0:g} dB-Hz: no epochs in TRACK")
            continue
        errors = tones.wrap(np.concatenate(entry["errors"]))
        sigma = float(np.sqrt(np.mean(errors ** 2)))
        ratio_db = 20 * np.log10(sigma / entry["theory"])
        print(f"backend-tonedev: {cn0:g} dB-Hz: deviation {sigma:.5f} cycles over "
              f"{len(errors)} epochs, theory {entry['theory']:.5f}, {ratio_db:+.2f} dB "
              f"(target within 1 dB)")
        checker.above(f"tone phase epochs at {cn0:g} dB-Hz", len(errors), 200)
        if not checker.within(f"tone phase deviation at {cn0:g} dB-Hz against theory, dB",
                              ratio_db, 0.0, 1.0) or len(errors) < 200:
            misses.append(f"{cn0:g} dB-Hz: {ratio_db:+.2f} dB over {len(errors)} epochs")
    return misses


# =============================================================================
# Ambiguity resolution
# =============================================================================

MINOR, MAJOR, RATIO = 1, 0, 5


def expected_range(truth, index):
    """Range of the two-step chain (minor tone, then major tone at five times
    its frequency) from the plant's tone phases, with a zero uplink reference,
    cycles of the major tone, and the residual of the second step."""
    minor = np.mod(-tones.tone_phase(truth, MINOR, index), 1.0)
    major = np.mod(-tones.tone_phase(truth, MAJOR, index), 1.0)
    coarse = RATIO * minor
    residual = tones.wrap(coarse - major)
    return np.mod(coarse - residual, 2.0 ** 16), residual


def evaluate_ambig(directory, checker):
    misses = []
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        truth = load_truth(directory, f"ch{c}")
        name = f"ambig {label(directory, c, params)}"
        meas = settled_records(load_meas(directory, c), 100.0)
        if not checker.above(f"{name}: settled records in TRACK", len(meas), 5):
            misses.append(f"{name}: {len(meas)} records in TRACK")
            continue
        times = np.array([f["epoch_time"] for f in meas], dtype=np.int64) - CHAN_DELAY
        ambiguous = np.array([bool(f["flags"] & FLAG_AMBIGUOUS) for f in meas])
        ranges = np.array([f["range"] for f in meas], dtype=np.int64)
        present = np.array([f["tone_present"] & 3 for f in meas])
        expected, residual = expected_range(truth, times)
        if c == 1:
            good = (checker.equal(f"{name}: minor tone absent, records flagged ambiguous",
                                  int(np.sum(~ambiguous)), 0)
                    & checker.equal(f"{name}: minor tone absent, records with a range",
                                    int(np.sum(ranges != 0)), 0)
                    & checker.equal(f"{name}: records with the absent tone present",
                                    int(np.sum((present & 2) != 0)), 0))
        elif c == 2:
            limit = 4096 / 65536
            checker.above(f"{name}: plant residual against the consistency threshold",
                          float(np.min(np.abs(residual))), limit)
            good = (checker.equal(f"{name}: inconsistent minor tone, records flagged ambiguous",
                                  int(np.sum(~ambiguous)), 0)
                    & checker.equal(f"{name}: inconsistent minor tone, records with a range",
                                    int(np.sum(ranges != 0)), 0)
                    & checker.equal(f"{name}: records without both tones present",
                                    int(np.sum(present != 3)), 0))
        else:
            epoch_s = float(np.median(np.diff(times))) / FS if len(times) > 1 else 0.01
            bound = 6 * tones.tone_phase_sigma(params, MAJOR, epoch_s) + 0.01
            seen = ranges[~ambiguous] / 2.0 ** 32
            error = np.mod(seen - expected[~ambiguous] + 2.0 ** 15, 2.0 ** 16) - 2.0 ** 15
            worst = float(np.max(np.abs(error))) if len(error) else np.inf
            good = (checker.equal(f"{name}: consistent tones, records flagged ambiguous",
                                  int(np.sum(ambiguous)), 0)
                    & checker.below(f"{name}: range error of resolved records against the "
                                    f"plant, major cycles", worst, bound))
        if not good:
            misses.append(name)
    return misses


# =============================================================================
# Fade with frequency memory
# =============================================================================


def evaluate_fade(directory, checker, limit_s=0.1):
    notes = load_case(directory)
    events = load_events(directory)
    info = load_bench(directory)
    misses = []
    faded = {int(entry[0]) for entry in notes.get("fade", [])}
    for c in sorted(set(range(NUM_CHAN)) - faded):
        checker.true(f"fade chan {c}: fade started", False, "configured bandwidth never "
                     "applied in TRACK")
        misses.append(f"seed {int(info['seed'])} chan {c}: no fade, configured bandwidth "
                      "never applied in TRACK")
    for entry in notes.get("fade", []):
        c, start, end = int(entry[0]), float(entry[1]), float(entry[2])
        params = load_plant(directory, f"ch{c}")
        track = load_track(directory, c)
        bandwidth = BANDWIDTHS[info["chan"][c]["bw"]]
        name = f"fade {bandwidth:g} Hz loop at {params['cn0_db']:g} dB-Hz, " \
               f"{label(directory, c, params)}"

        before = lock_time(window(track, 0.0, start))
        ready = before is not None and state_at(track, start) == SUP_TRACK
        if not checker.true(f"{name}: locked in TRACK before the fade", ready):
            misses.append(f"{name}: not locked before the fade")
            continue

        after = window(track, start)
        t = seconds(after)
        searched = bool(np.any(after["state"] == SUP_SEARCH))
        detects = len(events_of(events, c, SRC_ACQ, EV_DETECT, int(start * FS)))
        coast = t[after["state"] == SUP_COAST]
        found = lock_time(window(track, end))
        back = t[(t >= end) & (after["state"] == SUP_TRACK)]
        held = bool(np.all(after["state"][t >= end + limit_s] == SUP_TRACK))
        regained = (not searched and detects == 0 and found is not None
                    and found - end <= limit_s and held)
        text = (f"coast from {(coast[0] - start) * 1e3:.1f} ms into the fade" if len(coast)
                else "no coast") + \
               (f", TRACK again {(back[0] - end) * 1e3:.1f} ms" if len(back) else
                ", no TRACK") + \
               (f", phase lock {(found - end) * 1e3:.1f} ms after the fade" if found is not None
                else ", no phase lock") + \
               (", searched" if searched or detects else "")
        print(f"trials-fade: {name}: {text}")
        if not checker.true(f"{name}: regained from memory within {limit_s * 1e3:.0f} ms",
                            regained, text):
            misses.append(f"{name}: {text}")
    return misses


# =============================================================================
# Narrowing commits
# =============================================================================


def evaluate_narrow(directory, checker, observe_s=0.2):
    notes = load_case(directory)
    events = load_events(directory)
    info = load_bench(directory)
    commits = {int(e[0]): int(e[1]) for e in notes.get("commit", [])}
    misses = []
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        track = load_track(directory, c)
        bandwidth = BANDWIDTHS[info["chan"][c]["bw"]]
        name = f"narrow {bandwidth:g} Hz to 10 Hz, {label(directory, c, params)}"
        if not checker.true(f"{name}: commit made 30 ms into TRACK at the configured bandwidth",
                            c in commits):
            misses.append(f"{name}: no commit, configured bandwidth never held in TRACK")
            continue
        start = (commits[c] - CHAN_DELAY) / FS
        after = window(track, start)
        t = seconds(after)
        error = unwrapped_error(after)
        excursion = float(np.max(np.abs(error - error[0])) / (2 * np.pi))
        in_track = float(np.mean(after["state"] == SUP_TRACK))
        slips = len(events_of(events, c, SRC_SUP, EV_SLIP, commits[c]))
        reached = t[after["bw"] == BW10]
        late = not len(reached) or reached[0] > t[-1] - observe_s
        text = (f"10 Hz applied {(reached[0] - start) * 1e3:.0f} ms after the commit"
                if len(reached) else "10 Hz never applied") + \
               f", phase excursion {excursion:.3f} cycles, {slips} slip events"
        print(f"trials-narrow: {name}: {text}")
        good = (checker.below(f"{name}: phase excursion after the commit, cycles", excursion, 0.5)
                & checker.equal(f"{name}: fraction of time in TRACK", in_track, 1.0)
                & checker.equal(f"{name}: slip events", slips, 0)
                & checker.true(f"{name}: 10 Hz applied {observe_s * 1e3:.0f} ms before the end",
                               not late, text))
        if not good:
            misses.append(f"{name}: {text}")
    return misses


# =============================================================================
# Corner cases
# =============================================================================


def evaluate_edge(directory, checker, limit_s=0.4):
    events = load_events(directory)
    misses = []
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        track = load_track(directory, c)
        name = (f"edge {'guard band' if c < 2 else 'two tones'}, {len(params['tone'])} "
                f"tone(s), {label(directory, c, params)}")
        found = lock_time(track)
        recentres = events_of(events, c, SRC_ACQ, EV_RECENTRE)
        text = ("no lock" if found is None else f"lock {found * 1e3:.1f} ms") + \
               f", {len(recentres)} recentre events"
        print(f"backend-edge: {name}: {text}")
        good = (checker.true(f"{name}: phase lock on the carrier within {limit_s * 1e3:.0f} ms",
                             found is not None and found <= limit_s, text)
                & checker.above(f"{name}: recentre events", len(recentres), 1))
        if not good:
            misses.append(f"{name}: {text}")
    return misses


def evaluate_sweep(directory, checker, limit_s=0.4):
    notes = load_case(directory)
    reversal = {int(e[0]): float(e[1]) for e in notes["reverse"]}
    misses = []
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        track = load_track(directory, c)
        name = f"sweep reversed at {reversal[c] * 1e3:.0f} ms, {label(directory, c, params)}"
        found = lock_time(track)
        text = "no lock" if found is None else f"lock {found * 1e3:.1f} ms"
        print(f"backend-sweep: {name}: {text}")
        if not checker.true(f"{name}: phase lock within {limit_s * 1e3:.0f} ms",
                            found is not None and found <= limit_s, text):
            misses.append(f"{name}: {text}")
    return misses


def evaluate_index14(directory, checker):
    notes = load_case(directory)
    events = load_events(directory)
    misses = []
    for entry in notes["index"]:
        c, change, new, programmed = int(entry[0]), float(entry[1]), float(entry[2]), int(entry[3])
        params = load_plant(directory, f"ch{c}")
        track = load_track(directory, c)
        name = (f"index to {new:g} rad {'programmed' if programmed else 'not programmed'}, "
                f"{label(directory, c, params)}")
        before = lock_time(window(track, 0.0, change))
        ready = before is not None and state_at(track, change) == SUP_TRACK
        if not checker.true(f"{name}: locked in TRACK before the change", ready):
            misses.append(f"{name}: not locked before the change")
            continue
        after = window(track, change)
        error = unwrapped_error(after)
        excursion = float(np.max(np.abs(error - error[0])) / (2 * np.pi))
        in_track = float(np.mean(after["state"] == SUP_TRACK))
        cycle = int(change * FS)
        counts = {code: len(events_of(events, c, SRC_SUP, code, cycle))
                  for code in (EV_FALSE_LOCK, EV_LOCK_LOSS, EV_SLIP)}
        text = (f"excursion {excursion:.3f} cycles, TRACK {in_track:.3f}, false locks "
                f"{counts[EV_FALSE_LOCK]}, losses {counts[EV_LOCK_LOSS]}, slips {counts[EV_SLIP]}")
        print(f"backend-index14: {name}: {text}")
        good = (checker.below(f"{name}: phase excursion after the change, cycles", excursion, 0.5)
                & checker.equal(f"{name}: fraction of time in TRACK", in_track, 1.0)
                & checker.equal(f"{name}: false-lock, loss and slip events",
                                sum(counts.values()), 0))
        if not good:
            misses.append(f"{name}: {text}")
    return misses


# =============================================================================
# Lines of a PM signal and the loop's position among them
# =============================================================================

LINE_TOLERANCE_HZ = 1500.0  # within half the spacing of the closest lines used


def plant_tones(params):
    return [(t["freq"], t["index"]) for t in params["tone"]]


def line_offsets(params):
    """NCO offset from the carrier of the carrier and of every hypothesis of
    the sideband test: first sidebands, two-tone cross-products and the lines
    at +-2 f_k."""
    freqs = [f for f, _ in plant_tones(params)]
    lines = {0: 0.0}
    for k, f in enumerate(freqs):
        lines[1 + 2 * k] = f
        lines[2 + 2 * k] = -f
    pair = 0
    for j in range(len(freqs)):
        for k in range(j + 1, 5):
            if k < len(freqs):
                for s, (a, b) in enumerate(((1, 1), (1, -1), (-1, 1), (-1, -1))):
                    lines[16 + 4 * pair + s] = a * freqs[j] + b * freqs[k]
            pair += 1
    for k, f in enumerate(freqs):
        lines[56 + 2 * k] = 2 * f
        lines[57 + 2 * k] = -2 * f
    return lines


def classify(offset_hz, lines):
    """Hypothesis code of the line nearest an NCO offset, or None."""
    code = min(lines, key=lambda h: abs(lines[h] - offset_hz))
    return code if abs(lines[code] - offset_hz) <= LINE_TOLERANCE_HZ else None


def track_periods(track, min_s=2e-3):
    """TRACK periods as (start, stop, median NCO offset from the carrier)."""
    t = seconds(track)
    inside = track["state"] == SUP_TRACK
    edges = np.flatnonzero(np.diff(np.concatenate(([0], inside.astype(int), [0]))))
    periods = []
    for a, b in zip(edges[0::2], edges[1::2]):
        if t[b - 1] - t[a] >= min_s:
            offset = float(np.median(track["loop_hz"][a:b] - track["true_hz"][a:b]))
            periods.append((float(t[a]), float(t[b - 1]), offset))
    return periods


def describe_periods(periods, lines):
    parts = []
    for start, stop, offset in periods:
        code = classify(offset, lines)
        where = "carrier" if code == 0 else f"line {code}" if code is not None \
            else f"{offset / 1e3:+.2f} kHz"
        parts.append(f"TRACK {start * 1e3:.0f}-{stop * 1e3:.0f} ms on {where}")
    return ", ".join(parts) if parts else "no TRACK"


# =============================================================================
# Use case 2: false lock at acquisition
# =============================================================================


def uc2_outcomes(directory):
    notes = load_case(directory)
    events = load_events(directory)
    info = load_bench(directory)
    outcomes = []
    for entry in notes.get("uc2", []):
        c, position = int(entry[0]), float(entry[1])
        params = load_plant(directory, f"ch{c}")
        track = load_track(directory, c)
        lines = line_offsets(params)
        periods = track_periods(track)
        codes = [classify(offset, lines) for _, _, offset in periods]
        flags = events_of(events, c, SRC_SUP, EV_FALSE_LOCK)
        found = lock_time(track)
        tones = plant_tones(params)
        outcomes.append({
            "name": (f"seed {int(info['seed'])} chan {c}, " +
                     " + ".join(f"{f / 1e3:g} kHz at {m:g} rad" for f, m in tones) +
                     f", {params['cn0_db']:g} dB-Hz, carrier at {position:+.3f} bins"),
            "tones": len(tones),
            "false": any(code != 0 for code in codes),
            "tracked": bool(periods),
            "locked_end": found is not None,
            "flags": [int(a) for a in flags[:, 4]],
            "text": describe_periods(periods, lines) +
                    (f", carrier lock from {found * 1e3:.0f} ms" if found is not None
                     else ", no carrier lock at the end") +
                    (f", false-lock flags {list(int(a) for a in flags[:, 4])}" if len(flags)
                     else ""),
        })
    return outcomes


def evaluate_uc2(directory, checker):
    misses = []
    for o in uc2_outcomes(directory):
        print(f"trials-uc2: {o['name']}: {o['text']}")
        good = (checker.true(f"{o['name']}: no TRACK on a line other than the carrier",
                             not o["false"], o["text"])
                & checker.true(f"{o['name']}: carrier lock held at the end of the run",
                               o["locked_end"], o["text"]))
        if not good:
            misses.append(f"{o['name']}: {o['text']}")
    return misses


# =============================================================================
# Forced false lock
# =============================================================================


def line_path(track, lines, min_s=2e-3):
    """Lines the NCO sits on, as (start, stop, code, offset), from 1 ms medians
    of its offset from the carrier. Stays shorter than min_s are dropped and
    code None marks an offset on no hypothesis line."""
    t = seconds(track)
    if len(t) == 0:
        return []
    offset = track["loop_hz"] - track["true_hz"]
    edges = np.arange(t[0], t[-1] + 1e-3, 1e-3)
    index = np.searchsorted(t, edges)
    medians = [(float(t[a]), float(t[b - 1]), float(np.median(offset[a:b])))
               for a, b in zip(index[:-1], index[1:]) if b > a]
    blocks = [(a, b, classify(o, lines), o) for a, b, o in medians]
    path = []
    for a, b, code, o in blocks:
        same = path and path[-1][2] == code and (code is not None
                                                 or abs(path[-1][3] - o) <= LINE_TOLERANCE_HZ)
        if same:
            path[-1] = (path[-1][0], b, code, path[-1][3])
        else:
            path.append((a, b, code, o))
    path = [p for p in path if p[1] - p[0] >= min_s]
    merged = []
    for a, b, code, o in path:
        if merged and merged[-1][2] == code and (code is not None
                                                 or abs(merged[-1][3] - o) <= LINE_TOLERANCE_HZ):
            merged[-1] = (merged[-1][0], b, code, merged[-1][3])
        else:
            merged.append((a, b, code, o))
    return merged


def describe_path(path):
    parts = []
    for a, b, code, offset in path:
        where = "carrier" if code == 0 else f"line {code}" if code is not None \
            else f"{offset / 1e3:+.2f} kHz"
        parts.append(f"{where} {a * 1e3:.0f}-{b * 1e3:.0f} ms")
    return ", ".join(parts) if parts else "no path"


def offset_before(track, time_s, span_s=3e-3, gap_s=0.5e-3):
    t = seconds(track)
    keep = (t >= time_s - span_s) & (t < time_s - gap_s)
    if not np.any(keep):
        return np.nan
    return float(np.median(track["loop_hz"][keep] - track["true_hz"][keep]))


def falselock_outcomes(directory, limit_s=1.0):
    """One outcome per force. A force clears when it is flagged, with any
    hypothesis code, and a carrier lock holds from within limit_s of it to the
    end with the last TRACK period on the carrier. It is decided when it
    cleared or the run went on to limit_s after it."""
    notes = load_case(directory)
    events = load_events(directory)
    info = load_bench(directory)
    counters = {int(e[0]): [int(v) for v in e[1:]] for e in notes.get("counters", [])}
    outcomes = []
    for entry in notes.get("force", []):
        c, start, cycle, state = int(entry[0]), float(entry[1]), int(entry[2]), int(entry[3])
        offset, code = float(entry[4]), int(entry[5])
        params = load_plant(directory, f"ch{c}")
        track = load_track(directory, c)
        lines = line_offsets(params)
        after = window(track, start)
        t = seconds(after)
        early = (t >= start + 2e-3) & (t < start + 10e-3)
        seen = float(np.median(after["loop_hz"][early] - after["true_hz"][early])) \
            if np.any(early) else np.nan
        flags = events_of(events, c, SRC_SUP, EV_FALSE_LOCK, cycle)
        early_flags = len(events_of(events, c, SRC_SUP, EV_FALSE_LOCK)) - len(flags)
        losses = events_of(events, c, SRC_SUP, EV_LOCK_LOSS, cycle)
        flag_times = [(int(f[0]) - cycle) / FS + start for f in flags]
        flag_s = flag_times[0] if flag_times else None
        codes = [int(a) for a in flags[:, 4]]

        # a flag raised while the NCO sat on the carrier is a false alarm
        carrier_flags = sum(1 for f in flag_times if classify(offset_before(track, f), lines) == 0)

        found = lock_time(after)
        periods = track_periods(after)
        last = None
        if periods:
            tail = window(after, max(periods[-1][0], periods[-1][1] - 10e-3), periods[-1][1])
            if len(tail["n"]):
                last = classify(float(np.median(tail["loop_hz"] - tail["true_hz"])), lines)
        cleared = (flag_s is not None and found is not None and found - start <= limit_s
                   and last == 0)
        end_s = float(t[-1]) if len(t) else start
        decided = cleared or end_s - start >= limit_s
        path = line_path(after, lines)
        back = None
        if cleared and path and path[-1][2] == 0:
            back = max(periods[-1][0], path[-1][0])
        tones = plant_tones(params)
        text = (f"forced in {'TRACK' if state == SUP_TRACK else 'PULL_IN'} onto line {code} "
                f"({offset / 1e3:+g} kHz) at {start * 1e3:.1f} ms, NCO at {seen / 1e3:+.2f} kHz "
                f"after the force, " +
                (f"flagged {(flag_s - start) * 1e3:.0f} ms later" if flag_s is not None
                 else "never flagged") +
                f", codes {codes} at " +
                "[" + ", ".join(f"{(f - start) * 1e3:.0f}" for f in flag_times) + "] ms" +
                f", {len(losses)} lock losses, NCO on {describe_path(path)}, " +
                describe_periods(periods, lines) +
                (f", carrier lock {(found - start) * 1e3:.0f} ms after the force"
                 if found is not None else ", no carrier lock at the end") +
                (f", TRACK on the carrier from {(back - start) * 1e3:.0f} ms after the force"
                 if back is not None else "") +
                f", run ends {(end_s - start) * 1e3:.0f} ms after the force" +
                ("" if decided else f", undecided before the {limit_s:g} s limit"))
        outcomes.append({
            "chan": c,
            "name": (f"seed {int(info['seed'])} chan {c}, " +
                     " + ".join(f"{f / 1e3:g} kHz at {m:.2f} rad" for f, m in tones) +
                     f", {params['cn0_db']:g} dB-Hz"),
            "code": code, "offset": offset, "seen": seen, "state": state,
            "on_line": bool(np.isfinite(seen) and abs(seen - offset) <= LINE_TOLERANCE_HZ),
            "flagged": flag_s is not None,
            "first_code": codes[0] if codes else None, "codes": codes,
            "cleared": cleared, "decided": decided, "counters": counters.get(c), "text": text,
            "flags": len(flags), "early_flags": early_flags, "carrier_flags": carrier_flags})
    return outcomes


def evaluate_falselock(directory, checker):
    """Forced false locks against use case 2: flagged and back on the carrier
    within 1 s. Near 1.8 rad a cross-product can be flagged with its mirror's
    code and cleared through a further line (sideband test section), so the
    code is reported and not required. The short case at 60 dB-Hz must clear
    with one flag when the first flag names the forced line."""
    misses = []
    info = load_bench(directory)
    single = info["case"] == "falselock_short"
    outcomes = falselock_outcomes(directory)
    # every channel of the bench is meant to be forced once
    planned = sorted(info["chan"])
    forced = sorted(o["chan"] for o in outcomes)
    checker.equal("forced channels", forced, planned)
    misses += [f"chan {c}: never forced, the channel did not reach the state of its force"
               for c in planned if c not in forced]
    for o in outcomes:
        print(f"falselock: {o['name']}: {o['text']}")
        if o["first_code"] is not None and o["first_code"] != o["code"]:
            print(f"falselock: {o['name']}: first flag with code {o['first_code']} for the "
                  f"forced line's {o['code']}, reported only")
        checker.true(f"{o['name']}: NCO on the forced line after the force", o["on_line"],
                     f"{o['seen']:.0f} Hz against {o['offset']:.0f} Hz")
        good = (checker.true(f"{o['name']}: false lock flagged", o["flagged"], o["text"])
                & checker.true(f"{o['name']}: decided within the run", o["decided"], o["text"])
                & checker.true(f"{o['name']}: carrier lock held within 1 s of the force",
                               o["cleared"], o["text"]))
        good &= checker.equal(f"{o['name']}: false-lock flags before the force",
                              o["early_flags"], 0)
        good &= checker.equal(f"{o['name']}: false-lock flags with the NCO on the carrier",
                              o["carrier_flags"], 0)
        if single and o["first_code"] == o["code"]:
            good &= checker.equal(f"{o['name']}: false-lock flags after the force", o["flags"], 1)
        if o["counters"] is not None:
            good &= checker.above(f"{o['name']}: false-lock counter", o["counters"][1], 1)
        if not good:
            misses.append(f"{o['name']}: {o['text']}")
    return misses


# =============================================================================
# Cycle slips
# =============================================================================

# PLL gains K1, K2, K3 (3.4.5), smoother shift and phase deviation leak (3.4.6)
SPEC_PLL = [(3.8179, 5.0241e-4, 3.3057e-8, 14, 15), (11.443, 4.5132e-3, 8.9003e-7, 13, 14),
            (38.017, 4.9817e-2, 3.2639e-5, 11, 12), (112.99, 0.44004, 8.5686e-4, 10, 10),
            (364.79, 4.5867, 2.8835e-2, 8, 9), (698.46, 16.815, 0.20241, 7, 8)]


def phase_dev_response(code, half_s, sign=1.0, span_s=0.15):
    """Phase deviation (cycles) of the linear loop of the tg_cloop section for
    one cycle of input phase over a triangular frequency pulse, with the
    smoother and leak of its phase deviation, and the peak phase error (rad)."""
    k1, k2, k3, shift, leak = SPEC_PLL[code]
    n = int(span_s / TICK)
    t = np.arange(n) * TICK
    start = 0.01
    u = np.clip((t - start) / half_s, 0.0, 2.0)
    phase = sign * np.where(u < 1.0, u * u / 2.0, 1.0 - (2.0 - u) ** 2 / 2.0)
    first = int(np.floor(LOOP_DELAY)) + 1
    part = first - LOOP_DELAY
    words = np.zeros(n)
    dev = np.zeros(n)
    worst = 0.0
    seen = freq = rate = smooth = smooth_rate = psi = 0.0
    for k in range(n):
        step = 0.0
        if k >= first:
            step += part * words[k - first]
        if k >= first + 1:
            step += (1.0 - part) * words[k - first - 1]
        seen += TICK * step
        error = 2 * np.pi * (phase[k] - seen)
        worst = max(worst, abs(error))
        old_rate = rate
        rate += k3 * error
        freq += old_rate + k2 * error
        words[k] = freq + k1 * error
        predicted = smooth + smooth_rate
        smooth = predicted + (freq - predicted) * 2.0 ** -shift
        smooth_rate += (freq - predicted) * 2.0 ** -(2 * shift + 2)
        psi += (words[k] - smooth) * TICK
        psi -= psi * 2.0 ** -leak
        dev[k] = psi
    return dev, worst


def expected_slips(code, half_s, sign, jump=1.0):
    """Slip count of the detector of the cycle slip section (tg_sup 3.5.7) on
    the linear loop's phase deviation for a plant slip of jump cycles, with the
    smoother settled before the pulse. A sign of 0 is a run without a pulse."""
    from tgmodel.slip import detect
    dev, worst = phase_dev_response(code, half_s, sign)
    count, direction = detect(dev * jump, jump)
    return count, direction, float(np.max(dev)) * jump, float(np.min(dev)) * jump, worst * jump


def evaluate_slip(directory, checker):
    notes = load_case(directory)
    events = load_events(directory)
    info = load_bench(directory)
    counters = {int(e[0]): [int(v) for v in e[1:]] for e in notes.get("counters", [])}
    misses = []
    applied = sorted(int(entry[0]) for entry in notes.get("slip", []))
    enabled = [int(entry[0]) for entry in notes.get("slip_chan", []) if int(entry[1])]
    checker.above("slip pulses applied", len(applied), 1)
    if "slip_chan" in notes:
        checker.equal("channels with a slip pulse, against the enabled channels", applied, enabled)
    commits = {int(e[0]): (int(e[1]), int(e[3])) for e in notes.get("commit", [])}
    for entry in notes.get("slip", []):
        c, start, half = int(entry[0]), float(entry[1]), float(entry[2])
        sign, cycle, before = int(entry[3]), int(entry[4]), int(entry[5])
        jump = float(entry[6]) if len(entry) > 6 else 1.0
        params = load_plant(directory, f"ch{c}")
        track = load_track(directory, c)
        code = info["chan"][c]["bw"]
        name = (f"slip {sign * jump:+g} cycle, {label(directory, c, params)}" if sign else
                f"no slip, {label(directory, c, params)}")
        if len(entry) > 8 and int(entry[8]) >= 0:
            committed, modulation = commits.get(c, (-1, -1))
            gap = (cycle - committed) / FS
            name += f", {gap * 1e3:.1f} ms after a commit to modulation {modulation}"
            checker.equal(f"{name}: commit noted", committed, int(entry[8]))
            checker.equal(f"{name}: modulation at the pulse", int(entry[7]), modulation)
            checker.above(f"{name}: cycles from the commit to the pulse", cycle - committed,
                          int(0.1 * FS))
        count, direction, high, low, worst = expected_slips(code, half, float(sign), jump)
        slips = events_of(events, c, SRC_SUP, EV_SLIP)
        after = slips[slips[:, 0] >= cycle]
        earlier = slips[slips[:, 0] < cycle]
        first_track = np.flatnonzero(track["state"] == SUP_TRACK)
        t = seconds(track)
        tail = window(track, start)
        in_track = float(np.mean(tail["state"] == SUP_TRACK))
        # COSTAS holds any of its P lock points, so the error is taken P-fold
        fold = dict(tail, error=tail["error"] * round(1.0 / jump))
        found = lock_time(fold)
        total = counters[c][0] - before if c in counters else None
        text = (f"model: {count} slip, phase deviation {low:+.3f} to {high:+.3f} cycles, "
                f"peak error {worst:.2f} rad; seen {len(after)} slip events "
                f"{[int(a) & 1 for a in after[:, 4]]}, counter +{total}, "
                f"{len(earlier)} before, TRACK {in_track:.3f} after")
        print(f"backend slip: {name}: {text}")
        good = (checker.equal(f"{name}: model slip count", count, 1 if sign else 0)
                & checker.equal(f"{name}: slip events after the pulse", len(after), count)
                & checker.equal(f"{name}: slip direction bits",
                                [int(a) & 1 for a in after[:, 4]], [int(d) for d in direction])
                & checker.equal(f"{name}: slip events in TRACK before the pulse",
                                len(earlier[earlier[:, 0] >= t[first_track[0]] * FS])
                                if len(first_track) else 0, 0)
                & checker.equal(f"{name}: fraction of time in TRACK after the pulse",
                                in_track, 1.0)
                & checker.true(f"{name}: carrier lock held to the end", found is not None))
        if total is not None:
            good &= checker.equal(f"{name}: slip counter increase", total, count)
        if not good:
            misses.append(f"{name}: {text}")
    return misses


def evaluate_hold35(directory, checker):
    """Lock held at 35 dB-Hz, and no slip event while it is held."""
    from tgmodel.loops import evaluate_hold
    failed = evaluate_hold(directory, checker)
    events = load_events(directory)
    for c in range(NUM_CHAN):
        slips = events_of(events, c, SRC_SUP, EV_SLIP, int(1.05 * FS))
        if not checker.equal(f"hold35 chan {c} slip events from 1.05 s", len(slips), 0) \
                and c not in failed:
            failed.append(c)
    return failed


EVALUATORS = {"dds": evaluate_dds, "tonedev": evaluate_tonedev, "ambig": evaluate_ambig,
              "fade": evaluate_fade, "narrow": evaluate_narrow, "edge": evaluate_edge,
              "sweep": evaluate_sweep, "index14": evaluate_index14, "uc2": evaluate_uc2,
              "falselock": evaluate_falselock, "falselock_short": evaluate_falselock,
              "slip": evaluate_slip, "hold35": evaluate_hold35}

# -----------------------------------------------------------------------------
# topcases.py : checks of the top-level commit, stall and corner cases
# -----------------------------------------------------------------------------

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy.special import jv

from tgmodel.dsp import FS, Checker
from tgmodel.loops import BANDWIDTHS, rms_phase_theory, carrier_cn0
from tgmodel.plant import load_plant, load_truth
from tgmodel import tones
from tgmodel.sc import active_steps, chain_model, chain_span, load_meas_case
from tgmodel.records import (CHAN_DELAY, EV_FALSE_LOCK, EV_LOCK_LOSS, EV_SLIP, EV_STATE,
                             FLAG_AMBIGUOUS, FLAG_FREE_RUN, LENGTHS, REC_EVENT, REC_MEAS,
                             SUP_TRACK, bench_passed, check_format, check_sequence,
                             decode_meas, header, loop_hertz, phase_cycles, plant_offset,
                             read_commits, read_values, read_word_file)

EV_COMMIT, EV_DETECT = 9, 10
SUP_SEARCH, SUP_COAST = 1, 4
LOOP_HOLD = 0
MOD_PM, MOD_BPSK = 0, 1
MAX_ROWS_PER_S = 390_400      # largest aggregate rate of the interface document
STALL_SHORT_S = 5e-3
AGC_SLOPE = 4095 / 80.0       # DAC LSB per dB of the VGA pair
APPLY_CYCLES = 1100           # a commit is active when the bench reads it back

# =============================================================================
# Run files
# =============================================================================


class Run:
    """Records, counters and bench marks of one top-level run. Bench cycles
    and plant indices are one count, and offset maps an ADC index to it."""

    def __init__(self, directory, checker, label):
        self.dir = Path(directory)
        self.label = label
        bench_passed(directory, checker, label)
        self.records, leftover = read_word_file(self.dir / "axis.txt")
        self.counters = read_values(self.dir / "top_counters.txt")
        self.outside = read_values(self.dir / "top_outside.txt")
        self.offset = plant_offset(self.counters)
        self.step = self.outside["epoch_step"] / 65536.0
        checker.equal(f"{label}: words after the last record", leftover, 0)
        checker.equal(f"{label}: records received", len(self.records), self.counters["records"])
        check_format(self.records, True, checker, label)
        check_sequence(self.records, self.counters["overflow"], checker, label)
        if self.records:
            checker.equal(f"{label}: next sequence number after the last record",
                          (self.records[-1]["words"][1] + 1) % (1 << 32),
                          self.counters["sequence_next"])
        checker.equal(f"{label}: records received and dropped against OUT_SEQUENCE",
                      len(self.records) + self.counters["overflow"],
                      self.counters["sequence_next"])
        self.meas = [decode_meas(r["words"]) for r in self.records
                     if header(r["words"][0])["rtype"] == REC_MEAS]
        self.events = []
        for r in self.records:
            head = header(r["words"][0])
            if head["rtype"] == REC_EVENT:
                self.events.append({"chan": head["chan"], "code": head["info"] & 0xF,
                                    "source": (head["info"] >> 8) & 3,
                                    "arg": r["words"][4] & 0xFFFF,
                                    "stamp": r["words"][2] | (r["words"][3] << 32)})
        self.marks = {}
        path = self.dir / "marks.txt"
        for line in (path.read_text().splitlines() if path.exists() else []):
            fields = line.split()
            value = int(fields[2]) if len(fields) > 2 else None
            self.marks[fields[1]] = (int(fields[0]) - self.offset, value)
        checker.equal(f"{label}: records without the free-run flag (PPS off)",
                      sum(1 for f in self.meas if not f["flags"] & FLAG_FREE_RUN), 0)

    def at(self, name):
        """ADC index of a bench mark, None if the run did not reach it."""
        return self.marks[name][0] if name in self.marks else None

    def channel(self, chan):
        return [f for f in self.meas if f["chan"] == chan]


def locked(fields):
    return fields["state"] == SUP_TRACK and fields["phase_lock"]


def check_agc_word(run, checker):
    """AGC word of every record against the DAC word at the port near the epoch."""
    dac = np.array([[int(v) for v in line.split()]
                    for line in (run.dir / "dac.txt").read_text().splitlines()])
    wrong = 0
    for fields in run.meas:
        bench = fields["epoch_time"] + run.offset
        nearby = dac[(dac[:, 0] >= bench - 64) & (dac[:, 0] <= bench + 64), 1]
        before = dac[dac[:, 0] <= bench - 64, 1]
        allowed = set(nearby.tolist()) | ({int(before[-1])} if len(before) else set())
        wrong += int(fields["agc_word"] not in allowed)
    checker.equal(f"{run.label}: records whose AGC word differs from the DAC port", wrong, 0)
    return dac


def print_events(events, limit=12):
    for e in events[:limit]:
        print(f"    chan {e['chan']} code {e['code']} arg {e['arg']:04x} at {e['stamp']}")


def phase_sigma(params, bandwidth):
    """Linear-theory phase error of the loop, cycles."""
    return rms_phase_theory(carrier_cn0(params["cn0_db"], params), bandwidth) / (2 * np.pi)


def adjacent_pairs(meas, step):
    """Records of consecutive epochs of one channel."""
    return [(a, b) for a, b in zip(meas[:-1], meas[1:])
            if abs(b["epoch_time"] - a["epoch_time"] - step) <= 16]


def counted_cycles(first, last):
    counted = (last["carrier_phase"] - first["carrier_phase"]) % (1 << 48)
    return phase_cycles(counted - (1 << 48) if counted >= (1 << 47) else counted)


def check_phase_steps(run, checker, chan, stem, exclude, least_pairs=3):
    """Doppler count of consecutive locked epochs against the truth, and
    against the loop frequency in the records. exclude lists ADC index
    ranges (fades) where the carrier is not tracked."""
    params = load_plant(run.dir, stem)
    truth = load_truth(run.dir, stem)
    pairs = [(a, b) for a, b in adjacent_pairs(run.channel(chan), run.step)
             if locked(a) and locked(b)
             and not any(lo <= b["epoch_time"] and a["epoch_time"] <= hi for lo, hi in exclude)]
    checker.above(f"{run.label}: consecutive locked epochs", len(pairs), least_pairs)
    worst_truth = 0.0
    worst_ratio = 0.0
    worst_freq = 0.0
    worst_freq_ratio = 0.0
    for a, b in pairs:
        bandwidth = BANDWIDTHS[max(a["bw"], b["bw"])]
        sigma = phase_sigma(params, bandwidth)
        counted = counted_cycles(a, b)
        begin = a["epoch_time"] + run.offset - CHAN_DELAY
        end = b["epoch_time"] + run.offset - CHAN_DELAY
        error = counted - tones.doppler_count(truth, params, begin, end)
        bound = 8 * sigma + 0.01
        if abs(error) / bound > worst_ratio:
            worst_ratio, worst_truth = abs(error) / bound, float(error)

        # the integrated phase follows the loop's own frequency
        seconds = (b["epoch_time"] - a["epoch_time"]) / FS
        integral = 0.5 * (loop_hertz(a) + loop_hertz(b)) * seconds
        freq_bound = bound + (0.3 * bandwidth + 2.0) * seconds
        if abs(counted - integral) / freq_bound > worst_freq_ratio:
            worst_freq_ratio, worst_freq = abs(counted - integral) / freq_bound, counted - integral
    print(f"    {len(pairs)} pairs, worst Doppler count error {worst_truth:+.5f} cycles "
          f"({worst_ratio:.2f} of its bound), worst phase against the frequency integral "
          f"{worst_freq:+.5f} cycles ({worst_freq_ratio:.2f} of its bound)")
    checker.below(f"{run.label}: Doppler count error of consecutive locked epochs, share of "
                  "8 sigma + 0.01 cycles", worst_ratio, 1.0)
    checker.below(f"{run.label}: integrated phase against the loop frequency, share of "
                  "8 sigma + 0.01 cycles + (0.3 B_L + 2 Hz) per epoch", worst_freq_ratio, 1.0)
    return pairs


def check_commit_spans(run, checker, chan, commits, stem):
    """The pair of epochs around each commit's apply shows no phase step."""
    params = load_plant(run.dir, stem)
    truth = load_truth(run.dir, stem)
    meas = run.channel(chan)
    for c in commits:
        index = c["cycle"] - run.offset
        span = [(a, b) for a, b in adjacent_pairs(meas, run.step)
                if a["epoch_time"] <= index + 1100 < b["epoch_time"]]
        if not span:
            checker.true(f"{run.label}: epochs around the commit '{c['what']}'", False)
            continue
        a, b = span[0]
        counted = counted_cycles(a, b)
        seconds = (b["epoch_time"] - a["epoch_time"]) / FS
        integral = 0.5 * (loop_hertz(a) + loop_hertz(b)) * seconds
        if a["state"] == SUP_COAST and b["state"] == SUP_COAST:
            # HOLD drives the NCO with the frequency integrator alone
            both_hold = a["mode"] == LOOP_HOLD and b["mode"] == LOOP_HOLD
            checker.true(f"{run.label}: loop in HOLD around '{c['what']}'", both_hold,
                         f"modes {a['mode']} and {b['mode']}")
            checker.below(f"{run.label}: phase step at '{c['what']}' against the HOLD "
                          "frequency, cycles", abs(counted - integral), 0.01)
            continue
        bandwidth = BANDWIDTHS[max(a["bw"], b["bw"])]
        bound = 8 * phase_sigma(params, bandwidth) + 0.01
        begin = a["epoch_time"] + run.offset - CHAN_DELAY
        end = b["epoch_time"] + run.offset - CHAN_DELAY
        error = counted - tones.doppler_count(truth, params, begin, end)
        checker.true(f"{run.label}: locked in TRACK on both epochs around '{c['what']}'",
                     locked(a) and locked(b))
        checker.below(f"{run.label}: phase step at '{c['what']}' against the truth, cycles",
                      abs(error), bound)


def check_hold_pairs(run, checker, chan):
    """In COAST the loop runs in HOLD on its frequency integrator alone, so the
    integrated phase of consecutive epochs follows the recorded frequency."""
    pairs = [(a, b) for a, b in adjacent_pairs(run.channel(chan), run.step)
             if a["state"] == SUP_COAST and b["state"] == SUP_COAST
             and a["mode"] == LOOP_HOLD and b["mode"] == LOOP_HOLD]
    worst = 0.0
    for a, b in pairs:
        seconds = (b["epoch_time"] - a["epoch_time"]) / FS
        integral = 0.5 * (loop_hertz(a) + loop_hertz(b)) * seconds
        worst = max(worst, abs(counted_cycles(a, b) - integral))
    print(f"    {len(pairs)} pairs in COAST, worst phase against the HOLD frequency "
          f"{worst:.5f} cycles")
    checker.below(f"{run.label}: integrated phase against the HOLD frequency in COAST, cycles",
                  worst, 0.01)
    return pairs


def tone_phase_errors(run, chan, stem, tone, meas):
    """Tone phase errors (cycles) of records against the truth."""
    truth = load_truth(run.dir, stem)
    errors = []
    for fields in meas:
        expected = tones.tone_phase(truth, tone, fields["epoch_time"] + run.offset - CHAN_DELAY)
        errors.append(float(tones.wrap(fields["tone_phase"][tone] / 2.0 ** 32 - expected)))
    return np.array(errors)


# =============================================================================
# Live commits
# =============================================================================


def commits_case(directory, checker, opts):
    run = Run(directory, checker, "commits")
    commits = read_commits(directory)
    lock = run.at("locked")
    checker.true("commits: channel locked", lock is not None)
    if lock is None:
        return
    fade = run.at("fade_start")
    regained = run.at("regained")
    quiet_end = fade if fade is not None else float("inf")

    # nothing but commits between lock and the fade
    bad = [e for e in run.events if lock < e["stamp"] < quiet_end
           and e["code"] in (EV_STATE, EV_FALSE_LOCK, EV_SLIP, EV_LOCK_LOSS, EV_DETECT)]
    checker.equal("commits: state, slip, false-lock, lock-loss or detection events between "
                  "lock and the fade", len(bad), 0)
    print_events(bad)

    # one commit event per modulation change, with the old and new modulation
    changes = [c for c in commits if c["what"].startswith("modulation")]
    seen = [e for e in run.events if e["code"] == EV_COMMIT and e["stamp"] > lock]
    checker.equal("commits: commit events after lock", len(seen), len(changes))
    wanted = [(MOD_PM, MOD_BPSK) if "PM to BPSK" in c["what"] else (MOD_BPSK, MOD_PM)
              for c in changes]
    got = [((e["arg"] >> 2) & 3, e["arg"] & 3) for e in seen]
    checker.true("commits: commit event arguments (old, new modulation)", got == wanted,
                 f"{got} against {wanted}")

    # the fade is left from memory, with no search
    if fade is not None:
        during = [e for e in run.events if e["stamp"] >= fade]
        searched = [e for e in during if e["code"] == EV_DETECT
                    or (e["code"] == EV_STATE and (e["arg"] & 7) == SUP_SEARCH)]
        checker.equal("commits: SEARCH entries or detections after the fade", len(searched), 0)
        checker.equal("commits: false locks after the fade",
                      sum(1 for e in during if e["code"] == EV_FALSE_LOCK), 0)
        states = [((e["arg"] >> 3) & 7, e["arg"] & 7) for e in during if e["code"] == EV_STATE]
        print(f"    state changes after the fade: {states}")
        checker.true("commits: TRACK regained after the fade", regained is not None)

    meas = run.channel(0)
    checker.true("commits: last record in TRACK with phase lock", bool(meas) and locked(meas[-1]))
    exclude = [(fade, regained if regained is not None else float("inf"))] if fade else []
    check_phase_steps(run, checker, 0, "top", exclude, opts.least_pairs)
    check_commit_spans(run, checker, 0, commits, "top")
    if fade is not None:
        checker.above("commits: consecutive records in COAST", len(check_hold_pairs(run, checker, 0)),
                      2)

    # each commit took effect in the records
    narrowed = [f for f in meas if f["bw"] == 0]
    if any("to 10 Hz" in c["what"] for c in commits):
        checker.true("commits: 10 Hz loop applied in the records", len(narrowed) > 0)
    toned = [c for c in commits if "tone 1 enabled" in c["what"]]
    for c in toned:
        applied = c["cycle"] - run.offset + APPLY_CYCLES
        after = [f for f in meas if f["epoch_time"] - run.step > applied and locked(f)]
        present = sum(1 for f in after if f["tone_present"] & 2)
        print(f"    tone 1 present in {present} of {len(after)} locked records of the epochs "
              "that open after the tone-set commit")
        checker.above("commits: locked records of epochs that open after the tone-set commit",
                      len(after), 2)
        checker.equal("commits: those records without tone 1 present", len(after) - present, 0)
    costas = [f for f in meas if f["mode"] == 4]
    if changes:
        checker.true("commits: Costas mode seen in the records", len(costas) > 0)


# =============================================================================
# Output stalls
# =============================================================================


def rows(record):
    return (len(record["words"]) + 1) // 2


def stamp_of(record):
    head = header(record["words"][0])
    if head["rtype"] in (REC_MEAS, REC_EVENT):
        return record["words"][2] | (record["words"][3] << 32)
    return None


def stall_case(directory, checker, opts):
    run = Run(directory, checker, "stall")
    for name in ("stall_short_start", "stall_short_end", "stall_long_start", "stall_long_end"):
        checker.true(f"stall: bench mark {name}", run.at(name) is not None)
    if run.at("stall_long_end") is None:
        return
    short = (run.at("stall_short_start"), run.at("stall_short_end"))
    long_ = (run.at("stall_long_start"), run.at("stall_long_end"))

    # rows produced while the short stall lasted, from the record stamps
    stamped = [(stamp_of(r), rows(r), r["words"][1]) for r in run.records]
    inside = sum(n for s, n, _ in stamped if s is not None and short[0] <= s < short[1])
    seconds = (short[1] - short[0]) / FS
    rate = inside / seconds
    print(f"    short stall {seconds * 1e3:.2f} ms: {inside} rows produced, {rate:.0f} rows/s "
          f"({rate / MAX_ROWS_PER_S:.1%} of {MAX_ROWS_PER_S}), FIFO level at its end "
          f"{run.marks.get('level_short', (0, None))[1]}")
    checker.above("stall: record rate during the short stall, share of the largest rate",
                  rate / MAX_ROWS_PER_S, 0.8)
    checker.above("stall: short stall length, s", seconds, STALL_SHORT_S - 1e-6)

    # no number skipped before the long stall began
    numbers = np.array([r["words"][1] for r in run.records], dtype=np.int64)
    stamps = np.array([s if s is not None else -1 for s, _, _ in stamped], dtype=np.int64)
    gaps = np.diff(numbers) - 1
    before = [k for k in range(len(gaps)) if gaps[k] != 0 and stamps[k + 1] < long_[0]]
    checker.equal("stall: sequence gaps before the long stall", len(before), 0)
    overflow = run.counters["overflow"]
    dropped = int(np.sum(gaps))
    print(f"    long stall {(long_[1] - long_[0]) / FS * 1e3:.2f} ms: OUT_OVERFLOW {overflow}, "
          f"sequence gaps {dropped} in {int(np.sum(gaps != 0))} places")
    checker.above("stall: records dropped in the long stall", overflow, 1)


# =============================================================================
# Corner cases
# =============================================================================


def corners_case(directory, checker, opts):
    run = Run(directory, checker, "corners")
    dac = check_agc_word(run, checker)
    lock = run.at("locked")
    checker.true("corners: channel locked", lock is not None)
    if lock is None:
        return
    params = load_plant(directory, "top")
    bursts = run.at("bursts_start")
    quiet_end = bursts if bursts is not None else float("inf")
    after = [e for e in run.events if e["stamp"] > lock]

    checker.equal("corners: false-lock events after lock",
                  sum(1 for e in after if e["code"] == EV_FALSE_LOCK), 0)
    bad = [e for e in after if e["stamp"] < quiet_end
           and e["code"] in (EV_STATE, EV_SLIP, EV_LOCK_LOSS, EV_DETECT)]
    checker.equal("corners: state, slip, lock-loss or detection events before the clipping "
                  "bursts", len(bad), 0)
    print_events(bad)
    searched = [e for e in after if e["code"] == EV_DETECT
                or (e["code"] == EV_STATE and (e["arg"] & 7) == SUP_SEARCH)]
    checker.equal("corners: SEARCH entries or detections after lock", len(searched), 0)
    if bursts is not None:
        states = [((e["arg"] >> 3) & 7, e["arg"] & 7) for e in after
                  if e["code"] == EV_STATE and e["stamp"] >= bursts]
        print(f"    state changes from the bursts on: {states}")
    meas = run.channel(0)
    checker.true("corners: last record in TRACK with phase lock", bool(meas) and locked(meas[-1]))

    # tone phase in TRACK in each segment, without the epochs that hold a step
    steps = [run.at(n) for n in ("index_14", "agc_down", "agc_up", "bursts_start")]
    steps = [s for s in steps if s is not None]
    segments = [("index 1.4 rad", "index_14", "agc_down"), ("AGC 30 dB down", "agc_down", "agc_up"),
                ("AGC 30 dB up", "agc_up", "bursts_start")]
    bound = 6 * tones.tone_phase_sigma(params, 0, run.step / FS) + 0.01
    for title, first, last in segments:
        start = run.at(first)
        if start is None:
            continue
        stop = run.at(last) if run.at(last) is not None else float("inf")
        chosen = [f for f in meas if start < f["epoch_time"] - run.step and f["epoch_time"] < stop
                  and locked(f) and f["tone_present"] & 1
                  and not any(f["epoch_time"] - run.step <= s < f["epoch_time"] for s in steps)]
        checker.above(f"corners: locked records with the tone, {title}", len(chosen), 1)
        if chosen:
            errors = tone_phase_errors(run, 0, "top", 0, chosen)
            checker.below(f"corners: tone phase error, {title}, cycles",
                          float(np.max(np.abs(errors))), bound)

    # the AGC word moves by the step and steps down under clipping
    def word_at(index):
        rows_before = dac[dac[:, 0] <= index + run.offset, 1]
        return int(rows_before[-1]) if len(rows_before) else None

    if run.at("agc_up") is not None:
        start = word_at(run.at("agc_down"))
        low = word_at(run.at("agc_up"))
        back = word_at(run.at("bursts_start"))
        rise = (low - start) / AGC_SLOPE
        print(f"    AGC words: {start} before the step down, {low} 30 ms after it, {back} 30 ms "
              f"after the step up ({rise:+.2f} dB)")
        checker.below("corners: AGC gain change after the 30 dB step down, dB from 30",
                      abs(rise - 30.0), 1.0)
        checker.below("corners: AGC word after the step back up, LSB from the first",
                      abs(back - start), 1.0 * AGC_SLOPE)
    if bursts is not None and run.at("bursts_end") is not None:
        first = word_at(bursts)
        window = dac[(dac[:, 0] >= bursts + run.offset)
                     & (dac[:, 0] <= run.at("bursts_end") + run.offset), 1]
        lowest = int(window.min()) if len(window) else first
        print(f"    AGC word {first} before the bursts, lowest {lowest} during them")
        checker.above("corners: AGC steps down during the clipping bursts, LSB", first - lowest,
                      16)


# =============================================================================
# Range with the uplink reference
# =============================================================================


def range_case(directory, checker, opts):
    run = Run(directory, checker, "range")
    lock = run.at("locked")
    checker.true("range: channel locked", lock is not None)
    if lock is None:
        return
    params = load_plant(directory, "top")
    delay = run.marks["range_delay_x100"][1] / 100.0
    ref_freq = round(params["tone"][0]["freq"] / FS * 2.0 ** 48)
    expected = ref_freq / 2.0 ** 48 * (delay + CHAN_DELAY)
    meas = run.channel(0)
    tracked = [f for f in meas if locked(f)]
    bandwidth = BANDWIDTHS[tracked[-1]["bw"] if tracked else 0]
    chosen = [f for f in meas if locked(f) and f["epoch_time"] > lock + 5.0 / bandwidth * FS]
    checker.above("range: settled records in TRACK", len(chosen), opts.least_records)
    if not chosen:
        return
    flagged = [f for f in chosen if f["flags"] & FLAG_AMBIGUOUS or (f["tone_present"] & 7) != 7]
    checker.equal("range: records with the ambiguity flag or a tone absent", len(flagged), 0)
    values = np.array([f["range"] / 2.0 ** 32 for f in chosen if not f["flags"] & FLAG_AMBIGUOUS])
    if len(values) == 0:
        return
    bound = 6 * tones.tone_phase_sigma(params, 0, run.step / FS) + 0.01
    print(f"    range over {len(values)} epochs: {values.min():.5f} to {values.max():.5f} cycles of "
          f"tone 0, expected {expected:.5f} (delay {delay} samples plus {CHAN_DELAY})")
    checker.below("range: error against the fixed delay, cycles of tone 0",
                  float(np.max(np.abs(values - expected))), bound)
    checker.below("range: spread over successive epochs, cycles of tone 0",
                  float(values.max() - values.min()), 2 * bound)


# =============================================================================
# Epoch schedule stopped and restarted
# =============================================================================

S_MIN = 32_768               # least epoch step, cycles
EPOCH_LEAD = 32              # first epoch of a schedule after its start
RESTART_AMPLITUDE_TOLERANCE = 0.1
FLAGS_EXPECTED = FLAG_FREE_RUN


def frame_ceil(value):
    return -(-value // 16) * 16


def read_restarts(directory):
    """Stop and start cycles of every schedule, as ADC indices."""
    info = {"trials": []}
    for line in Path(directory, "restarts.txt").read_text().splitlines():
        fields = line.split()
        values = [int(v) for v in fields[1:]]
        if fields[0] == "trial":
            info["trials"].append(dict(zip(("delay", "epoch", "stop", "start"), values)))
        elif fields[0] == "first":
            info["first"] = dict(zip(("stop", "start"), values))
        else:
            info[fields[0]] = values[0]
    return info


def restart_epochs(info, step):
    """Epochs the restart rule issues from the first schedule of the run on,
    with their index j. A schedule stops in the cycle of its stop write and
    issues E_j only when E_j is at or before that cycle."""
    starts = [info["first"]["start"]] + [t["start"] for t in info["trials"]]
    stops = [t["stop"] for t in info["trials"]] + [info["end"]]
    issued = []
    last = None
    for start, stop in zip(starts, stops):
        position = start + EPOCH_LEAD
        if last is not None:
            position = max(position, last + S_MIN)
        first = frame_ceil(position)
        j = 0
        while first + j * step <= stop:
            issued.append((first + j * step, j))
            j += 1
        if j:
            last = issued[-1][0]
    return issued


def restart_meas(run, chan):
    """Measurement records of one channel with the tone amplitudes."""
    found = []
    for r in run.records:
        words = r["words"]
        head = header(words[0])
        if head["rtype"] != REC_MEAS or head["chan"] != chan:
            continue
        fields = decode_meas(words)
        fields["tone_amplitude"] = [words[18] & 0xFFFF, words[18] >> 16, words[19] & 0xFFFF,
                                    words[19] >> 16, words[20] & 0xFFFF]
        found.append(fields)
    return found


def restart_case(directory, checker, opts):
    run = Run(directory, checker, "restart")
    info = read_restarts(directory)
    case = load_meas_case(directory)
    params = load_plant(directory, "top")
    truth = load_truth(directory, "top")
    step = info["step_cycles"]
    epoch_s = step / FS
    expected = restart_epochs(info, step)
    index_of = dict(expected)
    first_epoch = expected[0][0] if expected else None
    checker.above("restart: epochs placed by the rule", len(expected), 3 * len(info["trials"]))
    for trial in info["trials"]:
        following = [e for e, _ in expected if e > trial["epoch"]]
        print(f"    d = {trial['delay']}: epoch {trial['epoch']}, stop {trial['stop']}, start "
              f"{trial['start']}, next epoch by the rule "
              f"{following[0] if following else None}")

    # tone amplitude on the PM quadrature output, from the ADC amplitude
    # through the front's gain of 2 and the channel filter's unity gain
    carrier = 2.0 * info["adc_amplitude"]
    amplitude = []
    for k, entry in enumerate(params["tone"]):
        value = 2 * carrier * jv(1, entry["index"])
        for other, rest in enumerate(params["tone"]):
            if other != k:
                value *= jv(0, rest["index"])
        amplitude.append(value)

    for c in range(4):
        label = f"restart chan {c}"
        meas = restart_meas(run, c)
        seen_epochs = [f["epoch_time"] for f in meas]
        late = set()
        for trial in info["trials"]:
            following = [e for e in seen_epochs if e > trial["stop"]]
            if following:
                late.add(following[0])
        wanted = [e for e, _ in expected]
        checker.equal(f"{label}: epochs of the records against the restart rule",
                      len(seen_epochs) == len(wanted) and seen_epochs == wanted, True)
        if seen_epochs != wanted:
            missing = sorted(set(wanted) - set(seen_epochs))[:4]
            extra = sorted(set(seen_epochs) - set(wanted))[:4]
            print(f"    {label}: epochs missing {missing}, not by the rule {extra}")
        checker.equal(f"{label}: records whose epoch index j differs from the rule",
                      sum(1 for f in meas if index_of.get(f["epoch_time"]) != f["epoch_index"]), 0)
        checker.equal(f"{label}: records with flags other than FREE_RUN",
                      sum(1 for f in meas if f["epoch_time"] != first_epoch
                          and f["flags"] != FLAGS_EXPECTED), 0)
        checker.equal(f"{label}: records outside SEARCH or with an NCO phase other than 0",
                      sum(1 for f in meas if f["state"] != SUP_SEARCH or f["carrier_phase"]), 0)

        # every record but the first one, whose sum starts with the channel
        compared = [f for f in meas if f["epoch_time"] != first_epoch]
        checker.above(f"{label}: records compared", len(compared), len(wanted) - 1)
        worst_phase = [0.0] * 5
        worst_amplitude = [0.0] * 5
        absent = 0
        range_wrong = 0
        flag_wrong = 0
        truth_wrong = 0
        range_error = 0.0
        restart_error = {}
        for fields in compared:
            index = fields["epoch_time"] + run.offset - CHAN_DELAY
            psi_truth = []
            for k in range(5):
                phase = float(tones.tone_phase(truth, k, index))
                error = abs(float(tones.wrap(fields["tone_phase"][k] / 2.0 ** 32 - phase)))
                worst_phase[k] = max(worst_phase[k], error)
                if fields["epoch_time"] in late:
                    restart_error[fields["epoch_time"]] = max(
                        restart_error.get(fields["epoch_time"], 0.0), error)
                seen_amplitude = fields["tone_amplitude"][k] / amplitude[k] - 1.0
                worst_amplitude[k] = max(worst_amplitude[k], abs(seen_amplitude))
                psi_truth.append(int(round((-phase % 1.0) * 2.0 ** 32)) % (1 << 32))
            absent += int(fields["tone_present"] != 31)
            psi = [(-fields["tone_phase"][k]) % (1 << 32) for k in range(5)]
            ambiguous, resolved, active = chain_model(case, c, psi, fields["tone_present"])
            flag_wrong += int(bool(fields["flags"] & FLAG_AMBIGUOUS) != ambiguous)
            range_wrong += int(fields["range"] != resolved)
            truth_ambiguous, truth_range, _ = chain_model(case, c, psi_truth, 31)
            truth_wrong += int(truth_ambiguous)
            if not ambiguous and not truth_ambiguous:
                span = chain_span(case, c, active)
                difference = np.mod((fields["range"] - truth_range) / 2.0 ** 32 + 2.0 ** 15,
                                    2.0 ** 16) - 2.0 ** 15
                range_error = max(range_error, abs(float(tones.wrap(difference / span)) * span))
        for k in range(5):
            bound = 6 * tones.tone_phase_sigma(params, k, epoch_s) + 0.01
            checker.below(f"{label}: tone {k} phase error against the plant, cycles",
                          worst_phase[k], bound)
            checker.below(f"{label}: tone {k} amplitude against {amplitude[k]:.1f}, relative",
                          worst_amplitude[k], RESTART_AMPLITUDE_TOLERANCE)
        if restart_error:
            print(f"    {label}: largest tone phase error at the epoch after each stop: "
                  + ", ".join(f"{e}: {v:.4f}" for e, v in sorted(restart_error.items())))
        checker.equal(f"{label}: records with a tone not present", absent, 0)
        checker.equal(f"{label}: records whose ambiguity flag differs from the chain on their "
                      f"own phases", flag_wrong, 0)
        checker.equal(f"{label}: records whose range differs from the chain on their own "
                      f"phases", range_wrong, 0)
        checker.equal(f"{label}: records whose chain on the plant phases is ambiguous",
                      truth_wrong, 0)
        last = case["step"][(c, active_steps(case, c)[-1])]
        sigma = tones.tone_phase_sigma(params, last["tone_a"], epoch_s)
        checker.below(f"{label}: range error against the plant, cycles of the last step",
                      range_error, 6 * sigma + 0.01)


# =============================================================================
# Command line
# =============================================================================

CASES = {"commits": commits_case, "stall": stall_case, "corners": corners_case,
         "range": range_case, "restart": restart_case}


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.topcases")
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--dir", required=True)
    parser.add_argument("--least-pairs", type=int, default=3,
                        help="commits: least pairs of consecutive locked epochs")
    parser.add_argument("--least-records", type=int, default=4,
                        help="range: least settled records in TRACK")
    opts = parser.parse_args(argv)
    checker = Checker(f"top {opts.case}")
    CASES[opts.case](opts.dir, checker, opts)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main())

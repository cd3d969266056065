# -----------------------------------------------------------------------------
# stale.py : checks of work made stale by setting commits
# -----------------------------------------------------------------------------

import argparse
import sys
from pathlib import Path

import numpy as np

from tgmodel.dsp import FS, Checker
from tgmodel.loops import BANDWIDTHS, load_track
from tgmodel.plant import load_plant, load_truth
from tgmodel import tones
from tgmodel.records import (CHAN_DELAY, EV_FALSE_LOCK, EV_STATE, SUP_TRACK, bench_passed,
                             loop_hertz)
from tgmodel.topcases import EV_DETECT, Run, locked, print_events

SUP_PULL_IN, SUP_COAST = 2, 4

# A look of one frame takes 4096 samples of its channel at R_ACQ, one in 128
# ADC cycles, so no look of a new setting ends sooner after its commit.
LOOK_CYCLES = 4096 * 128
SETTLE_TIME_CONSTANTS = 5.0

TOP_PHASES = ("queued", "running", "sideband")
LINE_TOLERANCE_HZ = 1500.0    # half the spacing of the closest lines
GROUP_DELAY = 52              # channel filter of the back-end bench, cycles

# =============================================================================
# Shared rules
# =============================================================================


def stale_events(events, chan, begin, end):
    """Events of one channel in [begin, end) that only the old setting's work
    can produce: a detection, a false-lock verdict or a lock state."""
    found = []
    for e in events:
        if e["chan"] != chan or not begin <= e["stamp"] < end:
            continue
        if e["code"] in (EV_DETECT, EV_FALSE_LOCK):
            found.append(e)
        elif e["code"] == EV_STATE and (e["arg"] & 7) in (SUP_PULL_IN, SUP_TRACK, SUP_COAST):
            found.append(e)
    return found


def check_lock_frequency(checker, label, meas, truth, params, offset, begin, end):
    """Loop frequency of settled records in TRACK with phase lock against the
    true carrier, between ADC indices begin and end."""
    chosen = [f for f in meas if begin <= f["epoch_time"] < end and locked(f)]
    chosen = [f for f in chosen
              if f["epoch_time"] >= begin + SETTLE_TIME_CONSTANTS / BANDWIDTHS[f["bw"]] * FS]
    checker.above(f"{label}: settled records in TRACK with phase lock", len(chosen), 1)
    if not chosen:
        return
    index = np.array([f["epoch_time"] for f in chosen], dtype=float) + offset - CHAN_DELAY
    seen = np.array([loop_hertz(f) for f in chosen])
    expected = tones.baseband_frequency(truth, params, index)
    bound = 0.3 * max(BANDWIDTHS[f["bw"]] for f in chosen) + 2.0
    checker.below(f"{label}: loop frequency error against the true carrier, Hz",
                  float(np.max(np.abs(seen - expected))), bound)


# =============================================================================
# Top level
# =============================================================================


def top_look(run, checker):
    """A commit of a new nominal while the fourth look is transformed abandons
    that look, so no detection or lock state follows until a look of the new
    setting can end."""
    third, commit = run.at("look_third"), run.at("look_commit")
    applied, end = run.at("look_applied"), run.at("look_end")
    checker.true("stale look: commit applied and watched",
                 None not in (third, commit, applied, end))
    if None in (third, commit, applied, end):
        return
    checker.above("stale look: cycles from the end of the third look to the commit, against "
                  "one look's capture", applied - third, LOOK_CYCLES)
    early = stale_events(run.events, 0, commit, applied + LOOK_CYCLES)
    checker.equal("stale look: detections, verdicts or lock states before a look of the new "
                  "setting can end", len(early), 0)
    print_events(early)
    checker.above("stale look: run end against the end of a look of the new setting", end,
                  applied + LOOK_CYCLES)
    print(f"    commit applied {applied - third} cycles after the third look was seen to end")


def top_case(directory, checker):
    run = Run(directory, checker, "stale")
    if run.at("look_start") is not None:
        top_look(run, checker)
        return
    params = load_plant(directory, "top")
    truth = load_truth(directory, "top")
    meas = run.channel(0)
    # each phase ends where the next one starts, the running phase at the force
    ends = [run.at("restart_disable"), run.at("force"), float("inf")]
    ends = [float("inf") if end is None else end for end in ends]

    for phase, end in zip(TOP_PHASES, ends):
        label = f"stale {phase}"
        disabled = run.at(f"{phase}_disabled")
        commit = run.at(f"{phase}_commit")
        checker.true(f"{label}: retune reached", disabled is not None and commit is not None)
        if disabled is None or commit is None:
            continue
        early = stale_events(run.events, 0, disabled, commit + LOOK_CYCLES)
        checker.equal(f"{label}: detections, verdicts or lock states before a look of the "
                      "new setting can end", len(early), 0)
        print_events(early)
        flagged = [e for e in run.events if e["chan"] == 0 and e["code"] == EV_FALSE_LOCK
                   and disabled <= e["stamp"] < end]
        checker.equal(f"{label}: false-lock events after the retune", len(flagged), 0)
        print_events(flagged)
        lock = run.at(f"{phase}_locked")
        checker.true(f"{label}: locked under the new setting", lock is not None)
        if lock is not None:
            check_lock_frequency(checker, label, meas, truth, params, run.offset, lock, end)
    if meas:
        checker.true("stale: last record in TRACK with phase lock", locked(meas[-1]))


# =============================================================================
# Back end
# =============================================================================

# A sideband test integrates for 25 ms and its fit takes at most 100,000
# cycles, so a verdict of a test running at a commit comes no later than that.
WINDOW_CYCLES = round(25e-3 * FS)
FIT_CYCLES = 100_000


def backend_events(directory):
    """events.txt of the back-end bench as dicts with the keys of the top run."""
    events = []
    for line in Path(directory, "events.txt").read_text().splitlines():
        if line.strip():
            cycle, source, chan, code, arg = (int(v) for v in line.split())
            events.append({"stamp": cycle, "source": source, "chan": chan, "code": code,
                           "arg": arg})
    return events


def verdict_bound(tracks, chan, commit):
    """Last cycle at which a test running at the commit can give its verdict.
    A lone channel forced in PULL_IN starts its first test at its TRACK entry."""
    if chan in tracks and tracks[chan] <= commit < tracks[chan] + WINDOW_CYCLES + FIT_CYCLES:
        return tracks[chan] + WINDOW_CYCLES + FIT_CYCLES
    return commit + WINDOW_CYCLES + FIT_CYCLES


def false_locks(events, chan, begin, end=float("inf")):
    return [e for e in events if e["chan"] == chan and e["code"] == EV_FALSE_LOCK
            and begin <= e["stamp"] < end]


def check_retune(checker, label, events, fields, end_fields, hold, tracks, stop):
    disabled, enabled = int(fields[2]), int(fields[3])
    early = stale_events(events, int(fields[1]), disabled, enabled + LOOK_CYCLES)
    checker.equal(f"{label}: detections, verdicts or lock states before a look of the "
                  "new setting can end", len(early), 0)
    print_events(early)
    flagged = false_locks(events, int(fields[1]), disabled)
    checker.equal(f"{label}: false-lock events after the disable", len(flagged), 0)
    print_events(flagged)
    decided = max(enabled + LOOK_CYCLES, verdict_bound(tracks, int(fields[1]), disabled))
    checker.above(f"{label}: run end against the cycle by which a stale look or verdict "
                  "would be seen", stop, decided)
    if hold:
        checker.true(f"{label}: held on the carrier in TRACK under the new setting",
                     end_fields is not None and end_fields[2] == "1")
    else:
        print(f"    {label}: the hold on the carrier under the new setting is not part of "
              "this form")


def check_quiet(checker, label, directory, events, chan, at, forced_hz):
    """A commit of a new setting discards the test running at it, so no
    verdict or step follows until a test of the new setting can end. Returns
    the NCO offsets from the carrier after the commit."""
    quiet_end = at + WINDOW_CYCLES
    flagged = false_locks(events, chan, at, quiet_end)
    checker.equal(f"{label}: false-lock events before a test of the new setting can end",
                  len(flagged), 0)
    print_events(flagged)
    track = load_track(directory, chan)
    after = track["n"] >= at - GROUP_DELAY
    offset = track["loop_hz"][after] - track["true_hz"][after]
    checker.above(f"{label}: tracking samples after the commit", int(np.sum(after)), 1)
    if not np.any(after):
        return offset
    # the line held at the commit, carrier or forced line
    held = 0.0 if abs(offset[0]) <= abs(offset[0] - forced_hz) else forced_hz
    quiet = track["n"][after] < quiet_end - GROUP_DELAY
    checker.below(f"{label}: NCO distance from the line held at the commit "
                  f"({held:+.0f} Hz) before a test of the new setting can end, Hz",
                  float(np.max(np.abs(offset[quiet] - held))), LINE_TOLERANCE_HZ)
    return offset


def check_tone(checker, label, directory, events, fields, end_fields, tracks, stop):
    """After the quiet span the NCO stays on the carrier or the forced line,
    because a step in units of the new tone would leave it 4 kHz from the
    carrier."""
    chan = int(fields[1])
    at, old_hz, new_hz, forced_hz = int(fields[2]), *map(float, fields[3:6])
    offset = check_quiet(checker, label, directory, events, chan, at, forced_hz)
    if len(offset):
        away = np.minimum(np.abs(offset), np.abs(offset - forced_hz))
        wrong = forced_hz * (1.0 - new_hz / old_hz)
        print(f"    channel {chan}: forced line {forced_hz:+.0f} Hz, a step in the new tone's "
              f"units would leave the NCO at {wrong:+.0f} Hz")
        checker.below(f"{label}: NCO distance from both the carrier and the forced line after "
                      "the tone commit, Hz", float(np.max(away)), LINE_TOLERANCE_HZ)
    checker.above(f"{label}: run end against the cycle by which a stale verdict would be seen",
                  stop, verdict_bound(tracks, chan, at))
    checker.true(f"{label}: watched after the tone commit",
                 end_fields is not None and end_fields[2] == "1")


def check_nominal(checker, label, directory, events, fields, tracks, stop):
    chan, at, forced_hz = int(fields[1]), int(fields[2]), float(fields[3])
    check_quiet(checker, label, directory, events, chan, at, forced_hz)
    checker.above(f"{label}: run end against the cycle by which a stale verdict would be seen",
                  stop, verdict_bound(tracks, chan, at))


def check_look(checker, label, events, fields, looks, stop):
    """A commit while a look is transformed abandons it, so no detection or
    lock state follows until a look of the new setting can end."""
    chan, at, look_end, count = int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4])
    ended = [cycle for c, cycle, n in looks if c == chan and cycle < at]
    checker.true(f"{label}: commit after the look that ended at {look_end} with no look "
                 "ended since", ended and ended[-1] == look_end)
    checker.above(f"{label}: cycles from the end of the last look to the commit, against "
                  "one look's capture", at - look_end, LOOK_CYCLES)
    early = stale_events(events, chan, at, at + LOOK_CYCLES)
    checker.equal(f"{label}: detections, verdicts or lock states before a look of the new "
                  "setting can end", len(early), 0)
    print_events(early)
    checker.above(f"{label}: run end against the end of a look of the new setting",
                  stop, at + LOOK_CYCLES)
    print(f"    {label}: commit {at - look_end} cycles after look {count} ended")


def check_skipped(checker, label, kind, events, chan, at, tracks, stop):
    """A run without the commit shows that the case would give the event
    that the commit must suppress."""
    if kind == "stale_look":
        end = at + LOOK_CYCLES
        seen = [e for e in events if e["chan"] == chan and e["code"] == EV_DETECT
                and at <= e["stamp"] < end]
        what = "detections"
    else:
        end = verdict_bound(tracks, chan, at)
        seen = false_locks(events, chan, at, end)
        what = "false-lock events"
    print_events(seen)
    checker.above(f"{label}: {what} without the commit, up to the cycle by which they "
                  "must come", len(seen), 1)
    checker.above(f"{label}: run end against that cycle", stop, end)


def backend_case(directory, checker):
    bench_passed(directory, checker, "stale")
    events = backend_events(directory)
    case = Path(directory, "bench.txt").read_text().split()[1]
    lines = [line.split() for line in Path(directory, "stale.txt").read_text().splitlines()]
    form = next(f for f in lines if f[0] == "form")
    hold = int(form[1]) > 0
    ends = {int(f[1]): f for f in lines if f[0] == "end"}
    tracks = {int(f[1]): int(f[2]) for f in lines if f[0] == "track"}
    looks = [(int(f[1]), int(f[2]), int(f[3])) for f in lines if f[0] == "looks"]
    stops = [int(f[1]) for f in lines if f[0] == "stop"]
    checker.true("stale: stop line written", len(stops) == 1)
    stop = stops[0] if stops else 0
    skipped = [f for f in lines if f[0] == "skipped"]
    commits = [f for f in lines if f[0] in ("retune", "tone", "nominal", "look")]
    checker.above("stale: channels given a commit or its calibration point",
                  len(commits) + len(skipped), 1)
    checker.equal("stale: channels given a commit against channels planned",
                  len(commits) + len(skipped), len(ends))
    for fields in skipped:
        chan = int(fields[1])
        check_skipped(checker, f"stale channel {chan}, commit left out", case, events, chan,
                      int(fields[2]), tracks, stop)
    for fields in commits:
        chan = int(fields[1])
        label = f"stale channel {chan}"
        if fields[0] == "retune":
            check_retune(checker, label, events, fields, ends.get(chan), hold, tracks, stop)
        elif fields[0] == "tone":
            check_tone(checker, label, directory, events, fields, ends.get(chan), tracks, stop)
        elif fields[0] == "nominal":
            check_nominal(checker, label, directory, events, fields, tracks, stop)
        else:
            check_look(checker, label, events, fields, looks, stop)


# =============================================================================
# Entry
# =============================================================================

CASES = {"top": top_case, "backend": backend_case}


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.stale")
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--dir", required=True)
    opts = parser.parse_args(argv)
    checker = Checker(f"stale {opts.case}")
    CASES[opts.case](opts.dir, checker)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main())

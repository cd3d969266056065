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


def top_case(directory, checker):
    run = Run(directory, checker, "stale")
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


def backend_events(directory):
    """events.txt of the back-end bench as dicts with the keys of the top run."""
    events = []
    for line in Path(directory, "events.txt").read_text().splitlines():
        if line.strip():
            cycle, source, chan, code, arg = (int(v) for v in line.split())
            events.append({"stamp": cycle, "source": source, "chan": chan, "code": code,
                           "arg": arg})
    return events


def backend_case(directory, checker):
    bench_passed(directory, checker, "stale")
    events = backend_events(directory)
    lines = [line.split() for line in Path(directory, "stale.txt").read_text().splitlines()]
    ends = {int(f[1]): f for f in lines if f[0] == "end"}
    commits = [f for f in lines if f[0] in ("retune", "tone")]
    checker.above("stale: channels given a commit after the force", len(commits), 1)
    checker.equal("stale: channels given a commit against channels planned", len(commits),
                  len(ends))
    for fields in commits:
        chan = int(fields[1])
        label = f"stale channel {chan}"
        flagged = [e for e in events if e["chan"] == chan and e["code"] == EV_FALSE_LOCK
                   and e["stamp"] >= int(fields[2])]
        if fields[0] == "retune":
            disabled, enabled = int(fields[2]), int(fields[3])
            early = stale_events(events, chan, disabled, enabled + LOOK_CYCLES)
            checker.equal(f"{label}: detections, verdicts or lock states before a look of the "
                          "new setting can end", len(early), 0)
            print_events(early)
            checker.equal(f"{label}: false-lock events after the disable", len(flagged), 0)
            print_events(flagged)
            checker.true(f"{label}: held on the carrier in TRACK under the new setting",
                         chan in ends and ends[chan][2] == "1")
            continue

        # A verdict of the old tone set is discarded, or steps by the old
        # frequency, so the NCO stays on the forced line or on the carrier.
        at, old_hz, new_hz, forced_hz = int(fields[2]), *map(float, fields[3:6])
        track = load_track(directory, chan)
        after = track["n"] >= at - GROUP_DELAY
        offset = track["loop_hz"][after] - track["true_hz"][after]
        away = np.minimum(np.abs(offset), np.abs(offset - forced_hz))
        wrong = forced_hz * (1.0 - new_hz / old_hz)
        print(f"    channel {chan}: forced line {forced_hz:+.0f} Hz, a step in the new tone's "
              f"units would leave the NCO at {wrong:+.0f} Hz, {len(flagged)} false-lock events "
              "after the commit")
        checker.above(f"{label}: tracking samples after the tone commit", int(np.sum(after)), 1)
        checker.below(f"{label}: NCO distance from both the carrier and the forced line after "
                      "the tone commit, Hz", float(np.max(away)) if len(away) else np.inf,
                      LINE_TOLERANCE_HZ)
        checker.true(f"{label}: watched after the tone commit", chan in ends and ends[chan][2] == "1")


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

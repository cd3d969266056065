#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# falselock_top.py : forced false lock of a top-level run against the model
# -----------------------------------------------------------------------------

import argparse
import sys
from pathlib import Path

from tgmodel import tones
from tgmodel.dsp import FS, Checker
from tgmodel.plant import load_plant, load_truth
from tgmodel.records import (CHAN_DELAY, EV_FALSE_LOCK, REC_EVENT, REC_MEAS, SUP_TRACK,
                             bench_passed, check_format, check_sequence, decode_meas, header,
                             loop_hertz, plant_offset, read_values, read_word_file)
from tgmodel.usecases import classify, line_offsets

CLEAR_LIMIT_S = 1.0
STEP_SPAN = 1024    # ADC samples either side of the force


def read_marks(directory):
    marks = {}
    for line in Path(directory, "marks.txt").read_text().splitlines():
        words = line.split()
        marks[words[1]] = int(words[2]) if len(words) > 2 else int(words[0])
    return marks


def line_of(fields, truth, params, offset, lines):
    """Hypothesis code of the line the loop sits on at the record's epoch,
    from the model's true carrier, or None off every line."""
    index = fields["epoch_time"] + offset - CHAN_DELAY
    expected = float(tones.baseband_frequency(truth, params, index))
    return classify(loop_hertz(fields) - expected, lines)


def check(directory, checker):
    bench_passed(directory, checker, "falselock")
    records, leftover = read_word_file(Path(directory, "axis.txt"))
    counters = read_values(Path(directory, "top_counters.txt"))
    checker.equal("falselock: words after the last record", leftover, 0)
    check_format(records, True, checker, "falselock")
    check_sequence(records, counters["overflow"], checker, "falselock")

    marks = read_marks(directory)
    for name in ("force", "force_code", "flagged", "cleared"):
        checker.true(f"falselock: bench mark {name}", name in marks)
    if "force" not in marks or "force_code" not in marks:
        return
    force = marks["force"]
    code = marks["force_code"]
    offset = plant_offset(counters)
    params = load_plant(directory, "top")
    truth = load_truth(directory, "top")
    lines = line_offsets(params)
    checker.true("falselock: forced line is a first sideband of the plant", code in (1, 2),
                 f"code {code}")

    # The NCO holds the old carrier across the force, so the step of the true
    # carrier names the line it sits on from then on.
    step = float(tones.baseband_frequency(truth, params, force - STEP_SPAN)
                 - tones.baseband_frequency(truth, params, force + STEP_SPAN))
    forced = classify(step, lines)
    print(f"    carrier step at the force {step:.0f} Hz, line {forced}")
    checker.equal("falselock: line of the plant's carrier step at the force", forced, code)

    meas = [decode_meas(r["words"]) for r in records
            if header(r["words"][0])["rtype"] == REC_MEAS and header(r["words"][0])["chan"] == 0]
    locked = [f for f in meas if f["state"] == SUP_TRACK and f["phase_lock"]]

    # on the carrier before the force
    before = [f for f in locked if f["epoch_time"] + offset < force]
    checker.true("falselock: locked records before the force", len(before) > 0, f"{len(before)}")
    if before:
        checker.equal("falselock: line of the last locked record before the force",
                      line_of(before[-1], truth, params, offset, lines), 0)

    # flag with the hypothesis code of the forced line
    flags = []
    for r in records:
        head = header(r["words"][0])
        stamp = r["words"][2] | (r["words"][3] << 32)
        if (head["rtype"] == REC_EVENT and head["chan"] == 0
                and head["info"] & 0xF == EV_FALSE_LOCK and stamp + offset > force):
            flags.append((stamp + offset, r["words"][4] & 0xFFFF))
    checker.true("falselock: false-lock event after the force", len(flags) > 0, f"{len(flags)}")
    if not flags:
        return
    # One tone gives every hypothesis its own line, so the fit must name the
    # forced one.
    flagged, argument = flags[0]
    checker.equal("falselock: code of the first false-lock event", argument, forced)
    checker.below("falselock: force to false-lock event, s", (flagged - force) / FS,
                  CLEAR_LIMIT_S)

    # Locked records between the force and the flag sit on the forced line or
    # the carrier, and every locked record from the flag on is on the carrier.
    between = [f for f in locked if force < f["epoch_time"] + offset < flagged]
    stray = [f for f in between if line_of(f, truth, params, offset, lines) not in (0, code)]
    checker.equal("falselock: locked records off the carrier and the forced line before the "
                  "flag", len(stray), 0)
    after = [f for f in meas if f["epoch_time"] + offset > flagged]
    cleared = None
    for k, fields in enumerate(after):
        rest = after[k:]
        if all(f["state"] == SUP_TRACK and f["phase_lock"]
               and line_of(f, truth, params, offset, lines) == 0 for f in rest):
            cleared = fields
            break
    checker.true("falselock: TRACK with phase lock on the carrier held to the end of the run",
                 cleared is not None, f"{len(after)} records after the flag")
    if cleared is None:
        return
    seconds = (cleared["epoch_time"] + offset - force) / FS
    print(f"    forced line {code}, flagged {(flagged - force) / FS * 1e3:.1f} ms and on the "
          f"carrier from the record {seconds * 1e3:.1f} ms after the force")
    checker.below("falselock: force to the first record of the held carrier lock, s", seconds,
                  CLEAR_LIMIT_S)


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    opts = parser.parse_args(argv)
    checker = Checker("falselock")
    check(opts.dir, checker)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main())

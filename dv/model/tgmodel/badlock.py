# -----------------------------------------------------------------------------
# badlock.py : trials of bad lock, forced false locks, fades and slips
# -----------------------------------------------------------------------------

import argparse
import sys
from concurrent.futures import ThreadPoolExecutor

from tgmodel import usecases
from tgmodel.dsp import Checker
from tgmodel.loops import NUM_CHAN, run_one

CASES = ("uc2", "falselock", "fade", "slip")


def summary(opts, outcomes, misses, channels):
    """Totals of every trial, one line each, then every miss."""
    total = len(outcomes) if outcomes else channels
    if opts.case == "uc2":
        false = [o for o in outcomes if o["false"]]
        flagged = [o for o in false if o["flags"]]
        locked = sum(o["locked_end"] for o in outcomes)
        for kind, count in (("one tone", 1), ("two tones", 2)):
            part = [o for o in outcomes if o["tones"] == count]
            print(f"{opts.target}: {kind}: sideband false lock in "
                  f"{sum(o['false'] for o in part)} of {len(part)} trials")
        print(f"{opts.target}: sideband false lock in {len(false)} of {total} trials "
              f"(target under 1 % of 200), {len(flagged)} of them flagged; carrier lock at "
              f"the end in {locked} of {total}")
    elif opts.case == "falselock":
        cleared = sum(o["flagged"] and o["cleared"] for o in outcomes)
        coded = sum(o["first_code"] == o["code"] for o in outcomes)
        placed = sum(o["on_line"] for o in outcomes)
        undecided = sum(not o["decided"] for o in outcomes)
        alarms = sum(o["carrier_flags"] for o in outcomes)
        print(f"{opts.target}: forced false lock flagged and cleared to the carrier within "
              f"1 s in {cleared} of {total} (target at least 98 %), undecided when the run "
              f"ended in {undecided}; first flag with the forced line's code in {coded} of "
              f"{total}; NCO on the forced line after the force in {placed} of {total}; "
              f"{alarms} flags with the NCO on the carrier")
    elif opts.case == "fade":
        print(f"{opts.target}: lock regained from memory within 100 ms in "
              f"{total - len(misses)} of {total} trials (target at least 95 of 100)")
    else:
        print(f"{opts.target}: exactly one slip counted in the jump's direction in "
              f"{total - len(misses)} of {total} trials")
    for miss in misses:
        print(f"{opts.target}: miss {miss}")


def trials(opts):
    evaluator = usecases.EVALUATORS[opts.case]
    extra = opts.plusargs.split() if opts.plusargs else []
    runs = max(1, (opts.n + NUM_CHAN - 1) // NUM_CHAN)
    seeds = [opts.first_seed + k for k in range(runs)]
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        results = list(pool.map(lambda s: run_one(opts.bench, opts.case, s, opts.out, extra),
                                seeds))
    checker = Checker(opts.target)
    misses = []
    outcomes = []
    for directory, ok in results:
        if not checker.true(f"simulation {directory.name}", ok):
            misses.append(f"{directory.name}: simulation failed")
            continue
        misses += evaluator(directory, checker)
        if opts.case == "uc2":
            outcomes += usecases.uc2_outcomes(directory)
        elif opts.case == "falselock":
            outcomes += usecases.falselock_outcomes(directory)
    summary(opts, outcomes, misses, runs * NUM_CHAN)
    return checker.finish()


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.badlock")
    sub = parser.add_subparsers(dest="command", required=True)
    run = sub.add_parser("trials", help="run and evaluate seeded back-end trials")
    run.add_argument("--case", required=True, choices=CASES)
    run.add_argument("--n", type=int, default=4)
    run.add_argument("--bench", required=True)
    run.add_argument("--out", required=True)
    run.add_argument("--jobs", type=int, default=2)
    run.add_argument("--first-seed", type=int, default=1000)
    run.add_argument("--plusargs", default="")
    run.add_argument("--target", default="trials")
    opts = parser.parse_args(argv)
    return trials(opts)


if __name__ == "__main__":
    sys.exit(main())

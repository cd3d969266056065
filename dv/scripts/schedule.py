#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# schedule.py : make goals of tests, mutant rows and proofs, longest first
# -----------------------------------------------------------------------------

import argparse
import csv
from pathlib import Path

# A test missing from the table is taken as a short unit test.
SHORT_MINUTES = 0.5

# A mutant row builds its bench from scratch and runs its test without
# coverage and with X fast, which takes about 0.6 of the coverage run time.
MUTANT_BUILD_MINUTES = 3.0
MUTANT_RUN_SHARE = 0.6


def load_minutes(path):
    minutes = {}
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, value = line.split()
            minutes[name] = float(value)
    return minutes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--minutes", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--tests", nargs="*", default=[])
    parser.add_argument("--mutants", help="mutant table, one goal per row")
    parser.add_argument("--only", nargs="*", default=[], help="mutant rows to keep")
    parser.add_argument("--formal", action="store_true", help="one goal for make formal")
    opts = parser.parse_args()

    minutes = load_minutes(opts.minutes)
    jobs = []
    for name in opts.tests:
        jobs.append((minutes.get(name, SHORT_MINUTES), f"{opts.build}/tests/{name}/status"))

    if opts.mutants:
        with open(opts.mutants) as handle:
            for row in csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE):
                if opts.only and row["id"] not in opts.only:
                    continue
                cost = MUTANT_BUILD_MINUTES + MUTANT_RUN_SHARE * minutes.get(row["test"],
                                                                             SHORT_MINUTES)
                jobs.append((cost, f"{opts.build}/pool/mutants/{row['id']}"))

    if opts.formal:
        jobs.append((minutes.get("formal", SHORT_MINUTES), f"{opts.build}/pool/formal.status"))

    # stable for equal costs, so the registration order breaks ties
    jobs.sort(key=lambda job: -job[0])
    print(" ".join(goal for _, goal in jobs))
    return 0


if __name__ == "__main__":
    raise SystemExit(main())

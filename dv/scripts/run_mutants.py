#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# run_mutants.py : apply each table mutant to a copy and run its test
# -----------------------------------------------------------------------------

import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
from pathlib import Path

from summary import known_failures

ROOT = Path.cwd()
WORK = ROOT / "build" / "mutants"
TIMEOUT = 3600


def run_one(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ("rtl", "dv", "syn", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, copy / item)

    target = copy / row["file"]
    if not target.exists():
        return row, "gone", "file no longer exists"
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        # the line may have moved, it is gone only when its text is
        matches = [i for i, text in enumerate(lines) if text == row["old"]]
        if len(matches) != 1:
            return row, "gone", "line no longer present once"
        index = matches[0]
    lines[index] = row["new"]
    target.write_text("\n".join(lines))

    # mutant benches are built as the trial benches are, without coverage and
    # with X fast, which only slow them
    env = dict(os.environ, JOBS="1", VL_JOBS="1", FAST_BENCH="1")
    try:
        subprocess.run(["make", "--no-print-directory", "run-test", f"T={row['test']}"],
                       cwd=copy, env=env, stdout=subprocess.DEVNULL,
                       stderr=subprocess.DEVNULL, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "no-kill", "wall-clock time-out"
    status_file = copy / "build" / "tests" / row["test"] / "status"
    status = status_file.read_text().strip() if status_file.exists() else "FAIL no status"
    if status.startswith("PASS"):
        return row, "survived", status
    if "did not build" in status:
        return row, "no-build", status
    if "wall-clock" in status:
        return row, "no-kill", status
    return row, "killed", status


def test_time(row):
    status = ROOT / "build" / "tests" / row["test"] / "status"
    try:
        return float(status.read_text().split()[1].rstrip("s"))
    except (OSError, IndexError, ValueError):
        return 0.0


# make ci runs each row as a job of its own pool, which writes the outcome to a
# file, and the summary reads those files; a row without one was not run
def run_row(rows, row_id, out):
    chosen = [row for row in rows if row["id"] == row_id]
    if len(chosen) != 1:
        print(f"mutant {row_id} is not in the table once")
        return 1
    row, outcome, detail = run_one(chosen[0])
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(f"{outcome}\t{detail}\n")
    return 0


def pooled(rows, directory):
    for row in rows:
        path = directory / row["id"]
        if path.exists():
            outcome, detail = path.read_text().rstrip("\n").split("\t", 1)
        else:
            outcome, detail = "not-run", "no outcome from the make ci pool"
        yield row, outcome, detail


def main():
    table = Path(sys.argv[1])
    with table.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    if not rows:
        print("mutant table is empty")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    if sys.argv[2:3] == ["--row"]:
        return run_row(rows, sys.argv[3], Path(sys.argv[4]))
    workers = max(1, os.cpu_count() or 2)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        if sys.argv[2:3] == ["--collect"]:
            outcomes = pooled(rows, Path(sys.argv[3]))
        else:
            # longest tests first, by their time in the last make test
            outcomes = pool.map(run_one, sorted(rows, key=test_time, reverse=True))
        for row, outcome, detail in outcomes:
            results.append((row, outcome))
            print(f"{row['id']:5s} {row['unit']:6s} {row['kind']:8s} {outcome:9s} "
                  f"{row['file']}:{row['line']} {row['test']} : {detail}")

    known = known_failures()
    killed = sum(1 for _, outcome in results if outcome == "killed")
    bad = [row["id"] for row, outcome in results
           if outcome != "killed" and f"mutant:{row['id']}" not in known]
    print(f"{killed} killed, {len(results) - killed} not killed")
    if bad:
        print("not killed and not listed: " + " ".join(bad))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

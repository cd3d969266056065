#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# run_mutants.py : apply each table mutant to a copy, run its test or proof
# -----------------------------------------------------------------------------

import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

from summary import known_failures

ROOT = Path.cwd()
WORK = ROOT / "build" / "mutants"
PROOFS = ROOT / "formal" / "mutants"
TIMEOUT = 3600
PROOF_TIMEOUT = 600
PROOF_PREFIX = "proof:"
WAIVER_LIMIT = 2

# outcome, count label
COUNTS = [
    ("killed", "killed"),
    ("proven", "proven equivalent"),
    ("waived", "survived and listed (waived)"),
    ("survived", "survived and not listed"),
    ("no-build", "not built"),
    ("gone", "gone"),
    ("not-run", "not run"),
]


# =============================================================================
# Copy and fault
# =============================================================================

def make_copy(row):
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
        return None, "file no longer exists"
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        # the line may have moved, it is gone only when its text is
        matches = [i for i, text in enumerate(lines) if text == row["old"]]
        if len(matches) != 1:
            return None, "line no longer present once"
        index = matches[0]
    lines[index] = row["new"]
    target.write_text("\n".join(lines))
    return copy, ""


# =============================================================================
# Test
# =============================================================================

def run_test(row, copy):
    # mutant benches are built without coverage, which only slows them
    env = dict(os.environ, JOBS="1", VL_JOBS="1", VL_COVERAGE="")
    try:
        subprocess.run(["make", "--no-print-directory", "run-test", f"T={row['test']}"],
                       cwd=copy, env=env, stdout=subprocess.DEVNULL,
                       stderr=subprocess.DEVNULL, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return "survived", "wall-clock time-out, no kill"
    status_file = copy / "build" / "tests" / row["test"] / "status"
    status = status_file.read_text().strip() if status_file.exists() else "FAIL no status"
    if status.startswith("PASS"):
        return "survived", status
    if "did not build" in status:
        return "no-build", status
    if "wall-clock" in status:
        return "survived", status + ", no kill"
    return "killed", status


# =============================================================================
# Equivalence proof
# =============================================================================

def run_proof(row, copy):
    # The proof script reads the original under gold/ and the copy under gate/.
    name = row["test"][len(PROOF_PREFIX):]
    source = PROOFS / name
    if not name or not source.is_dir():
        return "survived", f"proof {name or '(no name)'} not found under formal/mutants"
    script = f"{name}.ys"
    if not (source / script).exists():
        return "survived", f"proof {name} has no {script}"

    work = copy / "proof"
    shutil.copytree(source, work)
    (work / "gold").symlink_to(ROOT)
    (work / "gate").symlink_to(copy)
    log = work / "proof.log"
    yosys = os.environ.get("YOSYS", "yosys")
    start = time.monotonic()
    try:
        result = subprocess.run([yosys, "-q", "-l", str(log), script], cwd=work,
                                stdout=subprocess.DEVNULL, stderr=subprocess.PIPE,
                                text=True, timeout=PROOF_TIMEOUT)
    except FileNotFoundError:
        return "survived", f"proof {name} not run, {yosys} not found"
    except subprocess.TimeoutExpired:
        return "survived", f"proof {name} undecided, time-out after {PROOF_TIMEOUT} s"
    seconds = time.monotonic() - start
    text = log.read_text() if log.exists() else ""

    # equiv_status -assert ends the script with an error unless every point is proven
    if result.returncode == 0 and "Equivalence successfully proven!" in text:
        return "proven", f"proof {name} passed in {seconds:.0f} s"
    errors = [line for line in (text + result.stderr).splitlines() if "ERROR" in line]
    reason = errors[-1].strip() if errors else f"exit code {result.returncode}"
    return "survived", f"proof {name} failed in {seconds:.0f} s: {reason}"


def run_one(row):
    copy, detail = make_copy(row)
    if copy is None:
        return row, "gone", detail
    if row["test"].startswith(PROOF_PREFIX):
        outcome, detail = run_proof(row, copy)
    else:
        outcome, detail = run_test(row, copy)
    return row, outcome, detail


# =============================================================================
# Table
# =============================================================================

def test_time(row):
    # proofs take about a minute, so they start among the long tests
    if row["test"].startswith(PROOF_PREFIX):
        return 60.0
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
    _, outcome, detail = run_one(chosen[0])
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
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", nargs="*", default=[], help="row ids to run")
    parser.add_argument("--row", nargs=2, metavar=("ID", "OUT"), help="run one row for make ci")
    parser.add_argument("--collect", metavar="DIR", help="summarize the outcomes of make ci")
    args = parser.parse_args()

    with Path(args.table).open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    if args.only:
        unknown = sorted(set(args.only) - {row["id"] for row in rows})
        if unknown:
            print("not in the mutant table: " + " ".join(unknown))
            return 1
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("mutant table is empty")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    if args.row:
        return run_row(rows, args.row[0], Path(args.row[1]))

    known = known_failures()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        if args.collect:
            outcomes = pooled(rows, Path(args.collect))
        else:
            # longest tests first, by their time in the last make test
            outcomes = pool.map(run_one, sorted(rows, key=test_time, reverse=True))
        for row, outcome, detail in outcomes:
            if outcome == "survived" and f"mutant:{row['id']}" in known:
                outcome = "waived"
            results.append((row, outcome))
            print(f"{row['id']:5s} {row['unit']:6s} {row['kind']:8s} {outcome:9s} "
                  f"{row['file']}:{row['line']} {row['test']} : {detail}")

    # counts
    counts = {outcome: [] for outcome, _ in COUNTS}
    for row, outcome in results:
        counts[outcome].append(row["id"])
    print(", ".join(f"{len(counts[outcome])} {label}" for outcome, label in COUNTS))
    waived = len(counts["waived"])
    print(f"{waived} waived, limit {WAIVER_LIMIT}")
    if waived > WAIVER_LIMIT:
        print(f"the waived rows are over the limit of {WAIVER_LIMIT} by {waived - WAIVER_LIMIT}: "
              + " ".join(counts["waived"]))

    failed = False
    for outcome, label in (("survived", "survived and not listed"), ("no-build", "not built"),
                           ("gone", "gone"), ("not-run", "not run")):
        if counts[outcome]:
            print(f"{label}: " + " ".join(counts[outcome]))
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

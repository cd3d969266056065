#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# usecases.py : top-level use-case runs in parallel, with verdicts
# -----------------------------------------------------------------------------

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

from run_test import sim_verdict, speed_of

# A run that is still going after this is stopped and fails. It only guards
# against a hang, because each bench ends itself once its acceptance is decided.
TIMEOUT_S = 5400
BUDGET_MINUTES = 30.0


# =============================================================================
# One run
# =============================================================================

def execute(command, log_path, timeout, env):
    with open(log_path, "w") as log:
        proc = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                env=env, start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            log.write(f"\nwall-clock time-out after {timeout} s\n")
            return None


def run_one(run, bench, out, env):
    directory = (out / run["name"]).resolve()
    shutil.rmtree(directory, ignore_errors=True)
    directory.mkdir(parents=True)
    start = time.time()

    sim = f"{bench} +verilator+rand+reset+2 +test_dir={directory} {run['args']}"
    code = execute(sim, directory / "log", TIMEOUT_S, env)
    text = (directory / "log").read_text(errors="replace")
    reason = sim_verdict(code, text)

    # the model's checks run even after a bench failure, for their report
    checks = [c.strip() for c in run["check"].split("&&") if c.strip()]
    for number, command in enumerate(checks, 1):
        name = "check.log" if number == 1 else f"check{number}.log"
        command = command.replace("{dir}", str(directory))
        if execute(command, directory / name, TIMEOUT_S, env) != 0 and not reason:
            lines = (directory / name).read_text(errors="replace").strip().splitlines()
            reason = f"model check failed: {lines[-1] if lines else command}"

    return {"run": run, "wall": time.time() - start, "speed": speed_of(text),
            "status": "FAIL" if reason else "PASS", "reason": reason}


# =============================================================================
# Set
# =============================================================================

def parse_run(words):
    name, usecase, minutes, args, check = words
    return {"name": name, "usecase": usecase, "minutes": float(minutes), "args": args,
            "check": check}


def report(result):
    run = result["run"]
    speed = result["speed"]
    figures = f"{result['wall'] / 60:.1f} min wall"
    if speed:
        figures += (f", {speed[0]:.1f} ms of signal in {speed[1] / 60:.1f} CPU min, "
                    f"{speed[2]:.2f} ms per CPU minute")
    print(f"{result['status']:4s} use case {run['usecase']} {run['name']:12s} {figures}"
          f"{' : ' + result['reason'] if result['reason'] else ''}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bench", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=5)
    parser.add_argument("--run", nargs=5, action="append", default=[],
                        metavar=("NAME", "USECASE", "MINUTES", "ARGS", "CHECK"),
                        help="one run; {dir} in CHECK is its directory")
    opts = parser.parse_args()

    runs = [parse_run(words) for words in opts.run]
    if not runs:
        print("usecases: no run given")
        return 1
    bench = Path(opts.bench).resolve()
    if not bench.exists():
        print(f"usecases: no bench at {opts.bench}")
        return 1
    out = Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ)

    # longest first, by the CPU minutes estimated for each run
    runs.sort(key=lambda run: -run["minutes"])
    start = time.time()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, opts.jobs)) as pool:
        futures = [pool.submit(run_one, run, bench, out, env) for run in runs]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            report(result)
            results.append(result)
    wall = (time.time() - start) / 60.0

    # one verdict per use case, from all of its runs
    print("use case  runs                         outcome")
    failed = False
    for usecase in sorted({r["run"]["usecase"] for r in results}):
        mine = [r for r in results if r["run"]["usecase"] == usecase]
        ok = all(r["status"] == "PASS" for r in mine)
        failed |= not ok
        names = " ".join(r["run"]["name"] for r in mine)
        print(f"{usecase:9s} {names:28s} {'PASS' if ok else 'FAIL'}")
    print(f"set of {len(results)} runs on {opts.jobs} jobs: {wall:.1f} min wall, "
          f"budget {BUDGET_MINUTES:.0f} min on eight cores")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# run_test.py : run one registered test and record its status
# -----------------------------------------------------------------------------

import argparse
import os
import re
import resource
import signal
import subprocess
import sys
import time
from pathlib import Path

FAIL_PATTERNS = re.compile(r"%Error|%Fatal|TEST FAILED|Assertion failed|assertion .* failed",
                           re.IGNORECASE)
PASS_PATTERN = "TEST PASSED"
SPEED_PATTERN = re.compile(r"speed: ([0-9.]+) ms of signal in ([0-9.]+) s CPU"
                           r"(?: and [0-9.]+ s wall)?, ([0-9.]+) ms per CPU minute")


def sim_verdict(code, text):
    """Reason a finished simulation failed, or "" when it passed."""
    if code is None:
        return "wall-clock time-out"
    if code != 0:
        return f"simulation exit code {code}"
    if FAIL_PATTERNS.search(text):
        return "failure reported in log"
    if PASS_PATTERN not in text:
        return "no TEST PASSED line"
    return ""


def speed_of(text):
    """Signal ms, CPU s and signal ms per CPU minute from the bench's last speed line."""
    found = SPEED_PATTERN.findall(text)
    if not found:
        return None
    return tuple(float(value) for value in found[-1])


def run(cmd, log, env, timeout):
    log.write(f"$ {cmd}\n")
    log.flush()
    # own process group, so that a time-out stops the simulator and not only its shell
    proc = subprocess.Popen(cmd, shell=True, stdout=log, stderr=subprocess.STDOUT, env=env,
                            start_new_session=True)
    try:
        return proc.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        log.write(f"\nwall-clock time-out after {timeout} s\n")
        return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--bench-dir", required=True)
    parser.add_argument("--args", default="")
    parser.add_argument("--pre", default="")
    parser.add_argument("--post", default="")
    parser.add_argument("--timeout", default="")
    opts = parser.parse_args()

    test_dir = Path("build/tests") / opts.name
    test_dir.mkdir(parents=True, exist_ok=True)
    # The wall-clock limit only guards against a hung process, and each
    # bench's cycle watchdog ends a run that does not finish. It is at least
    # 35 minutes, because a loaded machine runs the long benches several
    # times slower than an idle one.
    timeout = max(int(opts.timeout) if opts.timeout.strip() else 0, 2100)
    env = dict(os.environ, TEST_DIR=str(test_dir.resolve()))
    status = "FAIL"
    reason = ""
    speed = None
    start = time.time()

    with open(test_dir / "log", "w") as log:
        stamp = Path(opts.bench_dir) / "stamp"
        if not stamp.exists() or stamp.read_text().strip() != "ok":
            reason = "bench did not build"
        elif opts.pre and run(opts.pre, log, env, timeout) != 0:
            reason = "pre step failed"
        else:
            sim = (f"{opts.bench_dir}/Vtb +verilator+rand+reset+2 "
                   f"+verilator+coverage+file+{test_dir.resolve()}/coverage.dat "
                   f"+test_dir={test_dir.resolve()} {opts.args}")
            code = run(sim, log, env, timeout)
            log.flush()
            text = (test_dir / "log").read_text(errors="replace")
            sim_text = text.split(f"$ {sim}", 1)[-1]
            speed = speed_of(sim_text)
            reason = sim_verdict(code, sim_text)
            if not reason and opts.post and run(opts.post, log, env, timeout) != 0:
                reason = "post check failed"
            elif not reason:
                status = "PASS"

    elapsed = time.time() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    (test_dir / "status").write_text(f"{status} {elapsed:.1f}s {reason}\n")
    timing = f"wall {elapsed:.1f} cpu {cpu:.1f}"
    rate = ""
    if speed:
        timing += (f" signal_ms {speed[0]:.3f} bench_cpu {speed[1]:.1f}"
                   f" ms_per_cpu_minute {speed[2]:.2f}")
        rate = f", {speed[2]:.2f} ms per CPU minute"
    (test_dir / "time").write_text(timing + "\n")
    print(f"{status:4s} {opts.name} ({elapsed:.1f} s, {cpu:.1f} s CPU{rate})"
          f"{' : ' + reason if reason else ''}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

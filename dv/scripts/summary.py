#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# summary.py : count test results, known failures listed apart
# -----------------------------------------------------------------------------

import sys
from pathlib import Path


def known_failures():
    path = Path("dv/known_failures.txt")
    if not path.exists():
        return set()
    names = set()
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line)
    return names


def read_time(name):
    path = Path("build/tests") / name / "time"
    if not path.exists():
        return {}
    words = path.read_text().split()
    return {key: float(value) for key, value in zip(words[0::2], words[1::2])}


# signal time per CPU minute as each bench printed it, most CPU first
def print_speeds(tests):
    rows = [(name, read_time(name)) for name in tests]
    rows.sort(key=lambda row: -row[1].get("bench_cpu", row[1].get("cpu", 0.0)))
    print(f"{'test':28s} {'signal ms':>10s} {'CPU s':>8s} {'ms per CPU min':>15s}")
    for name, fields in rows:
        if "signal_ms" in fields:
            print(f"{name:28s} {fields['signal_ms']:10.3f} {fields['bench_cpu']:8.1f} "
                  f"{fields['ms_per_cpu_minute']:15.2f}")
        elif fields:
            print(f"{name:28s} {'no speed line from the bench':>35s}")
        else:
            print(f"{name:28s} {'not run':>35s}")


def main():
    tests = sys.argv[1:]
    known = known_failures()
    print_speeds(tests)
    passed, failed, unexpected = [], [], []
    for name in tests:
        status_file = Path("build/tests") / name / "status"
        status = status_file.read_text().strip() if status_file.exists() else "FAIL no status"
        if status.startswith("PASS"):
            passed.append(name)
        else:
            failed.append(name)
            if name not in known:
                unexpected.append(name)
            print(f"FAIL {name}: {status}{' (known failure)' if name in known else ''}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    if unexpected:
        print("unexpected failures: " + " ".join(unexpected))
        return 1
    if not tests:
        print("no tests registered")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

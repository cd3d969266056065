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


def main():
    tests = sys.argv[1:]
    known = known_failures()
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

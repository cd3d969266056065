#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# coverage.py : merge test coverage, report lines, branches, cover points
# -----------------------------------------------------------------------------

import argparse
import re
import subprocess
import sys
from pathlib import Path

from summary import known_failures

SUMMARY = re.compile(r"^\s*(lines|branches)\.*:\s*([\d.]+)%\s*\((\d+) of (\d+)")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def call(cmd, log):
    log.write("$ " + " ".join(cmd) + "\n")
    log.flush()
    proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    log.write(proc.stdout)
    if proc.returncode != 0:
        raise RuntimeError(f"{cmd[0]} exited with {proc.returncode}")
    return proc.stdout


def exclusions(path):
    patterns = []
    for line in Path(path).read_text().splitlines():
        entry = line.split("#", 1)[0].strip()
        if entry:
            patterns.append(entry)
    return patterns


def cover_points(user_dat):
    # one point per source line, summed over every bench that compiles it
    points = {}
    for line in Path(user_dat).read_text().splitlines():
        match = POINT.match(line)
        if match:
            fields = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", match.group(1)))
            name = f"{fields.get('f', '?')}:{fields.get('l', '?')} {fields.get('o', '')}"
            points[name] = points.get(name, 0) + int(match.group(2))
    return sorted(points.items())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--exclude", default="dv/coverage_exclude.txt")
    parser.add_argument("--min", type=float, default=90.0)
    opts = parser.parse_args()

    out = Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    data = [Path("build/tests") / t / "coverage.dat" for t in opts.tests]
    missing = [str(d) for d in data if not d.exists()]
    failed = []
    with open(out / "log", "w") as log:
        try:
            merged, info = out / "merged.dat", out / "merged.info"
            present = [str(d) for d in data if d.exists()]
            if not present:
                raise RuntimeError("no coverage data, run make test first")
            call(["verilator_coverage", "--write", str(merged)] + present, log)
            call(["verilator_coverage", "--write-info", str(info), str(merged)], log)
            rtl, kept = out / "rtl.info", out / "kept.info"
            lcov = ["lcov", "--branch-coverage", "--ignore-errors", "unused,inconsistent,format"]
            call(lcov + ["--extract", str(info), "rtl/*", "-o", str(rtl)], log)
            call(lcov + ["--remove", str(rtl)] + exclusions(opts.exclude) + ["-o", str(kept)], log)
            listing = call(lcov + ["--list", str(kept)], log)
            summary = call(lcov + ["--summary", str(kept)], log)
            user = out / "user.dat"
            call(["verilator_coverage", "--filter-type", "user", "--write", str(user), str(merged)], log)
        except (RuntimeError, OSError) as err:
            print(f"FAIL coverage: {err} (see {out / 'log'})")
            return 1

    (out / "report.txt").write_text(listing)
    figures = {}
    for line in summary.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)), int(match.group(4)))
    for kind in ("lines", "branches"):
        if kind not in figures:
            print(f"FAIL coverage: no {kind} figure in the lcov summary")
            return 1
        rate, hit, total = figures[kind]
        print(f"coverage {kind:8s} {rate:5.1f} % ({hit} of {total})")
        if rate < opts.min:
            failed.append(f"{kind} below {opts.min:.0f} %")

    points = cover_points(user)
    if not points:
        failed.append("no cover points found")
    unhit = [name for name, count in points if count == 0]
    print(f"coverage points   {len(points) - len(unhit)} of {len(points)} hit")
    for name in unhit:
        print(f"  not hit: {name}")
    if unhit:
        failed.append(f"{len(unhit)} cover points not hit")
    # a listed failure that stopped before writing its data is reported, not
    # counted again
    listed = known_failures()
    unlisted = [d for d in missing if Path(d).parent.name not in listed]
    for name in missing:
        print(f"  no data: {name}{'' if name in unlisted else ' (known failure)'}")
    if unlisted:
        failed.append(f"{len(unlisted)} tests left no coverage data")
    print(f"per-file figures in {out / 'report.txt'}")

    if not failed:
        print("PASS coverage")
        return 0
    known = "coverage" in listed
    print(f"FAIL coverage: {'; '.join(failed)}{' (known failure)' if known else ''}")
    return 0 if known else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# flist.py : expand nested file lists for the layout flow
# -----------------------------------------------------------------------------
import argparse
import os
import sys


def expand(path, root, files, incdirs, seen):
    full = os.path.join(root, path)
    if full in seen:
        return
    seen.add(full)
    if not os.path.exists(full):
        sys.exit(f"flist: missing file list {path}")
    with open(full, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.split("//", 1)[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                expand(line[3:].strip(), root, files, incdirs, seen)
            elif line.startswith("+incdir+"):
                for folder in line[len("+incdir+"):].split("+"):
                    if folder:
                        incdirs.append(os.path.join(root, folder))
            elif line.startswith(("+", "-")):
                sys.exit(f"flist: {path}: option not handled: {line}")
            else:
                files.append(os.path.join(root, line))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--incdirs", action="store_true")
    parser.add_argument("lists", nargs="+")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    files = []
    incdirs = []
    seen = set()
    for name in args.lists:
        expand(name, root, files, incdirs, seen)

    # keep the first mention, the order packages need
    chosen = incdirs if args.incdirs else files
    unique = list(dict.fromkeys(chosen))
    missing = [name for name in unique if not os.path.exists(name)]
    if missing:
        sys.exit("flist: missing " + " ".join(missing))
    print(" ".join(unique))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# hier_join.py : join unit netlists under tg_top and sum their figures
# -----------------------------------------------------------------------------

import argparse
import os
import re
import sys

from summary import read_pairs, synth_figures

MODULE = re.compile(r"^\s*module\s+\\?(\S+?)\s*[(;#]", re.MULTILINE)


def split_modules(text):
    """Return (name, text) for every module of a netlist, attributes included."""
    modules = []
    starts = [match.start() for match in MODULE.finditer(text)]
    for index, start in enumerate(starts):
        head = text.rfind("endmodule", 0, start)
        begin = 0 if head < 0 else head + len("endmodule")
        end = text.find("endmodule", start)
        if end < 0:
            sys.exit("hier_join: module without endmodule")
        name = MODULE.match(text, start).group(1)
        modules.append((name, text[begin:end + len("endmodule")].strip("\n") + "\n"))
    return modules


def drop_parameters(text, units):
    """Remove the parameter lists of unit instances from the glue.

    tg_top instantiates every unit with its default parameters, which are the
    values the unit runs were made with, so the lists carry nothing.
    """
    pattern = re.compile(r"^(\s*)(" + "|".join(map(re.escape, units)) + r")\s+#\((.*?)\)\s*(\S+)\s*\(",
                         re.MULTILINE | re.DOTALL)
    return pattern.sub(lambda match: f"{match.group(1)}{match.group(2)} {match.group(4)} (", text)


def join(args):
    units = dict(item.split("=", 1) for item in args.unit)
    text = drop_parameters(open(args.glue, encoding="utf-8").read(), units)
    glue = split_modules(text)
    kept = [(name, body) for name, body in glue if name not in units]
    if not any(name == args.top for name, _ in kept):
        sys.exit(f"hier_join: glue netlist has no module {args.top}")
    names = {name for name, _ in kept}
    parts = [body for _, body in kept]
    for unit, path in units.items():
        if not os.path.exists(path):
            sys.exit(f"hier_join: no netlist for {unit} ({path})")
        modules = split_modules(open(path, encoding="utf-8").read())
        if not any(name == unit for name, _ in modules):
            sys.exit(f"hier_join: {path} does not define {unit}")
        for name, body in modules:
            if name in names:
                sys.exit(f"hier_join: module {name} defined twice")
            names.add(name)
            parts.append(body)
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(parts))
    print(f"hier_join: {len(names)} modules written to {args.out}")


def stat(reports):
    """Cells, area, buffer area and macro area of one synthesis run."""
    path = os.path.join(reports, "synth_stat.txt")
    if not os.path.exists(path):
        sys.exit(f"hier_join: missing {path}")
    figures = synth_figures(reports)
    return (int(figures["synth_cells"]), float(figures["synth_area_um2"]),
            float(figures["synth_buffer_area_um2"]), float(figures["synth_macro_area_um2"]))


def summary(args):
    rows = [(unit, *stat(path)) for unit, path in
            (item.split("=", 1) for item in args.unit)]
    rows.append(("glue", *stat(args.glue_reports)))
    timing = read_pairs(os.path.join(args.summary, "synth_summary.txt"))
    # tg_top faces the pins, so its pin rows are required as well
    wanted = [f"synth_{corner}_{kind}{check}_ws" for kind in ("", "pin_")
              for corner in ("slow", "fast") for check in ("setup", "hold")]
    missing = [key for key in wanted if key not in timing]
    if missing:
        sys.exit(f"hier_join: timing summary lacks {' '.join(missing)}")

    print(f"{'unit':<10} {'cells':>9} {'area um2':>12} {'buffers um2':>12} {'macros um2':>12}")
    for unit, cells, area, buffers, macros in rows:
        print(f"{unit:<10} {cells:>9,} {area:>12,.0f} {buffers:>12,.0f} {macros:>12,.0f}")
    cells = sum(row[1] for row in rows)
    area = sum(row[2] for row in rows)
    buffers = sum(row[3] for row in rows)
    macros = sum(row[4] for row in rows)
    print(f"{args.top:<10} {cells:>9,} {area:>12,.0f} {buffers:>12,.0f} {macros:>12,.0f}")
    with open(os.path.join(args.summary, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"synth_cells {cells}\nsynth_area_um2 {area:.0f}\n")
        handle.write(f"synth_buffer_area_um2 {buffers:.0f}\n")
        handle.write(f"synth_macro_area_um2 {macros:.0f}\n")
        for key in wanted:
            handle.write(f"{key} {timing[key]}\n")
            print(f"{key:<24} {timing[key]}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--glue")
    parser.add_argument("--out")
    parser.add_argument("--summary")
    parser.add_argument("--glue-reports")
    args = parser.parse_args()
    if args.summary:
        summary(args)
    else:
        join(args)


if __name__ == "__main__":
    main()
